// Runs one top-level test and prints its result line
#include <cstdio>
#include <cstdlib>
#include <fstream>

#include "fm_sim.h"
#include "fm_tests.h"
#include "verilated.h"

#define FM_DUT_NAME "top"

namespace {

// Each test draws its own stream from the seed, so that tests differ
uint64_t test_seed(uint64_t seed, const std::string &name) {
  uint64_t hash = 1469598103934665603ull;
  for (char c : name) hash = (hash ^ static_cast<uint8_t>(c)) * 1099511628211ull;
  return seed ^ hash;
}

std::string plusarg(VerilatedContext &context, const std::string &name, const std::string &fallback) {
  const std::string match = context.commandArgsPlusMatch((name + "=").c_str());
  if (match.empty()) return fallback;
  return match.substr(name.size() + 2);
}

void usage() {
  std::printf("usage: Vfm_dut +test=NAME [+seed=N] [+sw=DIR] [+random=DIR] [+cover=FILE] [+waves=FILE]\n"
              "       [+verilator+seed+N +verilator+rand+reset+2]\ntests:");
  for (const std::string &name : fmh::test_names()) std::printf(" %s", name.c_str());
  std::printf("\n");
}

void write_cover(const fmh::Options &options, const fmh::Sim &sim) {
  if (options.cover.empty()) return;
  std::ofstream file(options.cover, std::ios::app);
  for (const auto &entry : sim.dram.cover) {
    file << fmh::kBuild.name << ' ' << options.test << ' ' << entry.first << ' ' << entry.second << '\n';
  }
  for (unsigned c = 0; c < fmh::kBuild.clusters; ++c) {
    file << fmh::kBuild.name << ' ' << options.test << " q_accept_" << c << ' ' << sim.qchannel.accepts(c) << '\n';
    file << fmh::kBuild.name << ' ' << options.test << " q_deny_" << c << ' ' << sim.qchannel.denies(c) << '\n';
    file << fmh::kBuild.name << ' ' << options.test << " irq_rise_" << c << ' ' << sim.irq.rises(c) << '\n';
  }
}

}  // namespace

int main(int argc, char **argv) {
  VerilatedContext context;
  context.commandArgs(argc, argv);
  context.fatalOnError(false);

  fmh::Options options;
  options.test = plusarg(context, "test", "");
  options.seed = std::strtoull(plusarg(context, "seed", "1").c_str(), nullptr, 0);
  options.sw_dir = plusarg(context, "sw", options.sw_dir);
  options.random_dir = plusarg(context, "random", options.random_dir);
  options.cover = plusarg(context, "cover", "");
  options.waves = plusarg(context, "waves", "");

  fmh::TestCase test;
  if (options.test.empty() || !fmh::find_test(options.test, test)) {
    usage();
    return 2;
  }

  const std::string label = fmh::format("%s %s %s seed=%llu", FM_DUT_NAME, fmh::kBuild.name, options.test.c_str(),
                                        static_cast<unsigned long long>(options.seed));
  if (test.large_only && FM_SMALL) {
    std::printf("%s: FAIL this test is defined on the large build only\n", label.c_str());
    return 1;
  }

  bool passed = false;
  std::string details;
  {
    fmh::Sim sim(context, test_seed(options.seed, options.test), options.waves);
    try {
      details = test.body(sim, options);
      sim.check_errors();
      passed = true;
    } catch (const fmh::TestFailure &failure) {
      details = failure.what();
    }
    for (size_t i = 1; i < sim.env.errors.size(); ++i) std::printf("  also: %s\n", sim.env.errors[i].c_str());
    if (sim.env.error_count > sim.env.errors.size()) {
      std::printf("  and %llu more errors\n",
                  static_cast<unsigned long long>(sim.env.error_count - sim.env.errors.size()));
    }
    write_cover(options, sim);
#if VM_COVERAGE
    context.coveragep()->write();
#endif
  }
  std::printf("%s: %s %s\n", label.c_str(), passed ? "PASS" : "FAIL", details.c_str());
  return passed ? 0 : 1;
}
