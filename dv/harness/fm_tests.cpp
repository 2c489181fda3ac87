// Top-level test cases
#include "fm_debugger.h"
#include "fm_test_util.h"

#include <algorithm>
#include <cmath>

namespace fmh {

namespace {

// Signature layout written by gen_random.py
constexpr uint32_t kRandomWindows = 4 * 1024;
constexpr uint32_t kRandomSignature = 5120;
constexpr uint32_t kRandomTrapArea = 128;
constexpr uint32_t kRandomLogEntries = 32;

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

  // DMI window: each access must be answered before the next one starts
  Debugger debugger(sim);
  debugger.activate();
  for (const uint32_t value : {0x12345678u, 0x9ABCDEF0u}) {
    debugger.write(kDmData0, value);
    const uint32_t got = debugger.read(kDmData0);
    if (got != value) throw TestFailure(format("data0 reads 0x%08x through the DMI window, expected 0x%08x", got, value));
    ++checked;
  }
  return format("%u register checks", checked);
}

std::string test_random(Sim &sim, const Options &options, unsigned seed, bool errors) {
  start(sim, 3000000);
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
  run.finish_passed(2500000);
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
  // End state only. The reference cannot follow a block reset in the middle
  // of the program, so it runs the whole program once, as the rerun does.
  ProgramRun run(sim, program_path(options, "top/traffic"), true, false);
  run.preload_random("traffic_input");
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

std::vector<TestCase> fixed_tests() {
  std::vector<TestCase> tests = {
      {"apb_registers", false, test_apb_registers},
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
  };
  for (const TestCase &test : test_registry()) tests.push_back(test);
  return tests;
}

}  // namespace

std::vector<TestCase> &test_registry() {
  static std::vector<TestCase> registry;
  return registry;
}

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
