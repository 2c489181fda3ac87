# Every lane of cluster 0, its DMA and the network interface on bank 0 at
# once, with AMOs and LR/SC racing a DMA write on one word
#include "fm_test.h"
#include "top_macros.inc"

  .option arch, +a

  .equ NI_OFFSET, 0x1000
  .equ VECTOR_OFFSET, 0x5000
  .equ NI_WORDS, 8
  .equ DMA_WORDS, 16
  .equ INCREMENTS, 32
  .equ ROW_BYTES, 64

  .text
  .globl main
main:
  call mesh_identity
  call mesh_barrier_setup

  # s5 bank-0 stride of the build (32 or 16 banks), s6 the contended word
  slli s5, s2, 5
  li s6, FM_TCDM_BASE
  bnez s3, 1f
  sw zero, 0(s6)
1:
  call mesh_host_barrier
  bnez s0, remote

  # core 0 starts the DMA writes into bank 0 before it joins the race
  bnez s1, 2f
  call dma_setup
  la t1, bank_source
  li t0, FM_DMA_SRC
  sw t1, 0(t0)
  add t1, s6, s5
  li t0, FM_DMA_DST
  sw t1, 0(t0)
  li t0, FM_DMA_LENGTH
  li t1, 4
  sw t1, 0(t0)
  li t0, FM_DMA_SRC_STRIDE1
  sw t1, 0(t0)
  li t0, FM_DMA_DST_STRIDE1
  sw s5, 0(t0)
  li t0, FM_DMA_COUNT1
  li t1, DMA_WORDS
  sw t1, 0(t0)
  li t0, FM_DMA_PUSH
  lw s9, 0(t0)
  bltz s9, dma_refused
2:

  # every lane of every core strides through bank 0
  li t0, 8
  vsetvli s7, t0, e32, m1, ta, ma
  la t0, bank_ramp
  vle32.v v8, (t0)
  slli t1, s1, 16
  vadd.vx v8, v8, t1
  mul t0, s7, s5
  mul t0, t0, s1
  li t1, FM_TCDM_BASE + VECTOR_OFFSET
  add s8, t0, t1
  vsse32.v v8, (s8), s5
  vlse32.v v16, (s8), s5
  vadd.vv v24, v16, v8
  la t0, bank_rows
  li t1, ROW_BYTES
  mul t1, t1, s1
  add t0, t0, t1
  vse32.v v24, (t0)

  # increments of the contended word, AMOs on even cores and LR/SC on odd
  # ones, each logging the value it wrote
  la s8, bank_log
  li t0, 4 * INCREMENTS
  mul t0, t0, s1
  add s8, s8, t0
  li s7, INCREMENTS
  andi t0, s1, 1
  bnez t0, 4f
3:
  # core 0 pushes the write of the contended word halfway through its own
  # increments, so that it lands in the middle of the race
  bnez s1, 9f
  li t0, INCREMENTS / 2
  bne s7, t0, 9f
  call dma_setup
  la t1, bank_dma_word
  li t0, FM_DMA_SRC
  sw t1, 0(t0)
  li t0, FM_DMA_DST
  sw s6, 0(t0)
  li t0, FM_DMA_PUSH
  lw s10, 0(t0)
  bltz s10, dma_refused
9:
  li t1, 1
  amoadd.w t2, t1, (s6)
  addi t2, t2, 1
  sw t2, 0(s8)
  addi s8, s8, 4
  addi s7, s7, -1
  bnez s7, 3b
  j 5f
4:
  lr.w t1, (s6)
  addi t2, t1, 1
  sc.w t3, t2, (s6)
  bnez t3, 4b
  sw t2, 0(s8)
  addi s8, s8, 4
  addi s7, s7, -1
  bnez s7, 4b
5:

  # core 0 waits for both descriptors
  bnez s1, done
  li t0, FM_DMA_STATUS
6:
  lw t1, 0(t0)
  bnez t1, 6b
  slli t0, s9, 2
  li t1, FM_DMA_DESC_STATUS(0)
  add t0, t0, t1
  lw t2, 0(t0)
  fm_check t2, FM_DMA_DONE, 3
  slli t0, s10, 2
  li t1, FM_DMA_DESC_STATUS(0)
  add t0, t0, t1
  lw t2, 0(t0)
  fm_check t2, FM_DMA_DONE, 4
  j done

  # the other clusters store and load their words of bank 0 through the NI
remote:
  sub t0, s3, s2
  li t1, NI_WORDS
  mul t0, t0, t1
  mul t0, t0, s5
  li t1, FM_TCDM_BASE + NI_OFFSET
  add s8, t0, t1
  li s7, 0
7:
  mul t0, s7, s5
  add t0, t0, s8
  slli t1, s3, 16
  or t1, t1, s7
  sw t1, 0(t0)
  addi s7, s7, 1
  li t2, NI_WORDS
  bltu s7, t2, 7b
  li s7, 0
8:
  mul t0, s7, s5
  add t0, t0, s8
  lw t2, 0(t0)
  slli t1, s3, 16
  or t1, t1, s7
  fm_check_reg t2, t1, 5
  addi s7, s7, 1
  li t0, NI_WORDS
  bltu s7, t0, 8b

done:
  call mesh_host_barrier
  bnez s3, mesh_park

  # hart 0 copies the DMA-written words and the contended word out
  la t0, bank_copy
  add t1, s6, s5
  li t2, DMA_WORDS
10:
  lw t3, 0(t1)
  sw t3, 0(t0)
  add t1, t1, s5
  addi t0, t0, 4
  addi t2, t2, -1
  bnez t2, 10b
  lw t3, 0(s6)
  la t0, bank_final
  sw t3, 0(t0)
  li a0, 0
  j fm_exit

dma_refused:
  fm_fail 2

dma_setup:
  dma_single_row
  li t0, FM_DMA_LENGTH
  li t1, 4
  sw t1, 0(t0)
  ret

#include "mesh_common.inc"

  .data
  .align 6
bank_ramp:
  .set value, 0
  .rept 8
  .word value
  .set value, value + 1
  .endr
  .globl bank_dma_word
bank_dma_word:
  .word 0x40000000
  .align 6
  .globl bank_source
bank_source:
  .zero 4 * DMA_WORDS
  .globl bank_source_end
bank_source_end:
  .globl bank_result
bank_result:
  .globl bank_rows
bank_rows:
  .zero ROW_BYTES * 4
  .globl bank_copy
bank_copy:
  .zero 4 * DMA_WORDS
  .globl bank_result_end
bank_result_end:
  .globl bank_log
bank_log:
  .zero 4 * INCREMENTS * 4
  .globl bank_final
bank_final:
  .word 0
