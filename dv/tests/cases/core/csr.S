# fm-test: qemu=compare
# Zicsr read-modify-write forms on machine CSRs that software owns
#include "fm_test.h"

  .text
  .globl main
main:
  li a0, 0x12345678
  csrw mscratch, a0
  csrrw a1, mscratch, zero
  fm_check a1, 0x12345678, 1
  csrrs a2, mscratch, a0
  csrrs a3, mscratch, zero
  li a4, 0xff00ff00
  csrrc a5, mscratch, a4
  csrr a6, mscratch
  fm_check a6, 0x00340078, 2
  csrrwi t0, mscratch, 0x15
  csrrsi t1, mscratch, 0x0a
  csrrci t2, mscratch, 0x01
  csrr t3, mscratch
  fm_check t3, 0x1e, 3
  csrrwi zero, mscratch, 0
  csrrw zero, mscratch, a0
  csrr t4, mscratch

  li a0, 0x80001236
  csrw mepc, a0
  csrr a1, mepc
  fm_check a1, 0x80001236, 4

  li a0, 0x8000000b
  csrw mcause, a0
  csrr a1, mcause
  li a0, 0xdeadbeef
  csrw mtval, a0
  csrr a1, mtval

  # direct-mode trap vector
  la a0, fm_skip_trap
  csrw mtvec, a0
  csrr a1, mtvec

  # mstatus interrupt-enable stack
  li a0, 0x88
  csrs mstatus, a0
  csrr a1, mstatus
  csrc mstatus, a0
  csrr a2, mstatus
  csrsi mstatus, 0x8
  csrci mstatus, 0x8

  csrr a3, mhartid
  csrr a4, mvendorid
  csrr a5, marchid
  csrr a6, mimpid

  # a read-only CSR may be read with csrrs and csrrc from x0
  csrrs a7, mhartid, zero
  csrrc a7, mhartid, zero
  csrrsi a7, mhartid, 0
  fm_check s9, 0, 5

  # writing a read-only or missing CSR is illegal
  li a0, 1
  csrrs a7, mhartid, a0
  csrrwi a7, mhartid, 0
  csrw 0x7c0, a0
  csrr a7, 0x7c0
  fm_check s9, 4, 6
  fm_check s8, FM_CAUSE_ILLEGAL, 7

  li a0, 0
  ret
