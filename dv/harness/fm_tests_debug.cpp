// Top-level debug tests: run control, abstract access, system bus access, counters
#include "fm_debugger.h"
#include "fm_test_util.h"

#include <algorithm>
#include <functional>
#include <memory>

namespace fmh {

namespace {

// Modes and values of the debug target program
constexpr uint32_t kModeRegisters = 0;
constexpr uint32_t kModeBarrier = 1;
constexpr uint32_t kModePark = 2;
constexpr uint32_t kModeVector = 3;
constexpr uint32_t kRegisterBase = 0xA5000000u;
constexpr uint32_t kScratchBase = 0xC0DE0000u;
constexpr uint32_t kMcauseValue = 5;
constexpr uint32_t kTargetVl = 5;
constexpr uint32_t kTargetVtype = 0x09;
constexpr uint32_t kVectorOut = 0x1000;
constexpr uint32_t kVectorIterations = 24;
constexpr uint32_t kVectorAddend = 3;

constexpr uint32_t kMstatusVs = 3u << 9;
constexpr uint32_t kMstatusSd = 1u << 31;
constexpr uint32_t kDcsrPrvMask = 3;
constexpr unsigned kIllegalInstruction = 2;
constexpr uint32_t kCounterBits = 0x1FD;

uint32_t hartsel_mask() {
  unsigned width = 1;
  while ((1u << (width - 1)) < kBuild.harts()) ++width;
  return (1u << width) - 1;
}

uint32_t all_harts() { return (1u << kBuild.harts()) - 1; }

uint32_t tcdm_base(unsigned cluster) { return kTcdmBase + cluster * kTcdmStride; }

class Target {
 public:
  Target(Sim &sim, const Options &options, uint32_t mode, bool use_reference = false)
      : run(sim, program_path(options, "top/debug_target"), use_reference), sim_(sim) {
    const uint32_t mode_address = run.program.symbol("debug_mode");
    const uint32_t cores = kBuild.cores;
    run.preload(mode_address, &mode, sizeof(mode));
    run.preload(run.program.symbol("debug_cores"), &cores, sizeof(cores));
  }

  uint32_t symbol(const std::string &name) const { return run.program.symbol(name); }

  void wait_ready(uint32_t harts, uint64_t limit = 200000) {
    const uint32_t ready = symbol("debug_ready");
    sim_.wait(
        [&] {
          for (unsigned h = 0; h < kBuild.harts(); ++h) {
            if ((harts >> h & 1) && sim_.dram.read32(ready + 4 * h) != 1) return false;
          }
          return true;
        },
        limit, "every selected hart to fill its registers");
  }

  void clear_ready() {
    for (unsigned h = 0; h < kBuild.harts(); ++h) sim_.dram.write32(symbol("debug_ready") + 4 * h, 0);
  }

  ProgramRun run;

 private:
  Sim &sim_;
};

uint32_t expected_gpr(unsigned hart, unsigned index) {
  return index == 0 ? 0 : (kRegisterBase | hart << 8) + index;
}

void expect_equal(uint32_t got, uint32_t expected, const std::string &what) {
  if (got != expected) throw TestFailure(format("%s reads 0x%08x, expected 0x%08x", what.c_str(), got, expected));
}

// Halts a hart and retries until it is halted at the address, for harts
// that are still on their way to a spin loop or wait
void halt_at(Debugger &debugger, Sim &sim, unsigned hart, uint32_t address) {
  constexpr unsigned kAttempts = 40;
  uint32_t dpc = 0;
  for (unsigned attempt = 0; attempt < kAttempts; ++attempt) {
    debugger.halt(hart);
    dpc = debugger.read_register(kCsrDpc);
    if (dpc == address) return;
    debugger.resume(hart);
    sim.run(300);
  }
  throw TestFailure(format("hart %u did not halt at 0x%08x in %u attempts, last dpc 0x%08x", hart, address,
                           kAttempts, dpc));
}

// Requests Q-channel stops until the cluster's cores are asleep
void stop_cluster(Sim &sim, unsigned cluster) {
  for (unsigned attempt = 0; attempt < 20; ++attempt) {
    if (qchannel_request(sim, cluster) == QState::kStopped) return;
    qchannel_release(sim, cluster);
    sim.run(1000);
  }
  throw TestFailure(format("cluster %u denied every stop request", cluster));
}

unsigned dcsr_cause(uint32_t dcsr) { return (dcsr & kDcsrCauseMask) >> kDcsrCauseShift; }

void expect_running(Debugger &debugger, unsigned hart) {
  debugger.select(hart);
  const uint32_t status = debugger.status();
  if (!(status & kAllRunning) || (status & kAllHalted)) {
    throw TestFailure(format("hart %u is not running after resume, dmstatus 0x%08x", hart, status));
  }
}

// Run control

std::string test_debug_run_control(Sim &sim, const Options &options) {
  start(sim, 1500000);
  Debugger debugger(sim);
  debugger.activate();

  // Identification
  const uint32_t status = debugger.status();
  if ((status & 0xF) != 2) throw TestFailure(format("dmstatus.version is %u, expected 2", status & 0xF));
  if (!(status & (1u << 7))) throw TestFailure("dmstatus.authenticated is clear");
  if (status & (1u << 22)) throw TestFailure("dmstatus.impebreak is set");
  expect_equal(debugger.read(kDmHartInfo), 0, "hartinfo");
  const uint32_t abstractcs = debugger.read(kDmAbstractCs);
  if ((abstractcs & 0xF) != 1 || (abstractcs >> 24 & 0x1F) != 0) {
    throw TestFailure(format("abstractcs 0x%08x, expected datacount 1 and progbufsize 0", abstractcs));
  }

  // hartsel width and nonexistent harts
  debugger.write(kDmControl, kDmActive | 0x3FFu << kHartSelShift);
  const uint32_t width = debugger.read(kDmControl) >> kHartSelShift & 0x3FF;
  expect_equal(width, hartsel_mask(), "hartsello after writing all ones");
  debugger.select(kBuild.harts());
  if (!(debugger.status() & kAllNonexistent)) throw TestFailure("the hart after the last one is not nonexistent");

  Target target(sim, options, kModeRegisters);
  target.run.boot(all_harts());
  target.wait_ready(all_harts());
  const uint32_t spin = target.symbol("debug_spin");

  // Each hart alone
  for (unsigned h = 0; h < kBuild.harts(); ++h) {
    halt_at(debugger, sim, h, spin);
    expect_equal(debugger.read(kDmHaltSum0), 1u << h, format("haltsum0 with hart %u halted", h));
    const uint32_t dcsr = debugger.read_register(kCsrDcsr);
    if (dcsr_cause(dcsr) != kCauseHaltReq) throw TestFailure(format("hart %u: dcsr.cause %u", h, dcsr_cause(dcsr)));
    debugger.resume(h);
    expect_running(debugger, h);
    expect_equal(debugger.read(kDmHaltSum0), 0, format("haltsum0 after hart %u resumed", h));
  }

  // A resume of a running hart is acknowledged at once
  debugger.resume(0);

  // Every hart of a cluster together
  for (unsigned c = 0; c < kBuild.clusters; ++c) {
    const uint32_t harts = cluster_harts(c);
    for (unsigned k = 0; k < kBuild.cores; ++k) debugger.request_halt(c * kBuild.cores + k);
    sim.wait([&] { return debugger.read(kDmHaltSum0) == harts; }, Debugger::kHaltLimit,
             format("haltsum0 to show every hart of cluster %u", c));
    for (unsigned k = 0; k < kBuild.cores; ++k) {
      const unsigned h = c * kBuild.cores + k;
      debugger.clear_halt(h);
      expect_equal(debugger.read_register(kCsrDpc), spin, format("dpc of hart %u", h));
    }
    for (unsigned k = 0; k < kBuild.cores; ++k) debugger.resume(c * kBuild.cores + k);
    expect_equal(debugger.read(kDmHaltSum0), 0, format("haltsum0 after cluster %u resumed", c));
    for (unsigned k = 0; k < kBuild.cores; ++k) expect_running(debugger, c * kBuild.cores + k);
  }
  return format("%u harts halted alone and by cluster, cycles=%llu", kBuild.harts(),
                static_cast<unsigned long long>(sim.env.cycle));
}

// Abstract register access

std::string test_debug_registers(Sim &sim, const Options &options) {
  start(sim, 1500000);
  Debugger debugger(sim);
  debugger.activate();
  Target target(sim, options, kModeRegisters);
  target.run.boot(all_harts());
  target.wait_ready(all_harts());
  const uint32_t spin = target.symbol("debug_spin");
  unsigned checked = 0;

  for (unsigned h = 0; h < kBuild.harts(); ++h) {
    halt_at(debugger, sim, h, spin);
    for (unsigned i = 0; i < 32; ++i) {
      expect_equal(debugger.read_register(kRegGpr + i), expected_gpr(h, i), format("hart %u x%u", h, i));
      ++checked;
    }
    auto csr = [&](uint32_t number, uint32_t value, const char *name) {
      expect_equal(debugger.read_register(number), value, format("hart %u %s", h, name));
      ++checked;
    };
    csr(kCsrMhartid, h, "mhartid");
    csr(kCsrMscratch, kScratchBase | h, "mscratch");
    csr(kCsrMepc, target.symbol("debug_step_code"), "mepc");
    csr(kCsrMcause, kMcauseValue, "mcause");
    csr(kCsrMtvec, target.symbol("debug_trap"), "mtvec");
    csr(kCsrDpc, spin, "dpc");
    csr(kCsrVl, kTargetVl, "vl");
    csr(kCsrVtype, kTargetVtype, "vtype");
    csr(kCsrVstart, 0, "vstart");
    csr(kCsrVlenb, kBuild.vlen() / 8, "vlenb");
    const uint32_t mstatus = debugger.read_register(kCsrMstatus);
    if ((mstatus & kMstatusVs) != kMstatusVs || !(mstatus & kMstatusSd)) {
      throw TestFailure(format("hart %u mstatus 0x%08x, expected VS dirty and SD set", h, mstatus));
    }
    const uint32_t dcsr = debugger.read_register(kCsrDcsr);
    if (dcsr_cause(dcsr) != kCauseHaltReq || (dcsr & kDcsrPrvMask) != 3 || (dcsr >> 28) != 4) {
      throw TestFailure(format("hart %u dcsr 0x%08x, expected xdebugver 4, cause 3 and prv 3", h, dcsr));
    }

    // A halted hart retires nothing
    const uint64_t instret = debugger.read_counter(kCsrMinstret, kCsrMinstreth);
    const uint64_t cycles = debugger.read_counter(kCsrMcycle, kCsrMcycleh);
    if (instret == 0 || cycles < instret) {
      throw TestFailure(format("hart %u minstret %llu and mcycle %llu after its program ran", h,
                               static_cast<unsigned long long>(instret), static_cast<unsigned long long>(cycles)));
    }
    sim.run(100);
    if (debugger.read_counter(kCsrMinstret, kCsrMinstreth) != instret) {
      throw TestFailure(format("hart %u minstret moved while halted", h));
    }
    checked += 5;
    debugger.resume(h);
  }

  // Writes, on the last core of every cluster
  for (unsigned c = 0; c < kBuild.clusters; ++c) {
    const unsigned h = c * kBuild.cores + kBuild.cores - 1;
    halt_at(debugger, sim, h, spin);
    for (unsigned i = 1; i < 32; ++i) debugger.write_register(kRegGpr + i, ~expected_gpr(h, i));
    for (unsigned i = 1; i < 32; ++i) {
      expect_equal(debugger.read_register(kRegGpr + i), ~expected_gpr(h, i), format("hart %u x%u after a write", h, i));
    }
    debugger.write_register(kRegGpr, 0x12345678u);
    expect_equal(debugger.read_register(kRegGpr), 0, format("hart %u x0 after a write", h));
    debugger.write_register(kCsrMscratch, 0x5A5A0000u | h);
    expect_equal(debugger.read_register(kCsrMscratch), 0x5A5A0000u | h, format("hart %u mscratch after a write", h));
    debugger.write_register(kCsrMepc, spin);
    expect_equal(debugger.read_register(kCsrMepc), spin, format("hart %u mepc after a write", h));
    for (unsigned i = 1; i < 32; ++i) debugger.write_register(kRegGpr + i, expected_gpr(h, i));
    checked += 66;
  }

  // cmderr, on the last hart, which is still halted
  const unsigned h = kBuild.harts() - 1;
  debugger.select(h);
  auto expect_cmderr = [&](unsigned got, unsigned expected, const char *what) {
    if (got != expected) throw TestFailure(format("%s gave cmderr %u, expected %u", what, got, expected));
    ++checked;
  };
  uint32_t value = 0;
  expect_cmderr(debugger.read_command(kRegGpr + 1, value, kAarSize64), kCmdErrNotSupported,
                "a 64-bit register read");
  expect_cmderr(debugger.read_command(kRegGpr + 1, value, kPostIncrement), kCmdErrNotSupported,
                "a read with aarpostincrement");
  debugger.write(kDmCommand, 1u << 24);
  expect_cmderr(debugger.wait_command(), kCmdErrNotSupported, "a quick access command");
  debugger.clear_cmderr();
  expect_cmderr(debugger.read_command(0x7C0, value), kCmdErrException, "a read of a CSR the core does not have");
  expect_cmderr(debugger.write_command(kCsrMhartid, 7), kCmdErrException, "a write of mhartid");
  expect_equal(debugger.read_register(kCsrMhartid), h, "mhartid after a rejected write");

  // A command is ignored while cmderr holds an error
  debugger.write(kDmCommand, kAarSize64 | kTransfer | (kRegGpr + 1));
  debugger.write(kDmData0, 0xDEAD0000u);
  debugger.write(kDmCommand, kAarSize32 | kTransfer | kCommandWrite | (kRegGpr + 6));
  expect_cmderr(debugger.wait_command(), kCmdErrNotSupported, "the first of two commands");
  debugger.clear_cmderr();
  expect_equal(debugger.read_register(kRegGpr + 6), expected_gpr(h, 6), "x6 after a command sent with cmderr set");

  // A command without transfer does nothing
  debugger.write(kDmCommand, kAarSize32 | (kRegGpr + 4));
  expect_cmderr(debugger.wait_command(), kCmdErrNone, "a command without transfer");

  // Harts that are not halted
  debugger.resume(h);
  expect_cmderr(debugger.read_command(kRegGpr + 1, value), kCmdErrHaltResume, "a read on a running hart");
  debugger.select(kBuild.harts());
  expect_cmderr(debugger.read_command(kRegGpr + 1, value), kCmdErrHaltResume, "a read on a nonexistent hart");
  return format("%u register checks, cycles=%llu", checked, static_cast<unsigned long long>(sim.env.cycle));
}

// What the port monitor of the debug module reports, stamped with the harness cycle
struct DebugRecord {
  const uint64_t *cycle = nullptr;
  bool armed = false;

  struct Request {
    uint64_t cycle;
    bool write;
    uint32_t address;
  };
  std::vector<Request> requests;
  std::vector<uint64_t> register_requests;
  std::vector<uint64_t> register_answers;

  uint64_t now() const { return cycle ? *cycle : 0; }

  void arm(const uint64_t *clock) {
    cycle = clock;
    armed = true;
    requests.clear();
    register_requests.clear();
    register_answers.clear();
  }
};

DebugRecord &debug_record() {
  static DebugRecord record;
  return record;
}

// Figures of the Interface specification, Debug module: the DMI request of
// an access is made in its first access cycle, and an abstract command ends
// at most kCommandBound cycles after its own DMI request
constexpr uint64_t kDmiRequestOffset = 1;
constexpr uint64_t kCommandBound = 2;
constexpr uint32_t kPostExec = 1u << 18;
constexpr unsigned kCmdTypeShift = 24;
constexpr uint32_t kMissingCsr = 0x7C0;

// Where the command of a recorded sequence met the debug module's ports
struct CommandTiming {
  uint64_t request = 0;
  bool answered = false;
  uint64_t answer = 0;
  size_t register_requests = 0;
  uint64_t next_request = 0;
};

CommandTiming command_timing(const DebugRecord &record, uint64_t setup) {
  CommandTiming timing;
  auto command = std::find_if(record.requests.begin(), record.requests.end(),
                              [](const DebugRecord::Request &request) {
                                return request.write && request.address == kDmCommand;
                              });
  if (command == record.requests.end()) throw TestFailure("the monitor saw no DMI request for a command write");
  timing.request = command->cycle;
  if (timing.request != setup + kDmiRequestOffset) {
    throw TestFailure(format("the command's DMI request came %lld cycles after the setup cycle of its APB write, "
                             "expected %llu", static_cast<long long>(timing.request - setup),
                             static_cast<unsigned long long>(kDmiRequestOffset)));
  }
  if (command + 1 != record.requests.end()) timing.next_request = (command + 1)->cycle - timing.request;
  timing.register_requests = record.register_requests.size();
  for (uint64_t answer : record.register_answers) {
    if (answer >= timing.request) {
      timing.answered = true;
      timing.answer = answer - timing.request;
      break;
    }
  }
  return timing;
}

// Abstract commands against their completion bound, and every debug error
// the ports can reach. A command is followed back to back by an access that
// would set cmderr 1 or read stale data if the command were still busy: a
// setup cycle right after the command's last access cycle, as close as APB
// allows. cmderr 1 itself cannot be reached, because the bound ends every
// command before the next DMI request.
std::string test_debug_busy(Sim &sim, const Options &options) {
  start(sim, 1500000);
  sim.dram.add_error_range(kSlvErrBase, kErrorWindow, kAxiSlvErr);
  Debugger debugger(sim);
  debugger.activate();
  Target target(sim, options, kModeRegisters);
  target.run.boot(all_harts());
  target.wait_ready(all_harts());
  const uint32_t spin = target.symbol("debug_spin");
  DebugRecord &record = debug_record();
  unsigned commands = 0;
  unsigned errors = 0;
  uint64_t longest = 0;
  uint64_t shortest_gap = UINT64_MAX;

  // Runs a command and the access behind it, and checks the command's timing
  // at the debug module's ports. Commands that the debug module rejects by
  // itself must not reach the core.
  auto command = [&](uint32_t value, bool reaches_core, const std::function<void()> &follow) {
    record.arm(&sim.env.cycle);
    const uint64_t setup = sim.env.cycle;
    debugger.write(kDmCommand, value);
    follow();
    sim.run(8);
    record.armed = false;
    const CommandTiming timing = command_timing(record, setup);
    if (timing.next_request) shortest_gap = std::min(shortest_gap, timing.next_request);
    if (!reaches_core) {
      if (timing.register_requests) throw TestFailure(format("command 0x%08x reached the core", value));
    } else {
      if (!timing.answered) throw TestFailure(format("command 0x%08x got no answer from the core", value));
      if (timing.answer > kCommandBound) {
        throw TestFailure(format("command 0x%08x was answered %llu cycles after its DMI request, bound %llu", value,
                                 static_cast<unsigned long long>(timing.answer),
                                 static_cast<unsigned long long>(kCommandBound)));
      }
      longest = std::max(longest, timing.answer);
    }
    ++commands;
  };
  auto read_command = [](uint32_t regno) { return kAarSize32 | kTransfer | regno; };
  auto write_command = [](uint32_t regno) { return kAarSize32 | kTransfer | kCommandWrite | regno; };
  auto expect_cmderr = [&](unsigned expected, const std::string &what) {
    const uint32_t cs = debugger.read(kDmAbstractCs);
    if (cs & kAbstractBusy) throw TestFailure(format("%s: abstractcs 0x%08x shows busy", what.c_str(), cs));
    const unsigned error = (cs & kCmdErrMask) >> kCmdErrShift;
    if (error != expected) throw TestFailure(format("%s gave cmderr %u, expected %u", what.c_str(), error, expected));
    if (error) {
      debugger.write(kDmAbstractCs, kCmdErrMask);
      ++errors;
    }
  };

  // Every kind of follow-up access on every hart
  uint32_t status = 0;
  uint32_t data = 0;
  for (unsigned h = 0; h < kBuild.harts(); ++h) {
    halt_at(debugger, sim, h, spin);
    command(read_command(kRegGpr + 2), true, [&] { status = debugger.read(kDmAbstractCs); });
    if (status & (kAbstractBusy | kCmdErrMask)) {
      throw TestFailure(format("hart %u: abstractcs read right behind a command is 0x%08x", h, status));
    }
    expect_equal(debugger.read(kDmData0), expected_gpr(h, 2), format("hart %u data0 after reading x2", h));

    command(read_command(kRegGpr + 3), true, [&] { data = debugger.read(kDmData0); });
    expect_equal(data, expected_gpr(h, 3), format("hart %u data0 read right behind a read of x3", h));
    expect_cmderr(kCmdErrNone, "a data0 read right behind a command");

    command(read_command(kRegGpr + 4), true, [&] { debugger.write(kDmCommand, read_command(kRegGpr + 5)); });
    expect_cmderr(kCmdErrNone, "a command right behind a command");
    expect_equal(debugger.read(kDmData0), expected_gpr(h, 5), format("hart %u data0 after two commands", h));

    const uint32_t written = 0x0DD00000u | h;
    debugger.write(kDmData0, written);
    command(write_command(kRegGpr + 6), true, [&] { debugger.write(kDmData0, ~written); });
    expect_cmderr(kCmdErrNone, "a data0 write right behind a command");
    expect_equal(debugger.read(kDmData0), ~written, format("hart %u data0 written right behind a command", h));
    expect_equal(debugger.read_register(kRegGpr + 6), written, format("hart %u x6 written by a command", h));
    debugger.write_register(kRegGpr + 6, expected_gpr(h, 6));

    command(read_command(kMissingCsr), true, [&] { debugger.write(kDmAbstractCs, kCmdErrMask); });
    expect_cmderr(kCmdErrNone, "a cmderr clear right behind a failing command");

    struct Csr {
      uint32_t number;
      uint32_t value;
      const char *name;
    };
    const Csr csrs[] = {{kCsrMhartid, h, "mhartid"}, {kCsrMscratch, kScratchBase | h, "mscratch"},
                        {kCsrDpc, spin, "dpc"},       {kCsrVl, kTargetVl, "vl"},
                        {kCsrVtype, kTargetVtype, "vtype"}, {kCsrVlenb, kBuild.vlen() / 8, "vlenb"}};
    for (const Csr &csr : csrs) {
      command(read_command(csr.number), true, [&] { data = debugger.read(kDmData0); });
      expect_equal(data, csr.value, format("hart %u %s read right behind its command", h, csr.name));
    }
    for (uint32_t counter : {kCsrMcycle, kCsrMinstret, kCsrMcycleh}) {
      command(read_command(counter), true, [&] { status = debugger.read(kDmAbstractCs); });
      if (status & (kAbstractBusy | kCmdErrMask)) {
        throw TestFailure(format("hart %u: counter 0x%03x read gave abstractcs 0x%08x", h, counter, status));
      }
    }
    debugger.write(kDmData0, 0x5A5A0000u | h);
    command(write_command(kCsrMscratch), true, [&] { status = debugger.read(kDmAbstractCs); });
    expect_cmderr(kCmdErrNone, "a write of mscratch");
    expect_equal(debugger.read_register(kCsrMscratch), 0x5A5A0000u | h, format("hart %u mscratch after a write", h));
    debugger.write_register(kCsrMscratch, kScratchBase | h);
    debugger.resume(h);
  }

  // cmderr 2, on the last hart, and no command runs while cmderr is set
  const unsigned last = kBuild.harts() - 1;
  halt_at(debugger, sim, last, spin);
  const uint32_t unsupported[] = {kAarSize64 | kTransfer | (kRegGpr + 1), kAarSize32 | kTransfer | kPostIncrement | (kRegGpr + 1),
                                  kAarSize32 | kPostExec | (kRegGpr + 1), 1u << kCmdTypeShift, 2u << kCmdTypeShift};
  for (uint32_t value : unsupported) {
    command(value, false, [&] { status = debugger.read(kDmAbstractCs); });
    expect_equal((status & kCmdErrMask) >> kCmdErrShift, kCmdErrNotSupported,
                 format("cmderr read right behind command 0x%08x", value));
    if (value != unsupported[0]) {
      expect_cmderr(kCmdErrNotSupported, format("command 0x%08x", value));
      continue;
    }
    debugger.write(kDmData0, 0xDEAD0000u);
    command(write_command(kRegGpr + 7), false, [] {});
    expect_cmderr(kCmdErrNotSupported, "a write command sent with cmderr 2 set");
    expect_equal(debugger.read_register(kRegGpr + 7), expected_gpr(last, 7), "x7 after a command sent with cmderr set");
  }
  command(kAarSize32 | (kRegGpr + 4), false, [] {});
  expect_cmderr(kCmdErrNone, "a command without transfer");

  // cmderr 3, with data0 left alone by a failed read
  debugger.write(kDmData0, 0x600D0000u);
  command(read_command(kMissingCsr), true, [] {});
  expect_cmderr(kCmdErrException, "a read of a CSR the core does not have");
  expect_equal(debugger.read(kDmData0), 0x600D0000u, "data0 after a failed read");
  command(write_command(kCsrMhartid), true, [] {});
  expect_cmderr(kCmdErrException, "a write of mhartid");
  expect_equal(debugger.read_register(kCsrMhartid), last, "mhartid after a rejected write");

  // cmderr 4: a resume still pending or done, a running hart, a nonexistent hart
  debugger.select(last);
  debugger.write(kDmControl, kDmActive | last << kHartSelShift | kResumeReq);
  command(read_command(kRegGpr + 1), false, [] {});
  expect_cmderr(kCmdErrHaltResume, "a command right behind a resume request");
  debugger.wait_status(kAllResumeAck, "no resume acknowledge");
  command(read_command(kRegGpr + 1), false, [] {});
  expect_cmderr(kCmdErrHaltResume, "a command to a running hart");
  debugger.select(kBuild.harts());
  command(read_command(kRegGpr + 1), false, [] {});
  expect_cmderr(kCmdErrHaltResume, "a command to a nonexistent hart");

  // cmderr 4 for harts held by ndmreset, which reboot into WFI
  sim.dram.write32(target.symbol("debug_mode"), kModePark);
  debugger.select(0);
  debugger.set_ndmreset(true);
  command(read_command(kRegGpr + 1), false, [] {});
  expect_cmderr(kCmdErrHaltResume, "a command during ndmreset");
  debugger.set_ndmreset(false);
  sim.run(5000);

  // cmderr 4 and sberror 2 for a cluster stopped by its Q-channel
  const unsigned stopped = kBuild.clusters - 1;
  stop_cluster(sim, stopped);
  debugger.select(stopped * kBuild.cores);
  command(read_command(kRegGpr + 1), false, [] {});
  expect_cmderr(kCmdErrHaltResume, "a command to a hart of a stopped cluster");
  uint32_t value = 0;
  unsigned error = debugger.sb_read(tcdm_base(stopped) + 0x40, value);
  if (error != 2) throw TestFailure(format("a bus read of a stopped cluster gave sberror %u, expected 2", error));
  ++errors;
  qchannel_release(sim, stopped);

  // sberror 2, 3 and 4, and no access while sberror is set
  const uint32_t probe = kDramBase + 0x100040;
  const uint32_t kept = sim.dram.read32(probe);
  for (uint32_t address : {0x00001000u, tcdm_base(0) + kBuild.tcdm_bytes, kSlvErrBase}) {
    error = debugger.sb_read(address, value);
    if (error != 2) throw TestFailure(format("a bus read of 0x%08x gave sberror %u, expected 2", address, error));
    ++errors;
  }
  debugger.sb_configure(0);
  debugger.write(kDmSbAddress0, probe + 2);
  debugger.write(kDmSbData0, ~kept);
  if (debugger.sb_wait() != 3) throw TestFailure("a misaligned bus write did not give sberror 3");
  debugger.write(kDmSbAddress0, probe);
  debugger.write(kDmSbData0, ~kept);
  debugger.sb_wait();
  expect_equal(sim.dram.read32(probe), kept, "the DRAM word after a write with sberror set");
  debugger.sb_clear_error();
  debugger.write(kDmSbCs, 1u << kSbAccessShift);
  debugger.write(kDmSbAddress0, probe);
  debugger.write(kDmSbData0, ~kept);
  if (debugger.sb_wait() != 4) throw TestFailure("a 16-bit bus write did not give sberror 4");
  debugger.sb_clear_error();
  expect_equal(sim.dram.read32(probe), kept, "the DRAM word after rejected bus writes");
  errors += 2;

  // sbbusyerror with a slow DRAM, for each access that can meet a busy bus
  sim.dram.settings.latency_min = 200;
  sim.dram.settings.latency_max = 250;
  unsigned busy_seen = 0;
  auto expect_busy_error = [&](const char *what) {
    const uint32_t cs = debugger.read(kDmSbCs);
    if (!(cs & kSbBusyError)) throw TestFailure(format("%s did not set sbbusyerror, sbcs 0x%08x", what, cs));
    if (cs & kSbBusy) ++busy_seen;
    sim.wait([&] { return !(debugger.read(kDmSbCs) & kSbBusy); }, 4000, "sbbusy to clear");
    ++errors;
  };
  auto expect_no_access = [&](const char *what) {
    debugger.write(kDmSbData0, ~kept);
    sim.run(600);
    if (debugger.read(kDmSbCs) & kSbBusy) throw TestFailure(format("a bus write started with sbbusyerror set (%s)", what));
    expect_equal(sim.dram.read32(probe), kept, format("the DRAM word after a write with sbbusyerror set (%s)", what));
    debugger.write(kDmSbCs, 2u << kSbAccessShift | kSbBusyError);
    if (debugger.read(kDmSbCs) & kSbBusyError) throw TestFailure("sbbusyerror did not clear");
  };

  debugger.sb_configure(kSbReadOnAddr);
  debugger.write(kDmSbAddress0, probe);
  debugger.write(kDmSbAddress0, probe + 4);
  expect_busy_error("an sbaddress0 write during a read");
  expect_equal(debugger.read(kDmSbAddress0), probe, "sbaddress0 written during a read");
  expect_equal(debugger.read(kDmSbData0), kept, "sbdata0 of the read");
  debugger.sb_configure(0);
  expect_no_access("after an sbaddress0 write");

  debugger.sb_configure(kSbReadOnAddr);
  debugger.write(kDmSbAddress0, probe);
  debugger.read(kDmSbData0);
  expect_busy_error("an sbdata0 read during a read");
  expect_equal(debugger.read(kDmSbData0), kept, "sbdata0 of a read that met an sbdata0 read");
  debugger.sb_configure(0);
  expect_no_access("after an sbdata0 read");

  const uint32_t next = probe + 8;
  const uint32_t stored = 0xB0B00000u | (sim.env.random.word() & 0xFFFF);
  debugger.write(kDmSbAddress0, next);
  debugger.write(kDmSbData0, stored);
  debugger.write(kDmSbData0, ~stored);
  expect_busy_error("an sbdata0 write during a write");
  expect_equal(sim.dram.read32(next), stored, "the DRAM word written while a second write met sbbusy");
  debugger.sb_configure(0);
  expect_no_access("after an sbdata0 write");
  if (busy_seen == 0) throw TestFailure("sbbusy was never seen set behind an access that set sbbusyerror");

  return format("%u commands answered within %llu cycles of their DMI request (longest %llu, next DMI request %llu "
                "cycles later at the earliest), %u errors reached, cycles=%llu",
                commands, static_cast<unsigned long long>(kCommandBound), static_cast<unsigned long long>(longest),
                static_cast<unsigned long long>(shortest_gap), errors, static_cast<unsigned long long>(sim.env.cycle));
}

// Single step over ALU, vector and trapping instructions

std::string test_debug_step(Sim &sim, const Options &options) {
  start(sim, 1500000);
  Debugger debugger(sim);
  debugger.activate();
  Target target(sim, options, kModeRegisters);
  target.run.boot(all_harts());
  target.wait_ready(all_harts());
  const uint32_t spin = target.symbol("debug_spin");
  const uint32_t code = target.symbol("debug_step_code");
  const uint32_t trap = target.symbol("debug_step_trap");
  const uint32_t handler = target.symbol("debug_trap");
  unsigned steps = 0;

  for (unsigned c = 0; c < kBuild.clusters; ++c) {
    const unsigned h = c * kBuild.cores + kBuild.cores - 1;
    halt_at(debugger, sim, h, spin);

    // Five halfwords in, and a filled output so that the tail shows
    const uint32_t input = tcdm_base(c) + 0x2000 + 0x100 * (h % kBuild.cores);
    const uint32_t output = input + 0x40;
    uint16_t values[6];
    for (unsigned i = 0; i < 6; ++i) values[i] = static_cast<uint16_t>(sim.env.random.word());
    for (unsigned i = 0; i < 3; ++i) {
      if (debugger.sb_write(input + 4 * i, values[2 * i] | static_cast<uint32_t>(values[2 * i + 1]) << 16)) {
        throw TestFailure("a system bus write of the step input failed");
      }
      if (debugger.sb_write(output + 4 * i, 0xFFFFFFFFu)) throw TestFailure("a system bus write failed");
    }
    debugger.select(h);
    debugger.write_register(kRegGpr + 10, input);
    debugger.write_register(kRegGpr + 11, output);
    debugger.write_register(kCsrDpc, code);
    const uint32_t dcsr = debugger.read_register(kCsrDcsr);
    debugger.write_register(kCsrDcsr, dcsr | kDcsrStep);

    auto step_to = [&](uint32_t pc, const char *what) {
      debugger.step(h);
      const uint32_t dpc = debugger.read_register(kCsrDpc);
      if (dpc != pc) throw TestFailure(format("hart %u: after a step over %s dpc is 0x%08x, expected 0x%08x", h, what,
                                              dpc, pc));
      const uint32_t cause = dcsr_cause(debugger.read_register(kCsrDcsr));
      if (cause != kCauseStep) throw TestFailure(format("hart %u: dcsr.cause %u after a step", h, cause));
      ++steps;
    };
    step_to(code + 4, "addi");
    expect_equal(debugger.read_register(kRegGpr + 5), expected_gpr(h, 5) + 1, "x5 after the stepped addi");
    step_to(code + 8, "vle16.v");
    step_to(code + 12, "vadd.vv");
    step_to(trap, "vse16.v");

    // The stepped store is complete once the hart has halted again
    for (unsigned i = 0; i < 3; ++i) {
      uint32_t word = 0;
      if (debugger.sb_read(output + 4 * i, word)) throw TestFailure("a system bus read of the step output failed");
      const uint16_t low = static_cast<uint16_t>(2 * values[2 * i]);
      const uint16_t high = i == 2 ? 0xFFFF : static_cast<uint16_t>(2 * values[2 * i + 1]);
      expect_equal(word, low | static_cast<uint32_t>(high) << 16, format("output word %u of the stepped vector store", i));
    }

    debugger.select(h);
    step_to(handler, "an illegal instruction");
    expect_equal(debugger.read_register(kCsrMcause), kIllegalInstruction, "mcause after stepping into the trap");
    expect_equal(debugger.read_register(kCsrMepc), trap, "mepc after stepping into the trap");
    step_to(handler + 4, "the first instruction of the handler");

    debugger.write_register(kCsrDcsr, dcsr & ~kDcsrStep);
    debugger.write_register(kCsrDpc, spin);
    debugger.resume(h);
    expect_running(debugger, h);
  }
  return format("%u steps, cycles=%llu", steps, static_cast<unsigned long long>(sim.env.cycle));
}

// System bus access

std::string test_debug_sba(Sim &sim, const Options &) {
  start(sim, 1000000);
  sim.dram.add_error_range(kSlvErrBase, kErrorWindow, kAxiSlvErr);
  Debugger debugger(sim);
  debugger.activate();
  unsigned accesses = 0;

  const uint32_t sbcs = debugger.read(kDmSbCs);
  expect_equal(sbcs, 1u << 29 | 2u << kSbAccessShift | 32u << 5 | 1u << 2, "sbcs after reset");

  struct Window {
    const char *name;
    uint32_t base;
    uint32_t size;
  };
  std::vector<Window> windows;
  for (unsigned c = 0; c < kBuild.clusters; ++c) windows.push_back({"shared memory", tcdm_base(c), kBuild.tcdm_bytes});
  windows.push_back({"L2", kL2Base, kBuild.l2_bytes});
  windows.push_back({"DRAM", kDramBase + 0x100000, 0x1000});

  for (const Window &window : windows) {
    const uint32_t first = window.base + 0x40;
    const uint32_t last = window.base + window.size - 4;

    // Single accesses at both ends
    for (uint32_t address : {first, last}) {
      const uint32_t value = sim.env.random.word();
      if (debugger.sb_write(address, value)) throw TestFailure(format("%s write at 0x%08x failed", window.name, address));
      uint32_t read = 0;
      if (debugger.sb_read(address, read)) throw TestFailure(format("%s read at 0x%08x failed", window.name, address));
      expect_equal(read, value, format("%s word 0x%08x", window.name, address));
      if (window.base == kDramBase + 0x100000) expect_equal(sim.dram.read32(address), value, "the DRAM model word");
      accesses += 2;
    }

    // Bursts with autoincrement
    constexpr unsigned kBurst = 8;
    const uint32_t burst = window.base + 0x100;
    uint32_t values[kBurst];
    debugger.sb_configure(kSbAutoIncrement);
    debugger.write(kDmSbAddress0, burst);
    for (unsigned i = 0; i < kBurst; ++i) {
      values[i] = sim.env.random.word();
      debugger.write(kDmSbData0, values[i]);
      if (debugger.sb_wait()) throw TestFailure(format("%s burst write %u failed", window.name, i));
    }
    expect_equal(debugger.read(kDmSbAddress0), burst + 4 * kBurst, "sbaddress0 after a write burst");
    debugger.sb_configure(kSbAutoIncrement | kSbReadOnAddr | kSbReadOnData);
    debugger.write(kDmSbAddress0, burst);
    for (unsigned i = 0; i < kBurst; ++i) {
      if (debugger.sb_wait()) throw TestFailure(format("%s burst read %u failed", window.name, i));
      if (i == kBurst - 1) debugger.sb_configure(kSbAutoIncrement);
      expect_equal(debugger.read(kDmSbData0), values[i], format("%s burst word %u", window.name, i));
    }
    expect_equal(debugger.read(kDmSbAddress0), burst + 4 * kBurst, "sbaddress0 after a read burst");
    accesses += 2 * kBurst;
  }

  // Sizes other than 32 bits and misaligned addresses never reach the bus
  const uint32_t probe = kDramBase + 0x100040;
  const uint32_t kept = sim.dram.read32(probe);
  for (uint32_t access : {0u, 1u, 3u, 4u}) {
    debugger.write(kDmSbCs, access << kSbAccessShift);
    debugger.write(kDmSbAddress0, probe);
    debugger.write(kDmSbData0, ~kept);
    const unsigned error = debugger.sb_wait();
    if (error != 4) throw TestFailure(format("sbaccess %u gave sberror %u, expected 4", access, error));
    debugger.sb_clear_error();
  }
  debugger.sb_configure(0);
  debugger.write(kDmSbAddress0, probe + 2);
  debugger.write(kDmSbData0, ~kept);
  if (debugger.sb_wait() != 3) throw TestFailure("a misaligned write did not give sberror 3");
  debugger.sb_clear_error();
  expect_equal(sim.dram.read32(probe), kept, "the DRAM word after rejected writes");

  // Error responses, and no access while sberror is set
  std::vector<uint32_t> failing = {0x00001000u, 0x20000000u, tcdm_base(0) + kBuild.tcdm_bytes,
                                    kL2Base + kBuild.l2_bytes, kSlvErrBase};
  if (kBuild.clusters < 4) failing.push_back(tcdm_base(kBuild.clusters));
  for (uint32_t address : failing) {
    uint32_t value = 0;
    const unsigned error = debugger.sb_read(address, value);
    if (error != 2) throw TestFailure(format("a read of 0x%08x gave sberror %u, expected 2", address, error));
    debugger.sb_configure(kSbAutoIncrement);
    debugger.write(kDmSbAddress0, address);
    debugger.write(kDmSbData0, 0);
    if (debugger.sb_wait() != 2) throw TestFailure(format("a write to 0x%08x did not give sberror 2", address));
    expect_equal(debugger.read(kDmSbAddress0), address, "sbaddress0 after a failed access");
    debugger.write(kDmSbAddress0, probe);
    debugger.write(kDmSbData0, ~kept);
    debugger.sb_wait();
    expect_equal(sim.dram.read32(probe), kept, "the DRAM word after a write with sberror set");
    debugger.sb_clear_error();
    accesses += 3;
  }

  // sbbusyerror for an access started while one is in flight
  sim.dram.settings.latency_min = 200;
  sim.dram.settings.latency_max = 250;
  debugger.sb_configure(kSbReadOnAddr);
  debugger.write(kDmSbAddress0, probe);
  debugger.write(kDmSbAddress0, probe + 4);
  const uint32_t busy_status = debugger.read(kDmSbCs);
  if (!(busy_status & kSbBusyError)) throw TestFailure("an sbaddress0 write during a DRAM read did not set sbbusyerror");
  sim.wait([&] { return !(debugger.read(kDmSbCs) & kSbBusy); }, 4000, "sbbusy to clear");
  expect_equal(debugger.read(kDmSbData0), kept, "sbdata0 of the read that set sbbusyerror");
  debugger.sb_clear_error();
  return format("%u bus accesses, cycles=%llu", accesses, static_cast<unsigned long long>(sim.env.cycle));
}

// A core halted while it waits at a barrier

std::string test_debug_barrier_halt(Sim &sim, const Options &options) {
  start(sim, 1000000);
  Debugger debugger(sim);
  debugger.activate();
  Target target(sim, options, kModeBarrier);
  const uint32_t arrived = target.symbol("debug_arrived");
  const uint32_t released = target.symbol("debug_released");
  const uint32_t wait = target.symbol("debug_barrier_wait");
  target.run.boot(cluster_harts(0));

  sim.wait(
      [&] {
        for (unsigned k = 1; k < kBuild.cores; ++k) {
          if (sim.dram.read32(arrived + 4 * k) != 1) return false;
        }
        return true;
      },
      200000, "every member core to arrive at the barrier");
  sim.run(1000);

  const unsigned h = 1;
  debugger.halt(h);
  expect_equal(debugger.read_register(kCsrDpc), wait, "dpc of the core halted in its wait load");
  const uint32_t cause = dcsr_cause(debugger.read_register(kCsrDcsr));
  if (cause != kCauseHaltReq) throw TestFailure(format("dcsr.cause %u", cause));
  expect_equal(sim.dram.read32(released + 4 * h), 0, "the release mark of the halted core");

  // The wait runs again and still waits
  debugger.resume(h);
  sim.run(500);
  expect_running(debugger, h);
  expect_equal(sim.dram.read32(released + 4 * h), 0, "the release mark after resume, before the release");

  sim.apb_write(apb_doorbell(0), 1);
  target.run.finish_passed(200000);
  sim.wait(
      [&] {
        for (unsigned k = 1; k < kBuild.cores; ++k) {
          if (sim.dram.read32(released + 4 * k) != 1) return false;
        }
        return true;
      },
      100000, "every member core to leave the barrier with status 1");
  return format("halted at the wait load, released after resume, cycles=%llu",
                static_cast<unsigned long long>(sim.env.cycle));
}

// Halts while vector stores are in flight

std::string test_debug_vector_halt(Sim &sim, const Options &options) {
  start(sim, 1500000);
  Debugger debugger(sim);
  debugger.activate();
  Target target(sim, options, kModeVector, true);
  const uint32_t bump = target.symbol("debug_vector_bump");
  const uint32_t out = tcdm_base(0) + kVectorOut;
  const uint32_t vlmax = kBuild.vlen() * 8 / 32;
  const uint32_t slot_bytes = vlmax * 4;
  target.run.boot(1);

  unsigned inside = 0;
  for (unsigned attempt = 0; attempt < 60 && inside < 3; ++attempt) {
    sim.run(sim.env.random.range(50, 250));
    debugger.halt(0);
    const uint32_t dpc = debugger.read_register(kCsrDpc);
    const uint32_t a1 = debugger.read_register(kRegGpr + 11);
    const uint32_t iterations = debugger.read_register(kRegGpr + 8);
    if (a1 < out || a1 > out + kVectorIterations * slot_bytes || iterations == kVectorIterations ||
        dpc < bump - 12 || dpc > bump + 8) {
      debugger.resume(0);
      continue;
    }
    ++inside;
    expect_equal(debugger.read_register(kCsrVl), vlmax, "vl in the vector loop");
    expect_equal(debugger.read_register(kCsrVstart), 0, "vstart at a halt");

    // Every store before dpc has landed, including one just issued
    uint32_t complete = (a1 - out) / slot_bytes;
    if (dpc == bump) ++complete;
    const uint32_t from = complete > 2 ? complete - 2 : 0;
    for (uint32_t slot = from; slot < complete; ++slot) {
      for (uint32_t i = 0; i < vlmax; ++i) {
        uint32_t value = 0;
        if (debugger.sb_read(out + slot * slot_bytes + 4 * i, value)) throw TestFailure("a system bus read failed");
        expect_equal(value, 2 * kVectorAddend * (slot + 1),
                     format("element %u of slot %u at a halt with dpc 0x%08x", i, slot, dpc));
      }
    }
    debugger.resume(0);
  }
  if (inside == 0) throw TestFailure("no halt landed inside the vector loop");

  target.run.finish_passed(400000);
  target.run.compare("debug_vector_done", "debug_ready");
  return format("%u halts inside the vector loop, compare=%s, cycles=%llu", inside, target.run.mode().c_str(),
                static_cast<unsigned long long>(sim.env.cycle));
}

// ndmreset from the debugger

std::string test_debug_ndmreset(Sim &sim, const Options &options) {
  start(sim, 1500000);
  Debugger debugger(sim);
  debugger.activate();
  Target target(sim, options, kModeRegisters);
  const uint32_t entry = target.run.program.image.entry;
  sim.apb_write(apb_irq_mask(0), 1);
  target.run.boot(all_harts());
  target.wait_ready(all_harts());

  for (unsigned h = 0; h < kBuild.harts(); ++h) {
    debugger.select(h);
    if (!(debugger.status() & kAllHaveReset)) throw TestFailure(format("hart %u: havereset clear after reset", h));
    debugger.set_control(kAckHaveReset);
    if (debugger.status() & kAnyHaveReset) throw TestFailure(format("hart %u: havereset set after ackhavereset", h));
  }

  // State that ndmreset must leave alone
  debugger.write(kDmData0, 0x13579BDFu);
  debugger.sb_configure(0);
  debugger.write(kDmSbAddress0, kDramBase + 0x200000);

  // Halt on reset for the first and the last hart
  const unsigned last = kBuild.harts() - 1;
  debugger.request_halt(0);
  debugger.wait_status(kAllHalted, "no halt");
  target.clear_ready();
  debugger.request_halt(last);
  debugger.set_ndmreset(true, kHaltReq);
  if (!(debugger.status() & kAllUnavail)) throw TestFailure("the selected hart is available during ndmreset");
  sim.run(100);
  for (unsigned h = 1; h < last; ++h) {
    debugger.select(h);
    const uint32_t status = debugger.status();
    if (!(status & kAllUnavail) || (status & (kAllHalted | kAllRunning))) {
      throw TestFailure(format("hart %u during ndmreset: dmstatus 0x%08x", h, status));
    }
  }
  expect_equal(debugger.read(kDmHaltSum0), 0, "haltsum0 during ndmreset");
  expect_equal(sim.apb_read(kApbBootAddr), entry, "BOOT_ADDR during ndmreset");
  expect_equal(sim.apb_read(kApbFetchEn), all_harts(), "FETCH_EN during ndmreset");
  expect_equal(sim.apb_read(apb_irq_mask(0)), 1, "IRQ_MASK[0] during ndmreset");
  expect_equal(debugger.read(kDmData0), 0x13579BDFu, "data0 during ndmreset");
  expect_equal(debugger.read(kDmSbAddress0), kDramBase + 0x200000, "sbaddress0 during ndmreset");
  uint32_t word = 0;
  if (debugger.sb_read(kDramBase + 0x200000, word)) throw TestFailure("a system bus read failed during ndmreset");
  expect_equal(word, sim.dram.read32(kDramBase + 0x200000), "a DRAM word read over the bus during ndmreset");

  debugger.select(last);
  debugger.set_ndmreset(false, kHaltReq);
  debugger.wait_status(kAllHalted, "no halt after ndmreset");
  expect_equal(debugger.read_register(kCsrDpc), entry, "dpc of the last hart halted on reset");
  debugger.clear_halt(last);
  debugger.request_halt(0);
  debugger.wait_status(kAllHalted, "no halt after ndmreset");
  expect_equal(debugger.read_register(kCsrDpc), entry, "dpc of hart 0 halted on reset");
  debugger.clear_halt(0);

  // The other harts booted again
  target.wait_ready(all_harts() & ~(1u | 1u << last));
  for (unsigned h = 0; h < kBuild.harts(); ++h) {
    debugger.select(h);
    if (!(debugger.status() & kAllHaveReset)) throw TestFailure(format("hart %u: havereset clear after ndmreset", h));
    debugger.set_control(kAckHaveReset);
    if (debugger.status() & kAnyHaveReset) throw TestFailure(format("hart %u: havereset set after ackhavereset", h));
  }
  debugger.resume(0);
  debugger.resume(last);
  target.wait_ready(all_harts());
  return format("halted on reset at 0x%08x, cycles=%llu", entry, static_cast<unsigned long long>(sim.env.cycle));
}

// A stopped cluster seen from the debugger

std::string test_debug_stopped_cluster(Sim &sim, const Options &options) {
  start(sim, 1500000);
  Debugger debugger(sim);
  debugger.activate();
  Target target(sim, options, kModePark);
  const uint32_t entry = target.run.program.image.entry;
  target.run.boot(all_harts());
  const unsigned cluster = kBuild.clusters - 1;
  const unsigned h = cluster * kBuild.cores;
  sim.run(5000);
  stop_cluster(sim, cluster);

  debugger.select(h);
  const uint32_t status = debugger.status();
  if (!(status & kAllUnavail) || (status & (kAllHalted | kAllRunning))) {
    throw TestFailure(format("hart %u of the stopped cluster: dmstatus 0x%08x", h, status));
  }
  uint32_t value = 0;
  unsigned error = debugger.sb_read(tcdm_base(cluster) + 0x40, value);
  if (error != 2) throw TestFailure(format("a bus read of the stopped cluster gave sberror %u, expected 2", error));
  error = debugger.sb_write(tcdm_base(cluster) + 0x40, 0);
  if (error != 2) throw TestFailure(format("a bus write to the stopped cluster gave sberror %u, expected 2", error));
  if (debugger.sb_write(tcdm_base(0) + 0x40, 0x600Du) || debugger.sb_read(tcdm_base(0) + 0x40, value) ||
      value != 0x600Du) {
    throw TestFailure("a bus access to cluster 0 failed while the last cluster was stopped");
  }

  // Requests to an unavailable hart
  debugger.select(h);
  debugger.set_control(kResumeReq);
  if (debugger.status() & kAllResumeAck) throw TestFailure("a resume of an unavailable hart was acknowledged");
  debugger.request_halt(h);
  sim.run(200);
  if (!(debugger.status() & kAllUnavail)) throw TestFailure("a halt request made a stopped hart available");
  if (debugger.read_command(kRegGpr + 1, value) != kCmdErrHaltResume) {
    throw TestFailure("a command to an unavailable hart did not give cmderr 4");
  }

  // The request takes effect when the cluster restarts
  qchannel_release(sim, cluster);
  debugger.wait_status(kAllHalted, "no halt when the cluster restarted");
  expect_equal(debugger.read_register(kCsrDpc), entry, "dpc of the hart halted at restart");
  debugger.clear_halt(h);
  debugger.resume(h);
  expect_running(debugger, h);
  return format("cycles=%llu", static_cast<unsigned long long>(sim.env.cycle));
}

// A cluster whose cores have FETCH_EN clear is stopped and restarted through
// its Q-channel, then given the shortest ndmreset the host can make. After
// each, its harts must read as running and its shared memory must serve the
// system bus at once, although no unit of the cluster has work to open its
// clock.
std::string test_reset_idle_cluster(Sim &sim, const Options &options) {
  (void)options;
  start(sim, 200000);
  Debugger debugger(sim);
  debugger.activate();
  const unsigned cluster = kBuild.clusters - 1;
  const uint32_t address = tcdm_base(cluster) + 0x80;
  uint32_t data = 0x1D1E0000u;

  auto check = [&](const char *after) {
    ++data;
    uint32_t value = 0;
    if (debugger.sb_write(address, data)) throw TestFailure(format("a bus write to the cluster failed after %s", after));
    if (debugger.sb_read(address, value)) throw TestFailure(format("a bus read of the cluster failed after %s", after));
    if (value != data) {
      throw TestFailure(format("a bus read after %s gave 0x%08x, expected 0x%08x", after, value, data));
    }
    for (unsigned k = 0; k < kBuild.cores; ++k) {
      debugger.select(cluster * kBuild.cores + k);
      const uint32_t status = debugger.status();
      if (!(status & kAllRunning) || (status & (kAllUnavail | kAllHalted))) {
        throw TestFailure(format("hart %u after %s: dmstatus 0x%08x", cluster * kBuild.cores + k, after, status));
      }
    }
  };

  sim.run(100);
  check("the block reset");
  if (qchannel_request(sim, cluster) != QState::kStopped) throw TestFailure("the idle cluster denied a stop");
  qchannel_release(sim, cluster);
  check("a Q-channel restart");
  debugger.set_ndmreset(true);
  debugger.set_ndmreset(false);
  check("ndmreset");
  return format("cycles=%llu", static_cast<unsigned long long>(sim.env.cycle));
}

// A halted hart makes the cluster deny a Q-channel request

std::string test_debug_qchannel_halted(Sim &sim, const Options &options) {
  start(sim, 1000000);
  Debugger debugger(sim);
  debugger.activate();
  Target target(sim, options, kModePark);
  target.run.boot(cluster_harts(0));
  sim.run(5000);

  debugger.halt(0);
  const uint64_t requested = sim.env.cycle;
  if (qchannel_request(sim, 0) != QState::kDenied) {
    throw TestFailure(format("a request at cycle %llu with hart 0 halted was accepted at cycle %llu",
                             static_cast<unsigned long long>(requested), static_cast<unsigned long long>(sim.env.cycle)));
  }
  qchannel_release(sim, 0);

  debugger.resume(0);
  stop_cluster(sim, 0);
  qchannel_release(sim, 0);
  return format("denied while halted, stopped after resume, cycles=%llu",
                static_cast<unsigned long long>(sim.env.cycle));
}

// Counters

struct Snapshot {
  uint32_t instret;
  uint32_t cycles;
  uint32_t events[6];  // mhpmcounter3 to mhpmcounter8
};

enum Event { kSharedMiss = 0, kL0Miss, kConflictStall, kVectorIssued, kVectorStall, kSleepRequest };

Snapshot read_snapshot(Sim &sim, uint32_t address) {
  Snapshot snapshot{};
  snapshot.instret = sim.dram.read32(address);
  snapshot.cycles = sim.dram.read32(address + 4);
  for (unsigned i = 0; i < 6; ++i) snapshot.events[i] = sim.dram.read32(address + 8 + 4 * i);
  return snapshot;
}

void expect_range(uint32_t value, uint32_t low, uint32_t high, const std::string &what) {
  if (value < low || value > high) throw TestFailure(format("%s is %u, expected %u to %u", what.c_str(), value, low, high));
}

// minstret of a straight block of 32-bit instructions, from its labels, and
// the same difference from the reference
uint32_t check_instret(Sim &sim, ProgramRun &run, const std::string &block, const Snapshot &snapshot) {
  const uint32_t count = (run.program.symbol(block + "_end") - run.program.symbol(block + "_start")) / 4;
  expect_equal(snapshot.instret, count, "minstret over " + block);
  uint32_t model = 0;
  sim.reference.read(run.program.symbol(block), &model, 4);
  expect_equal(model, count, "the reference minstret over " + block);
  return count;
}

std::unique_ptr<ProgramRun> run_counters(Sim &sim, const Options &options) {
  start(sim, 1500000);
  // End state only. Cores 0 and 1 hand over through flags in memory, and the
  // number of times a spin loop polls one depends on timing.
  std::unique_ptr<ProgramRun> run(new ProgramRun(sim, program_path(options, "top/counters"), true, false));
  run->boot(cluster_harts(0));
  run->finish_passed(600000);
  return run;
}

std::string test_counters_software(Sim &sim, const Options &options) {
  std::unique_ptr<ProgramRun> run = run_counters(sim, options);
  const Program &program = run->program;

  // Block 1: eight vector instructions, no data access
  const Snapshot block1 = read_snapshot(sim, program.symbol("counters_block1"));
  const uint32_t instret1 = check_instret(sim, *run, "counters_block1", block1);
  const uint32_t first_line = program.symbol("counters_block1_start") / 32;
  const uint32_t lines = (program.symbol("counters_block1_end") + 12) / 32 - first_line + 1;
  expect_range(block1.events[kL0Miss], lines - 1, lines + 1, "L0 misses over block 1");
  expect_range(block1.events[kSharedMiss], lines - 1, block1.events[kL0Miss], "shared-cache misses over block 1");
  expect_equal(block1.events[kConflictStall], 0, "data-port stalls over block 1");
  expect_equal(block1.events[kVectorIssued], 8, "vector instructions over block 1");
  expect_range(block1.events[kVectorStall], 0, block1.cycles, "vector stall cycles over block 1");
  expect_equal(block1.events[kSleepRequest], 0, "sleep requests over block 1");
  expect_range(block1.cycles, instret1, 100000, "mcycle over block 1");

  // Block 2: three wait loads
  const Snapshot block2 = read_snapshot(sim, program.symbol("counters_block2"));
  check_instret(sim, *run, "counters_block2", block2);
  expect_equal(block2.events[kSleepRequest], 3, "sleep requests over block 2");
  expect_equal(block2.events[kVectorIssued], 0, "vector instructions over block 2");

  // Block 3: loads held behind vector stores
  const Snapshot block3 = read_snapshot(sim, program.symbol("counters_block3"));
  check_instret(sim, *run, "counters_block3", block3);
  expect_equal(block3.events[kVectorIssued], 4, "vector instructions over block 3");
  expect_range(block3.events[kVectorStall], 4, block3.cycles, "vector stall cycles over block 3");

  // Block 4: everything inhibited
  const Snapshot block4 = read_snapshot(sim, program.symbol("counters_block4"));
  expect_equal(block4.instret, 0, "minstret while inhibited");
  uint32_t model = 0;
  sim.reference.read(program.symbol("counters_block4"), &model, 4);
  expect_equal(model, 0, "the reference minstret while inhibited");
  expect_equal(block4.cycles, 0, "mcycle while inhibited");
  for (unsigned i = 0; i < 6; ++i) expect_equal(block4.events[i], 0, format("mhpmcounter%u while inhibited", i + 3));

  // Register fields and user-mode access
  const uint32_t traps = program.symbol("counters_user_traps");
  expect_equal(sim.dram.read32(program.symbol("counters_inhibit_bits")), kCounterBits, "mcountinhibit");
  expect_equal(sim.dram.read32(program.symbol("counters_upper_halves")), 0, "the upper halves of the event counters");
  expect_equal(sim.dram.read32(traps), 8, "traps of user counter reads with mcounteren clear");
  expect_equal(sim.dram.read32(traps + 4), 1, "traps of user counter reads with mcounteren set");
  expect_equal(sim.dram.read32(traps + 8), kCounterBits, "mcounteren");
  for (uint32_t offset : {0u, 4u, 8u}) {
    sim.reference.read(traps + offset, &model, 4);
    expect_equal(model, sim.dram.read32(traps + offset), "the reference's user-mode result");
  }
  return format("L0 misses %u over %u lines, vector stalls %u, cycles=%llu", block1.events[kL0Miss], lines,
                block3.events[kVectorStall], static_cast<unsigned long long>(sim.env.cycle));
}

// Eight LMUL 8 additions of two cycles per register each. The queue holds
// four and one executes, so the last enters the queue no earlier than three
// instructions after the first started.
std::string test_counters_vector_stall(Sim &sim, const Options &options) {
  constexpr uint32_t kInstructions = 8;
  constexpr uint32_t kQueue = 4;
  constexpr uint32_t kLaneCycles = 2 * 8;
  std::unique_ptr<ProgramRun> run = run_counters(sim, options);
  const Snapshot block5 = read_snapshot(sim, run->program.symbol("counters_block5"));
  check_instret(sim, *run, "counters_block5", block5);
  expect_equal(block5.events[kVectorIssued], kInstructions, "vector instructions over block 5");
  const uint32_t stalls = (kInstructions - kQueue - 1) * kLaneCycles - kInstructions;
  expect_range(block5.events[kVectorStall], stalls, block5.cycles, "vector stall cycles over block 5");
  return format("%u vector stall cycles in %u cycles", block5.events[kVectorStall], block5.cycles);
}

std::string test_counters_gated(Sim &sim, const Options &options) {
  std::unique_ptr<ProgramRun> run = run_counters(sim, options);
  const Program &program = run->program;
  const Snapshot sleep = read_snapshot(sim, program.symbol("counters_sleep"));
  const uint32_t instret = check_instret(sim, *run, "counters_sleep", sleep);
  const uint32_t delay = sim.dram.read32(program.symbol("counters_delay_cycles"));
  if (delay < 6000) throw TestFailure(format("core 0 counted %u cycles over a loop of 3000 iterations", delay));
  expect_equal(sleep.events[kSleepRequest], 1, "sleep requests of core 1");
  expect_range(sleep.cycles, instret, delay / 4,
               format("mcycle of core 1 over a sleep of at least %u cycles", delay));
  return format("core 1 counted %u cycles while core 0 counted %u", sleep.cycles, delay);
}

// Core 0 writes each counter near its wrap and lets it count, then counts
// the same work with each mcountinhibit bit set alone. Core 1 stores into
// one bank all the while, so core 0's stores there wait for the data port.
std::string test_counters_wrap(Sim &sim, const Options &options) {
  constexpr uint32_t kMcycleStart = 0xFFFFFF00u;
  constexpr uint32_t kMcycleHigh = 0x00000A5Au;
  constexpr uint32_t kMinstretStart = 0xFFFFFFF0u;
  constexpr uint32_t kMinstretHigh = 0x0000C3C3u;
  constexpr uint32_t kDelayInstructions = 2 * 200;
  constexpr uint32_t kStraight = 40;
  constexpr uint32_t kWorkVector = 8;
  constexpr uint32_t kWorkSleeps = 2;
  constexpr uint32_t kWorkStalls = (kWorkVector - 4 - 1) * 2 * 8 - kWorkVector;
  constexpr uint32_t kSmall = 0x10000;
  const unsigned inhibit_bits[] = {0, 2, 3, 4, 5, 6, 7, 8};
  const char *counter_names[] = {"minstret", "mcycle", "mhpmcounter3", "mhpmcounter4", "mhpmcounter5",
                                 "mhpmcounter6", "mhpmcounter7", "mhpmcounter8"};

  start(sim, 400000);
  ProgramRun run(sim, program_path(options, "top/counters_wrap"), false);
  run.boot(cluster_harts(0));
  run.finish_passed(300000);
  const Program &program = run.program;

  // Wraps
  const uint32_t wrap = program.symbol("wrap_result");
  auto word = [&](uint32_t address) { return sim.dram.read32(address); };
  expect_equal(word(wrap + 4), kMcycleHigh + 1, "mcycleh after mcycle passed its low half");
  expect_range(word(wrap), kDelayInstructions - (0u - kMcycleStart), kSmall, "mcycle after its wrap");
  expect_equal(word(wrap + 12), kMinstretHigh + 1, "minstreth after minstret passed its low half");
  expect_equal(word(wrap + 8), kMinstretStart + kStraight, "minstret after its wrap");
  const uint32_t event_expected[6][2] = {{0, 0xFF}, {0, 0xFF}, {0, kSmall}, {4, 4}, {kWorkStalls - 16, kSmall}, {1, 1}};
  for (unsigned i = 0; i < 6; ++i) {
    const std::string name = format("mhpmcounter%u", i + 3);
    expect_range(word(wrap + 16 + 4 * i), event_expected[i][0], event_expected[i][1], name + " after its wrap");
    expect_equal(word(wrap + 40 + 4 * i), 0, name + "h after the wrap");
  }

  // The write that sets the bit is counted, the one that clears it is not
  const uint32_t order = program.symbol("order_result");
  const uint32_t order_expected[] = {2, 0, 0, 1};
  for (unsigned i = 0; i < 4; ++i) {
    expect_equal(word(order + 4 * i), order_expected[i], format("minstret step %u around its inhibit writes", i));
  }

  // One bit alone stops exactly its own counter
  const uint32_t result = program.symbol("inhibit_result");
  for (unsigned block = 0; block < 8; ++block) {
    const unsigned bit = inhibit_bits[block];
    const unsigned stopped = bit == 0 ? 1 : bit == 2 ? 0 : bit - 1;
    const Snapshot snapshot = read_snapshot(sim, result + 32 * block);
    const uint32_t counts[8] = {snapshot.instret,   snapshot.cycles,    snapshot.events[0], snapshot.events[1],
                                snapshot.events[2], snapshot.events[3], snapshot.events[4], snapshot.events[5]};
    const std::string label = format(" with mcountinhibit 0x%03x", 1u << bit);
    const std::string start_label = format("inhibit%u_start", block);
    const uint32_t cycle_bound = stopped == 1 ? kSmall : counts[1];
    const uint32_t instructions =
        (program.symbol(format("inhibit%u_end", block)) - program.symbol(start_label)) / 4;
    for (unsigned counter = 0; counter < 8; ++counter) {
      const std::string what = counter_names[counter] + label;
      if (counter == stopped) {
        expect_equal(counts[counter], 0, what);
      } else if (counter == 0) {
        expect_equal(counts[counter], instructions, what);
      } else if (counter == 5) {
        expect_equal(counts[counter], kWorkVector, what);
      } else if (counter == 6) {
        expect_range(counts[counter], kWorkStalls, cycle_bound, what);
      } else if (counter == 7) {
        expect_equal(counts[counter], kWorkSleeps, what);
      } else {
        expect_range(counts[counter], 1, cycle_bound, what);
      }
    }
  }
  return format("mcycle=0x%x_%08x minstret=0x%x_%08x, %u inhibit bits, cycles=%llu", word(wrap + 4), word(wrap),
                word(wrap + 12), word(wrap + 8), 8u, static_cast<unsigned long long>(sim.env.cycle));
}

// Counters through abstract access, stepped beside the reference model

std::string test_counters_abstract(Sim &sim, const Options &options) {
  constexpr unsigned kSteps = 52;
  start(sim, 1000000);
  Debugger debugger(sim);
  debugger.activate();
  Target target(sim, options, kModeRegisters);
  const uint32_t entry = target.run.program.image.entry;
  const unsigned h = kBuild.harts() - 1;

  fm_model_config_t config;
  fm_model_default_config(FM_SMALL ? FM_BUILD_SMALL : FM_BUILD_LARGE, &config);
  std::unique_ptr<fm_model_t, void (*)(fm_model_t *)> model(fm_model_create(&config), fm_model_destroy);
  uint32_t model_entry = 0;
  const std::string path = program_path(options, "top/debug_target");
  if (fm_model_load_elf(model.get(), path.c_str(), &model_entry) != 0) throw TestFailure("the model could not load " + path);
  fm_model_reset_hart(model.get(), h, entry);
  fm_model_set_fetch_enable(model.get(), h, 1);

  sim.apb_write(kApbBootAddr, entry);
  debugger.request_halt(h);
  target.run.boot(1u << h);
  debugger.wait_status(kAllHalted, "no halt before the first fetch");
  debugger.clear_halt(h);
  expect_equal(debugger.read_register(kCsrDpc), entry, "dpc of a hart halted before its first fetch");

  const uint64_t instret_start = debugger.read_counter(kCsrMinstret, kCsrMinstreth);
  const uint64_t cycles_start = debugger.read_counter(kCsrMcycle, kCsrMcycleh);
  uint32_t model_start = 0;
  fm_model_read_csr(model.get(), h, kCsrMinstret, &model_start);
  const uint32_t dcsr = debugger.read_register(kCsrDcsr);
  debugger.write_register(kCsrDcsr, dcsr | kDcsrStep);

  for (unsigned k = 1; k <= kSteps; ++k) {
    debugger.step(h);
    fm_commit_t commit;
    const fm_step_status_t status = fm_model_step(model.get(), h, &commit);
    if (status != FM_STEP_COMMIT) throw TestFailure(format("the model did not commit step %u", k));
    expect_equal(debugger.read_register(kCsrDpc), fm_model_read_pc(model.get(), h), format("dpc after step %u", k));
  }
  for (unsigned i = 1; i < 32; ++i) {
    expect_equal(debugger.read_register(kRegGpr + i), fm_model_read_xreg(model.get(), h, i),
                 format("x%u after %u steps", i, kSteps));
  }

  const uint64_t instret = debugger.read_counter(kCsrMinstret, kCsrMinstreth) - instret_start;
  uint32_t model_instret = 0;
  fm_model_read_csr(model.get(), h, kCsrMinstret, &model_instret);
  if (instret != kSteps || model_instret - model_start != kSteps) {
    throw TestFailure(format("minstret advanced by %llu over %u steps, reference %u",
                             static_cast<unsigned long long>(instret), kSteps, model_instret - model_start));
  }
  const uint64_t cycles = debugger.read_counter(kCsrMcycle, kCsrMcycleh) - cycles_start;
  if (cycles < kSteps) throw TestFailure(format("mcycle advanced by %llu over %u steps",
                                                static_cast<unsigned long long>(cycles), kSteps));
  const uint32_t misses = debugger.read_register(kCsrMhpmcounter3 + kL0Miss);
  if (misses == 0) throw TestFailure("no L0 miss counted after the first fetches");

  // Counters hold while inhibited
  debugger.write_register(kCsrMcountinhibit, kCounterBits);
  debugger.step(h);
  fm_commit_t commit;
  fm_model_step(model.get(), h, &commit);
  expect_equal(debugger.read_register(kCsrMinstret), static_cast<uint32_t>(instret_start + kSteps),
               "minstret after an inhibited step");
  debugger.write_register(kCsrMcountinhibit, 0);

  debugger.write_register(kCsrDcsr, dcsr & ~kDcsrStep);
  debugger.resume(h);
  target.wait_ready(1u << h);
  return format("%u steps beside the reference, mcycle %llu, L0 misses %u", kSteps,
                static_cast<unsigned long long>(cycles), misses);
}

const RegisterTests registered({
    {"debug_run_control", false, test_debug_run_control},
    {"debug_registers", false, test_debug_registers},
    {"debug_busy", false, test_debug_busy},
    {"debug_step", false, test_debug_step},
    {"debug_sba", false, test_debug_sba},
    {"debug_barrier_halt", false, test_debug_barrier_halt},
    {"debug_vector_halt", false, test_debug_vector_halt},
    {"debug_ndmreset", false, test_debug_ndmreset},
    {"debug_stopped_cluster", false, test_debug_stopped_cluster},
    {"debug_qchannel_halted", false, test_debug_qchannel_halted},
    {"reset_idle_cluster", false, test_reset_idle_cluster},
    {"counters_software", false, test_counters_software},
    {"counters_vector_stall", false, test_counters_vector_stall},
    {"counters_gated", false, test_counters_gated},
    {"counters_abstract", false, test_counters_abstract},
    {"counters_wrap", false, test_counters_wrap},
});

}  // namespace

}  // namespace fmh

extern "C" {

void fm_dv_dmi_request(unsigned write, unsigned address) {
  fmh::DebugRecord &record = fmh::debug_record();
  if (record.armed) record.requests.push_back({record.now(), write != 0, address});
}

void fm_dv_register_request() {
  fmh::DebugRecord &record = fmh::debug_record();
  if (record.armed) record.register_requests.push_back(record.now());
}

void fm_dv_register_done() {
  fmh::DebugRecord &record = fmh::debug_record();
  if (record.armed) record.register_answers.push_back(record.now());
}
}
