// Build constants, random numbers and the agent interface of the top-level harness
#ifndef FM_HARNESS_H
#define FM_HARNESS_H

#include <cstdint>
#include <random>
#include <stdexcept>
#include <string>
#include <vector>

#include "Vfm_dut.h"

#ifndef FM_SMALL
#define FM_SMALL 0
#endif

namespace fmh {

struct BuildConfig {
  const char *name;
  unsigned clusters;
  unsigned cores;
  unsigned lanes;
  unsigned mesh_x;
  unsigned mesh_y;
  uint32_t tcdm_bytes;
  uint32_t l2_bytes;

  unsigned harts() const { return clusters * cores; }
  uint32_t vlen() const { return lanes * 64; }
  uint32_t config_register() const {
    return clusters | cores << 4 | lanes << 8 | mesh_x << 12 | mesh_y << 16;
  }
};

constexpr BuildConfig kLargeBuild{"large", 4, 4, 4, 2, 2, 128 * 1024, 512 * 1024};
constexpr BuildConfig kSmallBuild{"small", 2, 2, 2, 2, 1, 32 * 1024, 128 * 1024};
inline constexpr const BuildConfig &kBuild = FM_SMALL ? kSmallBuild : kLargeBuild;

// Address map and test conventions
constexpr uint32_t kTcdmBase = 0x10000000u;
constexpr uint32_t kTcdmStride = 0x01000000u;
constexpr uint32_t kL2Base = 0x1C000000u;
constexpr uint32_t kDramBase = 0x80000000u;
constexpr uint32_t kMailbox = 0x90000000u;

std::string format(const char *pattern, ...) __attribute__((format(printf, 1, 2)));

class Random {
 public:
  explicit Random(uint64_t seed) : engine_(seed) {}
  uint32_t word() { return static_cast<uint32_t>(engine_()); }
  // Uniform in [low, high]
  uint32_t range(uint32_t low, uint32_t high) {
    return low + static_cast<uint32_t>(engine_() % (static_cast<uint64_t>(high) - low + 1));
  }
  bool chance(double probability) {
    return probability > 0.0 && std::uniform_real_distribution<double>(0.0, 1.0)(engine_) < probability;
  }

 private:
  std::mt19937_64 engine_;
};

class TestFailure : public std::runtime_error {
 public:
  using std::runtime_error::runtime_error;
};

// State that every agent sees: the cycle, the reset and the error list
class Env {
 public:
  explicit Env(uint64_t seed) : random(seed) {}

  void error(const std::string &message) {
    if (errors.size() < kMaxErrors) errors.push_back(format("cycle %llu: %s", static_cast<unsigned long long>(cycle),
                                                            message.c_str()));
    ++error_count;
  }

  static constexpr size_t kMaxErrors = 20;
  uint64_t cycle = 0;
  bool reset = true;
  unsigned reset_length = 0;
  Random random;
  std::vector<std::string> errors;
  uint64_t error_count = 0;
};

// A testbench model on the DUT's ports. edge() sees the values that meet at
// the coming rising edge and advances the model; drive() sets the inputs of
// the next cycle.
class Agent {
 public:
  explicit Agent(Env &env) : env_(env) {}
  virtual ~Agent() = default;
  virtual void edge(const Vfm_dut &dut) = 0;
  virtual void drive(Vfm_dut &dut) = 0;

 protected:
  Env &env_;
};

}  // namespace fmh

#endif
