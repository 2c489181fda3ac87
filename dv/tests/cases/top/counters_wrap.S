# Counter wraps and each mcountinhibit bit alone: core 0 of cluster 0 counts while core 1 keeps one bank busy
#include "fm_test.h"
#include "top_macros.inc"
#include "counters.inc"

  .equ STORM_WORD, FM_TCDM_BASE + 0x800
  .equ STOP_OFFSET, 4
  .equ MCYCLE_START, 0xFFFFFF00
  .equ MCYCLE_HIGH, 0x00000A5A
  .equ MINSTRET_START, 0xFFFFFFF0
  .equ MINSTRET_HIGH, 0x0000C3C3
  .equ DELAY_ITERATIONS, 200
  .equ STRAIGHT_INSTRUCTIONS, 40
  .equ EVENT_BITS, 0x1F8

# Work that moves every counter: LMUL 8 additions that overflow the issue
# queue, scalar stores into the bank that core 1 keeps busy, and two wait
# loads on our own software event. Needs a0 at STORM_WORD and s11 at the
# event unit. The additions fill one cache line, so that a refill cannot
# come between them and let the queue drain.
.macro counters_work
  .balign 32
  .rept 8
  vadd.vv v8, v16, v24
  .endr
  .rept 16
  sw t2, 0(a0)
  .endr
  .rept 2
  li t1, 1
  sw t1, FM_EBP_SW_EVENT - FM_EBP_BASE(s11)
  lw t2, FM_EBP_EVT_WAIT - FM_EBP_BASE(s11)
  li t1, FM_EVT_SOFTWARE
  sw t1, FM_EBP_EVT_STATUS - FM_EBP_BASE(s11)
  .endr
.endm

# One inhibit bit alone over the work, on code that no core has fetched yet
.macro inhibit_block bit, index
  li t1, 1 << \bit
  csrw mcountinhibit, t1
  .globl inhibit\index\()_start
inhibit\index\()_start:
  counters_read s0, s1, s2, s3, s4, s5, s6, s7
  counters_work
  .globl inhibit\index\()_end
inhibit\index\()_end:
  counters_read a2, a3, a4, a5, a6, a7, t3, t4
  csrw mcountinhibit, zero
  counters_store "inhibit_result + 32 * \index"
.endm

  .text
  .globl main
main:
  cluster0_cores
  beqz s1, core0
  li t0, 1
  bne s1, t0, park

  # core 1 stores into one bank until core 0 sets the word after it
  li a0, STORM_WORD
  sw zero, STOP_OFFSET(a0)
  fence
  la t0, storm_running
  li t2, 1
  sw t2, 0(t0)
1:
  .rept 32
  sw t2, 0(a0)
  .endr
  lw t3, STOP_OFFSET(a0)
  beqz t3, 1b
  j park

core0:
  li s11, FM_EBP_BASE
  li t1, FM_EVT_SOFTWARE
  sw t1, FM_EBP_EVT_MASK - FM_EBP_BASE(s11)
  vsetvli t1, x0, e32, m8, ta, ma
  li a0, STORM_WORD
  la t0, storm_running
1:
  lw t1, 0(t0)
  beqz t1, 1b
  .option push
  .option norvc

  # mcycle across its low half
  la s10, wrap_result
  li t1, 1
  csrw mcountinhibit, t1
  li t1, MCYCLE_START
  csrw mcycle, t1
  li t1, MCYCLE_HIGH
  csrw mcycleh, t1
  csrw mcountinhibit, zero
  li t1, DELAY_ITERATIONS
2:
  addi t1, t1, -1
  bnez t1, 2b
  li t1, 1
  csrw mcountinhibit, t1
  csrr t2, mcycle
  csrr t3, mcycleh
  csrw mcountinhibit, zero
  sw t2, 0(s10)
  sw t3, 4(s10)

  # minstret across its low half. The write that clears the inhibit is
  # itself not counted, so the first counted instruction is the first addi.
  li t1, 4
  csrw mcountinhibit, t1
  li t1, MINSTRET_START
  csrw minstret, t1
  li t1, MINSTRET_HIGH
  csrw minstreth, t1
  csrw mcountinhibit, zero
  .rept STRAIGHT_INSTRUCTIONS
  addi t1, t1, 1
  .endr
  csrr t2, minstret
  csrr t3, minstreth
  sw t2, 8(s10)
  sw t3, 12(s10)

  # the six event counters across their wrap
  li t1, EVENT_BITS
  csrw mcountinhibit, t1
  li t1, -1
  csrw mhpmcounter3, t1
  csrw mhpmcounter4, t1
  csrw mhpmcounter5, t1
  csrw mhpmcounter8, t1
  li t1, -4
  csrw mhpmcounter6, t1
  li t1, -16
  csrw mhpmcounter7, t1
  csrw mcountinhibit, zero
  counters_work
  li t1, EVENT_BITS
  csrw mcountinhibit, t1
  csrr t2, mhpmcounter3
  sw t2, 16(s10)
  csrr t2, mhpmcounter4
  sw t2, 20(s10)
  csrr t2, mhpmcounter5
  sw t2, 24(s10)
  csrr t2, mhpmcounter6
  sw t2, 28(s10)
  csrr t2, mhpmcounter7
  sw t2, 32(s10)
  csrr t2, mhpmcounter8
  sw t2, 36(s10)
  csrr t2, mhpmcounter3h
  sw t2, 40(s10)
  csrr t2, mhpmcounter4h
  sw t2, 44(s10)
  csrr t2, mhpmcounter5h
  sw t2, 48(s10)
  csrr t2, mhpmcounter6h
  sw t2, 52(s10)
  csrr t2, mhpmcounter7h
  sw t2, 56(s10)
  csrr t2, mhpmcounter8h
  sw t2, 60(s10)
  csrw mcountinhibit, zero

  # minstret around the two writes of its inhibit bit
  li t1, 4
  csrr s0, minstret
  csrw mcountinhibit, t1
  csrr s1, minstret
  csrr s2, minstret
  csrw mcountinhibit, zero
  csrr s3, minstret
  csrr s4, minstret
  la t0, order_result
  sub t1, s1, s0
  sw t1, 0(t0)
  sub t1, s2, s1
  sw t1, 4(t0)
  sub t1, s3, s2
  sw t1, 8(t0)
  sub t1, s4, s3
  sw t1, 12(t0)

  # each implemented bit alone
  inhibit_block 0, 0
  inhibit_block 2, 1
  inhibit_block 3, 2
  inhibit_block 4, 3
  inhibit_block 5, 4
  inhibit_block 6, 5
  inhibit_block 7, 6
  inhibit_block 8, 7
  .option pop

  li t1, 1
  sw t1, STOP_OFFSET(a0)
  fm_pass

  park_routine

  .data
  .align 2
  .globl storm_running
storm_running:
  .word 0
  .globl wrap_result
wrap_result:
  .zero 4 * 16
  .globl order_result
order_result:
  .zero 4 * 4
  .globl inhibit_result
inhibit_result:
  .zero 32 * 8
