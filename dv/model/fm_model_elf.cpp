// ELF32 little-endian RISC-V loader
#include <cstdio>
#include <cstring>
#include <vector>

#include "fm_model_elf.h"

namespace fm {

namespace {

struct Elf32Header {
  uint8_t ident[16];
  uint16_t type;
  uint16_t machine;
  uint32_t version;
  uint32_t entry;
  uint32_t phoff;
  uint32_t shoff;
  uint32_t flags;
  uint16_t ehsize;
  uint16_t phentsize;
  uint16_t phnum;
  uint16_t shentsize;
  uint16_t shnum;
  uint16_t shstrndx;
};

struct Elf32ProgramHeader {
  uint32_t type;
  uint32_t offset;
  uint32_t vaddr;
  uint32_t paddr;
  uint32_t filesz;
  uint32_t memsz;
  uint32_t flags;
  uint32_t align;
};

struct Elf32SectionHeader {
  uint32_t name;
  uint32_t type;
  uint32_t flags;
  uint32_t addr;
  uint32_t offset;
  uint32_t size;
  uint32_t link;
  uint32_t info;
  uint32_t addralign;
  uint32_t entsize;
};

struct Elf32Symbol {
  uint32_t name;
  uint32_t value;
  uint32_t size;
  uint8_t info;
  uint8_t other;
  uint16_t shndx;
};

constexpr uint32_t kPtLoad = 1;
constexpr uint32_t kShtSymtab = 2;
constexpr uint16_t kEmRiscv = 243;

}  // namespace

bool ElfImage::read(const std::string &path, std::string &error) {
  FILE *file = std::fopen(path.c_str(), "rb");
  if (!file) {
    error = "cannot open " + path;
    return false;
  }
  std::vector<uint8_t> bytes;
  uint8_t buffer[65536];
  size_t count = 0;
  while ((count = std::fread(buffer, 1, sizeof(buffer), file)) > 0) {
    bytes.insert(bytes.end(), buffer, buffer + count);
  }
  std::fclose(file);

  Elf32Header header;
  if (bytes.size() < sizeof(header)) {
    error = path + ": too short for an ELF header";
    return false;
  }
  std::memcpy(&header, bytes.data(), sizeof(header));
  if (std::memcmp(header.ident, "\x7f" "ELF", 4) != 0 || header.ident[4] != 1 || header.ident[5] != 1 ||
      header.machine != kEmRiscv) {
    error = path + ": not a little-endian ELF32 RISC-V file";
    return false;
  }
  entry = header.entry;

  // Loadable segments
  for (unsigned i = 0; i < header.phnum; ++i) {
    Elf32ProgramHeader ph;
    const size_t at = header.phoff + static_cast<size_t>(i) * header.phentsize;
    if (at + sizeof(ph) > bytes.size()) {
      error = path + ": program header outside the file";
      return false;
    }
    std::memcpy(&ph, bytes.data() + at, sizeof(ph));
    if (ph.type != kPtLoad || ph.memsz == 0) continue;
    if (static_cast<size_t>(ph.offset) + ph.filesz > bytes.size()) {
      error = path + ": segment outside the file";
      return false;
    }
    Segment segment;
    segment.address = ph.paddr;
    segment.data.assign(ph.memsz, 0);
    std::memcpy(segment.data.data(), bytes.data() + ph.offset, ph.filesz);
    segments.push_back(std::move(segment));
  }

  // Symbols
  for (unsigned i = 0; i < header.shnum; ++i) {
    Elf32SectionHeader sh;
    const size_t at = header.shoff + static_cast<size_t>(i) * header.shentsize;
    if (at + sizeof(sh) > bytes.size()) break;
    std::memcpy(&sh, bytes.data() + at, sizeof(sh));
    if (sh.type != kShtSymtab || sh.link >= header.shnum) continue;
    Elf32SectionHeader strings;
    std::memcpy(&strings, bytes.data() + header.shoff + static_cast<size_t>(sh.link) * header.shentsize,
                sizeof(strings));
    for (uint32_t offset = 0; offset + sizeof(Elf32Symbol) <= sh.size; offset += sizeof(Elf32Symbol)) {
      Elf32Symbol symbol;
      std::memcpy(&symbol, bytes.data() + sh.offset + offset, sizeof(symbol));
      if (symbol.name == 0 || strings.offset + symbol.name >= bytes.size()) continue;
      const char *name = reinterpret_cast<const char *>(bytes.data() + strings.offset + symbol.name);
      symbols[name] = symbol.value;
    }
  }
  return true;
}

bool ElfImage::symbol(const std::string &name, uint32_t &value) const {
  const auto found = symbols.find(name);
  if (found == symbols.end()) return false;
  value = found->second;
  return true;
}

}  // namespace fm
