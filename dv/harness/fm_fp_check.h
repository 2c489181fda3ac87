// Floating-point arithmetic of the harness, written apart from the reference
// model, for the results that the FP tests check on their own
#ifndef FM_FP_CHECK_H
#define FM_FP_CHECK_H

#include <cmath>
#include <cstdint>
#include <cstring>
#include <utility>

#include "fm_harness.h"

namespace fmh {

// value x 2^exponent, exactly
struct Exact {
  __int128 value = 0;
  int exponent = 0;
};

struct FloatFormat {
  int width;
  int precision;
  int bias;
  int min_exponent;
  int max_exponent;
  // Largest significand at max_exponent, hidden bit included
  uint32_t max_significand;
  bool subnormals;
  // Overflow gives the largest finite value instead of infinity
  bool saturate;
  uint32_t infinity;
};

inline constexpr FloatFormat kFloat32{32, 24, 127, -126, 127, 0xFFFFFF, false, false, 0x7F800000u};
inline constexpr FloatFormat kBfloat16{16, 8, 127, -126, 127, 0xFF, false, false, 0x7F80u};
inline constexpr FloatFormat kE4M3{8, 4, 7, -6, 8, 0xE, true, true, 0};
inline constexpr FloatFormat kE5M2{8, 3, 15, -14, 15, 0x7, true, true, 0};

constexpr uint32_t kFloat32Nan = 0x7FC00000u;
constexpr uint32_t kBfloat16Nan = 0x7FC0u;
constexpr uint32_t kE4M3Nan = 0x7F;
constexpr uint32_t kE5M2Nan = 0x7E;

inline int top_bit(unsigned __int128 value) {
  int bit = -1;
  while (value) {
    value >>= 1;
    ++bit;
  }
  return bit;
}

inline Exact exact_add(Exact a, Exact b) {
  if (a.value == 0) return b;
  if (b.value == 0) return a;
  if (a.exponent < b.exponent) std::swap(a, b);
  const int shift = a.exponent - b.exponent;
  const __int128 magnitude = a.value < 0 ? -a.value : a.value;
  if (shift > 120 || top_bit(static_cast<unsigned __int128>(magnitude)) + shift > 124) {
    throw TestFailure("the harness's exact sum left its 128-bit range");
  }
  return Exact{a.value * (static_cast<__int128>(1) << shift) + b.value, b.exponent};
}

inline Exact exact_multiply(const Exact &a, const Exact &b) {
  return Exact{a.value * b.value, a.exponent + b.exponent};
}

// Rounds to nearest, ties to even, under the format's rules. A zero exact
// value takes the sign negative_zero. The result is the format's code.
inline uint32_t round_exact(const Exact &exact, const FloatFormat &format, bool negative_zero = false) {
  const uint32_t sign_bit = 1u << (format.width - 1);
  if (exact.value == 0) return negative_zero ? sign_bit : 0;
  const bool negative = exact.value < 0;
  const unsigned __int128 magnitude = static_cast<unsigned __int128>(negative ? -exact.value : exact.value);
  const uint32_t sign = negative ? sign_bit : 0;
  const int exponent = top_bit(magnitude) + exact.exponent;
  const int p = format.precision;
  int quantum = (format.subnormals && exponent < format.min_exponent ? format.min_exponent : exponent) - (p - 1);
  const int shift = quantum - exact.exponent;
  unsigned __int128 significand;
  if (shift <= 0) {
    significand = magnitude << -shift;
  } else if (shift > 126) {
    significand = 0;
  } else {
    significand = magnitude >> shift;
    const unsigned __int128 rest = magnitude & ((static_cast<unsigned __int128>(1) << shift) - 1);
    const unsigned __int128 half = static_cast<unsigned __int128>(1) << (shift - 1);
    if (rest > half || (rest == half && (significand & 1))) ++significand;
  }
  if (significand == (static_cast<unsigned __int128>(1) << p)) {
    significand >>= 1;
    ++quantum;
  }
  if (significand == 0) return sign;
  const bool normal = significand >= (static_cast<unsigned __int128>(1) << (p - 1));
  const int result_exponent = quantum + p - 1;
  if (!format.subnormals && result_exponent < format.min_exponent) return sign;
  const uint32_t fraction_mask = (1u << (p - 1)) - 1;
  if (result_exponent > format.max_exponent ||
      (result_exponent == format.max_exponent && significand > format.max_significand)) {
    if (!format.saturate) return sign | format.infinity;
    return sign | static_cast<uint32_t>(format.max_exponent + format.bias) << (p - 1) |
           (format.max_significand & fraction_mask);
  }
  const uint32_t biased = normal ? static_cast<uint32_t>(result_exponent + format.bias) : 0;
  return sign | biased << (p - 1) | (static_cast<uint32_t>(significand) & fraction_mask);
}

// Decoding of finite codes. FP32 and BF16 subnormals read as zero.
inline bool f32_is_nan(uint32_t bits) { return (bits & 0x7F800000u) == 0x7F800000u && (bits & 0x7FFFFFu); }
inline bool f32_is_infinite(uint32_t bits) { return (bits & 0x7FFFFFFFu) == 0x7F800000u; }

inline Exact exact_f32(uint32_t bits) {
  const int biased = static_cast<int>(bits >> 23 & 0xFF);
  if (biased == 0) return Exact{};
  const __int128 significand = (bits & 0x7FFFFF) | 0x800000;
  return Exact{bits >> 31 ? -significand : significand, biased - 127 - 23};
}

inline Exact exact_bf16(uint32_t code) { return exact_f32((code & 0xFFFF) << 16); }

inline Exact exact_fp8(uint32_t code, const FloatFormat &format) {
  const int p = format.precision;
  const int exponent_bits = 7 - (p - 1);
  const int biased = static_cast<int>(code >> (p - 1) & ((1u << exponent_bits) - 1));
  const __int128 fraction = code & ((1u << (p - 1)) - 1);
  const __int128 significand = biased ? fraction | (1 << (p - 1)) : fraction;
  const int exponent = (biased ? biased : 1) - format.bias - (p - 1);
  return Exact{code & 0x80 ? -significand : significand, exponent};
}

inline bool e4m3_is_nan(uint32_t code) { return (code & 0x7F) == 0x7F; }
inline bool e5m2_is_nan(uint32_t code) { return (code & 0x7F) > 0x7C; }
inline bool e5m2_is_infinite(uint32_t code) { return (code & 0x7F) == 0x7C; }

inline bool f32_is_zero_or_subnormal(uint32_t bits) { return (bits & 0x7F800000u) == 0; }

// Conversions of vfcvt.v
inline uint32_t convert_f32_to_narrow(uint32_t bits, const FloatFormat &format, uint32_t nan) {
  const bool negative = bits >> 31;
  if (f32_is_nan(bits)) return nan;
  if (f32_is_zero_or_subnormal(bits)) return round_exact(Exact{}, format, negative);
  if (f32_is_infinite(bits)) return round_exact(Exact{negative ? -1 : 1, 1000}, format);
  return round_exact(exact_f32(bits), format);
}

inline uint32_t convert_bf16_to_f32(uint32_t code) {
  const uint32_t bits = (code & 0xFFFF) << 16;
  if (f32_is_nan(bits)) return kFloat32Nan;
  if (f32_is_zero_or_subnormal(bits)) return bits & 0x80000000u;
  return bits;
}

inline uint32_t convert_fp8_to_f32(uint32_t code, const FloatFormat &format) {
  code &= 0xFF;
  const bool e4m3 = format.precision == kE4M3.precision;
  if (e4m3 ? e4m3_is_nan(code) : e5m2_is_nan(code)) return kFloat32Nan;
  if (!e4m3 && e5m2_is_infinite(code)) return (code & 0x80 ? 0x80000000u : 0) | 0x7F800000u;
  const Exact value = exact_fp8(code, format);
  return round_exact(value, kFloat32, code & 0x80);
}

inline uint32_t convert_f32_to_i32(uint32_t bits) {
  if (f32_is_nan(bits)) return 0x7FFFFFFFu;
  if (f32_is_infinite(bits)) return bits >> 31 ? 0x80000000u : 0x7FFFFFFFu;
  const Exact value = exact_f32(bits);
  if (value.value == 0) return 0;
  if (value.exponent >= 8) return bits >> 31 ? 0x80000000u : 0x7FFFFFFFu;
  __int128 integer;
  if (value.exponent >= 0) {
    integer = value.value * (static_cast<__int128>(1) << value.exponent);
  } else {
    const int shift = -value.exponent;
    const __int128 magnitude = value.value < 0 ? -value.value : value.value;
    __int128 whole = shift > 100 ? 0 : magnitude >> shift;
    const __int128 rest = shift > 100 ? magnitude : magnitude - (whole << shift);
    const __int128 half = shift > 100 ? 0 : static_cast<__int128>(1) << (shift - 1);
    if (shift <= 100 && (rest > half || (rest == half && (whole & 1)))) ++whole;
    integer = value.value < 0 ? -whole : whole;
  }
  if (integer > 0x7FFFFFFF) return 0x7FFFFFFFu;
  if (integer < -static_cast<__int128>(0x80000000u)) return 0x80000000u;
  return static_cast<uint32_t>(static_cast<int32_t>(integer));
}

inline uint32_t convert_i32_to_f32(uint32_t bits) {
  return round_exact(Exact{static_cast<int32_t>(bits), 0}, kFloat32);
}

// The conversion of vfcvt.v with vs1 field code
inline uint32_t convert(unsigned code, uint32_t bits) {
  switch (code) {
    case 0:
      return convert_f32_to_narrow(bits, kBfloat16, kBfloat16Nan);
    case 1:
      return convert_bf16_to_f32(bits);
    case 2:
      return convert_f32_to_narrow(bits, kE4M3, kE4M3Nan);
    case 3:
      return convert_fp8_to_f32(bits, kE4M3);
    case 4:
      return convert_f32_to_narrow(bits, kE5M2, kE5M2Nan);
    case 5:
      return convert_fp8_to_f32(bits, kE5M2);
    case 6:
      return convert_f32_to_i32(bits);
    default:
      return convert_i32_to_f32(bits);
  }
}

inline double f32_value(uint32_t bits) {
  float value;
  std::memcpy(&value, &bits, sizeof(value));
  return value;
}

inline uint32_t f32_bits(float value) {
  uint32_t bits;
  std::memcpy(&bits, &value, sizeof(bits));
  return bits;
}

}  // namespace fmh

#endif
