# DMA and scalar traffic on every core of cluster 0, over inputs the harness writes
#include "fm_test.h"
#include "top_macros.inc"

  .equ BLOCK_BYTES, 1024
  .equ BLOCKS, 8
  .equ CORE_BYTES, BLOCK_BYTES * BLOCKS
  .equ STAGE_BASE, FM_TCDM_BASE + 0x4000

  .text
  .globl main
main:
  cluster0_cores

  barrier_setup
  li s3, CORE_BYTES
  mul s3, s3, s1
  la s4, traffic_input
  add s4, s4, s3
  la s5, traffic_output
  add s5, s5, s3
  li t0, BLOCK_BYTES
  mul s6, s1, t0
  li t0, STAGE_BASE
  add s6, s6, t0
  la s7, traffic_sums
  slli t0, s1, 5
  add s7, s7, t0
  li s8, BLOCKS

1:
  mv a0, s4
  mv a1, s6
  li a2, BLOCK_BYTES
  call dma_copy

  # rotate-and-add over the staged block, written back in place
  mv a0, s6
  li t4, BLOCK_BYTES / 4
  li t5, 0
2:
  lw t1, 0(a0)
  slli t2, t5, 5
  srli t3, t5, 27
  or t5, t2, t3
  add t5, t5, t1
  xor t1, t1, t5
  sw t1, 0(a0)
  addi a0, a0, 4
  addi t4, t4, -1
  bnez t4, 2b
  sw t5, 0(s7)

  mv a0, s6
  mv a1, s5
  li a2, BLOCK_BYTES
  call dma_copy

  addi s4, s4, BLOCK_BYTES
  addi s5, s5, BLOCK_BYTES
  addi s7, s7, 4
  addi s8, s8, -1
  bnez s8, 1b

  fence
  barrier_wait 0
  bnez s1, park
  li a0, 0
  j fm_exit

  park_routine

  wait_event_routine

#include "top_dma.inc"

  .data
  .align 6
  .globl traffic_input
traffic_input:
  .zero 4 * CORE_BYTES
  .globl traffic_input_end
traffic_input_end:
  .globl traffic_result
traffic_result:
traffic_sums:
  .zero 4 * 32
traffic_output:
  .zero 4 * CORE_BYTES
  .globl traffic_result_end
traffic_result_end:
