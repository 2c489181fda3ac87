# A posted DRAM store, a vector tile store and FENCE before a barrier arrival
#include "fm_test.h"
#include "top_macros.inc"

  .equ TILE_WORDS, 64
  .equ TILE_BASE, FM_TCDM_BASE + 0x2000
  .equ ROUNDS, 8
  .equ VALUE_STEP, 0x01000193

  .text
  .globl main
main:
  cluster0_only
  li t0, FM_EBP_CORE_ID
  lw s1, 0(t0)
  li t0, 2
  bgeu s1, t0, park

  # core 0 sets up both barriers for cores 0 and 1, then lets core 1 go
  bnez s1, follower
  li t1, 3
  li t0, FM_EBP_BAR_MASK(0)
  sw t1, 0(t0)
  li t0, FM_EBP_BAR_MASK(1)
  sw t1, 0(t0)
  li t1, 2
  li t0, FM_EBP_SW_EVENT
  sw t1, 0(t0)
  j rounds
follower:
  li a0, FM_EVT_SOFTWARE
  call wait_event

rounds:
  li s2, 0
  li s3, 0
  li t4, TILE_WORDS
  vsetvli s4, t4, e32, m8, ta, ma

round:
  li t0, VALUE_STEP
  mul s5, s2, t0
  addi s5, s5, 1
  bnez s1, check

  # The DRAM store is posted, so the sequencer holds the vector store until
  # it is acknowledged. FENCE must then still wait for the vector store.
  la t0, posted_word
  sw s5, 0(t0)
  vmv.v.x v8, s5
  li a1, TILE_BASE
  vse32.v v8, (a1)
  fence
  barrier_wait 0
  j next

  # Core 1 reads the tile as soon as the barrier releases, from the word
  # that the vector store writes last, then the DRAM word
check:
  barrier_wait 0
  slli a1, s4, 2
  li t0, TILE_BASE - 4
  add a1, a1, t0
  mv t4, s4
1:
  lw t1, 0(a1)
  beq t1, s5, 2f
  addi s3, s3, 1
2:
  addi a1, a1, -4
  addi t4, t4, -1
  bnez t4, 1b
  la t0, posted_word
  lw t1, 0(t0)
  beq t1, s5, next
  addi s3, s3, 1

  # core 0 overwrites the tile only after core 1 has checked it
next:
  barrier_wait 1
  addi s2, s2, 1
  li t0, ROUNDS
  bltu s2, t0, round

  bnez s1, report
  li a0, FM_EVT_BARRIER(0)
  li t0, FM_EBP_BAR_ARRIVE(0)
  sw zero, 0(t0)
  call wait_event
  la t0, fence_result
  lw a0, 0(t0)
  j fm_exit

report:
  la t0, fence_result
  sw s3, 0(t0)
  fence
  barrier_wait 0

  park_routine

  wait_event_routine

  .data
  .align 6
posted_word:
  .word 0
  .align 4
  .globl fence_result
fence_result:
  .word 0xFFFFFFFF
  .globl fence_result_end
fence_result_end:
