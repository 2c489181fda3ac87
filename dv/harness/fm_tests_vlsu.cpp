// Top-level tests of vector memory ordering against the rest of the hart
#include "fm_test_util.h"

namespace fmh {

namespace {

// A posted DRAM store, a vector tile store, FENCE and a barrier arrival, after
// which the neighbour core reads the tile and the DRAM word
std::string test_fence_vector_store(Sim &sim, const Options &options) {
  return run_compared(sim, options, "top/fence_vector_store", cluster_harts(0), "fence_result", "fence_result_end",
                      600000);
}

const RegisterTests registered({
    {"fence_vector_store", false, test_fence_vector_store},
});

}  // namespace

}  // namespace fmh
