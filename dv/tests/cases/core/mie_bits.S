# fm-test: qemu=none
# Only the enables of the external interrupt and local interrupt 16 hold a value
#include "fm_test.h"

  .equ MIE_BITS, 0x10800

  .text
  .globl main
main:
  li t0, -1
  csrw mie, t0
  csrr a0, mie
  fm_check a0, MIE_BITS, 1

  csrw mie, zero
  li t0, 0x888
  csrs mie, t0
  csrr a0, mie
  fm_check a0, 0x800, 2

  li t0, 0xfffe0000
  csrrs a1, mie, t0
  fm_check a1, 0x800, 3
  csrr a0, mie
  fm_check a0, 0x800, 4

  li t0, 0x10088
  csrrw a1, mie, t0
  csrr a0, mie
  fm_check a0, 0x10000, 5

  csrrc a1, mie, t0
  fm_check a1, 0x10000, 6
  csrr a0, mie
  fm_check a0, 0, 7

  li a0, 0
  ret
