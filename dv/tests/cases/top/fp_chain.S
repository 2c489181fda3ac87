# Producer and consumer pairs of floating-point instructions with loads,
# stores, the ALU, the multiply pipe, the NLU and the reduction network, on
# every core of cluster 0 and of the last cluster at once
#include "fm_test.h"
#include "fp_common.inc"

  .equ STUBS, 6

  .text
  .globl main
main:
  call vector_identity
  call vector_barrier_setup
  call vector_fill_pool
  call fp_fill_pool
  call vector_fill_registers

  # Pairs at LMUL 8 and 4 overlap in the lanes, and LMUL 1 and 2 chain on
  # fewer groups
  li a6, 3
  call run_pipes
  li a6, 2
  call run_pipes
  li a6, 1
  call run_pipes
  li a6, 0
  call run_pipes
  call vector_signature
  j vector_finish

# Every ordered pair of producer and consumer at SEW 32 and LMUL code a6:
# read after write (producer writes v8, consumer reads it), write after read
# (consumer reads v8, producer overwrites it at once) and write after write.
# Each result goes to the ring with a chained store.
run_pipes:
  addi sp, sp, -16
  sw ra, 12(sp)
  call vector_reload
  li s11, 0x10
  or s11, s11, a6
  vsetvl t0, zero, s11
  andi t1, s5, 1
  sub a7, t0, t1
  vsetvl t0, a7, s11
  rand
  andi t1, s5, VEC_POOL_BYTES - 4
  add t1, t1, s4
  lw a1, VEC_POOL(t1)
  la s9, table_producer
  la s10, table_consumer

  # read after write
  li s7, 0
1:
  li t3, 0
2:
  slli t0, s7, 3
  add t0, t0, s9
  jalr t0
  slli t0, t3, 3
  add t0, t0, s10
  jalr t0
  ring_store 32, 16
  addi t3, t3, 1
  li t0, STUBS
  blt t3, t0, 2b
  addi s7, s7, 1
  blt s7, t0, 1b

  # write after read
  li s7, 0
3:
  li t3, 0
4:
  slli t0, s7, 3
  add t0, t0, s10
  jalr t0
  slli t0, t3, 3
  add t0, t0, s9
  jalr t0
  ring_store 32, 8
  ring_store 32, 16
  addi t3, t3, 1
  li t0, STUBS
  blt t3, t0, 4b
  addi s7, s7, 1
  blt s7, t0, 3b

  # write after write
  li s7, 0
5:
  li t3, 0
6:
  slli t0, s7, 3
  add t0, t0, s9
  jalr t0
  slli t0, t3, 3
  add t0, t0, s9
  jalr t0
  ring_store 32, 8
  addi t3, t3, 1
  li t0, STUBS
  blt t3, t0, 6b
  addi s7, s7, 1
  blt s7, t0, 5b

  lw ra, 12(sp)
  addi sp, sp, 16
  ret

  .balign 16
table_producer:
  .balign 8
  vadd.vv v8, v24, v16
  ret
  .balign 8
  vfmul_vv 8, 24, 16
  ret
  .balign 8
  vfexp_vx 8, 24, 11
  ret
  .balign 8
  vle32.v v8, (a2)
  ret
  .balign 8
  vfredsum_vs 8, 24, 16
  ret
  .balign 8
  vfcvt_f32_bf16 8, 24
  ret

  .balign 16
table_consumer:
  .balign 8
  vfadd_vv 16, 8, 24
  ret
  .balign 8
  vand.vv v16, v8, v24
  ret
  .balign 8
  vfgelu_v 16, 8
  ret
  .balign 8
  vse32.v v8, (a3)
  ret
  .balign 8
  vfredmax_vs 16, 8, 24
  ret
  .balign 8
  vfdot4e4_vv 16, 8, 24
  ret
