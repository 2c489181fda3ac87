# DMA on every cluster at once: 1D, 2D and 3D transfers, a full queue, error
# responses and an abort with bursts in flight
#include "fm_test.h"
#include "top_macros.inc"

  .equ BUFFER_A, 0x0000
  .equ BUFFER_B, 0x4000
  .equ SOURCE_BYTES, 8192
  .equ QUEUE_DEPTH, 8
  .equ GATHER_BYTES, 2048
  .equ PLANE_BYTES, 2048
  .equ ABORT_BYTES, 4096
  .equ SLVERR_WINDOW, 0xA0000000
  .equ DECERR_WINDOW, 0xA0001000

  .text
  .globl main
main:
  call mesh_identity
  bnez s1, mesh_park

  # s5 source, s6 and s7 our two buffers in shared memory, s8 result slot
  la s5, dma_source
  li t0, SOURCE_BYTES
  mul t1, t0, s0
  add s5, s5, t1
  slli t0, s0, 24
  li s6, FM_TCDM_BASE + BUFFER_A
  add s6, s6, t0
  li s7, FM_TCDM_BASE + BUFFER_B
  add s7, s7, t0
  la s8, dma_status
  slli t0, s0, 6
  add s8, s8, t0
  li t0, FM_EBP_EVT_MASK
  li t1, FM_EVT_DMA
  sw t1, 0(t0)

  # 1D, DRAM to shared memory
  mv a0, s5
  mv a1, s6
  li a2, SOURCE_BYTES
  call mesh_dma
  fm_check a0, FM_DMA_DONE, 1

  # full queue: eight identical 8 KiB copies to DRAM pushed back to back, so
  # the ninth push comes long before the first copy can complete
  la a0, dma_queue_out
  li t0, SOURCE_BYTES
  mul t0, t0, s0
  add t1, a0, t0
  li t0, FM_DMA_SRC
  sw s6, 0(t0)
  li t0, FM_DMA_DST
  sw t1, 0(t0)
  li t0, FM_DMA_PUSH
  li s10, 0
  li t2, QUEUE_DEPTH + 1
1:
  lw t1, 0(t0)
  bltz t1, 2f
  addi s10, s10, 1
  bltu s10, t2, 1b
  fm_fail 2
2:
  li t0, FM_DMA_STATUS
  lw s11, 0(t0)
  fm_check s10, QUEUE_DEPTH, 3
  sw s11, 0(s8)
  call dma_drain
  li s10, 0
3:
  slli t0, s10, 2
  li t1, FM_DMA_DESC_STATUS(0)
  add t0, t0, t1
  lw t1, 0(t0)
  fm_check t1, FM_DMA_DONE, 4
  addi s10, s10, 1
  li t0, QUEUE_DEPTH
  bltu s10, t0, 3b

  # 2D gather of every other 64-byte row into a packed block
  call dma_clear_dimensions
  mv a0, s5
  mv a1, s7
  li a2, 64
  li t0, FM_DMA_SRC_STRIDE1
  li t1, 128
  sw t1, 0(t0)
  li t0, FM_DMA_DST_STRIDE1
  li t1, 64
  sw t1, 0(t0)
  li t0, FM_DMA_COUNT1
  li t1, GATHER_BYTES / 64
  sw t1, 0(t0)
  call dma_push_wait
  fm_check a0, FM_DMA_DONE, 5

  # 3D scatter into DRAM with the planes in reverse order
  call dma_clear_dimensions
  mv a0, s7
  la a1, dma_plane_out
  li t0, PLANE_BYTES
  mul t0, t0, s0
  add a1, a1, t0
  addi a1, a1, 7 * 256
  li a2, 32
  li t0, FM_DMA_SRC_STRIDE1
  li t1, 64
  sw t1, 0(t0)
  li t0, FM_DMA_DST_STRIDE1
  li t1, 48
  sw t1, 0(t0)
  li t0, FM_DMA_COUNT1
  li t1, 4
  sw t1, 0(t0)
  li t0, FM_DMA_SRC_STRIDE2
  li t1, 256
  sw t1, 0(t0)
  li t0, FM_DMA_DST_STRIDE2
  li t1, -256
  sw t1, 0(t0)
  li t0, FM_DMA_COUNT2
  li t1, 8
  sw t1, 0(t0)
  call dma_push_wait
  fm_check a0, FM_DMA_DONE, 6

  # a read and a write that get error responses
  li a0, SLVERR_WINDOW
  mv a1, s7
  li a2, 256
  call mesh_dma
  fm_check a0, FM_DMA_ERROR, 7
  mv a0, s6
  li a1, DECERR_WINDOW
  li a2, 512
  call mesh_dma
  fm_check a0, FM_DMA_ERROR, 8

  # abort three long reads right after their push
  call dma_clear_dimensions
  mv a0, s5
  mv a1, s7
  li a2, ABORT_BYTES
  dma_addresses
  li t0, FM_DMA_PUSH
  lw s9, 0(t0)
  lw t1, 0(t0)
  lw t1, 0(t0)
  li t0, FM_DMA_STATUS
  lw t1, 0(t0)
  sw t1, 4(s8)
  li t0, FM_DMA_ABORT
  li t1, 1
  sw t1, 0(t0)
  call dma_drain
  li s10, 0
