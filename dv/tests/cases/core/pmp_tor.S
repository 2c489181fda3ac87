# fm-test: qemu=compare
# PMP top-of-range regions from user mode, and machine mode passing unlocked ones
#include "fm_test.h"

  .text
  .globl main
main:
  mv s11, ra
  la a0, fm_skip_trap
  csrw mtvec, a0
  la s0, region

  # [0, region) RWX, [region, +256) R, [+256, +512) none
  srli t0, s0, 2
  csrw pmpaddr0, t0
  addi t0, t0, 64
  csrw pmpaddr1, t0
  addi t0, t0, 64
  csrw pmpaddr2, t0
  li t0, 0x0008090f
  csrw pmpcfg0, t0
  csrr a0, pmpcfg0
  csrr a1, pmpaddr1

  la s10, 1f
  fm_enter_user user_data
user_data:
  lw a2, 0(s0)
  sw a2, 0(s0)
  lw a3, 252(s0)
  lw a4, 256(s0)
  sw a4, 260(s0)
  lw a5, 508(s0)
  lw a6, 512(s0)
  lb a7, -1(s0)
  ecall
1:
  fm_check s9, 6, 1
  fm_check s8, FM_CAUSE_ECALL_U, 2

  # machine mode is not bound by unlocked entries
  sw a2, 0(s0)
  lw a3, 300(s0)

  # fetch from a read-only region
  la s10, 2f
  fm_enter_user region
2:
  fm_check s8, FM_CAUSE_FETCH_ACCESS, 3
  la t0, region
  sub t0, s7, t0
  fm_check t0, 0, 4

  # an empty range (pmpaddr1 above pmpaddr2) matches nothing
  srli t0, s0, 2
  addi t0, t0, 128
  csrw pmpaddr1, t0
  addi t0, t0, -64
  csrw pmpaddr2, t0
  la s10, 3f
  fm_enter_user user_empty
user_empty:
  lw a2, 300(s0)
  lw a3, 520(s0)
  ecall
3:
  fm_check s9, 9, 5

  csrw pmpcfg0, zero
  mv ra, s11
  li a0, 0
  ret

  .data
  .align 9
region:
  .word 0x13
  .skip 1020
