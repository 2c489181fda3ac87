// ELF32 program image
#ifndef FM_MODEL_ELF_H
#define FM_MODEL_ELF_H

#include <cstdint>
#include <map>
#include <string>
#include <vector>

namespace fm {

struct Segment {
  uint32_t address = 0;
  std::vector<uint8_t> data;
};

struct ElfImage {
  uint32_t entry = 0;
  std::vector<Segment> segments;
  std::map<std::string, uint32_t> symbols;

  bool read(const std::string &path, std::string &error);
  bool symbol(const std::string &name, uint32_t &value) const;
};

}  // namespace fm

#endif
