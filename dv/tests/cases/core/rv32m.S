# fm-test: qemu=compare
# Multiply and divide over corner operands, including divide by zero and overflow
#include "fm_test.h"

  .text
  .globl main
main:
  la s0, operands
  li s1, 0

loop:
  lw a0, 0(s0)
  lw a1, 4(s0)
  mul t0, a0, a1
  mulh t1, a0, a1
  mulhsu t2, a0, a1
  mulhu t3, a0, a1
  div t4, a0, a1
  divu t5, a0, a1
  rem t0, a0, a1
  remu t1, a0, a1
  mulhsu t2, a1, a0
  div t3, a1, a0
  rem t4, a1, a0

  # dependent chains
  mul t5, a0, a1
  mul t5, t5, a1
  div t6, t5, a0
  add t6, t6, t5
  addi s0, s0, 8
  addi s1, s1, 1
  li t6, 14
  bne s1, t6, loop

  li a0, 0x80000000
  li a1, -1
  div t0, a0, a1
  fm_check t0, 0x80000000, 1
  rem t1, a0, a1
  fm_check t1, 0, 2
  li a1, 0
  div t2, a0, a1
  fm_check t2, 0xffffffff, 3
  divu t3, a0, a1
  fm_check t3, 0xffffffff, 4
  rem t4, a0, a1
  fm_check t4, 0x80000000, 5
  remu t5, a0, a1
  fm_check t5, 0x80000000, 6
  li a0, -7
  li a1, 2
  div t0, a0, a1
  fm_check t0, -3, 7
  rem t1, a0, a1
  fm_check t1, -1, 8
  mulh t2, a0, a0
  fm_check t2, 0, 9
  mulhu t3, a0, a0
  fm_check t3, 0xfffffff2, 10

  li a0, 0
  ret

  .data
  .align 2
operands:
  .word 0, 0
  .word 1, 0
  .word 0, 1
  .word 0xffffffff, 0xffffffff
  .word 0x80000000, 0xffffffff
  .word 0x80000000, 0x80000000
  .word 0x7fffffff, 0x7fffffff
  .word 0x7fffffff, 0x80000000
  .word 0x12345678, 0x9abcdef0
  .word 0xfffffff9, 0x00000002
  .word 0x00010000, 0x00010000
  .word 0x0000ffff, 0xffff0000
  .word 1000000007, 3
  .word 0xdeadbeef, 0x0000beef
