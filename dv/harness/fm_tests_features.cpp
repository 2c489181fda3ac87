// Top-level tests of the address map, protection, code changes, barrier rules and NLU special results
#include "fm_test_util.h"

namespace fmh {

namespace {

// Hart 0 alone: holes, widths, fetch regions, atomics, vector elements and DMA shapes
std::string test_access_map(Sim &sim, const Options &options) {
  return run_compared(sim, options, "top/access_map", 1, "map_result", "map_result_end", 400000);
}

// Cores 0 and 1 of cluster 0: fence.i on code in DRAM and L2, and FLUSH from another core
std::string test_icache_code(Sim &sim, const Options &options) {
  return run_compared(sim, options, "top/icache_code", cluster_harts(0), "icache_result", "icache_result_end",
                      400000);
}

// Hart 0 alone: user mode under the four PMP regions, lock, MPRV and mstatus.VS
std::string test_pmp_user(Sim &sim, const Options &options) {
  return run_compared(sim, options, "top/pmp_user", 1, "pmp_result", "pmp_result_end", 400000);
}

// Cores 0 and 1 of cluster 0: every barrier, a double arrival, a non-participant and a mask write
std::string test_barrier_rules(Sim &sim, const Options &options) {
  return run_compared(sim, options, "top/barrier_rules", cluster_harts(0), "barrier_result", "barrier_result_end",
                      400000);
}

// Hart 0 alone: every NLU instruction on the special and corner inputs of the specification
std::string test_nlu_corners(Sim &sim, const Options &options) {
  return run_compared(sim, options, "top/nlu_corners", 1, "nlu_result", "nlu_result_end", 400000);
}

const RegisterTests registered({
    {"access_map", false, test_access_map},
    {"icache_code", false, test_icache_code},
    {"pmp_user", false, test_pmp_user},
    {"barrier_rules", false, test_barrier_rules},
    {"nlu_corners", false, test_nlu_corners},
});

}  // namespace

}  // namespace fmh
