// Top-level floating-point kernels: FP8 and BF16 GEMM, softmax, LayerNorm, GELU and the dot-product rates
#include "fm_fp_check.h"
#include "fm_test_util.h"

#include <algorithm>
#include <array>
#include <cmath>
#include <cstdint>
#include <cstdlib>
#include <vector>

namespace fmh {

namespace {

// GEMM

constexpr unsigned kDim = 64;
constexpr double kGemmTarget = 0.75;

enum class Fp8 { kE4M3, kE5M2 };

const FloatFormat &fp8_format(Fp8 format) { return format == Fp8::kE4M3 ? kE4M3 : kE5M2; }

// A random FP8 code: mostly values from 2^-3 to 2^2, with zeros,
// subnormals and a few large values that saturate the narrow result. No
// NaN and no infinity.
uint8_t random_fp8(Random &random, Fp8 format) {
  const bool e4m3 = format == Fp8::kE4M3;
  const uint32_t sign = random.chance(0.5) ? 0x80 : 0;
  const unsigned fraction_bits = e4m3 ? 3 : 2;
  const uint32_t fraction = random.range(0, (1u << fraction_bits) - 1);
  uint32_t exponent;
  if (random.chance(0.05)) return static_cast<uint8_t>(sign);
  if (random.chance(0.05)) {
    return static_cast<uint8_t>(sign | std::max<uint32_t>(fraction, 1));
  }
  if (random.chance(0.02)) {
    exponent = e4m3 ? random.range(13, 15) : random.range(27, 30);
  } else {
    exponent = e4m3 ? random.range(4, 9) : random.range(12, 17);
  }
  uint32_t code = sign | exponent << fraction_bits | fraction;
  // E4M3 S.1111.111 is NaN
  if (e4m3 && (code & 0x7F) == 0x7F) code -= 1;
  return static_cast<uint8_t>(code);
}

// A random BF16 code: values from 2^-3 to 2^3, with zeros and subnormals,
// which read as zero
uint16_t random_bf16(Random &random) {
  const uint32_t sign = random.chance(0.5) ? 0x8000 : 0;
  if (random.chance(0.05)) return static_cast<uint16_t>(sign);
  if (random.chance(0.02)) return static_cast<uint16_t>(sign | random.range(1, 0x7F));
  return static_cast<uint16_t>(sign | random.range(124, 130) << 7 | random.range(0, 0x7F));
}

// One addition of product terms to an FP32 addend under the rules: an
// exactly cancelling sum of nonzero terms is +0, and a sum of zeros is -0
// only when every term is -0. A product of zero has the sign of the XOR of
// its operands' signs.
struct Term {
  Exact value;
  bool negative;
};

uint32_t add_terms(uint32_t addend, const std::vector<Term> &products) {
  Exact sum = exact_f32(addend);
  bool every_negative_zero = addend == 0x80000000u;
  for (const Term &term : products) {
    sum = exact_add(sum, term.value);
    every_negative_zero = every_negative_zero && term.value.value == 0 && term.negative;
  }
  return round_exact(sum, kFloat32, every_negative_zero);
}

Term fp8_product(uint8_t a, uint8_t b, Fp8 format) {
  const FloatFormat &narrow = fp8_format(format);
  return Term{exact_multiply(exact_fp8(a, narrow), exact_fp8(b, narrow)), ((a ^ b) & 0x80) != 0};
}

Term bf16_product(uint16_t a, uint16_t b) {
  return Term{exact_multiply(exact_bf16(a), exact_bf16(b)), ((a ^ b) & 0x8000) != 0};
}

struct GemmFigures {
  uint32_t compute = 0;
  uint32_t kernel = 0;
  double rate = 0.0;
  double peak = 0.0;
  std::string text;
};

// Compute loop of the slowest core and the whole kernel, from the records
// of one format: start, compute begin, compute end, kernel end (core 0)
GemmFigures gemm_figures(Sim &sim, const ProgramRun &run, unsigned format_index, double macs_per_cycle_per_lane) {
  std::vector<uint32_t> cycles(4 * kBuild.cores);
  const uint32_t records = run.program.symbol("gemm_cycles") + format_index * kBuild.cores * 16;
  sim.dram.read(records, cycles.data(), cycles.size() * 4);
  GemmFigures figures;
  for (unsigned core = 0; core < kBuild.cores; ++core) {
    figures.compute = std::max(figures.compute, cycles[4 * core + 2] - cycles[4 * core + 1]);
  }
  figures.kernel = cycles[3] - cycles[0];
  const double macs = static_cast<double>(kDim) * kDim * kDim / kBuild.cores;
  figures.peak = macs_per_cycle_per_lane * kBuild.lanes;
  figures.rate = macs / figures.compute;
  const double kernel_rate = macs / figures.kernel;
  figures.text = format("compute=%u cycles (%.2f MAC/cycle, %.1f%% of peak) kernel=%u cycles (%.2f MAC/cycle, %.1f%%)",
                        figures.compute, figures.rate, 100.0 * figures.rate / figures.peak, figures.kernel,
                        kernel_rate, 100.0 * kernel_rate / figures.peak);
  return figures;
}

std::string test_fp_gemm8(Sim &sim, const Options &options, bool target) {
  start(sim, 3000000);
  ProgramRun run(sim, program_path(options, "top/fp_gemm8"));
  const std::array<Fp8, 2> formats = {Fp8::kE4M3, Fp8::kE5M2};
  std::array<std::vector<uint8_t>, 2> a;
  std::array<std::vector<uint8_t>, 2> b;
  for (unsigned f = 0; f < 2; ++f) {
    a[f].resize(kDim * kDim);
    b[f].resize(kDim * kDim);
    for (uint8_t &code : a[f]) code = random_fp8(sim.env.random, formats[f]);
    for (uint8_t &code : b[f]) code = random_fp8(sim.env.random, formats[f]);
    // B packed four k to a word, so that a row of words is unit stride
    std::vector<uint8_t> b_packed(kDim * kDim);
    for (unsigned k = 0; k < kDim; ++k) {
      for (unsigned n = 0; n < kDim; ++n) b_packed[(k / 4) * kDim * 4 + n * 4 + k % 4] = b[f][k * kDim + n];
    }
    run.preload(run.program.symbol("gemm_a") + f * kDim * kDim, a[f].data(), a[f].size());
    run.preload(run.program.symbol("gemm_b") + f * kDim * kDim, b_packed.data(), b_packed.size());
  }
  const uint32_t cores = kBuild.cores;
  run.preload(run.program.symbol("gemm_params"), &cores, sizeof(cores));
  run.boot(cluster_harts(0));
  run.finish_passed(2500000);

  // Each accumulator by the instruction's rule, one rounding per group of
  // four k, then back to the operands' format
  std::string figures;
  std::string below;
  unsigned saturated = 0;
  for (unsigned f = 0; f < 2; ++f) {
    const FloatFormat &narrow = fp8_format(formats[f]);
    const unsigned code = formats[f] == Fp8::kE4M3 ? 2 : 4;
    std::vector<uint8_t> c_packed(kDim * kDim);
    sim.dram.read(run.program.symbol("gemm_c") + f * kDim * kDim, c_packed.data(), c_packed.size());
    for (unsigned m = 0; m < kDim; ++m) {
      for (unsigned n = 0; n < kDim; ++n) {
        uint32_t accumulator = 0;
        for (unsigned k = 0; k < kDim; k += 4) {
          std::vector<Term> products;
          for (unsigned j = 0; j < 4; ++j) {
            products.push_back(fp8_product(b[f][(k + j) * kDim + n], a[f][m * kDim + k + j], formats[f]));
          }
          accumulator = add_terms(accumulator, products);
        }
        const uint32_t expected = convert(code, accumulator);
        // the largest finite code of the format
        if ((expected & 0x7F) == (round_exact(Exact{1, 1000}, narrow) & 0x7F)) ++saturated;
        const uint32_t seen = c_packed[(m / 4) * kDim * 4 + n * 4 + m % 4];
        if (seen != expected) {
          throw TestFailure(format("%s C[%u][%u] is 0x%02x, the harness's own arithmetic gives 0x%02x (FP32 sum "
                                   "0x%08x)",
                                   f ? "E5M2" : "E4M3", m, n, seen, expected, accumulator));
        }
      }
    }
    const GemmFigures measured = gemm_figures(sim, run, f, 4.0);
    figures += format("%s%s: %s", f ? " " : "", f ? "E5M2" : "E4M3", measured.text.c_str());
    if (target && measured.rate < kGemmTarget * measured.peak) below += f ? " E5M2" : " E4M3";
  }
  run.compare("gemm_c", "gemm_c_end");
  if (!below.empty()) {
    throw TestFailure(format("below %.0f%% of FP8 peak for%s: %s", 100.0 * kGemmTarget, below.c_str(),
                             figures.c_str()));
  }
  return format("%s saturated=%u compare=%s", figures.c_str(), saturated, run.mode().c_str());
}

std::string test_fp_gemm16(Sim &sim, const Options &options) {
  start(sim, 3000000);
  ProgramRun run(sim, program_path(options, "top/fp_gemm16"));
  std::vector<uint16_t> a(kDim * kDim);
  std::vector<uint16_t> b(kDim * kDim);
  for (uint16_t &code : a) code = random_bf16(sim.env.random);
  for (uint16_t &code : b) code = random_bf16(sim.env.random);
  // B packed two k to a word, the even k in the low half
  std::vector<uint16_t> b_packed(kDim * kDim);
  for (unsigned k = 0; k < kDim; ++k) {
    for (unsigned n = 0; n < kDim; ++n) b_packed[(k / 2) * kDim * 2 + n * 2 + k % 2] = b[k * kDim + n];
  }
  const uint32_t cores = kBuild.cores;
  run.preload(run.program.symbol("gemm_a"), a.data(), a.size() * 2);
  run.preload(run.program.symbol("gemm_b"), b_packed.data(), b_packed.size() * 2);
  run.preload(run.program.symbol("gemm_params"), &cores, sizeof(cores));
  run.boot(cluster_harts(0));
  run.finish_passed(2500000);

  // Two fused steps per pair of k, low halves first
  std::vector<uint16_t> c_packed(kDim * kDim);
  sim.dram.read(run.program.symbol("gemm_c"), c_packed.data(), c_packed.size() * 2);
  for (unsigned m = 0; m < kDim; ++m) {
    for (unsigned n = 0; n < kDim; ++n) {
      uint32_t accumulator = 0;
      for (unsigned k = 0; k < kDim; k += 2) {
        accumulator = add_terms(accumulator, {bf16_product(b[k * kDim + n], a[m * kDim + k])});
        accumulator = add_terms(accumulator, {bf16_product(b[(k + 1) * kDim + n], a[m * kDim + k + 1])});
      }
      const uint32_t expected = convert(0, accumulator);
      const uint32_t seen = c_packed[(m / 2) * kDim * 2 + n * 2 + m % 2];
      if (seen != expected) {
        throw TestFailure(format("C[%u][%u] is 0x%04x, the harness's own arithmetic gives 0x%04x (FP32 sum 0x%08x)",
                                 m, n, seen, expected, accumulator));
      }
    }
  }
  const GemmFigures measured = gemm_figures(sim, run, 0, 2.0);
  run.compare("gemm_c", "gemm_c_end");
  return format("BF16: %s compare=%s", measured.text.c_str(), run.mode().c_str());
}

// Softmax and LayerNorm

constexpr unsigned kRow = 256;
// The program's LayerNorm epsilon, 2^-16
constexpr double kEpsilon = 1.0 / 65536;
constexpr double kSoftmaxBound = 1.0 / 128;

enum class RowKind { kRandom, kEqual, kDominant };

float uniform(Random &random, double low, double high) {
  return static_cast<float>(low + (high - low) * (random.word() / 4294967296.0));
}

std::vector<float> softmax_row(RowKind kind, Random &random) {
  std::vector<float> row(kRow);
  switch (kind) {
    case RowKind::kRandom:
      for (float &x : row) x = uniform(random, -12.0, 12.0);
      break;
    case RowKind::kEqual:
      std::fill(row.begin(), row.end(), uniform(random, -20.0, 20.0));
      break;
    case RowKind::kDominant: {
      const float top = uniform(random, -4.0, 4.0);
      for (float &x : row) x = top - uniform(random, 5.0, 7.0);
      row[random.range(0, kRow - 1)] = top;
      break;
    }
  }
  return row;
}

// The worst error of a row of probabilities against float64
double softmax_error(const std::vector<double> &row, const std::vector<double> &output, unsigned &worst_index) {
  const double top = *std::max_element(row.begin(), row.end());
  double sum = 0.0;
  for (double x : row) sum += std::exp(x - top);
  double worst = 0.0;
  worst_index = 0;
  for (unsigned i = 0; i < row.size(); ++i) {
    const double error = std::fabs(output[i] - std::exp(row[i] - top) / sum);
    if (!(error < worst) || std::isnan(error)) {
      worst = std::isnan(error) ? INFINITY : error;
      worst_index = i;
    }
  }
  return worst;
}

// Every core runs an FP32 row and a BF16 row. Row r of the run (core r / 2,
// BF16 for odd r) is random, all equal or one-dominant as r mod 3 says, so
// that each kind appears in both builds.
std::string test_fp_softmax(Sim &sim, const Options &options) {
  constexpr uint32_t kInputBytes = kRow * 4 + kRow * 2;
  const RowKind kinds[3] = {RowKind::kRandom, RowKind::kEqual, RowKind::kDominant};
  const unsigned cores = kBuild.cores;
  start(sim, 900000);
  ProgramRun run(sim, program_path(options, "top/fp_softmax"));
  std::vector<std::vector<double>> rows;
  for (unsigned core = 0; core < cores; ++core) {
    const std::vector<float> values = softmax_row(kinds[(2 * core) % 3], sim.env.random);
    std::vector<uint32_t> f32(kRow);
    std::vector<double> as_f32(kRow);
    for (unsigned i = 0; i < kRow; ++i) {
      f32[i] = f32_bits(values[i]);
      as_f32[i] = values[i];
    }
    // The BF16 row from new values, cut to their upper halves
    const std::vector<float> narrow = softmax_row(kinds[(2 * core + 1) % 3], sim.env.random);
    std::vector<uint16_t> bf16(kRow);
    std::vector<double> as_bf16(kRow);
    for (unsigned i = 0; i < kRow; ++i) {
      bf16[i] = static_cast<uint16_t>(f32_bits(narrow[i]) >> 16);
      as_bf16[i] = f32_value(static_cast<uint32_t>(bf16[i]) << 16);
    }
    const uint32_t base = run.program.symbol("softmax_input") + core * kInputBytes;
    run.preload(base, f32.data(), kRow * 4);
    run.preload(base + kRow * 4, bf16.data(), kRow * 2);
    rows.push_back(as_f32);
    rows.push_back(as_bf16);
  }
  run.boot(cluster_harts(0));
  run.finish_passed(800000);
  run.compare("softmax_output", "softmax_output_end");

  double worst = 0.0;
  for (unsigned core = 0; core < cores; ++core) {
    const uint32_t base = run.program.symbol("softmax_output") + core * kInputBytes;
    std::vector<uint32_t> f32(kRow);
    std::vector<uint16_t> bf16(kRow);
    sim.dram.read(base, f32.data(), kRow * 4);
    sim.dram.read(base + kRow * 4, bf16.data(), kRow * 2);
    for (unsigned part = 0; part < 2; ++part) {
      std::vector<double> output(kRow);
      for (unsigned i = 0; i < kRow; ++i) {
        if (part == 0 && (f32[i] & 0xFFFF)) {
          throw TestFailure(format("core %u FP32 row probability %u is 0x%08x, whose low half is not zero", core, i,
                                   f32[i]));
        }
        output[i] = part == 0 ? f32_value(f32[i]) : f32_value(static_cast<uint32_t>(bf16[i]) << 16);
      }
      unsigned index = 0;
      const double error = softmax_error(rows[2 * core + part], output, index);
      if (!(error <= kSoftmaxBound)) {
        throw TestFailure(format("core %u %s row probability %u is %.6f, off by %.2e from float64", core,
                                 part ? "BF16" : "FP32", index, output[index], error));
      }
      worst = std::max(worst, error);
    }
  }

  std::vector<uint32_t> cycles(4 * cores);
  sim.dram.read(run.program.symbol("softmax_cycles"), cycles.data(), cycles.size() * 4);
  std::string f32_text = "fp32_cycles=";
  std::string bf16_text = "bf16_cycles=";
  for (unsigned core = 0; core < cores; ++core) {
    f32_text += format("%s%u", core ? "," : "", cycles[4 * core + 1]);
    bf16_text += format("%s%u", core ? "," : "", cycles[4 * core + 3]);
  }
  return format("%s (cold %u) %s (cold %u) worst=%.2e compare=%s", f32_text.c_str(), cycles[0], bf16_text.c_str(),
                cycles[2], worst, run.mode().c_str());
}

std::string test_fp_layernorm(Sim &sim, const Options &options) {
  constexpr unsigned kRows = 3;
  constexpr uint32_t kRowsBytes = kRows * kRow * 4;
  const unsigned cores = kBuild.cores;
  start(sim, 900000);
  ProgramRun run(sim, program_path(options, "top/fp_layernorm"));
  std::vector<std::vector<float>> rows;
  for (unsigned core = 0; core < cores; ++core) {
    std::vector<uint32_t> bits;
    for (unsigned r = 0; r < kRows; ++r) {
      std::vector<float> row(kRow);
      float mean = r == 2 ? uniform(sim.env.random, 2.0, 4.0) : uniform(sim.env.random, -1.0, 1.0);
      // The row of one value takes a multiple of 2^-8, so that its FP32 sum
      // and mean are exact and the centred row is exactly zero
      if (r == 1) mean = std::round(mean * 256.0f) / 256.0f;
      const float spread = r == 2 ? 1.0f : uniform(sim.env.random, 0.5, 4.0);
      for (float &x : row) x = r == 1 ? mean : mean + spread * uniform(sim.env.random, -1.7, 1.7);
      for (float x : row) bits.push_back(f32_bits(x));
      rows.push_back(row);
    }
    run.preload(run.program.symbol("layernorm_input") + core * kRowsBytes, bits.data(), kRowsBytes);
  }
  run.boot(cluster_harts(0));
  run.finish_passed(800000);
  run.compare("layernorm_output", "layernorm_output_end");

  // Against float64, within the inverse square root bound plus half a BF16
  // step of the result. The absolute term covers the FP32 sums of the mean
  // and the variance, n x 2^-24 of the mean over the deviation, for rows
  // whose mean is at most four deviations from zero.
  double worst = 0.0;
  for (unsigned core = 0; core < cores; ++core) {
    std::vector<uint32_t> output(kRows * kRow);
    sim.dram.read(run.program.symbol("layernorm_output") + core * kRowsBytes, output.data(), kRowsBytes);
    for (unsigned r = 0; r < kRows; ++r) {
      const std::vector<float> &row = rows[core * kRows + r];
      for (unsigned i = 0; i < kRow; ++i) {
        if (output[r * kRow + i] & 0xFFFF) {
          throw TestFailure(format("core %u row %u element %u is 0x%08x, whose low half is not zero", core, r, i,
                                   output[r * kRow + i]));
        }
      }
      // The centred row of one value is +0 throughout, and so is its product
      // with the inverse square root of epsilon
      if (r == 1) {
        for (unsigned i = 0; i < kRow; ++i) {
          if (output[r * kRow + i] != 0) {
            throw TestFailure(format("core %u element %u of the zero-variance row is 0x%08x, expected +0", core, i,
                                     output[r * kRow + i]));
          }
        }
        continue;
      }
      double mean = 0.0;
      for (float x : row) mean += x;
      mean /= kRow;
      double variance = 0.0;
      for (float x : row) variance += (x - mean) * (x - mean);
      variance /= kRow;
      for (unsigned i = 0; i < kRow; ++i) {
        const double exact = (row[i] - mean) / std::sqrt(variance + kEpsilon);
        const double seen = f32_value(output[r * kRow + i]);
        const double half_step = exact == 0.0 ? 0.0 : std::ldexp(1.0, std::ilogb(exact) - 8);
        const double bound = std::ldexp(std::fabs(exact), -7) + half_step + std::ldexp(1.0, -12);
        const double error = std::fabs(seen - exact);
        if (!(error <= bound)) {
          throw TestFailure(format("core %u row %u element %u is %.6g, float64 gives %.6g (bound %.2e)", core, r, i,
                                   seen, exact, bound));
        }
        worst = std::max(worst, error / std::max(std::fabs(exact), 1e-3));
      }
    }
  }

  std::vector<uint32_t> cycles(4 * cores);
  sim.dram.read(run.program.symbol("layernorm_cycles"), cycles.data(), cycles.size() * 4);
  std::string text = "cycles=";
  for (unsigned core = 0; core < cores; ++core) {
    text += format("%s%u/%u/%u", core ? " " : "", cycles[4 * core], cycles[4 * core + 1], cycles[4 * core + 2]);
  }
  return format("%s (random, zero variance, offset rows per core) worst_relative=%.2e compare=%s", text.c_str(),
                worst, run.mode().c_str());
}

// GELU

constexpr double kGeluBound = 0.03;
constexpr unsigned kGeluCount = 512;

// The BF16 value steps codes away from bits rounded to BF16, or, from zero,
// the smallest normals of either sign
uint32_t bf16_step(uint32_t bits, int steps) {
  const uint32_t rounded = convert(0, bits) << 16;
  const uint32_t distance = static_cast<uint32_t>(std::abs(steps));
  if ((rounded & 0x7FFFFFFFu) == 0) return (steps < 0 ? 0x80000000u : 0) | (0x00800000u + (distance - 1) * 0x10000u);
  const bool away = (steps > 0) != ((rounded >> 31) != 0);
  return away ? rounded + distance * 0x10000u : rounded - distance * 0x10000u;
}

std::string test_fp_gelu(Sim &sim, const Options &options) {
  start(sim, 400000);
  ProgramRun run(sim, program_path(options, "top/fp_gelu"));
  std::vector<uint32_t> inputs;
  // Each breakpoint, the Q3.12 code of -2.1 too, with FP32 steps, BF16
  // steps and 2^-12 steps either side
  for (double breakpoint : {-3.0, -2.1, -8602.0 / 4096, -0.75, 0.0, 0.5, 3.0}) {
    const float value = static_cast<float>(breakpoint);
    const uint32_t bits = f32_bits(value);
    inputs.push_back(bits);
    float up = value;
    float down = value;
    for (int step = 1; step <= 3; ++step) {
      up = std::nextafter(up, INFINITY);
      down = std::nextafter(down, -INFINITY);
      inputs.push_back(f32_bits(up));
      inputs.push_back(f32_bits(down));
      inputs.push_back(bf16_step(bits, step));
      inputs.push_back(bf16_step(bits, -step));
      inputs.push_back(f32_bits(static_cast<float>(breakpoint + step / 4096.0)));
      inputs.push_back(f32_bits(static_cast<float>(breakpoint - step / 4096.0)));
    }
  }
  // The extremes and the special inputs
  for (uint32_t bits : {0x80000000u, 0x00000001u, 0x807FFFFFu, 0x00800000u, 0x80800000u, 0x7F800000u, 0xFF800000u,
                        0x7FC00000u, 0x7F800001u, 0xFFFFFFFFu, 0x7F7FFFFFu, 0xFF7FFFFFu, 0x41000000u, 0xC1000000u,
                        0x40FFF920u, 0x40FFFFFFu, 0xC0FFFFFFu, 0x42C80000u, 0xC2C80000u, 0x7149F2CAu, 0xF149F2CAu}) {
    inputs.push_back(bits);
  }
  // The rest of [-8, 8] at even spacing
  const size_t swept = kGeluCount - inputs.size();
  for (size_t i = 0; i < swept; ++i) inputs.push_back(f32_bits(static_cast<float>(-8.0 + 16.0 * i / (swept - 1))));
  run.preload(run.program.symbol("gelu_input"), inputs.data(), inputs.size() * 4);
  run.boot(1);
  run.finish_passed(300000);
  run.compare("gelu_output", "gelu_output_end");

  std::vector<uint32_t> output(kGeluCount);
  sim.dram.read(run.program.symbol("gelu_output"), output.data(), output.size() * 4);
  double worst = 0.0;
  unsigned bounded = 0;
  for (unsigned i = 0; i < kGeluCount; ++i) {
    const uint32_t x = inputs[i];
    const uint32_t y = output[i];
    if (y & 0xFFFF) throw TestFailure(format("GELU(0x%08x) is 0x%08x, whose low half is not zero", x, y));
    if (f32_is_nan(x)) {
      if (y != kFloat32Nan) throw TestFailure(format("GELU of NaN 0x%08x is 0x%08x, not the canonical NaN", x, y));
      continue;
    }
    const double value = f32_is_zero_or_subnormal(x) ? 0.0 : f32_value(x);
    if (!(std::fabs(value) <= 8.0)) continue;
    const double exact = 0.5 * value * (1.0 + std::erf(value / std::sqrt(2.0)));
    const double error = std::fabs(f32_value(y) - exact);
    if (!(error <= kGeluBound)) {
      throw TestFailure(format("GELU(%.9g) (0x%08x) is %.6g, float64 gives %.6g", value, x, f32_value(y), exact));
    }
    worst = std::max(worst, error);
    ++bounded;
  }
  return format("%u inputs, %u within [-8, 8] worst=%.4f compare=%s", kGeluCount, bounded, worst,
                run.mode().c_str());
}

// Dot-product rates

std::string test_fp_rate(Sim &sim, const Options &options) {
  constexpr unsigned kShortRuns = 4;
  constexpr unsigned kLongRuns = 16;
  constexpr unsigned kPerRun = 8;
  start(sim, 400000);
  ProgramRun run(sim, program_path(options, "top/fp_rate"));
  run.boot(1);
  run.finish_passed(300000);

  uint32_t cycles[12];
  sim.dram.read(run.program.symbol("rate_cycles"), cycles, sizeof(cycles));
  const char *const names[6] = {"vfdot4.e4m3.vx", "vfdot4.e5m2.vx", "vfdot2.vx",
                                "vfdot4.e4m3.vv", "vfdot4.e5m2.vv", "vfdot2.vv"};
  const double goals[6] = {4.0, 4.0, 2.0, 4.0, 4.0, 2.0};
  const uint32_t elements = kBuild.lanes * 16;
  std::string figures;
  std::string below;
  for (unsigned kind = 0; kind < 6; ++kind) {
    const uint32_t extra = cycles[2 * kind + 1] - cycles[2 * kind];
    const double macs = static_cast<double>(kLongRuns - kShortRuns) * kPerRun * elements * goals[kind];
    const double rate = macs / extra / kBuild.lanes;
    figures += format("%s%s=%.3f", kind ? " " : "", names[kind], rate);
    if (rate < goals[kind]) below += format(" %s", names[kind]);
  }
  figures += " MAC/cycle/lane";
  if (!below.empty()) {
    throw TestFailure(format("below the goal of 4 FP8 or 2 BF16 MAC per cycle per lane for%s: %s", below.c_str(),
                             figures.c_str()));
  }
  return format("%s compare=%s", figures.c_str(), run.mode().c_str());
}

const RegisterTests registered({
    {"fp_gemm8", false, [](Sim &sim, const Options &options) { return test_fp_gemm8(sim, options, false); }},
    {"fp_gemm8_target", true, [](Sim &sim, const Options &options) { return test_fp_gemm8(sim, options, true); }},
    {"fp_gemm16", false, test_fp_gemm16},
    {"fp_softmax", false, test_fp_softmax},
    {"fp_layernorm", false, test_fp_layernorm},
    {"fp_gelu", false, test_fp_gelu},
    {"fp_rate", false, test_fp_rate},
});

}  // namespace

}  // namespace fmh