4:
  add t0, s9, s10
  andi t0, t0, 7
  slli t0, t0, 2
  li t1, FM_DMA_DESC_STATUS(0)
  add t0, t0, t1
  lw t1, 0(t0)
  sw t1, 8(s8)
  fm_check t1, FM_DMA_ABORTED, 9
  addi s10, s10, 1
  li t0, 3
  bltu s10, t0, 4b

  # the engine works again after the abort
  mv a0, s5
  mv a1, s7
  li a2, ABORT_BYTES
  call mesh_dma
  fm_check a0, FM_DMA_DONE, 10
  mv a0, s7
  la a1, dma_abort_out
  li t0, ABORT_BYTES
  mul t0, t0, s0
  add a1, a1, t0
  li a2, ABORT_BYTES
  call mesh_dma
  fm_check a0, FM_DMA_DONE, 11

  # cluster 0 ends the test once every cluster has raised its done flag
  li t0, 1
  sw t0, 12(s8)
  fence
  bnez s0, mesh_park
  li s10, 0
5:
  la t0, dma_status
  slli t1, s10, 6
  add t0, t0, t1
6:
  lw t1, 12(t0)
  beqz t1, 6b
  addi s10, s10, 1
  bltu s10, s2, 5b
  li a0, 0
  j fm_exit

# Waits until no descriptor is queued or active
dma_drain:
  li t0, FM_DMA_STATUS
1:
  lw t1, 0(t0)
  bnez t1, 1b
  ret

dma_clear_dimensions:
  dma_single_row
  ret

# Pushes with a0 source, a1 destination and a2 length, keeping the staged
# strides and counts, and waits. Returns the status in a0.
dma_push_wait:
  dma_addresses
  li t1, FM_EVT_DMA
  li t0, FM_EBP_EVT_STATUS
  sw t1, 0(t0)
  li t0, FM_DMA_PUSH
  lw a0, 0(t0)
  bltz a0, 1f
  li t0, FM_EBP_EVT_WAIT
  lw t1, 0(t0)
  slli a0, a0, 2
  li t0, FM_DMA_DESC_STATUS(0)
  add t0, t0, a0
  lw a0, 0(t0)
  ret
1:
  li a0, -1
  ret

#include "mesh_common.inc"

  .data
  .align 6
  .globl dma_source
dma_source:
  .zero 4 * SOURCE_BYTES
  .globl dma_source_end
dma_source_end:
  .globl dma_result
dma_result:
  .globl dma_status
dma_status:
  .zero 4 * 64
  .globl dma_queue_out
dma_queue_out:
  .zero 4 * SOURCE_BYTES
  .globl dma_plane_out
dma_plane_out:
  .zero 4 * PLANE_BYTES
  .globl dma_abort_out
dma_abort_out:
  .zero 4 * ABORT_BYTES
  .globl dma_result_end
dma_result_end:
