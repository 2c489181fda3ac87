# fm-test: qemu=none
# Interrupts taken at the first boundary after a WFI wakes or after MIE is set
#include "fm_test.h"

  .equ CONTROL, 0x1F00F000
  .equ IRQ_AT, 0x000
  .equ MIE_MEIE, 0x800
  .equ IRQ_DELAY, 300

  .text
  .globl main
main:
  mv s11, ra
  la a0, handler
  csrw mtvec, a0
  li s9, 0
  li s10, CONTROL
  la s2, marker
  li t0, MIE_MEIE
  csrw mie, t0

  # Enabled interrupt wakes the WFI. The store after the WFI must not be
  # performed before the trap, and mepc must point at it.
  csrsi mstatus, 0x8
  li t0, IRQ_DELAY
  sw t0, IRQ_AT(s10)
  li s1, 1
  wfi
wake_enabled:
  sw s1, 0(s2)
  csrci mstatus, 0x8
  fm_check s9, 1, 1
  fm_check s8, FM_CAUSE_EXTERNAL_IRQ, 2
  la t0, wake_enabled
  fm_check_reg s7, t0, 3
  fm_check s6, 0, 4
  lw t0, 0(s2)
  fm_check t0, 1, 5

  # Disabled interrupt also wakes the WFI, which then runs on without a trap
  sw zero, 0(s2)
  li t0, IRQ_DELAY
  sw t0, IRQ_AT(s10)
  wfi
  sw s1, 0(s2)
  addi s1, s1, 1
  fm_check s9, 1, 6
  fm_check s1, 2, 7

  # Setting MIE with the interrupt pending traps before the next instruction
  csrsi mstatus, 0x8
after_enable:
  addi s1, s1, 1
  csrci mstatus, 0x8
  fm_check s9, 2, 8
  fm_check s8, FM_CAUSE_EXTERNAL_IRQ, 9
  la t0, after_enable
  fm_check_reg s7, t0, 10
  fm_check s1, 3, 11

  # Setting the mie bit with MIE already set does the same
  csrw mie, zero
  li t0, IRQ_DELAY
  sw t0, IRQ_AT(s10)
  csrsi mstatus, 0x8
  li t2, IRQ_DELAY
1:
  addi t2, t2, -1
  bnez t2, 1b
  fm_check s9, 2, 12
  li t0, MIE_MEIE
  csrs mie, t0
after_mie:
  addi s1, s1, 1
  csrci mstatus, 0x8
  fm_check s9, 3, 13
  la t0, after_mie
  fm_check_reg s7, t0, 14
  fm_check s1, 4, 15

  csrw mie, zero
  mv ra, s11
  li a0, 0
  ret

# Records the trap and what the marker held at that point, then lowers the interrupt
  .align 2
handler:
  addi s9, s9, 1
  csrr s8, mcause
  csrr s7, mepc
  lw s6, 0(s2)
  sw zero, IRQ_AT(s10)
  mret

  .data
  .align 2
marker:
  .word 0
