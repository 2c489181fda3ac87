// Top-level test of the register access rules of the cluster peripherals and the machine CSRs
#include <algorithm>

#include "fm_test_util.h"

namespace fmh {

namespace {

// Result entries written by the program: kind, expected, seen and a pad word
constexpr uint32_t kEntryBytes = 16;
constexpr uint32_t kKindEqual = 0;
constexpr uint32_t kKindBelow = 1;

// The program's checks, in the order of its result entries
const char *const kRuleNames[] = {
    "FLUSH read",
    "MISSES growth across a write of 0xFFFF0000",
    "traps from the FLUSH read, the FLUSH write and the MISSES write",
    "traps from a read of the last ACTIVITY counter",
    "mcause of a read of the first ACTIVITY offset past the last counter",
    "mtval of that read",
    "mcause of a read of the last offset of the ACTIVITY page",
    "mcause of a write of the first ACTIVITY offset past the last counter",
    "OR of the ACTIVITY counters of cores and vector units the build lacks",
    "mie after a write of all ones",
    "mip bit 16 after a failed posted store",
    "mip bit 16 after software cleared it",
    "mip bit 16 after csrs with mie bit 16 and MIE set",
    "traps after that csrs",
    "DMA STATUS busy bit before the machine-mode WFI (premise)",
    "traps around the machine-mode WFI with MIE clear",
    "EVT_STATUS DMA bit after the machine-mode WFI",
    "cause of the first trap after a user-mode WFI with TW clear",
    "mepc of that trap",
    "traps until the user-mode ecall with TW clear",
    "cause of the first trap after a user-mode WFI with TW set",
    "mepc of that trap",
    "mtval of that trap",
};
constexpr uint32_t kRules = sizeof(kRuleNames) / sizeof(kRuleNames[0]);

// Every check that failed, with the cycle in which the harness saw its
// entry counted in DRAM
std::string failed_rules(Sim &sim, const Program &program, const std::vector<uint64_t> &seen_at) {
  const uint32_t results = program.symbol("rules_result");
  const uint32_t count = sim.dram.read32(program.symbol("rules_count"));
  std::string failures;
  for (uint32_t rule = 0; rule < kRules; ++rule) {
    const uint32_t entry = results + rule * kEntryBytes;
    const uint32_t kind = sim.dram.read32(entry);
    const uint32_t expected = sim.dram.read32(entry + 4);
    const uint32_t seen = sim.dram.read32(entry + 8);
    const bool passed = kind == kKindBelow ? seen < expected : seen == expected;
    if (rule < count && passed) continue;
    if (!failures.empty()) failures += "; ";
    if (rule >= count) {
      failures += format("check %u (%s) not reached", rule, kRuleNames[rule]);
      continue;
    }
    failures += format("check %u (%s) at cycle %llu: expected %s0x%08x, seen 0x%08x", rule, kRuleNames[rule],
                       static_cast<unsigned long long>(seen_at[rule]), kind == kKindBelow ? "below " : "", expected,
                       seen);
  }
  return failures;
}

// Core 0 of cluster 0 alone, in lockstep with the reference. The program
// checks each rule itself and goes on after a failure. The first error of
// the harness (a lockstep mismatch, say) fails the test as usual, but we
// keep the RTL running to the mailbox so that one run names every broken
// rule. Errors after the first mostly follow from the divergence, so only
// their number is given.
std::string test_register_rules(Sim &sim, const Options &options) {
  constexpr uint64_t kLimit = 800000;
  start(sim, kLimit + 100000);
  ProgramRun run(sim, program_path(options, "top/register_rules"));
  sim.dram.add_error_range(kSlvErrBase, kErrorWindow, kAxiSlvErr);
  if (!sim.reference.add_error_range(kSlvErrBase, kErrorWindow)) {
    throw TestFailure("the reference model has no bus-error ranges (fm_model_add_error_range)");
  }
  run.boot(1);

  const uint32_t count_address = run.program.symbol("rules_count");
  std::vector<uint64_t> seen_at(kRules, 0);
  uint32_t counted = 0;
  std::string first_error;
  uint64_t later_errors = 0;
  const uint64_t begin = sim.env.cycle;
  while (!sim.dram.mailbox_written()) {
    if (sim.env.cycle - begin >= kLimit) {
      if (first_error.empty()) {
        first_error = format("the test mailbox write did not happen within %llu cycles",
                             static_cast<unsigned long long>(kLimit));
      }
      break;
    }
    const uint64_t cycle = sim.env.cycle;
    try {
      sim.step();
    } catch (const TestFailure &failure) {
      // The watchdog throws before the cycle runs
      if (sim.env.cycle == cycle) throw;
      if (first_error.empty()) {
        first_error = failure.what();
      } else {
        ++later_errors;
      }
      sim.env.errors.clear();
    }
    const uint32_t count = std::min(sim.dram.read32(count_address), kRules);
    for (; counted < count; ++counted) seen_at[counted] = sim.env.cycle;
  }

  uint32_t code = 0;
  if (first_error.empty()) {
    try {
      code = run.finish(1);
    } catch (const TestFailure &failure) {
      first_error = failure.what();
    }
  }
  std::string failures = failed_rules(sim, run.program, seen_at);
  if (!first_error.empty()) {
    if (!failures.empty()) failures += "; ";
    failures += "first harness error: " + first_error;
    if (later_errors) {
      failures += format(" (and errors in %llu later cycles)", static_cast<unsigned long long>(later_errors));
    }
  }
  if (!failures.empty()) throw TestFailure(failures);
  expect_exit_zero(code);
  return format("%u checks, cycles=%llu compare=%s", kRules, static_cast<unsigned long long>(sim.env.cycle),
                run.mode().c_str());
}

const RegisterTests registered({
    {"register_rules", false, test_register_rules},
});

}  // namespace

}  // namespace fmh
