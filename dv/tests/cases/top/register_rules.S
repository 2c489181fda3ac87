# Access rules of the cluster peripheral registers and of mie, mip and WFI, on core 0 of cluster 0
#include "fm_test.h"
#include "top_macros.inc"

  .equ ACTIVITY, FM_EBP_BASE + 0x100
  .equ ACTIVITY_UNITS, 11
  .equ ACTIVITY_PAST, ACTIVITY + 4 * ACTIVITY_UNITS
  .equ ACTIVITY_PAGE_END, ACTIVITY + 0xFC
  .equ ERROR_ADDRESS, 0xA0000000
  .equ MIE_MEIE, 0x800
  .equ MIE_LOCAL16, 0x10000
  .equ MSTATUS_TW, 0x200000
  .equ WFI_BITS, 0x10500073
  .equ MISSES_WRITTEN, 0xFFFF0000
  .equ MISSES_GROWTH, 256
  .equ MIP_POLLS, 4000
  .equ DMA_BUSY, 0x100
  .equ DMA_DESTINATION, FM_TCDM_BASE + 0x1000
  .equ DMA_ROW, 4096
  .equ DMA_ROWS, 16

  # result kinds, as the harness reads them
  .equ EQUAL, 0
  .equ BELOW, 1
  .equ ENTRY_BYTES, 16

# Records check n with the expected value in t5 and the seen value in a
# register other than t4 to t6. A failed check sets bit n of s6 and the
# program goes on. s5 counts the checks recorded.
.macro record index, kind, seen
  la t6, rules_result + ENTRY_BYTES * \index
  li t4, \kind
  sw t4, 0(t6)
  sw t5, 4(t6)
  sw \seen, 8(t6)
  .if \kind == EQUAL
  beq \seen, t5, .Lrecord_ok\@
  .else
  bltu \seen, t5, .Lrecord_ok\@
  .endif
  li t4, 1
  slli t4, t4, \index
  or s6, s6, t4
.Lrecord_ok\@:
  addi s5, s5, 1
  la t6, rules_count
  sw s5, 0(t6)
.endm

.macro expect index, expected, seen
  li t5, \expected
  record \index, EQUAL, \seen
.endm

.macro expect_reg index, expected, seen
  mv t5, \expected
  record \index, EQUAL, \seen
.endm

.macro expect_below index, limit, seen
  li t5, \limit
  record \index, BELOW, \seen
.endm

# Clears the trap count in s9 and the first entry of the trap log. Uses t0.
.macro traps_clear
  li s9, 0
  la t0, rules_traps
  sw zero, 0(t0)
  sw zero, 4(t0)
  sw zero, 8(t0)
.endm

# Loads a word of the first trap since traps_clear: 0 mcause, 4 mepc, 8 mtval
.macro first_trap reg, field
  la \reg, rules_traps
  lw \reg, \field(\reg)
.endm

  .text
  .globl main
main:
  cluster0_cores
  bnez s1, park
  la t0, rules_trap
  csrw mtvec, t0
  li s5, 0
  li s6, 0

  # Instruction cache control: FLUSH is write-only and MISSES read-only
  traps_clear
  li s0, FM_ICACHE_FLUSH
  li a0, -1
  lw a0, 0(s0)
  sw zero, 0(s0)
  lw a1, 4(s0)
  li t0, MISSES_WRITTEN
  sw t0, 4(s0)
  lw a2, 4(s0)
  sub a2, a2, a1
  expect 0, 0, a0
  expect_below 1, MISSES_GROWTH, a2
  expect 2, 0, s9

  # ACTIVITY: counters 0 to 10 are mapped, the offsets above them are not
  traps_clear
  li s0, ACTIVITY + 4 * (ACTIVITY_UNITS - 1)
  lw a0, 0(s0)
  expect 3, 0, s9

  traps_clear
  li s0, ACTIVITY_PAST
  lw a0, 0(s0)
  first_trap a1, 0
  first_trap a2, 8
  expect 4, FM_CAUSE_LOAD_ACCESS, a1
  expect 5, ACTIVITY_PAST, a2

  traps_clear
  li s0, ACTIVITY_PAGE_END
  lw a0, 0(s0)
  first_trap a1, 0
  expect 6, FM_CAUSE_LOAD_ACCESS, a1

  traps_clear
  li s0, ACTIVITY_PAST
  sw zero, 0(s0)
  first_trap a1, 0
  expect 7, FM_CAUSE_STORE_ACCESS, a1

  # units 0 to 7 are cores and vector units, s2 of each are present
  li a0, 0
  li t1, 0
1:
  andi t2, t1, 3
  bltu t2, s2, 2f
  slli t3, t1, 2
  li t0, ACTIVITY
  add t0, t0, t3
  lw t3, 0(t0)
  or a0, a0, t3
2:
  addi t1, t1, 1
  li t0, 8
  bltu t1, t0, 1b
  expect 8, 0, a0

  # Only the two implemented interrupt enables can be written
  csrci mstatus, 8
  li t0, -1
  csrw mie, t0
  csrr a0, mie
  csrw mie, zero
  expect 9, MIE_LOCAL16 | MIE_MEIE, a0

  # A failed posted store sets mip bit 16, and software clears it
  li t0, ERROR_ADDRESS
  sw zero, 0(t0)
  li t1, MIE_LOCAL16
  li t2, MIP_POLLS
1:
  csrr a0, mip
  and a0, a0, t1
  bnez a0, 2f
  addi t2, t2, -1
  bnez t2, 1b
2:
  expect 10, MIE_LOCAL16, a0
  li t1, MIE_LOCAL16
  csrc mip, t1
  csrr a0, mip
  and a0, a0, t1
  expect 11, 0, a0
  li t0, FM_EBP_EVT_STATUS
  li t1, FM_EVT_BUS_ERROR
  sw t1, 0(t0)

  # Software cannot set it: with it enabled, no interrupt follows a csrs
  traps_clear
  li t1, MIE_LOCAL16
  csrw mie, t1
  csrsi mstatus, 8
  csrs mip, t1
  nop
  nop
  nop
  nop
  csrr a0, mip
  csrci mstatus, 8
  csrw mie, zero
  li t1, MIE_LOCAL16
  and a0, a0, t1
  expect 12, 0, a0
  expect 13, 0, s9
  li t1, MIE_LOCAL16
  csrc mip, t1

  # WFI in machine mode with MIE clear waits for the DMA completion and goes on
  call dma_start
  traps_clear
  li t0, MIE_MEIE
  csrw mie, t0
  li t0, FM_DMA_STATUS
  lw a1, 0(t0)
  wfi
  csrw mie, zero
  li t0, FM_EBP_EVT_STATUS
  lw a0, 0(t0)
  andi a0, a0, FM_EVT_DMA
  andi a1, a1, DMA_BUSY
  expect 14, DMA_BUSY, a1
  expect 15, 0, s9
  expect 16, FM_EVT_DMA, a0
  call dma_finish

  # WFI in user mode with TW clear waits too, and the interrupt is taken after it
  call dma_start
  traps_clear
  fm_user_all_access
  li t0, MIE_MEIE
  csrw mie, t0
  la s10, 1f
  fm_enter_user user_wait
1:
  csrw mie, zero
  csrci mstatus, 8
  first_trap a0, 0
  first_trap a1, 4
  la a2, user_woken
  expect 17, FM_CAUSE_EXTERNAL_IRQ, a0
  expect_reg 18, a2, a1
  expect 19, 2, s9
  call dma_finish

  # With TW set it is an illegal instruction
  call dma_start
  traps_clear
  li t0, MIE_MEIE
  csrw mie, t0
  li t0, MSTATUS_TW
  csrs mstatus, t0
  la s10, 1f
  fm_enter_user user_trapped
1:
  csrw mie, zero
  csrci mstatus, 8
  li t0, MSTATUS_TW
  csrc mstatus, t0
  first_trap a0, 0
  first_trap a1, 4
  first_trap a2, 8
  la a3, user_trapped
  expect 20, FM_CAUSE_ILLEGAL, a0
  expect_reg 21, a3, a1
  expect 22, WFI_BITS, a2
  call dma_finish

  snez a0, s6
  j fm_exit

user_wait:
  wfi
user_woken:
  ecall

user_trapped:
  wfi
  ecall

# Pushes a DMA transfer long enough to outlast the way into WFI, with its
# completion as the machine external interrupt. Uses t0, t1 and a0 to a2.
dma_start:
  li t0, FM_EBP_EVT_STATUS
  li t1, FM_EVT_DMA
  sw t1, 0(t0)
  li a0, FM_DRAM_BASE
  li a1, DMA_DESTINATION
  li a2, DMA_ROW
  dma_addresses
  li t1, DMA_ROW
  li t0, FM_DMA_SRC_STRIDE1
  sw t1, 0(t0)
  li t0, FM_DMA_DST_STRIDE1
  sw zero, 0(t0)
  li t1, DMA_ROWS
  li t0, FM_DMA_COUNT1
  sw t1, 0(t0)
  li t0, FM_DMA_SRC_STRIDE2
  sw zero, 0(t0)
  li t0, FM_DMA_DST_STRIDE2
  sw zero, 0(t0)
  li t1, 1
  li t0, FM_DMA_COUNT2
  sw t1, 0(t0)
  li t0, FM_EBP_EVT_IRQ_MASK
  li t1, FM_EVT_DMA
  sw t1, 0(t0)
  li t0, FM_DMA_PUSH
  lw t1, 0(t0)
  ret

# Masks the DMA interrupt and waits for the completion. Uses t0, t1 and a0.
dma_finish:
  mv s4, ra
  li t0, FM_EBP_EVT_IRQ_MASK
  sw zero, 0(t0)
  li a0, FM_EVT_DMA
  call wait_event
  mv ra, s4
  ret

  park_routine

  wait_event_routine

# Logs the first four traps (mcause, mepc, mtval) and counts every trap in
# s9. An interrupt clears mie and returns to the interrupted instruction, an
# ecall from user mode resumes in machine mode at s10, and any other
# exception skips its instruction. An interrupt taken before a WFI skips the
# WFI too, which nothing could wake with mie clear. Uses t4 to t6.
  .align 2
rules_trap:
  csrr t5, mcause
  li t4, 4
  bgeu s9, t4, 1f
  slli t4, s9, 4
  la t6, rules_traps
  add t6, t6, t4
  sw t5, 0(t6)
  csrr t4, mepc
  sw t4, 4(t6)
  csrr t4, mtval
  sw t4, 8(t6)
1:
  addi s9, s9, 1
  bltz t5, 3f
  li t4, FM_CAUSE_ECALL_U
  beq t5, t4, 2f
  csrr t6, mepc
  lhu t5, 0(t6)
  andi t5, t5, 3
  li t4, 3
  addi t6, t6, 2
  bne t5, t4, 4f
  addi t6, t6, 2
4:
  csrw mepc, t6
  mret
2:
  li t4, 0x1800
  csrs mstatus, t4
  csrw mepc, s10
  mret
3:
  csrw mie, zero
  csrr t6, mepc
  lhu t5, 0(t6)
  lhu t4, 2(t6)
  slli t4, t4, 16
  or t5, t5, t4
  li t4, WFI_BITS
  bne t5, t4, 5f
  addi t6, t6, 4
  csrw mepc, t6
5:
  mret

  .data
  .align 6
  .globl rules_count
rules_count:
  .word 0
  .align 6
  .globl rules_result
rules_result:
  .zero 23 * ENTRY_BYTES
  .globl rules_result_end
rules_result_end:
  .align 6
rules_traps:
  .zero 4 * 16
