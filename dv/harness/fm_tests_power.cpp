// Top-level power tests: Q-channel
#include "fm_test_util.h"

#include <algorithm>
#include <cmath>

namespace fmh {

namespace {

// Q-channel

constexpr unsigned kPowerMarks = 2;
constexpr uint32_t kPowerMark = 0x600D0000u;

constexpr uint32_t kAddiA0 = 0x00000513u;
constexpr uint32_t kRebootCode = 0x55;
constexpr uint32_t kPostedStoreIrq = 0x80000010u;

struct PowerProgram {
  uint32_t boots;
  uint32_t woken;
  uint32_t marks;
  uint32_t mode;
  uint32_t trap_cause;
  uint32_t reboot_code;
};

PowerProgram power_symbols(const ProgramRun &run) {
  const Program &program = run.program;
  return {program.symbol("power_boots"), program.symbol("power_woken"),      program.symbol("power_marks"),
          program.symbol("power_mode"),  program.symbol("power_trap_cause"), program.symbol("power_reboot_code")};
}

void wait_for_sleep(Sim &sim, const PowerProgram &symbols) {
  sim.wait(
      [&] {
        for (unsigned k = 0; k < kBuild.cores; ++k) {
          for (unsigned i = 0; i < kPowerMarks; ++i) {
            if (sim.dram.read32(symbols.marks + 4 * (kPowerMarks * k + i)) != kPowerMark + k) return false;
          }
        }
        return true;
      },
      400000, "the posted stores of every core");
  // The wait loads follow the stores within a few instructions
  sim.run(500);
}

QState answer(Sim &sim, unsigned cluster, uint64_t limit) {
  sim.wait([&] { return sim.qchannel.state(cluster) != QState::kRequest; }, limit, "a Q-channel answer");
  return sim.qchannel.state(cluster);
}

std::string test_qchannel_stop(Sim &sim, const Options &options) {
  sim.dram.settings.randomize(sim.env.random);
  sim.budget = 1000000;
  sim.reset();
  ProgramRun run(sim, program_path(options, "top/qchannel"), false);
  const PowerProgram symbols = power_symbols(run);
  run.boot(cluster_harts(0));
  wait_for_sleep(sim, symbols);

  const uint64_t requested = sim.env.cycle;
  sim.qchannel.request(0);
  if (answer(sim, 0, 20000) != QState::kStopped) throw TestFailure("a request with every core asleep was denied");
  const uint64_t accepted = sim.env.cycle - requested;
  if ((sim.apb_read(kApbQState) & 3) != 2) throw TestFailure("QSTATE does not show cluster 0 stopped");

  const uint64_t reads = sim.dram.reads_accepted();
  const uint64_t writes = sim.dram.writes_accepted();
  sim.run(300);
  if (sim.dram.reads_accepted() != reads || sim.dram.writes_accepted() != writes) {
    throw TestFailure("AXI traffic while the only running cluster is stopped");
  }

  // New code behind the boot path, which a cache that kept its lines over the
  // stop would miss
  sim.dram.write32(symbols.reboot_code, kAddiA0 | kRebootCode << 20);

  sim.qchannel.release(0);
  sim.wait([&] { return sim.qchannel.state(0) == QState::kRun; }, 2000, "QACCEPTn to rise after QREQn");
  if ((sim.apb_read(kApbQState) & 3) != 0) throw TestFailure("QSTATE does not show cluster 0 running");

  const uint32_t code = run.finish(400000);
  if (code != kRebootCode) {
    throw TestFailure(format("the program ended with code %u, the rewritten boot path gives %u", code, kRebootCode));
  }
  const uint32_t boots = sim.dram.read32(symbols.boots);
  if (boots != 2) throw TestFailure(format("cluster 0 booted %u times, expected 2", boots));
  return format("accepted %llu cycles after QREQn, rebooted into rewritten code",
                static_cast<unsigned long long>(accepted));
}

std::string test_qchannel_deny_event(Sim &sim, const Options &options) {
  sim.dram.settings.randomize(sim.env.random);
  sim.dram.hold_writes = true;
  sim.budget = 1000000;
  sim.reset();
  ProgramRun run(sim, program_path(options, "top/qchannel"), false);
  const PowerProgram symbols = power_symbols(run);
  run.boot(cluster_harts(0));
  wait_for_sleep(sim, symbols);

  sim.qchannel.request(0);
  sim.run(200);
  if (sim.qchannel.state(0) != QState::kRequest) {
    throw TestFailure(format("answered %s with posted stores still waiting for their responses",
                             qstate_name(sim.qchannel.state(0))));
  }
  sim.apb_write(apb_doorbell(0), 1);
  if (answer(sim, 0, 5000) != QState::kDenied) throw TestFailure("a doorbell during the drain did not deny the request");
  if ((sim.apb_read(kApbQState) & 3) != 3) throw TestFailure("QSTATE does not show cluster 0 denied");

  sim.dram.hold_writes = false;
  sim.wait([&] { return sim.dram.idle(); }, 20000, "the held write responses");
  sim.qchannel.release(0);
  sim.wait([&] { return sim.qchannel.state(0) == QState::kRun; }, 2000, "QDENY to fall after QREQn");

  const uint32_t code = run.finish(400000);
  if (code != 0) throw TestFailure(format("the program ended with code %u", code));
  const uint32_t boots = sim.dram.read32(symbols.boots);
  const uint32_t woken = sim.dram.read32(symbols.woken);
  if (boots != 1) throw TestFailure(format("cluster 0 booted %u times after a denied request", boots));
  if (!(woken & 1)) throw TestFailure(format("core 0 saw doorbell bits 0x%x, expected bit 0", woken));
  return "denied by the doorbell, core 0 woke afterwards";
}

std::string test_qchannel_deny_error(Sim &sim, const Options &options) {
  sim.dram.settings.randomize(sim.env.random);
  sim.dram.add_error_range(kSlvErrBase, kErrorWindow, kAxiSlvErr);
  sim.dram.hold_writes = true;
  sim.dram.hold_okay_writes = true;
  sim.budget = 1000000;
  sim.reset();
  ProgramRun run(sim, program_path(options, "top/qchannel"), false);
  const PowerProgram symbols = power_symbols(run);
  sim.dram.write32(symbols.mode, 1);
  run.boot(cluster_harts(0));
  wait_for_sleep(sim, symbols);

  sim.qchannel.request(0);
  sim.run(200);
  if (sim.qchannel.state(0) != QState::kRequest) {
    throw TestFailure(format("answered %s with posted stores still waiting for their responses",
                             qstate_name(sim.qchannel.state(0))));
  }
  sim.dram.hold_writes = false;
  if (answer(sim, 0, 5000) != QState::kDenied) {
    throw TestFailure("a posted store failing during the drain did not deny the request");
  }
  sim.dram.hold_okay_writes = false;
  sim.wait([&] { return sim.dram.idle(); }, 20000, "the held write responses");
  sim.qchannel.release(0);
  sim.wait([&] { return sim.qchannel.state(0) == QState::kRun; }, 2000, "QDENY to fall after QREQn");

  // The handler is fetched from DRAM after the deny, so its store can land well after QDENY falls
  sim.wait([&] { return sim.dram.read32(symbols.trap_cause) != 0; }, 20000, "the handler's store of mcause");
  const uint32_t cause = sim.dram.read32(symbols.trap_cause);
  if (cause != kPostedStoreIrq) throw TestFailure(format("core 0 took mcause 0x%08x, expected 0x%08x", cause,
                                                         kPostedStoreIrq));
  sim.apb_write(apb_doorbell(0), 1);
  const uint32_t code = run.finish(400000);
  if (code != 0) throw TestFailure(format("the program ended with code %u", code));
  if (sim.dram.read32(symbols.boots) != 1) throw TestFailure("cluster 0 rebooted after a denied request");
  return "denied by the failed store's interrupt, which core 0 then took";
}

std::string test_qchannel_power_request(Sim &sim, const Options &options) {
  sim.dram.settings.randomize(sim.env.random);
  sim.budget = 1000000;
  sim.reset();
  ProgramRun run(sim, program_path(options, "top/qchannel"), false);
  const PowerProgram symbols = power_symbols(run);
  run.boot(cluster_harts(0));
  wait_for_sleep(sim, symbols);

  sim.apb_write(kApbPowerReq, 1);
  sim.wait([&] { return sim.qchannel.active(0); }, 16, "QACTIVE after POWER_REQ");
  const uint64_t requested = sim.env.cycle;
  sim.qchannel.request(0);
  if (answer(sim, 0, 64) != QState::kDenied) throw TestFailure("a request with POWER_REQ set was accepted");
  const uint64_t denied = sim.env.cycle - requested;
  sim.qchannel.release(0);
  sim.wait([&] { return sim.qchannel.state(0) == QState::kRun; }, 2000, "QDENY to fall after QREQn");

  sim.apb_write(kApbPowerReq, 0);
  sim.qchannel.request(0);
  if (answer(sim, 0, 20000) != QState::kStopped) throw TestFailure("a request after POWER_REQ cleared was denied");
  sim.qchannel.release(0);
  sim.wait([&] { return sim.qchannel.state(0) == QState::kRun; }, 2000, "QACCEPTn to rise after QREQn");

  const uint32_t code = run.finish(400000);
  if (code != 0) throw TestFailure(format("the program ended with code %u", code));
  const uint32_t boots = sim.dram.read32(symbols.boots);
  if (boots != 2) throw TestFailure(format("cluster 0 booted %u times, expected 2", boots));
  return format("denied %llu cycles after QREQn with POWER_REQ set, then stopped and rebooted",
                static_cast<unsigned long long>(denied));
}



const RegisterTests registered({
    {"qchannel_stop", false, test_qchannel_stop},
    {"qchannel_deny_event", false, test_qchannel_deny_event},
    {"qchannel_deny_error", false, test_qchannel_deny_error},
    {"qchannel_power_request", false, test_qchannel_power_request},
});

}  // namespace

}  // namespace fmh
