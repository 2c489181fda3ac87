# Scalar traffic from every core of every cluster into every shared memory, L2 and DRAM
#include "fm_test.h"
#include "top_macros.inc"

  .option arch, +a

  .equ WORDS, 16
  .equ SLOT_OFFSET, 0x1000
  .equ COUNTER_OFFSET, 0x0800
  .equ COUNTER_WORDS, 32
  .equ PRIVATE_WORD, 8
  .equ LRSC_WORD, 24
  .equ LRSC_ROUNDS, 8
  .equ DMA_OFFSET, 0x2000
  .equ DMA_REMOTE_OFFSET, 0x3000
  .equ DMA_BYTES, 512
  .equ L2_SLOTS, FM_L2_BASE + 0x1000
  .equ L2_DMA, FM_L2_BASE + 0x2000
  .equ TARGET_L2, 8
  .equ TARGET_DRAM, 9

  .text
  .globl main
main:
  call mesh_identity
  la t0, mesh_sums
  slli t1, s3, 2
  add t0, t0, t1
  sw zero, 0(t0)

  clear_doorbell_after_reset
  call mesh_barrier_setup

  # counters of our own cluster start from known values
  bnez s1, 2f
  li t0, FM_TCDM_BASE + COUNTER_OFFSET
  slli t1, s0, 24
  add t0, t0, t1
  li t2, COUNTER_WORDS
1:
  sw zero, 0(t0)
  addi t0, t0, 4
  addi t2, t2, -1
  bnez t2, 1b
  li t0, FM_TCDM_BASE + COUNTER_OFFSET
  add t0, t0, t1
  li t1, -1
  sw t1, 16(t0)
  sw t1, 20(t0)
2:
  call mesh_host_barrier

  # every target: the shared memory of each cluster from the next one on,
  # then L2, then DRAM
  li s10, 0
1:
  add s5, s0, s10
  addi s5, s5, 1
  remu s5, s5, s2
  call visit_target
  addi s10, s10, 1
  blt s10, s2, 1b
  li s5, TARGET_L2
  call visit_target
  li s5, TARGET_DRAM
  call visit_target

  # AMOs on the counters of every cluster
  li s5, 0
amo_loop:
  slli t0, s5, 24
  li t1, FM_TCDM_BASE + COUNTER_OFFSET
  add s6, t0, t1
  addi t1, s3, 1
  amoadd.w zero, t1, (s6)
  li t1, 1
  sll t1, t1, s3
  addi t2, s6, 4
  amoor.w zero, t1, (t2)
  addi t2, s6, 20
  not t1, t1
  amoand.w zero, t1, (t2)
  xori t1, s3, 5
  addi t1, t1, -8
  addi t2, s6, 8
  amomax.w zero, t1, (t2)
  addi t2, s6, 16
  amominu.w zero, t1, (t2)
  li t1, 0x01010101
  mul t1, t1, s3
  addi t2, s6, 12
  amoxor.w zero, t1, (t2)

  # a private word: the swap returns zero, the add returns what we swapped in
  slli t2, s3, 2
  add t2, t2, s6
  addi t2, t2, 4 * PRIVATE_WORD
  slli t1, s3, 8
  or t1, t1, s5
  amoswap.w t3, t1, (t2)
  fm_check t3, 0, 10
  li t4, 1
  amoadd.w t3, t4, (t2)
  fm_check_reg t3, t1, 11
  addi s5, s5, 1
  blt s5, s2, amo_loop

  # LR/SC on our own word of the local counters
  li t0, FM_TCDM_BASE + COUNTER_OFFSET + 4 * LRSC_WORD
  slli t1, s0, 24
  add t0, t0, t1
  slli t1, s1, 2
  add s6, t0, t1
  li s7, LRSC_ROUNDS
5:
  lr.w t1, (s6)
  addi t1, t1, 1
  sc.w t2, t1, (s6)
  bnez t2, 5b
  addi s7, s7, -1
  bnez s7, 5b

  # the last core of each cluster moves a block around the mesh by DMA
  addi t0, s2, -1
  bne s1, t0, dma_done
  li s7, DMA_BYTES
  mul s7, s7, s0
  li s8, FM_TCDM_BASE + DMA_OFFSET
  slli t0, s0, 24
  add s8, s8, t0
  addi t0, s0, 1
  remu t0, t0, s2
  slli t0, t0, 24
  li s9, FM_TCDM_BASE + DMA_REMOTE_OFFSET
  add s9, s9, t0
  add s9, s9, s7
  li s10, L2_DMA
  add s10, s10, s7

  la a0, mesh_input
  add a0, a0, s7
  mv a1, s8
  li a2, DMA_BYTES
  call mesh_dma
  fm_check a0, FM_DMA_DONE, 20
  mv a0, s8
  mv a1, s9
  li a2, DMA_BYTES
  call mesh_dma
  fm_check a0, FM_DMA_DONE, 21
  mv a0, s9
  mv a1, s10
  li a2, DMA_BYTES
  call mesh_dma
  fm_check a0, FM_DMA_DONE, 22
  mv a0, s10
  la a1, mesh_output
  add a1, a1, s7
  li a2, DMA_BYTES
  call mesh_dma
  fm_check a0, FM_DMA_DONE, 23
