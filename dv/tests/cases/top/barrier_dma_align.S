# The last core of cluster 0 pushes a DRAM read, waits a delay that the
# doorbell carries and arrives at the barrier where the other cores sleep
#include "fm_test.h"
#include "top_macros.inc"

  .equ BLOCK_WORDS, 16
  .equ TARGET_BASE, FM_TCDM_BASE + 0x4000
  .equ RECORD_BYTES, 16
  .equ EXIT, 0x80
  .equ DELAY_MASK, 0x7F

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
1:
  barrier_wait 0
  addi s9, s9, 1
  la t0, align_released
  add t0, t0, s7
  sw s9, 0(t0)
  j 1b

last_core:
  li t0, FM_DMA_SRC
  la t1, align_block
  sw t1, 0(t0)
  li t0, FM_DMA_DST
  li t1, TARGET_BASE
  sw t1, 0(t0)
  li t0, FM_DMA_LENGTH
  li t1, BLOCK_WORDS * 4
  sw t1, 0(t0)
  dma_single_row
  la s4, align_records
  li s9, 0

run_loop:
  li a1, TARGET_BASE
  li t4, BLOCK_WORDS
2:
  sw zero, 0(a1)
  addi a1, a1, 4
  addi t4, t4, -1
  bnez t4, 2b
  fence
  addi s9, s9, 1
  la t0, align_waits
  sw s9, 0(t0)
  fence

  li t0, FM_EBP_EVT_MASK
  li t1, FM_EVT_DOORBELL
  sw t1, 0(t0)
  li t0, FM_EBP_EVT_WAIT
  lw t1, 0(t0)
  li t0, FM_EBP_DOORBELL
  lw s8, 0(t0)
  sw s8, 0(t0)
  li t0, FM_EBP_EVT_STATUS
  li t1, FM_EVT_DOORBELL
  sw t1, 0(t0)
  andi t0, s8, EXIT
  bnez t0, finish
  andi t3, s8, DELAY_MASK
  li t0, FM_EVT_BARRIER(0)
  li t1, FM_EBP_EVT_MASK
  sw t0, 0(t1)

  # push, delay, arrive
  li t0, FM_DMA_PUSH
  lw s5, 0(t0)
  li t1, FM_EBP_BAR_ARRIVE(0)
3:
  addi t3, t3, -1
  bnez t3, 3b
  sw zero, 0(t1)

  # the release, then the completion
  li t0, FM_EBP_EVT_WAIT
  lw a5, 0(t0)
  li t0, FM_EBP_EVT_STATUS
  li t1, FM_EVT_BARRIER(0)
  sw t1, 0(t0)
  li a7, 0
  bltz s5, 5f
  slli t2, s5, 2
  li t0, FM_DMA_DESC_STATUS(0)
  add t2, t2, t0
  li t1, FM_EVT_DMA
  li t0, FM_EBP_EVT_MASK
  sw t1, 0(t0)
4:
  li t0, FM_EBP_EVT_STATUS
  li t1, FM_EVT_DMA
  sw t1, 0(t0)
  lw a7, 0(t2)
  bnez a7, 5f
  li t0, FM_EBP_EVT_WAIT
  lw t1, 0(t0)
  j 4b
5:

  li t0, 0
  li a1, TARGET_BASE
  li t4, BLOCK_WORDS
  li t2, 31
6:
  lw t1, 0(a1)
  mul t0, t0, t2
  add t0, t0, t1
  addi a1, a1, 4
  addi t4, t4, -1
  bnez t4, 6b

  # the wait result, the push ID, the descriptor status and the hash
  sw a5, 0(s4)
  sw s5, 4(s4)
  sw a7, 8(s4)
  sw t0, 12(s4)
  fence
  addi s4, s4, RECORD_BYTES
  j run_loop

finish:
  li a0, 0
  j fm_exit

  park_routine

  wait_event_routine

  .data
  .align 6
  .globl align_block
align_block:
  .set index, 0
  .rept BLOCK_WORDS
  .word (index * 0x61C88647 + 0x2B3C4D5E) & 0xFFFFFFFF
  .set index, index + 1
  .endr

  .align 6
  .globl align_waits
align_waits:
  .word 0
  .align 4
  .globl align_released
align_released:
  .zero 16
  .align 6
  .globl align_records
align_records:
  .zero 64 * RECORD_BYTES
