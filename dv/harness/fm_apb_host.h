// APB4 host on the register slave
#ifndef FM_APB_HOST_H
#define FM_APB_HOST_H

#include <functional>

#include "fm_harness.h"

namespace fmh {

struct ApbResult {
  uint32_t data = 0;
  bool error = false;
};

class ApbHost : public Agent {
 public:
  static constexpr unsigned kTimeout = 64;

  explicit ApbHost(Env &env) : Agent(env) {}

  void start(bool write, uint32_t address, uint32_t data, uint32_t strobe = 0xF);
  bool busy() const { return phase_ != Phase::kIdle; }
  const ApbResult &result() const { return result_; }

  // Called with every completed write, for the reference model
  std::function<void(uint32_t address, uint32_t data, bool error)> on_write;

  // Drives a transfer without waiting for its answer, for accesses in reset
  void probe(bool enable) { probe_ = enable; }
  uint64_t probe_cycles_ready() const { return probe_ready_; }

  void edge(const Vfm_dut &dut) override;
  void drive(Vfm_dut &dut) override;

 private:
  enum class Phase { kIdle, kSetup, kAccess };

  Phase phase_ = Phase::kIdle;
  bool write_ = false;
  uint32_t address_ = 0;
  uint32_t data_ = 0;
  uint32_t strobe_ = 0;
  unsigned wait_ = 0;
  ApbResult result_;
  bool probe_ = false;
  bool probe_access_ = false;
  uint64_t probe_ready_ = 0;
};

}  // namespace fmh

#endif
