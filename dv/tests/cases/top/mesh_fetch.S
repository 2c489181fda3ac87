# Instruction fetch from every cluster at once, from one routine in DRAM and
# a copy of it in L2
#include "fm_test.h"
#include "top_macros.inc"

  .equ L2_CODE, FM_L2_BASE + 0x8000
  .equ CALLS, 4

  .text
  .globl main
main:
  call mesh_identity
  call mesh_barrier_setup

  # hart 0 copies the routine to L2 before any cluster may run it there
  bnez s3, 1f
  la a0, fetch_routine
  li a1, L2_CODE
  la a2, fetch_routine_end
  sub a2, a2, a0
  call mesh_dma
  fm_check a0, FM_DMA_DONE, 1
1:
  call mesh_host_barrier

  # alternate between the two copies, with the hart ID as the seed
  mv s5, s3
  li s6, CALLS
  li s7, L2_CODE
2:
  mv a0, s5
  call fetch_routine
  mv s5, a0
  mv a0, s5
  jalr s7
  mv s5, a0
  addi s6, s6, -1
  bnez s6, 2b

  la t0, fetch_results
  slli t1, s3, 2
  add t0, t0, t1
  sw s5, 0(t0)
  call mesh_host_barrier
  bnez s3, mesh_park
  li a0, 0
  j fm_exit

  # Position independent, 768 bytes, so every call misses in several lines
  .option push
  .option norvc
  .align 5
fetch_routine:
  .rept 63
  addi a0, a0, 3
  slli a1, a0, 1
  xor a0, a0, a1
  .endr
  addi a0, a0, 3
  slli a1, a0, 1
  ret
  .align 5
fetch_routine_end:
  .option pop

#include "mesh_common.inc"

  .data
  .align 6
  .globl fetch_results
fetch_results:
  .zero 4 * 16
  .globl fetch_results_end
fetch_results_end:
