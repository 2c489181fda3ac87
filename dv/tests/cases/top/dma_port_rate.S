# One DMA descriptor from DRAM to shared memory and one back, in two passes
#include "fm_test.h"
#include "top_macros.inc"

  .equ MAX_BYTES, 0x8000

  .text
  .globl main
main:
  csrr t0, mhartid
  bnez t0, park
  mv s9, ra
  la t0, rate_bytes
  lw s2, 0(t0)

  la a0, rate_source
  la a1, rate_first
  call copy_through

  # The host changes the DRAM latency before the second pass
  la t0, rate_mark
  li t1, 1
  sw t1, 0(t0)
  fence
  li a0, FM_EVT_DOORBELL
  call wait_event
  li t0, FM_EBP_DOORBELL
  li t1, 0xff
  sw t1, 0(t0)

  la a0, rate_source
  la a1, rate_second
  call copy_through

  li a0, 0
  mv ra, s9
  ret

# s2 bytes from a0 to shared memory and from there to a1. Uses s3, s4 and t0
# to t3.
copy_through:
  mv s4, ra
  mv s3, a1
  li a1, FM_TCDM_BASE
  mv a2, s2
  call dma_copy
  li a0, FM_TCDM_BASE
  mv a1, s3
  mv a2, s2
  call dma_copy
  mv ra, s4
  ret

  wait_event_routine
  park_routine
#include "top_dma.inc"

  .data
  .align 2
  .globl rate_bytes
rate_bytes:
  .word MAX_BYTES
  .globl rate_mark
rate_mark:
  .word 0

  .bss
  .align 12
  .globl rate_source
rate_source:
  .zero MAX_BYTES
  .globl rate_first
rate_first:
  .zero MAX_BYTES
  .globl rate_second
rate_second:
  .zero MAX_BYTES
  .globl rate_second_end
rate_second_end:
