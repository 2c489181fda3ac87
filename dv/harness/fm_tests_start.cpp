// Top-level cases for the boot address and for long serialized stores in lockstep
#include "fm_debugger.h"
#include "fm_test_util.h"

namespace fmh {

namespace {

constexpr uint64_t kAvailablePolls = 200;
constexpr uint64_t kIdleCycles = 64;

// The host selects the entry only once cluster 0 has left reset and its
// harts sit idle, so the address must be taken at the FETCH_EN write
std::string test_boot_address(Sim &sim, const Options &options) {
  start(sim, 300000);
  ProgramRun run(sim, program_path(options, "top/boot_address"), Reference::trace_available());
  const uint32_t entry = run.program.symbol("boot_entry");

  Debugger debugger(sim);
  debugger.activate();
  debugger.select(0);
  const uint64_t start = sim.env.cycle;
  unsigned polls = 0;
  while (debugger.status() & kAllUnavail) {
    if (++polls >= kAvailablePolls) throw TestFailure("hart 0 still reads as unavailable after the reset");
  }
  const uint64_t available = sim.env.cycle - start;
  sim.run(kIdleCycles);
  if (!sim.dram.reads_since_reset().empty()) throw TestFailure("an AXI read before FETCH_EN was written");

  sim.apb_write(kApbBootAddr, entry);
  const uint64_t enabled = sim.env.cycle;
  sim.apb_write(kApbFetchEn, cluster_harts(0));
  sim.wait([&] { return !sim.dram.reads_since_reset().empty(); }, 2000, "the first fetch after FETCH_EN");
  const AxiDram::ReadRecord first = sim.dram.reads_since_reset().front();
  if (!(first.address <= entry && entry < first.address + first.beats * AxiDram::kBusBytes)) {
    throw TestFailure(format("first read after FETCH_EN is at 0x%08x (%u beats), BOOT_ADDR 0x%08x", first.address,
                             first.beats, entry));
  }

  const uint32_t code = run.finish(200000);
  if (code != 0) throw TestFailure(format("the program ended with code %u, 1 is a boot from the reset value", code));
  return format("available after %llu cycles, first fetch %llu cycles after the FETCH_EN write began, compare=%s",
                static_cast<unsigned long long>(available), static_cast<unsigned long long>(first.cycle - enabled),
                run.mode().c_str());
}

// Every element of an indexed store into DRAM waits for the write response
// of the one before, and the hart commits the store only after the last.
// With 200 to 250 cycles per response the instruction outlasts the 20000
// cycles in which lockstep expects a store on both sides.
std::string test_serial_store(Sim &sim, const Options &options) {
  if (!Reference::trace_available()) throw TestFailure("this test needs the lockstep trace (TOP_TRACE=1)");
  sim.dram.settings = AxiSettings{};
  sim.dram.settings.latency_min = 200;
  sim.dram.settings.latency_max = 250;
  sim.budget = 500000;
  sim.reset();
  ProgramRun run(sim, program_path(options, "top/serial_store"));
  run.boot(1);
  run.finish_passed(400000);
  run.compare("serial_result", "serial_result_end");
  return format("cycles=%llu stores=%llu compare=%s", static_cast<unsigned long long>(sim.env.cycle),
                static_cast<unsigned long long>(sim.reference.stores_checked()), run.mode().c_str());
}

const RegisterTests registered({
    {"boot_address", false, test_boot_address},
    {"serial_store", false, test_serial_store},
});

}  // namespace

}  // namespace fmh
