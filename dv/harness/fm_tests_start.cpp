// Top-level case for a long serialized store in lockstep
#include "fm_debugger.h"
#include "fm_test_util.h"

namespace fmh {

namespace {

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
  const uint32_t code = run.finish(400000);
  if (code != 0) throw TestFailure(format("the program ended with code %u", code));
  run.compare("serial_result", "serial_result_end");
  return format("cycles=%llu stores=%llu compare=%s", static_cast<unsigned long long>(sim.env.cycle),
                static_cast<unsigned long long>(sim.reference.stores_checked()), run.mode().c_str());
}

const RegisterTests registered({
    {"serial_store", false, test_serial_store},
});

}  // namespace

}  // namespace fmh
