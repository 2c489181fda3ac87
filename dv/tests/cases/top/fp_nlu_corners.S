# Special and corner inputs of every floating-point NLU instruction on hart 0
#include "fm_test.h"
#include "top_macros.inc"
#include "fp_macros.inc"

  .equ INPUTS, 32
  .equ SLOT_BYTES, 4 * INPUTS
  .equ SCALARS, 16
  .equ OUT, FM_TCDM_BASE
  # vfrsqrt.v, vfgelu.v, then each scalar with vfexp.vx, vfrecmul.vx and
  # vfrsqrtmul.vx
  .equ SLOTS, 2 + 3 * SCALARS
  .equ RESULT_BYTES, SLOTS * SLOT_BYTES

  .section .rodata
  .align 4
  .globl nlu_inputs
nlu_inputs:
  # zeros, subnormals and the smallest normals
  .word 0x00000000, 0x80000000, 0x00000001, 0x807FFFFF, 0x00800000, 0x80800000
  # one and its neighbours, and the GELU breakpoints
  .word 0x3F800000, 0xBF800000, 0x3F7FFFFF, 0x3F800001
  .word 0x40400000, 0xC0400000, 0xC0066666, 0xBF400000, 0x3F000000
  # infinities and NaNs
  .word 0x7F800000, 0xFF800000, 0x7FC00000, 0x7F800001, 0xFFFFFFFF
  # the largest values, and exponents at the edges of exp
  .word 0x7F7FFFFF, 0xFF7FFFFF, 0x42B17218, 0x42B20000, 0xC2CE8ED0, 0xC2B00000
  # powers of two far out, the next value below -3, and values that give
  # BF16 ties
  .word 0x7E800000, 0xC0400001, 0x3F808000, 0x3F818000, 0x41000000, 0xC1000000
  .globl nlu_scalars
nlu_scalars:
  .word 0x00000000, 0x80000000, 0x00000001, 0x3F800000, 0xBF800000, 0x7F800000
  .word 0xFF800000, 0x7FC00000, 0x7F7FFFFF, 0x00800000, 0x42C80000, 0xC2C80000
  .word 0x3F808000, 0x7E800000, 0x01000000, 0x40800000

  .text
  .globl main
main:
  cluster0_only
  li t0, FM_EBP_CORE_ID
  lw t1, 0(t0)
  bnez t1, park
  mv s11, ra

  # the inputs fit one LMUL 8 group in both builds
  li t0, INPUTS
  vsetvli zero, t0, e32, m8, ta, ma
  la t1, nlu_inputs
  vle32.v v8, (t1)
  li s0, OUT

  vfrsqrt_v 16, 8
  vse32.v v16, (s0)
  addi s0, s0, SLOT_BYTES
  vfgelu_v 16, 8
  vse32.v v16, (s0)
  addi s0, s0, SLOT_BYTES

  la s1, nlu_scalars
  li s2, SCALARS
1:
  lw a1, 0(s1)
  vfexp_vx 16, 8, 11
  vse32.v v16, (s0)
  addi s0, s0, SLOT_BYTES
  vfrecmul_vx 16, 8, 11
  vse32.v v16, (s0)
  addi s0, s0, SLOT_BYTES
  vfrsqrtmul_vx 16, 8, 11
  vse32.v v16, (s0)
  addi s0, s0, SLOT_BYTES
  addi s1, s1, 4
  addi s2, s2, -1
  bnez s2, 1b

  fence
  li a0, OUT
  la a1, nlu_fp_result
  li a2, RESULT_BYTES
  call dma_copy
  mv ra, s11
  li a0, 0
  ret

  park_routine

#include "top_dma.inc"

  .data
  .align 6
  .globl nlu_fp_result
nlu_fp_result:
  .zero RESULT_BYTES
  .globl nlu_fp_result_end
nlu_fp_result_end:
