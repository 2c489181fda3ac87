// Top-level test cases
#include "fm_tests.h"

#include <algorithm>
#include <cmath>

#ifdef FM_STANDIN
#include "fm_standin.h"
#endif

namespace fmh {

namespace {

constexpr uint32_t kSlvErrBase = 0xA0000000u;
constexpr uint32_t kDecErrBase = 0xA0001000u;
constexpr uint32_t kErrorWindow = 0x1000;
constexpr double kSoftmaxBound = 1.0 / 128;
constexpr unsigned kSoftmaxTarget = 256;
constexpr unsigned kRow = 256;

// Signature layout written by gen_random.py
constexpr uint32_t kRandomWindows = 4 * 1024;
constexpr uint32_t kRandomSignature = 5120;
constexpr uint32_t kRandomTrapArea = 128;
constexpr uint32_t kRandomLogEntries = 32;

uint32_t cluster_harts(unsigned cluster) { return ((1u << kBuild.cores) - 1) << (cluster * kBuild.cores); }

class Program {
 public:
  explicit Program(const std::string &path) : path_(path) {
    std::string error;
    if (!image.read(path, error)) throw TestFailure(error);
  }

  uint32_t symbol(const std::string &name) const {
    uint32_t value = 0;
    if (!image.symbol(name, value)) throw TestFailure(format("%s has no symbol %s", path_.c_str(), name.c_str()));
    return value;
  }

  fm::ElfImage image;

 private:
  std::string path_;
};

// A program on the RTL with the reference model beside it. The reference runs
// in lockstep where the RTL reports its commits, and otherwise runs freely at
// boot so that end states can be compared.
class ProgramRun {
 public:
  ProgramRun(Sim &sim, const std::string &path, bool use_reference = true, bool allow_lockstep = true)
      : program(path), sim_(sim), use_reference_(use_reference) {
    lockstep_ = use_reference && allow_lockstep && Reference::trace_available();
    if (lockstep_) sim_.reference.enable_lockstep();
    for (const fm::Segment &segment : program.image.segments) {
      sim_.dram.write(segment.address, segment.data.data(), segment.data.size());
    }
    sim_.reference.load(program.image);
    sim_.dram.clear_mailbox();
  }

  // Writes the same bytes into DRAM and the reference
  void preload(uint32_t address, const void *data, size_t length) {
    sim_.dram.write(address, data, length);
    sim_.reference.write(address, data, length);
  }

  void boot(uint32_t fetch_mask, uint32_t irq_mask = 0) {
    for (unsigned c = 0; c < kBuild.clusters; ++c) {
      if (irq_mask >> c & 1) sim_.apb_write(apb_irq_mask(c), 1);
    }
    sim_.apb_write(kApbBootAddr, program.image.entry);
    sim_.apb_write(kApbFetchEn, fetch_mask);
    if (!use_reference_ || lockstep_) return;
    std::string reason;
    if (!sim_.reference.run(kReferenceSteps, reference_exit_, reason)) throw TestFailure("reference: " + reason);
  }

  uint32_t finish(uint64_t limit) {
    sim_.wait([this] { return sim_.dram.mailbox_written(); }, limit, "the test mailbox write");
    const uint32_t code = sim_.dram.mailbox_value() >> 1;
    if (lockstep_) {
      sim_.reference.finish();
      sim_.check_errors();
      if (sim_.reference.traced_commits() == 0) throw TestFailure("lockstep: no commit trace arrived from the RTL");
      if (!sim_.reference.finished(reference_exit_)) {
        throw TestFailure("lockstep: the reference has not reached the mailbox");
      }
    }
    if (use_reference_ && code != reference_exit_) {
      throw TestFailure(format("exit code %u, reference %u", code, reference_exit_));
    }
    return code;
  }

  void compare(const std::string &begin, const std::string &end) {
    if (!use_reference_) return;
    const uint32_t first = program.symbol(begin);
    const uint32_t last = program.symbol(end);
    std::vector<uint8_t> rtl(last - first);
    std::vector<uint8_t> model(last - first);
    sim_.dram.read(first, rtl.data(), rtl.size());
    sim_.reference.read(first, model.data(), model.size());
    size_t differences = 0;
    size_t at = 0;
    for (size_t i = 0; i < rtl.size(); ++i) {
      if (rtl[i] != model[i] && differences++ == 0) at = i;
    }
    if (differences) {
      throw TestFailure(format("%zu bytes of %s differ from the reference, first at 0x%08x (0x%02x, reference 0x%02x)",
                               differences, begin.c_str(), first + static_cast<uint32_t>(at), rtl[at], model[at]));
    }
  }

  std::string mode() const {
    if (!use_reference_) return "self-checked";
    if (lockstep_) return format("lockstep (%llu commits)", static_cast<unsigned long long>(sim_.reference.commits_checked()));
    return "end state";
  }

  Program program;

 private:
  static constexpr uint64_t kReferenceSteps = 20000000;

  Sim &sim_;
  bool use_reference_;
  bool lockstep_ = false;
  uint32_t reference_exit_ = 0;
};

std::string program_path(const Options &options, const std::string &name) {
  return options.sw_dir + "/" + name + ".elf";
}

// Host register block

std::string test_apb_registers(Sim &sim, const Options &) {
  sim.reset();
  unsigned checked = 0;
  auto expect = [&](uint32_t offset, uint32_t value, const char *name) {
    const uint32_t got = sim.apb_read(offset);
    if (got != value) throw TestFailure(format("%s reads 0x%08x, expected 0x%08x", name, got, value));
    uint32_t model = 0;
    sim.reference.apb_read(offset, model);
    if (model != value) throw TestFailure(format("%s: reference reads 0x%08x, expected 0x%08x", name, model, value));
    ++checked;
  };
  auto expect_error = [&](bool write, uint32_t offset, uint32_t strobe, const char *what) {
    const ApbResult result = sim.apb_access(write, offset, 0xFFFFFFFFu, strobe);
    if (!result.error) throw TestFailure(format("%s was not answered with PSLVERR", what));
    if (!write && result.data != 0) throw TestFailure(format("%s read 0x%08x, expected zero", what, result.data));
    ++checked;
  };

  // Reset values
  expect(kApbId, kApbIdValue, "ID");
  expect(kApbConfig, kBuild.config_register(), "CONFIG");
  expect(kApbBootAddr, kDramBase, "BOOT_ADDR");
  expect(kApbFetchEn, 0, "FETCH_EN");
  expect(kApbPowerReq, 0, "POWER_REQ");
  expect(kApbQState, 0, "QSTATE");
  for (unsigned c = 0; c < kBuild.clusters; ++c) {
    expect(apb_irq_status(c), 0, "IRQ_STATUS");
    expect(apb_irq_mask(c), 0, "IRQ_MASK");
    expect(apb_doorbell(c), 0, "DOORBELL");
  }

  // Writes
  sim.apb_write(kApbBootAddr, 0x80001237u);
  expect(kApbBootAddr, 0x80001234u, "BOOT_ADDR after a write with bits 1:0 set");
  sim.apb_write(apb_irq_mask(kBuild.clusters - 1), 1);
  expect(apb_irq_mask(kBuild.clusters - 1), 1, "IRQ_MASK");
  sim.apb_write(kApbPowerReq, 1u << (kBuild.clusters - 1));
  sim.wait([&] { return sim.qchannel.active(kBuild.clusters - 1); }, 16, "QACTIVE after POWER_REQ");
  sim.apb_write(kApbPowerReq, 0);
  expect(kApbPowerReq, 0, "POWER_REQ after clearing");

  // Errors
  expect_error(true, kApbBootAddr, 0x7, "a write with a strobe clear");
  expect(kApbBootAddr, 0x80001234u, "BOOT_ADDR after a write with a strobe clear");
  expect_error(false, 0x00C, 0xF, "a read of an unlisted offset");
  expect_error(true, 0x08C, 0xF, "a write to an unlisted offset");
  if (kBuild.clusters < 4) {
    expect_error(true, apb_irq_mask(kBuild.clusters), 0xF, "a write to IRQ_MASK of a missing cluster");
    expect_error(true, apb_doorbell(kBuild.clusters), 0xF, "a write to DOORBELL of a missing cluster");
  }
  expect(kApbFetchEn, 0, "FETCH_EN at the end");
  return format("%u register checks", checked);
}

// Softmax

enum class RowKind { kRandom, kEqual, kDominant };

std::vector<int16_t> make_row(RowKind kind, Random &random) {
  std::vector<int16_t> row(kRow);
  switch (kind) {
    case RowKind::kRandom:
      for (int16_t &x : row) x = static_cast<int16_t>(static_cast<int32_t>(random.range(0, 4095)) - 2048);
      break;
    case RowKind::kEqual: {
      const int16_t value = static_cast<int16_t>(static_cast<int32_t>(random.range(0, 4095)) - 2048);
      std::fill(row.begin(), row.end(), value);
      break;
    }
    case RowKind::kDominant: {
      const int32_t top = static_cast<int32_t>(random.range(0, 1024)) - 512;
      for (int16_t &x : row) x = static_cast<int16_t>(top - static_cast<int32_t>(random.range(5 * 256, 7 * 256)));
      row[random.range(0, kRow - 1)] = static_cast<int16_t>(top);
      break;
    }
  }
  return row;
}

std::string test_softmax(Sim &sim, const Options &options, RowKind kind, bool target) {
  sim.dram.settings.randomize(sim.env.random);
  sim.budget = 400000;
  sim.reset();
  ProgramRun run(sim, program_path(options, "top/softmax"));
  const std::vector<int16_t> row = make_row(kind, sim.env.random);
  run.preload(run.program.symbol("softmax_input"), row.data(), row.size() * 2);
  sim.irq.allowed = 1;
  run.boot(1, 1);

  const uint32_t code = run.finish(300000);
  if (code != 0) throw TestFailure(format("the program ended with code %u", code));
  run.compare("softmax_output", "softmax_output_end");

  // The line comes up with HOST_IRQ and goes down once the host clears it
  sim.wait([&] { return sim.irq.level(0); }, 500, "o_irq of cluster 0");
  const uint32_t status = sim.apb_read(apb_irq_status(0));
  if (!(status & 1)) throw TestFailure(format("IRQ_STATUS of cluster 0 is 0x%x with o_irq high", status));
  sim.apb_write(apb_irq_status(0), status);
  sim.wait([&] { return !sim.irq.level(0); }, 16, "o_irq of cluster 0 to fall after IRQ_STATUS was cleared");
  if (sim.apb_read(apb_irq_status(0)) != 0) throw TestFailure("IRQ_STATUS of cluster 0 did not clear");

  // float64 reference
  std::vector<uint16_t> output(kRow);
  sim.dram.read(run.program.symbol("softmax_output"), output.data(), kRow * 2);
  const double top = *std::max_element(row.begin(), row.end()) / 256.0;
  double sum = 0.0;
  for (int16_t x : row) sum += std::exp(x / 256.0 - top);
  double worst = 0.0;
  unsigned worst_index = 0;
  for (unsigned i = 0; i < kRow; ++i) {
    const double exact = std::exp(row[i] / 256.0 - top) / sum;
    const double error = std::fabs(output[i] / 32768.0 - exact);
    if (error > worst) {
      worst = error;
      worst_index = i;
    }
  }
  if (worst > kSoftmaxBound) {
    throw TestFailure(format("probability %u is %.6f, float64 gives %.6f, off by %.2e", worst_index,
                             output[worst_index] / 32768.0,
                             std::exp(row[worst_index] / 256.0 - top) / sum, worst));
  }

  uint32_t cycles[2];
  sim.dram.read(run.program.symbol("softmax_cycles"), cycles, sizeof(cycles));
  const uint32_t elapsed = cycles[1] - cycles[0];
  if (target && elapsed > kSoftmaxTarget) {
    throw TestFailure(format("softmax took %u cycles from first load to last store, target %u", elapsed,
                             kSoftmaxTarget));
  }
  return format("cycles=%u worst=%.2e compare=%s", elapsed, worst, run.mode().c_str());
}

// Programs that check themselves and leave a region to compare

std::string run_compared(Sim &sim, const Options &options, const std::string &name, uint32_t fetch_mask,
                         const std::string &begin, const std::string &end, uint64_t limit) {
  sim.dram.settings.randomize(sim.env.random);
  sim.budget = limit + 100000;
  sim.reset();
  ProgramRun run(sim, program_path(options, name));
  run.boot(fetch_mask);
  const uint32_t code = run.finish(limit);
  if (code != 0) throw TestFailure(format("the program ended with code %u", code));
  run.compare(begin, end);
  return format("cycles=%llu compare=%s", static_cast<unsigned long long>(sim.env.cycle), run.mode().c_str());
}

std::string test_random(Sim &sim, const Options &options, unsigned seed, bool errors) {
  sim.dram.settings.randomize(sim.env.random);
  sim.budget = 3000000;
  sim.reset();
  const std::string name = format("%s_%u", errors ? "random_errors" : "random", seed);
  ProgramRun run(sim, options.random_dir + "/" + name + ".elf");
  if (errors) {
    sim.dram.add_error_range(kSlvErrBase, kErrorWindow, kAxiSlvErr);
    sim.dram.add_error_range(kDecErrBase, kErrorWindow, kAxiDecErr);
    if (!sim.reference.add_error_range(kSlvErrBase, kErrorWindow) ||
        !sim.reference.add_error_range(kDecErrBase, kErrorWindow)) {
      throw TestFailure("the reference model has no bus-error ranges (fm_model_add_error_range)");
    }
  }
  run.boot(cluster_harts(0));
  const uint32_t code = run.finish(2500000);
  if (code != 0) throw TestFailure(format("the program ended with code 0x%x", code));
  run.compare("rnd_signature", "rnd_signature_end");

  // Trap logs, for the cover counts
  const uint32_t signature = run.program.symbol("rnd_signature") + kRandomWindows;
  uint64_t traps = 0;
  uint64_t interrupts = 0;
  for (unsigned core = 0; core < kBuild.cores; ++core) {
    const uint32_t log = signature + core * kRandomSignature + kRandomTrapArea;
    const uint32_t count = sim.dram.read32(log + 16);
    traps += count;
    interrupts += sim.dram.read32(log + 20);
    for (uint32_t entry = 0; entry < std::min(count, kRandomLogEntries); ++entry) {
      ++sim.dram.cover[format("trap_cause_%u", sim.dram.read32(log + 32 + 16 * entry))];
      if (sim.dram.read32(log + 40 + 16 * entry)) ++sim.dram.cover["trap_vstart_nonzero"];
    }
  }
  sim.dram.cover["posted_store_interrupts"] += interrupts;
  return format("cycles=%llu traps=%llu interrupts=%llu axi: %s compare=%s",
                static_cast<unsigned long long>(sim.env.cycle), static_cast<unsigned long long>(traps),
                static_cast<unsigned long long>(interrupts), sim.dram.settings.describe().c_str(),
                run.mode().c_str());
}

// Block reset with traffic in flight

std::string test_block_reset(Sim &sim, const Options &options) {
  sim.dram.settings.randomize(sim.env.random);
  sim.dram.settings.latency_max = std::max(sim.dram.settings.latency_max, 100u);
  sim.budget = 1500000;
  sim.reset();
  ProgramRun run(sim, program_path(options, "top/traffic"), true, false);
  std::vector<uint8_t> input(run.program.symbol("traffic_input_end") - run.program.symbol("traffic_input"));
  for (uint8_t &byte : input) byte = static_cast<uint8_t>(sim.env.random.word());
  run.preload(run.program.symbol("traffic_input"), input.data(), input.size());
  run.boot(cluster_harts(0));

  sim.wait([&] { return sim.dram.reads_outstanding() + sim.dram.writes_outstanding() >= 4; }, 400000,
           "four AXI transactions in flight");
  const unsigned in_flight = sim.dram.reads_outstanding() + sim.dram.writes_outstanding();

  // An access held through the reset must see PREADY low all along
  sim.assert_reset();
  sim.run(2);
  sim.apb.probe(true);
  sim.run(12);
  sim.apb.probe(false);
  sim.run(Sim::kResetCycles - 14);
  if (sim.apb.probe_cycles_ready()) {
    throw TestFailure(format("PREADY high in %llu cycles of the block reset",
                             static_cast<unsigned long long>(sim.apb.probe_cycles_ready())));
  }

  // An APB access and full AXI readiness from the first cycle after the reset
  sim.dram.ready_after_reset = 8;
  sim.dram.clear_mailbox();
  sim.release_reset();
  const uint64_t released = sim.env.cycle;
  sim.apb.start(false, kApbId, 0);
  sim.wait([&] { return !sim.apb.busy(); }, ApbHost::kTimeout + 4, "the first APB access after the reset");
  const uint64_t id_read = sim.env.cycle;
  if (sim.apb.result().error || sim.apb.result().data != kApbIdValue) {
    throw TestFailure(format("ID read right after the reset gave 0x%08x (PSLVERR %u)", sim.apb.result().data,
                             sim.apb.result().error));
  }
  if (sim.apb_read(kApbFetchEn) != 0) throw TestFailure("FETCH_EN survived the block reset");

  sim.apb_write(kApbBootAddr, run.program.image.entry);
  const uint64_t enabled = sim.env.cycle;
  sim.apb_write(kApbFetchEn, cluster_harts(0));
  sim.wait([&] { return !sim.dram.reads_since_reset().empty(); }, 2000, "the first fetch after the reset");
  const AxiDram::ReadRecord first = sim.dram.reads_since_reset().front();
  const uint32_t boot = run.program.image.entry;
  if (!(first.address <= boot && boot < first.address + first.beats * AxiDram::kBusBytes)) {
    throw TestFailure(format("first read after the reset is at 0x%08x (%u beats), boot address 0x%08x",
                             first.address, first.beats, boot));
  }

  const uint32_t code = run.finish(1000000);
  if (code != 0) throw TestFailure(format("the program ended with code %u after the reset", code));
  run.compare("traffic_result", "traffic_result_end");
  return format("reset with %u transactions in flight, ID read done %llu cycles after release, first fetch %llu "
                "cycles after the FETCH_EN write began, compare=%s",
                in_flight, static_cast<unsigned long long>(id_read - released),
                static_cast<unsigned long long>(first.cycle - enabled), run.mode().c_str());
}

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

#ifdef FM_STANDIN
// Runs a test with a fault planted in the stand-in, which the harness must report
std::string expect_caught(Sim &sim, const Options &options, Fault fault, const std::string &fragment,
                          const std::function<std::string(Sim &, const Options &)> &body) {
  standin_hooks().fault = fault;
  sim.dram.stall_floor = 0.3;
  try {
    body(sim, options);
  } catch (const TestFailure &failure) {
    const std::string message = failure.what();
    if (message.find(fragment) == std::string::npos) {
      throw TestFailure("the planted fault was reported as: " + message);
    }
    sim.env.errors.clear();
    sim.env.error_count = 0;
    return "caught: " + message;
  }
  throw TestFailure("the planted fault went unnoticed");
}

std::string test_ordering(Sim &sim, const Options &options) {
  return run_compared(sim, options, "top/ordering", 1, "order_result", "order_result_end", 400000);
}

std::string test_softmax_random(Sim &sim, const Options &options) {
  return test_softmax(sim, options, RowKind::kRandom, false);
}

std::vector<TestCase> planted_tests() {
  struct Planted {
    const char *name;
    Fault fault;
    const char *fragment;
    std::string (*body)(Sim &, const Options &);
  };
  static const Planted planted[] = {
      {"planted_register_write", Fault::kRegisterWrite, "register write differs", test_ordering},
      {"planted_cross_4k", Fault::kCross4k, "crosses a 4 KiB boundary", test_ordering},
      {"planted_unstable_address", Fault::kUnstableAddress, "AW payload changed", test_ordering},
      {"planted_overlap", Fault::kOverlap, "overlaps an outstanding write", test_ordering},
      {"planted_write_last", Fault::kWriteLast, "WLAST", test_ordering},
      {"planted_qchannel", Fault::kQChannel, "raised QACCEPTn while QREQn is low", test_qchannel_stop},
      {"planted_memory", Fault::kMemory, "differ from the reference", test_softmax_random},
      {"planted_interrupt", Fault::kInterrupt, "unexpected interrupt", test_ordering},
      {"planted_hang", Fault::kHang, "did not happen within", test_ordering},
  };
  std::vector<TestCase> tests;
  for (const Planted &entry : planted) {
    tests.push_back({entry.name, false, [entry](Sim &sim, const Options &options) {
                       return expect_caught(sim, options, entry.fault, entry.fragment, entry.body);
                     }});
  }
  return tests;
}
#endif

std::vector<TestCase> fixed_tests() {
  std::vector<TestCase> tests = {
      {"apb_registers", false, test_apb_registers},
      {"softmax_random", false,
       [](Sim &sim, const Options &options) { return test_softmax(sim, options, RowKind::kRandom, false); }},
      {"softmax_equal", false,
       [](Sim &sim, const Options &options) { return test_softmax(sim, options, RowKind::kEqual, false); }},
      {"softmax_dominant", false,
       [](Sim &sim, const Options &options) { return test_softmax(sim, options, RowKind::kDominant, false); }},
      {"softmax_target", true,
       [](Sim &sim, const Options &options) { return test_softmax(sim, options, RowKind::kRandom, true); }},
      {"tiles", false,
       [](Sim &sim, const Options &options) {
         return run_compared(sim, options, "top/tiles", cluster_harts(0), "tile_errors", "tile_image_end", 600000);
       }},
      {"ordering", false,
       [](Sim &sim, const Options &options) {
         return run_compared(sim, options, "top/ordering", 1, "order_result", "order_result_end", 400000);
       }},
      {"traffic", false,
       [](Sim &sim, const Options &options) {
         return run_compared(sim, options, "top/traffic", cluster_harts(0), "traffic_result", "traffic_result_end",
                             1000000);
       }},
      {"block_reset", false, test_block_reset},
      {"qchannel_stop", false, test_qchannel_stop},
      {"qchannel_deny_event", false, test_qchannel_deny_event},
      {"qchannel_deny_error", false, test_qchannel_deny_error},
      {"qchannel_power_request", false, test_qchannel_power_request},
  };
#ifdef FM_STANDIN
  for (const TestCase &test : planted_tests()) tests.push_back(test);
#endif
  return tests;
}

}  // namespace

bool find_test(const std::string &name, TestCase &found) {
  for (const TestCase &test : fixed_tests()) {
    if (test.name == name) {
      found = test;
      return true;
    }
  }
  for (const char *prefix : {"random_errors_", "random_"}) {
    const std::string head(prefix);
    if (name.compare(0, head.size(), head) != 0) continue;
    const std::string digits = name.substr(head.size());
    if (digits.empty() || digits.find_first_not_of("0123456789") != std::string::npos) return false;
    const unsigned seed = static_cast<unsigned>(std::stoul(digits));
    const bool errors = head == "random_errors_";
    found = {name, false, [seed, errors](Sim &sim, const Options &options) {
               return test_random(sim, options, seed, errors);
             }};
    return true;
  }
  return false;
}

std::vector<std::string> test_names() {
  std::vector<std::string> names;
  for (const TestCase &test : fixed_tests()) names.push_back(test.name);
  names.push_back("random_N");
  names.push_back("random_errors_N");
  return names;
}

}  // namespace fmh
