# DMA of two clusters at once, cluster 0 writing to DRAM while cluster 1 reads from it
#include "fm_test.h"
#include "top_macros.inc"

  .equ FIRST_BYTES, 0x1000
  .equ FIRST_COPIES, 4
  .equ SECOND_BYTES, 0x4000

  .text
  .globl main
main:
  li t0, FM_EBP_CORE_ID
  lw t1, 0(t0)
  bnez t1, park
  li t0, FM_EBP_CLUSTER_ID
  lw s0, 0(t0)
  slli s1, s0, 24
  li t0, FM_TCDM_BASE
  add s1, s1, t0
  beqz s0, first
  li t0, 1
  beq s0, t0, second
  j join

  # Cluster 0 loads 4 KiB, and after the host barrier writes it back four
  # times while cluster 1 still reads
first:
  la a0, axi_first_source
  mv a1, s1
  li a2, FIRST_BYTES
  call dma_push
  call dma_drain
  call host_barrier
  la s2, axi_first_target
  li s3, FIRST_COPIES
1:
  mv a0, s1
  mv a1, s2
  li a2, FIRST_BYTES
  call dma_push
  li t0, FIRST_BYTES
  add s2, s2, t0
  addi s3, s3, -1
  bnez s3, 1b
  call dma_drain
  j finish

  # Cluster 1 loads 16 KiB in two halves, one on each side of the host
  # barrier, and writes it all back while cluster 0 may still be writing
second:
  la a0, axi_second_source
  mv a1, s1
  li a2, SECOND_BYTES / 2
  call dma_push
  call dma_drain
  call host_barrier
  la a0, axi_second_source + SECOND_BYTES / 2
  li t0, SECOND_BYTES / 2
  add a1, s1, t0
  li a2, SECOND_BYTES / 2
  call dma_push
  call dma_drain
  mv a0, s1
  la a1, axi_second_target
  li a2, SECOND_BYTES
  call dma_push
  call dma_drain
  j finish

join:
  call host_barrier
finish:
  call host_barrier
  bnez s0, park
  li a0, 0
  j fm_exit

# One-row descriptor of a2 bytes from a0 to a1. Uses t0 to t2.
dma_push:
  dma_addresses
  dma_single_row
  li t0, FM_DMA_PUSH
  lw t2, 0(t0)
  bltz t2, dma_full
  ret

# Waits until nothing is queued or active, then checks that every
# descriptor status reads done. The event is cleared before the status read,
# so a completion after it still ends the wait. Uses t0 to t3.
dma_drain:
  li t0, FM_EBP_EVT_MASK
  li t1, FM_EVT_DMA
  sw t1, 0(t0)
1:
  li t0, FM_EBP_EVT_STATUS
  li t1, FM_EVT_DMA
  sw t1, 0(t0)
  li t0, FM_DMA_STATUS
  lw t1, 0(t0)
  li t0, 0x10F
  and t1, t1, t0
  beqz t1, 2f
  li t0, FM_EBP_EVT_WAIT
  lw t1, 0(t0)
  j 1b
2:
  li t2, FM_DMA_DESC_STATUS(0)
  li t3, 8
3:
  lw t1, 0(t2)
  li t0, FM_DMA_DONE
  bne t1, t0, dma_error
  addi t2, t2, 4
  addi t3, t3, -1
  bnez t3, 3b
  ret

# Core 0 of every cluster raises the host interrupt and waits for the
# doorbell, which the host rings once every cluster has raised its line.
# Uses t0, t1 and a0.
host_barrier:
  fence
  li t0, FM_EBP_HOST_IRQ
  li t1, 1
  sw t1, 0(t0)
  li a0, FM_EVT_DOORBELL
  li t0, FM_EBP_EVT_MASK
  sw a0, 0(t0)
  li t0, FM_EBP_EVT_WAIT
  lw t1, 0(t0)
  li t0, FM_EBP_DOORBELL
  li t1, 0xff
  sw t1, 0(t0)
  li t0, FM_EBP_EVT_STATUS
  sw a0, 0(t0)
  ret

dma_full:
  li a0, 2
  j fm_exit

dma_error:
  li a0, 3
  j fm_exit

  park_routine

  .data
  .align 12
  .globl axi_first_source
axi_first_source:
  .zero FIRST_BYTES
  .globl axi_first_source_end
axi_first_source_end:
  .globl axi_first_target
axi_first_target:
  .zero FIRST_BYTES * FIRST_COPIES
  .globl axi_first_target_end
axi_first_target_end:
  .globl axi_second_source
axi_second_source:
  .zero SECOND_BYTES
  .globl axi_second_source_end
axi_second_source_end:
  .globl axi_second_target
axi_second_target:
  .zero SECOND_BYTES
  .globl axi_second_target_end
axi_second_target_end:
