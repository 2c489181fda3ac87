# fm-test: qemu=compare
# PMP naturally aligned four-byte regions
#include "fm_test.h"

  .text
  .globl main
main:
  mv s11, ra
  la a0, fm_skip_trap
  csrw mtvec, a0
  la s0, words

  # entry 0 R on word 1, entry 1 RW on word 3, entry 3 RWX over everything
  srli t0, s0, 2
  addi t1, t0, 1
  csrw pmpaddr0, t1
  addi t1, t0, 3
  csrw pmpaddr1, t1
  li t1, -1
  csrw pmpaddr3, t1
  li t0, 0x1f001311
  csrw pmpcfg0, t0
  csrr a0, pmpcfg0

  la s10, 1f
  fm_enter_user user
user:
  lw a1, 4(s0)
  sw a1, 4(s0)
  lh a2, 6(s0)
  lw a3, 12(s0)
  sw a3, 12(s0)
  sb a3, 15(s0)
  lw a4, 8(s0)
  sw a4, 8(s0)
  lw a5, 16(s0)
  ecall
1:
  fm_check s9, 2, 1
  lw a6, 12(s0)

  csrw pmpcfg0, zero
  mv ra, s11
  li a0, 0
  ret

  .data
  .align 4
words:
  .word 0x11111111, 0x22222222, 0x33333333, 0x44444444, 0x55555555
