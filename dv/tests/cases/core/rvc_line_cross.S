# fm-test: qemu=compare
# 32-bit instructions straddling 32-byte fetch lines, reached in sequence and by jumps
#include "fm_test.h"

  .text
  .globl main
main:
  mv s11, ra
  li s0, 0
  li s1, 6
  la s2, cross2

loop:
  .balign 32
  c.addi s0, 1
  .rept 14
  c.nop
  .endr
  # offset 30: straddles into the next line
  addi s0, s0, 0x10
  .rept 13
  c.nop
  .endr
  # offset 60 of the pair: a branch straddling the line
  bne s0, zero, 1f
  fm_fail 1
1:
  c.addi s1, -1
  bnez s1, loop
  fm_check s0, 0x66, 2

  # jump straight to a straddling instruction
  jr s2
  fm_fail 3

  .balign 32
  .rept 15
  c.nop
  .endr
cross2:
  lui s3, 0x12345
  .rept 15
  c.nop
  .endr
  jal s4, cross3
  fm_fail 4
  .balign 32
  .rept 14
  c.nop
  .endr
  c.nop
cross3:
  addi s3, s3, 0x678
  fm_check s3, 0x12345678, 5

  mv ra, s11
  li a0, 0
  ret
