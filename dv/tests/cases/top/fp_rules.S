# Masked and tail elements, vstart, and the illegal-instruction rules of the
# floating-point instructions, on hart 0
#include "fm_test.h"
#include "top_macros.inc"
#include "fp_macros.inc"

  .equ OUT, FM_TCDM_BASE
  .equ DATA, FM_TCDM_BASE + 0x4000
  .equ DATA_WORDS, 64
  .equ RESULT_BYTES, 0x4000

.macro elementwise_ops apply
  \apply "vfadd_vv 8, 16, 24"
  \apply "vfadd_vx 8, 16, 11"
  \apply "vfsub_vv 8, 16, 24"
  \apply "vfsub_vx 8, 16, 11"
  \apply "vfmul_vv 8, 16, 24"
  \apply "vfmul_vx 8, 16, 11"
  \apply "vfmin_vv 8, 16, 24"
  \apply "vfmin_vx 8, 16, 11"
  \apply "vfmax_vv 8, 16, 24"
  \apply "vfmax_vx 8, 16, 11"
  \apply "vfmacc_vv 8, 16, 24"
  \apply "vfmacc_vx 8, 16, 11"
  \apply "vfdot2_vv 8, 16, 24"
  \apply "vfdot2_vx 8, 16, 11"
  \apply "vfdot4e4_vv 8, 16, 24"
  \apply "vfdot4e4_vx 8, 16, 11"
  \apply "vfdot4e5_vv 8, 16, 24"
  \apply "vfdot4e5_vx 8, 16, 11"
  \apply "vfcvt_v 8, 16, 0"
  \apply "vfcvt_v 8, 16, 1"
  \apply "vfcvt_v 8, 16, 2"
  \apply "vfcvt_v 8, 16, 3"
  \apply "vfcvt_v 8, 16, 4"
  \apply "vfcvt_v 8, 16, 5"
  \apply "vfcvt_v 8, 16, 6"
  \apply "vfcvt_v 8, 16, 7"
  \apply "vfexp_vx 8, 16, 11"
  \apply "vfrecmul_vx 8, 16, 11"
  \apply "vfrsqrt_v 8, 16"
  \apply "vfrsqrtmul_vx 8, 16, 11"
  \apply "vfgelu_v 8, 16"
.endm

.macro elementwise_masked apply
  \apply "vfadd_vv 8, 16, 24, 0"
  \apply "vfadd_vx 8, 16, 11, 0"
  \apply "vfsub_vv 8, 16, 24, 0"
  \apply "vfsub_vx 8, 16, 11, 0"
  \apply "vfmul_vv 8, 16, 24, 0"
  \apply "vfmul_vx 8, 16, 11, 0"
  \apply "vfmin_vv 8, 16, 24, 0"
  \apply "vfmin_vx 8, 16, 11, 0"
  \apply "vfmax_vv 8, 16, 24, 0"
  \apply "vfmax_vx 8, 16, 11, 0"
  \apply "vfmacc_vv 8, 16, 24, 0"
  \apply "vfmacc_vx 8, 16, 11, 0"
  \apply "vfdot2_vv 8, 16, 24, 0"
  \apply "vfdot2_vx 8, 16, 11, 0"
  \apply "vfdot4e4_vv 8, 16, 24, 0"
  \apply "vfdot4e4_vx 8, 16, 11, 0"
  \apply "vfdot4e5_vv 8, 16, 24, 0"
  \apply "vfdot4e5_vx 8, 16, 11, 0"
  \apply "vfcvt_v 8, 16, 0, 0"
  \apply "vfcvt_v 8, 16, 1, 0"
  \apply "vfcvt_v 8, 16, 2, 0"
  \apply "vfcvt_v 8, 16, 3, 0"
  \apply "vfcvt_v 8, 16, 4, 0"
  \apply "vfcvt_v 8, 16, 5, 0"
  \apply "vfcvt_v 8, 16, 6, 0"
  \apply "vfcvt_v 8, 16, 7, 0"
  \apply "vfexp_vx 8, 16, 11, 0"
  \apply "vfrecmul_vx 8, 16, 11, 0"
  \apply "vfrsqrt_v 8, 16, 0"
  \apply "vfrsqrtmul_vx 8, 16, 11, 0"
  \apply "vfgelu_v 8, 16, 0"
.endm

.macro reduction_ops apply
  \apply "vfredsum_vs 8, 16, 24"
  \apply "vfredmax_vs 8, 16, 24"
  \apply "vfredmin_vs 8, 16, 24"
.endm

.macro reduction_masked apply
  \apply "vfredsum_vs 8, 16, 24, 0"
  \apply "vfredmax_vs 8, 16, 24, 0"
  \apply "vfredmin_vs 8, 16, 24, 0"
.endm

# v8 from the pattern at VLMAX, then the instruction at vl = VLMAX - 3 with
# the mask in v0, then the whole group to the results
.macro tail_case text
  vsetvli t0, zero, e32, m2, tu, mu
  vle32.v v8, (s3)
  addi t0, t0, -3
  vsetvli zero, t0, e32, m2, tu, mu
  \text
  store_group
.endm

# The same at vl = VLMAX - 1, from vstart 3
.macro vstart_case text
  vsetvli t0, zero, e32, m2, tu, mu
  vle32.v v8, (s3)
  addi t0, t0, -1
  vsetvli zero, t0, e32, m2, tu, mu
  csrwi vstart, 3
  \text
  store_group
.endm

# An instruction that must raise an illegal-instruction exception. The
# handler counts it in s9 and leaves mtval in s7, which goes to the results.
# A missing trap ends the test with code 16 + the number of the check.
.macro expect_illegal text
  addi s6, s9, 1
  \text
  beq s9, s6, .Lillegal_ok\@
  mv a0, s5
  addi a0, a0, 16
  j fm_exit
.Lillegal_ok\@:
  sw s7, 0(s0)
  addi s0, s0, 4
  addi s5, s5, 1
.endm

# v8 unchanged after a wrong SEW
.macro wrong_sew_case text
  expect_illegal "\text"
.endm

.macro store_group
  vsetvli t0, zero, e32, m2, tu, mu
  vse32.v v8, (s0)
  slli t0, t0, 2
  add s0, s0, t0
.endm

  .text
  .globl main
main:
  cluster0_only
  li t0, FM_EBP_CORE_ID
  lw t1, 0(t0)
  bnez t1, park
  mv s11, ra
  li s0, OUT
  li s5, 0
  li s9, 0

  # Pattern: FP32 values of exponent 2^-3 to 2^4 with both signs, from a
  # multiplicative hash
  li s3, DATA
  li t2, 0
  li t3, 0x9E3779B9
  li t4, 0x807FFFFF
1:
  mul t0, t2, t3
  srli t1, t0, 23
  andi t1, t1, 7
  addi t1, t1, 124
  slli t1, t1, 23
  and t0, t0, t4
  or t0, t0, t1
  slli t1, t2, 2
  add t1, t1, s3
  sw t0, 0(t1)
  addi t2, t2, 1
  li t0, DATA_WORDS
  blt t2, t0, 1b
  li t0, 0x3FC00000
  sw t0, 4(s3)
  li t0, 0x80000000
  sw t0, 8(s3)
  li t0, 0x7FC00000
  sw t0, 12(s3)
  li t0, 0x00000004
  sw t0, 16(s3)

  # sources v16 and v24, a scalar and a mask of alternating pairs
  vsetvli t0, zero, e32, m2, tu, mu
  addi t1, s3, 64
  vle32.v v16, (t1)
  addi t1, s3, 128
  vle32.v v24, (t1)
  lw a1, 20(s3)
  vsetvli t0, zero, e8, m1, tu, mu
  li t1, 0x33
  vmv.v.x v0, t1

  # masked, with a tail
  elementwise_masked tail_case
  reduction_masked tail_case
  elementwise_ops tail_case

  # from a nonzero vstart
  elementwise_ops vstart_case

  # every instruction at SEW 8 and 16, with v8 left as it was
  la t0, fm_skip_trap
  csrw mtvec, t0
  vsetvli t0, zero, e32, m2, tu, mu
  vle32.v v8, (s3)
  .irp sew, e8, e16
  vsetivli zero, 4, \sew, m2, tu, mu
  elementwise_ops wrong_sew_case
  reduction_ops wrong_sew_case
  store_group
  .endr

  # illegal codes, forms, groups and functions at SEW 32
  vsetvli t0, zero, e32, m2, tu, mu
  # vfcvt code 8
  expect_illegal "vfcvt_v 8, 16, 8"
  # vfcvt code 15
  expect_illegal "vfcvt_v 8, 16, 15"
  # vfcvt code 31
  expect_illegal "vfcvt_v 8, 16, 31"
  # vfcvt .vv
  expect_illegal "fm_custom FP_VFCVT, 0, 8, 1, 16, 1"
  # vfcvt .vx
  expect_illegal "fm_custom FP_VFCVT, 4, 8, 11, 16, 1"
  # vfadd unary
  expect_illegal "fm_custom FP_VFADD, 2, 8, 0, 16, 1"
  # vfadd funct3 1
  expect_illegal "fm_custom FP_VFADD, 1, 8, 24, 16, 1"
  # vfadd funct3 3
  expect_illegal "fm_custom FP_VFADD, 3, 8, 24, 16, 1"
  # vfadd funct3 5
  expect_illegal "fm_custom FP_VFADD, 5, 8, 24, 16, 1"
  # vfadd funct3 6
  expect_illegal "fm_custom FP_VFADD, 6, 8, 24, 16, 1"
  # vfadd funct3 7
  expect_illegal "fm_custom FP_VFADD, 7, 8, 24, 16, 1"
  # vfmacc unary
  expect_illegal "fm_custom FP_VFMACC, 2, 8, 0, 16, 1"
  # vfdot2 unary
  expect_illegal "fm_custom FP_VFDOT2, 2, 8, 0, 16, 1"
  # vfdot4.e4m3 unary
  expect_illegal "fm_custom FP_VFDOT4_E4M3, 2, 8, 0, 16, 1"
  # vfdot4.e5m2 funct3 6
  expect_illegal "fm_custom FP_VFDOT4_E5M2, 6, 8, 24, 16, 1"
  # vfredsum .vx
  expect_illegal "fm_custom FP_VFREDSUM, 4, 8, 11, 16, 1"
  # vfredmax unary
  expect_illegal "fm_custom FP_VFREDMAX, 2, 8, 0, 16, 1"
  # vfredmin .vx
  expect_illegal "fm_custom FP_VFREDMIN, 4, 8, 11, 16, 1"
  # vfexp .vv
  expect_illegal "fm_custom FP_VFEXP, 0, 8, 24, 16, 1"
  # vfexp unary
  expect_illegal "fm_custom FP_VFEXP, 2, 8, 0, 16, 1"
  # vfrecmul .vv
  expect_illegal "fm_custom FP_VFRECMUL, 0, 8, 24, 16, 1"
  # vfrsqrt .vx
  expect_illegal "fm_custom FP_VFRSQRT, 4, 8, 11, 16, 1"
  # vfrsqrt vs1 1
  expect_illegal "fm_custom FP_VFRSQRT, 2, 8, 1, 16, 1"
  # vfrsqrtmul unary
  expect_illegal "fm_custom FP_VFRSQRTMUL, 2, 8, 0, 16, 1"
  # vfgelu .vv
  expect_illegal "fm_custom FP_VFGELU, 0, 8, 24, 16, 1"
  # vfgelu vs1 3
  expect_illegal "fm_custom FP_VFGELU, 2, 8, 3, 16, 1"
  # funct6 0x2A
  expect_illegal "fm_custom 0x2A, 0, 8, 24, 16, 1"
  # funct6 0x2B
  expect_illegal "fm_custom 0x2B, 4, 8, 11, 16, 1"
  # funct6 0x2F
  expect_illegal "fm_custom 0x2F, 0, 8, 24, 16, 1"
  # funct6 0x35
  expect_illegal "fm_custom 0x35, 2, 8, 0, 16, 1"
  # funct6 0x3F
  expect_illegal "fm_custom 0x3F, 0, 8, 24, 16, 1"
  # misaligned vd
  expect_illegal "vfadd_vv 9, 16, 24"
  # misaligned vs2
  expect_illegal "vfdot2_vv 8, 17, 24"
  # masked vd v0
  expect_illegal "vfmul_vv 0, 16, 24, 0"
  # reductions from a nonzero vstart, which stays set after the trap
  .irp op, vfredsum_vs, vfredmax_vs, vfredmin_vs
  csrwi vstart, 2
  expect_illegal "\op 8, 16, 24"
  csrw vstart, zero
  .endr
  store_group
  la t0, fm_unexpected_trap
  csrw mtvec, t0

  fence
  li a0, OUT
  la a1, rules_result
  sub a2, s0, a0
  la t0, rules_length
  sw a2, 0(t0)
  call dma_copy
  mv ra, s11
  li a0, 0
  ret

  park_routine

#include "top_dma.inc"

  .data
  .align 6
  .globl rules_length
rules_length:
  .word 0
  .align 6
  .globl rules_result
rules_result:
  .zero RESULT_BYTES
  .globl rules_result_end
rules_result_end:
