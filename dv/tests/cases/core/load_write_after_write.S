# fm-test: qemu=none
# A younger write to a load's destination, at distances one to three, must win
#include "fm_test.h"

  .text
  .globl main
main:
  mv s11, ra
  # local shared memory, so load data returns two cycles after the request
  li a0, 0x10000100
  li t0, 0x11111111
  sw t0, 0(a0)
  li t0, 0x22222222
  sw t0, 4(a0)

  # distance one
  lw a1, 0(a0)
  li a1, 7
  fm_check a1, 7, 1

  # distance one, compressed
  c.lw a2, 0(a0)
  c.li a2, 5
  fm_check a2, 5, 2

  # distance two
  lw a3, 0(a0)
  nop
  addi a3, zero, 9
  fm_check a3, 9, 3

  # distance three
  lw a4, 0(a0)
  nop
  nop
  addi a4, zero, 11
  fm_check a4, 11, 4

  # load then load to one register
  lw a5, 0(a0)
  lw a5, 4(a0)
  fm_check a5, 0x22222222, 5

  # the loaded value then overwritten by an ALU result that uses it
  lw a1, 0(a0)
  addi a1, a1, 1
  li t1, 0x11111112
  fm_check_reg a1, t1, 6

  mv ra, s11
  li a0, 0
  ret

