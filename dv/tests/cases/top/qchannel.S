# Sleeping cores of cluster 0 for the Q-channel tests
#include "fm_test.h"
#include "top_macros.inc"

  .equ MARK_WORDS, 2
  .equ MARK_VALUE, 0x600D0000
  .equ ERROR_ADDRESS, 0xA0000000

  .text
  .globl main
main:
  cluster0_cores

  # core 0 counts boots, which survive the cluster reset in DRAM
  bnez s1, 1f
  la t0, power_boots
  lw t1, 0(t0)
  addi t1, t1, 1
  sw t1, 0(t0)
  li t2, 2
  bgeu t1, t2, rebooted

  # with power_mode set, a posted store that the harness fails during the drain
  la t0, power_mode
  lw t1, 0(t0)
  beqz t1, 1f
  la t0, power_trap
  csrw mtvec, t0
  li t0, 0x10000
  csrs mie, t0
  csrsi mstatus, 8
  li t0, ERROR_ADDRESS
  sw zero, 0(t0)
1:
  la t0, power_marks
  slli t1, s1, 3
  add t0, t0, t1
  li t3, MARK_VALUE
  add t3, t3, s1
  li t4, MARK_WORDS
2:
  sw t3, 0(t0)
  addi t0, t0, 4
  addi t4, t4, -1
  bnez t4, 2b

  # No fence, so the stores may still be in flight while we sleep. Together
  # they stay below the 16 writes the AXI port may have outstanding.
  li t1, FM_EVT_DOORBELL
  li t0, FM_EBP_EVT_MASK
  sw t1, 0(t0)
  li t0, FM_EBP_EVT_WAIT
  lw t2, 0(t0)
  bnez s1, park

  li t0, FM_EBP_DOORBELL
  lw t1, 0(t0)
  sw t1, 0(t0)
  la t0, power_woken
  sw t1, 0(t0)
  li a0, 0
  j fm_exit

# The harness rewrites this instruction while the cluster is stopped
rebooted:
  .option push
  .option norvc
  .globl power_reboot_code
power_reboot_code:
  addi a0, zero, 0
  .option pop
  j fm_exit

# Records the failed store's interrupt. The wait load it cancels runs again.
  .align 2
power_trap:
  csrr t5, mcause
  la t6, power_trap_cause
  sw t5, 0(t6)
  li t5, 0x10000
  csrc mip, t5
  mret

  park_routine

  .data
  .align 6
  .globl power_boots
power_boots:
  .word 0
  .globl power_woken
power_woken:
  .word 0
  .globl power_mode
power_mode:
  .word 0
  .globl power_trap_cause
power_trap_cause:
  .word 0
  .align 6
  .globl power_marks
power_marks:
  .zero 4 * 4 * MARK_WORDS
