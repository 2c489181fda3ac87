// Top-level power tests: Q-channel, barrier sleep and WFI
#include "fm_nlu_model.h"
#include "fm_test_util.h"

#include <algorithm>
#include <cmath>
#include <map>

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

std::string test_qchannel_stop(Sim &sim, const Options &options) {
  start(sim, 1000000);
  ProgramRun run(sim, program_path(options, "top/qchannel"), false);
  const PowerProgram symbols = power_symbols(run);
  run.boot(cluster_harts(0));
  wait_for_sleep(sim, symbols);

  const uint64_t requested = sim.env.cycle;
  if (qchannel_request(sim, 0) != QState::kStopped) throw TestFailure("a request with every core asleep was denied");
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

  qchannel_release(sim, 0);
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
  sim.dram.hold_writes = true;
  start(sim, 1000000);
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
  if (qchannel_answer(sim, 0, 5000) != QState::kDenied) {
    throw TestFailure("a doorbell during the drain did not deny the request");
  }
  if ((sim.apb_read(kApbQState) & 3) != 3) throw TestFailure("QSTATE does not show cluster 0 denied");

  sim.dram.hold_writes = false;
  sim.wait([&] { return sim.dram.idle(); }, 20000, "the held write responses");
  qchannel_release(sim, 0);

  run.finish_passed(400000);
  const uint32_t boots = sim.dram.read32(symbols.boots);
  const uint32_t woken = sim.dram.read32(symbols.woken);
  if (boots != 1) throw TestFailure(format("cluster 0 booted %u times after a denied request", boots));
  if (!(woken & 1)) throw TestFailure(format("core 0 saw doorbell bits 0x%x, expected bit 0", woken));
  return "denied by the doorbell, core 0 woke afterwards";
}

// Error responses in the error window, with every write response held until
// the test lets them go
void hold_failing_stores(Sim &sim) {
  sim.dram.add_error_range(kSlvErrBase, kErrorWindow, kAxiSlvErr);
  sim.dram.hold_writes = true;
  sim.dram.hold_okay_writes = true;
}

// Requests a stop of cluster 0 while its failing stores are held, releases
// the error responses and expects a deny, then drains and leaves Q_STOP
void deny_on_failed_store(Sim &sim, const char *pending, const char *missed) {
  sim.qchannel.request(0);
  sim.run(200);
  if (sim.qchannel.state(0) != QState::kRequest) {
    throw TestFailure(format("answered %s with %s", qstate_name(sim.qchannel.state(0)), pending));
  }
  sim.dram.hold_writes = false;
  if (qchannel_answer(sim, 0, 5000) != QState::kDenied) throw TestFailure(missed);
  sim.dram.hold_okay_writes = false;
  sim.wait([&] { return sim.dram.idle(); }, 20000, "the held write responses");
  qchannel_release(sim, 0);
}

std::string test_qchannel_deny_error(Sim &sim, const Options &options) {
  hold_failing_stores(sim);
  start(sim, 1000000);
  ProgramRun run(sim, program_path(options, "top/qchannel"), false);
  const PowerProgram symbols = power_symbols(run);
  sim.dram.write32(symbols.mode, 1);
  run.boot(cluster_harts(0));
  wait_for_sleep(sim, symbols);

  deny_on_failed_store(sim, "posted stores still waiting for their responses",
                       "a posted store failing during the drain did not deny the request");

  // The handler is fetched from DRAM after the deny, so its store can land well after QDENY falls
  sim.wait([&] { return sim.dram.read32(symbols.trap_cause) != 0; }, 20000, "the handler's store of mcause");
  const uint32_t cause = sim.dram.read32(symbols.trap_cause);
  if (cause != kPostedStoreIrq) throw TestFailure(format("core 0 took mcause 0x%08x, expected 0x%08x", cause,
                                                         kPostedStoreIrq));
  sim.apb_write(apb_doorbell(0), 1);
  run.finish_passed(400000);
  if (sim.dram.read32(symbols.boots) != 1) throw TestFailure("cluster 0 rebooted after a denied request");
  return "denied by the failed store's interrupt, which core 0 then took";
}

std::string test_qchannel_power_request(Sim &sim, const Options &options) {
  start(sim, 1000000);
  ProgramRun run(sim, program_path(options, "top/qchannel"), false);
  const PowerProgram symbols = power_symbols(run);
  run.boot(cluster_harts(0));
  wait_for_sleep(sim, symbols);

  sim.apb_write(kApbPowerReq, 1);
  sim.wait([&] { return sim.qchannel.active(0); }, 16, "QACTIVE after POWER_REQ");
  const uint64_t requested = sim.env.cycle;
  if (qchannel_request(sim, 0, 64) != QState::kDenied) throw TestFailure("a request with POWER_REQ set was accepted");
  const uint64_t denied = sim.env.cycle - requested;
  qchannel_release(sim, 0);

  sim.apb_write(kApbPowerReq, 0);
  if (qchannel_request(sim, 0) != QState::kStopped) throw TestFailure("a request after POWER_REQ cleared was denied");
  qchannel_release(sim, 0);

  run.finish_passed(400000);
  const uint32_t boots = sim.dram.read32(symbols.boots);
  if (boots != 2) throw TestFailure(format("cluster 0 booted %u times, expected 2", boots));
  return format("denied %llu cycles after QREQn with POWER_REQ set, then stopped and rebooted",
                static_cast<unsigned long long>(denied));
}

// Barrier sleep and release

constexpr uint32_t kTileWords = 64;
constexpr unsigned kActivityUnits = 11;
constexpr unsigned kActivityVector = 4;
constexpr unsigned kActivityDma = 8;
constexpr uint32_t kBarrierDoorbell = 0x80;
constexpr uint64_t kSleepWindow = 2000;
constexpr unsigned kActivityWindow = 512;

uint32_t tile_hash(const std::vector<uint32_t> &pattern, uint32_t key) {
  uint32_t hash = 0;
  for (uint32_t word : pattern) hash = hash * 31 + word + key;
  return hash;
}

std::string test_power_barrier(Sim &sim, const Options &options, bool activity) {
  start(sim, 1000000);
  ProgramRun run(sim, program_path(options, "top/power_barrier"), false);
  const Program &program = run.program;
  const uint32_t key = sim.env.random.word() | 1;
  sim.dram.write32(program.symbol("power_key"), key);
  run.boot(cluster_harts(0));

  const unsigned cores = kBuild.cores;
  const unsigned last = cores - 1;
  const uint32_t arrived = program.symbol("power_arrived");
  const uint32_t released = program.symbol("power_released");
  auto count = [&](uint32_t marks) {
    unsigned set = 0;
    for (unsigned k = 0; k < cores; ++k) set += sim.dram.read32(marks + 4 * k) != 0;
    return set;
  };

  // Every core but the last arrives, and nobody may leave before the doorbell
  sim.wait([&] { return count(arrived) == last; }, 400000, "the arrival marks of the early cores");
  sim.run(kSleepWindow);
  if (count(released) != 0) {
    throw TestFailure(format("%u cores left the barrier with core %u still asleep on its doorbell",
                             count(released), last));
  }
  const uint64_t rung = sim.env.cycle;
  sim.apb_write(apb_doorbell(0), kBarrierDoorbell);
  sim.wait([&] { return count(released) == cores; }, 20000, "every core to leave the barrier");
  const uint64_t release = sim.env.cycle - rung;

  run.finish_passed(400000);
  const uint32_t doorbell = sim.dram.read32(program.symbol("power_doorbell"));
  if (doorbell != kBarrierDoorbell) {
    throw TestFailure(format("core %u read DOORBELL 0x%02x, the host wrote 0x%02x", last, doorbell, kBarrierDoorbell));
  }

  // Each core hashed its neighbour's tile after the release
  std::vector<uint32_t> pattern(kTileWords);
  sim.dram.read(program.symbol("tile_pattern"), pattern.data(), kTileWords * 4);
  for (unsigned k = 0; k < cores; ++k) {
    const unsigned neighbour = (k + 1) % cores;
    const uint32_t expected = tile_hash(pattern, key * (neighbour + 1));
    const uint32_t seen = sim.dram.read32(program.symbol("power_sums") + 4 * k);
    if (seen != expected) {
      throw TestFailure(format("core %u hashed core %u's tile to 0x%08x, expected 0x%08x", k, neighbour, seen,
                               expected));
    }
  }
  std::string details = format("every core out of the barrier %llu cycles after the doorbell (with the %u-cycle "
                               "counter window), %u tiles checked",
                               static_cast<unsigned long long>(release), kActivityWindow, cores);
  if (!activity) return details;

  // Sleeping cores, their vector units and the DMA count no enabled cycle in the window
  std::vector<uint32_t> counters(2 * kActivityUnits);
  sim.dram.read(program.symbol("power_activity"), counters.data(), counters.size() * 4);
  std::vector<unsigned> idle_units = {kActivityDma};
  for (unsigned k = 0; k < last; ++k) {
    idle_units.push_back(k);
    idle_units.push_back(kActivityVector + k);
  }
  std::string busy;
  for (unsigned unit : idle_units) {
    const uint32_t delta = counters[kActivityUnits + unit] - counters[unit];
    if (delta != 0) busy += format(" ACTIVITY[%u]+%u", unit, delta);
  }
  if (!busy.empty()) {
    throw TestFailure(format("idle units counted enabled cycles in a %u-cycle window at the barrier:%s",
                             kActivityWindow, busy.c_str()));
  }
  return details + format(", %zu idle units counted no cycle", idle_units.size());
}

// WFI and its wake-ups

enum class WakeMode : uint32_t { kDoorbell = 0, kInterrupt = 1, kBusError = 2, kMaskedError = 3 };

constexpr uint32_t kWakeDoorbell = 0x3C;
constexpr uint32_t kExternalIrq = 0x8000000Bu;
constexpr uint32_t kMipLocal16 = 1u << 16;
constexpr uint32_t kEventDoorbell = 1u << 9;
constexpr uint32_t kEventBusError = 1u << 11;

struct WakeRecord {
  uint32_t woken;
  uint32_t doorbell;
  uint32_t cause;
  uint32_t epc;
  uint32_t mip;
  uint32_t status;
};

class WakeProgram {
 public:
  WakeProgram(Sim &sim, const Options &options, WakeMode mode)
      : run(sim, program_path(options, "top/wfi_wake"), false), sim_(sim) {
    sim_.dram.write32(run.program.symbol("wfi_mode"), static_cast<uint32_t>(mode));
  }

  unsigned count(const char *marks) const {
    unsigned set = 0;
    for (unsigned k = 0; k < kBuild.cores; ++k) set += sim_.dram.read32(run.program.symbol(marks) + 4 * k) != 0;
    return set;
  }

  WakeRecord record(unsigned core) const {
    auto word = [&](const char *name) { return sim_.dram.read32(run.program.symbol(name) + 4 * core); };
    return {word("wfi_woken"), word("wfi_doorbell"), word("wfi_cause"), word("wfi_epc"), word("wfi_mip"),
            word("wfi_status")};
  }

  void wait_for_sleep() {
    sim_.wait([&] { return count("wfi_marks") == kBuild.cores; }, 400000, "the sleep marks of every core");
    sim_.run(500);
  }

  ProgramRun run;

 private:
  Sim &sim_;
};

constexpr uint64_t kErrorLead = 1000;

std::string test_wfi(Sim &sim, const Options &options, WakeMode mode) {
  const bool error = mode == WakeMode::kBusError;
  if (error) hold_failing_stores(sim);
  start(sim, 1000000);
  WakeProgram program(sim, options, mode);
  program.run.boot(cluster_harts(0));
  program.wait_for_sleep();

  sim.run(kSleepWindow);
  if (program.count("wfi_woken") != 0) {
    throw TestFailure(format("%u cores left WFI with no wake cause", program.count("wfi_woken")));
  }
  const uint64_t woken_at = sim.env.cycle;
  if (error) {
    // The OKAY responses stay held long enough for the error responses to
    // go first, and are then released, because a core's flag store cannot
    // issue while 16 held writes fill every AXI write ID.
    sim.dram.hold_writes = false;
    sim.run(kErrorLead);
    sim.dram.hold_okay_writes = false;
  } else {
    sim.apb_write(apb_doorbell(0), kWakeDoorbell);
  }
  sim.wait([&] { return program.count("wfi_woken") == kBuild.cores; }, 20000, "every core to leave WFI");
  const uint64_t wake = sim.env.cycle - woken_at;

  program.run.finish_passed(400000);

  const uint32_t wfi_after = program.run.program.symbol("wfi_after");
  for (unsigned k = 0; k < kBuild.cores; ++k) {
    const WakeRecord seen = program.record(k);
    const uint32_t cause = mode == WakeMode::kDoorbell ? 0 : error ? kPostedStoreIrq : kExternalIrq;
    // The program disables interrupts in the instruction after the WFI, so a late trap is no trap
    if (cause != 0 && seen.cause == 0) {
      throw TestFailure(format("core %u left WFI on the wake cause of cycle %llu and ran on without taking its "
                               "pending enabled interrupt (mcause 0x%08x)",
                               k, static_cast<unsigned long long>(woken_at), cause));
    }
    if (seen.cause != cause) throw TestFailure(format("core %u took mcause 0x%08x, expected 0x%08x", k, seen.cause, cause));
    if (mode != WakeMode::kDoorbell && seen.epc != wfi_after) {
      throw TestFailure(format("core %u trapped with mepc 0x%08x, expected 0x%08x after the WFI", k, seen.epc,
                               wfi_after));
    }
    const uint32_t doorbell = error ? 0 : kWakeDoorbell;
    if (seen.doorbell != doorbell) {
      throw TestFailure(format("core %u read DOORBELL 0x%02x, expected 0x%02x", k, seen.doorbell, doorbell));
    }
    const uint32_t event = error ? kEventBusError : kEventDoorbell;
    if (!(seen.status & event)) {
      throw TestFailure(format("core %u read EVT_STATUS 0x%03x without bit 0x%03x", k, seen.status, event));
    }
  }
  return format("every core woke %llu cycles after the %s", static_cast<unsigned long long>(wake),
                error ? "error responses were released" : "doorbell write");
}

// A failed DRAM store of a core in WFI, answered during the drain

std::string test_power_store_error(Sim &sim, const Options &options) {
  hold_failing_stores(sim);
  start(sim, 1000000);
  WakeProgram program(sim, options, WakeMode::kMaskedError);
  program.run.boot(cluster_harts(0));
  program.wait_for_sleep();

  deny_on_failed_store(sim, "the failing stores still outstanding",
                       "a store failing during the drain, with its interrupt disabled, did not deny the request");

  // WFI may or may not end on a disabled interrupt, so the doorbell makes sure
  sim.apb_write(apb_doorbell(0), kWakeDoorbell);
  program.run.finish_passed(400000);
  for (unsigned k = 0; k < kBuild.cores; ++k) {
    const WakeRecord seen = program.record(k);
    if (seen.cause != 0) throw TestFailure(format("core %u took mcause 0x%08x with mie clear", k, seen.cause));
    if (!(seen.mip & kMipLocal16)) {
      throw TestFailure(format("core %u read mip 0x%08x after its store failed, bit 16 clear", k, seen.mip));
    }
    if (!(seen.status & kEventBusError)) {
      throw TestFailure(format("core %u read EVT_STATUS 0x%03x after its store failed, bit 11 clear", k, seen.status));
    }
  }
  return format("denied with %u failing stores, every core woke with mip bit 16 set", kBuild.cores);
}

// Host fetch enable in the first cycle after a Q-channel exit

std::string test_qchannel_fetch_enable(Sim &sim, const Options &options) {
  start(sim, 1000000);
  ProgramRun run(sim, program_path(options, "top/qchannel"), false);
  const PowerProgram symbols = power_symbols(run);
  run.boot(cluster_harts(0));
  wait_for_sleep(sim, symbols);

  if (qchannel_request(sim, 0) != QState::kStopped) throw TestFailure("a request with every core asleep was denied");

  // The harts stay in reset through the exit, so nothing may fetch until FETCH_EN is set again
  sim.apb_write(kApbFetchEn, 0);
  sim.dram.write32(symbols.reboot_code, kAddiA0 | kRebootCode << 20);
  const uint64_t released = sim.env.cycle;
  qchannel_release(sim, 0);
  const uint64_t exited = sim.env.cycle;
  sim.apb.start(true, kApbFetchEn, cluster_harts(0));
  sim.wait([&] { return !sim.apb.busy(); }, ApbHost::kTimeout + 4, "the FETCH_EN write after the exit");
  if (sim.apb.result().error) throw TestFailure("the FETCH_EN write after the exit was answered with PSLVERR");
  const uint64_t enabled = sim.env.cycle;

  for (const AxiDram::ReadRecord &read : sim.dram.reads_since_reset()) {
    if (read.cycle >= released && read.cycle < enabled) {
      throw TestFailure(format("read of 0x%08x at cycle %llu, before FETCH_EN was set again", read.address,
                               static_cast<unsigned long long>(read.cycle)));
    }
  }
  sim.wait(
      [&] {
        const auto &reads = sim.dram.reads_since_reset();
        return !reads.empty() && reads.back().cycle >= enabled;
      },
      2000, "the first fetch after FETCH_EN");
  const auto &reads = sim.dram.reads_since_reset();
  auto first = std::find_if(reads.begin(), reads.end(), [&](const AxiDram::ReadRecord &r) { return r.cycle >= enabled; });
  const uint32_t boot = run.program.image.entry;
  if (!(first->address <= boot && boot < first->address + first->beats * AxiDram::kBusBytes)) {
    throw TestFailure(format("first read after FETCH_EN is at 0x%08x (%u beats), boot address 0x%08x", first->address,
                             first->beats, boot));
  }

  const uint32_t code = run.finish(400000);
  if (code != kRebootCode) {
    throw TestFailure(format("the program ended with code %u, the rewritten boot path gives %u", code, kRebootCode));
  }
  const uint32_t boots = sim.dram.read32(symbols.boots);
  if (boots != 2) throw TestFailure(format("cluster 0 booted %u times, expected 2", boots));
  return format("FETCH_EN write started in the cycle after QACCEPTn rose and took %llu cycles, first fetch %llu "
                "cycles later",
                static_cast<unsigned long long>(enabled - exited),
                static_cast<unsigned long long>(first->cycle - enabled));
}

// Remote accesses into a stopped cluster

constexpr uint32_t kRemoteLoadWord = 0x5EED0001u;
constexpr uint32_t kRemoteStoreWord = 0x5EED0002u;
constexpr uint32_t kLoadAccessFault = 5;
constexpr uint32_t kRemoteBase = kTcdmBase + 0x100;
constexpr uint32_t kDmaError = 2;

std::string test_power_remote(Sim &sim, const Options &options) {
  start(sim, 1000000);
  ProgramRun run(sim, program_path(options, "top/power_remote"), false);
  const Program &program = run.program;
  const uint32_t phase = program.symbol("remote_phase");
  const uint32_t boots = program.symbol("remote_boots");
  const uint32_t asleep = program.symbol("remote_asleep");
  auto all_asleep = [&](uint32_t times) {
    for (unsigned k = 0; k < kBuild.cores; ++k) {
      if (sim.dram.read32(asleep + 4 * k) != times) return false;
    }
    return true;
  };
  run.boot(cluster_harts(0) | 1u << kBuild.cores);

  sim.wait([&] { return all_asleep(1) && sim.dram.read32(phase) == 1; }, 400000, "both clusters to settle");
  sim.run(500);
  if (qchannel_request(sim, 0) != QState::kStopped) {
    throw TestFailure("cluster 0 denied a request with every core asleep");
  }

  bool active = false;
  sim.apb_write(apb_doorbell(1), 1);
  sim.wait(
      [&] {
        active |= sim.qchannel.active(0);
        return sim.dram.read32(phase) == 2;
      },
      100000, "cluster 1 to finish its accesses into the stopped cluster");
  if (sim.qchannel.state(0) != QState::kStopped) throw TestFailure("cluster 0 left Q_STOPPED under remote accesses");
  sim.dram.cover["remote_access_qactive"] += active;

  qchannel_release(sim, 0);
  sim.wait([&] { return sim.dram.read32(boots) == 2 && all_asleep(2); }, 100000, "cluster 0 to boot again");
  sim.apb_write(apb_doorbell(1), 1);
  run.finish_passed(100000);

  uint32_t results[9];
  sim.dram.read(program.symbol("remote_results"), results, sizeof(results));
  auto expect = [&](unsigned index, uint32_t value, const char *what) {
    if (results[index] != value) throw TestFailure(format("%s is 0x%08x, expected 0x%08x", what, results[index], value));
  };
  expect(0, kLoadAccessFault, "mcause of the load from the stopped cluster");
  expect(1, kRemoteBase, "mtval of the load from the stopped cluster");
  if (!(results[2] & kMipLocal16)) {
    throw TestFailure(format("mip is 0x%08x after a store into the stopped cluster, bit 16 clear", results[2]));
  }
  expect(3, kLoadAccessFault, "mcause of the vector load from the stopped cluster");
  expect(4, kRemoteBase, "mtval of the vector load from the stopped cluster");
  expect(5, 0, "vstart of the vector load from the stopped cluster");
  expect(6, kDmaError, "DESC_STATUS of a DMA read from the stopped cluster");
  expect(7, kRemoteLoadWord, "the first word of cluster 0 after its restart");
  expect(8, kRemoteStoreWord, "the word under the failed store after the restart");
  return format("load, vector load, store and DMA answered with errors, QACTIVE %s while stopped",
                active ? "rose" : "stayed low");
}

// Q-channel request against a queued LMUL 8 vexp and its chained store

constexpr uint32_t kCommandRun = 1;
constexpr uint32_t kCommandDump = 2;
constexpr uint32_t kCommandExit = 4;
constexpr unsigned kVectorOffsetLast = 120;
constexpr unsigned kVectorOffsetStep = 10;

std::string test_qchannel_vector(Sim &sim, const Options &options) {
  start(sim, 3000000);
  ProgramRun run(sim, program_path(options, "top/power_vector"), false);
  const Program &program = run.program;
  const uint32_t waits = program.symbol("vector_waits");
  const uint32_t boots = program.symbol("vector_boots");
  const uint32_t dumps = program.symbol("vector_dumps");

  // A Q7.8 row at most two below its maximum, so that no exponential rounds to zero
  const unsigned elements = kBuild.vlen() * 8 / 16;
  const int32_t top = static_cast<int32_t>(sim.env.random.range(0, 2048)) - 1024;
  std::vector<uint16_t> input(elements);
  std::vector<uint16_t> expected(elements);
  for (unsigned i = 0; i < elements; ++i) {
    input[i] = static_cast<uint16_t>(top - static_cast<int32_t>(sim.env.random.range(0, 512)));
    expected[i] = static_cast<uint16_t>(fm_nlu_op(FM_NLU_VEXP, input[i], static_cast<uint16_t>(top)));
  }
  sim.dram.write(program.symbol("vector_input"), input.data(), elements * 2);
  sim.dram.write32(program.symbol("vector_max"), static_cast<uint16_t>(top));
  run.boot(cluster_harts(0));

  // The core posts its boot and wait count right before each wait load
  auto asleep_after = [&](uint32_t before, const char *what) {
    sim.wait([&] { return sim.dram.read32(waits) != before; }, 200000, what);
    sim.run(300);
  };
  asleep_after(0, "core 0 to reach its first wait");

  unsigned accepts = 0;
  unsigned runs = 0;
  std::string offsets;
  std::vector<uint64_t> accept_latencies;
  for (unsigned offset = 0; offset <= kVectorOffsetLast; offset += kVectorOffsetStep, ++runs) {
    uint32_t before = sim.dram.read32(waits);
    sim.apb_write(apb_doorbell(0), kCommandRun);
    sim.run(offset);
    const uint64_t requested = sim.env.cycle;
    const QState state = qchannel_request(sim, 0);
    const uint64_t latency = sim.env.cycle - requested;
    const bool accepted = state == QState::kStopped;
    qchannel_release(sim, 0);
    ++sim.dram.cover[format("vector_q_offset_%03u_%s", offset, accepted ? "accept" : "deny")];
    offsets += format(" %u%c%llu", offset, accepted ? 'A' : 'D', static_cast<unsigned long long>(latency));
    if (accepted) {
      ++accepts;
      accept_latencies.push_back(latency);
      sim.wait([&] { return sim.dram.read32(boots) == accepts + 1; }, 200000, "core 0 to boot again");
      before = (accepts + 1) << 16;
      sim.wait([&] { return sim.dram.read32(waits) > before; }, 200000, "core 0 to wait again after its boot");
      sim.run(300);
    } else {
      asleep_after(before, "core 0 to wait again after the run");
    }

    // The result must be in shared memory whether the cluster stopped or not
    before = sim.dram.read32(waits);
    sim.apb_write(apb_doorbell(0), kCommandDump);
    sim.wait([&] { return sim.dram.read32(dumps) == runs + 1; }, 200000, "the dump of the result");
    asleep_after(before, "core 0 to wait again after the dump");
    std::vector<uint16_t> seen(elements);
    sim.dram.read(program.symbol("vector_dump") + runs * elements * 2, seen.data(), elements * 2);
    for (unsigned i = 0; i < elements; ++i) {
      if (seen[i] != expected[i]) {
        throw TestFailure(format("QREQn %u cycles after the run (%s): element %u of the stored vexp is 0x%04x, "
                                 "the model gives 0x%04x",
                                 offset, accepted ? "accepted" : "denied", i, seen[i], expected[i]));
      }
    }
  }

  // An accept slower than the one at the largest offset waited for vector work to drain
  if (!accept_latencies.empty()) {
    for (uint64_t latency : accept_latencies) sim.dram.cover["vector_q_accept_after_drain"] += latency > accept_latencies.back();
  }

  sim.apb_write(apb_doorbell(0), kCommandExit);
  run.finish_passed(200000);
  return format("%u runs, %u accepted, every store kept, offset/answer/latency:%s", runs, accepts,
                offsets.c_str());
}

// Last barrier arrival, DMA completion and Q-channel request in one cycle

constexpr uint32_t kSyncGo = 0x80;
constexpr uint32_t kSyncExit = 0x40;
constexpr unsigned kSyncDelays = 128;
constexpr unsigned kSyncNops = 4;
constexpr unsigned kSyncRecordBytes = 16;
constexpr unsigned kSyncRecords = 160;
constexpr unsigned kSyncBlockWords = 64;
constexpr uint32_t kEventBarrier0 = 1;
constexpr uint32_t kEventDma = 1u << 8;
constexpr uint32_t kDmaDone = 1;
constexpr unsigned kSyncRequestSpan = 16;

struct SyncRecord {
  unsigned delay;
  unsigned push_to_arrival;
  unsigned wake_to_arrival;
  bool completed_before;
  bool completed_after;
};

std::string test_qchannel_barrier_dma(Sim &sim, const Options &options) {
  start(sim, 3000000);
  ProgramRun run(sim, program_path(options, "top/power_barrier_dma"), false);
  const Program &program = run.program;
  const uint32_t waits = program.symbol("sync_waits");
  const uint32_t records = program.symbol("sync_records");
  run.boot(cluster_harts(0));

  std::vector<uint32_t> pattern(kSyncBlockWords);
  sim.dram.read(program.symbol("sync_block"), pattern.data(), kSyncBlockWords * 4);
  const uint32_t hash = tile_hash(pattern, 0);

  unsigned runs = 0;
  unsigned denies = 0;
  auto one_run = [&](unsigned delay, int request) {
    if (runs == kSyncRecords) throw TestFailure("the program has no record slot left");
    sim.wait([&] { return sim.dram.read32(waits) == runs + 1; }, 200000, "the last core to wait for its doorbell");
    sim.run(100);
    sim.apb_write(apb_doorbell(0), kSyncGo | delay);
    if (request >= 0) {
      sim.run(static_cast<uint64_t>(request));
      if (qchannel_request(sim, 0, 2000) != QState::kDenied) {
        throw TestFailure(format("delay %u: a request %d cycles after the doorbell was accepted with a core awake",
                                 delay, request));
      }
      ++denies;
      qchannel_release(sim, 0);
    }

    const uint32_t slot = records + runs * kSyncRecordBytes;
    sim.wait([&] { return sim.dram.read32(slot) && sim.dram.read32(slot + 4) && sim.dram.read32(slot + 8); }, 50000,
             "the record of the run");
    ++runs;
    const uint32_t times = sim.dram.read32(slot);
    const uint32_t statuses = sim.dram.read32(slot + 4);
    const uint32_t before = statuses & 0xFFF;
    const uint32_t after = statuses >> 12 & 0xFFF;
    const uint32_t descriptor = statuses >> 24 & 0x7F;
    if (before & kEventBarrier0) throw TestFailure(format("delay %u: barrier 0 released before the last arrival", delay));
    if (!(after & kEventBarrier0)) {
      throw TestFailure(format("delay %u: EVT_STATUS 0x%03x right after the last arrival, barrier 0 not released",
                               delay, after));
    }
    if (descriptor != kDmaDone) throw TestFailure(format("delay %u: DESC_STATUS %u, expected done", delay, descriptor));
    const uint32_t seen = sim.dram.read32(slot + 8);
    if (seen != hash) throw TestFailure(format("delay %u: the copied block hashes to 0x%08x, expected 0x%08x", delay, seen, hash));
    return SyncRecord{delay, times & 0xFFFF, times >> 16, (before & kEventDma) != 0, (after & kEventDma) != 0};
  };

  // Delays step by one loop pass first, then by single nops where the completion lies
  one_run(0, -1);
  std::map<unsigned, SyncRecord> by_offset;
  auto sweep = [&](unsigned delay) {
    const SyncRecord record = one_run(delay, -1);
    auto found = by_offset.find(record.push_to_arrival);
    if (found != by_offset.end() && (found->second.completed_before != record.completed_before ||
                                     found->second.completed_after != record.completed_after)) {
      throw TestFailure(format("arrival %u cycles after the push classified two ways, the timing is not repeatable",
                               record.push_to_arrival));
    }
    by_offset.emplace(record.push_to_arrival, record);
    return record;
  };
  // The band can be wider than one pass, so the nops start one pass before
  // the first arrival that saw the completion between its reads
  unsigned passes = 0;
  unsigned passes_after = 0;
  unsigned first_pass = kSyncDelays;
  for (unsigned delay = 0; delay < kSyncDelays && passes_after < 2; delay += kSyncNops) {
    const SyncRecord record = sweep(delay);
    if (!record.completed_before) passes = delay / kSyncNops;
    if (record.completed_after && first_pass == kSyncDelays) first_pass = delay / kSyncNops;
    passes_after += record.completed_before;
  }
  const unsigned low_pass = std::min(first_pass, passes);
  for (unsigned pass = low_pass == 0 ? 0 : low_pass - 1; pass <= passes + 1; ++pass) {
    for (unsigned nops = 1; nops < kSyncNops; ++nops) {
      if (pass * kSyncNops + nops < kSyncDelays) sweep(pass * kSyncNops + nops);
    }
  }

  // The offsets where the completion fell between the two status reads, with one on either side
  unsigned first = 0;
  unsigned last = 0;
  bool band = false;
  for (const auto &entry : by_offset) {
    if (!entry.second.completed_before && entry.second.completed_after) {
      if (!band) first = entry.first;
      last = entry.first;
      band = true;
    }
  }
  if (!band) throw TestFailure("no arrival fell between the reads around the completion, widen the delays");
  if (first == by_offset.begin()->first || last == by_offset.rbegin()->first) {
    throw TestFailure("the completion lies at the edge of the swept delays");
  }
  for (unsigned offset = first - 1; offset <= last + 1; ++offset) {
    auto found = by_offset.find(offset);
    if (found == by_offset.end()) throw TestFailure(format("arrival offset %u around the completion was not hit", offset));
    const SyncRecord &record = found->second;
    const bool inside = offset >= first && offset <= last;
    if (inside != (!record.completed_before && record.completed_after) ||
        (offset < first && record.completed_after) || (offset > last && !record.completed_before)) {
      throw TestFailure(format("arrival offset %u is out of order with the completion", offset));
    }
    ++sim.dram.cover[format("barrier_dma_arrival_%+d", static_cast<int>(offset) - static_cast<int>(first))];
  }

  // The same arrivals again, each with QREQn swept across the arrival
  for (unsigned offset = first; offset <= last; ++offset) {
    const SyncRecord &record = by_offset.at(offset);
    for (unsigned shift = 0; shift < kSyncRequestSpan; ++shift) {
      const SyncRecord again = one_run(record.delay, static_cast<int>(record.wake_to_arrival + shift));
      if (again.push_to_arrival != offset) {
        throw TestFailure(format("delay %u arrived %u cycles after the push, %u before", record.delay,
                                 again.push_to_arrival, offset));
      }
      ++sim.dram.cover[format("barrier_dma_request_%02u", shift)];
    }
  }

  sim.wait([&] { return sim.dram.read32(waits) == runs + 1; }, 200000, "the last core to wait for its doorbell");
  sim.apb_write(apb_doorbell(0), kSyncExit);
  run.finish_passed(200000);
  for (unsigned k = 0; k + 1 < kBuild.cores; ++k) {
    const uint32_t released = sim.dram.read32(program.symbol("sync_released") + 4 * k);
    if (released != runs) throw TestFailure(format("core %u was released %u times in %u runs", k, released, runs));
  }
  return format("%u runs, completion between the status reads at arrival offsets %u to %u, every offset from %u to "
                "%u hit, %u requests across those arrivals all denied",
                runs, first, last, first - 1, last + 1, denies);
}

// Accept and deny on every cluster in turn

constexpr uint32_t kClusterExit = 0x80;
constexpr uint64_t kQuietWindow = 300;

