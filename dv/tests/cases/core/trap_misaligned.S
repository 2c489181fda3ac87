# fm-test: qemu=none
# Misaligned loads and stores trap with the address in mtval; QEMU performs
# them instead, so this program runs on the model only
#include "fm_test.h"

  .text
  .globl main
main:
  mv s11, ra
  la a0, fm_skip_trap
  csrw mtvec, a0
  la s0, buffer
  li a5, 0x5a5a5a5a

  lh a1, 1(s0)
  fm_check s8, FM_CAUSE_LOAD_MISALIGNED, 1
  addi t0, s0, 1
  sub t0, s7, t0
  fm_check t0, 0, 2
  lhu a1, 3(s0)
  lw a2, 2(s0)
  lw a3, 3(s0)
  lw a4, 1(s0)
  fm_check s9, 5, 3
  sh a5, 1(s0)
  fm_check s8, FM_CAUSE_STORE_MISALIGNED, 4
  sw a5, 2(s0)
  sw a5, 3(s0)
  c.addi s0, 2
  c.sw a5, 0(s0)
  c.addi s0, -2
  fm_check s9, 9, 5

  # nothing was written and the destinations kept their values
  lw t1, 0(s0)
  fm_check t1, 0x44332211, 6
  fm_check a1, 0, 7
  fm_check a4, 0, 8

  # aligned halves and bytes are fine
  lh a1, 2(s0)
  lb a2, 3(s0)
  fm_check s9, 9, 9

  # a jump target has bit 0 cleared and compressed targets need only 2-byte alignment
  la t0, target
  addi t0, t0, 1
  jalr t0
  fm_check s9, 9, 10

  mv ra, s11
  li a0, 0
  ret

  .align 2
  c.nop
target:
  ret

  .data
  .align 2
buffer:
  .word 0x44332211, 0x88776655
