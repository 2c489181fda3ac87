// Top-level reset tests: an access in every cycle around the end of a reset
#include "fm_debugger.h"
#include "fm_test_util.h"

namespace fmh {

namespace {

// Interface specification, Reset timing: counted from the first cycle in
// which the reset seen at the ports has ended, the unit resets of a cluster
// are released 2 cycles later after the block reset (cycle E+2) and after
// ndmreset, and 4 cycles after QREQn rises on a Q-channel exit (X+4), where
// QACCEPTn rises in X+2. Each access is made in every cycle from the first
// one after the reset to kSkewMargin cycles past the unit resets.
constexpr unsigned kBlockResetSkew = 2;
constexpr unsigned kNdmresetSkew = 2;
constexpr unsigned kExitSkew = 4;
constexpr unsigned kExitAcceptRise = 2;
constexpr unsigned kSkewMargin = 4;

constexpr uint32_t kModePark = 2;
constexpr uint32_t kBusWordOffset = 0x7E00;
constexpr uint32_t kStopRegionOffset = 0x3000;
constexpr uint32_t kStopPattern = 0x51A70000u;
constexpr uint64_t kAvailableLimit = 20000;

enum class Access { kHostRegister, kDoorbell, kDebug, kBus, kQChannel };
constexpr Access kAccesses[] = {Access::kHostRegister, Access::kDoorbell, Access::kDebug, Access::kBus,
                                Access::kQChannel};

const char *access_name(Access access) {
  switch (access) {
    case Access::kHostRegister:
      return "host register read";
    case Access::kDoorbell:
      return "doorbell write";
    case Access::kDebug:
      return "debug access";
    case Access::kBus:
      return "system bus read";
    case Access::kQChannel:
      return "Q-channel request";
  }
  return "?";
}

uint32_t tcdm_base(unsigned cluster) { return kTcdmBase + cluster * kTcdmStride; }
uint32_t all_harts() { return (1u << kBuild.harts()) - 1; }

// Tally of the outcomes, for the result line
struct Outcomes {
  unsigned accesses = 0;
  unsigned bus_errors = 0;
  unsigned refused_commands = 0;
  unsigned accepts = 0;
  unsigned denies = 0;

  std::string text() const {
    return format("%u accesses (%u bus reads answered with an error, %u commands refused, %u stops accepted, %u "
                  "denied)",
                  accesses, bus_errors, refused_commands, accepts, denies);
  }
};

// APB reads and writes that must complete normally from the first cycle
void host_register_read(Sim &sim, uint32_t expected_boot, const char *when) {
  const ApbResult result = sim.apb_access(false, kApbBootAddr, 0);
  if (result.error || result.data != expected_boot) {
    throw TestFailure(format("BOOT_ADDR read %s gave 0x%08x (PSLVERR %u), expected 0x%08x", when, result.data,
                             result.error, expected_boot));
  }
  const uint32_t id = sim.apb_read(kApbId);
  if (id != kApbIdValue) throw TestFailure(format("ID read %s gave 0x%08x", when, id));
}

void doorbell_write(Sim &sim, unsigned cluster, const char *when) {
  const ApbResult result = sim.apb_access(true, apb_doorbell(cluster), 1u << 7);
  if (result.error) throw TestFailure(format("DOORBELL[%u] write %s answered with PSLVERR", cluster, when));
}

// A system bus read of a word written before the reset. Shared memory keeps
// its contents, so the read returns that word or, while the cluster is
// still in reset, an error.
void bus_read(Debugger &debugger, uint32_t address, uint32_t expected, Outcomes &outcomes, const char *when) {
  uint32_t value = 0;
  const unsigned error = debugger.sb_read(address, value);
  if (error == 2) {
    ++outcomes.bus_errors;
    return;
  }
  if (error != 0 || value != expected) {
    throw TestFailure(format("system bus read of 0x%08x %s gave sberror %u and 0x%08x, expected 0x%08x or sberror 2",
                             address, when, error, value, expected));
  }
}

// A Q-channel request may be accepted or denied, but must be answered, and
// the cluster must run again after QREQn rises
void qchannel_probe(Sim &sim, unsigned cluster, Outcomes &outcomes, const char *when) {
  sim.qchannel.request(cluster);
  const QState answer = qchannel_answer(sim, cluster, 20000);
  if (answer != QState::kStopped && answer != QState::kDenied) {
    throw TestFailure(format("Q-channel request %s ended in %s", when, qstate_name(answer)));
  }
  ++(answer == QState::kStopped ? outcomes.accepts : outcomes.denies);
  qchannel_release(sim, cluster);
}

// A dpc read of a hart with a halt request while its cluster leaves reset.
// It is refused with cmderr 4 until the hart is available, and otherwise
// reads the boot address, where the hart then halts.
void dpc_probe(Debugger &debugger, unsigned hart, uint32_t entry, Outcomes &outcomes, const char *when) {
  debugger.write(kDmCommand, kAarSize32 | kTransfer | kCsrDpc);
  const unsigned error = debugger.wait_command();
  if (error == kCmdErrHaltResume) {
    ++outcomes.refused_commands;
    debugger.clear_cmderr();
  } else if (error != kCmdErrNone || debugger.read(kDmData0) != entry) {
    throw TestFailure(format("a dpc read %s gave cmderr %u and 0x%08x, expected cmderr 4 or 0x%08x", when, error,
                             debugger.read(kDmData0), entry));
  }
  debugger.wait_status(kAllHalted, format("no halt of hart %u at the boot address", hart));
  if (debugger.read_register(kCsrDpc) != entry) throw TestFailure(format("dpc of hart %u after its halt", hart));
  debugger.clear_halt(hart);
  debugger.resume(hart);
}

// The cluster under reset, a hart of it with a halt request, its boot
// address and a shared-memory word written before the reset
struct Target {
  unsigned cluster;
  unsigned hart;
  uint32_t entry;
  uint32_t bus_word;
  uint32_t bus_value;
};

// One access of the ndmreset and Q-channel exit sweeps, which reset one
// cluster while the debug module and the host registers stay up
void probe_after_cluster_reset(Sim &sim, Debugger &debugger, Access access, const Target &target,
                               Outcomes &outcomes, const char *when) {
  switch (access) {
    case Access::kHostRegister:
      host_register_read(sim, target.entry, when);
      break;
    case Access::kDoorbell:
      doorbell_write(sim, target.cluster, when);
      break;
    case Access::kDebug:
      dpc_probe(debugger, target.hart, target.entry, outcomes, when);
      break;
    case Access::kBus:
      bus_read(debugger, target.bus_word, target.bus_value, outcomes, when);
      break;
    case Access::kQChannel:
      qchannel_probe(sim, target.cluster, outcomes, when);
      break;
  }
}

// Requests stops until one is accepted, for a cluster whose cores are on
// their way to WFI
void stop(Sim &sim, unsigned cluster) {
  for (unsigned attempt = 0; attempt < 20; ++attempt) {
    if (qchannel_request(sim, cluster) == QState::kStopped) return;
    qchannel_release(sim, cluster);
    sim.run(1000);
  }
  throw TestFailure(format("cluster %u denied every stop request", cluster));
}

void wait_available(Sim &sim, Debugger &debugger, unsigned hart) {
  debugger.select(hart);
  sim.wait([&] { return !(debugger.status() & kAllUnavail); }, kAvailableLimit,
           format("hart %u to read as available", hart));
}

// Block reset: every access in every cycle after the reset ends. The debug
// module is reset too, so its access is the dmactive write that must come
// first, and a halt request cannot survive the reset.
void sweep_block_reset(Sim &sim, Outcomes &outcomes) {
  Debugger debugger(sim);
  const unsigned last = kBuild.clusters - 1;
  const uint32_t bus_word = tcdm_base(0) + kBusWordOffset;
  const uint32_t bus_value = 0xB10C0000u | (sim.env.random.word() & 0xFFFF);
  debugger.activate();
  if (debugger.sb_write(bus_word, bus_value)) throw TestFailure("the system bus write before the resets failed");

  for (Access access : kAccesses) {
    for (unsigned delay = 0; delay <= kBlockResetSkew + kSkewMargin; ++delay) {
      const std::string when = format("%u cycles after the block reset", delay);
      sim.assert_reset();
      sim.run(Sim::kResetCycles);
      sim.release_reset();
      sim.run(delay);
      switch (access) {
        case Access::kHostRegister:
          host_register_read(sim, kDramBase, when.c_str());
          break;
        case Access::kDoorbell:
          doorbell_write(sim, last, when.c_str());
          break;
        case Access::kDebug:
          debugger.write(kDmControl, kDmActive);
          if (!(debugger.read(kDmControl) & kDmActive)) {
            throw TestFailure(format("dmactive written %s does not read back set", when.c_str()));
          }
          break;
        case Access::kBus:
          debugger.activate();
          bus_read(debugger, bus_word, bus_value, outcomes, when.c_str());
          break;
        case Access::kQChannel:
          qchannel_probe(sim, last, outcomes, when.c_str());
          break;
      }
      ++outcomes.accesses;
    }
  }
}

// ndmreset: the harts of every cluster park in WFI, and the last one has a
// halt request, so it halts at BOOT_ADDR when its cluster leaves reset. A
// command to it is refused with cmderr 4 until then.
void sweep_ndmreset(Sim &sim, const Options &options, Outcomes &outcomes) {
  Debugger debugger(sim);
  debugger.activate();
  ProgramRun run(sim, program_path(options, "top/debug_target"), false);
  const uint32_t mode = kModePark;
  run.preload(run.program.symbol("debug_mode"), &mode, sizeof(mode));
  const uint32_t entry = run.program.image.entry;
  run.boot(all_harts());

  const unsigned last = kBuild.harts() - 1;
  const unsigned last_cluster = kBuild.clusters - 1;
  const uint32_t bus_word = tcdm_base(0) + kBusWordOffset;
  const uint32_t bus_value = 0x0DB00000u | (sim.env.random.word() & 0xFFFF);
  if (debugger.sb_write(bus_word, bus_value)) throw TestFailure("the system bus write before the resets failed");

  for (Access access : kAccesses) {
    for (unsigned delay = 0; delay <= kNdmresetSkew + kSkewMargin; ++delay) {
      const std::string when = format("%u cycles after ndmreset cleared", delay);
      const bool halting = access == Access::kDebug;
      if (halting) debugger.request_halt(last);
      debugger.set_ndmreset(true, halting ? kHaltReq : 0);
      sim.run(8);
      debugger.set_ndmreset(false, halting ? kHaltReq : 0);
      sim.run(delay);
      const Target reset_target{last_cluster, last, entry, bus_word, bus_value};
      probe_after_cluster_reset(sim, debugger, access, reset_target, outcomes, when.c_str());
      ++outcomes.accesses;
      for (unsigned c = 0; c < kBuild.clusters; ++c) wait_available(sim, debugger, c * kBuild.cores);
    }
  }
}

// Q-channel exit: the last cluster is stopped and restarted while every
// other core loads from its shared memory without pause. Each load returns
// the pattern or faults (counted by the program), and the accesses of the
// sweep are made after QREQn rises.
void sweep_qchannel_exit(Sim &sim, const Options &options, Outcomes &outcomes, uint64_t &remote_loads) {
  Debugger debugger(sim);
  debugger.activate();
  ProgramRun run(sim, program_path(options, "top/mesh_stop"), false);
  const Program &program = run.program;
  const uint32_t entry = program.image.entry;
  const unsigned target = kBuild.clusters - 1;
  const unsigned target_hart = target * kBuild.cores;
  const unsigned loaders = target * kBuild.cores;
  const uint32_t records = program.symbol("stop_records");
  const uint32_t checked = program.symbol("stop_target_checked");
  auto total = [&](unsigned field) {
    uint64_t sum = 0;
    for (unsigned hart = 0; hart < loaders; ++hart) sum += sim.dram.read32(records + 16 * hart + 4 * field);
    return sum;
  };
  const uint32_t bus_word = tcdm_base(target) + kStopRegionOffset;
  run.boot(all_harts());
  sim.wait([&] { return sim.dram.read32(program.symbol("stop_target_ready")) != 0; }, 400000,
           "the target cluster's region");
  sim.wait([&] { return total(0) >= 16 * loaders; }, 400000, "remote loads from every loader");

  for (Access access : kAccesses) {
    for (unsigned delay = 0; delay <= kExitSkew + kSkewMargin; ++delay) {
      const std::string when = format("%u cycles after QREQn rose", delay);
      stop(sim, target);
      const bool halting = access == Access::kDebug;
      if (halting) debugger.request_halt(target_hart);
      sim.dram.write32(checked, 0);
      const uint64_t exit = sim.env.cycle;
      sim.qchannel.release(target);
      sim.run(delay);
      if (access == Access::kQChannel) {
        sim.wait([&] { return sim.qchannel.state(target) == QState::kRun; }, 2000, "QACCEPTn to rise");
      }
      const Target restart_target{target, target_hart, entry, bus_word, kStopPattern};
      probe_after_cluster_reset(sim, debugger, access, restart_target, outcomes, when.c_str());
      ++outcomes.accesses;
      if (access != Access::kQChannel) {
        sim.wait([&] { return sim.qchannel.state(target) == QState::kRun; }, 2000, "QACCEPTn to rise");
        if (sim.qchannel.last_change(target) != exit + kExitAcceptRise) {
          throw TestFailure(format("QACCEPTn rose %llu cycles after QREQn, expected %u",
                                   static_cast<unsigned long long>(sim.qchannel.last_change(target) - exit),
                                   kExitAcceptRise));
        }
      }
      sim.wait([&] { return sim.dram.read32(checked) != 0; }, 400000,
               "the target cluster's check of its region after the restart");
      const uint64_t loads = total(0);
      sim.wait([&] { return total(0) >= loads + loaders; }, 100000, "remote loads after the restart");
    }
  }

  sim.dram.write32(program.symbol("stop_release"), 1);
  run.finish_passed(400000);
  if (total(2) != 0) {
    throw TestFailure(format("%llu remote loads returned a wrong value", static_cast<unsigned long long>(total(2))));
  }
  remote_loads = total(0);
}

std::string test_reset_skew(Sim &sim, const Options &options) {
  start(sim, 6000000);
  Outcomes outcomes;
  uint64_t remote_loads = 0;
  sweep_block_reset(sim, outcomes);
  sweep_ndmreset(sim, options, outcomes);
  sweep_qchannel_exit(sim, options, outcomes, remote_loads);
  return format("cycles 0 to %u after the block reset and ndmreset, 0 to %u after QREQn rose: %s, %llu remote loads, "
                "cycles=%llu",
                kBlockResetSkew + kSkewMargin, kExitSkew + kSkewMargin, outcomes.text().c_str(),
                static_cast<unsigned long long>(remote_loads), static_cast<unsigned long long>(sim.env.cycle));
}

const RegisterTests registered({
    {"reset_skew", false, test_reset_skew},
});

}  // namespace

}  // namespace fmh
