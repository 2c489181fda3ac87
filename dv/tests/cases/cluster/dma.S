# fm-test: qemu=none
# DMA descriptors in one, two and three dimensions, their IDs and status,
# and the error completions of bad descriptors
#include "fm_test.h"

  .equ DST, FM_TCDM_BASE + 0x1000

  .text
  .globl main
main:
  mv s11, ra
  li t0, FM_EBP_EVT_MASK
  li t1, FM_EVT_DMA
  sw t1, 0(t0)

  # 1D: 64 bytes DRAM to shared memory
  la a0, source
  li a1, DST
  li a2, 64
  li a3, 0
  li a4, 1
  li a5, 0
  li a6, 1
  call dma_run
  fm_check a0, 0, 1
  fm_check a1, FM_DMA_DONE, 2
  li t0, DST
  lw t1, 60(t0)
  fm_check t1, 0x3f3e3d3c, 3

  # 2D: four rows of 8 bytes with source stride 16 and destination stride 8
  la a0, source
  li a1, DST + 0x100
  li a2, 8
  li a3, 16 | (8 << 16)
  li a4, 4
  li a5, 0
  li a6, 1
  call dma_run
  fm_check a0, 1, 4
  li t0, DST + 0x100
  lw t1, 8(t0)
  fm_check t1, 0x13121110, 5
  lw t1, 28(t0)
  fm_check t1, 0x37363534, 6

  # 3D: two planes of two rows of 4 bytes into L2
  la a0, source
  li a1, FM_L2_BASE + 0x200
  li a2, 4
  li a3, 8 | (4 << 16)
  li a4, 2
  li a5, 32 | (16 << 16)
  li a6, 2
  call dma_run
  fm_check a0, 2, 7
  li t0, FM_L2_BASE + 0x200
  lw t1, 4(t0)
  fm_check t1, 0x0b0a0908, 8
  lw t1, 16(t0)
  fm_check t1, 0x23222120, 9
  lw t1, 20(t0)
  fm_check t1, 0x2b2a2928, 10

  # misaligned length and an unmapped source complete with error
  la a0, source
  li a1, DST
  li a2, 6
  li a3, 0
  li a4, 1
  li a5, 0
  li a6, 1
  call dma_run
  fm_check a1, FM_DMA_ERROR, 11
  li a0, 0x0f000000
  li a1, DST
  li a2, 16
  call dma_run
  fm_check a0, 4, 12
  fm_check a1, FM_DMA_ERROR, 13

  # IDs wrap after eight pushes
  li s0, 0
4:
  la a0, source
  li a1, DST
  li a2, 4
  li a3, 0
  li a4, 1
  li a5, 0
  li a6, 1
  call dma_run
  addi s0, s0, 1
  li t0, 4
  bne s0, t0, 4b
  fm_check a0, 0, 14

  li t0, FM_DMA_STATUS
  lw t1, 0(t0)
  fm_check t1, 0, 15

  mv ra, s11
  li a0, 0
  ret

# Run one descriptor: a0 source, a1 destination, a2 length, a3 strides of the
# inner dimension (source low half, destination high half), a4 inner count,
# a5 outer strides, a6 outer count. Returns the ID in a0 and the status in a1.
dma_run:
  li t0, FM_DMA_SRC
  sw a0, 0(t0)
  li t0, FM_DMA_DST
  sw a1, 0(t0)
  li t0, FM_DMA_LENGTH
  sw a2, 0(t0)
  slli t1, a3, 16
  srli t1, t1, 16
  li t0, FM_DMA_SRC_STRIDE1
  sw t1, 0(t0)
  srli t1, a3, 16
  li t0, FM_DMA_DST_STRIDE1
  sw t1, 0(t0)
  li t0, FM_DMA_COUNT1
  sw a4, 0(t0)
  slli t1, a5, 16
  srli t1, t1, 16
  li t0, FM_DMA_SRC_STRIDE2
  sw t1, 0(t0)
  srli t1, a5, 16
  li t0, FM_DMA_DST_STRIDE2
  sw t1, 0(t0)
  li t0, FM_DMA_COUNT2
  sw a6, 0(t0)
  li t0, FM_DMA_PUSH
  lw a0, 0(t0)
  li t0, FM_EBP_EVT_WAIT
  lw t1, 0(t0)
  li t0, FM_EBP_EVT_STATUS
  li t1, FM_EVT_DMA
  sw t1, 0(t0)
  slli t1, a0, 2
  li t0, FM_DMA_DESC_STATUS(0)
  add t0, t0, t1
  lw a1, 0(t0)
  ret

  .data
  .align 6
source:
  .byte 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15
  .byte 16, 17, 18, 19, 20, 21, 22, 23, 24, 25, 26, 27, 28, 29, 30, 31
  .byte 32, 33, 34, 35, 36, 37, 38, 39, 40, 41, 42, 43, 44, 45, 46, 47
  .byte 48, 49, 50, 51, 52, 53, 54, 55, 56, 57, 58, 59, 60, 61, 62, 63
