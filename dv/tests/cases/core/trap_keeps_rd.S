# fm-test: qemu=none
# A trapping instruction leaves its destination register unchanged
#include "fm_test.h"

  .text
  .globl main
main:
  mv s11, ra
  la a0, fm_skip_trap
  csrw mtvec, a0
  li s9, 0

  # load access fault on an unmapped address
  li t0, 0x00000100
  li a1, 0x12345678
  lw a1, 0(t0)
  li t1, 0x12345678
  fm_check_reg a1, t1, 1
  fm_check s8, FM_CAUSE_LOAD_ACCESS, 2

  # misaligned load
  li t0, 0x10000102
  li a2, 0x0badcafe
  lw a2, 0(t0)
  li t1, 0x0badcafe
  fm_check_reg a2, t1, 3
  fm_check s8, FM_CAUSE_LOAD_MISALIGNED, 4

  # illegal instruction with a nonzero rd field
  li a3, 0x55aa55aa
  .word 0x000006ff
  li t1, 0x55aa55aa
  fm_check_reg a3, t1, 5
  fm_check s8, FM_CAUSE_ILLEGAL, 6

  fm_check s9, 3, 7
  mv ra, s11
  li a0, 0
  ret
