# A long stream of floating-point instructions on every core of cluster 0,
# which the host interrupts with doorbells or a debugger halts
#include "fm_test.h"
#include "top_macros.inc"
#include "fp_macros.inc"

  .equ MODE_INTERRUPT, 0
  .equ MODE_HALT, 1
  .equ ITERATIONS, 48
  .equ CORE_BYTES, 0x2000
  # per core: trap save area, source values, then the ring of results
  .equ SAVE, 0
  .equ SOURCE, 0x40
  .equ RING, 0x400
  .equ RING_BYTES, CORE_BYTES - RING
  .equ LOG_ENTRIES, 32
  .equ MIE_MEIE, 0x800

  .text
  .globl main
main:
  cluster0_cores
  li s3, CORE_BYTES
  mul s3, s3, s1
  li t0, FM_TCDM_BASE
  add s3, s3, t0
  barrier_setup
  csrw mscratch, s3

  # Sources: FP32 values of exponent 2^-3 to 2^4 with both signs, from a
  # multiplicative hash of the core and the index
  addi a0, s3, SOURCE
  li t2, 0
  li t3, 0x9E3779B9
  li t4, 0x807FFFFF
  slli t5, s1, 8
1:
  add t0, t2, t5
  mul t0, t0, t3
  srli t1, t0, 23
  andi t1, t1, 7
  addi t1, t1, 124
  slli t1, t1, 23
  and t0, t0, t4
  or t0, t0, t1
  slli t1, t2, 2
  add t1, t1, a0
  sw t0, 0(t1)
  addi t2, t2, 1
  li t0, (RING - SOURCE) / 4
  blt t2, t0, 1b

  # the trap count, and a zeroed ring so that all of it can go to DRAM
  sw zero, SAVE + 12(s3)
  addi t0, s3, RING
  li t2, RING_BYTES / 4
  vsetvli t1, zero, e32, m8, tu, mu
  vmv.v.i v8, 0
5:
  vsetvli t1, t2, e32, m8, tu, mu
  vse32.v v8, (t0)
  sub t2, t2, t1
  slli t1, t1, 2
  add t0, t0, t1
  bnez t2, 5b

  vsetvli t0, zero, e32, m4, tu, mu
  vle32.v v4, (a0)
  addi t1, a0, 128
  vle32.v v8, (t1)
  addi t1, a0, 256
  vle32.v v12, (t1)
  addi t1, a0, 384
  vle32.v v16, (t1)
  addi t1, a0, 512
  vle32.v v20, (t1)
  addi t1, a0, 640
  vle32.v v24, (t1)
  addi t1, a0, 768
  vle32.v v28, (t1)
  vmv.v.i v0, 0
  lw a1, 4(a0)
  lw a2, 8(a0)
  # 0.5, so that the scaled group stays in range
  li a3, 0x3F000000
  addi s4, s3, RING
  li t0, RING_BYTES
  add s5, s4, t0
  mv s6, s4

  # doorbells as the machine external interrupt in the interrupt mode
  la t0, stream_mode
  lw t0, 0(t0)
  li t1, MODE_INTERRUPT
  bne t0, t1, 2f
  la t0, stream_trap
  csrw mtvec, t0
  li t0, FM_EBP_EVT_IRQ_MASK
  li t1, FM_EVT_DOORBELL
  sw t1, 0(t0)
  li t0, MIE_MEIE
  csrw mie, t0
  csrsi mstatus, 8
2:
  la t0, stream_started
  slli t1, s1, 2
  add t0, t0, t1
  li t1, 1
  sw t1, 0(t0)

  li s7, ITERATIONS
  .globl stream_loop
stream_loop:
  vfdot4e4_vx 8, 16, 11
  vfmacc_vv 12, 16, 20
  vfexp_vx 4, 20, 12
  vfcvt_f32_bf16 24, 8
  vfredsum_vs 1, 12, 1
  vfadd_vv 16, 16, 4
  vfmul_vx 20, 20, 13
  vfgelu_v 28, 16
  vfdot2_vv 12, 28, 24
  vfcvt_bf16_f32 24, 24
  vfdot4e5_vv 8, 24, 28
  vfmax_vv 16, 16, 28
  vse32.v v24, (s6)
  csrr t0, vlenb
  slli t0, t0, 2
  add s6, s6, t0
  vse32.v v12, (s6)
  add s6, s6, t0
  add t1, s6, t0
  add t1, t1, t0
  bleu t1, s5, 3f
  mv s6, s4
3:
  addi s7, s7, -1
  bnez s7, stream_loop
  .globl stream_loop_end
stream_loop_end:
  vsetvli t0, zero, e32, m1, tu, mu
  vse32.v v1, (s6)

  # no interrupt from here on
  csrci mstatus, 8
  csrw mie, zero
  li t0, FM_EBP_EVT_IRQ_MASK
  sw zero, 0(t0)
  fence
  barrier_wait 0
  bnez s1, park

  # every core's ring back to DRAM
  li s7, 0
4:
  li t0, CORE_BYTES
  mul t0, t0, s7
  li a0, FM_TCDM_BASE + RING
  add a0, a0, t0
  li t0, RING_BYTES
  mul t0, t0, s7
  la a1, stream_result
  add a1, a1, t0
  li a2, RING_BYTES
  call dma_copy
  addi s7, s7, 1
  bltu s7, s2, 4b
  li a0, 0
  j fm_exit

# Doorbell interrupt: the doorbell and its event are cleared, and mepc goes
# to this core's log in DRAM, where the harness counts it. mscratch holds
# the core's save area. Uses nothing else.
  .align 2
stream_trap:
  csrrw tp, mscratch, tp
  sw t0, SAVE + 0(tp)
  sw t1, SAVE + 4(tp)
  sw t2, SAVE + 8(tp)
  csrr t0, mcause
  li t1, FM_CAUSE_EXTERNAL_IRQ
  bne t0, t1, stream_unexpected
  li t0, FM_EBP_DOORBELL
  li t1, 0xFF
  sw t1, 0(t0)
  li t0, FM_EBP_EVT_STATUS
  li t1, FM_EVT_DOORBELL
  sw t1, 0(t0)

  li t0, FM_EBP_CORE_ID
  lw t0, 0(t0)
  slli t0, t0, 2
  la t1, stream_irqs
  add t1, t1, t0
  lw t2, SAVE + 12(tp)
  addi t2, t2, 1
  sw t2, SAVE + 12(tp)
  sw t2, 0(t1)
  addi t2, t2, -1
  andi t2, t2, LOG_ENTRIES - 1
  slli t2, t2, 2
  slli t0, t0, 5
  add t0, t0, t2
  la t1, stream_log
  add t1, t1, t0
  csrr t2, mepc
  sw t2, 0(t1)

  lw t0, SAVE + 0(tp)
  lw t1, SAVE + 4(tp)
  lw t2, SAVE + 8(tp)
  csrrw tp, mscratch, tp
  mret

stream_unexpected:
  andi a0, t0, 0xff
  addi a0, a0, 0x100
  j fm_exit

  park_routine

  wait_event_routine

#include "top_dma.inc"

  .data
  .align 6
  .globl stream_mode
stream_mode:
  .word 0
  .globl stream_started
stream_started:
  .zero 16
# Interrupts taken per core, and the last LOG_ENTRIES values of mepc
  .globl stream_irqs
stream_irqs:
  .zero 16
  .globl stream_log
stream_log:
  .zero 4 * 4 * LOG_ENTRIES
  .align 6
  .globl stream_result
stream_result:
  .zero 4 * RING_BYTES
  .globl stream_result_end
stream_result_end:
