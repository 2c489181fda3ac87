# fm-test: qemu=none error=0x88000000:0x1000
# Error responses from DRAM: precise faults for loads and vector accesses,
# local interrupt 16 for a posted store, error completion for the DMA
#include "fm_test.h"

  .equ BAD, 0x88000000

  .text
  .globl main
main:
  mv s11, ra
  la a0, handler
  csrw mtvec, a0
  li s0, BAD

  lw a1, 8(s0)
  fm_check s8, FM_CAUSE_LOAD_ACCESS, 1
  addi t0, s0, 8
  fm_check_reg s7, t0, 2

  vsetivli t0, 4, e32, m1, ta, ma
  li t0, BAD - 8
  vle32.v v8, (t0)
  fm_check s8, FM_CAUSE_LOAD_ACCESS, 3
  csrr t1, vstart
  fm_check t1, 2, 4
  csrw vstart, zero

  # the posted store fails through local interrupt 16 and event bit 11
  li t0, 1 << 16
  csrw mie, t0
  csrsi mstatus, 0x8
  sw a1, 0(s0)
  nop
  fm_check s8, FM_CAUSE_POSTED_STORE_IRQ, 5
  csrci mstatus, 0x8
  li t0, FM_EBP_EVT_STATUS
  lw t1, 0(t0)
  fm_check t1, FM_EVT_BUS_ERROR, 6
  li t1, FM_EVT_BUS_ERROR
  sw t1, 0(t0)

  # DMA out of the range
  li t0, FM_EBP_EVT_MASK
  li t1, FM_EVT_DMA
  sw t1, 0(t0)
  li t0, FM_DMA_SRC
  sw s0, 0(t0)
  li t0, FM_DMA_DST
  li t1, FM_TCDM_BASE
  sw t1, 0(t0)
  li t0, FM_DMA_LENGTH
  li t1, 16
  sw t1, 0(t0)
  li t1, 1
  li t0, FM_DMA_COUNT1
  sw t1, 0(t0)
  li t0, FM_DMA_COUNT2
  sw t1, 0(t0)
  li t0, FM_DMA_PUSH
  lw t2, 0(t0)
  li t0, FM_EBP_EVT_WAIT
  lw t1, 0(t0)
  slli t2, t2, 2
  li t0, FM_DMA_DESC_STATUS(0)
  add t0, t0, t2
  lw t1, 0(t0)
  fm_check t1, FM_DMA_ERROR, 7
  fm_check s9, 3, 8

  mv ra, s11
  li a0, 0
  ret

  .align 2
handler:
  addi s9, s9, 1
  csrr s8, mcause
  csrr s7, mtval
  bltz s8, 1f
  csrr t6, mepc
  lhu t5, 0(t6)
  andi t5, t5, 3
  li t4, 3
  addi t6, t6, 2
  bne t5, t4, 2f
  addi t6, t6, 2
2:
  csrw mepc, t6
  mret
1:
  li t6, 1 << 16
  csrc mip, t6
  mret