dma_done:

  call mesh_host_barrier
  bnez s3, mesh_park

  # hart 0 collects the counters and every slot into DRAM
  li s5, 0
  la s6, mesh_counters
6:
  slli t0, s5, 24
  li t1, FM_TCDM_BASE + COUNTER_OFFSET
  add t0, t0, t1
  li t2, COUNTER_WORDS
7:
  lw t1, 0(t0)
  sw t1, 0(s6)
  addi t0, t0, 4
  addi s6, s6, 4
  addi t2, t2, -1
  bnez t2, 7b
  addi s5, s5, 1
  blt s5, s2, 6b

  li s5, 0
  la s6, mesh_slot_copy
8:
  slli a0, s5, 24
  li t0, FM_TCDM_BASE + SLOT_OFFSET
  add a0, a0, t0
  mv a1, s6
  li a2, 4 * WORDS
  mul a2, a2, s4
  add s6, s6, a2
  call mesh_dma
  fm_check a0, FM_DMA_DONE, 24
  addi s5, s5, 1
  blt s5, s2, 8b
  li a0, L2_SLOTS
  mv a1, s6
  li a2, 4 * WORDS
  mul a2, a2, s4
  call mesh_dma
  fm_check a0, FM_DMA_DONE, 25

  li a0, 0
  j fm_exit

visit_target:
  mv s11, ra
  mv a0, s5
  call slot_address
  mv s6, a0
  call write_slots
  call check_slots
  mv ra, s11
  ret

# Slot base of this hart in target a0. Returns the address in a0.
slot_address:
  li t0, TARGET_L2
  beq a0, t0, 1f
  li t0, TARGET_DRAM
  beq a0, t0, 2f
  slli a0, a0, 24
  li t0, FM_TCDM_BASE + SLOT_OFFSET
  add a0, a0, t0
  j 3f
1:
  li a0, L2_SLOTS
  j 3f
2:
  la a0, mesh_dram_slots
3:
  li t0, 4 * WORDS
  mul t0, t0, s3
  add a0, a0, t0
  ret

# Word i of the slot of target s5 is (hart << 24 | target << 16 | i << 8 | 0xa5),
# then odd words get their upper half replaced by (hart << 8 | i) and words
# 2 mod 4 their byte 1 by (i ^ 0x55)
slot_value:
  slli a1, s3, 24
  slli t0, s5, 16
  or a1, a1, t0
  slli t0, a2, 8
  or a1, a1, t0
  ori a1, a1, 0xa5
  andi t0, a2, 1
  beqz t0, 1f
  slli a1, a1, 16
  srli a1, a1, 16
  slli t0, s3, 8
  or t0, t0, a2
  slli t0, t0, 16
  or a1, a1, t0
  ret
1:
  andi t0, a2, 3
  beqz t0, 2f
  li t0, 0xffff00ff
  and a1, a1, t0
  xori t0, a2, 0x55
  slli t0, t0, 8
  or a1, a1, t0
2:
  ret

write_slots:
  mv s7, ra
  li a2, 0
1:
  slli t1, s3, 24
  slli t0, s5, 16
  or t1, t1, t0
  slli t0, a2, 8
  or t1, t1, t0
  ori t1, t1, 0xa5
  slli t2, a2, 2
  add t2, t2, s6
  sw t1, 0(t2)
  andi t0, a2, 1
  beqz t0, 2f
  slli t0, s3, 8
  or t0, t0, a2
  sh t0, 2(t2)
  j 3f
2:
  andi t0, a2, 3
  beqz t0, 3f
  xori t0, a2, 0x55
  sb t0, 1(t2)
3:
  addi a2, a2, 1
  li t0, WORDS
  blt a2, t0, 1b

  # store, store, load of one word must return the second store
  li t1, 0x0bad0bad
  sw t1, 0(s6)
  li a2, 0
  call slot_value
  sw a1, 0(s6)
  lw t1, 0(s6)
  fm_check_reg t1, a1, 1
  mv ra, s7
  ret

# Reads the slot back, checks every word and adds it to this hart's sum
check_slots:
  mv s7, ra
  la s8, mesh_sums
  slli t0, s3, 2
  add s8, s8, t0
  lw s9, 0(s8)
  li a2, 0
1:
  call slot_value
  slli t2, a2, 2
  add t2, t2, s6
  lw t1, 0(t2)
  fm_check_reg t1, a1, 2
  slli t0, s9, 5
  srli t2, s9, 27
  or s9, t0, t2
  add s9, s9, t1
  addi a2, a2, 1
  li t0, WORDS
  blt a2, t0, 1b
  sw s9, 0(s8)
  mv ra, s7
  ret

#include "mesh_common.inc"

  .data
  .align 6
  .globl mesh_input
mesh_input:
  .zero 4 * DMA_BYTES
  .globl mesh_input_end
mesh_input_end:
  .globl mesh_result
mesh_result:
mesh_output:
  .zero 4 * DMA_BYTES
mesh_sums:
  .zero 4 * 16
mesh_counters:
  .zero 4 * 4 * COUNTER_WORDS
mesh_dram_slots:
  .zero 4 * WORDS * 16
mesh_slot_copy:
  .zero 5 * 4 * WORDS * 16
  .globl mesh_result_end
mesh_result_end:
