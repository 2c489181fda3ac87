# fm-test: qemu=compare
# Register and immediate arithmetic over signed and unsigned corner values
#include "fm_test.h"

  .text
  .globl main
main:
  la s0, operands
  li s1, 0

loop:
  # a pair of operands per pass
  lw a0, 0(s0)
  lw a1, 4(s0)

  add t0, a0, a1
  sub t1, a0, a1
  xor t2, a0, a1
  or t3, a0, a1
  and t4, a0, a1
  sll t5, a0, a1
  srl t0, a0, a1
  sra t1, a0, a1
  slt t2, a0, a1
  sltu t3, a0, a1
  slt t4, a1, a0
  sltu t5, a1, a0

  addi t0, a0, -1
  addi t1, a0, 2047
  addi t2, a0, -2048
  xori t3, a0, -1
  xori t4, a0, 0x555
  ori t5, a0, -2048
  ori t0, a0, 0x7f0
  andi t1, a0, -16
  andi t2, a0, 0x7ff
  slti t3, a0, -1
  slti t4, a0, 0
  sltiu t5, a0, -1
  sltiu t0, a0, 1
  slli t1, a0, 1
  slli t2, a0, 31
  srli t3, a0, 1
  srli t4, a0, 31
  srai t5, a0, 1
  srai t0, a0, 31

  # writes to x0 are dropped
  add zero, a0, a1
  addi zero, a0, 1
  add t1, zero, zero

  addi s0, s0, 8
  addi s1, s1, 1
  li t6, 12
  bne s1, t6, loop

  # a few values checked directly
  li a0, 0x80000000
  li a1, 1
  sub t0, a0, a1
  fm_check t0, 0x7fffffff, 1
  sra t1, a0, a1
  fm_check t1, 0xc0000000, 2
  srl t2, a0, a1
  fm_check t2, 0x40000000, 3
  slt t3, a0, a1
  fm_check t3, 1, 4
  sltu t4, a0, a1
  fm_check t4, 0, 5
  li a1, 33
  sll t5, a1, a1
  fm_check t5, 66, 6

  lui t0, 0xfffff
  fm_check t0, 0xfffff000, 7
  auipc t1, 0
  la t2, here
here:
  sub t3, t2, t1
  fm_check t3, 12, 8

  li a0, 0
  ret

  .data
  .align 2
operands:
  .word 0x00000000, 0x00000000
  .word 0x00000001, 0xffffffff
  .word 0x7fffffff, 0x00000001
  .word 0x80000000, 0x7fffffff
  .word 0x80000000, 0x0000001f
  .word 0xffffffff, 0x80000000
  .word 0x12345678, 0x00000004
  .word 0xdeadbeef, 0x00000010
  .word 0x0000ffff, 0xffff0000
  .word 0x55555555, 0xaaaaaaaa
  .word 0xfffff800, 0x000007ff
  .word 0x00000020, 0x00000021
