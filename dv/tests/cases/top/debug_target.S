# Targets for the debugger tests, one behaviour per value of debug_mode
#include "fm_test.h"

  .equ MODE_REGISTERS, 0
  .equ MODE_BARRIER, 1
  .equ MODE_PARK, 2
  .equ MODE_VECTOR, 3

  .equ REGISTER_BASE, 0xA5000000
  .equ SCRATCH_BASE, 0xC0DE0000
  .equ MCAUSE_VALUE, 5
  .equ VECTOR_ITERATIONS, 24
  .equ VECTOR_OUT, 0x1000
  .equ VECTOR_ADDEND, 3

  .text
  .globl main
main:
  la t0, debug_mode
  lw t1, 0(t0)
  li t2, MODE_REGISTERS
  beq t1, t2, registers
  li t2, MODE_BARRIER
  beq t1, t2, barrier
  li t2, MODE_PARK
  beq t1, t2, park
  li t2, MODE_VECTOR
  beq t1, t2, vector
  fm_fail 1

# Known values in CSRs and every GPR, then spin
registers:
  la t0, debug_trap
  csrw mtvec, t0
  csrr t0, mhartid
  li t1, SCRATCH_BASE
  or t1, t1, t0
  csrw mscratch, t1
  la t1, debug_step_code
  csrw mepc, t1
  li t1, MCAUSE_VALUE
  csrw mcause, t1
  vsetivli zero, 5, e16, m2, tu, mu

  la t1, debug_ready
  slli t2, t0, 2
  add t1, t1, t2
  li t2, 1
  sw t2, 0(t1)

  csrr x31, mhartid
  slli x31, x31, 8
  li x30, REGISTER_BASE
  or x31, x31, x30
  .irp reg, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16, 17, 18, 19, 20, 21, 22, 23, 24, 25, 26, 27, 28, 29, 30
  addi x\reg, x31, \reg
  .endr
  addi x31, x31, 31

  .globl debug_spin
debug_spin:
  j debug_spin

# Stepped one instruction at a time after the debugger points dpc here, with
# a0 and a1 set to shared-memory addresses
  .option push
  .option norvc
  .align 2
  .globl debug_step_code
debug_step_code:
  addi x5, x5, 1
  vle16.v v4, (a0)
  vadd.vv v8, v4, v4
  vse16.v v8, (a1)
  .globl debug_step_trap
debug_step_trap:
  .word 0
  j debug_spin
  .option pop

  .align 2
  .globl debug_trap
debug_trap:
  csrr t0, mepc
  addi t0, t0, 4
  csrw mepc, t0
  mret

# Cluster 0 meets at barrier 0. Core 0 arrives only after a doorbell, so the
# others sleep in their wait loads until then.
barrier:
  li t0, FM_EBP_CLUSTER_ID
  lw t1, 0(t0)
  bnez t1, park
  li t0, FM_EBP_CORE_ID
  lw s1, 0(t0)
  la t0, debug_cores
  lw s2, 0(t0)
  li s3, FM_EBP_BASE
  bnez s1, barrier_member

  li t1, 1
  sll t1, t1, s2
  addi t1, t1, -1
  sw t1, FM_EBP_BAR_MASK(0) - FM_EBP_BASE(s3)
  andi t1, t1, -2
  sw t1, FM_EBP_SW_EVENT - FM_EBP_BASE(s3)
  li t1, FM_EVT_DOORBELL
  sw t1, FM_EBP_EVT_MASK - FM_EBP_BASE(s3)
  lw t2, FM_EBP_EVT_WAIT - FM_EBP_BASE(s3)
  lw t1, FM_EBP_DOORBELL - FM_EBP_BASE(s3)
  sw t1, FM_EBP_DOORBELL - FM_EBP_BASE(s3)
  li t1, FM_EVT_BARRIER(0)
  sw t1, FM_EBP_EVT_MASK - FM_EBP_BASE(s3)
  sw zero, FM_EBP_BAR_ARRIVE(0) - FM_EBP_BASE(s3)
  lw t2, FM_EBP_EVT_WAIT - FM_EBP_BASE(s3)
  li a0, 0
  j fm_exit

barrier_member:
  li t1, FM_EVT_SOFTWARE
  sw t1, FM_EBP_EVT_MASK - FM_EBP_BASE(s3)
  lw t2, FM_EBP_EVT_WAIT - FM_EBP_BASE(s3)
  sw t1, FM_EBP_EVT_STATUS - FM_EBP_BASE(s3)
  li t1, FM_EVT_BARRIER(0)
  sw t1, FM_EBP_EVT_MASK - FM_EBP_BASE(s3)
  slli s4, s1, 2
  la t0, debug_arrived
  add t0, t0, s4
  li t1, 1
  sw t1, 0(t0)
  fence
  sw zero, FM_EBP_BAR_ARRIVE(0) - FM_EBP_BASE(s3)
  .globl debug_barrier_wait
debug_barrier_wait:
  lw t2, FM_EBP_EVT_WAIT - FM_EBP_BASE(s3)
  la t0, debug_released
  add t0, t0, s4
  sw t2, 0(t0)
  j park

# Hart 0 accumulates into v8 and stores every partial sum to its shared
# memory, so vector stores are in flight whenever the debugger halts it
vector:
  csrr t0, mhartid
  bnez t0, park
  li a1, FM_TCDM_BASE + VECTOR_OUT
  vsetvli t1, zero, e32, m8, tu, mu
  slli s2, t1, 2
  vmv.v.i v8, 0
  vmv.v.i v16, VECTOR_ADDEND
  li s0, 0
  li s1, VECTOR_ITERATIONS
vector_loop:
  vadd.vv v8, v8, v16
  vadd.vv v8, v8, v16
  vse32.v v8, (a1)
  .globl debug_vector_bump
debug_vector_bump:
  add a1, a1, s2
  addi s0, s0, 1
  bne s0, s1, vector_loop
  fence

  # Check every slot: slot i holds 2 * VECTOR_ADDEND * (i + 1)
  li a1, FM_TCDM_BASE + VECTOR_OUT
  li s0, 0
  li t3, 0
1:
  addi t3, t3, 2 * VECTOR_ADDEND
  mv t4, t1
2:
  lw t5, 0(a1)
  beq t5, t3, 3f
  fm_fail 2
3:
  addi a1, a1, 4
  addi t4, t4, -1
  bnez t4, 2b
  addi s0, s0, 1
  bne s0, s1, 1b
  la t0, debug_vector_done
  sw s0, 0(t0)
  fm_pass

park:
  wfi
  j park

  .data
  .align 4
  .globl debug_mode
debug_mode:
  .word MODE_REGISTERS
  .globl debug_cores
debug_cores:
  .word 0
  .globl debug_vector_done
debug_vector_done:
  .word 0
  .align 6
  .globl debug_ready
debug_ready:
  .zero 4 * 16
  .globl debug_arrived
debug_arrived:
  .zero 4 * 4
  .globl debug_released
debug_released:
  .zero 4 * 4
