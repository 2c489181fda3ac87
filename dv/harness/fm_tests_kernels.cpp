// Top-level kernels: softmax
#include "fm_test_util.h"

#include <algorithm>
#include <cmath>

namespace fmh {

namespace {

constexpr double kSoftmaxBound = 1.0 / 128;
constexpr unsigned kSoftmaxTarget = 256;
constexpr unsigned kRow = 256;

// Softmax

enum class RowKind { kRandom, kEqual, kDominant };

std::vector<int16_t> make_row(RowKind kind, Random &random) {
  std::vector<int16_t> row(kRow);
  switch (kind) {
    case RowKind::kRandom:
      for (int16_t &x : row) x = static_cast<int16_t>(static_cast<int32_t>(random.range(0, 4095)) - 2048);
      break;
    case RowKind::kEqual: {
      const int16_t value = static_cast<int16_t>(static_cast<int32_t>(random.range(0, 4095)) - 2048);
      std::fill(row.begin(), row.end(), value);
      break;
    }
    case RowKind::kDominant: {
      const int32_t top = static_cast<int32_t>(random.range(0, 1024)) - 512;
      for (int16_t &x : row) x = static_cast<int16_t>(top - static_cast<int32_t>(random.range(5 * 256, 7 * 256)));
      row[random.range(0, kRow - 1)] = static_cast<int16_t>(top);
      break;
    }
  }
  return row;
}

std::string test_softmax(Sim &sim, const Options &options, RowKind kind, bool target) {
  sim.dram.settings.randomize(sim.env.random);
  sim.budget = 400000;
  sim.reset();
  ProgramRun run(sim, program_path(options, "top/softmax"));
  const std::vector<int16_t> row = make_row(kind, sim.env.random);
  run.preload(run.program.symbol("softmax_input"), row.data(), row.size() * 2);
  sim.irq.allowed = 1;
  run.boot(1, 1);

  const uint32_t code = run.finish(300000);
  if (code != 0) throw TestFailure(format("the program ended with code %u", code));
  run.compare("softmax_output", "softmax_output_end");

  // The line comes up with HOST_IRQ and goes down once the host clears it
  sim.wait([&] { return sim.irq.level(0); }, 500, "o_irq of cluster 0");
  const uint32_t status = sim.apb_read(apb_irq_status(0));
  if (!(status & 1)) throw TestFailure(format("IRQ_STATUS of cluster 0 is 0x%x with o_irq high", status));
  sim.apb_write(apb_irq_status(0), status);
  sim.wait([&] { return !sim.irq.level(0); }, 16, "o_irq of cluster 0 to fall after IRQ_STATUS was cleared");
  if (sim.apb_read(apb_irq_status(0)) != 0) throw TestFailure("IRQ_STATUS of cluster 0 did not clear");

  // float64 reference
  std::vector<uint16_t> output(kRow);
  sim.dram.read(run.program.symbol("softmax_output"), output.data(), kRow * 2);
  const double top = *std::max_element(row.begin(), row.end()) / 256.0;
  double sum = 0.0;
  for (int16_t x : row) sum += std::exp(x / 256.0 - top);
  double worst = 0.0;
  unsigned worst_index = 0;
  for (unsigned i = 0; i < kRow; ++i) {
    const double exact = std::exp(row[i] / 256.0 - top) / sum;
    const double error = std::fabs(output[i] / 32768.0 - exact);
    if (error > worst) {
      worst = error;
      worst_index = i;
    }
  }
  if (worst > kSoftmaxBound) {
    throw TestFailure(format("probability %u is %.6f, float64 gives %.6f, off by %.2e", worst_index,
                             output[worst_index] / 32768.0,
                             std::exp(row[worst_index] / 256.0 - top) / sum, worst));
  }

  uint32_t cycles[2];
  sim.dram.read(run.program.symbol("softmax_cycles"), cycles, sizeof(cycles));
  const uint32_t elapsed = cycles[1] - cycles[0];
  if (target && elapsed > kSoftmaxTarget) {
    throw TestFailure(format("softmax took %u cycles from first load to last store, target %u", elapsed,
                             kSoftmaxTarget));
  }
  return format("cycles=%u worst=%.2e compare=%s", elapsed, worst, run.mode().c_str());
}


const RegisterTests registered({
    {"softmax_random", false,
     [](Sim &sim, const Options &options) { return test_softmax(sim, options, RowKind::kRandom, false); }},
    {"softmax_equal", false,
     [](Sim &sim, const Options &options) { return test_softmax(sim, options, RowKind::kEqual, false); }},
    {"softmax_dominant", false,
     [](Sim &sim, const Options &options) { return test_softmax(sim, options, RowKind::kDominant, false); }},
    {"softmax_target", true,
     [](Sim &sim, const Options &options) { return test_softmax(sim, options, RowKind::kRandom, true); }},
});

}  // namespace

}  // namespace fmh
