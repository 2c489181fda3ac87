// Top-level timing of scalar loads from shared memory, measured by the program with mcycle
#include "fm_test_util.h"

namespace fmh {

namespace {

// Interface specification, Scalar core, local load and store timing: cycles
// per load of a chain in which each load's base is the previous load's
// destination (the load-use distance), of the same chain with each load
// overwriting its own base, and of independent loads
constexpr uint32_t kChainCycles = 5;
constexpr uint32_t kSelfChainCycles = 6;
constexpr uint32_t kIndependentCycles = 1;

constexpr uint32_t kLongRun = 64;
constexpr uint32_t kShortRun = 32;
constexpr uint32_t kPerPass = 8;

// Cycles of one pass of a loop, from its long and its short run
uint32_t pass_cycles(Sim &sim, const Program &program, const std::string &body) {
  const uint32_t address = program.symbol("load_use_" + body);
  const uint32_t long_run = sim.dram.read32(address);
  const uint32_t short_run = sim.dram.read32(address + 4);
  const uint32_t passes = kLongRun - kShortRun;
  if (long_run <= short_run || (long_run - short_run) % passes != 0) {
    throw TestFailure(format("the %s loop took %u cycles for %u passes and %u for %u, which is not a whole number "
                             "of cycles per pass",
                             body.c_str(), long_run, kLongRun, short_run, kShortRun));
  }
  return (long_run - short_run) / passes;
}

// Core 0 of cluster 0 alone, with its code in the L0 and every request
// granted at once. Each pass of a chain is bound by its loads alone, since
// the loop counter, the branch and its bubbles fit in the stall cycles. The
// independent loads must cost no more than ALU instructions in the same
// loop.
std::string test_load_use(Sim &sim, const Options &options) {
  start(sim, 400000);
  ProgramRun run(sim, program_path(options, "top/load_use"));
  run.boot(1);
  run.finish_passed(200000);

  const Program &program = run.program;
  const uint32_t alu = pass_cycles(sim, program, "alu");
  const uint32_t chain = pass_cycles(sim, program, "chain");
  const uint32_t chain_self = pass_cycles(sim, program, "chain_self");
  const uint32_t independent = pass_cycles(sim, program, "independent");
  const std::string figures = format("cycles per pass of 8: ALU %u, chain %u, self chain %u, independent loads %u",
                                     alu, chain, chain_self, independent);
  if (chain != kChainCycles * kPerPass) {
    throw TestFailure(format("%s. The chain takes %.2f cycles per load, specified %u", figures.c_str(),
                             chain / static_cast<double>(kPerPass), kChainCycles));
  }
  if (chain_self != kSelfChainCycles * kPerPass) {
    throw TestFailure(format("%s. The self chain takes %.2f cycles per load, specified %u", figures.c_str(),
                             chain_self / static_cast<double>(kPerPass), kSelfChainCycles));
  }
  if (independent != alu + (kIndependentCycles - 1) * kPerPass) {
    throw TestFailure(format("%s. Independent loads take %d cycles more per pass than ALU instructions, specified "
                             "one load per cycle",
                             figures.c_str(), static_cast<int>(independent - alu)));
  }
  return format("%s, load-use distance %u, one load per cycle, compare=%s", figures.c_str(), kChainCycles,
                run.mode().c_str());
}

const RegisterTests registered({
    {"load_use", false, test_load_use},
});

}  // namespace

}  // namespace fmh
