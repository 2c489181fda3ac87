# fm-test: qemu=compare
# ecall from machine and user mode, ebreak and c.ebreak
#include "fm_test.h"

  .text
  .globl main
main:
  mv s11, ra
  la a0, fm_skip_trap
  csrw mtvec, a0

  ecall
  fm_check s8, FM_CAUSE_ECALL_M, 1
  fm_check s7, 0, 2
  ebreak
  fm_check s8, FM_CAUSE_BREAKPOINT, 3
  c.ebreak
  fm_check s8, FM_CAUSE_BREAKPOINT, 4
  fm_check s9, 3, 5
  csrr a0, mepc
  csrr a1, mstatus

  # the trap stacks MIE into MPIE and MPP records machine mode
  csrsi mstatus, 0x8
  ecall
  csrr a2, mstatus
  csrci mstatus, 0x8

  # user mode
  la s10, 1f
  fm_user_all_access
  fm_enter_user user
user:
  li a0, 42
  ebreak
  ecall
1:
  fm_check s8, FM_CAUSE_ECALL_U, 6
  fm_check s9, 6, 7
  csrr a2, mstatus
  csrr a3, mepc

  mv ra, s11
  li a0, 0
  ret
