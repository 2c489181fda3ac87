// Top-level floating-point tests of conversions, instruction rules, NLU special results, interrupts and halts
#include "fm_debugger.h"
#include "fm_fp_check.h"
#include "fm_test_util.h"

#include <vector>

namespace fmh {

namespace {

// Conversions

constexpr unsigned kConvertCount = 256;

// Special inputs, then random FP32 values over every exponent and random
// words. Every word has its upper bits set for the conversions from a
// narrow format, which must ignore them.
std::vector<uint32_t> convert_inputs(Random &random) {
  std::vector<uint32_t> inputs = {
      0x00000000u, 0x80000000u, 0x00000001u, 0x807FFFFFu, 0x00800000u, 0x80800000u, 0x7F800000u, 0xFF800000u,
      0x7FC00000u, 0x7F800001u, 0xFFFFFFFFu, 0x7F7FFFFFu, 0xFF7FFFFFu, 0x3F800000u, 0xBF800000u,
      // E4M3: the largest value, a tie above it, a value above the tie, 480, the smallest subnormal, its half
      // and three quarters
      0x43E00000u, 0x43E80000u, 0x43E80001u, 0x43F00000u, 0x3B000000u, 0x3A800000u, 0x3AC00000u, 0xBA800001u,
      // E5M2: the largest value, a tie above it, 2^16, the smallest subnormal and its half
      0x47600000u, 0x47700000u, 0x47800000u, 0x37800000u, 0x37000000u, 0xB7000001u,
      // BF16 ties to even and odd, and a value that rounds to infinity
      0x3F808000u, 0x3F818000u, 0x3F808001u, 0x7F7F8000u, 0xFF7FC000u,
      // int32 limits, halves and a value just below 2^31
      0x4F000000u, 0xCF000000u, 0x4EFFFFFFu, 0xCF000001u, 0x3F000000u, 0x3FC00000u, 0x40200000u, 0xBF000000u,
      0xC0200000u, 0x3F7FFFFFu,
      // integers for I32 to FP32: 2^24 + 1, 2^24 + 3, the extremes
      0x01000001u, 0x01000003u, 0x7FFFFFFFu, 0x80000001u, 0xFFFFFF81u,
      // narrow codes with ones above them: an E4M3 NaN, E5M2 infinity and NaN, BF16 NaN and subnormal
      0xABCDEF7Fu, 0x1234567Cu, 0xFFFFFF7Du, 0x55557FC1u, 0xAAAA8001u, 0x0000FF80u};
  while (inputs.size() < kConvertCount) {
    if (random.chance(0.7)) {
      const uint32_t exponent = random.range(90, 165);
      inputs.push_back((random.word() & 0x807FFFFFu) | exponent << 23);
    } else {
      inputs.push_back(random.word());
    }
  }
  return inputs;
}

std::string test_fp_convert(Sim &sim, const Options &options) {
  constexpr uint32_t kWords = kConvertCount * 4;
  start(sim, 400000);
  ProgramRun run(sim, program_path(options, "top/fp_convert"));
  const std::vector<uint32_t> inputs = convert_inputs(sim.env.random);
  run.preload(run.program.symbol("convert_input"), inputs.data(), kWords);
  run.boot(1);
  run.finish_passed(300000);

  const uint32_t out = run.program.symbol("convert_output");
  unsigned checked = 0;
  auto expect = [&](uint32_t offset, uint32_t expected, const std::string &what) {
    const uint32_t seen = sim.dram.read32(out + offset);
    if (seen != expected) {
      throw TestFailure(format("%s is 0x%08x, the harness's own conversion gives 0x%08x", what.c_str(), seen,
                               expected));
    }
    ++checked;
  };

  for (unsigned code = 0; code < 8; ++code) {
    for (unsigned i = 0; i < kConvertCount; ++i) {
      expect(code * kWords + 4 * i, convert(code, inputs[i]), format("conversion %u of 0x%08x", code, inputs[i]));
    }
  }

  // Packed for a next layer, and unpacked with the other codes still above
  const uint32_t packed = 8 * kWords;
  const uint32_t unpacked = packed + kWords;
  for (unsigned format_index = 0; format_index < 2; ++format_index) {
    const unsigned to = format_index ? 4 : 2;
    for (unsigned j = 0; j < kConvertCount / 4; ++j) {
      uint32_t word = 0;
      for (unsigned row = 0; row < 4; ++row) word |= convert(to, inputs[row * kConvertCount / 4 + j]) << (8 * row);
      expect(packed + format_index * kConvertCount + 4 * j, word, format("packed word %u of conversion %u", j, to));
      for (unsigned row = 0; row < 4; ++row) {
        expect(unpacked + format_index * kWords + row * kConvertCount + 4 * j, convert(to + 1, word >> (8 * row)),
               format("code %u of packed word 0x%08x back to FP32", row, word));
      }
    }
  }
  for (unsigned j = 0; j < kConvertCount / 2; ++j) {
    const uint32_t word = convert(0, inputs[j]) | convert(0, inputs[kConvertCount / 2 + j]) << 16;
    expect(packed + 2 * kConvertCount + 4 * j, word, format("packed BF16 word %u", j));
    expect(unpacked + 2 * kWords + 4 * j, convert(1, word), format("low BF16 of 0x%08x back to FP32", word));
    expect(unpacked + 2 * kWords + 2 * kConvertCount + 4 * j, convert(1, word >> 16),
           format("high BF16 of 0x%08x back to FP32", word));
  }
  run.compare("convert_output", "convert_output_end");
  return format("%u results checked, compare=%s", checked, run.mode().c_str());
}

// Rules and NLU special results

std::string test_fp_rules(Sim &sim, const Options &options) {
  start(sim, 600000);
  ProgramRun run(sim, program_path(options, "top/fp_rules"));
  run.boot(1);
  run.finish_passed(500000);
  run.compare("rules_result", "rules_result_end");
  return format("%u result bytes, cycles=%llu compare=%s", sim.dram.read32(run.program.symbol("rules_length")),
                static_cast<unsigned long long>(sim.env.cycle), run.mode().c_str());
}

enum class NluOp { kRsqrt, kGelu, kExp, kRecmul, kRsqrtmul };

bool f32_zero(uint32_t bits) { return (bits & 0x7F800000u) == 0; }
bool f32_negative(uint32_t bits) { return bits >> 31; }
constexpr uint32_t kPlusInfinity = 0x7F800000u;
constexpr uint32_t kMinusInfinity = 0xFF800000u;

uint32_t signed_infinity(bool negative) { return negative ? kMinusInfinity : kPlusInfinity; }
uint32_t signed_zero(bool negative) { return negative ? 0x80000000u : 0; }

// The table of special results of the specification, first matching row
// first. False where no row matches and the steps give the result.
bool nlu_special(NluOp op, uint32_t x, uint32_t scalar, uint32_t &result) {
  const bool vector_scalar = op == NluOp::kExp || op == NluOp::kRecmul || op == NluOp::kRsqrtmul;
  if (f32_is_nan(x) || (vector_scalar && f32_is_nan(scalar))) {
    result = kFloat32Nan;
    return true;
  }
  const bool sx = f32_negative(x);
  const bool ss = f32_negative(scalar);
  switch (op) {
    case NluOp::kExp:
      if (f32_is_infinite(x) && f32_is_infinite(scalar) && sx == ss) {
        result = kFloat32Nan;
      } else if (x == kPlusInfinity || scalar == kMinusInfinity) {
        result = kPlusInfinity;
      } else if (x == kMinusInfinity || scalar == kPlusInfinity) {
        result = 0;
      } else {
        return false;
      }
      return true;
    case NluOp::kRecmul:
      if ((f32_zero(x) && f32_zero(scalar)) || (f32_is_infinite(x) && f32_is_infinite(scalar))) {
        result = kFloat32Nan;
      } else if (f32_zero(scalar) || f32_is_infinite(x)) {
        result = signed_infinity(sx != ss);
      } else if (f32_is_infinite(scalar) || f32_zero(x)) {
        result = signed_zero(sx != ss);
      } else {
        return false;
      }
      return true;
    case NluOp::kRsqrt:
      if (f32_zero(x)) {
        result = signed_infinity(sx);
      } else if (sx) {
        result = kFloat32Nan;
      } else if (x == kPlusInfinity) {
        result = 0;
      } else {
        return false;
      }
      return true;
    case NluOp::kRsqrtmul:
      if (ss && !f32_zero(scalar)) {
        result = kFloat32Nan;
      } else if ((f32_zero(x) && f32_zero(scalar)) || (f32_is_infinite(x) && scalar == kPlusInfinity)) {
        result = kFloat32Nan;
      } else if (f32_zero(scalar) || f32_is_infinite(x)) {
        result = signed_infinity(sx != ss);
      } else if (scalar == kPlusInfinity || f32_zero(x)) {
        result = signed_zero(sx);
      } else {
        return false;
      }
      return true;
    case NluOp::kGelu:
      if (x == kPlusInfinity) {
        result = kPlusInfinity;
      } else if (x == kMinusInfinity) {
        result = 0;
      } else {
        return false;
      }
      return true;
  }
  return false;
}

// Results the specification gives as examples
struct NluExample {
  NluOp op;
  uint32_t x;
  uint32_t scalar;
  uint32_t result;
};

const NluExample kNluExamples[] = {
    {NluOp::kExp, 0x3F800000u, 0x3F800000u, 0x3F800000u},       // x = max gives 1.0
    {NluOp::kExp, 0x00000000u, 0x3F800000u, 0x3EBC0000u},       // x - max = -1.0
    {NluOp::kRecmul, 0x3F800000u, 0x3F800000u, 0x3F800000u},    // v = sum gives 1.0
    {NluOp::kRsqrt, 0x3F800000u, 0, 0x3F800000u},               // 1 / sqrt(1.0)
    {NluOp::kRsqrtmul, 0x3F800000u, 0x40800000u, 0x3F000000u},  // 1.0 with var = 4.0
    {NluOp::kGelu, 0x00000000u, 0, 0xBC3E0000u},                // x = 0
    {NluOp::kGelu, 0x00000001u, 0, 0xBC3E0000u},                // a subnormal
    {NluOp::kGelu, 0x3F800000u, 0, 0x3F5D0000u},                // x = 1.0
    {NluOp::kGelu, 0xC0400000u, 0, 0xBA010000u},                // x = -3.0
    {NluOp::kGelu, 0xC0400001u, 0, 0x00000000u},                // the next value below -3.0
    {NluOp::kGelu, 0x40400000u, 0, 0x40400000u},                // x = 3.0
    {NluOp::kGelu, 0x7F7FFFFFu, 0, 0x7F800000u},                // at or above 0x7F7F8000
};

// Every result against the table of special results and the examples of
// the specification, and every result a BF16 value with its low half zero.
// The rest is the reference's.
std::string test_fp_nlu_corners(Sim &sim, const Options &options) {
  constexpr unsigned kInputs = 32;
  constexpr unsigned kScalars = 16;
  start(sim, 400000);
  ProgramRun run(sim, program_path(options, "top/fp_nlu_corners"));
  run.boot(1);
  run.finish_passed(300000);
  run.compare("nlu_fp_result", "nlu_fp_result_end");

  std::vector<uint32_t> inputs(kInputs);
  std::vector<uint32_t> scalars(kScalars);
  sim.dram.read(run.program.symbol("nlu_inputs"), inputs.data(), kInputs * 4);
  sim.dram.read(run.program.symbol("nlu_scalars"), scalars.data(), kScalars * 4);
  const uint32_t results = run.program.symbol("nlu_fp_result");
  const char *const names[5] = {"vfrsqrt.v", "vfgelu.v", "vfexp.vx", "vfrecmul.vx", "vfrsqrtmul.vx"};
  const NluOp ops[5] = {NluOp::kRsqrt, NluOp::kGelu, NluOp::kExp, NluOp::kRecmul, NluOp::kRsqrtmul};
  unsigned specials = 0;
  unsigned examples = 0;
  for (unsigned slot = 0; slot < 2 + 3 * kScalars; ++slot) {
    const unsigned op = slot < 2 ? slot : 2 + (slot - 2) % 3;
    const uint32_t scalar = slot < 2 ? 0 : scalars[(slot - 2) / 3];
    for (unsigned i = 0; i < kInputs; ++i) {
      const uint32_t seen = sim.dram.read32(results + (slot * kInputs + i) * 4);
      const std::string what = slot < 2 ? format("%s of 0x%08x", names[op], inputs[i])
                                        : format("%s of 0x%08x with x[rs1] 0x%08x", names[op], inputs[i], scalar);
      if (seen & 0xFFFF) throw TestFailure(format("%s is 0x%08x, whose low half is not zero", what.c_str(), seen));
      uint32_t expected = 0;
      if (nlu_special(ops[op], inputs[i], scalar, expected)) {
        if (seen != expected) {
          throw TestFailure(format("%s is 0x%08x, the special result is 0x%08x", what.c_str(), seen, expected));
        }
        ++specials;
      }
      for (const NluExample &example : kNluExamples) {
        if (example.op != ops[op] || example.x != inputs[i] || (slot >= 2 && example.scalar != scalar)) continue;
        if (seen != example.result) {
          throw TestFailure(format("%s is 0x%08x, the specification's example gives 0x%08x", what.c_str(), seen,
                                   example.result));
        }
        ++examples;
      }
    }
  }
  if (examples < sizeof(kNluExamples) / sizeof(kNluExamples[0])) {
    throw TestFailure(format("only %u of the specification's examples are among the inputs", examples));
  }
  return format("%u results, %u special, %u examples, compare=%s", (2 + 3 * kScalars) * kInputs, specials, examples,
                run.mode().c_str());
}

// Interrupts and halts in an FP stream

void expect_value(uint32_t seen, uint32_t expected, const std::string &what) {
  if (seen != expected) throw TestFailure(format("%s reads 0x%08x, expected 0x%08x", what.c_str(), seen, expected));
}

constexpr uint32_t kModeInterrupt = 0;
constexpr uint32_t kModeHalt = 1;
constexpr uint32_t kLogEntries = 32;

class Stream {
 public:
  Stream(Sim &sim, const Options &options, uint32_t mode)
      : run(sim, program_path(options, "top/fp_stream")), sim_(sim) {
    run.preload(run.program.symbol("stream_mode"), &mode, sizeof(mode));
    loop_ = run.program.symbol("stream_loop");
    loop_end_ = run.program.symbol("stream_loop_end");
  }

  bool started(unsigned core) const { return sim_.dram.read32(run.program.symbol("stream_started") + 4 * core) != 0; }
  uint32_t interrupts(unsigned core) const { return sim_.dram.read32(run.program.symbol("stream_irqs") + 4 * core); }
  uint32_t logged_pc(unsigned core, uint32_t entry) const {
    return sim_.dram.read32(run.program.symbol("stream_log") + 4 * (core * kLogEntries + entry % kLogEntries));
  }
  bool in_loop(uint32_t pc) const { return pc >= loop_ && pc < loop_end_; }

  ProgramRun run;

 private:
  Sim &sim_;
  uint32_t loop_ = 0;
  uint32_t loop_end_ = 0;
};

// The host rings cluster 0's doorbell at random times while every core runs
// the stream, and waits until every core has taken the interrupt before the
// next ring. Each core's results still match the reference.
std::string test_fp_interrupt(Sim &sim, const Options &options) {
  constexpr unsigned kRings = 12;
  start(sim, 1500000);
  Stream stream(sim, options, kModeInterrupt);
  stream.run.boot(cluster_harts(0));
  sim.wait(
      [&] {
        for (unsigned core = 0; core < kBuild.cores; ++core) {
          if (!stream.started(core)) return false;
        }
        return true;
      },
      200000, "every core to start its stream");

  unsigned rings = 0;
  unsigned inside = 0;
  while (rings < kRings && !sim.dram.mailbox_written()) {
    sim.run(sim.env.random.range(40, 400));
    // The reference gets the doorbell too, so that its interrupt is pending
    // where the RTL takes it
    sim.apb_write(apb_doorbell(0), 1);
    sim.reference.apb_write(apb_doorbell(0), 1);
    ++rings;
    sim.wait(
        [&] {
          for (unsigned core = 0; core < kBuild.cores; ++core) {
            if (stream.interrupts(core) < rings) return false;
          }
          return true;
        },
        20000, format("every core to take doorbell interrupt %u", rings));
    for (unsigned core = 0; core < kBuild.cores; ++core) {
      if (stream.in_loop(stream.logged_pc(core, rings - 1))) ++inside;
    }
  }
  stream.run.finish_passed(1000000);
  for (unsigned core = 0; core < kBuild.cores; ++core) {
    if (stream.interrupts(core) != rings) {
      throw TestFailure(format("core %u took %u interrupts for %u doorbells", core, stream.interrupts(core), rings));
    }
  }
  if (inside == 0) throw TestFailure(format("none of %u interrupts landed inside the FP loop", rings * kBuild.cores));
  stream.run.compare("stream_result", "stream_result_end");
  sim.dram.cover["fp_interrupts_in_loop"] += inside;
  return format("%u doorbells, %u of %u interrupts inside the FP loop, cycles=%llu compare=%s", rings, inside,
                rings * kBuild.cores, static_cast<unsigned long long>(sim.env.cycle), stream.run.mode().c_str());
}

// The debugger halts core 0 at random times while every core runs the
// stream, and checks dpc, vstart and vl at each halt inside the loop
std::string test_fp_debug_halt(Sim &sim, const Options &options) {
  start(sim, 1500000);
  Debugger debugger(sim);
  debugger.activate();
  Stream stream(sim, options, kModeHalt);
  stream.run.boot(cluster_harts(0));
  sim.wait([&] { return stream.started(0); }, 200000, "core 0 to start its stream");

  const uint32_t vlmax = kBuild.vlen() * 4 / 32;
  unsigned halts = 0;
  unsigned inside = 0;
  for (unsigned attempt = 0; attempt < 40 && inside < 4 && !sim.dram.mailbox_written(); ++attempt) {
    sim.run(sim.env.random.range(30, 300));
    if (sim.dram.mailbox_written()) break;
    debugger.halt(0);
    ++halts;
    const uint32_t dpc = debugger.read_register(kCsrDpc);
    if (stream.in_loop(dpc)) {
      ++inside;
      expect_value(debugger.read_register(kCsrVstart), 0, format("vstart at a halt with dpc 0x%08x", dpc));
      expect_value(debugger.read_register(kCsrVl), vlmax, format("vl at a halt with dpc 0x%08x", dpc));
    }
    debugger.resume(0);
  }
  if (inside == 0) throw TestFailure(format("none of %u halts landed inside the FP loop", halts));
  stream.run.finish_passed(1000000);
  stream.run.compare("stream_result", "stream_result_end");
  return format("%u halts, %u inside the FP loop, cycles=%llu compare=%s", halts, inside,
                static_cast<unsigned long long>(sim.env.cycle), stream.run.mode().c_str());
}

const RegisterTests registered({
    {"fp_convert", false, test_fp_convert},
    {"fp_rules", false, test_fp_rules},
    {"fp_nlu_corners", false, test_fp_nlu_corners},
    {"fp_interrupt", false, test_fp_interrupt},
    {"fp_debug_halt", false, test_fp_debug_halt},
});

}  // namespace

}  // namespace fmh
