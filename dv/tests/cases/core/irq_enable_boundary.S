# fm-test: qemu=exit
# A pending interrupt is taken right after the instruction that enables it
#include "fm_test.h"

  .text
  .globl main
main:
  mv s11, ra
  la a0, handler
  csrw mtvec, a0
  li s9, 0
  li s1, 0
  fm_irq_setup

  # pending and enabled in mie, held off by MIE
  li t0, FM_IRQ_ENABLE
  csrw mie, t0
  fm_irq_raise
  li t2, 50
1:
  addi t2, t2, -1
  bnez t2, 1b
  fm_check s9, 0, 1

  # setting MIE traps before the next instruction
  csrsi mstatus, 0x8
after_mstatus:
  addi s1, s1, 1
  csrci mstatus, 0x8
  fm_check s9, 1, 2
  fm_check s8, FM_IRQ_CAUSE, 3
  la t0, after_mstatus
  fm_check_reg s7, t0, 4
  fm_check s1, 1, 5

  # pending with MIE set, held off by mie
  csrw mie, zero
  csrsi mstatus, 0x8
  fm_irq_raise
  li t2, 50
2:
  addi t2, t2, -1
  bnez t2, 2b
  fm_check s9, 1, 6

  # setting the mie bit traps before the next instruction
  li t0, FM_IRQ_ENABLE
  csrs mie, t0
after_mie:
  addi s1, s1, 1
  csrci mstatus, 0x8
  fm_check s9, 2, 7
  fm_check s8, FM_IRQ_CAUSE, 8
  la t0, after_mie
  fm_check_reg s7, t0, 9
  fm_check s1, 2, 10

  csrw mie, zero
  mv ra, s11
  li a0, 0
  ret

  .align 2
handler:
  addi s9, s9, 1
  csrr s8, mcause
  csrr s7, mepc
  fm_irq_clear
  mret
