// Bit-exact model of the non-linear unit
#include "fm_nlu_model.h"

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

}  // namespace

extern "C" {

uint16_t fm_nlu_exp(int16_t x, int16_t max) {
  const int16_t diff = saturate_s16(int32_t{x} - int32_t{max});

  // range reduction, y = diff * log2(e) in Q.22
  const int32_t y = int32_t{diff} * static_cast<int32_t>(NLU_EXP_LOG2E);
  const int32_t k = static_cast<int32_t>(shift_right_signed(y, 22));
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

  // 8 * exp(r) in UQ5.27
  const uint64_t scaled = uint64_t{numerator >> 5} * reciprocal;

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
    default:
      return 0;
  }
}
}
