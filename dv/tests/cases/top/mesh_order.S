# Words stored by one cluster and loaded by the next, two in DRAM and one in
# the reader's shared memory. Core 0 of cluster c writes the words of pair c,
# core 1 of cluster c + 1 reads them.
#include "fm_test.h"
#include "top_macros.inc"

  .option arch, +a

  .equ ROUNDS, 32
  .equ FLAG_OFFSET, 0x0400
  .equ FLAG_STORED, 0
  .equ FLAG_FENCED, 4
  .equ FLAG_ACK, 8
  .equ SHARED_WORD, 16
  .equ PAIR_BYTES, 64

  .text
  .globl main
main:
  call mesh_identity
  call mesh_barrier_setup

  # flags of our own cluster start at zero
  bnez s1, 1f
  li t0, FM_TCDM_BASE + FLAG_OFFSET
  slli t1, s0, 24
  add t0, t0, t1
  sw zero, FLAG_STORED(t0)
  sw zero, FLAG_FENCED(t0)
  sw zero, FLAG_ACK(t0)
  sw zero, SHARED_WORD(t0)
1:
  call mesh_host_barrier

  # s5 round, s6 stored word, s7 racing word, s8 delays of our pair
  li t0, 2
  bgeu s1, t0, order_done
  mv t2, s0
  beqz s1, 2f
  add t2, s0, s2
  addi t2, t2, -1
  remu t2, t2, s2
2:
  li t0, PAIR_BYTES
  mul t0, t0, t2
  la s6, order_fenced
  add s6, s6, t0
  la s7, order_racing
  add s7, s7, t0
  la s8, order_delays
  li t0, 4 * ROUNDS
  mul t0, t0, t2
  add s8, s8, t0
  li s5, 0
  bnez s1, reader

# Writer: racing stores, flag, fenced store, fence, flag, then wait for the ack
  # s9 flags in the reader's cluster, s10 our ack word
  addi t0, s0, 1
  remu t0, t0, s2
  slli t0, t0, 24
  li s9, FM_TCDM_BASE + FLAG_OFFSET
  add s9, s9, t0
  slli t0, s0, 24
  li s10, FM_TCDM_BASE + FLAG_OFFSET + FLAG_ACK
  add s10, s10, t0
writer:
  slli t0, s5, 2
  add t0, t0, s8
  lw t1, 0(t0)
  srli t1, t1, 16
  call delay
  call round_value
  addi t3, s5, 1
  sw a1, 0(s7)
  sw a1, SHARED_WORD(s9)
  amoswap.w zero, t3, (s9)
  sw a1, 0(s6)
  fence
  addi t0, s9, FLAG_FENCED
  amoswap.w zero, t3, (t0)
1:
  lw t1, 0(s10)
  bne t1, t3, 1b
  addi s5, s5, 1
  li t0, ROUNDS
  bltu s5, t0, writer
  j order_done

# Reader: racing load, wait for the first flag, racing loads, wait for the
# fenced flag, then the loads whose values are guaranteed
reader:
  # s9 our flags, s10 the writer's ack word, s11 our log
  slli t0, s0, 24
  li s9, FM_TCDM_BASE + FLAG_OFFSET
  add s9, s9, t0
  add t0, s0, s2
  addi t0, t0, -1
  remu t0, t0, s2
  slli t1, t0, 24
  li s10, FM_TCDM_BASE + FLAG_OFFSET + FLAG_ACK
  add s10, s10, t1
  la s11, order_log
  li t1, 32 * ROUNDS
  mul t1, t1, t0
  add s11, s11, t1
1:
  slli t0, s5, 2
  add t0, t0, s8
  lw t1, 0(t0)
  slli t1, t1, 16
  srli t1, t1, 16
  call delay
  addi t3, s5, 1
  lw a2, 0(s7)
2:
  lw t1, FLAG_STORED(s9)
  bne t1, t3, 2b
  lw a3, 0(s7)
  lw a6, SHARED_WORD(s9)
3:
  lw t1, FLAG_FENCED(s9)
  bne t1, t3, 3b
  lw a4, 0(s6)
  lw a5, 0(s7)
  lw a7, SHARED_WORD(s9)
  sw a2, 0(s11)
  sw a3, 4(s11)
  sw a4, 8(s11)
  sw a5, 12(s11)
  sw a6, 16(s11)
  sw a7, 20(s11)
  addi s11, s11, 32
  amoswap.w zero, t3, (s10)
  addi s5, s5, 1
  li t0, ROUNDS
  bltu s5, t0, 1b

order_done:
  call mesh_host_barrier
  bnez s3, mesh_park
  li a0, 0
  j fm_exit

# Waits about 2 x t1 cycles. Uses t1.
delay:
  beqz t1, 2f
1:
  addi t1, t1, -1
  bnez t1, 1b
2:
  ret

# Value of round s5 for the pair whose writer is cluster s0 in a1. Uses t0.
round_value:
  slli a1, s0, 24
  slli t0, s5, 8
  or a1, a1, t0
  ori a1, a1, 0x5a
  ret

#include "mesh_common.inc"

  .data
  .align 6
  .globl order_delays
order_delays:
  .zero 4 * 32 * 4
  .globl order_delays_end
order_delays_end:
  .align 6
  .globl order_fenced
order_fenced:
  .zero PAIR_BYTES * 4
  .globl order_racing
order_racing:
  .zero PAIR_BYTES * 4
  .globl order_result
order_result:
order_log:
  .zero 32 * ROUNDS * 4
  .globl order_result_end
order_result_end:
