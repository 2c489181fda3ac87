# fm-test: qemu=compare
# Every RV32C instruction, written with explicit c. mnemonics
#include "fm_test.h"

  .text
  .globl main
main:
  mv s11, ra
  la s0, buffer

  # quadrant 0
  c.addi4spn s1, sp, 4
  c.addi4spn a5, sp, 1020
  li a0, 0x13579bdf
  c.sw a0, 0(s0)
  c.sw a0, 124(s0)
  c.lw a1, 0(s0)
  c.lw a2, 124(s0)

  # quadrant 1
  c.nop
  c.addi a0, -32
  c.addi a0, 31
  c.li a3, -32
  c.li a4, 31
  c.lui a5, 1
  c.lui a5, 0xfffe0
  c.lui t0, 0x1f
  addi t1, sp, 0
  c.addi16sp sp, -512
  c.addi16sp sp, 496
  c.addi16sp sp, 16
  li a0, 0xf000000f
  c.srli a0, 1
  c.srli a0, 31
  li a0, 0xf000000f
  c.srai a0, 4
  c.srai a0, 31
  li a1, 0x12345678
  c.andi a1, -16
  c.andi a1, 15
  li a2, 0x0f0f0f0f
  li a3, 0x00ff00ff
  c.sub a2, a3
  c.xor a2, a3
  c.or a2, a3
  c.and a2, a3
  c.j 1f
  fm_fail 1
1:
  c.jal leaf
  fm_check a4, 0x55, 2
  li a0, 0
  c.beqz a0, 2f
  fm_fail 3
2:
  c.bnez a0, fail
  li a0, 1
  c.bnez a0, 3f
  fm_fail 4
3:
  c.beqz a0, fail

  # quadrant 2
  li a0, 0x80000001
  c.slli a0, 1
  c.slli a0, 31
  c.swsp a1, 0(sp)
  c.swsp a2, 252(sp)
  c.lwsp a3, 0(sp)
  c.lwsp a4, 252(sp)
  c.mv a5, a3
  c.add a5, a4
  la t0, leaf
  c.jalr t0
  la t1, 4f
  c.jr t1
  fm_fail 5
4:
  mv ra, s11
  li a0, 0
  ret

fail:
  fm_fail 6

leaf:
  li a4, 0x55
  c.jr ra

  .data
  .align 2
buffer:
  .skip 128
