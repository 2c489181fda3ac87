# fm-test: qemu=none
# Precise vector faults and scalar ordering against the vector-queue stub
#include "fm_test.h"

  .equ CONTROL, 0x1F00F000
  .equ VMEM_DELAY, 0x018

  .text
  .globl main
main:
  mv s11, ra
  la a0, handler
  csrw mtvec, a0
  li s9, 0

  # Strided load, base 0x1000_0000, stride 2, vl 3: element 1 is misaligned
  vsetivli t0, 3, e32, m1, ta, ma
  li a1, FM_TCDM_BASE
  li a2, 2
  li a3, 0
  vlse32.v v4, (a1), a2
  li a3, 1
  fm_check s9, 1, 1
  fm_check s8, FM_CAUSE_LOAD_MISALIGNED, 2
  fm_check s7, 0x10000002, 3
  fm_check s6, 0, 4
  fm_check s5, 1, 5
  csrw vstart, zero

  # Strided load whose range wraps past 2^32: element 1 is at address 0
  li a1, 0x80000000
  li a2, 0x80000000
  li a3, 0
  vlse32.v v4, (a1), a2
  li a3, 1
  fm_check s9, 2, 6
  fm_check s8, FM_CAUSE_LOAD_ACCESS, 7
  fm_check s7, 0, 8
  fm_check s5, 1, 9
  csrw vstart, zero

  # Unit-stride store to an unmapped range faults at element 0
  li a1, 0x04000000
  li a3, 0
  vse32.v v4, (a1)
  li a3, 1
  fm_check s9, 3, 10
  fm_check s8, FM_CAUSE_STORE_ACCESS, 11
  fm_check s7, 0x04000000, 12
  fm_check s6, 0, 13
  fm_check s5, 0, 14

  # A local, aligned access takes the fast path and does not trap
  vsetivli t0, 8, e32, m1, ta, ma
  li a1, FM_TCDM_BASE + 0x100
  vle32.v v8, (a1)
  vse32.v v8, (a1)
  fm_check s9, 3, 15

  # The scalar load waits until the vector unit retires the store to the
  # same bytes, which the stub holds back for 60 cycles
  li t0, CONTROL
  li t1, 60
  sw t1, VMEM_DELAY(t0)
  fence
  csrr s1, mcycle
  vse32.v v8, (a1)
  lw a4, 0(a1)
  csrr s2, mcycle
  sub s2, s2, s1
  li t1, 60
  bltu s2, t1, 1f

  # A scalar load elsewhere does not wait
  fence
  csrr s1, mcycle
  vse32.v v8, (a1)
  lw a4, 64(a1)
  csrr s2, mcycle
  sub s2, s2, s1
  li t1, 40
  bgeu s2, t1, 2f
  sw zero, VMEM_DELAY(t0)
  fence

  mv ra, s11
  li a0, 0
  ret
1:
  fm_fail 16
2:
  fm_fail 17

  .align 2
handler:
  addi s9, s9, 1
  csrr s8, mcause
  csrr s7, mtval
  csrr s5, vstart
  mv s6, a3
  csrr t6, mepc
  addi t6, t6, 4
  csrw mepc, t6
  mret
