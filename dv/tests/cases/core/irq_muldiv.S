# fm-test: qemu=exit
# An interrupt arriving in a run of multiplies and divides leaves every result intact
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
  csrsi mstatus, 0x8

  li s0, 0
4:
  li a0, 0x7fffffff
  li a1, 12345
  li a2, -77
  fm_irq_raise
  div a3, a0, a1
  mul a4, a3, a1
  rem a5, a0, a1
  add a4, a4, a5
  divu a6, a0, a2
  mulh a7, a0, a2
  mulhu s1, a0, a2
  rem s2, a2, a1
  div s3, a2, a1
  fm_check a3, 173955, 1
  fm_check a4, 0x7fffffff, 2
  fm_check a6, 0, 3
  fm_check a7, 0xffffffd9, 4
  fm_check s1, 0x7fffffd8, 5
  fm_check s2, -77, 6
  fm_check s3, 0, 7
  addi s0, s0, 1
  bne s0, s9, 8f
  li t0, 8
  bne s0, t0, 4b
  csrci mstatus, 0x8

  mv ra, s11
  li a0, 0
  ret
8:
  fm_fail 8

  .align 2
handler:
  addi s9, s9, 1
  # the handler uses the multiplier and divider too
  li t3, 1000
  li t4, 7
  div t5, t3, t4
  mul t5, t5, t4
  fm_irq_clear
  mret
