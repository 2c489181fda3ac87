# Special and corner inputs of every NLU instruction on hart 0
#include "fm_test.h"
#include "top_macros.inc"

  .equ SLOT_BYTES, 64
  .equ GELU_COUNT, 23
  .equ EXP_COUNT, 13
  .equ RECMUL_COUNT, 7
  .equ RECMUL_SUMS, 6
  .equ RSQRT_COUNT, 12
  .equ RSQRTMUL_COUNT, 7
  .equ RSQRTMUL_VARIANCES, 5

.macro load16 table, count
  li t0, \count
  vsetvli zero, t0, e16, m4, tu, mu
  la t1, \table
  vle16.v v8, (t1)
  vmv.v.i v16, 0
.endm

.macro load32 table, count
  li t0, \count
  vsetvli zero, t0, e32, m4, tu, mu
  la t1, \table
  vle32.v v8, (t1)
  vmv.v.i v16, 0
.endm

.macro store16
  vse16.v v16, (s0)
  addi s0, s0, SLOT_BYTES
.endm

.macro store32
  vse32.v v16, (s0)
  addi s0, s0, SLOT_BYTES
.endm

# Checks a result against the special results of the specification. Uses t1 and t6.
.macro expect_half slot, index, value, code
  lhu t1, (\slot * SLOT_BYTES + \index * 2)(s3)
  fm_check t1, \value, \code
.endm

  .section .rodata
  .align 4
gelu_inputs:
  .hword -32768, -32767, -12289, -12288, -12287, -8603, -8602, -8601, -8600
  .hword -3073, -3072, -3071, -1, 0, 1, 2047, 2048, 2049, 12287, 12288, 12289
  .hword 32766, 32767
  .align 4
exp_inputs:
  .hword -32768, -2841, -2840, -2839, -2000, -256, -1, 0, 1, 177, 178, 179, 32767
  .align 4
recmul_inputs:
  .hword 0, 1, 2, 5, 0x7FFF, 0x8000, 0xFFFF
  .align 4
recmul_sums:
  .word 0, 1, 2, 0x10000, 0x80000000, 0xFFFFFFFF
  .align 4
rsqrt_inputs:
  .word 0, 1, 2, 3, 0x0000FFFF, 0x00010000, 0x00010001, 0x7FFFFFFF
  .word 0x80000000, 0x80000001, 0xFFFFFFFE, 0xFFFFFFFF
  .align 4
rsqrtmul_inputs:
  .hword 0, 1, -1, 256, -256, 32767, -32768
  .align 4
rsqrtmul_variances:
  .word 0, 1, 0x00010000, 0x80000000, 0xFFFFFFFF

  .text
  .globl main
main:
  cluster0_only
  li t0, FM_EBP_CORE_ID
  lw t1, 0(t0)
  bnez t1, park
  la s0, nlu_result

  # GELU at each breakpoint, one code either side, and both ends
  load16 gelu_inputs, GELU_COUNT
  vgelu_v 16, 8
  store16

  # Exponential around both cut-offs, and differences that saturate
  load16 exp_inputs, EXP_COUNT
  li a1, 0
  vexp_vx 16, 8, 11
  store16
  li a1, 0x8000
  vexp_vx 16, 8, 11
  store16
  li a1, 0x7FFF
  vexp_vx 16, 8, 11
  store16

  # Reciprocal multiply with a zero sum, quotients of 2 and more, and wide sums
  load16 recmul_inputs, RECMUL_COUNT
  la s1, recmul_sums
  li s2, RECMUL_SUMS
1:
  lw a1, 0(s1)
  vrecmul_vx 16, 8, 11
  store16
  addi s1, s1, 4
  addi s2, s2, -1
  bnez s2, 1b

  # Inverse square root of zero, powers of two and the leading one in bit 31
  load32 rsqrt_inputs, RSQRT_COUNT
  vrsqrt_v 16, 8
  store32

  # LayerNorm multiply with a zero variance and with saturating quotients
  load16 rsqrtmul_inputs, RSQRTMUL_COUNT
  la s1, rsqrtmul_variances
  li s2, RSQRTMUL_VARIANCES
2:
  lw a1, 0(s1)
  vrsqrtmul_vx 16, 8, 11
  store16
  addi s1, s1, 4
  addi s2, s2, -1
  bnez s2, 2b

  # Special results, in result slots: 0 GELU, 1 to 3 exponential, 4 to 9
  # reciprocal multiply, 10 inverse square root, 11 to 15 LayerNorm multiply
  fence
  la s3, nlu_result
  expect_half 0, 0, 6, 1
  expect_half 0, 21, 0x7FFF, 2
  expect_half 0, 22, 0x7FFF, 3
  expect_half 1, 0, 0, 4
  expect_half 1, 1, 0, 5
  expect_half 1, 2, 0, 6
  expect_half 1, 10, 0xFFFF, 7
  expect_half 1, 11, 0xFFFF, 8
  expect_half 1, 12, 0xFFFF, 9
  expect_half 2, 1, 0xFFFF, 10
  expect_half 3, 0, 0, 11
  expect_half 4, 0, 0xFFFF, 12
  expect_half 4, 6, 0xFFFF, 13
  expect_half 5, 3, 0xFFFF, 15
  expect_half 6, 3, 0xFFFF, 16
  lw t1, (10 * SLOT_BYTES)(s3)
  fm_check t1, 0xFFFFFFFF, 17
  expect_half 11, 0, 0, 18
  expect_half 11, 1, 0x7FFF, 19
  expect_half 11, 2, 0x8000, 20
  expect_half 12, 3, 0x7FFF, 21
  expect_half 12, 4, 0x8000, 22

  # A quotient of exactly 2 (v = 2, sum = 1) stays one code under
  # saturation, because the reciprocal of 1.0 is 0xFFFE in the table
  expect_half 5, 2, 0xFFFE, 30

  li a0, 0
  j fm_exit

  park_routine

  .data
  .align 6
  .globl nlu_result
nlu_result:
  .zero 16 * SLOT_BYTES
  .globl nlu_result_end
nlu_result_end:
