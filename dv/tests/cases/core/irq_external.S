# fm-test: qemu=exit
# A software-raised interrupt: taken when enabled, held while disabled, waking WFI
#include "fm_test.h"

  .text
  .globl main
main:
  mv s11, ra
  la a0, handler
  csrw mtvec, a0
  fm_irq_setup
  li t0, FM_IRQ_ENABLE
  csrw mie, t0

  # enabled: taken within a few instructions of the raise
  csrsi mstatus, 0x8
  fm_irq_raise
  li t2, 100
1:
  bnez s9, 2f
  addi t2, t2, -1
  bnez t2, 1b
  fm_fail 1
2:
  fm_check s9, 1, 2
  fm_check s8, FM_IRQ_CAUSE, 3

  # disabled globally: pending but not taken
  csrci mstatus, 0x8
  fm_irq_raise
  li t2, 50
3:
  addi t2, t2, -1
  bnez t2, 3b
  fm_check s9, 1, 4
  csrr t3, mip
  li t4, FM_IRQ_ENABLE
  and t3, t3, t4
  fm_check t3, FM_IRQ_ENABLE, 5

  # WFI returns at once with the interrupt pending, and taking it needs MIE
  wfi
  fm_check s9, 1, 6
  csrsi mstatus, 0x8
  nop
  fm_check s9, 2, 7
  csrci mstatus, 0x8

  # disabled in mie: WFI would not wake, so only check that nothing is taken
  csrw mie, zero
  fm_irq_raise
  csrsi mstatus, 0x8
  li t2, 50
4:
  addi t2, t2, -1
  bnez t2, 4b
  fm_check s9, 2, 8
  csrci mstatus, 0x8
  fm_irq_clear

  mv ra, s11
  li a0, 0
  ret

  .align 2
handler:
  addi s9, s9, 1
  csrr s8, mcause
  fm_irq_clear
  mret
