# Every core reads cluster 0's shared memory while the host holds the AXI read
# channel and DMA reads from DRAM wait in the request network. With
# drain_mode set, the cores of cluster 0 also wait on a DRAM load each, so
# that its network interface serves the reads with its own word requests
# stuck.
#include "fm_test.h"
#include "top_macros.inc"

  .equ TABLE_OFFSET, 0x0800
  .equ TABLE_WORDS, 64
  .equ ROUNDS, 4
  .equ DMA_OFFSET, 0x4000
  .equ DMA_BYTES, 2048
  .equ DMA_PUSHES, 4

  .text
  .globl main
main:
  call mesh_identity
  call mesh_barrier_setup
  la t0, drain_mode
  lw s9, 0(t0)

  # cluster 0 fills the table, word i = i * 0x9e3779b1 ^ 0x00c0ffee
  bnez s3, 2f
  li t0, FM_TCDM_BASE + TABLE_OFFSET
  li t1, 0
  li t3, 0x9e3779b1
  li t4, 0x00c0ffee
1:
  mul t2, t1, t3
  xor t2, t2, t4
  sw t2, 0(t0)
  addi t0, t0, 4
  addi t1, t1, 1
  li t2, TABLE_WORDS
  bltu t1, t2, 1b
2:
  call mesh_host_barrier

  # The same pass twice. The first one, with the read channel open, puts the
  # code into the instruction cache. The host closes the channel after the
  # fourth host barrier, at the top of the second pass, and opens it again
  # once every cluster (every cluster but 0 in drain_mode) is back at the
  # next one.
  li s7, 2
1:
  call mesh_host_barrier
  call dma_start
  call dram_load
  mv s11, a0
  call read_table
  add s10, a0, s11
  call mesh_host_barrier
  call dma_finish
  addi s7, s7, -1
  bnez s7, 1b

  # our sum into the result, and the last core's sum of its DMA block
  la t0, drain_sums
  slli t1, s3, 2
  add t0, t0, t1
  sw s10, 0(t0)
  addi t0, s2, -1
  bne s1, t0, 2f
  slli t0, s0, 24
  li t1, FM_TCDM_BASE + DMA_OFFSET
  add t0, t0, t1
  li t2, DMA_BYTES / 4
  li a0, 0
1:
  lw t1, 0(t0)
  slli a1, a0, 3
  srli a0, a0, 29
  or a0, a0, a1
  add a0, a0, t1
  addi t0, t0, 4
  addi t2, t2, -1
  bnez t2, 1b
  la t0, drain_sums + 64
  slli t1, s0, 2
  add t0, t0, t1
  sw a0, 0(t0)
2:
  call mesh_host_barrier
  bnez s3, mesh_park
  li a0, 0
  j fm_exit

# In drain_mode (s9), a core of cluster 0 loads word s3 of the input.
# Returns it in a0, or zero. Uses t0 and t1.
dram_load:
  li a0, 0
  bnez s0, 1f
  beqz s9, 1f
  la t0, drain_input
  slli t1, s3, 2
  add t0, t0, t1
  lw a0, 0(t0)
1:
  ret

# Sums ROUNDS passes over the table, starting at our own hart's word. Returns
# the sum in a0. Uses t0 to t3.
read_table:
  li a0, 0
  li t3, ROUNDS * TABLE_WORDS
  mv t2, s3
1:
  andi t0, t2, TABLE_WORDS - 1
  slli t0, t0, 2
  li t1, FM_TCDM_BASE + TABLE_OFFSET
  add t0, t0, t1
  lw t1, 0(t0)
  slli a1, a0, 3
  srli a0, a0, 29
  or a0, a0, a1
  add a0, a0, t1
  addi t2, t2, 1
  addi t3, t3, -1
  bnez t3, 1b
  ret

# The last core of each cluster pushes DMA_PUSHES copies of DRAM_BYTES from
# its cluster's block of the input into its shared memory, without waiting.
# Uses t0, t1 and a0 to a3.
dma_start:
  addi t0, s2, -1
  bne s1, t0, 2f
  la a0, drain_input
  li t0, DMA_BYTES
  mul t0, t0, s0
  add a0, a0, t0
  slli t0, s0, 24
  li a1, FM_TCDM_BASE + DMA_OFFSET
  add a1, a1, t0
  li t0, FM_DMA_SRC
  sw a0, 0(t0)
  li t0, FM_DMA_DST
  sw a1, 0(t0)
  li t0, FM_DMA_LENGTH
  li t1, DMA_BYTES
  sw t1, 0(t0)
  dma_single_row
  li a2, DMA_PUSHES
  li t0, FM_DMA_PUSH
1:
  lw a3, 0(t0)
  bltz a3, 3f
  addi a2, a2, -1
  bnez a2, 1b
2:
  ret
3:
  fm_fail 30

# The last core waits until its cluster's DMA is idle and every descriptor
# is done. Uses t0, t1 and a0.
dma_finish:
  addi t0, s2, -1
  bne s1, t0, 3f
  li t0, FM_EBP_EVT_MASK
  li t1, FM_EVT_DMA
  sw t1, 0(t0)
1:
  li t0, FM_EBP_EVT_STATUS
  li t1, FM_EVT_DMA
  sw t1, 0(t0)
  li t0, FM_DMA_STATUS
  lw t1, 0(t0)
  beqz t1, 2f
  li t0, FM_EBP_EVT_WAIT
  lw t1, 0(t0)
  j 1b
2:
  li a0, 0
4:
  slli t0, a0, 2
  li t1, FM_DMA_DESC_STATUS(0)
  add t0, t0, t1
  lw t1, 0(t0)
  fm_check t1, FM_DMA_DONE, 31
  addi a0, a0, 1
  li t0, 8
  bltu a0, t0, 4b
3:
  ret

#include "mesh_common.inc"

  .data
  .align 6
  .globl drain_mode
drain_mode:
  .word 0
  .align 6
  .globl drain_input
drain_input:
  .zero 2048 * 4
  .globl drain_input_end
drain_input_end:
  .globl drain_result
drain_result:
drain_sums:
  .zero 4 * 20
  .globl drain_result_end
drain_result_end:
