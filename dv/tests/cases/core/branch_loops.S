# fm-test: qemu=compare
# Loops whose branches change direction: nested counts, alternating and data-dependent patterns
#include "fm_test.h"

  .text
  .globl main
main:
  mv s11, ra

  # nested loops with inner trip counts 1 to 5
  li s0, 0
  li t0, 5
1:
  mv t1, t0
2:
  addi s0, s0, 1
  addi t1, t1, -1
  bnez t1, 2b
  addi t0, t0, -1
  bnez t0, 1b
  fm_check s0, 15, 1

  # a branch that alternates taken and not taken
  li s1, 0
  li t0, 0
3:
  andi t1, t0, 1
  beqz t1, 4f
  addi s1, s1, 3
4:
  addi t0, t0, 1
  li t2, 40
  blt t0, t2, 3b
  fm_check s1, 60, 2

  # data-dependent branches over a pseudo-random sequence
  li s2, 0
  li a0, 0x1234567
  li t0, 64
5:
  slli t1, a0, 13
  xor a0, a0, t1
  srli t1, a0, 17
  xor a0, a0, t1
  slli t1, a0, 5
  xor a0, a0, t1
  andi t2, a0, 3
  beqz t2, 6f
  li t3, 2
  bltu t2, t3, 7f
  addi s2, s2, 1
  j 8f
6:
  addi s2, s2, 7
  j 8f
7:
  sub s2, s2, t2
8:
  addi t0, t0, -1
  bnez t0, 5b

  # early exits from a search loop
  la a1, table
  li a2, 0
9:
  lw t0, 0(a1)
  addi a1, a1, 4
  addi a2, a2, 1
  li t1, 0x77
  bne t0, t1, 9b
  fm_check a2, 6, 3

  # call and return in a loop
  li s3, 0
  li s4, 10
10:
  jal ra, leaf
  addi s4, s4, -1
  bnez s4, 10b
  fm_check s3, 20, 4

  mv ra, s11
  li a0, 0
  ret

leaf:
  addi s3, s3, 2
  ret

  .data
  .align 2
table:
  .word 1, 2, 3, 4, 5, 0x77, 7
