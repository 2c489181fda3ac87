// Top-level kernels: softmax and GEMM
#include "fm_test_util.h"

#include "verilated.h"

#include <algorithm>
#include <array>
#include <cmath>
#include <cstdint>
#include <cstdio>

namespace fmh {

namespace {

// Cycle profile

// What fm_dv_core_monitor and fm_dv_vector_monitor report, added up per hart
// over windows that the hart's reads of mcycle delimit. Window w runs from
// the w-th read to the next one.
constexpr unsigned kClasses = 8;
constexpr unsigned kWindows = 16;
constexpr unsigned kPipes = 4;

struct ProfileCounts {
  std::array<uint64_t, kClasses> core{};
  std::array<std::array<uint64_t, kClasses>, kPipes> pipe{};
  std::array<uint64_t, kClasses> sequencer{};
  uint64_t conflict_lanes = 0;
  uint64_t vector_cycles = 0;
  uint64_t core_cycles = 0;
  uint64_t start = 0;
  uint64_t end = 0;
};

struct Profile {
  const uint64_t *cycle = nullptr;
  bool armed = false;
  std::vector<unsigned> window;
  std::vector<std::array<ProfileCounts, kWindows>> harts;

  // +profile_trace=HART,WINDOW prints every cycle of that window
  unsigned trace_hart = ~0u;
  unsigned trace_window = 0;

  void arm(const uint64_t *clock) {
    cycle = clock;
    armed = true;
    window.assign(kBuild.clusters * kBuild.cores, 0);
    harts.assign(kBuild.clusters * kBuild.cores, {});
    const std::string match = Verilated::threadContextp()->commandArgsPlusMatch("profile_trace=");
    if (!match.empty()) std::sscanf(match.c_str(), "+profile_trace=%u,%u", &trace_hart, &trace_window);
  }

  bool tracing(unsigned hart) const { return hart == trace_hart && window[hart] == trace_window; }

  ProfileCounts &counts(unsigned hart) { return harts[hart][window[hart]]; }
};

Profile &profile() {
  static Profile record;
  return record;
}

const char *const kCoreClasses[kClasses] = {"issue",  "fetch",  "operand", "queue-full", "vector-result",
                                            "memory", "wb-wait", "other"};
const char *const kPipeClasses[kClasses] = {"busy", "raw", "waw", "war", "bank-rule", "tcdm", "hold", "empty"};
const char *const kSequencerClasses[kClasses] = {"dispatch", "full-alu", "full-mul", "full-nlu",
                                                 "full-lsu", "sb-full",  "store-wait", "empty"};
const char *const kPipeNames[kPipes] = {"alu", "mul", "nlu", "lsu"};

// Prints window w of one hart, divided into parts of equal length (the blocks of a kernel)
void print_profile(const std::string &title, unsigned hart, unsigned w, unsigned parts) {
  const ProfileCounts &counts = profile().harts[hart][w];
  const uint64_t length = counts.end - counts.start;
  const double share = 1.0 / parts;
  std::printf("profile %s: hart %u, %llu cycles, %u part%s, cycles per part\n", title.c_str(), hart,
              static_cast<unsigned long long>(length), parts, parts == 1 ? "" : "s");
  std::string line = "profile   core";
  for (unsigned c = 0; c < kClasses; ++c) line += format(" %s=%.1f", kCoreClasses[c], counts.core[c] * share);
  line += format(" gated=%.1f", (length - std::min(length, counts.core_cycles)) * share);
  std::printf("%s\n", line.c_str());
  line = "profile   sequencer";
  for (unsigned c = 0; c < kClasses; ++c) {
    line += format(" %s=%.1f", kSequencerClasses[c], counts.sequencer[c] * share);
  }
  line += format(" gated=%.1f", (length - std::min(length, counts.vector_cycles)) * share);
  std::printf("%s\n", line.c_str());
  for (unsigned p = 0; p < kPipes; ++p) {
    line = format("profile   %s", kPipeNames[p]);
    for (unsigned c = 0; c < kClasses; ++c) line += format(" %s=%.1f", kPipeClasses[c], counts.pipe[p][c] * share);
    std::printf("%s\n", line.c_str());
  }
  std::printf("profile   tcdm waiting lane-cycles=%.1f\n", counts.conflict_lanes * share);
}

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

// Core 0 runs one pair of rows alone, then every core runs a pair of its own
// at the same time. The first row of a pair is cold, the second warm.
std::string test_softmax(Sim &sim, const Options &options, RowKind kind, bool target) {
  start(sim, 900000);
  profile().arm(&sim.env.cycle);
  ProgramRun run(sim, program_path(options, "top/softmax"));
  const unsigned pairs = 1 + kBuild.cores;
  const unsigned row_count = 2 * pairs;
  std::vector<std::vector<int16_t>> rows;
  for (unsigned r = 0; r < row_count; ++r) {
    rows.push_back(make_row(kind, sim.env.random));
    run.preload(run.program.symbol("softmax_input") + r * kRow * 2, rows.back().data(), kRow * 2);
  }
  sim.irq.allowed = 1;
  run.boot(cluster_harts(0), 1);

  run.finish_passed(800000);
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
  for (unsigned r = 0; r < row_count; ++r) {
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

  // Start and end of each row, pair by pair. The figures are the warm rows,
  // the cold ones are reported beside them.
  std::vector<uint32_t> cycles(2 * row_count);
  sim.dram.read(run.program.symbol("softmax_cycles"), cycles.data(), cycles.size() * 4);
  auto row_cycles = [&](unsigned pair, unsigned row) {
    return cycles[4 * pair + 2 * row + 1] - cycles[4 * pair + 2 * row];
  };
  const uint32_t cold = row_cycles(0, 0);
  const uint32_t warm = row_cycles(0, 1);
  std::string together = "together=";
  std::string together_cold = "cold";
  uint32_t worst_together = 0;
  for (unsigned core = 0; core < kBuild.cores; ++core) {
    together += format("%s%u", core ? "," : "", row_cycles(1 + core, 1));
    together_cold += format("%s%u", core ? "," : "=", row_cycles(1 + core, 0));
    worst_together = std::max(worst_together, row_cycles(1 + core, 1));
  }

  // Window w of a hart begins at its w-th read of mcycle. Core 0 reads it four
  // times for its own pair first.
  print_profile("softmax warm row, core 0 alone", 0, 3, 1);
  uint64_t first_start = UINT64_MAX;
  uint64_t last_start = 0;
  for (unsigned core = 0; core < kBuild.cores; ++core) {
    const unsigned window = core ? 3 : 7;
    print_profile(format("softmax warm row, every core at once, core %u", core), core, window, 1);
    first_start = std::min(first_start, profile().harts[core][window].start);
    last_start = std::max(last_start, profile().harts[core][window].start);
  }

  const std::string figures = format("cycles=%u cold=%u %s (%s, starts within %llu cycles)", warm, cold,
                                     together.c_str(), together_cold.c_str(),
                                     static_cast<unsigned long long>(last_start - first_start));
  if (target && std::max(warm, worst_together) > kSoftmaxTarget) {
    throw TestFailure(format("a warm row took more than %u cycles from first load to last store: %s",
                             kSoftmaxTarget, figures.c_str()));
  }
  return format("%s worst=%.2e compare=%s timed=%llu", figures.c_str(), worst, run.mode().c_str(),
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
  profile().arm(&sim.env.cycle);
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
  unsigned slowest = 0;
  for (unsigned core = 0; core < kBuild.cores; ++core) {
    if (cycles[4 * core + 2] - cycles[4 * core + 1] > compute) {
      compute = cycles[4 * core + 2] - cycles[4 * core + 1];
      slowest = core;
    }
  }

  // Blocks of four rows by one LMUL 4 group of 32-bit columns. Core 0 reads
  // mcycle twice more before its compute loop, in the warm-up pass.
  const unsigned blocks = (kDim / kBuild.cores / 4) * (kDim / (8 * kBuild.lanes));
  print_profile("gemm compute loop of the slowest core", slowest, slowest ? 2 : 4, blocks);
  print_profile("gemm warm-up pass of core 0", 0, 2, 1);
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
    {"softmax_target", false,
     [](Sim &sim, const Options &options) { return test_softmax(sim, options, RowKind::kRandom, true); }},
    {"gemm", false, [](Sim &sim, const Options &options) { return test_gemm(sim, options, false); }},
    {"gemm_target", true, [](Sim &sim, const Options &options) { return test_gemm(sim, options, true); }},
});

}  // namespace

}  // namespace fmh

extern "C" {

void fm_dv_core_cycle(unsigned hart, unsigned state, unsigned char mark) {
  fmh::Profile &record = fmh::profile();
  if (!record.armed || hart >= record.window.size()) return;
  fmh::ProfileCounts &counts = record.counts(hart);
  if (record.tracing(hart)) {
    std::printf("trace %llu core %s\n", static_cast<unsigned long long>(*record.cycle),
                fmh::kCoreClasses[state % fmh::kClasses]);
  }
  ++counts.core[state % fmh::kClasses];
  ++counts.core_cycles;
  if (mark && record.window[hart] + 1 < fmh::kWindows) {
    counts.end = *record.cycle;
    ++record.window[hart];
    record.counts(hart).start = *record.cycle;
  }
}

void fm_dv_vector_cycle(unsigned hart, unsigned pipes, unsigned sequencer, unsigned conflicts) {
  fmh::Profile &record = fmh::profile();
  if (!record.armed || hart >= record.window.size()) return;
  fmh::ProfileCounts &counts = record.counts(hart);
  if (record.tracing(hart)) {
    std::string line = fmh::format("trace %llu sequencer %s", static_cast<unsigned long long>(*record.cycle),
                                   fmh::kSequencerClasses[sequencer % fmh::kClasses]);
    for (unsigned p = 0; p < fmh::kPipes; ++p) {
      line += fmh::format(" %s %s", fmh::kPipeNames[p], fmh::kPipeClasses[(pipes >> (3 * p)) % fmh::kClasses]);
    }
    std::printf("%s\n", line.c_str());
  }
  for (unsigned p = 0; p < fmh::kPipes; ++p) ++counts.pipe[p][(pipes >> (3 * p)) % fmh::kClasses];
  ++counts.sequencer[sequencer % fmh::kClasses];
  counts.conflict_lanes += conflicts;
  ++counts.vector_cycles;
}
}
