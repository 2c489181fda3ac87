// Top-level vector tests: the RVV subset, custom-0 and the FP instructions on two clusters at once
#include "fm_test_util.h"

namespace fmh {

namespace {

constexpr uint64_t kModelSteps = 40000000;

unsigned last_cluster() { return kBuild.clusters - 1; }

// Every core of cluster 0 and of the last cluster runs the program. When the
// cores of the last cluster are done, its core 0 raises the host interrupt,
// and we answer with a doorbell to cluster 0, whose core 0 then ends the
// test.
class VectorRun : public HostedRun {
 public:
  using HostedRun::HostedRun;

  void boot() {
    sim_.irq.allowed = 1u << last_cluster();
    run.boot(cluster_harts(0) | cluster_harts(last_cluster()), 1u << last_cluster());
    if (lockstep_) return;
    std::string reason;
    if (sim_.reference.run(kModelSteps, model_exit_, reason)) {
      throw TestFailure("reference: the program ended before the host answered");
    }
    if (!(sim_.reference.irq_lines() >> last_cluster() & 1)) throw TestFailure("reference: " + reason);
    sim_.reference.apb_write(apb_irq_status(last_cluster()), 1);
    sim_.reference.apb_write(apb_doorbell(0), 1);
    if (!sim_.reference.run(kModelSteps, model_exit_, reason)) throw TestFailure("reference: " + reason);
  }

  void step() override {
    if (!answered_ && sim_.irq.level(last_cluster())) {
      sim_.apb_write(apb_irq_status(last_cluster()), 1);
      sim_.apb_write(apb_doorbell(0), 1);
      answered_ = true;
    }
    sim_.step();
  }

  uint32_t finish(uint64_t limit) override {
    wait([this] { return sim_.dram.mailbox_written(); }, limit, "the test mailbox write");
    if (!answered_) throw TestFailure("the test ended before the last cluster raised its host interrupt");
    return exit_code();
  }

 protected:
  std::string host_state() const override {
    return answered_ ? "host interrupt answered" : "host interrupt not raised";
  }

 private:
  bool answered_ = false;
};

// Banks per cluster, from the specification: 32 in the large build, 16 in the small one
constexpr uint32_t kBanks = FM_SMALL ? 16 : 32;

// Sections of the operations program
constexpr uint32_t kArithmetic = 1;
constexpr uint32_t kMemory = 2;

std::string run_vector_program(Sim &sim, const Options &options, const std::string &name, uint32_t sections,
                               uint64_t limit) {
  start(sim, limit + 100000);
  VectorRun vector(sim, program_path(options, name));
  uint32_t bank_row = 0;
  if (vector.run.program.image.symbol("vec_bank_row", bank_row)) {
    const uint32_t stride = 4 * kBanks;
    vector.run.preload(bank_row, &stride, sizeof(stride));
  }
  if (sections) vector.run.preload(vector.run.program.symbol("vec_sections"), &sections, sizeof(sections));
  vector.boot();
  vector.finish_passed(limit);
  vector.compare("vec_signature", "vec_signature_end");

  // DMA status reads that found a copy still pending while core 0 waited for it
  std::string dma;
  uint32_t polls = 0;
  if (vector.run.program.image.symbol("vec_dma_polls", polls)) {
    for (unsigned cluster : {0u, last_cluster()}) {
      const uint32_t count = sim.dram.read32(polls + 4 * cluster);
      sim.dram.cover[format("vector_dma_pending_polls_%u", cluster)] += count;
      dma += format(" dma_pending_polls_%u=%u", cluster, count);
    }
  }
  return format("cycles=%llu harts=%u%s axi: %s compare=%s", static_cast<unsigned long long>(sim.env.cycle),
                2 * kBuild.cores, dma.c_str(), sim.dram.settings.describe().c_str(), vector.mode().c_str());
}

const RegisterTests registered({
    {"vector_ops", false,
     [](Sim &sim, const Options &options) {
       return run_vector_program(sim, options, "top/vector_ops", kArithmetic, 3000000);
     }},
    {"vector_memory", false,
     [](Sim &sim, const Options &options) {
       return run_vector_program(sim, options, "top/vector_ops", kMemory, 2000000);
     }},
    {"vector_chain", false,
     [](Sim &sim, const Options &options) {
       return run_vector_program(sim, options, "top/vector_chain", 0, 1000000);
     }},
    {"fp_chain", false,
     [](Sim &sim, const Options &options) {
       return run_vector_program(sim, options, "top/fp_chain", 0, 1500000);
     }},
    {"fp_reduce", false,
     [](Sim &sim, const Options &options) {
       return run_vector_program(sim, options, "top/fp_reduce", 0, 2000000);
     }},
    {"fp_nlu_convert", false,
     [](Sim &sim, const Options &options) {
       return run_vector_program(sim, options, "top/fp_nlu_convert", 0, 1000000);
     }},
});

}  // namespace

}  // namespace fmh
