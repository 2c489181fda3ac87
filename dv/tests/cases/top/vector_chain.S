# Producer and consumer pairs across the vector pipes, and overlapping vector
# accesses while every core and the DMA work on the same banks
#include "fm_test.h"
#include "vector_common.inc"

  .equ HOT_STORE_LOAD, 0x1000
  .equ HOT_LOAD_STORE, 0x1200
  .equ HOT_ONE_BANK, 0x1400
  .equ CONTENTION_ROUNDS, 24
  .equ ONE_BANK_ELEMENTS, 16
  .equ DMA_BLOCKS, 4
  .equ DMA_BLOCK_BYTES, 1024
  .equ DMA_ROWS, 4
  .equ STUBS, 5

  .text
  .globl main
main:
  call vector_identity
  call vector_barrier_setup
  call vector_fill_pool
  call vector_fill_registers

  # the overlapping loads read past what was stored, so the areas start zeroed
  li a0, HOT_STORE_LOAD
  add a0, a0, s4
  li t2, VEC_REGION_BYTES - HOT_STORE_LOAD
  vsetvli t0, zero, e8, m8, tu, mu
  vmv.v.i v8, 0
1:
  vsetvli t0, t2, e8, m8, tu, mu
  vse8.v v8, (a0)
  add a0, a0, t0
  sub t2, t2, t0
  bnez t2, 1b

  la t0, vec_bank_row
  lw s8, 0(t0)

  # SEW 16 throughout, so that every pipe takes part. Pairs at LMUL 8 and 4
  # overlap in the lanes, and LMUL 1 and 2 chain on fewer groups.
  li a6, 3
  call run_pipes
  li a6, 2
  call run_pipes
  li a6, 1
  call run_pipes
  li a6, 0
  call run_pipes

  # every core of the cluster starts the contention phase together
  li t0, FM_EBP_BAR_ARRIVE(1)
  sw zero, 0(t0)
  li a0, FM_EVT_BARRIER(1)
  call vector_wait_event
  call run_contention
  call vector_signature
  j vector_finish

# Every ordered pair of the ALU, multiply, NLU and load-store pipes and the
# reduction network at SEW 16 and LMUL code a6: read after write (producer
# writes v8, consumer reads it), write after read (consumer reads v8, producer
# overwrites it at once) and write after write. Each result goes to the ring
# with a chained store.
run_pipes:
  addi sp, sp, -16
  sw ra, 12(sp)
  call vector_reload
  li s11, 0x08
  or s11, s11, a6
  vsetvl t0, zero, s11
  andi t1, s5, 1
  sub a7, t0, t1
  vsetvl t0, a7, s11
  rand
  mv a1, s5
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
  ring_store 16, 16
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
  ring_store 16, 8
  ring_store 16, 16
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
  ring_store 16, 8
  addi t3, t3, 1
  li t0, STUBS
  blt t3, t0, 6b
  addi s7, s7, 1
  blt s7, t0, 5b

  lw ra, 12(sp)
  addi sp, sp, 16
  ret

# A vector store then an overlapping load, a load then an overlapping store,
# and a strided store and load that put every element on one bank. Every
# core's one-bank area starts on the same bank, and the unit-stride accesses
# cover every bank. Core 0 keeps the DMA writing the cluster's first 4 KiB:
# it pushes a copy every round and waits for the one of two rounds before.
run_contention:
  addi sp, sp, -16
  sw ra, 12(sp)
  li s7, CONTENTION_ROUNDS
  li s9, 0
  li s10, 0
1:
  bnez s1, 2f
  call dma_push
  li t0, CONTENTION_ROUNDS - 2
  bgt s7, t0, 2f
  srli a0, s9, 16
  call dma_wait
