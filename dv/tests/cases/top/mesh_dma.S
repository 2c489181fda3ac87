# DMA on every core of every cluster at once: shared memory to L2 and L2 to
# DRAM in 2D and 3D, and the next cluster's shared memory to L2
#include "fm_test.h"
#include "top_macros.inc"

  .equ HART_INPUT, 1024
  .equ TCDM_OFFSET, 0x4000
  .equ L2_OFFSET, 0x8000
  .equ HART_L2, 2048
  .equ HART_OUTPUT, 3072

  .text
  .globl main
main:
  call mesh_identity

  clear_doorbell_after_reset
  call mesh_barrier_setup

  # s5 our input, s6 our block in shared memory, s7 our L2 block, s8 our output
  la s5, dma_input
  li t0, HART_INPUT
  mul t0, t0, s3
  add s5, s5, t0
  slli t0, s0, 24
  li t1, FM_TCDM_BASE + TCDM_OFFSET
  add s6, t0, t1
  slli t0, s1, 10
  add s6, s6, t0
  li s7, FM_L2_BASE + L2_OFFSET
  li t0, HART_L2
  mul t0, t0, s3
  add s7, s7, t0
  la s8, dma_output
  li t0, HART_OUTPUT
  mul t0, t0, s3
  add s8, s8, t0

  # 1D: DRAM to shared memory
  mv a0, s5
  mv a1, s6
  li a2, HART_INPUT
  li a3, 1
  li a4, 0
  li a5, 0
  li a6, 1
  li a7, 0
  li s11, 0
  call dma_run
  call mesh_host_barrier

  # 2D: rows of 32 bytes at a 64-byte pitch, packed into L2
  mv a0, s6
  mv a1, s7
  li a2, 32
  li a3, 16
  li a4, 64
  li a5, 32
  li a6, 1
  li a7, 0
  li s11, 0
  call dma_run

  # 3D: that block out to DRAM, each 32-byte row as two 16-byte pieces 48
  # bytes apart, planes of one row 96 bytes apart in reverse order
  mv a0, s7
  addi a1, s8, 15 * 96
  li a2, 16
  li a3, 2
  li a4, 16
  li a5, 48
  li a6, 16
  li a7, 32
  li s11, -96
  call dma_run

  # 3D: 12-byte pieces from shared memory, packed into L2
  addi a0, s6, 4
  addi a1, s7, 512
  li a2, 12
  li a3, 4
  li a4, 128
  li a5, 12
  li a6, 8
  li a7, 76
  li s11, 48
  call dma_run

  # 2D: that block out to DRAM in 48-byte rows in reverse order
  addi a0, s7, 512
  addi a1, s8, 1536 + 7 * 64
  li a2, 48
  li a3, 8
  li a4, 48
  li a5, -64
  li a6, 1
  li a7, 0
  li s11, 0
  call dma_run

  # 2D: the same core's block in the next cluster's shared memory into L2,
  # then 1D out to DRAM
  addi t0, s0, 1
  remu t0, t0, s2
  sub t0, t0, s0
  slli t0, t0, 24
  add a0, s6, t0
  addi a1, s7, 1024
  li a2, 64
  li a3, 8
  li a4, 128
  li a5, 64
  li a6, 1
  li a7, 0
  li s11, 0
  call dma_run
  addi a0, s7, 1024
  li t0, 2048
  add a1, s8, t0
  li a2, 512
  li a3, 1
  li a4, 0
  li a5, 0
  li a6, 1
  li a7, 0
  li s11, 0
  call dma_run

  call mesh_host_barrier
  bnez s3, mesh_park
  li a0, 0
  j fm_exit

# Pushes one descriptor (a0 source, a1 destination, a2 length, a3 count1,
# a4 source stride1, a5 destination stride1, a6 count2, a7 source stride2,
# s11 destination stride2) and waits for it. Other cores of the cluster
# push theirs at the same time, so a DMA event alone does not mean that ours
# is done. Fails unless it completes with done. Uses t0 to t2.
dma_run:
  dma_addresses
  li t0, FM_DMA_COUNT1
  sw a3, 0(t0)
  li t0, FM_DMA_SRC_STRIDE1
  sw a4, 0(t0)
  li t0, FM_DMA_DST_STRIDE1
  sw a5, 0(t0)
  li t0, FM_DMA_COUNT2
  sw a6, 0(t0)
  li t0, FM_DMA_SRC_STRIDE2
  sw a7, 0(t0)
  li t0, FM_DMA_DST_STRIDE2
  sw s11, 0(t0)
  li t0, FM_EBP_EVT_MASK
  li t1, FM_EVT_DMA
  sw t1, 0(t0)
  li t0, FM_DMA_PUSH
  lw t2, 0(t0)
  bltz t2, 3f
  slli t2, t2, 2
  li t0, FM_DMA_DESC_STATUS(0)
  add t2, t2, t0
1:
  li t0, FM_EBP_EVT_STATUS
  li t1, FM_EVT_DMA
  sw t1, 0(t0)
  lw t1, 0(t2)
  bnez t1, 2f
  li t0, FM_EBP_EVT_WAIT
  lw t1, 0(t0)
  j 1b
2:
  fm_check t1, FM_DMA_DONE, 40
  ret
3:
  fm_fail 41

#include "mesh_common.inc"

  .data
  .align 6
  .globl dma_input
dma_input:
  .zero 1024 * 16
  .globl dma_input_end
dma_input_end:
  .globl dma_result
dma_result:
dma_output:
  .zero 3072 * 16
  .globl dma_result_end
dma_result_end:
