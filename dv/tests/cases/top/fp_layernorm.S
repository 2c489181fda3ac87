# LayerNorm of 256-element FP32 rows on every core of cluster 0 at once
#include "fm_test.h"
#include "top_macros.inc"
#include "fp_macros.inc"

  .equ ROW, 256
  .equ ROW_BYTES, 4 * ROW
  .equ ROWS, 3
  .equ ROWS_BYTES, ROWS * ROW_BYTES
  .equ CORE_BYTES, 2 * ROWS_BYTES
  .equ RECORDS, FM_TCDM_BASE + 4 * CORE_BYTES
  .equ NEGATIVE_ZERO, 0x80000000
  # 1 / 256 and the epsilon 2^-16 in FP32
  .equ INVERSE_ROW, 0x3B800000
  .equ EPSILON, 0x37800000

  .text
  .globl main
main:
  cluster0_cores
  li s3, CORE_BYTES
  mul s3, s3, s1
  li t0, FM_TCDM_BASE
  add s3, s3, t0
  slli s4, s1, 4
  li t0, RECORDS
  add s4, s4, t0
  barrier_setup

  # core 0 brings every core's rows, then the cores start together
  bnez s1, 2f
  li s5, 0
1:
  li t0, ROWS_BYTES
  mul t0, t0, s5
  la a0, layernorm_input
  add a0, a0, t0
  li t0, CORE_BYTES
  mul t0, t0, s5
  li a1, FM_TCDM_BASE
  add a1, a1, t0
  li a2, ROWS_BYTES
  call dma_copy
  addi s5, s5, 1
  bltu s5, s2, 1b
2:
  barrier_wait 0

  # each row into the output half, and the record's fourth word cleared
  sw zero, 12(s4)
  li s5, 0
  mv s6, s4
3:
  li t0, ROW_BYTES
  mul t0, t0, s5
  add a2, s3, t0
  li t0, ROWS_BYTES
  add a3, a2, t0
  call layernorm_row
  sw t5, 0(s6)
  addi s6, s6, 4
  addi s5, s5, 1
  li t0, ROWS
  bltu s5, t0, 3b
  fence
  barrier_wait 0
  bnez s1, park

  # outputs and records back to DRAM
  li s5, 0
4:
  li t0, CORE_BYTES
  mul t0, t0, s5
  li a0, FM_TCDM_BASE + ROWS_BYTES
  add a0, a0, t0
  li t0, ROWS_BYTES
  mul t0, t0, s5
  la a1, layernorm_output
  add a1, a1, t0
  li a2, ROWS_BYTES
  call dma_copy
  addi s5, s5, 1
  bltu s5, s2, 4b
  li a0, RECORDS
  la a1, layernorm_cycles
  slli a2, s2, 4
  call dma_copy
  li a0, 0
  j fm_exit

# The row at a2 into a3 in three passes over strips of VLMAX elements: the
# mean, then the centred row and its variance, then the multiply by the
# inverse square root of the variance plus epsilon. Leaves the cycles from the first load
# to the fence after the last store in t5.
layernorm_row:
  li t3, INVERSE_ROW
  li t0, NEGATIVE_ZERO
  vsetivli zero, 1, e32, m1, ta, ma
  vmv.s.x v24, t0
  vmv.s.x v25, t0
  csrr t5, mcycle

  # mean
  mv a0, a2
  li t4, ROW
1:
  vsetvli t0, t4, e32, m8, ta, ma
  vle32.v v8, (a0)
  vfredsum_vs 24, 8, 24
  sub t4, t4, t0
  slli t0, t0, 2
  add a0, a0, t0
  bnez t4, 1b
  vsetivli zero, 1, e32, m1, ta, ma
  vfmul_vx 24, 24, 28
  vmv.x.s t1, v24

  # centred row and the sum of its squares
  mv a0, a2
  mv a1, a3
  li t4, ROW
2:
  vsetvli t0, t4, e32, m8, ta, ma
  vle32.v v8, (a0)
  vfsub_vx 8, 8, 6
  vfmul_vv 16, 8, 8
  vse32.v v8, (a1)
  vfredsum_vs 25, 16, 25
  sub t4, t4, t0
  slli t0, t0, 2
  add a0, a0, t0
  add a1, a1, t0
  bnez t4, 2b
  vsetivli zero, 1, e32, m1, ta, ma
  vfmul_vx 25, 25, 28
  li t2, EPSILON
  vfadd_vx 25, 25, 7
  vmv.x.s t2, v25

  # normalized row
  mv a1, a3
  li t4, ROW
3:
  vsetvli t0, t4, e32, m8, ta, ma
  vle32.v v8, (a1)
  vfrsqrtmul_vx 8, 8, 7
  vse32.v v8, (a1)
  sub t4, t4, t0
  slli t0, t0, 2
  add a1, a1, t0
  bnez t4, 3b
  fence
  csrr t6, mcycle
  sub t5, t6, t5
  ret

  park_routine

  wait_event_routine

#include "top_dma.inc"

  .data
  .align 6
# Per core: a random row, a row of one value and a random row far from zero
  .globl layernorm_input
layernorm_input:
  .zero 4 * ROWS_BYTES
  .globl layernorm_output
layernorm_output:
  .zero 4 * ROWS_BYTES
  .globl layernorm_output_end
layernorm_output_end:
  .globl layernorm_cycles
layernorm_cycles:
  .zero 4 * 16
