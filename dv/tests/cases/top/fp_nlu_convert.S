# A stream of conversions in the multiply pipe beside a stream of
# exponentials in the NLU, on every core of cluster 0 and of the last
# cluster at once
#include "fm_test.h"
#include "fp_common.inc"

  .equ ROUNDS, 12

  .text
  .globl main
main:
  call vector_identity
  call vector_barrier_setup
  call vector_fill_pool
  call fp_fill_pool
  call vector_fill_registers

  # every LMUL, with vl near VLMAX
  li a6, 0
1:
  call stream
  addi a6, a6, 1
  li t0, 3
  blt a6, t0, 1b
  call vector_signature
  j vector_finish

# ROUNDS rounds at LMUL code a6 (1 to 4). Each round issues every conversion
# and as many exponentials, alternating, into four destination groups, with
# masked ones among them, then stores the groups and moves the sources on.
stream:
  addi sp, sp, -16
  sw ra, 12(sp)
  call vector_reload
  li s11, 0x10
  or s11, s11, a6
  vsetvl t0, zero, s11
  andi t1, s5, 1
  sub a7, t0, t1
  vsetvl t0, a7, s11
  li s7, ROUNDS
2:
  rand
  andi t1, s5, VEC_POOL_BYTES - 4
  add t1, t1, s4
  lw a1, VEC_POOL(t1)
  vfcvt_f32_bf16 4, 16
  vfexp_vx 8, 24, 11
  vfcvt_bf16_f32 12, 24
  vfexp_vx 20, 16, 11
  vfcvt_f32_e4m3 4, 24, 0
  vfexp_vx 8, 16, 11, 0
  vfcvt_e4m3_f32 12, 16
  vfexp_vx 20, 24, 11
  vfcvt_f32_e5m2 4, 16
  vfexp_vx 8, 24, 11
  vfcvt_e5m2_f32 12, 24, 0
  vfexp_vx 20, 16, 11, 0
  vfcvt_f32_i32 4, 24
  vfexp_vx 8, 16, 11
  vfcvt_i32_f32 12, 16
  vfexp_vx 20, 24, 11
  ring_store 32, 4
  ring_store 32, 8
  ring_store 32, 12
  ring_store 32, 20
  # new sources from the results, through both pipes again
  vfcvt_bf16_f32 16, 8
  vfexp_vx 24, 4, 11
  addi s7, s7, -1
  bnez s7, 2b
  lw ra, 12(sp)
  addi sp, sp, 16
  ret