std::string test_qchannel_clusters(Sim &sim, const Options &options) {
  // The default AXI timing, because every cluster boots twice from DRAM
  sim.budget = 1000000;
  sim.reset();
  ProgramRun run(sim, program_path(options, "top/qchannel_clusters"), false);
  const Program &program = run.program;
  const uint32_t boots = program.symbol("cluster_boots");
  const uint32_t waits = program.symbol("cluster_waits");
  const uint32_t hashes = program.symbol("cluster_hashes");

  uint32_t fetch_mask = 0;
  for (unsigned c = 0; c < kBuild.clusters; ++c) fetch_mask |= 1u << (c * kBuild.cores);
  run.boot(fetch_mask);

  std::vector<uint32_t> expected_boots(kBuild.clusters, 1);
  std::vector<uint32_t> expected_hashes(kBuild.clusters, 0);
  auto wait_after = [&](unsigned c, uint32_t before, const char *what) {
    sim.wait([&] { return sim.dram.read32(waits + 4 * c) > before; }, 200000, what);
    sim.run(kQuietWindow);
  };
  for (unsigned c = 0; c < kBuild.clusters; ++c) wait_after(c, 0, "core 0 of every cluster to reach its wait");

  auto qstate = [&](unsigned c) { return sim.apb_read(kApbQState) >> (2 * c) & 3; };
  auto expect_qstate = [&](unsigned c, uint32_t state, const char *when) {
    for (unsigned other = 0; other < kBuild.clusters; ++other) {
      const uint32_t expected = other == c ? state : 0;
      if (qstate(other) != expected) {
        throw TestFailure(format("cluster %u %s: QSTATE shows %u for cluster %u, expected %u", c, when, qstate(other),
                                 other, expected));
      }
    }
  };

  // A running cluster folds the doorbell into its hash with its own boot count
  auto check_working = [&](unsigned c, const char *when) {
    const uint32_t value = sim.env.random.range(1, kClusterExit - 1);
    const uint32_t before = sim.dram.read32(waits + 4 * c);
    sim.apb_write(apb_doorbell(c), value);
    wait_after(c, before, "the answer to a doorbell");
    expected_hashes[c] = expected_hashes[c] * 31 + (value ^ expected_boots[c] << 8 ^ c << 16);
    const uint32_t seen_boots = sim.dram.read32(boots + 4 * c);
    const uint32_t seen_hash = sim.dram.read32(hashes + 4 * c);
    if (seen_boots != expected_boots[c]) {
      throw TestFailure(format("cluster %u %s: booted %u times, expected %u", c, when, seen_boots, expected_boots[c]));
    }
    if (seen_hash != expected_hashes[c]) {
      throw TestFailure(format("cluster %u %s: hash 0x%08x after doorbell 0x%02x, expected 0x%08x", c, when, seen_hash,
                               value, expected_hashes[c]));
    }
  };

  std::string latencies;
  for (unsigned c = 0; c < kBuild.clusters; ++c) {
    // POWER_REQ makes the cluster deny, and it must go on running untouched
    sim.apb_write(kApbPowerReq, 1u << c);
    sim.wait([&] { return sim.qchannel.active(c); }, 16, "QACTIVE after POWER_REQ");
    if (qchannel_request(sim, c, 64) != QState::kDenied) {
      throw TestFailure(format("cluster %u accepted a request with POWER_REQ set", c));
    }
    expect_qstate(c, 3, "denied");
    qchannel_release(sim, c);
    sim.apb_write(kApbPowerReq, 0);
    expect_qstate(c, 0, "after the deny");
    check_working(c, "after the deny");

    // With core 0 asleep in its wait load the cluster stops, stays quiet and boots again on the exit
    const uint64_t requested = sim.env.cycle;
    if (qchannel_request(sim, c) != QState::kStopped) {
      throw TestFailure(format("cluster %u denied a request with its only core asleep", c));
    }
    latencies += format(" %u:%llu", c, static_cast<unsigned long long>(sim.env.cycle - requested));
    expect_qstate(c, 2, "stopped");
    const uint64_t reads = sim.dram.reads_accepted();
    const uint64_t writes = sim.dram.writes_accepted();
    sim.run(kQuietWindow);
    if (sim.dram.reads_accepted() != reads || sim.dram.writes_accepted() != writes) {
      throw TestFailure(format("AXI traffic with cluster %u stopped and every other cluster asleep", c));
    }
    const uint32_t before = sim.dram.read32(waits + 4 * c);
    qchannel_release(sim, c);
    expect_qstate(c, 0, "after the exit");
    ++expected_boots[c];
    wait_after(c, before, "core 0 to boot and wait again after the exit");
    check_working(c, "after its restart");
  }

  sim.apb_write(apb_doorbell(0), kClusterExit);
  run.finish_passed(200000);
  for (unsigned c = 0; c < kBuild.clusters; ++c) {
    if (sim.dram.read32(boots + 4 * c) != 2) {
      throw TestFailure(format("cluster %u booted %u times, expected 2", c, sim.dram.read32(boots + 4 * c)));
    }
  }
  return format("cycles=%llu, %u clusters denied with POWER_REQ and kept their state, then stopped and rebooted, "
                "accept latency per cluster:%s, axi: %s",
                static_cast<unsigned long long>(sim.env.cycle), kBuild.clusters, latencies.c_str(),
                sim.dram.settings.describe().c_str());
}

// Last barrier arrival, DMA completion and QREQn fall lined up cycle by cycle

// What fm_dv_sync_monitor.sv reports for cluster 0 while a run is watched
struct SyncEvents {
  const uint64_t *cycle = nullptr;
  bool armed = false;
  std::vector<uint64_t> releases;
  std::vector<uint32_t> release_bits;
  std::vector<uint64_t> completions;
  std::vector<uint64_t> requests;

  void clear() {
    releases.clear();
    release_bits.clear();
    completions.clear();
    requests.clear();
  }
};

SyncEvents &sync_events() {
  static SyncEvents events;
  return events;
}

constexpr uint32_t kAlignExit = 0x80;
constexpr unsigned kAlignBlockWords = 16;
constexpr uint32_t kAlignRecordBytes = 16;
constexpr unsigned kAlignRecords = 64;
constexpr unsigned kAlignLatency = 8;
constexpr unsigned kAlignTries = 4;

// Offsets from the release of the DMA completion and of the QREQn fall
struct AlignCase {
  int completion;
  bool request;
  int fall;
};

struct AlignRun {
  int64_t release = 0;
  int64_t completion = 0;
  int64_t fall = 0;
  int64_t lag = 0;
};

std::string test_barrier_dma_align(Sim &sim, const Options &options) {
  SyncEvents &events = sync_events();
  events.cycle = &sim.env.cycle;

  // Fixed AXI timing, so that a run repeats to the cycle, and the DMA's
  // source block on a latency of its own, which moves the completion
  sim.dram.settings = AxiSettings{};
  sim.dram.settings.latency_min = kAlignLatency;
  sim.dram.settings.latency_max = kAlignLatency;
  sim.budget = 1500000;
  sim.reset();
  ProgramRun run(sim, program_path(options, "top/barrier_dma_align"), false);
  const Program &program = run.program;
  const uint32_t waits = program.symbol("align_waits");
  const uint32_t records = program.symbol("align_records");
  const uint32_t block = program.symbol("align_block");
  run.boot(cluster_harts(0));

  std::vector<uint32_t> pattern(kAlignBlockWords);
  sim.dram.read(block, pattern.data(), kAlignBlockWords * 4);
  const uint32_t hash = tile_hash(pattern, 0);

  unsigned runs = 0;
  unsigned latency = kAlignLatency;
  auto one_run = [&](unsigned delay, const char *what, int request_at) {
    if (runs == kAlignRecords) throw TestFailure("the program has no record slot left");
    sim.wait([&] { return sim.dram.read32(waits) == runs + 1; }, 200000, "the last core to wait for its doorbell");
    sim.run(100);
    sim.dram.clear_delay_ranges();
    sim.dram.add_delay_range(block, kAlignBlockWords * 4, latency, latency);

    events.clear();
    events.armed = true;
    sim.apb_write(apb_doorbell(0), delay);
    const uint64_t rung = sim.env.cycle;
    AlignRun result;
    if (request_at >= 0) {
      sim.run(static_cast<uint64_t>(request_at));
      if (qchannel_request(sim, 0, 2000) != QState::kDenied) {
        throw TestFailure(format("%s: a request with the last core awake was accepted", what));
      }
      qchannel_release(sim, 0);
    }
    sim.wait([&] { return sim.dram.read32(waits) == runs + 2; }, 50000, "the record of the run");
    events.armed = false;

    // One release of barrier 0, one completion and at most the one fall
    if (events.releases.size() != 1 || events.release_bits[0] != 1) {
      throw TestFailure(format("%s: %zu barrier releases in the run, expected barrier 0 once", what,
                               events.releases.size()));
    }
    if (events.completions.size() != 1) {
      throw TestFailure(format("%s: %zu DMA completions in the run, expected one", what, events.completions.size()));
    }
    if (events.requests.size() != (request_at >= 0 ? 1u : 0u)) {
      throw TestFailure(format("%s: QREQn fell %zu times in the run", what, events.requests.size()));
    }
    result.release = static_cast<int64_t>(events.releases[0] - rung);
    result.completion = static_cast<int64_t>(events.completions[0]) - static_cast<int64_t>(events.releases[0]);
    if (request_at >= 0) {
      result.fall = static_cast<int64_t>(events.requests[0]) - static_cast<int64_t>(events.releases[0]);
      result.lag = static_cast<int64_t>(events.requests[0] - rung) - request_at;
    }

    // The record: barrier 0 from the wait, a pushed descriptor that completed done, and the copied block
    const uint32_t slot = records + runs * kAlignRecordBytes;
    ++runs;
    const uint32_t woken = sim.dram.read32(slot);
    const uint32_t id = sim.dram.read32(slot + 4);
    const uint32_t status = sim.dram.read32(slot + 8);
    const uint32_t seen = sim.dram.read32(slot + 12);
    if (woken != kEventBarrier0) throw TestFailure(format("%s: the barrier wait returned 0x%03x", what, woken));
    if (id > 7) throw TestFailure(format("%s: PUSH returned 0x%08x", what, id));
    if (status != kDmaDone) throw TestFailure(format("%s: DESC_STATUS %u, expected done", what, status));
    if (seen != hash) {
      throw TestFailure(format("%s: the copied block hashes to 0x%08x, expected 0x%08x", what, seen, hash));
    }
    sim.wait(
        [&] {
          for (unsigned k = 0; k + 1 < kBuild.cores; ++k) {
            if (sim.dram.read32(program.symbol("align_released") + 4 * k) != runs) return false;
          }
          return true;
        },
        2000, "every waiting core to count the release");
    return result;
  };

  // The first run warms the instruction cache. Then the delay grows until
  // the completion comes at least two cycles before the release, so that a
  // longer DRAM latency can move it to either side.
  unsigned delay = 1;
  one_run(delay, "warm-up", -1);
  AlignRun last = one_run(delay, "probe", -1);
  while (last.completion > -2) {
    delay += static_cast<unsigned>(last.completion / 4 + 2);
    if (delay >= kAlignExit) throw TestFailure("no delay puts the arrival after the DMA completion");
    last = one_run(delay, "probe", -1);
  }

  // Each case moves the completion by the latency and places the QREQn fall
  // by the doorbell-to-release cycles of the run before, which repeat
  const AlignCase cases[] = {{-1, false, 0}, {0, false, 0}, {1, false, 0}, {-1, true, 0}, {1, true, 0},
                             {0, true, -1},  {0, true, 0},  {0, true, 1}};
  int64_t request_lag = 0;
  std::string outcome;
  for (const AlignCase &wanted : cases) {
    const std::string name = wanted.request ? format("completion %+d, fall %+d", wanted.completion, wanted.fall)
                                            : format("completion %+d, no request", wanted.completion);
    bool lined_up = false;
    for (unsigned attempt = 0; attempt < kAlignTries && !lined_up; ++attempt) {
      const int64_t moved = static_cast<int64_t>(latency) + wanted.completion - last.completion;
      if (moved < 1) throw TestFailure(format("%s: the DRAM latency would drop below one cycle", name.c_str()));
      latency = static_cast<unsigned>(moved);
      const int64_t request_at = last.release + wanted.fall - request_lag;
      if (wanted.request && request_at < 0) {
        throw TestFailure(format("%s: the request would come before the doorbell", name.c_str()));
      }
      last = one_run(delay, name.c_str(), wanted.request ? static_cast<int>(request_at) : -1);
      if (wanted.request) request_lag = last.lag;
      lined_up = last.completion == wanted.completion && (!wanted.request || last.fall == wanted.fall);
    }
    if (!lined_up) {
      throw TestFailure(format("%s: not lined up in %u runs, the last had the completion at %+lld and the fall at "
                               "%+lld cycles from the release",
                               name.c_str(), kAlignTries, static_cast<long long>(last.completion),
                               static_cast<long long>(last.fall)));
    }
    outcome += format(" [%s%s]", name.c_str(), wanted.request ? ", denied" : "");
  }

  sim.wait([&] { return sim.dram.read32(waits) == runs + 1; }, 200000, "the last core to wait for its doorbell");
  sim.apb_write(apb_doorbell(0), kAlignExit);
  run.finish_passed(200000);
  return format("%u runs at delay %u, DRAM latency %u for the lined-up completion, each released once with its "
                "copy done:%s",
                runs, delay, latency, outcome.c_str());
}

// Host interrupt set and clear

struct IrqRound {
  // Cycles after the doorbell write began, -1 where nothing happened
  int64_t clear_start = -1;
  int64_t rise = -1;
  int64_t fall = -1;
  bool high_at_end = false;
  uint32_t status = 0;
};

// One doorbell, which makes hart 0 set HOST_IRQ bit 0, and the host's clear
// of IRQ_STATUS started delay cycles after the doorbell write (none if negative)
IrqRound irq_round(Sim &sim, int64_t delay) {
  constexpr uint64_t kRoundCycles = 64;
  constexpr uint64_t kRoundGap = 64;
  IrqRound round;
  const uint64_t origin = sim.env.cycle;
  auto sample = [&] {
    sim.step();
    const int64_t at = static_cast<int64_t>(sim.env.cycle - origin);
    const bool high = sim.irq.level(0);
    if (high && round.rise < 0) round.rise = at;
    if (!high && round.rise >= 0 && round.fall < 0) round.fall = at;
  };
  auto write = [&](uint32_t address, uint32_t data) {
    sim.apb.start(true, address, data);
    while (sim.apb.busy()) sample();
    if (sim.apb.result().error) throw TestFailure(format("APB write of 0x%03x answered with PSLVERR", address));
  };

  write(apb_doorbell(0), 1);
  if (delay >= 0) {
    for (int64_t k = 0; k < delay; ++k) sample();
    round.clear_start = static_cast<int64_t>(sim.env.cycle - origin);
    write(apb_irq_status(0), 1);
  }
  while (sim.env.cycle - origin < kRoundCycles) sample();
  round.high_at_end = sim.irq.level(0);
  round.status = sim.apb_read(apb_irq_status(0));

  if (round.status) sim.apb_write(apb_irq_status(0), round.status);
  sim.wait([&] { return !sim.irq.level(0); }, 16, "o_irq of cluster 0 to fall after IRQ_STATUS was cleared");
  sim.run(kRoundGap);
  return round;
}

// Hart 0 sets IRQ_STATUS bit 0 a fixed time after each doorbell, and the
// host's clear is swept across that cycle one cycle at a time. A clear that
// lands after the set shows as an o_irq pulse as many cycles wide as the
// gap, which gives the clear's own latency. From it we place every other
// clear, and one that lands with the set or before it must leave the bit set.
std::string test_irq_set_clear(Sim &sim, const Options &options) {
  constexpr int64_t kPastSet = 4;
  constexpr uint64_t kWarmGap = 1000;
  constexpr uint64_t kWarmLimit = 5000;
  start(sim, 200000);
  ProgramRun run(sim, program_path(options, "top/host_irq"), false);
  sim.irq.allowed = 1;
  run.boot(1, 1);
  const uint32_t ready = run.program.symbol("irq_ready");
  sim.wait([&] { return sim.dram.read32(ready) == 1; }, 100000, "hart 0 to reach its doorbell loop");

  // Two rounds from DRAM bring the loop into the instruction caches
  unsigned rounds = 0;
  for (unsigned k = 0; k < 2; ++k) {
    sim.run(kWarmGap);
    sim.apb_write(apb_doorbell(0), 1);
    sim.wait([&] { return sim.irq.level(0); }, kWarmLimit, "o_irq of cluster 0 after a doorbell");
    sim.apb_write(apb_irq_status(0), 1);
    sim.wait([&] { return !sim.irq.level(0); }, 16, "o_irq of cluster 0 to fall after IRQ_STATUS was cleared");
    ++rounds;
  }
  sim.run(kWarmGap);

  // The set alone, twice, to see that its cycle is fixed
  int64_t set_seen = -1;
  for (unsigned k = 0; k < 2; ++k) {
    const IrqRound round = irq_round(sim, -1);
    ++rounds;
    if (round.status != 1 || round.rise < 0 || !round.high_at_end) {
      throw TestFailure(format("HOST_IRQ without a clear left IRQ_STATUS 0x%x and o_irq %s", round.status,
                               round.rise < 0 ? "low" : round.high_at_end ? "high" : "pulsed"));
    }
    if (set_seen >= 0 && round.rise != set_seen) {
      throw TestFailure(format("o_irq rose %lld cycles after the doorbell, %lld in the round before",
                               static_cast<long long>(round.rise), static_cast<long long>(set_seen)));
    }
    set_seen = round.rise;
  }

  // The sweep
  std::vector<IrqRound> sweep;
  for (int64_t delay = 0; delay <= set_seen + kPastSet; ++delay) {
    sweep.push_back(irq_round(sim, delay));
    ++rounds;
  }
  int64_t latency = -1;
  for (const IrqRound &round : sweep) {
    if (round.status != 0 || round.fall < 0) continue;
    const int64_t seen = round.fall - round.clear_start;
    if (latency >= 0 && seen != latency) {
      throw TestFailure(format("o_irq fell %lld cycles after a clear began, %lld after another",
                               static_cast<long long>(seen), static_cast<long long>(latency)));
    }
    latency = seen;
  }
  if (latency < 0) throw TestFailure("no clear in the sweep landed after the set");

  // Offsets of each clear from the set, in cycles
  bool before = false, same = false, after = false;
  std::string outcome;
  for (const IrqRound &round : sweep) {
    const int64_t offset = round.clear_start + latency - set_seen;
    const std::string where = format("a clear %lld cycles after the set", static_cast<long long>(offset));
    if (offset <= 0) {
      if (round.status != 1 || round.rise < 0 || !round.high_at_end) {
        throw TestFailure(format("%s left IRQ_STATUS 0x%x and o_irq %s, the set must win", where.c_str(), round.status,
                                 round.rise < 0 ? "low" : round.high_at_end ? "high" : "pulsed"));
      }
    } else if (round.status != 0 || round.fall - round.rise != offset) {
      throw TestFailure(format("%s left IRQ_STATUS 0x%x after an o_irq pulse of %lld cycles", where.c_str(),
                               round.status, static_cast<long long>(round.rise < 0 ? 0 : round.fall - round.rise)));
    }
    if (round.rise != set_seen) {
      throw TestFailure(format("%s: o_irq rose %lld cycles after the doorbell, %lld without a clear", where.c_str(),
                               static_cast<long long>(round.rise), static_cast<long long>(set_seen)));
    }
    before = before || offset < 0;
    same = same || offset == 0;
    after = after || offset > 0;
    outcome += format("%s%lld:%s", outcome.empty() ? "" : " ", static_cast<long long>(offset),
                      round.status ? "set" : "clear");
  }
  if (!before || !same || !after) {
    throw TestFailure(format("the sweep did not place a clear before, with and after the set (%s)", outcome.c_str()));
  }

  // Doorbell bit 1 ends the program
  sim.apb_write(apb_doorbell(0), 2);
  run.finish_passed(20000);
  const uint32_t answered = sim.dram.read32(run.program.symbol("irq_rounds"));
  if (answered != rounds) throw TestFailure(format("hart 0 answered %u doorbells, the host rang %u", answered, rounds));
  return format("o_irq %lld cycles after the doorbell write, clear seen %lld cycles after its write, offsets %s, "
                "cycles=%llu",
                static_cast<long long>(set_seen), static_cast<long long>(latency), outcome.c_str(),
                static_cast<unsigned long long>(sim.env.cycle));
}

const RegisterTests registered({
    {"qchannel_stop", false, test_qchannel_stop},
    {"qchannel_deny_event", false, test_qchannel_deny_event},
    {"qchannel_deny_error", false, test_qchannel_deny_error},
    {"qchannel_power_request", false, test_qchannel_power_request},
    {"power_barrier", false, [](Sim &sim, const Options &options) { return test_power_barrier(sim, options, false); }},
    {"power_barrier_activity", false,
     [](Sim &sim, const Options &options) { return test_power_barrier(sim, options, true); }},
    {"wfi_doorbell", false, [](Sim &sim, const Options &options) { return test_wfi(sim, options, WakeMode::kDoorbell); }},
    {"wfi_interrupt", false,
     [](Sim &sim, const Options &options) { return test_wfi(sim, options, WakeMode::kInterrupt); }},
    {"wfi_bus_error", false,
     [](Sim &sim, const Options &options) { return test_wfi(sim, options, WakeMode::kBusError); }},
    {"power_store_error", false, test_power_store_error},
    {"qchannel_fetch_enable", false, test_qchannel_fetch_enable},
    {"power_remote", false, test_power_remote},
    {"qchannel_vector", false, test_qchannel_vector},
    {"qchannel_barrier_dma", false, test_qchannel_barrier_dma},
    {"qchannel_clusters", false, test_qchannel_clusters},
    {"barrier_dma_align", false, test_barrier_dma_align},
    {"irq_set_clear", false, test_irq_set_clear},
});

}  // namespace

}  // namespace fmh

extern "C" void fm_dv_sync(unsigned cluster, unsigned barriers, unsigned char dma_done, unsigned char qreq_fell) {
  fmh::SyncEvents &events = fmh::sync_events();
  if (!events.armed || cluster != 0) return;
  const uint64_t now = *events.cycle;
  if (barriers) {
    events.releases.push_back(now);
    events.release_bits.push_back(barriers);
  }
  if (dma_done) events.completions.push_back(now);
  if (qreq_fell) events.requests.push_back(now);
}
