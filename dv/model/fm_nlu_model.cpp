// Bit-exact model of the non-linear unit
#include "fm_nlu_model.h"

#include <algorithm>

#include "fm_nlu_tables.h"

namespace {

using namespace fm_nlu;

// Arithmetic shift right, floor for negative values
int64_t shift_right_signed(int64_t value, unsigned shift) {
  return value >= 0 ? value >> shift : ~((~value) >> shift);
}

int16_t saturate_s16(int64_t value) {
  if (value > INT16_MAX) return INT16_MAX;
  if (value < INT16_MIN) return INT16_MIN;
  return static_cast<int16_t>(value);
}

uint16_t saturate_u16(uint64_t value) {
  return value > UINT16_MAX ? UINT16_MAX : static_cast<uint16_t>(value);
}

int16_t low_s16(uint32_t word) {
  const int32_t low = static_cast<int32_t>(word & 0xFFFFu);
  return static_cast<int16_t>(low >= 0x8000 ? low - 0x10000 : low);
}

unsigned leading_one(uint32_t value) {
  unsigned position = 31;
  while (((value >> position) & 1u) == 0) --position;
  return position;
}

// Table value minus slope times the 16-bit position in the segment
uint32_t interpolate(const uint16_t* value, const uint16_t* slope, unsigned index,
                     uint32_t fraction) {
  const uint32_t drop = (uint32_t{slope[index]} * fraction) >> NLU_SLOPE_SHIFT;
  return value[index] - drop;
}

// Inverse square root mantissa (UQ0.16) and leading-one position of v != 0
uint32_t rsqrt_mantissa(uint32_t v, unsigned& position) {
  position = leading_one(v);
  const uint32_t normal = v << (31 - position);
  const unsigned index = ((position & 1u) << 5) | ((normal >> 26) & 0x1Fu);
  const uint32_t fraction = (normal >> 10) & 0xFFFFu;
  return interpolate(NLU_RSQRT_VALUE, NLU_RSQRT_SLOPE, index, fraction);
}

// 8 * exp(r) in UQ5.27 and the power k of exp(diff) = 2^k exp(r), diff in Q7.8
uint64_t exp_scaled(int16_t diff, int32_t& k) {
  // range reduction, y = diff * log2(e) in Q.22
  const int32_t y = int32_t{diff} * static_cast<int32_t>(NLU_EXP_LOG2E);
  k = static_cast<int32_t>(shift_right_signed(y, 22));
  const uint32_t u = (static_cast<uint32_t>(y) >> 6) & 0xFFFFu;
  const uint32_t r = (u * NLU_EXP_LN2) >> 16;

  // Pade numerator and denominator in UQ5.16
  const uint32_t r_squared = (r * r) >> 16;
  const uint32_t numerator = (12u << 16) + 6u * r + r_squared;
  const uint32_t denominator = (12u << 16) - 6u * r + r_squared;

  // denominator / 8 lies in [1.04, 1.5], so bit 19 is its leading one
  const unsigned index = (denominator >> 13) & 0x3Fu;
  const uint32_t fraction = (denominator & 0x1FFFu) << 3;
  const uint32_t reciprocal = interpolate(NLU_RECIP_VALUE, NLU_RECIP_SLOPE, index, fraction);

  return uint64_t{numerator >> 5} * reciprocal;
}

// FP32 operand of the floating-point instructions
struct Operand {
  bool sign;
  unsigned exponent;
  uint32_t significand;
  bool zero;
  bool infinite;
  bool nan;
};

Operand unpack(uint32_t word) {
  Operand op;
  op.sign = word >> 31;
  op.exponent = (word >> 23) & 0xFFu;
  const uint32_t fraction = word & 0x7FFFFFu;
  op.zero = op.exponent == 0;
  op.infinite = op.exponent == 0xFF && fraction == 0;
  op.nan = op.exponent == 0xFF && fraction != 0;
  op.significand = op.zero ? 0 : (fraction | 0x800000u);
  return op;
}

constexpr uint32_t kNan = 0x7FC00000u;
constexpr uint32_t kInfinity = 0x7F800000u;

uint32_t signed_zero(bool sign) { return sign ? 0x80000000u : 0; }

uint32_t signed_infinity(bool sign) { return signed_zero(sign) | kInfinity; }

// (-1)^sign * magnitude * 2^scale rounded once to BF16, tininess after rounding
uint32_t round_bf16(uint32_t magnitude, bool sign, int32_t scale) {
  if (magnitude == 0) return signed_zero(sign);
  int32_t position = static_cast<int32_t>(leading_one(magnitude));
  uint32_t mantissa = 0;
  if (position <= 7) {
    mantissa = magnitude << (7 - position);
  } else {
    const unsigned drop = static_cast<unsigned>(position - 7);
    mantissa = magnitude >> drop;
    const uint32_t rest = magnitude & ((1u << drop) - 1);
    const uint32_t half = 1u << (drop - 1);
    if (rest > half || (rest == half && (mantissa & 1u))) ++mantissa;
  }
  if (mantissa == 256) {
    mantissa = 128;
    ++position;
  }
  const int32_t exponent = position + scale + 127;
  if (exponent >= 255) return signed_infinity(sign);
  if (exponent <= 0) return signed_zero(sign);
  return signed_zero(sign) | (static_cast<uint32_t>(exponent) << 23) | ((mantissa & 0x7Fu) << 16);
}

// Upper 16 bits of the significand, the operand of the product multiplier
uint32_t top16(const Operand& op) { return op.significand >> 8; }

// Inverse square root table output for the significand of v
uint32_t rsqrt_table(uint32_t word) {
  const uint32_t exponent = (word >> 23) & 0xFFu;
  const unsigned odd = (~exponent) & 1u;
  const unsigned index = (odd << 5) | ((word >> 18) & 0x1Fu);
  const uint32_t fraction = (word >> 2) & 0xFFFFu;
  return interpolate(NLU_RSQRT_VALUE, NLU_RSQRT_SLOPE, index, fraction);
}

// Half the unbiased exponent, rounded toward minus infinity
int32_t half_exponent(unsigned exponent) {
  return static_cast<int32_t>(shift_right_signed(static_cast<int64_t>(exponent) - 127, 1));
}

uint32_t fp_exp(uint32_t x_word, uint32_t max_word) {
  const Operand x = unpack(x_word);
  const Operand max = unpack(max_word);
  if (x.nan || max.nan) return kNan;
  if (x.infinite && max.infinite && x.sign == max.sign) return kNan;
  if ((x.infinite && !x.sign) || (max.infinite && max.sign)) return kInfinity;
  if (x.infinite || max.infinite) return 0;

  // difference in Q7.8, aligned to at least exponent 134
  const unsigned common = std::max({x.exponent, max.exponent, 134u});
  const unsigned x_shift = common - x.exponent;
  const unsigned max_shift = common - max.exponent;
  const int64_t a = x_shift >= 24 ? 0 : int64_t{x.significand >> x_shift};
  const int64_t b = max_shift >= 24 ? 0 : int64_t{max.significand >> max_shift};
  const int64_t difference = (x.sign ? -a : a) - (max.sign ? -b : b);
  int64_t d = 0;
  if (common <= 141) {
    d = shift_right_signed(difference + (int64_t{1} << (141 - common)), 142 - common);
  } else if (common - 142 >= 16) {
    d = difference > 0 ? INT16_MAX : (difference < 0 ? INT16_MIN : 0);
  } else {
    d = difference * (int64_t{1} << (common - 142));
  }

  int32_t k = 0;
  const uint64_t e = exp_scaled(saturate_s16(d), k);
  return round_bf16(static_cast<uint32_t>(e), false, k - 30);
}

uint32_t fp_recmul(uint32_t v_word, uint32_t sum_word) {
  const Operand v = unpack(v_word);
  const Operand sum = unpack(sum_word);
  const bool sign = v.sign != sum.sign;
  if (v.nan || sum.nan) return kNan;
  if ((v.zero && sum.zero) || (v.infinite && sum.infinite)) return kNan;
  if (sum.zero || v.infinite) return signed_infinity(sign);
  if (sum.infinite || v.zero) return signed_zero(sign);

  const unsigned index = (sum_word >> 17) & 0x3Fu;
  const uint32_t fraction = (sum_word >> 1) & 0xFFFFu;
  const uint32_t reciprocal = interpolate(NLU_RECIP_VALUE, NLU_RECIP_SLOPE, index, fraction);
  const int32_t scale = static_cast<int32_t>(v.exponent) - static_cast<int32_t>(sum.exponent) - 31;
  return round_bf16(top16(v) * reciprocal, sign, scale);
}

uint32_t fp_rsqrt(uint32_t v_word) {
  const Operand v = unpack(v_word);
  if (v.nan) return kNan;
  if (v.zero) return signed_infinity(v.sign);
  if (v.sign) return kNan;
  if (v.infinite) return 0;
  return round_bf16(rsqrt_table(v_word), false, -16 - half_exponent(v.exponent));
}

uint32_t fp_rsqrtmul(uint32_t x_word, uint32_t var_word) {
  const Operand x = unpack(x_word);
  const Operand var = unpack(var_word);
  if (x.nan || var.nan) return kNan;
  if (var.sign && !var.zero) return kNan;
  if ((x.zero && var.zero) || (x.infinite && var.infinite)) return kNan;
  if (var.zero || x.infinite) return signed_infinity(x.sign != var.sign);
  if (var.infinite || x.zero) return signed_zero(x.sign);

  const int32_t scale = static_cast<int32_t>(x.exponent) - 158 - half_exponent(var.exponent);
  return round_bf16(top16(x) * rsqrt_table(var_word), x.sign, scale);
}

uint32_t fp_gelu(uint32_t x_word) {
  const Operand x = unpack(x_word);
  if (x.nan) return kNan;
  if (x.infinite) return x.sign ? 0 : kInfinity;

  // x in Q2.13, rounded toward minus infinity
  int32_t xq = 0;
  if (x.exponent >= 129) {
    xq = x.sign ? INT16_MIN : INT16_MAX;
  } else {
    const unsigned shift = 137 - x.exponent;
    const uint32_t truncated = shift >= 24 ? 0 : x.significand >> shift;
    const uint32_t sticky = (shift >= 24 ? x.significand : (x.significand & ((1u << shift) - 1))) ? 1 : 0;
    xq = x.sign ? -static_cast<int32_t>(truncated + sticky) : static_cast<int32_t>(truncated);
  }

  unsigned segment = 0;
  for (unsigned i = 0; i + 1 < NLU_GELU_SEGMENTS; ++i) {
    if (2 * int32_t{NLU_GELU_BREAK[i]} <= xq) ++segment;
  }
  if (segment == 0) return 0;
  if (segment == NLU_GELU_SEGMENTS - 1) {
    return round_bf16(x.significand, false, static_cast<int32_t>(x.exponent) - 150);
  }

  // each line has one sign over its segment, so the multiply-add gives the magnitude
  const bool negative = segment <= 3 || (segment == 4 && xq <= 137);
  const int64_t g = negative ? -1 : 1;
  const int64_t magnitude =
      g * NLU_GELU_SLOPE[segment] * xq + 2 * g * int64_t{NLU_GELU_INTERCEPT[segment]};
  return round_bf16(static_cast<uint32_t>(magnitude), negative, -27);
}

}  // namespace

extern "C" {

uint16_t fm_nlu_exp(int16_t x, int16_t max) {
  const int16_t diff = saturate_s16(int32_t{x} - int32_t{max});
  int32_t k = 0;
  const uint64_t scaled = exp_scaled(diff, k);

  if (k >= 1) return UINT16_MAX;
  const unsigned shift = static_cast<unsigned>(15 - k);
  if (shift > 32) return 0;
  return saturate_u16((scaled + (uint64_t{1} << (shift - 1))) >> shift);
}

uint16_t fm_nlu_recmul(uint16_t v, uint32_t sum) {
  if (sum == 0) return UINT16_MAX;

  const unsigned position = leading_one(sum);
  const uint32_t normal = sum << (31 - position);
  const unsigned index = (normal >> 25) & 0x3Fu;
  const uint32_t fraction = (normal >> 9) & 0xFFFFu;
  const uint32_t reciprocal = interpolate(NLU_RECIP_VALUE, NLU_RECIP_SLOPE, index, fraction);

  const uint64_t product = uint64_t{v} * reciprocal;
  return saturate_u16((product + (uint64_t{1} << position)) >> (position + 1));
}

uint32_t fm_nlu_rsqrt(uint32_t v) {
  if (v == 0) return UINT32_MAX;

  unsigned position = 0;
  const uint32_t mantissa = rsqrt_mantissa(v, position);
  return mantissa << (16 - (position >> 1));
}

int16_t fm_nlu_rsqrtmul(int16_t x, uint32_t var) {
  if (var == 0) {
    if (x > 0) return INT16_MAX;
    if (x < 0) return INT16_MIN;
    return 0;
  }

  unsigned position = 0;
  const uint32_t mantissa = rsqrt_mantissa(var, position);
  const int32_t product = int32_t{x} * static_cast<int32_t>(mantissa >> 1);
  const unsigned shift = 5 + (position >> 1);
  const int64_t rounded = int64_t{product} + (int64_t{1} << (shift - 1));
  return saturate_s16(shift_right_signed(rounded, shift));
}

int16_t fm_nlu_gelu(int16_t x) {
  unsigned segment = 0;
  for (unsigned i = 0; i + 1 < NLU_GELU_SEGMENTS; ++i) {
    if (x >= NLU_GELU_BREAK[i]) segment = i + 1;
  }

  const int64_t sum = int64_t{NLU_GELU_SLOPE[segment]} * x + NLU_GELU_INTERCEPT[segment];
  return saturate_s16(shift_right_signed(sum + (int64_t{1} << 13), 14));
}

unsigned fm_nlu_sew(unsigned funct6) {
  switch (funct6) {
    case FM_NLU_VEXP:
    case FM_NLU_VRECMUL:
    case FM_NLU_VRSQRTMUL:
    case FM_NLU_VGELU:
      return 16;
    case FM_NLU_VRSQRT:
    case FM_NLU_VFEXP:
    case FM_NLU_VFRECMUL:
    case FM_NLU_VFRSQRT:
    case FM_NLU_VFRSQRTMUL:
    case FM_NLU_VFGELU:
      return 32;
    default:
      return 0;
  }
}

uint32_t fm_nlu_op(unsigned funct6, uint32_t vs2_elem, uint32_t scalar) {
  switch (funct6) {
    case FM_NLU_VEXP:
      return fm_nlu_exp(low_s16(vs2_elem), low_s16(scalar));
    case FM_NLU_VRECMUL:
      return fm_nlu_recmul(static_cast<uint16_t>(vs2_elem & 0xFFFFu), scalar);
    case FM_NLU_VRSQRT:
      return fm_nlu_rsqrt(vs2_elem);
    case FM_NLU_VRSQRTMUL:
      return static_cast<uint16_t>(fm_nlu_rsqrtmul(low_s16(vs2_elem), scalar));
    case FM_NLU_VGELU:
      return static_cast<uint16_t>(fm_nlu_gelu(low_s16(vs2_elem)));
    case FM_NLU_VFEXP:
      return fp_exp(vs2_elem, scalar);
    case FM_NLU_VFRECMUL:
      return fp_recmul(vs2_elem, scalar);
    case FM_NLU_VFRSQRT:
      return fp_rsqrt(vs2_elem);
    case FM_NLU_VFRSQRTMUL:
      return fp_rsqrtmul(vs2_elem, scalar);
    case FM_NLU_VFGELU:
      return fp_gelu(vs2_elem);
    default:
      return 0;
  }
}
}
