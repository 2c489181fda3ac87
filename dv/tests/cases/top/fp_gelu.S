# GELU of the inputs that the harness writes, on hart 0
#include "fm_test.h"
#include "top_macros.inc"
#include "fp_macros.inc"

  .equ COUNT, 512
  .equ BYTES, 4 * COUNT
  .equ IN, FM_TCDM_BASE
  .equ OUT, IN + BYTES

  .text
  .globl main
main:
  cluster0_only
  li t0, FM_EBP_CORE_ID
  lw t1, 0(t0)
  bnez t1, park
  mv s11, ra

  la a0, gelu_input
  li a1, IN
  li a2, BYTES
  call dma_copy

  # LMUL 8 strips
  li a0, IN
  li a1, OUT
  li t4, COUNT
1:
  vsetvli t0, t4, e32, m8, ta, ma
  vle32.v v8, (a0)
  vfgelu_v 16, 8
  vse32.v v16, (a1)
  sub t4, t4, t0
  slli t0, t0, 2
  add a0, a0, t0
  add a1, a1, t0
  bnez t4, 1b

  fence
  li a0, OUT
  la a1, gelu_output
  li a2, BYTES
  call dma_copy
  mv ra, s11
  li a0, 0
  ret

  park_routine

#include "top_dma.inc"

  .data
  .align 6
  .globl gelu_input
gelu_input:
  .zero BYTES
  .globl gelu_output
gelu_output:
  .zero BYTES
  .globl gelu_output_end
gelu_output_end:
