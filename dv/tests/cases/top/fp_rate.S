# Back-to-back FP8 and BF16 dot products on hart 0, timed over a short and a
# long run, so that the harness can take the rate from the difference
#include "fm_test.h"
#include "top_macros.inc"
#include "fp_macros.inc"

  .equ SHORT_RUNS, 4
  .equ LONG_RUNS, 16
  .equ OUT, FM_TCDM_BASE

# A routine that runs a0 passes of eight dot products at LMUL 8, which
# alternate between two accumulators, and leaves in a0 the cycles from the
# first issue to the reads of both accumulators. Uses t0 to t2 and t5.
.macro rate_routine name, text_even, text_odd
\name:
  mv t2, a0
  csrr t5, mcycle
  .balign 32
1:
  .rept 4
  \text_even
  \text_odd
  .endr
  addi t2, t2, -1
  bnez t2, 1b
  vmv.x.s t0, v8
  vmv.x.s t1, v16
  csrr a0, mcycle
  sub a0, a0, t5
  ret
.endm

# A first run brings the routine into the caches, then a short and a long
# run are timed and their cycles stored at s0. Uses a0 and what the
# routine uses.
.macro measure name
  li a0, SHORT_RUNS
  call \name
  li a0, SHORT_RUNS
  call \name
  sw a0, 0(s0)
  li a0, LONG_RUNS
  call \name
  sw a0, 4(s0)
  addi s0, s0, 8
.endm

  .text
  .globl main
main:
  cluster0_only
  li t0, FM_EBP_CORE_ID
  lw t1, 0(t0)
  bnez t1, park
  la s0, rate_cycles

  # Sources of FP8 and BF16 codes around one, accumulators at zero
  vsetvli t0, zero, e32, m8, tu, mu
  li t1, 0x3A3C3E40
  vmv.v.x v24, t1
  li t1, 0x3F803F00
  vmv.v.x v0, t1
  vmv.v.i v8, 0
  vmv.v.i v16, 0
  li a1, 0xB8C03444
  li a2, 0x3F40BF80

  measure rate_e4m3_vx
  measure rate_e5m2_vx
  measure rate_bf16_vx
  measure rate_e4m3_vv
  measure rate_e5m2_vv
  measure rate_bf16_vv

  # the accumulators, for the comparison with the reference
  li t0, OUT
  vse32.v v8, (t0)
  csrr t1, vlenb
  slli t1, t1, 3
  add t0, t0, t1
  vse32.v v16, (t0)
  fence
  li a0, 0
  j fm_exit

  rate_routine rate_e4m3_vx, "vfdot4e4_vx 8, 24, 11", "vfdot4e4_vx 16, 24, 11"
  rate_routine rate_e5m2_vx, "vfdot4e5_vx 8, 24, 11", "vfdot4e5_vx 16, 24, 11"
  rate_routine rate_bf16_vx, "vfdot2_vx 8, 0, 12", "vfdot2_vx 16, 0, 12"
  rate_routine rate_e4m3_vv, "vfdot4e4_vv 8, 24, 0", "vfdot4e4_vv 16, 24, 0"
  rate_routine rate_e5m2_vv, "vfdot4e5_vv 8, 0, 24", "vfdot4e5_vv 16, 0, 24"
  rate_routine rate_bf16_vv, "vfdot2_vv 8, 0, 24", "vfdot2_vv 16, 24, 0"

  park_routine

  .data
  .align 6
  .globl rate_cycles
rate_cycles:
  .zero 4 * 12
  .globl rate_cycles_end
rate_cycles_end:
