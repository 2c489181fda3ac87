# fm-test: qemu=compare core-args=reset_at=180
# The testbench resets the core in the middle of this loop of posted stores,
# blocking loads and multiplies, then runs it again from the boot address
#include "fm_test.h"

  .text
  .globl main
main:
  la s0, buffer
  li s1, 0
  li s2, 0
1:
  slli t0, s1, 2
  add t0, s0, t0
  mul t1, s1, s1
  sw t1, 0(t0)
  lw t2, 0(t0)
  add s2, s2, t2
  addi s1, s1, 1
  li t3, 32
  bne s1, t3, 1b
  fm_check s2, 10416, 1
  li a0, 0
  ret

  .data
  .align 2
buffer:
  .space 128
