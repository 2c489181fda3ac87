# fm-test: qemu=none irq=0:16:400:1
# A wait load on the event unit is cancelled by an interrupt and runs again
# after the handler. The runner raises local interrupt 16 while it waits.
#include "fm_test.h"

  .text
  .globl main
main:
  mv s11, ra
  la a0, handler
  csrw mtvec, a0
  li t0, 1 << 16
  csrw mie, t0
  csrsi mstatus, 0x8

  # wait for barrier 0, which never releases
  li t0, FM_EBP_EVT_MASK
  li t1, FM_EVT_BARRIER(0)
  sw t1, 0(t0)
  li s0, FM_EBP_EVT_WAIT
wait:
  lw a0, 0(s0)
  fm_check a0, FM_EVT_SOFTWARE, 1
  fm_check s9, 1, 2
  fm_check s8, FM_CAUSE_POSTED_STORE_IRQ, 3
  la t0, wait
  sub t0, s7, t0
  fm_check t0, 0, 4

  mv ra, s11
  li a0, 0
  ret

  .align 2
handler:
  addi s9, s9, 1
  csrr s8, mcause
  csrr s7, mepc
  li t0, 1 << 16
  csrc mip, t0
  # let the load complete when it runs again
  li t0, FM_EBP_EVT_MASK
  li t1, FM_EVT_SOFTWARE
  sw t1, 0(t0)
  li t0, FM_EBP_SW_EVENT
  li t1, 1
  sw t1, 0(t0)
  mret
