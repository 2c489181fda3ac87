# The last core of cluster 0 arrives at a barrier a set delay after it starts a DMA
#include "fm_test.h"
#include "top_macros.inc"

  .equ BLOCK_WORDS, 64
  .equ SOURCE_BASE, FM_TCDM_BASE + 0x3000
  .equ TARGET_BASE, FM_TCDM_BASE + 0x4000
  .equ RECORD_BYTES, 16
  .equ GO, 0x80

  .text
  .globl main
main:
  cluster0_cores
  addi s3, s2, -1
  slli s7, s1, 2

  barrier_setup
  beq s1, s3, last_core

  # the other cores sleep at the barrier and count their releases
  li s9, 0
3:
  barrier_wait 0
  addi s9, s9, 1
  la t0, sync_released
  add t0, t0, s7
  sw s9, 0(t0)
  j 3b

last_core:
  la a0, block_pattern
  li a1, SOURCE_BASE
  li t4, BLOCK_WORDS
4:
  lw t1, 0(a0)
  sw t1, 0(a1)
  addi a0, a0, 4
  addi a1, a1, 4
  addi t4, t4, -1
  bnez t4, 4b

  # one staged descriptor, pushed again on every run
  li t0, FM_DMA_SRC
  li t1, SOURCE_BASE
  sw t1, 0(t0)
  li t0, FM_DMA_DST
  li t1, TARGET_BASE
  sw t1, 0(t0)
  li t0, FM_DMA_LENGTH
  li t1, BLOCK_WORDS * 4
  sw t1, 0(t0)
  dma_single_row
  la s4, sync_records
  li s9, 0

run_loop:
  li a1, TARGET_BASE
  li t4, BLOCK_WORDS
5:
  sw zero, 0(a1)
  addi a1, a1, 4
  addi t4, t4, -1
  bnez t4, 5b
  fence
  addi s9, s9, 1
  la t0, sync_waits
  sw s9, 0(t0)

  # The doorbell value carries the delay: bits 1:0 pick the nops, bits 6:2 the loop count
  li t0, FM_EBP_EVT_MASK
  li t1, FM_EVT_DOORBELL
  sw t1, 0(t0)
  li t0, FM_EBP_EVT_WAIT
  lw t1, 0(t0)
  csrr s10, mcycle
  li t0, FM_EBP_DOORBELL
  lw s8, 0(t0)
  sw s8, 0(t0)
  li t0, FM_EBP_EVT_STATUS
  li t1, FM_EVT_DOORBELL
  sw t1, 0(t0)
  andi t0, s8, GO
  beqz t0, finish
  andi t2, s8, 3
  slli t2, t2, 2
  srli t3, s8, 2
  andi t3, t3, 31
  la t4, sled_end
  sub t4, t4, t2
  li t0, FM_EVT_BARRIER(0)
  li t1, FM_EBP_EVT_MASK
  sw t0, 0(t1)

  li t0, FM_DMA_PUSH
  lw s5, 0(t0)
  csrr s11, mcycle
  li t0, FM_EBP_EVT_STATUS
  li t1, FM_EBP_BAR_ARRIVE(0)
  jr t4
  .option push
  .option norvc
  nop
  nop
  nop
sled_end:
  beqz t3, 7f
6:
  addi t3, t3, -1
  bnez t3, 6b
7:
  csrr a4, mcycle
  lw a5, 0(t0)
  sw zero, 0(t1)
  lw a6, 0(t0)
  .option pop

  # the release is already there, then the completion
  li t0, FM_EBP_EVT_WAIT
  lw t1, 0(t0)
  li t0, FM_EBP_EVT_STATUS
  li t1, FM_EVT_BARRIER(0)
  sw t1, 0(t0)
  li t1, FM_EVT_DMA
  li t0, FM_EBP_EVT_MASK
  sw t1, 0(t0)
  li t0, FM_EBP_EVT_WAIT
  lw t1, 0(t0)
  li t0, FM_EBP_EVT_STATUS
  li t1, FM_EVT_DMA
  sw t1, 0(t0)
  slli t0, s5, 2
  li t1, FM_DMA_DESC_STATUS(0)
  add t1, t1, t0
  lw a7, 0(t1)

  li t0, 0
  li a1, TARGET_BASE
  li t4, BLOCK_WORDS
  li t2, 31
8:
  lw t1, 0(a1)
  mul t0, t0, t2
  add t0, t0, t1
  addi a1, a1, 4
  addi t4, t4, -1
  bnez t4, 8b

  # push to arrival and wake to arrival, both statuses and the descriptor, the hash
  sub t1, a4, s11
  sub t2, a4, s10
  slli t2, t2, 16
  or t1, t1, t2
  sw t1, 0(s4)
  slli t1, a6, 12
  or t1, t1, a5
  slli t2, a7, 24
  or t1, t1, t2
  li t2, 0x80000000
  or t1, t1, t2
  sw t1, 4(s4)
  sw t0, 8(s4)
  addi s4, s4, RECORD_BYTES
  j run_loop

finish:
  li a0, 0
  j fm_exit

  park_routine

  wait_event_routine

  .data
  .align 6
  .globl block_pattern
block_pattern:
  .set index, 0
  .rept BLOCK_WORDS
  .word (index * 0x61C88647 + 0x0F1E2D3C) & 0xFFFFFFFF
  .set index, index + 1
  .endr

  .align 6
  .globl sync_waits
sync_waits:
  .word 0
  .align 4
  .globl sync_released
sync_released:
  .zero 16
  .align 6
  .globl sync_records
sync_records:
  .zero 160 * RECORD_BYTES
