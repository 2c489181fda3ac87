# Core 0 of cluster 0 runs a table of DMA descriptors that the harness writes
#include "fm_test.h"
#include "top_macros.inc"

  .equ ENTRY_WORDS, 10
  .equ STAGED_WORDS, 9
  .equ MAX_ENTRIES, 96
  .equ REGION_BYTES, 8192

  .text
  .globl main
main:
  la s0, dma_table
  lw s1, 0(s0)
  addi s0, s0, 4
  la s2, dma_statuses
  li s3, FM_DMA_BASE
  li t0, FM_EBP_EVT_MASK
  li t1, FM_EVT_DMA
  sw t1, 0(t0)

next_descriptor:
  beqz s1, done

  # the table words follow the register order from SRC to COUNT2
  mv t3, s0
  mv t4, s3
  li t5, STAGED_WORDS
1:
  lw t1, 0(t3)
  sw t1, 0(t4)
  addi t3, t3, 4
  addi t4, t4, 4
  addi t5, t5, -1
  bnez t5, 1b

  li t0, FM_DMA_PUSH
  lw t2, 0(t0)
  bltz t2, queue_full
  slli t2, t2, 2
  li t0, FM_DMA_DESC_STATUS(0)
  add t2, t2, t0

  # The event bit is cleared before each status read, so a completion
  # between the read and the wait load still ends the wait
2:
  li t0, FM_EBP_EVT_STATUS
  li t1, FM_EVT_DMA
  sw t1, 0(t0)
  lw t1, 0(t2)
  bnez t1, 3f
  li t0, FM_EBP_EVT_WAIT
  lw t1, 0(t0)
  j 2b
3:
  sw t1, 0(s2)
  addi s2, s2, 4
  addi s0, s0, ENTRY_WORDS * 4
  addi s1, s1, -1
  j next_descriptor

done:
  fence
  li a0, 0
  j fm_exit

queue_full:
  li a0, 2
  j fm_exit

  .data
  .align 6
  .globl dma_table
dma_table:
  .zero 4 + MAX_ENTRIES * ENTRY_WORDS * 4
  .align 6
  .globl dma_statuses
dma_statuses:
  .zero MAX_ENTRIES * 4
  .globl dma_statuses_end
dma_statuses_end:

  .align 12
  .globl dma_source
dma_source:
  .zero REGION_BYTES
  .globl dma_source_end
dma_source_end:
  .globl dma_target
dma_target:
  .zero REGION_BYTES
  .globl dma_target_end
dma_target_end:
  .globl dma_dump
dma_dump:
  .zero REGION_BYTES
  .globl dma_dump_end
dma_dump_end:
