# fm-test: qemu=compare
# Loads and stores of every width with sign and zero extension
#include "fm_test.h"

  .text
  .globl main
main:
  la s0, buffer
  li a0, 0x8091a2b3
  li a1, 0x7f80ff01

  sw a0, 0(s0)
  sw a1, 4(s0)
  lb t0, 0(s0)
  lb t1, 1(s0)
  lb t2, 2(s0)
  lb t3, 3(s0)
  lbu t4, 0(s0)
  lbu t5, 3(s0)
  lh t0, 0(s0)
  lh t1, 2(s0)
  lhu t2, 0(s0)
  lhu t3, 2(s0)
  lw t4, 0(s0)
  lw t5, 4(s0)
  fm_check t3, 0x8091, 1
  lb t0, 7(s0)
  fm_check t0, 0x7f, 2
  lb t0, 6(s0)
  fm_check t0, 0xffffff80, 3

  # byte and halfword stores into a word
  sb a0, 8(s0)
  sb a1, 9(s0)
  sh a0, 10(s0)
  lw t0, 8(s0)
  fm_check t0, 0xa2b301b3, 4
  sh a1, 12(s0)
  sh a0, 14(s0)
  lw t1, 12(s0)
  fm_check t1, 0xa2b3ff01, 5

  # negative and large offsets
  addi s1, s0, 256
  sw a0, -256(s1)
  sw a1, -4(s1)
  lw t2, -256(s1)
  lw t3, 252(s0)
  fm_check t3, 0x7f80ff01, 6
  addi s2, s0, 2047
  sb a1, -2047(s2)
  lbu t4, 0(s0)
  fm_check t4, 0x01, 7

  # load into the base register and into x0
  mv t5, s0
  lw t5, 4(t5)
  lw zero, 0(s0)
  fm_check t5, 0x7f80ff01, 8

  # store then load back to back
  li a2, 0x01020304
  sw a2, 16(s0)
  lw a3, 16(s0)
  sh a2, 18(s0)
  lhu a4, 18(s0)
  lw a5, 16(s0)
  fm_check a5, 0x03040304, 9

  li a0, 0
  ret

  .data
  .align 4
buffer:
  .skip 512
