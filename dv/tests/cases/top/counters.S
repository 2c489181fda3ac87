# Per-core counters read from software: cores 0 and 1 of cluster 0
#include "fm_test.h"
#include "top_macros.inc"
#include "counters.inc"

  .equ DELAY_ITERATIONS, 3000
  .equ SLEEP_REQUESTS, 3
  .equ HELD_LOADS, 4
  .equ QUEUE_FILL, 8
  .equ COUNTER_BITS, 0x1FD
  .equ SNAPSHOT_BYTES, 32
  .equ STORE_AREA, FM_TCDM_BASE + 0x400

  .text
  .globl main
main:
  cluster0_only
  li t0, FM_EBP_CORE_ID
  lw t1, 0(t0)
  beqz t1, core0
  li t2, 1
  beq t1, t2, core1
park:
  wfi
  j park

core0:
  la t0, fm_skip_trap
  csrw mtvec, t0
  vsetivli zero, 4, e32, m1, tu, mu
  li s11, FM_EBP_BASE

  # Block 1: ALU and vector arithmetic only, no data access
  .option push
  .option norvc
  .balign 32
  .globl counters_block1_start
counters_block1_start:
  counters_read s0, s1, s2, s3, s4, s5, s6, s7
  .rept 8
  vadd.vv v1, v2, v3
  addi t1, t1, 1
  .endr
  .rept 16
  xor t2, t2, t1
  .endr
  .globl counters_block1_end
counters_block1_end:
  counters_read a2, a3, a4, a5, a6, a7, t3, t4
  .option pop
  counters_store counters_block1

  # Block 2: wait loads on our own software event
  li t1, FM_EVT_SOFTWARE
  sw t1, FM_EBP_EVT_MASK - FM_EBP_BASE(s11)
  .option push
  .option norvc
  .balign 32
  .globl counters_block2_start
counters_block2_start:
  counters_read s0, s1, s2, s3, s4, s5, s6, s7
  .rept SLEEP_REQUESTS
  li t1, 1
  sw t1, FM_EBP_SW_EVENT - FM_EBP_BASE(s11)
  lw t2, FM_EBP_EVT_WAIT - FM_EBP_BASE(s11)
  li t1, FM_EVT_SOFTWARE
  sw t1, FM_EBP_EVT_STATUS - FM_EBP_BASE(s11)
  .endr
  .globl counters_block2_end
counters_block2_end:
  counters_read a2, a3, a4, a5, a6, a7, t3, t4
  .option pop
  counters_store counters_block2

  # Block 3: scalar loads held behind our own vector stores
  li a0, STORE_AREA
  vmv.v.i v8, 7
  .option push
  .option norvc
  .balign 32
  .globl counters_block3_start
counters_block3_start:
  counters_read s0, s1, s2, s3, s4, s5, s6, s7
  .rept HELD_LOADS
  vse32.v v8, (a0)
  lw t1, 0(a0)
  .endr
  .globl counters_block3_end
counters_block3_end:
  counters_read a2, a3, a4, a5, a6, a7, t3, t4
  .option pop
  counters_store counters_block3

  # Block 5: LMUL 8 additions back to back, more than the vector issue
  # queue holds
  vsetvli t1, zero, e32, m8, tu, mu
  # Defined sources, because vector registers are not reset
  vmv.v.i v16, 1
  vmv.v.i v24, 2
  .option push
  .option norvc
  .balign 32
  .globl counters_block5_start
counters_block5_start:
  counters_read s0, s1, s2, s3, s4, s5, s6, s7
  .rept QUEUE_FILL
  vadd.vv v8, v16, v24
  .endr
  .globl counters_block5_end
