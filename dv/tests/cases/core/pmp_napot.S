# fm-test: qemu=compare
# PMP NAPOT regions, the lowest matching entry deciding
#include "fm_test.h"

  .text
  .globl main
main:
  mv s11, ra
  la a0, fm_skip_trap
  csrw mtvec, a0
  la s0, block

  # entry 0: 8 bytes at block+32 no access
  # entry 1: 64 bytes at block read-write
  # entry 2: the 64-byte user code block, read-execute
  # entry 3: everything else read-write-execute
  addi t0, s0, 32
  srli t0, t0, 2
  csrw pmpaddr0, t0
  srli t0, s0, 2
  ori t0, t0, 0x7
  csrw pmpaddr1, t0
  la t0, user
  srli t0, t0, 2
  ori t0, t0, 0x7
  csrw pmpaddr2, t0
  li t0, -1
  csrw pmpaddr3, t0
  li t0, 0x1f1d1b18
  csrw pmpcfg0, t0
  csrr a0, pmpaddr1
  csrr a1, pmpaddr2

  la s10, 1f
  la s1, user
  fm_enter_user user

  .align 6
user:
  lw a2, 0(s0)
  sw a2, 28(s0)
  lw a3, 32(s0)
  sw a3, 36(s0)
  lw a4, 40(s0)
  sw a4, 60(s0)
  lw a5, 64(s0)
  sw a5, 64(s0)
  # code is not writable from user mode
  sw zero, 0(s1)
  ecall
1:
  fm_check s9, 4, 1

  csrw pmpcfg0, zero
  mv ra, s11
  li a0, 0
  ret

  .data
  .align 6
block:
  .skip 128
