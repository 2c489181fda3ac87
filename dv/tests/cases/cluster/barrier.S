# fm-test: qemu=none cores=4
# Four cores store a tile each with vector stores, fence, meet at barrier 0
# and then read their neighbour's tile
#include "fm_test.h"

  .equ TILE_BYTES, 256
  .equ FLAG, FM_TCDM_BASE + 0x8000

  .text
  .globl main
main:
  mv s11, ra
  mv s0, a0
  li t0, FM_EBP_CORE_ID
  lw s1, 0(t0)

  # core 0 sets up the barrier, the others wait for its flag
  li t0, FLAG
  bnez s1, 2f
  li t1, FM_EBP_BAR_MASK(0)
  li t2, 0xf
  sw t2, 0(t1)
  li t2, 1
  sw t2, 0(t0)
  j 3f
2:
  lw t2, 0(t0)
  beqz t2, 2b
3:
  li t0, FM_EBP_EVT_MASK
  li t1, FM_EVT_BARRIER(0)
  sw t1, 0(t0)

  # own tile: bytes of core k are k * 16 + element index
  li t0, 64
  vsetvli t0, t0, e32, m8, ta, ma
  li t1, FM_TCDM_BASE
  slli t2, s1, 8
  add s2, t1, t2
  slli t3, s1, 4
  vmv.v.x v8, t3
  la t4, ramp
  vle32.v v16, (t4)
  vadd.vv v8, v8, v16
  vse32.v v8, (s2)
  fence

  li t0, FM_EBP_BAR_ARRIVE(0)
  sw zero, 0(t0)
  li t0, FM_EBP_EVT_WAIT
  lw t1, 0(t0)
  fm_check t1, FM_EVT_BARRIER(0), 1
  li t0, FM_EBP_EVT_STATUS
  li t1, FM_EVT_BARRIER(0)
  sw t1, 0(t0)
  lw t1, 0(t0)
  fm_check t1, 0, 2

  # neighbour's tile
  addi t0, s1, 1
  andi t0, t0, 3
  slli t1, t0, 8
  li t2, FM_TCDM_BASE
  add t1, t1, t2
  slli t0, t0, 4
  lw t3, 0(t1)
  fm_check_reg t3, t0, 3
  lw t3, 252(t1)
  addi t0, t0, 63
  fm_check_reg t3, t0, 4

  # only core 0 ends the test, after a second barrier
  li t0, FM_EBP_BAR_ARRIVE(0)
  sw zero, 0(t0)
  li t0, FM_EBP_EVT_WAIT
  lw t1, 0(t0)
  bnez s1, 5f
  mv ra, s11
  li a0, 0
  ret
5:
  wfi
  j 5b

  .data
  .align 6
ramp:
  .word 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15
  .word 16, 17, 18, 19, 20, 21, 22, 23, 24, 25, 26, 27, 28, 29, 30, 31
  .word 32, 33, 34, 35, 36, 37, 38, 39, 40, 41, 42, 43, 44, 45, 46, 47
  .word 48, 49, 50, 51, 52, 53, 54, 55, 56, 57, 58, 59, 60, 61, 62, 63
