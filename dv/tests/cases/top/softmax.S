# Softmax of two 256-element Q7.8 rows, end to end on cluster 0
#include "fm_test.h"
#include "top_macros.inc"

  .equ ROWS, 2
  .equ ROW_BYTES, 512
  .equ ROW_IN, FM_TCDM_BASE
  .equ ROW_OUT, FM_TCDM_BASE + 0x400

  .text
  .globl main
main:
  mv s11, ra

  # rows to shared memory
  la a0, softmax_input
  li a1, ROW_IN
  li a2, ROWS * ROW_BYTES
  call dma_copy

  # The first row runs with cold caches. The second runs the same code warm,
  # as every later row of a real layer would.
  li s1, ROW_IN
  li s2, ROW_OUT
  la s3, softmax_cycles
  li s4, ROWS
1:
  mv a0, s1
  mv a1, s2
  mv a2, s3
  csrr t0, vlenb
  li t1, 32
  bne t0, t1, 2f
  call softmax_row
  j 3f
2:
  call softmax_strips
3:
  addi s1, s1, ROW_BYTES
  addi s2, s2, ROW_BYTES
  addi s3, s3, 8
  addi s4, s4, -1
  bnez s4, 1b

  # result back to DRAM
  li a0, ROW_OUT
  la a1, softmax_output
  li a2, ROWS * ROW_BYTES
  call dma_copy

  # tell the host
  li t0, FM_EBP_HOST_IRQ
  li t1, 1
  sw t1, 0(t0)

  mv ra, s11
  li a0, 0
  ret

# The whole row in two register groups (VLEN 256). mcycle is read before the
# first load and after the fence that follows the last store.
softmax_row:
  vsetivli zero, 1, e32, m1, ta, ma
  vmv.s.x v26, zero
  li t0, 128
  vsetvli zero, t0, e16, m8, ta, ma
  addi a3, a0, 256
  addi a4, a1, 256

  csrr t5, mcycle
  vle16.v v8, (a0)
  vle16.v v16, (a3)
  vredmax.vs v24, v8, v8
  vredmax.vs v24, v16, v24
  vmv.x.s t1, v24
  vexp_vx 8, 8, 6
  vexp_vx 16, 16, 6
  vwredsumu.vs v26, v8, v26
  vwredsumu.vs v26, v16, v26
  vsetivli zero, 1, e32, m1, ta, ma
  vmv.x.s t2, v26
  vsetvli zero, t0, e16, m8, ta, ma
  vrecmul_vx 8, 8, 7
  vrecmul_vx 16, 16, 7
  vse16.v v8, (a1)
  vse16.v v16, (a4)
  fence
  csrr t6, mcycle

  sw t5, 0(a2)
  sw t6, 4(a2)
  ret

# Three passes over strips of VLMAX elements, for builds whose register file
# cannot hold the row
softmax_strips:
  li t1, -32768
  vsetivli zero, 1, e16, m1, ta, ma
  vmv.s.x v24, t1
  vsetivli zero, 1, e32, m1, ta, ma
  vmv.s.x v26, zero

  csrr t5, mcycle
  mv a3, a0
  li t4, 256
3:
  vsetvli t0, t4, e16, m8, ta, ma
  vle16.v v8, (a3)
  vredmax.vs v24, v8, v24
  sub t4, t4, t0
  slli t0, t0, 1
  add a3, a3, t0
  bnez t4, 3b
  vmv.x.s t1, v24

  mv a3, a0
  mv a4, a1
  li t4, 256
4:
  vsetvli t0, t4, e16, m8, ta, ma
  vle16.v v8, (a3)
  vexp_vx 8, 8, 6
  vwredsumu.vs v26, v8, v26
  vse16.v v8, (a4)
  sub t4, t4, t0
  slli t0, t0, 1
  add a3, a3, t0
  add a4, a4, t0
  bnez t4, 4b
  vsetivli zero, 1, e32, m1, ta, ma
  vmv.x.s t2, v26

  mv a4, a1
  li t4, 256
5:
  vsetvli t0, t4, e16, m8, ta, ma
  vle16.v v8, (a4)
  vrecmul_vx 8, 8, 7
  vse16.v v8, (a4)
  sub t4, t4, t0
  slli t0, t0, 1
  add a4, a4, t0
  bnez t4, 5b
  fence
  csrr t6, mcycle

  sw t5, 0(a2)
  sw t6, 4(a2)
  ret

#include "top_dma.inc"

  .data
  .align 6
  .globl softmax_input
softmax_input:
  .zero ROWS * ROW_BYTES
  .globl softmax_output
softmax_output:
  .zero ROWS * ROW_BYTES
  .globl softmax_output_end
softmax_output_end:
  .globl softmax_cycles
softmax_cycles:
  .zero 8 * ROWS
