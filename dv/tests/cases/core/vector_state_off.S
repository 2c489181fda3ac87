# fm-test: qemu=compare
# Vector instructions and vector CSRs are illegal while mstatus.VS is Off
#include "fm_test.h"

  .text
  .globl main
main:
  mv s11, ra
  la a0, fm_skip_trap
  csrw mtvec, a0
  li s9, 0

  # VS Off
  li t0, 0x600
  csrc mstatus, t0
  csrr a0, vl
  csrr a1, vtype
  csrw vstart, zero
  vsetvli a2, zero, e32, m1, ta, ma
  vadd.vv v1, v2, v3
  fm_check s9, 5, 1
  fm_check s8, FM_CAUSE_ILLEGAL, 2

  # VS Initial, then Dirty after a vector instruction
  li t0, 0x200
  csrs mstatus, t0
  li a0, 4
  vsetvli a2, a0, e32, m1, ta, ma
  fm_check a2, 4, 3
  csrr a3, vl
  fm_check a3, 4, 4
  csrr t1, mstatus
  srli t1, t1, 9
  andi t1, t1, 3
  fm_check t1, 3, 5
  fm_check s9, 5, 6

  mv ra, s11
  li a0, 0
  ret
