// Bit-exact model of the floating-point instructions, in integer arithmetic
#include "fm_fp_model.h"

#include <cstddef>
#include <vector>

namespace {

__extension__ typedef unsigned __int128 u128;
__extension__ typedef __int128 s128;

constexpr uint32_t kF32Nan = 0x7FC00000u;
constexpr uint32_t kBf16Nan = 0x7FC0u;
constexpr uint32_t kE4m3Nan = 0x7Fu;
constexpr uint32_t kE5m2Nan = 0x7Eu;
constexpr uint32_t kF32Inf = 0x7F800000u;

// Sum terms are normalized to this bit before alignment
constexpr int kTop = 100;

enum class Kind { kZero, kFinite, kInf, kNan };

// Value of a finite number: (-1)^sign * mag * 2^exp
struct Number {
  Kind kind = Kind::kZero;
  bool sign = false;
  u128 mag = 0;
  int exp = 0;
};

// Position of the leading one of a nonzero value
int msb(u128 value) {
  const uint64_t high = static_cast<uint64_t>(value >> 64);
  if (high) return 127 - __builtin_clzll(high);
  return 63 - __builtin_clzll(static_cast<uint64_t>(value));
}

Number make_special(Kind kind, bool sign) {
  Number n;
  n.kind = kind;
  n.sign = sign;
  return n;
}

// Unpack

Number unpack_f32(uint32_t bits) {
  const bool sign = bits >> 31;
  const unsigned exponent = (bits >> 23) & 0xFFu;
  const uint32_t fraction = bits & 0x7FFFFFu;
  if (exponent == 0xFF) return make_special(fraction ? Kind::kNan : Kind::kInf, sign);
  if (exponent == 0) return make_special(Kind::kZero, sign);
  Number n;
  n.kind = Kind::kFinite;
  n.sign = sign;
  n.mag = fraction | 0x800000u;
  n.exp = static_cast<int>(exponent) - 127 - 23;
  return n;
}

Number unpack_bf16(uint32_t bits) { return unpack_f32((bits & 0xFFFFu) << 16); }

Number unpack_e4m3(uint32_t bits) {
  const bool sign = (bits >> 7) & 1u;
  const unsigned exponent = (bits >> 3) & 0xFu;
  const unsigned mantissa = bits & 0x7u;
  if (exponent == 0xF && mantissa == 0x7) return make_special(Kind::kNan, sign);
  if (exponent == 0 && mantissa == 0) return make_special(Kind::kZero, sign);
  Number n;
  n.kind = Kind::kFinite;
  n.sign = sign;
  n.mag = exponent == 0 ? mantissa : (mantissa | 0x8u);
  n.exp = (exponent == 0 ? 1 : static_cast<int>(exponent)) - 7 - 3;
  return n;
}

Number unpack_e5m2(uint32_t bits) {
  const bool sign = (bits >> 7) & 1u;
  const unsigned exponent = (bits >> 2) & 0x1Fu;
  const unsigned mantissa = bits & 0x3u;
  if (exponent == 0x1F) return make_special(mantissa ? Kind::kNan : Kind::kInf, sign);
  if (exponent == 0 && mantissa == 0) return make_special(Kind::kZero, sign);
  Number n;
  n.kind = Kind::kFinite;
  n.sign = sign;
  n.mag = exponent == 0 ? mantissa : (mantissa | 0x4u);
  n.exp = (exponent == 0 ? 1 : static_cast<int>(exponent)) - 15 - 2;
  return n;
}

// Rounding

// Rounds mag * 2^exp to `precision` significant bits, ties to even, with an
// unbounded exponent range. The quantum never goes below 2^min_quantum, which
// gives the FP8 subnormals. The result is round * 2^quantum.
void round_value(u128 mag, int exp, int precision, int min_quantum, u128& round, int& quantum) {
  const int top = msb(mag);
  quantum = top + exp - (precision - 1);
  if (quantum < min_quantum) quantum = min_quantum;
  const int shift = quantum - exp;
  if (shift <= 0) {
    round = mag << -shift;
    return;
  }
  if (shift >= top + 2) {
    round = 0;
    return;
  }
  round = mag >> shift;
  const u128 rest = mag & ((u128{1} << shift) - 1);
  const u128 half = u128{1} << (shift - 1);
  if (rest > half || (rest == half && (round & 1))) ++round;
}

constexpr int kNoMinimum = -100000;

// FP32 result: tininess after rounding, no subnormals, overflow to infinity
uint32_t pack_f32(const Number& n) {
  const uint32_t sign = n.sign ? 0x80000000u : 0;
  switch (n.kind) {
    case Kind::kNan:
      return kF32Nan;
    case Kind::kInf:
      return sign | kF32Inf;
    case Kind::kZero:
      return sign;
    case Kind::kFinite:
      break;
  }
  u128 round = 0;
  int quantum = 0;
  round_value(n.mag, n.exp, 24, kNoMinimum, round, quantum);
  const int top = msb(round);
  const int exponent = top + quantum;
  if (exponent < -126) return sign;
  if (exponent > 127) return sign | kF32Inf;
  const uint32_t fraction = static_cast<uint32_t>((round << (23 - top)) & 0x7FFFFFu);
  return sign | (static_cast<uint32_t>(exponent + 127) << 23) | fraction;
}

uint32_t pack_bf16(const Number& n) {
  const uint32_t sign = n.sign ? 0x8000u : 0;
  switch (n.kind) {
    case Kind::kNan:
      return kBf16Nan;
    case Kind::kInf:
      return sign | 0x7F80u;
    case Kind::kZero:
      return sign;
    case Kind::kFinite:
      break;
  }
  u128 round = 0;
  int quantum = 0;
  round_value(n.mag, n.exp, 8, kNoMinimum, round, quantum);
  const int top = msb(round);
  const int exponent = top + quantum;
  if (exponent < -126) return sign;
  if (exponent > 127) return sign | 0x7F80u;
  const uint32_t fraction = static_cast<uint32_t>((round << (7 - top)) & 0x7Fu);
  return sign | (static_cast<uint32_t>(exponent + 127) << 7) | fraction;
}

// FP8 result with subnormals and saturation
struct Fp8Format {
  int mantissa_bits;
  int bias;
  uint32_t largest;
  uint32_t nan;
};

constexpr Fp8Format kE4m3{3, 7, 0x7E, kE4m3Nan};
constexpr Fp8Format kE5m2{2, 15, 0x7B, kE5m2Nan};

uint32_t pack_fp8(const Number& n, const Fp8Format& format) {
  const uint32_t sign = n.sign ? 0x80u : 0;
  switch (n.kind) {
    case Kind::kNan:
      return format.nan;
    case Kind::kInf:
      return sign | format.largest;
    case Kind::kZero:
      return sign;
    case Kind::kFinite:
      break;
  }
  const int min_exponent = 1 - format.bias;
  u128 round = 0;
  int quantum = 0;
  round_value(n.mag, n.exp, format.mantissa_bits + 1, min_exponent - format.mantissa_bits, round,
              quantum);
  if (round == 0) return sign;
  const int top = msb(round);
  const int exponent = top + quantum;
  uint32_t code = 0;
  if (exponent < min_exponent) {
    code = static_cast<uint32_t>(round);
  } else {
    const int field = exponent + format.bias;
    if (field >= (1 << (7 - format.mantissa_bits))) return sign | format.largest;
    const uint32_t mantissa =
        static_cast<uint32_t>((round << (format.mantissa_bits - top)) & ((1u << format.mantissa_bits) - 1));
    code = (static_cast<uint32_t>(field) << format.mantissa_bits) | mantissa;
  }
  if (code > format.largest) code = format.largest;
  return sign | code;
}

// Exact sums

// Adds two finite nonzero values exactly, except that bits far below the
// larger one are folded into a sticky bit. Both are first normalized to bit
// kTop; bits drop only when the exponents differ by more than about 34, and
// then the rounding point of the result lies far above the sticky bit.
Number add_finite(Number x, Number y) {
  const int x_shift = kTop - msb(x.mag);
  x.mag <<= x_shift;
  x.exp -= x_shift;
  const int y_shift = kTop - msb(y.mag);
  y.mag <<= y_shift;
  y.exp -= y_shift;
  if (y.exp > x.exp) {
    const Number t = x;
    x = y;
    y = t;
  }
  const int distance = x.exp - y.exp;
  u128 aligned = 0;
  if (distance > kTop + 1) {
    aligned = 1;
  } else {
    aligned = y.mag >> distance;
    if (aligned << distance != y.mag) aligned |= 1;
  }

  Number sum;
  sum.kind = Kind::kFinite;
  sum.exp = x.exp;
  if (x.sign == y.sign) {
    sum.sign = x.sign;
    sum.mag = x.mag + aligned;
  } else if (x.mag >= aligned) {
    sum.sign = x.sign;
    sum.mag = x.mag - aligned;
  } else {
    sum.sign = y.sign;
    sum.mag = aligned - x.mag;
  }
  if (sum.mag == 0) {
    sum.kind = Kind::kZero;
    sum.sign = false;
  }
  return sum;
}

// Sum of two values under the rules: NaN, inf - inf, and the sign of zeros
Number add_numbers(const Number& x, const Number& y) {
  if (x.kind == Kind::kNan || y.kind == Kind::kNan) return make_special(Kind::kNan, false);
  if (x.kind == Kind::kInf && y.kind == Kind::kInf) {
    return x.sign == y.sign ? x : make_special(Kind::kNan, false);
  }
  if (x.kind == Kind::kInf) return x;
  if (y.kind == Kind::kInf) return y;
  if (x.kind == Kind::kZero && y.kind == Kind::kZero) {
    return make_special(Kind::kZero, x.sign && y.sign);
  }
  if (x.kind == Kind::kZero) return y;
  if (y.kind == Kind::kZero) return x;
  return add_finite(x, y);
}

// Exact product
Number multiply_numbers(const Number& x, const Number& y) {
  const bool sign = x.sign != y.sign;
  if (x.kind == Kind::kNan || y.kind == Kind::kNan) return make_special(Kind::kNan, false);
  if (x.kind == Kind::kInf || y.kind == Kind::kInf) {
    if (x.kind == Kind::kZero || y.kind == Kind::kZero) return make_special(Kind::kNan, false);
    return make_special(Kind::kInf, sign);
  }
  if (x.kind == Kind::kZero || y.kind == Kind::kZero) return make_special(Kind::kZero, sign);
  Number p;
  p.kind = Kind::kFinite;
  p.sign = sign;
  p.mag = x.mag * y.mag;
  p.exp = x.exp + y.exp;
  return p;
}

Number fma_numbers(const Number& x, const Number& y, const Number& addend) {
  if (addend.kind == Kind::kNan) return make_special(Kind::kNan, false);
  return add_numbers(multiply_numbers(x, y), addend);
}

// Operations

uint32_t f32_add(uint32_t a, uint32_t b) { return pack_f32(add_numbers(unpack_f32(a), unpack_f32(b))); }

uint32_t f32_mul(uint32_t a, uint32_t b) { return pack_f32(multiply_numbers(unpack_f32(a), unpack_f32(b))); }

uint32_t f32_fma(uint32_t a, uint32_t b, uint32_t c) {
  return pack_f32(fma_numbers(unpack_f32(a), unpack_f32(b), unpack_f32(c)));
}

// Subnormal flush of an FP32 input, NaNs kept as they are
uint32_t flush_f32(uint32_t bits) { return (bits & 0x7F800000u) == 0 ? bits & 0x80000000u : bits; }

bool is_nan_f32(uint32_t bits) { return (bits & 0x7F800000u) == 0x7F800000u && (bits & 0x7FFFFFu); }

// Total order key of a non-NaN FP32 value, -0 below +0
int64_t order_key(uint32_t bits) {
  const int64_t magnitude = bits & 0x7FFFFFFFu;
  return (bits >> 31) ? -magnitude - 1 : magnitude;
}

uint32_t f32_minmax(uint32_t a, uint32_t b, bool maximum) {
  a = flush_f32(a);
  b = flush_f32(b);
  const bool a_nan = is_nan_f32(a);
  const bool b_nan = is_nan_f32(b);
  if (a_nan && b_nan) return kF32Nan;
  if (a_nan) return b;
  if (b_nan) return a;
  const bool a_below = order_key(a) < order_key(b);
  return (a_below == maximum) ? b : a;
}

uint32_t vfdot2(uint32_t a, uint32_t b, uint32_t c) {
  const uint32_t t = pack_f32(fma_numbers(unpack_bf16(a), unpack_bf16(b), unpack_f32(c)));
  return pack_f32(fma_numbers(unpack_bf16(a >> 16), unpack_bf16(b >> 16), unpack_f32(t)));
}

// Four FP8 products summed exactly in fixed point, plus vd, one rounding
uint32_t vfdot4(uint32_t a, uint32_t b, uint32_t c, bool e5m2) {
  const int lsb = e5m2 ? -32 : -18;
  bool nan = false;
  bool positive_inf = false;
  bool negative_inf = false;
  bool every_zero_negative = true;
  bool any_nonzero = false;
  s128 sum = 0;
  for (unsigned k = 0; k < 4; ++k) {
    const uint32_t x_bits = (a >> (8 * k)) & 0xFFu;
    const uint32_t y_bits = (b >> (8 * k)) & 0xFFu;
    const Number x = e5m2 ? unpack_e5m2(x_bits) : unpack_e4m3(x_bits);
    const Number y = e5m2 ? unpack_e5m2(y_bits) : unpack_e4m3(y_bits);
    const Number p = multiply_numbers(x, y);
    switch (p.kind) {
      case Kind::kNan:
        nan = true;
        break;
      case Kind::kInf:
        (p.sign ? negative_inf : positive_inf) = true;
        break;
      case Kind::kZero:
        if (!p.sign) every_zero_negative = false;
        break;
      case Kind::kFinite: {
        any_nonzero = true;
        every_zero_negative = false;
        const s128 term = static_cast<s128>(p.mag << (p.exp - lsb));
        sum += p.sign ? -term : term;
        break;
      }
    }
  }

  const Number addend = unpack_f32(c);
  if (nan || addend.kind == Kind::kNan) return kF32Nan;
  if (addend.kind == Kind::kInf) (addend.sign ? negative_inf : positive_inf) = true;
  if (positive_inf && negative_inf) return kF32Nan;
  if (positive_inf) return kF32Inf;
  if (negative_inf) return 0x80000000u | kF32Inf;

  Number products;
  if (sum == 0) {
    // Products that cancel exactly count as a +0 term, so that the total is
    // -0 only when vd and every product are -0
    products = make_special(Kind::kZero, !any_nonzero && every_zero_negative);
  } else {
    products.kind = Kind::kFinite;
    products.sign = sum < 0;
    products.mag = static_cast<u128>(sum < 0 ? -sum : sum);
    products.exp = lsb;
  }
  return pack_f32(add_numbers(products, addend));
}

// F32 to int32, ties to even, saturating
uint32_t f32_to_i32(uint32_t bits) {
  const Number n = unpack_f32(bits);
  if (n.kind == Kind::kNan) return 0x7FFFFFFFu;
  if (n.kind == Kind::kInf) return n.sign ? 0x80000000u : 0x7FFFFFFFu;
  if (n.kind == Kind::kZero) return 0;
  u128 magnitude = 0;
  if (n.exp >= 0) {
    if (n.exp > 40) return n.sign ? 0x80000000u : 0x7FFFFFFFu;
    magnitude = n.mag << n.exp;
  } else {
    const int shift = -n.exp;
    if (shift >= 64) {
      magnitude = 0;
    } else {
      magnitude = n.mag >> shift;
      const u128 rest = n.mag & ((u128{1} << shift) - 1);
      const u128 half = u128{1} << (shift - 1);
      if (rest > half || (rest == half && (magnitude & 1))) ++magnitude;
    }
  }
  if (n.sign) {
    if (magnitude >= (u128{1} << 31)) return 0x80000000u;
    return static_cast<uint32_t>(-static_cast<int64_t>(magnitude));
  }
  if (magnitude > 0x7FFFFFFFu) return 0x7FFFFFFFu;
  return static_cast<uint32_t>(magnitude);
}

uint32_t i32_to_f32(uint32_t bits) {
  const int64_t value = static_cast<int32_t>(bits);
  if (value == 0) return 0;
  Number n;
  n.kind = Kind::kFinite;
  n.sign = value < 0;
  n.mag = static_cast<u128>(value < 0 ? -value : value);
  n.exp = 0;
  return pack_f32(n);
}

uint32_t convert(unsigned code, uint32_t a) {
  switch (code) {
    case FM_CVT_F32_TO_BF16:
      return pack_bf16(unpack_f32(a));
    case FM_CVT_BF16_TO_F32:
      return pack_f32(unpack_bf16(a));
    case FM_CVT_F32_TO_E4M3:
      return pack_fp8(unpack_f32(a), kE4m3);
    case FM_CVT_E4M3_TO_F32:
      return pack_f32(unpack_e4m3(a));
    case FM_CVT_F32_TO_E5M2:
      return pack_fp8(unpack_f32(a), kE5m2);
    case FM_CVT_E5M2_TO_F32:
      return pack_f32(unpack_e5m2(a));
    case FM_CVT_F32_TO_I32:
      return f32_to_i32(a);
    case FM_CVT_I32_TO_F32:
      return i32_to_f32(a);
    default:
      return 0;
  }
}

}  // namespace

extern "C" {

uint32_t fm_fp_add(uint32_t a, uint32_t b) { return f32_add(a, b); }

uint32_t fm_fp_max(uint32_t a, uint32_t b) { return f32_minmax(a, b, true); }

uint32_t fm_fp_min(uint32_t a, uint32_t b) { return f32_minmax(a, b, false); }

uint32_t fm_fp_element(unsigned funct6, unsigned cvt, uint32_t vs2, uint32_t op1, uint32_t vd) {
  switch (funct6) {
    case FM_FP_VFADD:
      return f32_add(vs2, op1);
    case FM_FP_VFSUB:
      return f32_add(vs2, op1 ^ 0x80000000u);
    case FM_FP_VFMUL:
      return f32_mul(vs2, op1);
    case FM_FP_VFMIN:
      return f32_minmax(vs2, op1, false);
    case FM_FP_VFMAX:
      return f32_minmax(vs2, op1, true);
    case FM_FP_VFMACC:
      return f32_fma(op1, vs2, vd);
    case FM_FP_VFDOT2:
      return vfdot2(vs2, op1, vd);
    case FM_FP_VFDOT4_E4M3:
      return vfdot4(vs2, op1, vd, false);
    case FM_FP_VFDOT4_E5M2:
      return vfdot4(vs2, op1, vd, true);
    case FM_FP_VFCVT:
      return convert(cvt, vs2);
    default:
      return 0;
  }
}

uint32_t fm_fp_reduce(unsigned funct6, const uint32_t* elements, const uint8_t* active, unsigned count,
                      unsigned lanes, uint32_t scalar) {
  if (funct6 == FM_FP_VFREDMAX || funct6 == FM_FP_VFREDMIN) {
    const bool maximum = funct6 == FM_FP_VFREDMAX;
    uint32_t result = f32_minmax(kF32Nan, scalar, maximum);
    for (unsigned i = 0; i < count; ++i) {
      if (active[i]) result = f32_minmax(result, elements[i], maximum);
    }
    return result;
  }
  if (funct6 != FM_FP_VFREDSUM || lanes == 0) return 0;

  // four accumulators per lane, group g into accumulator g mod 4
  std::vector<uint32_t> partial(4 * lanes, 0x80000000u);
  for (unsigned i = 0; i < count; ++i) {
    if (!active[i]) continue;
    uint32_t& accumulator = partial[4 * (i % lanes) + (i / lanes) % 4];
    accumulator = f32_add(accumulator, elements[i]);
  }

  // pairwise tree
  while (partial.size() > 1) {
    std::vector<uint32_t> next(partial.size() / 2);
    for (std::size_t p = 0; p < next.size(); ++p) next[p] = f32_add(partial[2 * p], partial[2 * p + 1]);
    partial.swap(next);
  }
  return f32_add(partial[0], scalar);
}
}
