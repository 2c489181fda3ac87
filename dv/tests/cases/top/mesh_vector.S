# Remote vector loads and stores from every core of every cluster, each chained
# into a consumer, a gather over all clusters and L2, and a restart from vstart
#include "fm_test.h"
#include "top_macros.inc"

  .equ UNIT_OFFSET, 0x1000
  .equ INDEXED_OFFSET, 0x2000
  .equ L2_STRIDED, FM_L2_BASE + 0x4000
  .equ ROW_BYTES, 64
  .equ HART_BYTES, 512
  .equ ERROR_ADDRESS, 0xA0000000

  .text
  .globl main
main:
  call mesh_identity
  call mesh_barrier_setup
  li t0, 16
  vsetvli s10, t0, e32, m2, ta, ma

  # s5 next cluster's unit-stride slot, s6 its indexed slot, s7 our L2 slot,
  # s8 our output rows
  addi t0, s0, 1
  remu t0, t0, s2
  slli t0, t0, 24
  slli t1, s3, 8
  add t0, t0, t1
  li t1, FM_TCDM_BASE + UNIT_OFFSET
  add s5, t0, t1
  li t1, FM_TCDM_BASE + INDEXED_OFFSET
  add s6, t0, t1
  li t0, HART_BYTES
  mul t1, t0, s3
  li s7, L2_STRIDED
  add s7, s7, t1
  la s8, vec_rows
  add s8, s8, t1

  # v8 is the ramp plus hart << 16, v12 the reversed byte offsets
  la t0, vec_ramp
  vle32.v v12, (t0)
  slli t1, s3, 16
  vadd.vx v8, v12, t1
  addi t1, s10, -1
  vrsub.vx v12, v12, t1
  vsll.vi v12, v12, 2

  # remote stores: unit-stride, strided into L2, indexed in reverse
  vse32.v v8, (s5)
  li t0, 8
  vsse32.v v8, (s7), t0
  vsuxei32.v v8, (s6), v12

  # read each back and chain a consumer behind the load
  vle32.v v16, (s5)
  vadd.vv v24, v16, v8
  vse32.v v24, (s8)
  li t0, 8
  vlse32.v v16, (s7), t0
  li t1, 0x5a5a
  vxor.vx v24, v16, t1
  addi t0, s8, ROW_BYTES
  vse32.v v24, (t0)
  vle32.v v16, (s6)
  li t1, 3
  vmul.vx v24, v16, t1
  addi t0, s8, 2 * ROW_BYTES
  vse32.v v24, (t0)
  addi t0, s10, -1
  slli t0, t0, 2
  add t0, t0, s5
  li t1, -4
  vlse32.v v16, (t0), t1
  vadd.vv v24, v16, v8
  addi t0, s8, 3 * ROW_BYTES
  vse32.v v24, (t0)

  call mesh_host_barrier

  # gather over every cluster and L2 with offsets the host wrote for us
  la t0, vec_index
  slli t1, s3, 6
  add t0, t0, t1
  vle32.v v4, (t0)
  li t0, FM_TCDM_BASE
  vluxei32.v v16, (t0), v4
  vadd.vi v24, v16, 1
  addi t0, s8, 4 * ROW_BYTES
  vse32.v v24, (t0)

  # a load whose middle element gets an error response: the handler moves the
  # base and the load restarts from vstart
  la t0, vec_trap_handler
  csrw mtvec, t0
  srli t0, s10, 1
  slli t0, t0, 2
  li a5, ERROR_ADDRESS
  sub a5, a5, t0
  vle32.v v16, (a5)
  vadd.vv v24, v16, v8
  addi t0, s8, 5 * ROW_BYTES
  vse32.v v24, (t0)
  la t0, fm_unexpected_trap
  csrw mtvec, t0

  call mesh_host_barrier
  bnez s3, mesh_park
  li a0, 0
  j fm_exit

  .align 2
vec_trap_handler:
  la t0, vec_traps
  slli t1, s3, 4
  add t0, t0, t1
  csrr t1, mcause
  sw t1, 0(t0)
  csrr t1, mtval
  sw t1, 4(t0)
  csrr t1, vstart
  sw t1, 8(t0)
  la a5, vec_alternate
  mret

#include "mesh_common.inc"

  .data
  .align 6
vec_ramp:
  .set value, 0
  .rept 16
  .word value
  .set value, value + 1
  .endr
vec_alternate:
  .set value, 0x7000
  .rept 16
  .word value
  .set value, value + 1
  .endr
  .globl vec_index
vec_index:
  .zero 64 * 16
  .globl vec_index_end
vec_index_end:
  .globl vec_result
vec_result:
  .globl vec_traps
vec_traps:
  .zero 16 * 16
  .globl vec_rows
vec_rows:
  .zero HART_BYTES * 16
  .globl vec_result_end
vec_result_end:
