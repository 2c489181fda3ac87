# Softmax of 256-element Q7.8 rows on cluster 0, first on core 0 alone, then
# on every core at once
#include "fm_test.h"
#include "top_macros.inc"

  .equ ROW_BYTES, 512
  .equ PAIR_BYTES, 2 * ROW_BYTES
  # Pairs of rows are 32 bytes apart in shared memory, so that cores that
  # stream their rows in step start eight banks apart
  .equ PAIR_PITCH, PAIR_BYTES + 32
  .equ MAX_PAIRS, 1 + 4
  .equ ROW_IN, FM_TCDM_BASE
  .equ ROW_OUT, ROW_IN + MAX_PAIRS * PAIR_PITCH
  .equ RECORDS, ROW_OUT + MAX_PAIRS * PAIR_PITCH

  .text
  .globl main
main:
  cluster0_cores
  mv s11, ra
  li t0, 1
  sll t0, t0, s2
  addi t0, t0, -1
  li t1, FM_EBP_BAR_MASK(0)
  bnez s1, wait_rows

  # Pair 0 is core 0's alone, pair 1 + c is core c's
  sw t0, 0(t1)
  li s3, 0
1:
  slli t0, s3, 10
  la a0, softmax_input
  add a0, a0, t0
  li t0, PAIR_PITCH
  mul t0, t0, s3
  li a1, ROW_IN
  add a1, a1, t0
  li a2, PAIR_BYTES
  call dma_copy
  addi s3, s3, 1
  addi t0, s2, 1
  bltu s3, t0, 1b

  # The others wait for their rows, then for core 0 at the barrier
  li t0, 1
  sll t0, t0, s2
  addi t0, t0, -2
  li t1, FM_EBP_SW_EVENT
  sw t0, 0(t1)
  li a0, 0
  call run_pair
  j together

wait_rows:
  li a0, FM_EVT_SOFTWARE
  call wait_event

together:
  barrier_wait 0
  addi a0, s1, 1
  call run_pair
  fence
  barrier_wait 0
  bnez s1, park

  # rows and cycle records back to DRAM
  li s3, 0
1:
  li t0, PAIR_PITCH
  mul t0, t0, s3
  li a0, ROW_OUT
  add a0, a0, t0
  slli t0, s3, 10
  la a1, softmax_output
  add a1, a1, t0
  li a2, PAIR_BYTES
  call dma_copy
  addi s3, s3, 1
  addi t0, s2, 1
  bltu s3, t0, 1b
  # only the records of the pairs that ran, one per core and core 0's own
  li a0, RECORDS
  la a1, softmax_cycles
  addi a2, s2, 1
  slli a2, a2, 4
  call dma_copy

  # tell the host
  li t0, FM_EBP_HOST_IRQ
  li t1, 1
  sw t1, 0(t0)

  mv ra, s11
  li a0, 0
  ret

# Both rows of pair a0, the first one cold and the second warm. The records
# of a row (mcycle before its first load and after the fence behind its last
# store) go to shared memory and reach DRAM only after every row is done,
# because a fence waits for posted stores.
run_pair:
  li t0, PAIR_PITCH
  mul t0, t0, a0
  li t1, ROW_IN
  add a1, t1, t0
  li t1, ROW_OUT
  add a2, t1, t0
  slli t0, a0, 4
  li a3, RECORDS
  add a3, a3, t0
  li a4, 2
  csrr t0, vlenb
  li t1, 32
  bne t0, t1, softmax_strips

# VLEN 256: the whole row in two register groups. The loop fits the four
# lines of the L0, so the second row fetches nothing.
softmax_rows:
  vsetivli zero, 1, e32, m1, ta, ma
  vmv.s.x v27, zero
  li t0, 128
  vsetvli zero, t0, e16, m8, ta, ma
  .balign 32
1:
  addi a5, a1, 256
  addi a6, a2, 256
  csrr t5, mcycle
  vle16.v v8, (a1)
  vle16.v v16, (a5)
  vredmax.vs v24, v8, v8
  vredmax.vs v24, v16, v24
  vmv.x.s t1, v24
  vexp_vx 8, 8, 6
  vexp_vx 16, 16, 6
  vwredsumu.vs v26, v8, v27
  vwredsumu.vs v26, v16, v26
  vsetivli zero, 1, e32, m1, ta, ma
  vmv.x.s t2, v26
  vsetvli zero, t0, e16, m8, ta, ma
  vrecmul_vx 8, 8, 7
  vrecmul_vx 16, 16, 7
  vse16.v v8, (a2)
  vse16.v v16, (a6)
  fence
  csrr t6, mcycle
  sw t5, 0(a3)
  sw t6, 4(a3)
  addi a3, a3, 8
  addi a1, a1, ROW_BYTES
  addi a2, a2, ROW_BYTES
  addi a4, a4, -1
  bnez a4, 1b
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
  mv a5, a1
  li t4, 256
3:
  vsetvli t0, t4, e16, m8, ta, ma
  vle16.v v8, (a5)
  vredmax.vs v24, v8, v24
  sub t4, t4, t0
  slli t0, t0, 1
  add a5, a5, t0
  bnez t4, 3b
  vmv.x.s t1, v24

  mv a5, a1
  mv a6, a2
  li t4, 256
4:
  vsetvli t0, t4, e16, m8, ta, ma
  vle16.v v8, (a5)
  vexp_vx 8, 8, 6
  vwredsumu.vs v26, v8, v26
  vse16.v v8, (a6)
  sub t4, t4, t0
  slli t0, t0, 1
  add a5, a5, t0
  add a6, a6, t0
  bnez t4, 4b
  vsetivli zero, 1, e32, m1, ta, ma
  vmv.x.s t2, v26

  mv a6, a2
  li t4, 256
5:
  vsetvli t0, t4, e16, m8, ta, ma
  vle16.v v8, (a6)
  vrecmul_vx 8, 8, 7
  vse16.v v8, (a6)
  sub t4, t4, t0
  slli t0, t0, 1
  add a6, a6, t0
  bnez t4, 5b
  fence
  csrr t6, mcycle

  sw t5, 0(a3)
  sw t6, 4(a3)
  addi a3, a3, 8
  addi a1, a1, ROW_BYTES
  addi a2, a2, ROW_BYTES
  addi a4, a4, -1
  bnez a4, softmax_strips
  ret

  park_routine

  wait_event_routine

#include "top_dma.inc"

  .data
  .align 6
  .globl softmax_input
softmax_input:
  .zero MAX_PAIRS * PAIR_BYTES
  .globl softmax_output
softmax_output:
  .zero MAX_PAIRS * PAIR_BYTES
  .globl softmax_output_end
softmax_output_end:
  .globl softmax_cycles
softmax_cycles:
  .zero 16 * MAX_PAIRS
