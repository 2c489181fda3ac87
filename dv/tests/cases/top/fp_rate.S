# Back-to-back FP8 and BF16 dot products on hart 0, timed over a short and a
# long run, so that the harness can take the rate from the difference
#include "fm_test.h"
#include "top_macros.inc"
#include "fp_macros.inc"

  .equ SHORT_RUNS, 4
  .equ LONG_RUNS, 16
  .equ OUT, FM_TCDM_BASE

# Times \runs passes of eight dot products at LMUL 8 that alternate between
# two accumulators, from the first issue to the reads of both accumulators,
# and stores the cycles at s0. Uses t0 to t2 and t5.
.macro timed text_even, text_odd, runs
  li t2, \runs
  csrr t5, mcycle
  .balign 32
.Lrun\@:
  .rept 4
  \text_even
  \text_odd
  .endr
  addi t2, t2, -1
  bnez t2, .Lrun\@
  vmv.x.s t0, v8
  vmv.x.s t1, v16
  csrr t0, mcycle
  sub t0, t0, t5
  sw t0, 0(s0)
  addi s0, s0, 4
.endm

# The short run first, which also brings the code into the caches
.macro measure text_even, text_odd
  timed "\text_even", "\text_odd", SHORT_RUNS
  timed "\text_even", "\text_odd", LONG_RUNS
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

  measure "vfdot4e4_vx 8, 24, 11", "vfdot4e4_vx 16, 24, 11"
  measure "vfdot4e5_vx 8, 24, 11", "vfdot4e5_vx 16, 24, 11"
  measure "vfdot2_vx 8, 0, 12", "vfdot2_vx 16, 0, 12"
  measure "vfdot4e4_vv 8, 24, 0", "vfdot4e4_vv 16, 24, 0"
  measure "vfdot4e5_vv 8, 0, 24", "vfdot4e5_vv 16, 0, 24"
  measure "vfdot2_vv 8, 0, 24", "vfdot2_vv 16, 24, 0"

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

  park_routine

  .data
  .align 6
  .globl rate_cycles
rate_cycles:
  .zero 4 * 12
  .globl rate_cycles_end
rate_cycles_end:
