# Barrier rules on cores 0 and 1 of cluster 0: every barrier, a double arrival,
# a non-participant's arrival and a mask write that clears arrivals
#include "fm_test.h"
#include "top_macros.inc"

  .equ BARRIERS, 8
  .equ BOTH, 3

# Sends the software event to the other core. Uses t0 and t1.
.macro signal_other
  xori t1, s1, 1
  li t0, 1
  sll t1, t0, t1
  li t0, FM_EBP_SW_EVENT
  sw t1, 0(t0)
.endm

.macro wait_other
  li a0, FM_EVT_SOFTWARE
  call wait_event
.endm

.macro arrive index
  li t0, FM_EBP_BAR_ARRIVE(\index)
  sw zero, 0(t0)
.endm

# Fails with the code unless the barrier's event bit is clear. Uses t0 and t6.
.macro expect_held index, code
  li t0, FM_EBP_EVT_STATUS
  lw t0, 0(t0)
  andi t0, t0, FM_EVT_BARRIER(\index)
  fm_check t0, 0, \code
.endm

  .text
  .globl main
main:
  cluster0_cores
  li t0, 2
  bgeu s1, t0, park

  # Core 0 sets every mask to both cores, except barrier 3 to core 1 alone
  bnez s1, 1f
  li t1, BOTH
  li t2, 0
2:
  slli t0, t2, 2
  li t3, FM_EBP_BAR_MASK(0)
  add t0, t0, t3
  sw t1, 0(t0)
  addi t2, t2, 1
  li t3, BARRIERS
  bltu t2, t3, 2b
  li t0, FM_EBP_BAR_MASK(3)
  li t1, 2
  sw t1, 0(t0)
  signal_other
  j 3f
1:
  wait_other
3:

  # Every barrier in turn, core 0 skipping barrier 3
  li s2, 0
4:
  li t0, 3
  bne s2, t0, 12f
  beqz s1, 13f
12:
  slli t0, s2, 2
  li t1, FM_EBP_BAR_ARRIVE(0)
  add t0, t0, t1
  sw zero, 0(t0)
  li a0, 1
  sll a0, a0, s2
  call wait_event
13:
  addi s2, s2, 1
  li t0, BARRIERS
  bltu s2, t0, 4b

  # Barrier 3 had core 1 alone, which released it by itself. Core 0 now
  # arrives there as a non-participant, which must leave core 1 unreleased.
  bnez s1, 5f
  arrive 3
  signal_other
  wait_other
  j 6f
5:
  wait_other
  expect_held 3, 10
  arrive 3
  li a0, FM_EVT_BARRIER(3)
  call wait_event
  signal_other
6:

  # Core 0 arrives at barrier 2 twice, which counts once
  bnez s1, 7f
  arrive 2
  arrive 2
  expect_held 2, 20
  signal_other
  li a0, FM_EVT_BARRIER(2)
  call wait_event
  j 8f
7:
  wait_other
  arrive 2
  li a0, FM_EVT_BARRIER(2)
  call wait_event
8:

  # Core 0 arrives at barrier 4 and rewrites its mask, which clears the
  # arrival, so core 1 alone does not release it
  bnez s1, 9f
  arrive 4
  li t0, FM_EBP_BAR_MASK(4)
  li t1, BOTH
  sw t1, 0(t0)
  signal_other
  wait_other
  arrive 4
  li a0, FM_EVT_BARRIER(4)
  call wait_event
  j 10f
9:
  wait_other
  arrive 4
  expect_held 4, 30
  signal_other
  li a0, FM_EVT_BARRIER(4)
  call wait_event
10:

  # Core 1 reports, then core 0 ends the test
  bnez s1, 11f
  wait_other
  la t0, barrier_result
  li t1, 1
  sw t1, 0(t0)
  li a0, 0
  j fm_exit
11:
  la t0, barrier_result
  sw s2, 4(t0)
  fence
  signal_other
  j park

  park_routine

  wait_event_routine

  .data
  .align 4
  .globl barrier_result
barrier_result:
  .word 0xFFFFFFFF, 0xFFFFFFFF
  .globl barrier_result_end
barrier_result_end:
