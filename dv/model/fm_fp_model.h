// Bit-exact model of the floating-point instructions
#pragma once

#include <cstdint>

// custom-0 funct6 codes of the floating-point instructions
enum : unsigned {
  FM_FP_VFADD = 0x20,
  FM_FP_VFSUB = 0x21,
  FM_FP_VFMUL = 0x22,
  FM_FP_VFMIN = 0x23,
  FM_FP_VFMAX = 0x24,
  FM_FP_VFMACC = 0x25,
  FM_FP_VFDOT2 = 0x26,
  FM_FP_VFDOT4_E4M3 = 0x27,
  FM_FP_VFDOT4_E5M2 = 0x28,
  FM_FP_VFCVT = 0x29,
  FM_FP_VFREDSUM = 0x2C,
  FM_FP_VFREDMAX = 0x2D,
  FM_FP_VFREDMIN = 0x2E,
};

// Conversions of vfcvt.v, by the instruction's vs1 field
enum : unsigned {
  FM_CVT_F32_TO_BF16 = 0,
  FM_CVT_BF16_TO_F32 = 1,
  FM_CVT_F32_TO_E4M3 = 2,
  FM_CVT_E4M3_TO_F32 = 3,
  FM_CVT_F32_TO_E5M2 = 4,
  FM_CVT_E5M2_TO_F32 = 5,
  FM_CVT_F32_TO_I32 = 6,
  FM_CVT_I32_TO_F32 = 7,
};

extern "C" {

// One element of an element-wise floating-point instruction of the multiply
// pipe: funct6 0x20 to 0x29. cvt is the vs1 field of vfcvt.v and is ignored
// otherwise. vs2 is the vs2 element, op1 the vs1 element or x[rs1], and vd
// the old destination element (read by vfmacc, vfdot2 and vfdot4 only).
uint32_t fm_fp_element(unsigned funct6, unsigned cvt, uint32_t vs2, uint32_t op1, uint32_t vd);

// FP32 operations under the numeric rules, for the reductions
uint32_t fm_fp_add(uint32_t a, uint32_t b);
uint32_t fm_fp_max(uint32_t a, uint32_t b);
uint32_t fm_fp_min(uint32_t a, uint32_t b);

// A whole reduction: funct6 0x2C to 0x2E. elements[i] is element i of vs2
// for i < count, active[i] says whether it takes part (mask, vstart and vl
// already applied), lanes is the build's lane count and scalar is vs1[0].
uint32_t fm_fp_reduce(unsigned funct6, const uint32_t *elements, const uint8_t *active,
                      unsigned count, unsigned lanes, uint32_t scalar);
}
