# One hart's scalar and vector accesses to one word, in every kind of memory
#include "fm_test.h"

  .equ WORDS, 32
  .equ WORD_STEP, 68
  .equ REMOTE_BASE, FM_TCDM_BASE + FM_TCDM_STRIDE + 0x2000
  .equ LOCAL_VECTOR, FM_TCDM_BASE + 0x3000

  .text
  .globl main
main:
  mv s11, ra
  csrr t0, mhartid
  bnez t0, park
  li s9, 0

  la a0, order_dram
  call store_store_load
  li a0, FM_L2_BASE + 0x8000
  call store_store_load
  li a0, REMOTE_BASE
  call store_store_load

  li a0, LOCAL_VECTOR
  call vector_overlap
  la a0, order_dram_vector
  call vector_overlap
  li a0, REMOTE_BASE + 0x800
  call vector_overlap

  la t0, order_errors
  sw s9, 0(t0)
  mv a0, s9
  mv ra, s11
  ret

park:
  wfi
  j park

# For WORDS words from a0: two stores and a load of one word, then a byte
# store into it and a load of the whole word
store_store_load:
  li t4, WORDS
  li t5, 0x5A000000
  add t5, t5, a0
1:
  sw t5, 0(a0)
  addi t6, t5, 1
  sw t6, 0(a0)
  lw t1, 0(a0)
  beq t1, t6, 2f
  addi s9, s9, 1
2:
  sb t4, 1(a0)
  lw t1, 0(a0)
  li t2, -0xFF01
  and t2, t6, t2
  slli t3, t4, 8
  or t2, t2, t3
  beq t1, t2, 3f
  addi s9, s9, 1
3:
  addi a0, a0, WORD_STEP
  addi t5, t5, 0x10
  addi t4, t4, -1
  bnez t4, 1b
  ret

# Eight words at a0: a vector store and a load one word further, a load and a
# store one word further, and a store with a scalar load right behind it
vector_overlap:
  li t0, 0x7E57
  sw t0, 32(a0)
  li t0, 8
  vsetvli zero, t0, e32, m2, ta, ma
  la t1, order_vector
  vle32.v v2, (t1)
  vadd.vx v8, v2, t0

  vse32.v v2, (a0)
  addi t1, a0, 4
  vle32.v v4, (t1)
  la t3, order_scratch
  vse32.v v4, (t3)
  la t1, order_vector
  li t4, 7
4:
  lw t2, 4(t1)
  lw t5, 0(t3)
  beq t2, t5, 5f
  addi s9, s9, 1
5:
  addi t1, t1, 4
  addi t3, t3, 4
  addi t4, t4, -1
  bnez t4, 4b
  lw t5, 0(t3)
  li t2, 0x7E57
  beq t2, t5, 6f
  addi s9, s9, 1
6:

  vle32.v v6, (a0)
  addi t1, a0, 4
  vse32.v v8, (t1)
  la t3, order_scratch
  vse32.v v6, (t3)
  la t1, order_vector
  li t4, 8
7:
  lw t2, 0(t1)
  lw t5, 0(t3)
  beq t2, t5, 8f
  addi s9, s9, 1
8:
  addi t1, t1, 4
  addi t3, t3, 4
  addi t4, t4, -1
  bnez t4, 7b

  vse32.v v8, (a0)
  lw t1, 0(a0)
  lw t2, 28(a0)
  la t3, order_vector
  lw t4, 0(t3)
  addi t4, t4, 8
  beq t1, t4, 9f
  addi s9, s9, 1
9:
  lw t4, 28(t3)
  addi t4, t4, 8
  beq t2, t4, 10f
  addi s9, s9, 1
10:
  ret

  .data
  .align 6
order_vector:
  .word 0x11111111, 0x22222222, 0x33333333, 0x44444444
  .word 0x55555555, 0x66666666, 0x77777777, 0x88888888
order_scratch:
  .zero 32

  .align 6
  .globl order_result
order_result:
order_errors:
  .zero 16
order_dram:
  .zero WORDS * WORD_STEP
  .align 6
order_dram_vector:
  .zero 64
  .globl order_result_end
order_result_end:
