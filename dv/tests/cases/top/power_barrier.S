# Every core of cluster 0 sleeps at a barrier that the last core joins on a doorbell
#include "fm_test.h"
#include "top_macros.inc"

  .equ TILE_WORDS, 64
  .equ TILE_BASE, FM_TCDM_BASE + 0x2000
  .equ ACTIVITY_BASE, FM_EBP_BASE + 0x100
  .equ ACTIVITY_UNITS, 11
  .equ WINDOW_CYCLES, 512

  .text
  .globl main
main:
  cluster0_cores
  addi s3, s2, -1

  # tile key, own tile and neighbour's tile
  la t0, power_key
  lw t1, 0(t0)
  addi t2, s1, 1
  mul s6, t1, t2
  li t3, TILE_BASE
  slli t0, s1, 8
  add s4, t3, t0
  addi t1, s1, 1
  remu t1, t1, s2
  slli t0, t1, 8
  add s5, t3, t0
  slli s7, s1, 2

  # core 0 sets up both barriers before the others start
  barrier_setup 2

  la a0, tile_pattern
  mv a1, s4
  li t4, TILE_WORDS
  tile_write
  fence
  beq s1, s3, last_core

  # early cores arrive and sleep
  la t0, power_arrived
  add t0, t0, s7
  li t1, 1
  sw t1, 0(t0)
  barrier_wait 0
  j released

last_core:
  li t1, FM_EVT_DOORBELL
  li t0, FM_EBP_EVT_MASK
  sw t1, 0(t0)
  li t0, FM_EBP_EVT_WAIT
  lw t1, 0(t0)
  li t0, FM_EBP_DOORBELL
  lw t1, 0(t0)
  sw t1, 0(t0)
  la t0, power_doorbell
  sw t1, 0(t0)
  li t0, FM_EBP_EVT_STATUS
  li t1, FM_EVT_DOORBELL
  sw t1, 0(t0)

  # activity counters around a window in which only this core runs
  la a2, power_activity
  call read_activity
  csrr t0, mcycle
  li t1, WINDOW_CYCLES
4:
  csrr t2, mcycle
  sub t2, t2, t0
  bltu t2, t1, 4b
  call read_activity

  barrier_wait 0

released:
  la t0, power_released
  add t0, t0, s7
  li t1, 1
  sw t1, 0(t0)

  # neighbour's tile, hashed as h = 31 h + word
  li t0, 0
  mv a1, s5
  li t4, TILE_WORDS
  li t2, 31
5:
  lw t1, 0(a1)
  mul t0, t0, t2
  add t0, t0, t1
  addi a1, a1, 4
  addi t4, t4, -1
  bnez t4, 5b
  la t1, power_sums
  add t1, t1, s7
  sw t0, 0(t1)

  fence
  barrier_wait 1
  bnez s1, park
  li a0, 0
  j fm_exit

  park_routine

  wait_event_routine

# Copies every ACTIVITY counter to a2 and advances a2. Uses t0 to t2.
read_activity:
  li t0, ACTIVITY_BASE
  li t2, ACTIVITY_UNITS
1:
  lw t1, 0(t0)
  sw t1, 0(a2)
  addi t0, t0, 4
  addi a2, a2, 4
  addi t2, t2, -1
  bnez t2, 1b
  ret

  .data
  .align 6
  .globl tile_pattern
tile_pattern:
  .set index, 0
  .rept TILE_WORDS
  .word (index * 0x9E3779B1 + 0x2468ACE1) & 0xFFFFFFFF
  .set index, index + 1
  .endr

  .align 6
  .globl power_key
power_key:
  .word 0
  .globl power_doorbell
power_doorbell:
  .word 0
  .align 6
  .globl power_arrived
power_arrived:
  .zero 16
  .globl power_released
power_released:
  .zero 16
  .globl power_sums
power_sums:
  .zero 16
  .align 6
  .globl power_activity
power_activity:
  .zero 2 * 4 * ACTIVITY_UNITS
