# Every conversion on hart 0, then FP32 rows packed to FP8 and BF16 words for
# a next layer and unpacked again with shifts alone
#include "fm_test.h"
#include "top_macros.inc"
#include "fp_macros.inc"

  .equ COUNT, 256
  .equ WORDS, 4 * COUNT
  .equ IN, FM_TCDM_BASE
  # conversions 0 to 7, one block of COUNT words each
  .equ OUT, IN + WORDS
  # packed E4M3 (64 words), E5M2 (64 words) and BF16 (128 words)
  .equ PACKED, OUT + 8 * WORDS
  # unpacked E4M3, E5M2 and BF16 values, COUNT words each
  .equ UNPACKED, PACKED + WORDS
  .equ RESULT_BYTES, UNPACKED + 3 * WORDS - OUT
  .equ E4M3_PACKED, PACKED
  .equ E5M2_PACKED, PACKED + COUNT
  .equ BF16_PACKED, PACKED + 2 * COUNT

  .text
  .globl main
main:
  cluster0_only
  li t0, FM_EBP_CORE_ID
  lw t1, 0(t0)
  bnez t1, park
  mv s11, ra

  la a0, convert_input
  li a1, IN
  li a2, WORDS
  call dma_copy

  # every conversion over every input, at LMUL 8
  .irp code, 0, 1, 2, 3, 4, 5, 6, 7
  li a0, IN
  li a1, OUT + \code * WORDS
  li t4, COUNT
1:
  vsetvli t0, t4, e32, m8, ta, ma
  vle32.v v8, (a0)
  vfcvt_v 16, 8, \code
  vse32.v v16, (a1)
  sub t4, t4, t0
  slli t0, t0, 2
  add a0, a0, t0
  add a1, a1, t0
  bnez t4, 1b
  .endr

  # The inputs as four rows of 64 go to E4M3 and to E5M2, each column
  # packed to a word as r0 | r1 << 8 | r2 << 16 | r3 << 24, and as two rows
  # of 128 to BF16, packed as r0 | r1 << 16
  .irp format, 2, 4
  li a0, IN
  li a1, PACKED + (\format - 2) * COUNT / 2
  li t4, COUNT / 4
2:
  vsetvli t0, t4, e32, m4, ta, ma
  slli t1, t0, 2
  vle32.v v8, (a0)
  addi t2, a0, COUNT
  vle32.v v12, (t2)
  addi t2, t2, COUNT
  vle32.v v16, (t2)
  addi t2, t2, COUNT
  vle32.v v20, (t2)
  vfcvt_v 8, 8, \format
  vfcvt_v 12, 12, \format
  vfcvt_v 16, 16, \format
  vfcvt_v 20, 20, \format
  vsll.vi v12, v12, 8
  vsll.vi v16, v16, 16
  vsll.vi v20, v20, 24
  vor.vv v8, v8, v12
  vor.vv v16, v16, v20
  vor.vv v8, v8, v16
  vse32.v v8, (a1)
  sub t4, t4, t0
  add a0, a0, t1
  add a1, a1, t1
  bnez t4, 2b
  .endr

  li a0, IN
  li a1, BF16_PACKED
  li t4, COUNT / 2
3:
  vsetvli t0, t4, e32, m8, ta, ma
  slli t1, t0, 2
  vle32.v v8, (a0)
  li t2, 2 * COUNT
  add t2, t2, a0
  vle32.v v16, (t2)
  vfcvt_f32_bf16 8, 8
  vfcvt_f32_bf16 16, 16
  vsll.vi v16, v16, 16
  vor.vv v8, v8, v16
  vse32.v v8, (a1)
  sub t4, t4, t0
  add a0, a0, t1
  add a1, a1, t1
  bnez t4, 3b

  # Unpacked again, each code shifted down and converted with the other
  # codes of its word still above it
  .irp format, 3, 5
  li a0, PACKED + (\format - 3) * COUNT / 2
  li a1, UNPACKED + (\format - 3) * WORDS / 2
  li t4, COUNT / 4
4:
  vsetvli t0, t4, e32, m4, ta, ma
  slli t1, t0, 2
  vle32.v v8, (a0)
  vsrl.vi v12, v8, 8
  vsrl.vi v16, v8, 16
  vsrl.vi v20, v8, 24
  vfcvt_v 8, 8, \format
  vfcvt_v 12, 12, \format
  vfcvt_v 16, 16, \format
  vfcvt_v 20, 20, \format
  vse32.v v8, (a1)
  addi t2, a1, COUNT
  vse32.v v12, (t2)
  addi t2, t2, COUNT
  vse32.v v16, (t2)
  addi t2, t2, COUNT
  vse32.v v20, (t2)
  sub t4, t4, t0
  add a0, a0, t1
  add a1, a1, t1
  bnez t4, 4b
  .endr

  li a0, BF16_PACKED
  li a1, UNPACKED + 2 * WORDS
  li t4, COUNT / 2
5:
  vsetvli t0, t4, e32, m8, ta, ma
  slli t1, t0, 2
  vle32.v v8, (a0)
  vsrl.vi v16, v8, 16
  vfcvt_bf16_f32 8, 8
  vfcvt_bf16_f32 16, 16
  vse32.v v8, (a1)
  li t2, 2 * COUNT
  add t2, t2, a1
  vse32.v v16, (t2)
  sub t4, t4, t0
  add a0, a0, t1
  add a1, a1, t1
  bnez t4, 5b

  fence
  li a0, OUT
  la a1, convert_output
  li a2, RESULT_BYTES
  call dma_copy
  mv ra, s11
  li a0, 0
  ret

  park_routine

#include "top_dma.inc"

  .data
  .align 6
  .globl convert_input
convert_input:
  .zero WORDS
  .globl convert_output
convert_output:
  .zero RESULT_BYTES
  .globl convert_output_end
convert_output_end:
