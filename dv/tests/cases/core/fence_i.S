# fm-test: qemu=compare
# Code written by stores runs after fence.i
#include "fm_test.h"

  .option arch, +zifencei
  .text
  .globl main
main:
  mv s11, ra
  la s0, patch

  jal ra, patch
  fm_check a0, 1, 1

  # addi a0, zero, 2 ; ret
  li t0, 0x00200513
  sw t0, 0(s0)
  li t0, 0x00008067
  sw t0, 4(s0)
  fence.i
  jal ra, patch
  fm_check a0, 2, 2

  # c.li a0, 3 ; c.jr ra
  li t0, 0x8082450d
  sw t0, 0(s0)
  fence.i
  jal ra, patch
  fm_check a0, 3, 3

  mv ra, s11
  li a0, 0
  ret

  .data
  .align 2
patch:
  li a0, 1
  ret
  .skip 8
