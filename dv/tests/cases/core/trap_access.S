# fm-test: qemu=compare
# Access faults on addresses that neither our map nor QEMU's virt machine decodes
#include "fm_test.h"

  .text
  .globl main
main:
  mv s11, ra
  la a0, fm_skip_trap
  csrw mtvec, a0

  li s0, 0x00000000
  lw a0, 0(s0)
  fm_check s8, FM_CAUSE_LOAD_ACCESS, 1
  sw a0, 16(s0)
  fm_check s8, FM_CAUSE_STORE_ACCESS, 2
  li s1, 0x0f000000
  lb a1, 3(s1)
  sh a1, 6(s1)
  li s2, 0x14000000
  lw a2, 0(s2)
  sw a2, 0(s2)
  fm_check s9, 6, 3
  csrr a3, mtval

  # fetch faults resume at s10
  la s10, 1f
  jalr s1
1:
  fm_check s8, FM_CAUSE_FETCH_ACCESS, 4
  fm_check s7, 0x0f000000, 5
  la s10, 2f
  li t0, 0x14000002
  jr t0
2:
  fm_check s9, 8, 6

  mv ra, s11
  li a0, 0
  ret
