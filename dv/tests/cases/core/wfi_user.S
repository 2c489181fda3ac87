# fm-test: qemu=none irq=0:11:200:1
# WFI in user mode with mstatus.TW clear waits as in machine mode. The runner
# raises the external interrupt while it waits, and the interrupt is taken
# after the WFI.
#include "fm_test.h"

  .equ MIE_MEIE, 0x800

  .text
  .globl main
main:
  mv s11, ra
  la a0, handler
  csrw mtvec, a0
  li t0, MIE_MEIE
  csrw mie, t0
  li t0, 0x200000
  csrc mstatus, t0

  la s10, back
  fm_user_all_access
  fm_enter_user user
user:
  wfi
after_wfi:
  ecall

back:
  fm_check s9, 1, 1
  fm_check s8, FM_CAUSE_EXTERNAL_IRQ, 2
  fm_check s6, FM_CAUSE_ECALL_U, 3
  la t0, after_wfi
  fm_check_reg s7, t0, 4

  mv ra, s11
  li a0, 0
  ret

  # The interrupt is counted and then disabled, because the line stays high.
  # It is taken after the WFI, and the handler resumes at the ecall. Any
  # trap other than that ecall ends the test.
  .align 2
handler:
  csrr t0, mcause
  bgez t0, 1f
  addi s9, s9, 1
  mv s8, t0
  csrr s7, mepc
  csrw mie, zero
  la t1, after_wfi
  csrw mepc, t1
  mret
1:
  mv s6, t0
  li t1, FM_CAUSE_ECALL_U
  beq t0, t1, 2f
  li a0, 20
  j fm_exit
2:
  li t1, 0x1800
  csrs mstatus, t1
  csrw mepc, s10
  mret
