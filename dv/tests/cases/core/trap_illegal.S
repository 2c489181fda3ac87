# fm-test: qemu=compare
# Illegal and reserved encodings, each followed by the handler skipping it
#include "fm_test.h"

  .text
  .globl main
main:
  mv s11, ra
  la a0, fm_skip_trap
  csrw mtvec, a0

  .half 0x0000
  .word 0xffffffff
  .word 0x0000007f
  # c.addi4spn with a zero immediate
  .half 0x0004
  # c.lui with a zero immediate, c.addi16sp with zero
  .half 0x6501
  .half 0x6101
  # c.lwsp to x0, c.jr x0
  .half 0x4002
  .half 0x8002
  # reserved funct7 of add and shift-immediate
  .word 0x40a5c533
  .word 0x02051513
  # opcodes not implemented: OP-32, LOAD-FP with width 3
  .word 0x00b5053b
  .word 0x00053007
  fm_check s9, 12, 1
  fm_check s8, FM_CAUSE_ILLEGAL, 2
  fm_check s7, 0x00053007, 3

  # sret and uret do not exist, mret from user mode is illegal
  .word 0x10200073
  fm_check s9, 13, 4

  # wfi in user mode traps only with mstatus.TW set
  la s10, 1f
  li t0, 0x200000
  csrs mstatus, t0
  fm_user_all_access
  fm_enter_user user
user:
  mret
  wfi
  csrr a0, mscratch
  ecall
1:
  fm_check s9, 17, 5
  fm_check s8, FM_CAUSE_ECALL_U, 6
  li t0, 0x200000
  csrc mstatus, t0

  mv ra, s11
  li a0, 0
  ret
