# fm-test: qemu=none error=0x88000000:0x1000
# Software can clear local interrupt 16 in mip but never set it. Only a
# failed posted store sets the bit.
#include "fm_test.h"

  .equ BAD, 0x88000000
  .equ LOCAL16, 0x10000

  .text
  .globl main
main:
  mv s11, ra
  la a0, handler
  csrw mtvec, a0
  li t0, LOCAL16
  csrw mie, t0

  # writes that try to set the bit change nothing
  li t1, LOCAL16
  csrw mip, t1
  csrr a0, mip
  and a0, a0, t1
  fm_check a0, 0, 1
  csrs mip, t1
  csrr a0, mip
  and a0, a0, t1
  fm_check a0, 0, 2
  csrrw a1, mip, t1
  csrrs a1, mip, t1
  csrr a0, mip
  and a0, a0, t1
  fm_check a0, 0, 3
  li t0, -1
  csrw mip, t0
  csrr a0, mip
  and a0, a0, t1
  fm_check a0, 0, 4

  # nor do they raise the interrupt while it is enabled
  csrsi mstatus, 0x8
  csrs mip, t1
  nop
  nop
  csrci mstatus, 0x8
  fm_check s9, 0, 5

  # a failed posted store sets it
  li s0, BAD
  sw zero, 0(s0)
  li t2, 1000
1:
  csrr a0, mip
  and a0, a0, t1
  bnez a0, 2f
  addi t2, t2, -1
  bnez t2, 1b
  fm_fail 6
2:
  # writes with the bit set leave it set
  csrw mip, t1
  csrs mip, t1
  li t0, 0x800
  csrs mip, t0
  csrc mip, t0
  csrr a0, mip
  and a0, a0, t1
  fm_check a0, LOCAL16, 7

  # csrc clears it, and so does a write with the bit clear
  csrc mip, t1
  csrr a0, mip
  and a0, a0, t1
  fm_check a0, 0, 8
  sw zero, 4(s0)
  li t2, 1000
3:
  csrr a0, mip
  and a0, a0, t1
  bnez a0, 4f
  addi t2, t2, -1
  bnez t2, 3b
  fm_fail 9
4:
  csrw mip, zero
  csrr a0, mip
  and a0, a0, t1
  fm_check a0, 0, 10

  # once set by a failure, the bit is taken as an interrupt
  sw zero, 8(s0)
  csrsi mstatus, 0x8
  li t2, 1000
5:
  bnez s9, 6f
  addi t2, t2, -1
  bnez t2, 5b
  fm_fail 11
6:
  csrci mstatus, 0x8
  fm_check s9, 1, 12
  fm_check s8, FM_CAUSE_POSTED_STORE_IRQ, 13

  mv ra, s11
  li a0, 0
  ret

  .align 2
handler:
  addi s9, s9, 1
  csrr s8, mcause
  bgez s8, 1f
  li t6, LOCAL16
  csrc mip, t6
  mret
1:
  li a0, 20
  j fm_exit
