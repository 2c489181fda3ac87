# Cluster 1 reaches into cluster 0 while the host has it stopped
#include "fm_test.h"
#include "top_macros.inc"

  .equ REMOTE_BASE, FM_TCDM_BASE + 0x100
  .equ LOCAL_BASE, FM_TCDM_BASE + FM_TCDM_STRIDE + 0x100
  .equ LOAD_WORD, 0x5EED0001
  .equ STORE_WORD, 0x5EED0002
  .equ MIP_LOCAL16, 0x10000

  .text
  .globl main
main:
  li t0, FM_EBP_CLUSTER_ID
  lw t1, 0(t0)
  li t0, FM_EBP_CORE_ID
  lw s1, 0(t0)
  slli s6, s1, 2
  bnez t1, prober

  # cluster 0 counts its boots and sleeps on the doorbell
  bnez s1, 1f
  la t0, remote_boots
  lw t1, 0(t0)
  addi t1, t1, 1
  sw t1, 0(t0)
1:
  la t0, remote_asleep
  add t0, t0, s6
  lw t1, 0(t0)
  addi t1, t1, 1
  sw t1, 0(t0)
  li a0, FM_EVT_DOORBELL
  call wait_event
  park_routine

prober:
  bnez s1, park
  la t0, remote_trap
  csrw mtvec, t0

  # words in cluster 0 that must survive everything below
  li s4, REMOTE_BASE
  li t1, LOAD_WORD
  sw t1, 0(s4)
  li t1, STORE_WORD
  sw t1, 4(s4)
  fence
  lw t1, 0(s4)
  fm_check t1, LOAD_WORD, 3
  li a0, 1
  call report_phase
  li a0, FM_EVT_DOORBELL
  call wait_event
  call clear_doorbell

  # cluster 0 is stopped now
  .option push
  .option norvc
  lw t2, 0(s4)
  .option pop
  la t0, remote_results
  sw s8, 0(t0)
  sw s7, 4(t0)
  li s8, 0
  li s7, 0

  li t1, 0xBAD
  sw t1, 4(s4)
  fence
  csrr t1, mip
  sw t1, 8(t0)
  li t1, MIP_LOCAL16
  csrc mip, t1

  li t1, 4
  vsetvli zero, t1, e32, m1, ta, ma
  .option push
  .option norvc
  vle32.v v8, (s4)
  .option pop
  la t0, remote_results
  sw s8, 12(t0)
  sw s7, 16(t0)
  csrr t1, vstart
  sw t1, 20(t0)
  csrw vstart, zero

  # DMA from the stopped cluster into our own memory
  li a0, REMOTE_BASE
  li a1, LOCAL_BASE
  li a2, 64
  call dma_start
  la t0, remote_results
  sw a0, 24(t0)
  fence
  li a0, 2
  call report_phase
  li a0, FM_EVT_DOORBELL
  call wait_event
  call clear_doorbell

  # cluster 0 runs again, and its memory kept its contents
  lw t1, 0(s4)
  lw t2, 4(s4)
  la t0, remote_results
  sw t1, 28(t0)
  sw t2, 32(t0)
  li a0, 0
  j fm_exit

report_phase:
  la t0, remote_phase
  sw a0, 0(t0)
  ret

  wait_event_routine

clear_doorbell:
  li t0, FM_EBP_DOORBELL
  lw t1, 0(t0)
  sw t1, 0(t0)
  li t0, FM_EBP_EVT_STATUS
  li t1, FM_EVT_DOORBELL
  sw t1, 0(t0)
  ret

# One row of a2 bytes from a0 to a1. Returns the descriptor's final status in a0.
# Uses t0 to t3.
dma_start:
  dma_addresses
  dma_single_row
  li t0, FM_EBP_EVT_MASK
  li t1, FM_EVT_DMA
  sw t1, 0(t0)
  li t0, FM_DMA_PUSH
  lw t2, 0(t0)
  li a0, -1
  bltz t2, 2f
  slli t2, t2, 2
  li t3, FM_DMA_DESC_STATUS(0)
  add t3, t3, t2
1:
  li t0, FM_EBP_EVT_WAIT
  lw t1, 0(t0)
  li t0, FM_EBP_EVT_STATUS
  li t1, FM_EVT_DMA
  sw t1, 0(t0)
  lw a0, 0(t3)
  beqz a0, 1b
2:
  ret

# Keeps mcause in s8 and mtval in s7 and skips the 32-bit instruction
  .align 2
remote_trap:
  csrr s8, mcause
  csrr s7, mtval
  csrr t6, mepc
  addi t6, t6, 4
  csrw mepc, t6
  mret

  .data
  .align 6
  .globl remote_boots
remote_boots:
  .word 0
  .globl remote_phase
remote_phase:
  .word 0
  .align 4
  .globl remote_asleep
remote_asleep:
  .zero 16
  .align 6
  .globl remote_results
remote_results:
  .zero 48
