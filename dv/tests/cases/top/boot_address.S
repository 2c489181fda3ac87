# Boot entry that the host selects only after the cluster has left reset
#include "fm_test.h"

  .equ BOOT_MARK, 0x600DB007

  .text
  .globl main
main:
  csrr t0, mhartid
  bnez t0, park

  # A boot from the reset value of BOOT_ADDR skips the mark and ends with 1
  la t0, boot_mark
  lw a0, 0(t0)
  li t1, BOOT_MARK
  xor a0, a0, t1
  snez a0, a0
  ret

park:
  wfi
  j park

  .align 6
  .globl boot_entry
boot_entry:
  la t0, boot_mark
  li t1, BOOT_MARK
  sw t1, 0(t0)
  fence
  j _start

  .data
  .align 2
boot_mark:
  .word 0
