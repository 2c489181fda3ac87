// The DUT, its clock and reset, and the agents on its ports
#ifndef FM_SIM_H
#define FM_SIM_H

#include <functional>
#include <memory>
#include <vector>

#include "fm_apb_host.h"
#include "fm_axi_dram.h"
#include "fm_harness.h"
#include "fm_power.h"
#include "fm_reference.h"
#include "verilated.h"

#ifdef FM_WAVES
#include "verilated_fst_c.h"
#endif

namespace fmh {

// Host register offsets
constexpr uint32_t kApbId = 0x000;
constexpr uint32_t kApbConfig = 0x004;
constexpr uint32_t kApbBootAddr = 0x010;
constexpr uint32_t kApbFetchEn = 0x014;
constexpr uint32_t kApbPowerReq = 0x018;
constexpr uint32_t kApbQState = 0x080;
constexpr uint32_t kApbIdValue = 0x464D0100u;
constexpr uint32_t apb_doorbell(unsigned cluster) { return 0x020 + 4 * cluster; }
constexpr uint32_t apb_irq_status(unsigned cluster) { return 0x040 + 4 * cluster; }
constexpr uint32_t apb_irq_mask(unsigned cluster) { return 0x060 + 4 * cluster; }

class Sim {
 public:
  static constexpr unsigned kResetCycles = 20;

  Sim(VerilatedContext &context, uint64_t seed, const std::string &waves);
  ~Sim();

  Env env;
  std::unique_ptr<Vfm_dut> dut;
  AxiDram dram{env};
  ApbHost apb{env};
  QChannel qchannel{env};
  IrqMonitor irq{env};
  Reference reference{env};
  uint64_t budget = 2000000;
  // Drives i_test_en, which is tied low in function
  bool test_en = false;

  // Called in every cycle with the ports as the agents see them
  std::function<void(const Vfm_dut &)> on_edge;

  void step();
  void run(uint64_t cycles);
  template <typename Done>
  void wait(Done done, uint64_t limit, const std::string &what) {
    const uint64_t start = env.cycle;
    while (!done()) {
      if (env.cycle - start >= limit) {
        throw TestFailure(format("%s did not happen within %llu cycles", what.c_str(),
                                 static_cast<unsigned long long>(limit)));
      }
      step();
    }
  }

  void assert_reset();
  void release_reset();
  void reset();

  ApbResult apb_access(bool write, uint32_t address, uint32_t data, uint32_t strobe = 0xF);
  uint32_t apb_read(uint32_t address);
  void apb_write(uint32_t address, uint32_t data);

  // Raises the first recorded error, if any
  void check_errors();

 private:
  VerilatedContext &context_;
  std::vector<Agent *> agents_;
#ifdef FM_WAVES
  std::unique_ptr<VerilatedFstC> waves_;
#endif
};

}  // namespace fmh

#endif
