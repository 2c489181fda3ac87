# fm-test: qemu=none builds=large
# Softmax of 256-element Q7.8 rows: DMA in, two LMUL=8 loads, max, vexp,
# widening sum, vrecmul, stores, DMA out and a host interrupt. Each result
# must lie within 2^-7 of the float64 reference.
#include "fm_test.h"
#include "softmax_rows.inc"

  .equ ROW_BYTES, 512
  .equ TILE, FM_TCDM_BASE

  .text
  .globl main
main:
  mv s11, ra
  li t0, FM_EBP_EVT_MASK
  li t1, FM_EVT_DMA
  sw t1, 0(t0)
  la s0, softmax_inputs
  la s1, softmax_outputs
  la s2, softmax_references
  li s3, SOFTMAX_ROWS

row:
  # DRAM to shared memory
  mv a0, s0
  li a1, TILE
  call dma_copy

  # load the row and find its maximum
  li s4, TILE
  li t0, 128
  vsetvli t0, t0, e16, m8, ta, ma
  vle16.v v8, (s4)
  addi t1, s4, 256
  vle16.v v16, (t1)
  vmax.vv v24, v8, v16
  vredmax.vs v0, v24, v24
  vmv.x.s a1, v0

  # exponentials and their 32-bit sum
  vexp_vx 8, 8, 11
  vexp_vx 16, 16, 11
  vsetivli t0, 1, e32, m1, ta, ma
  vmv.s.x v1, zero
  li t0, 128
  vsetvli t0, t0, e16, m8, ta, ma
  vwredsumu.vs v1, v8, v1
  vwredsumu.vs v1, v16, v1
  vsetivli t0, 1, e32, m1, ta, ma
  vmv.x.s a2, v1

  # normalize and store
  li t0, 128
  vsetvli t0, t0, e16, m8, ta, ma
  vrecmul_vx 8, 8, 12
  vrecmul_vx 16, 16, 12
  vse16.v v8, (s4)
  addi t1, s4, 256
  vse16.v v16, (t1)
  fence

  # shared memory back to DRAM
  li a0, TILE
  mv a1, s1
  call dma_copy

  # compare with the reference
  mv a0, s1
  mv a1, s2
  li a2, 256
1:
  lhu t0, 0(a0)
  lhu t1, 0(a1)
  sub t2, t0, t1
  bgez t2, 2f
  neg t2, t2
2:
  li t3, SOFTMAX_BOUND
  bgt t2, t3, mismatch
  addi a0, a0, 2
  addi a1, a1, 2
  addi a2, a2, -1
  bnez a2, 1b

  addi s0, s0, ROW_BYTES
  addi s1, s1, ROW_BYTES
  addi s2, s2, ROW_BYTES
  addi s3, s3, -1
  bnez s3, row

  # tell the host
  li t0, FM_EBP_HOST_IRQ
  li t1, 1
  sw t1, 0(t0)

  mv ra, s11
  li a0, 0
  ret

mismatch:
  li a0, SOFTMAX_ROWS + 1
  sub a0, a0, s3
  j fm_exit

# One-dimensional DMA of a row from a0 to a1, waiting for its completion event
dma_copy:
  li t0, FM_DMA_SRC
  sw a0, 0(t0)
  li t0, FM_DMA_DST
  sw a1, 0(t0)
  li t0, FM_DMA_LENGTH
  li t1, ROW_BYTES
  sw t1, 0(t0)
  li t1, 1
  li t0, FM_DMA_COUNT1
  sw t1, 0(t0)
  li t0, FM_DMA_COUNT2
  sw t1, 0(t0)
  li t0, FM_DMA_PUSH
  lw t2, 0(t0)
  bltz t2, 3f
  li t0, FM_EBP_EVT_WAIT
  lw t1, 0(t0)
  li t0, FM_EBP_EVT_STATUS
  li t1, FM_EVT_DMA
  sw t1, 0(t0)
  slli t2, t2, 2
  li t0, FM_DMA_DESC_STATUS(0)
  add t0, t0, t2
  lw t1, 0(t0)
  li t0, FM_DMA_DONE
  bne t1, t0, 3f
  ret
3:
  li a0, 100
  j fm_exit

  .data
  .align 6
softmax_outputs:
  .skip 3 * ROW_BYTES