2:
  vsetvli t0, zero, e32, m8, tu, mu
  rand
  andi t2, s5, 0x3C
  li a2, HOT_STORE_LOAD
  add a2, a2, s4
  vse32.v v16, (a2)
  add t1, a2, t2
  vle32.v v8, (t1)
  ring_store 32, 8

  li a2, HOT_LOAD_STORE
  add a2, a2, s4
  vle32.v v8, (a2)
  add t1, a2, t2
  vse32.v v24, (t1)
  ring_store 32, 8
  vadd.vi v16, v16, 1
  vxor.vv v24, v24, v16

  li t0, ONE_BANK_ELEMENTS
  vsetvli t0, t0, e32, m8, tu, mu
  li a2, HOT_ONE_BANK
  add a2, a2, s4
  vsse32.v v16, (a2), s8
  vlse32.v v8, (a2), s8
  ring_store 32, 8
  # ring_store leaves t0 as scratch, so set the count again. With t0 left
  # over, vl would be VLMAX (32 at VLEN 256) and the load would read words
  # past the one-bank area that no core has written.
  li t0, ONE_BANK_ELEMENTS
  vsetvli t0, t0, e8, m1, tu, mu
  addi t1, a2, 1
  vsse8.v v24, (t1), s8
  vlse32.v v8, (a2), s8, v0.t
  vsetvli t0, t0, e32, m8, tu, mu
  ring_store 32, 8

  addi s7, s7, -1
  bnez s7, 1b

  bnez s1, 3f
  srli a0, s9, 8
  call dma_wait
  mv a0, s9
  call dma_wait
  slli t0, s0, 2
  la t1, vec_dma_polls
  add t1, t1, t0
  sw s10, 0(t1)
3:
  lw ra, 12(sp)
  addi sp, sp, 16
  ret

# Pushes a copy of DMA_ROWS rows of DRAM into one 1 KiB of the cluster's
# first 4 KiB, which no core reads, and shifts its ID into s9
dma_push:
  andi t2, s7, DMA_BLOCKS - 1
  li t0, DMA_ROWS * DMA_BLOCK_BYTES
  mul t0, t0, t2
  la a0, vec_dma_source
  add a0, a0, t0
  slli t0, t2, 10
  li a1, FM_TCDM_BASE
  add a1, a1, t0
  slli t0, s0, 24
  add a1, a1, t0
  li t0, FM_DMA_SRC
  sw a0, 0(t0)
  li t0, FM_DMA_DST
  sw a1, 0(t0)
  li t0, FM_DMA_LENGTH
  li t1, DMA_BLOCK_BYTES
  sw t1, 0(t0)
  li t0, FM_DMA_SRC_STRIDE1
  sw t1, 0(t0)
  li t0, FM_DMA_DST_STRIDE1
  sw zero, 0(t0)
  li t0, FM_DMA_SRC_STRIDE2
  sw zero, 0(t0)
  li t0, FM_DMA_DST_STRIDE2
  sw zero, 0(t0)
  li t1, DMA_ROWS
  li t0, FM_DMA_COUNT1
  sw t1, 0(t0)
  li t1, 1
  li t0, FM_DMA_COUNT2
  sw t1, 0(t0)
  li t0, FM_DMA_PUSH
  lw t1, 0(t0)
  bltz t1, dma_failed
  slli s9, s9, 8
  or s9, s9, t1
  ret

# Waits until the copy with the ID in a0 bits 7:0 has left the pending state
# and fails the test unless it is done. Pending answers are counted in s10,
# and the harness reads the count to tell that the copies overlapped.
dma_wait:
  andi t1, a0, 0xFF
  slli t1, t1, 2
  li t0, FM_DMA_DESC_STATUS(0)
  add t0, t0, t1
1:
  lw t1, 0(t0)
  bnez t1, 2f
  addi s10, s10, 1
  j 1b
2:
  li t0, FM_DMA_DONE
  bne t1, t0, dma_failed
  ret

dma_failed:
  li a0, 3
  j fm_exit

  .balign 16
table_producer:
  .balign 8
  vadd.vv v8, v24, v16
  ret
  .balign 8
  vmul.vv v8, v24, v16
  ret
  .balign 8
  vgelu_v 8, 24
  ret
  .balign 8
  vle16.v v8, (a2)
  ret
  .balign 8
  vredsum.vs v8, v24, v16
  ret

  .balign 16
table_consumer:
  .balign 8
  vxor.vv v16, v8, v24
  ret
  .balign 8
  vmacc.vv v16, v8, v24
  ret
  .balign 8
  vexp_vx 16, 8, 11
  ret
  .balign 8
  vse16.v v8, (a3)
  ret
  .balign 8
  vredmaxu.vs v16, v8, v24
  ret

  .data
  .balign 4
# Bytes from one word to the next on the same bank, written by the harness
  .globl vec_bank_row
vec_bank_row:
  .word 0

# Pending answers per cluster, for the harness only
  .balign 4
  .globl vec_dma_polls
vec_dma_polls:
  .zero 16

  .section .bss
  .balign 64
vec_dma_source:
  .zero DMA_BLOCKS * DMA_ROWS * DMA_BLOCK_BYTES
