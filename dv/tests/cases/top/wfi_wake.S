# Cores of cluster 0 in WFI, woken by a doorbell or by an interrupt
#include "fm_test.h"
#include "top_macros.inc"

  .equ MODE_DOORBELL, 0
  .equ MODE_INTERRUPT, 1
  .equ MODE_BUS_ERROR, 2
  .equ MODE_MASKED_ERROR, 3
  .equ ERROR_ADDRESS, 0xA0000000
  .equ MIE_MEIE, 0x800
  .equ MIE_LOCAL16, 0x10000

  .text
  .globl main
main:
  cluster0_cores
  slli s7, s1, 2
  la t0, wfi_mode
  lw s3, 0(t0)

  # core 0 sets up the closing barrier before the others start
  barrier_setup

  la t0, wfi_trap
  csrw mtvec, t0
  li t0, MODE_BUS_ERROR
  beq s3, t0, bus_error_setup

  # A failed store that no interrupt enable lets through, so only the doorbell wakes the core
  li t0, MODE_MASKED_ERROR
  bne s3, t0, 3f
  li t0, ERROR_ADDRESS
  add t0, t0, s7
  sw s1, 0(t0)
3:

  # doorbell as the machine external interrupt, taken only in the interrupt mode
  li t0, FM_EBP_EVT_IRQ_MASK
  li t1, FM_EVT_DOORBELL
  sw t1, 0(t0)
  li t0, MIE_MEIE
  csrw mie, t0
  li t0, MODE_INTERRUPT
  bne s3, t0, sleep
  csrsi mstatus, 8
  j sleep

bus_error_setup:
  li t0, MIE_LOCAL16
  csrw mie, t0
  csrsi mstatus, 8
  li t0, ERROR_ADDRESS
  add t0, t0, s7
  sw s1, 0(t0)

sleep:
  la t0, wfi_marks
  add t0, t0, s7
  li t1, 1
  sw t1, 0(t0)
  .globl wfi_sleep
wfi_sleep:
  wfi
  .globl wfi_after
wfi_after:
  csrci mstatus, 8
  csrr t1, mip
  la t0, wfi_mip
  add t0, t0, s7
  sw t1, 0(t0)
  li t0, FM_EBP_EVT_STATUS
  lw t1, 0(t0)
  la t0, wfi_status
  add t0, t0, s7
  sw t1, 0(t0)
  li t0, FM_EBP_EVT_IRQ_MASK
  sw zero, 0(t0)
  csrw mie, zero

  la t0, wfi_woken
  add t0, t0, s7
  li t1, 1
  sw t1, 0(t0)
  li t0, FM_EBP_DOORBELL
  lw t1, 0(t0)
  la t0, wfi_doorbell
  add t0, t0, s7
  sw t1, 0(t0)

  fence
  barrier_wait 0
  bnez s1, park
  li t0, FM_EBP_DOORBELL
  lw t1, 0(t0)
  sw t1, 0(t0)
  li a0, 0
  j fm_exit

  park_routine

  wait_event_routine

# Records mcause and mepc, then silences the source. Uses t4 to t6.
  .align 2
wfi_trap:
  csrr t5, mcause
  la t6, wfi_cause
  add t6, t6, s7
  sw t5, 0(t6)
  csrr t5, mepc
  la t6, wfi_epc
  add t6, t6, s7
  sw t5, 0(t6)
  li t4, FM_EBP_EVT_IRQ_MASK
  sw zero, 0(t4)
  li t5, MIE_LOCAL16
  csrc mip, t5
  csrw mie, zero
  mret

  .data
  .align 6
  .globl wfi_mode
wfi_mode:
  .word 0
  .align 6
  .globl wfi_marks
wfi_marks:
  .zero 16
  .globl wfi_woken
wfi_woken:
  .zero 16
  .globl wfi_doorbell
wfi_doorbell:
  .zero 16
  .globl wfi_cause
wfi_cause:
  .zero 16
  .globl wfi_epc
wfi_epc:
  .zero 16
  .globl wfi_mip
wfi_mip:
  .zero 16
  .globl wfi_status
wfi_status:
  .zero 16
