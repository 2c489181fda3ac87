# fm-test: qemu=compare
# Branches taken and not taken in both directions, jumps and links
#include "fm_test.h"

  .text
  .globl main
main:
  mv s11, ra
  li s0, 0
  li a0, -5
  li a1, 3
  li a2, -5

  # each branch once taken, once not
  beq a0, a2, 1f
  fm_fail 1
1:
  beq a0, a1, fail_beq
  bne a0, a1, 2f
  fm_fail 2
2:
  bne a0, a2, fail_bne
  blt a0, a1, 3f
  fm_fail 3
3:
  blt a1, a0, fail_blt
  bge a1, a0, 4f
  fm_fail 4
4:
  bge a0, a1, fail_bge
  bge a0, a2, 5f
  fm_fail 5
5:
  bltu a1, a0, 6f
  fm_fail 6
6:
  bltu a0, a1, fail_bltu
  bgeu a0, a1, 7f
  fm_fail 7
7:
  bgeu a1, a0, fail_bgeu
  bgeu a0, a2, 8f
  fm_fail 8
8:

  # backward branches
  li t0, 4
9:
  addi s0, s0, 1
  addi t0, t0, -1
  bnez t0, 9b
  fm_check s0, 4, 9

  # jal and jalr with links and offsets
  jal ra, leaf
  fm_check a3, 0x11, 10
  la t1, leaf
  jalr ra, 0(t1)
  fm_check a3, 0x22, 11
  la t1, leaf_t2 - 8
  jalr t2, 8(t1)
  fm_check a3, 0x33, 12
  jal zero, 10f
  fm_fail 13
10:
  # bit 0 of a jalr target is cleared
  la t1, odd_target
  addi t1, t1, 1
  jalr t3, 0(t1)
  fm_fail 14
odd_target:
  la t4, odd_target
  sub t5, t3, t4

  # far branch over a large gap
  beqz zero, far
  fm_fail 15

fail_beq:
fail_bne:
fail_blt:
fail_bge:
fail_bltu:
fail_bgeu:
  fm_fail 16

leaf:
  addi a3, a3, 0x11
  jr ra

leaf_t2:
  addi a3, a3, 0x11
  jr t2

  .skip 3000
far:
  lui t0, 0x12345
  auipc t1, 0x1
  auipc t2, 0xfffff
  sub t3, t1, t2
  mv ra, s11
  li a0, 0
  ret
