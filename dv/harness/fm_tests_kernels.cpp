// Top-level kernels: softmax and GEMM
#include "fm_test_util.h"

#include <algorithm>
#include <cmath>

namespace fmh {

namespace {

constexpr double kSoftmaxBound = 1.0 / 128;
constexpr unsigned kSoftmaxTarget = 256;
constexpr unsigned kRow = 256;
constexpr unsigned kSoftmaxRows = 2;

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

// Worst error of one output row against the float64 softmax of its input
double softmax_error(const std::vector<int16_t> &row, const uint16_t *output, unsigned &worst_index, double &exact_at) {
  const double top = *std::max_element(row.begin(), row.end()) / 256.0;
  double sum = 0.0;
  for (int16_t x : row) sum += std::exp(x / 256.0 - top);
  double worst = 0.0;
  worst_index = 0;
  exact_at = 0.0;
  for (unsigned i = 0; i < kRow; ++i) {
    const double exact = std::exp(row[i] / 256.0 - top) / sum;
    const double error = std::fabs(output[i] / 32768.0 - exact);
    if (error >= worst) {
      worst = error;
      worst_index = i;
      exact_at = exact;
    }
  }
  return worst;
}

std::string test_softmax(Sim &sim, const Options &options, RowKind kind, bool target) {
  start(sim, 600000);
  ProgramRun run(sim, program_path(options, "top/softmax"));
  std::vector<std::vector<int16_t>> rows;
  for (unsigned r = 0; r < kSoftmaxRows; ++r) {
    rows.push_back(make_row(kind, sim.env.random));
    run.preload(run.program.symbol("softmax_input") + r * kRow * 2, rows.back().data(), kRow * 2);
  }
  sim.irq.allowed = 1;
  run.boot(1, 1);

  run.finish_passed(500000);
  run.compare("softmax_output", "softmax_output_end");

  // The line comes up with HOST_IRQ and goes down once the host clears it
  sim.wait([&] { return sim.irq.level(0); }, 500, "o_irq of cluster 0");
  const uint32_t status = sim.apb_read(apb_irq_status(0));
  if (!(status & 1)) throw TestFailure(format("IRQ_STATUS of cluster 0 is 0x%x with o_irq high", status));
  sim.apb_write(apb_irq_status(0), status);
  sim.wait([&] { return !sim.irq.level(0); }, 16, "o_irq of cluster 0 to fall after IRQ_STATUS was cleared");
  if (sim.apb_read(apb_irq_status(0)) != 0) throw TestFailure("IRQ_STATUS of cluster 0 did not clear");

  // float64 reference
  double worst = 0.0;
  for (unsigned r = 0; r < kSoftmaxRows; ++r) {
    std::vector<uint16_t> output(kRow);
    sim.dram.read(run.program.symbol("softmax_output") + r * kRow * 2, output.data(), kRow * 2);
    unsigned index = 0;
    double exact = 0.0;
    const double error = softmax_error(rows[r], output.data(), index, exact);
    if (error > kSoftmaxBound) {
      throw TestFailure(format("row %u probability %u is %.6f, float64 gives %.6f, off by %.2e", r, index,
                               output[index] / 32768.0, exact, error));
    }
    worst = std::max(worst, error);
    if (std::all_of(rows[r].begin(), rows[r].end(), [&](int16_t value) { return value == rows[r][0]; })) {
      ++sim.dram.cover["softmax_row_all_max"];
    }
  }

  // The figure is the warm row, the cold one is reported beside it
  uint32_t cycles[2 * kSoftmaxRows];
  sim.dram.read(run.program.symbol("softmax_cycles"), cycles, sizeof(cycles));
  const uint32_t cold = cycles[1] - cycles[0];
  const uint32_t warm = cycles[3] - cycles[2];
  if (target && warm > kSoftmaxTarget) {
    throw TestFailure(format("the warm row took %u cycles from first load to last store, target %u (cold row %u)",
                             warm, kSoftmaxTarget, cold));
  }
  return format("cycles=%u cold=%u worst=%.2e compare=%s timed=%llu", warm, cold, worst, run.mode().c_str(),
                static_cast<unsigned long long>(sim.reference.timed_values()));
}

// GEMM

constexpr unsigned kDim = 64;
constexpr double kGemmTarget = 0.75;
constexpr uint32_t kRequantShift = 16;

int8_t requantize(int32_t accumulator, int32_t scale, uint32_t shift) {
  const int64_t product = static_cast<int64_t>(accumulator) * scale;
  const int64_t rounded = (product + (shift ? int64_t{1} << (shift - 1) : 0)) >> shift;
  return static_cast<int8_t>(std::min<int64_t>(127, std::max<int64_t>(-128, rounded)));
}

std::string test_gemm(Sim &sim, const Options &options, bool target) {
  start(sim, 1500000);
  ProgramRun run(sim, program_path(options, "top/gemm"));

  // A row-major, B packed four k to a word so that a row of words is unit stride
  std::vector<int8_t> a(kDim * kDim);
  std::vector<int8_t> b(kDim * kDim);
  for (int8_t &value : a) value = static_cast<int8_t>(sim.env.random.word());
  for (int8_t &value : b) value = static_cast<int8_t>(sim.env.random.word());
  std::vector<uint8_t> b_packed(kDim * kDim);
  for (unsigned k = 0; k < kDim; ++k) {
    for (unsigned n = 0; n < kDim; ++n) {
      b_packed[(k / 4) * kDim * 4 + n * 4 + k % 4] = static_cast<uint8_t>(b[k * kDim + n]);
    }
  }
  const int32_t scale = static_cast<int32_t>(sim.env.random.range(64, 127));
  const uint32_t params[2] = {kBuild.cores, static_cast<uint32_t>(scale) | kRequantShift << 16};
  run.preload(run.program.symbol("gemm_a"), a.data(), a.size());
  run.preload(run.program.symbol("gemm_b"), b_packed.data(), b_packed.size());
  run.preload(run.program.symbol("gemm_params"), params, sizeof(params));
  run.boot(cluster_harts(0));

  run.finish_passed(1200000);

  // MACs per cycle per core, over the compute loop of the slowest core and over the whole kernel
  uint32_t cycles[4 * 4];
  sim.dram.read(run.program.symbol("gemm_cycles"), cycles, sizeof(cycles));
  const double macs = static_cast<double>(kDim) * kDim * kDim / kBuild.cores;
  const double peak = 4.0 * kBuild.lanes;
  uint32_t compute = 0;
  for (unsigned core = 0; core < kBuild.cores; ++core) {
    compute = std::max(compute, cycles[4 * core + 2] - cycles[4 * core + 1]);
  }
  const uint32_t kernel = cycles[3] - cycles[0];
  const double compute_rate = macs / compute;
  const double kernel_rate = macs / kernel;
  const std::string figures =
      format("compute=%u cycles (%.2f MAC/cycle, %.1f%% of peak) kernel=%u cycles (%.2f MAC/cycle, %.1f%%)", compute,
             compute_rate, 100.0 * compute_rate / peak, kernel, kernel_rate, 100.0 * kernel_rate / peak);

  // Independent product in 64-bit integers, against C as packed by the program
  std::vector<uint8_t> c_packed(kDim * kDim);
  sim.dram.read(run.program.symbol("gemm_c"), c_packed.data(), c_packed.size());
  unsigned saturated = 0;
  for (unsigned m = 0; m < kDim; ++m) {
    for (unsigned n = 0; n < kDim; ++n) {
      int64_t sum = 0;
      for (unsigned k = 0; k < kDim; ++k) sum += int64_t{a[m * kDim + k]} * b[k * kDim + n];
      const int8_t expected = requantize(static_cast<int32_t>(sum), scale, kRequantShift);
      if (expected == 127 || expected == -128) ++saturated;
      const int8_t seen = static_cast<int8_t>(c_packed[(m / 4) * kDim * 4 + n * 4 + m % 4]);
      if (seen != expected) {
        throw TestFailure(format("C[%u][%u] is %d, the integer product gives %d (sum %lld, scale %d), %s", m, n,
                                 seen, expected, static_cast<long long>(sum), scale, figures.c_str()));
      }
    }
  }

  run.compare("gemm_c", "gemm_c_end");
  if (target && compute_rate < kGemmTarget * peak) {
    throw TestFailure(format("below %.0f%% of peak: %s", 100.0 * kGemmTarget, figures.c_str()));
  }
  return format("%s saturated=%u compare=%s timed=%llu", figures.c_str(), saturated, run.mode().c_str(),
                static_cast<unsigned long long>(sim.reference.timed_values()));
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
    {"gemm", false, [](Sim &sim, const Options &options) { return test_gemm(sim, options, false); }},
    {"gemm_target", true, [](Sim &sim, const Options &options) { return test_gemm(sim, options, true); }},
});

}  // namespace

}  // namespace fmh
