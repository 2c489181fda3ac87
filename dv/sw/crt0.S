# Start-up and test exit shared by every test program
#include "fm_test.h"

  .section .text.start, "ax"
  .globl _start
_start:
  .irp reg, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16, 17, 18, 19, 20, 21, 22, 23, 24, 25, 26, 27, 28, 29, 30, 31
  li x\reg, 0
  .endr

  .option push
  .option norelax
  la gp, __global_pointer$
  .option pop

  # Stack per hart
  csrr a0, mhartid
  la sp, fm_stack_top
  slli t0, a0, 12
  sub sp, sp, t0

  la t0, fm_unexpected_trap
  csrw mtvec, t0

  # Vector state starts Initial so that vector instructions are legal
  li t0, 0x200
  csrs mstatus, t0

  call main
  j fm_exit

# Any trap a test did not ask for ends it with code 0x100 + mcause
  .text
  .align 2
  .globl fm_unexpected_trap
fm_unexpected_trap:
  csrr a0, mcause
  andi a0, a0, 0xff
  addi a0, a0, 0x100
  j fm_exit

# Handler for tests that provoke traps. It counts traps in s9, keeps mcause
# in s8 and mtval in s7, and resumes after the trapping instruction. After a
# fetch fault or an ecall from user mode it resumes in machine mode at s10.
# It uses t4 to t6.
  .align 2
  .globl fm_skip_trap
fm_skip_trap:
  addi s9, s9, 1
  csrr s8, mcause
  csrr s7, mtval
  li t5, FM_CAUSE_FETCH_ACCESS
  beq s8, t5, 2f
  li t5, FM_CAUSE_ECALL_U
  beq s8, t5, 2f
  csrr t6, mepc
  lhu t5, 0(t6)
  andi t5, t5, 3
  li t4, 3
  addi t6, t6, 2
  bne t5, t4, 1f
  addi t6, t6, 2
1:
  csrw mepc, t6
  mret
2:
  li t5, 0x1800
  csrs mstatus, t5
  csrw mepc, s10
  mret

  .section .fm_exit, "ax"
  .globl fm_exit
fm_exit:
#ifdef FM_TARGET_QEMU
  li t1, 0x5555
  beqz a0, 1f
  slli t1, a0, 16
  li t2, 0x3333
  or t1, t1, t2
1:
  li t0, FM_QEMU_FINISHER
  sw t1, 0(t0)
#else
  fence
  slli a0, a0, 1
  ori a0, a0, 1
  li t0, FM_TEST_MAILBOX
  sw a0, 0(t0)
#endif
2:
  j 2b
