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

// Core 0 of cluster 0 alone. The program checks each rule itself and goes
// on after a failure, so that one run names every broken rule. The
// reference follows in lockstep, and a divergence is reported after the
// failed checks.
std::string test_register_rules(Sim &sim, const Options &options) {
  start(sim, 900000);
  ProgramRun run(sim, program_path(options, "top/register_rules"));
  sim.dram.add_error_range(kSlvErrBase, kErrorWindow, kAxiSlvErr);
  if (!sim.reference.add_error_range(kSlvErrBase, kErrorWindow)) {
    throw TestFailure("the reference model has no bus-error ranges (fm_model_add_error_range)");
  }
  run.boot(1);

  const uint32_t count_address = run.program.symbol("rules_count");
  std::vector<uint64_t> seen_at(kRules, 0);
  uint32_t counted = 0;
  uint32_t code = 0;
  std::string error;
  try {
    sim.wait(
        [&] {
          const uint32_t count = std::min(sim.dram.read32(count_address), kRules);
          for (; counted < count; ++counted) seen_at[counted] = sim.env.cycle;
          return sim.dram.mailbox_written();
        },
        800000, "the test mailbox write");
    code = run.finish(1);
  } catch (const TestFailure &failure) {
    error = failure.what();
  }

  const std::string failures = failed_rules(sim, run.program, seen_at);
  if (!failures.empty()) throw TestFailure(failures + (error.empty() ? "" : "; then " + error));
  if (!error.empty()) throw TestFailure(error);
  expect_exit_zero(code);
  return format("%u checks, cycles=%llu compare=%s", kRules, static_cast<unsigned long long>(sim.env.cycle),
                run.mode().c_str());
}

const RegisterTests registered({
    {"register_rules", false, test_register_rules},
});

}  // namespace

}  // namespace fmh