counters_block5_end:
  counters_read a2, a3, a4, a5, a6, a7, t3, t4
  .option pop
  counters_store counters_block5
  vsetivli zero, 4, e32, m1, tu, mu

  # Block 4: the same kinds of work with every counter inhibited
  vmv.v.i v2, 3
  vmv.v.i v3, 4
  li t1, COUNTER_BITS
  csrw mcountinhibit, t1
  counters_read s0, s1, s2, s3, s4, s5, s6, s7
  vadd.vv v1, v2, v3
  vse32.v v8, (a0)
  lw t1, 0(a0)
  li t1, 1
  sw t1, FM_EBP_SW_EVENT - FM_EBP_BASE(s11)
  lw t2, FM_EBP_EVT_WAIT - FM_EBP_BASE(s11)
  li t1, FM_EVT_SOFTWARE
  sw t1, FM_EBP_EVT_STATUS - FM_EBP_BASE(s11)
  counters_read a2, a3, a4, a5, a6, a7, t3, t4
  csrw mcountinhibit, zero
  counters_store counters_block4
  csrr t1, mcountinhibit
  la t0, counters_inhibit_bits
  li t2, COUNTER_BITS
  csrw mcountinhibit, t2
  csrr t2, mcountinhibit
  csrw mcountinhibit, zero
  sw t2, 0(t0)

  # Upper halves of the event counters
  csrr t1, mhpmcounter3h
  csrr t2, mhpmcounter4h
  or t1, t1, t2
  csrr t2, mhpmcounter5h
  or t1, t1, t2
  csrr t2, mhpmcounter6h
  or t1, t1, t2
  csrr t2, mhpmcounter7h
  or t1, t1, t2
  csrr t2, mhpmcounter8h
  or t1, t1, t2
  la t0, counters_upper_halves
  sw t1, 0(t0)

  # User mode reads, first with mcounteren clear, then with every bit set
  fm_user_all_access
  csrw mcounteren, zero
  li s9, 0
  la s10, 1f
  fm_enter_user user_reads
1:
  la t0, counters_user_traps
  sw s9, 0(t0)
  li t1, COUNTER_BITS
  csrw mcounteren, t1
  csrr t2, mcounteren
  sw t2, 8(t0)
  li s9, 0
  la s10, 2f
  fm_enter_user user_reads
2:
  la t0, counters_user_traps
  sw s9, 4(t0)

  # Gated core 1: count our own cycles over a delay while it sleeps
  la t0, counters_sleep_flag
3:
  lw t1, 0(t0)
  beqz t1, 3b
  csrr s0, mcycle
  li t1, DELAY_ITERATIONS
4:
  addi t1, t1, -1
  bnez t1, 4b
  csrr s1, mcycle
  sub s1, s1, s0
  la t0, counters_delay_cycles
  sw s1, 0(t0)
  li t1, 2
  sw t1, FM_EBP_SW_EVENT - FM_EBP_BASE(s11)
  la t0, counters_done_flag
5:
  lw t1, 0(t0)
  beqz t1, 5b
  fm_pass

# Seven counter reads and an ecall back to machine mode
user_reads:
  csrr t1, cycle
  csrr t1, instret
  csrr t1, hpmcounter3
  csrr t1, hpmcounter5
  csrr t1, hpmcounter8
  csrr t1, cycleh
  csrr t1, instreth
  ecall

core1:
  li s11, FM_EBP_BASE
  li t1, FM_EVT_SOFTWARE
  sw t1, FM_EBP_EVT_MASK - FM_EBP_BASE(s11)
  la t0, counters_sleep_flag
  li t1, 1
  sw t1, 0(t0)
  .option push
  .option norvc
  .balign 32
  .globl counters_sleep_start
counters_sleep_start:
  counters_read s0, s1, s2, s3, s4, s5, s6, s7
  lw t2, FM_EBP_EVT_WAIT - FM_EBP_BASE(s11)
  .globl counters_sleep_end
counters_sleep_end:
  counters_read a2, a3, a4, a5, a6, a7, t3, t4
  .option pop
  counters_store counters_sleep
  fence
  la t0, counters_done_flag
  li t1, 1
  sw t1, 0(t0)
  j park

  .data
  .align 6
# Snapshots of minstret, mcycle and hpm3 to hpm8, in that order
  .globl counters_block1
counters_block1:
  .zero SNAPSHOT_BYTES
  .globl counters_block2
counters_block2:
  .zero SNAPSHOT_BYTES
  .globl counters_block3
counters_block3:
  .zero SNAPSHOT_BYTES
  .globl counters_block4
counters_block4:
  .zero SNAPSHOT_BYTES
  .globl counters_block5
counters_block5:
  .zero SNAPSHOT_BYTES
  .globl counters_sleep
counters_sleep:
  .zero SNAPSHOT_BYTES
  .globl counters_delay_cycles
counters_delay_cycles:
  .word 0
  .globl counters_inhibit_bits
counters_inhibit_bits:
  .word 0
  .globl counters_user_traps
counters_user_traps:
  .word 0, 0, 0
  .globl counters_upper_halves
counters_upper_halves:
  .word 0
counters_sleep_flag:
  .word 0
counters_done_flag:
  .word 0
