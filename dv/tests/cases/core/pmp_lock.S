# fm-test: qemu=compare
# Locked PMP entries bind machine mode and ignore later writes
#include "fm_test.h"

  .text
  .globl main
main:
  mv s11, ra
  la a0, fm_skip_trap
  csrw mtvec, a0
  la s0, block

  # entry 1 TOR over [block, block+64) locked read-only, which also locks pmpaddr0
  srli t0, s0, 2
  csrw pmpaddr0, t0
  addi t1, t0, 16
  csrw pmpaddr1, t1
  # entry 2 NA4 on block+128 locked with no access
  addi t1, t0, 32
  csrw pmpaddr2, t1
  li t0, 0x00908900
  csrw pmpcfg0, t0

  lw a0, 0(s0)
  sw a0, 0(s0)
  sw a0, 60(s0)
  sw a0, 64(s0)
  lw a1, 128(s0)
  sw a1, 128(s0)
  sw a1, 132(s0)
  fm_check s9, 4, 1

  # writes to locked entries and to the address below a locked TOR are dropped
  csrw pmpaddr0, zero
  csrw pmpaddr1, zero
  csrw pmpaddr2, zero
  li t0, 0x1f1f1f00
  csrw pmpcfg0, t0
  csrr a2, pmpcfg0
  csrr a3, pmpaddr0
  csrr a4, pmpaddr1
  csrr a5, pmpaddr2
  csrw pmpaddr3, zero
  csrr a6, pmpaddr3
  sw a0, 0(s0)
  fm_check s9, 5, 2

  # user mode: unmatched addresses fault, the locked entries still apply
  la s10, 1f
  li t0, -1
  csrw pmpaddr3, t0
  fm_enter_user user
user:
  lw a0, 0(s0)
  sw a0, 0(s0)
  lw a1, 128(s0)
  ecall
1:
  fm_check s9, 8, 3

  mv ra, s11
  li a0, 0
  ret

  .data
  .align 8
block:
  .skip 256
