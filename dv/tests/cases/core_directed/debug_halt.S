# fm-test: qemu=none
# Halt request, abstract register access, single step and resume
#include "fm_test.h"

  .equ CONTROL, 0x1F00F000
  .equ HALT_AT, 0x014
  .equ DEBUG_VALUE, 0x024

  .text
  .globl main
main:
  mv s11, ra
  li t0, CONTROL
  li a0, 0x1234
  sw a0, DEBUG_VALUE(t0)
  li t1, 40
  sw t1, HALT_AT(t0)

  # The testbench writes 0x5a5a1234 to a2 while the hart is halted
  li t2, 0x5a5a1234
  li a1, 0
  li a3, 200000
1:
  addi a1, a1, 1
  beq a1, a3, 2f
  bne a2, t2, 1b

  mv ra, s11
  li a0, 0
  ret
2:
  fm_fail 1
