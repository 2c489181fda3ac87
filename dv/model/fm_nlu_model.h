// Bit-exact model of the non-linear unit
#pragma once

#include <cstdint>

// custom-0 funct6 codes of the NLU instructions
enum : unsigned {
  FM_NLU_VEXP = 0x10,
  FM_NLU_VRECMUL = 0x11,
  FM_NLU_VRSQRT = 0x12,
  FM_NLU_VRSQRTMUL = 0x13,
  FM_NLU_VGELU = 0x14,
  FM_NLU_VFEXP = 0x30,
  FM_NLU_VFRECMUL = 0x31,
  FM_NLU_VFRSQRT = 0x32,
  FM_NLU_VFRSQRTMUL = 0x33,
  FM_NLU_VFGELU = 0x34,
};

extern "C" {

// exp(x - max), x and max in Q7.8, result in UQ1.15
uint16_t fm_nlu_exp(int16_t x, int16_t max);

// v / sum, v and sum with one binary point, result in UQ1.15
uint16_t fm_nlu_recmul(uint16_t v, uint32_t sum);

// 1 / sqrt(v), v in UQ16.16, result in UQ8.24
uint32_t fm_nlu_rsqrt(uint32_t v);

// x / sqrt(var), x in Q7.8, var in UQ16.16, result in Q5.10
int16_t fm_nlu_rsqrtmul(int16_t x, uint32_t var);

// GELU, x and result in Q3.12
int16_t fm_nlu_gelu(int16_t x);

// Element width of an NLU instruction (16 or 32), 0 for any other funct6
unsigned fm_nlu_sew(unsigned funct6);

// One element of an NLU instruction. The SEW-wide result is returned in the
// low bits with the upper bits zero. Any other funct6 returns 0.
uint32_t fm_nlu_op(unsigned funct6, uint32_t vs2_elem, uint32_t scalar);
}
