# Load-use distance and back-to-back load rate of core 0, measured with mcycle
#include "fm_test.h"

  .equ LONG_RUN, 64
  .equ SHORT_RUN, 32
  .equ CHAIN_OFFSET, 0x100
  .equ ROW_OFFSET, 0x200

  .option norvc

# Eight loads, or eight ALU instructions, per pass of a loop that fits in
# two L0 lines. Each loop runs twice and the second run is measured, so
# that its code is warm. The cycle count goes to the word at \result. Every
# body runs 64 and 32 passes, and the difference cancels the cost of
# entering and leaving the loop.
  .macro measure body, passes, result
  li s1, 2
1:
  li s0, \passes
  .balign 32
  csrr s2, mcycle
2:
  \body
  addi s0, s0, -1
  bnez s0, 2b
  csrr s3, mcycle
  addi s1, s1, -1
  bnez s1, 1b
  sub s3, s3, s2
  la t0, \result
  sw s3, 0(t0)
  .endm

  .macro chain
  .rept 4
  lw a2, 0(a0)
  lw a0, 0(a2)
  .endr
  .endm

  .macro chain_self
  .rept 8
  lw a0, 0(a0)
  .endr
  .endm

  .macro independent
  lw t0, 0(a1)
  lw t1, 4(a1)
  lw t2, 8(a1)
  lw t3, 12(a1)
  lw t4, 16(a1)
  lw t5, 20(a1)
  lw t6, 24(a1)
  lw a2, 28(a1)
  .endm

  .macro alu
  addi t0, zero, 1
  addi t1, zero, 1
  addi t2, zero, 1
  addi t3, zero, 1
  addi t4, zero, 1
  addi t5, zero, 1
  addi t6, zero, 1
  addi a2, zero, 1
  .endm

  .text
  .globl main
main:
  csrr t0, mhartid
  bnez t0, park

  # a word in shared memory that holds its own address, and a row of words
  li a0, FM_TCDM_BASE + CHAIN_OFFSET
  sw a0, 0(a0)
  li a1, FM_TCDM_BASE + ROW_OFFSET
  li t0, 0
  li t1, 8
3:
  slli t2, t0, 2
  add t2, t2, a1
  sw t0, 0(t2)
  addi t0, t0, 1
  bltu t0, t1, 3b
  fence

  .irp body, alu, chain, chain_self, independent
  measure \body, LONG_RUN, load_use_\body
  measure \body, SHORT_RUN, load_use_\body + 4
  .endr

  li t0, FM_TCDM_BASE + CHAIN_OFFSET
  fm_check_reg a0, t0, 1
  li a0, 0
  ret

park:
  wfi
  j park

  .data
  .align 4
  .globl load_use_alu
load_use_alu:
  .word 0, 0
  .globl load_use_chain
load_use_chain:
  .word 0, 0
  .globl load_use_chain_self
load_use_chain_self:
  .word 0, 0
  .globl load_use_independent
load_use_independent:
  .word 0, 0
  .globl load_use_end
load_use_end:
