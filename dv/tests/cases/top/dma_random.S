# Core 0 of cluster 0 runs a table of DMA descriptors that the harness writes,
# pushing each group of independent descriptors back to back
#include "fm_test.h"
#include "top_macros.inc"

  .equ ENTRY_WORDS, 10
  .equ STAGED_WORDS, 9
  .equ MAX_ENTRIES, 48
  .equ REGION_BYTES, 4096
  .equ DESC_STATUS_OFFSET, FM_DMA_DESC_STATUS(0) - FM_DMA_BASE
  .equ TABLE_BYTES, 4 + MAX_ENTRIES * ENTRY_WORDS * 4
  .equ TABLE_COPY, FM_TCDM_BASE + 0x4000
  .equ ID_LIST, FM_TCDM_BASE + 0x5000

  .text
  .globl main
main:
  li t0, FM_EBP_EVT_MASK
  li t1, FM_EVT_DMA
  sw t1, 0(t0)

  # The table is read from shared memory, where a load takes a few cycles
  # instead of a DRAM round trip
  la a0, dma_table
  li a1, TABLE_COPY
  li a2, TABLE_BYTES
  call dma_copy

  li s0, TABLE_COPY
  lw s1, 0(s0)
  addi s0, s0, 4
  li s2, ID_LIST
  mv s4, s2
  li s3, FM_DMA_BASE
  la s6, dma_statuses

next_descriptor:
  beqz s1, done
  lw t1, STAGED_WORDS * 4(s0)
  beqz t1, 1f
  call wait_group
1:

  # the table words follow the register order from SRC to COUNT2
  mv t3, s0
  mv t4, s3
  li t5, STAGED_WORDS
2:
  lw t1, 0(t3)
  sw t1, 0(t4)
  addi t3, t3, 4
  addi t4, t4, 4
  addi t5, t5, -1
  bnez t5, 2b

  li t0, FM_DMA_PUSH
  lw t2, 0(t0)
  bltz t2, queue_full
  sw t2, 0(s2)
  addi s2, s2, 4
  addi s0, s0, ENTRY_WORDS * 4
  addi s1, s1, -1
  j next_descriptor

done:
  call wait_group
  fence
  li a0, 0
  j fm_exit

queue_full:
  li a0, 2
  j fm_exit

# Waits until no descriptor whose ID lies from s4 up to s2 is pending, then
# writes their statuses to the same places in dma_statuses. The event bit is
# cleared before the status reads, so a completion after them still ends the
# wait. Uses t0 to t3.
wait_group:
1:
  li t0, FM_EBP_EVT_STATUS
  li t1, FM_EVT_DMA
  sw t1, 0(t0)
  mv t3, s4
2:
  beq t3, s2, 3f
  lw t2, 0(t3)
  slli t2, t2, 2
  add t2, t2, s3
  lw t1, DESC_STATUS_OFFSET(t2)
  addi t3, t3, 4
  bnez t1, 2b
  li t0, FM_EBP_EVT_WAIT
  lw t1, 0(t0)
  j 1b
3:
  mv t3, s4
4:
  beq t3, s2, 5f
  lw t2, 0(t3)
  slli t2, t2, 2
  add t2, t2, s3
  lw t1, DESC_STATUS_OFFSET(t2)
  li t0, ID_LIST
  sub t0, t3, t0
  add t0, t0, s6
  sw t1, 0(t0)
  addi t3, t3, 4
  j 4b
5:
  mv s4, s2
  ret

#include "top_dma.inc"

  .data
  .align 6
  .globl dma_table
dma_table:
  .zero TABLE_BYTES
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
