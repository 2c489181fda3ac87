# Softmax of 256-element FP32 and BF16 rows on every core of cluster 0 at once
#include "fm_test.h"
#include "top_macros.inc"
#include "fp_macros.inc"

  .equ ROW, 256
  .equ F32_BYTES, 4 * ROW
  .equ BF16_BYTES, 2 * ROW
  .equ INPUT_BYTES, F32_BYTES + BF16_BYTES
  # Per core in shared memory: inputs, outputs, then the BF16 row's exponentials
  .equ IN_F32, 0
  .equ IN_BF16, IN_F32 + F32_BYTES
  .equ OUT_F32, IN_BF16 + BF16_BYTES
  .equ OUT_BF16, OUT_F32 + F32_BYTES
  .equ EXP_BF16, OUT_BF16 + BF16_BYTES
  .equ CORE_BYTES, 0x1000
  .equ RECORDS, FM_TCDM_BASE + 4 * CORE_BYTES
  .equ NEGATIVE_INFINITY, 0xFF800000
  .equ NEGATIVE_ZERO, 0x80000000
  .equ BF16_HIGH, 0xFFFF0000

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
  li t0, INPUT_BYTES
  mul t0, t0, s5
  la a0, softmax_input
  add a0, a0, t0
  li t0, CORE_BYTES
  mul t0, t0, s5
  li a1, FM_TCDM_BASE
  add a1, a1, t0
  li a2, INPUT_BYTES
  call dma_copy
  addi s5, s5, 1
  bltu s5, s2, 1b
2:
  barrier_wait 0

  # each row twice, the first run cold and the second warm
  call row_f32
  sw t5, 0(s4)
  call row_f32
  sw t5, 4(s4)
  call row_bf16
  sw t5, 8(s4)
  call row_bf16
  sw t5, 12(s4)
  fence
  barrier_wait 0
  bnez s1, park

  # outputs and records back to DRAM
  li s5, 0
3:
  li t0, CORE_BYTES
  mul t0, t0, s5
  li a0, FM_TCDM_BASE + OUT_F32
  add a0, a0, t0
  li t0, INPUT_BYTES
  mul t0, t0, s5
  la a1, softmax_output
  add a1, a1, t0
  li a2, INPUT_BYTES
  call dma_copy
  addi s5, s5, 1
  bltu s5, s2, 3b
  li a0, RECORDS
  la a1, softmax_cycles
  slli a2, s2, 4
  call dma_copy
  li a0, 0
  j fm_exit

# The FP32 row of this core in three passes over strips of VLMAX elements:
# maximum, exponentials and their sum, then the scaling. Leaves the cycles
# from the first load to the fence after the last store in t5.
row_f32:
  li t0, NEGATIVE_INFINITY
  vsetivli zero, 1, e32, m1, ta, ma
  vmv.s.x v24, t0
  li t0, NEGATIVE_ZERO
  vmv.s.x v25, t0
  csrr t5, mcycle

  # maximum
  addi a0, s3, IN_F32
  li t4, ROW
1:
  vsetvli t0, t4, e32, m8, ta, ma
  vle32.v v8, (a0)
  vfredmax_vs 24, 8, 24
  sub t4, t4, t0
  slli t0, t0, 2
  add a0, a0, t0
  bnez t4, 1b
  vmv.x.s t1, v24

  # exponentials and their sum
  addi a0, s3, IN_F32
  li a1, OUT_F32
  add a1, a1, s3
  li t4, ROW
2:
  vsetvli t0, t4, e32, m8, ta, ma
  vle32.v v8, (a0)
  vfexp_vx 8, 8, 6
  vfredsum_vs 25, 8, 25
  vse32.v v8, (a1)
  sub t4, t4, t0
  slli t0, t0, 2
  add a0, a0, t0
  add a1, a1, t0
  bnez t4, 2b
  vmv.x.s t2, v25

  # scaling
  li a1, OUT_F32
  add a1, a1, s3
  li t4, ROW
3:
  vsetvli t0, t4, e32, m8, ta, ma
  vle32.v v8, (a1)
  vfrecmul_vx 8, 8, 7
  vse32.v v8, (a1)
  sub t4, t4, t0
  slli t0, t0, 2
  add a1, a1, t0
  bnez t4, 3b
  fence
  csrr t6, mcycle
  sub t5, t6, t5
  ret

# The BF16 row of this core. A word holds elements 2j (bits 15:0) and
# 2j + 1 (bits 31:16), so a shift left and a mask give both as FP32 values,
# and the probabilities, whose low halves are zero, go back with a shift
# right and an OR. Leaves the cycles in t5.
row_bf16:
  li t3, BF16_HIGH
  li t0, NEGATIVE_INFINITY
  vsetivli zero, 1, e32, m1, ta, ma
  vmv.s.x v24, t0
  li t0, NEGATIVE_ZERO
  vmv.s.x v25, t0
  csrr t5, mcycle

  # maximum
  addi a0, s3, IN_BF16
  li t4, ROW / 2
1:
  vsetvli t0, t4, e32, m4, ta, ma
  vle32.v v8, (a0)
  vsll.vi v12, v8, 16
  vand.vx v8, v8, t3
  vfredmax_vs 24, 12, 24
  vfredmax_vs 24, 8, 24
  sub t4, t4, t0
  slli t0, t0, 2
  add a0, a0, t0
  bnez t4, 1b
  vmv.x.s t1, v24

  # exponentials of the low and the high halves, and their sum
  addi a0, s3, IN_BF16
  li a1, EXP_BF16
  add a1, a1, s3
  li t4, ROW / 2
2:
  vsetvli t0, t4, e32, m4, ta, ma
  sub t4, t4, t0
  slli t0, t0, 2
  vle32.v v8, (a0)
  add a0, a0, t0
  vsll.vi v12, v8, 16
  vand.vx v8, v8, t3
  vfexp_vx 12, 12, 6
  vfexp_vx 8, 8, 6
  vfredsum_vs 25, 12, 25
  vfredsum_vs 25, 8, 25
  vse32.v v12, (a1)
  add a1, a1, t0
  vse32.v v8, (a1)
  add a1, a1, t0
  bnez t4, 2b
  vmv.x.s t2, v25

  # scaling and packing
  li a0, EXP_BF16
  add a0, a0, s3
  li a1, OUT_BF16
  add a1, a1, s3
  li t4, ROW / 2
3:
  vsetvli t0, t4, e32, m4, ta, ma
  sub t4, t4, t0
  slli t0, t0, 2
  vle32.v v12, (a0)
  add a0, a0, t0
  vle32.v v8, (a0)
  add a0, a0, t0
  vfrecmul_vx 12, 12, 7
  vfrecmul_vx 8, 8, 7
  vsrl.vi v12, v12, 16
  vor.vv v8, v8, v12
  vse32.v v8, (a1)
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
# Per core: the FP32 row, then the BF16 row
  .globl softmax_input
softmax_input:
  .zero 4 * INPUT_BYTES
  .globl softmax_output
softmax_output:
  .zero 4 * INPUT_BYTES
  .globl softmax_output_end
softmax_output_end:
  .globl softmax_cycles
softmax_cycles:
  .zero 4 * 16
