# Every core of cluster 0 asleep at a barrier, released by the last core on a doorbell
#include "fm_test.h"
#include "top_macros.inc"

# Arrival at barrier 0 with its event as the only wake-up, then the wait
.macro arrive_and_sleep
  li t1, FM_EVT_BARRIER(0)
  li t0, FM_EBP_EVT_MASK
  sw t1, 0(t0)
  li t0, FM_EBP_BAR_ARRIVE(0)
  sw zero, 0(t0)
  li t0, FM_EBP_EVT_WAIT
  lw t2, 0(t0)
.endm

  .text
  .globl main
main:
  cluster0_cores
  addi s3, s2, -1

  # core 0 sets up the barrier before it lets the others go
  bnez s1, follower
  barrier_open
  j ready
follower:
  li t1, FM_EVT_SOFTWARE
  li t0, FM_EBP_EVT_MASK
  sw t1, 0(t0)
  li t0, FM_EBP_EVT_WAIT
  lw zero, 0(t0)
  li t1, FM_EVT_SOFTWARE
  li t0, FM_EBP_EVT_STATUS
  sw t1, 0(t0)

  # the harness measures once every core has marked itself ready
ready:
  la t0, gating_ready
  slli t1, s1, 2
  add t0, t0, t1
  li t1, 1
  sw t1, 0(t0)
  fence
  beq s1, s3, last

  arrive_and_sleep
  j released

  # the last core sleeps on the doorbell, then arrives
last:
  li t1, FM_EVT_DOORBELL
  li t0, FM_EBP_EVT_MASK
  sw t1, 0(t0)
  li t0, FM_EBP_EVT_WAIT
  lw zero, 0(t0)
  li t0, FM_EBP_DOORBELL
  lw t1, 0(t0)
  sw t1, 0(t0)
  li t1, FM_EVT_DOORBELL
  li t0, FM_EBP_EVT_STATUS
  sw t1, 0(t0)
  arrive_and_sleep

released:
  la t0, gating_woken
  slli t1, s1, 2
  add t0, t0, t1
  sw t2, 0(t0)
  fence
  bnez s1, park

  # core 0 ends the test once every core has recorded its wake
  la t0, gating_woken
  mv t4, s2
1:
  lw t1, 0(t0)
  beqz t1, 1b
  addi t0, t0, 4
  addi t4, t4, -1
  bnez t4, 1b
  li a0, 0
  j fm_exit

  park_routine

  .data
  .align 6
  .globl gating_ready
gating_ready:
  .zero 4 * 4
  .globl gating_woken
gating_woken:
  .zero 4 * 4
