# Vector memory accesses of core 0 for the lane request timing measured by the harness
#include "fm_test.h"
#include "top_macros.inc"

  # Every access has a window of its own, and the second pass is measured
  .equ WINDOW, 0x200
  .equ PASS_BYTES, 20 * WINDOW
  .equ PASS_STRIDE, 0x4000
  .equ SAVE_OFFSET, PASS_BYTES
  .equ PASSES, 2
  .equ RESULT_BYTES, 2 * PASS_STRIDE

  .macro window reg, index
  li \reg, \index * WINDOW
  add \reg, \reg, s0
  .endm

  # Waits for the case and keeps v8 and v16 as whole LMUL 8 groups
  .macro save
  fence
  vsetvli t0, zero, e32, m8, ta, ma
  slli t0, t0, 2
  vse32.v v8, (s3)
  add s3, s3, t0
  vse32.v v16, (s3)
  add s3, s3, t0
  fence
  .endm

  .text
  .globl main
main:
  li s0, FM_TCDM_BASE
  li s1, PASSES
1:
  la a0, vt_source
  mv a1, s0
  li a2, PASS_BYTES
  call dma_copy
  li t0, PASS_STRIDE
  add s0, s0, t0
  addi s1, s1, -1
  bnez s1, 1b

  # Known register contents, and every mask bit set
  vsetvli t0, zero, e32, m8, ta, ma
  vmv.v.i v8, 1
  vmv.v.i v16, 2
  li t1, 0x5A5A0001
  vmv.v.x v24, t1
  vsetvli t0, zero, e8, m1, ta, ma
  vmv.v.i v0, -1

  li s0, FM_TCDM_BASE
  li s1, PASSES
pass:
  li t0, SAVE_OFFSET
  add s3, s0, t0

  # LMUL 8 unit-stride load and store, and a strided load with the lanes
  # of each batch on different banks
  window a0, 0
  window a1, 1
  window a2, 2
  li a3, 8
  vsetvli t0, zero, e32, m8, ta, ma
  .balign 32
  vle32.v v8, (a0)
  vse32.v v24, (a1)
  vlse32.v v16, (a2), a3
  save

  # Byte loads at base mod 4 = 2, of 4 and of 4 x LANES bytes
  window a0, 3
  addi a0, a0, 2
  li a4, 4
  vsetvli t0, a4, e8, m1, ta, ma
  vle8.v v8, (a0)
  save
  window a0, 4
  addi a0, a0, 2
  csrr a4, vlenb
  srli a4, a4, 1
  vsetvli t0, a4, e8, m1, ta, ma
  vle8.v v8, (a0)
  save

  # Two loads back to back
  window a0, 5
  window a1, 6
  vsetvli t0, zero, e32, m8, ta, ma
  .balign 32
  vle32.v v8, (a0)
  vle32.v v16, (a1)
  save

  # Masked A then B, and A then masked B
  window a0, 7
  window a1, 8
  vsetvli t0, zero, e32, m8, ta, ma
  .balign 32
  vle32.v v8, (a0), v0.t
  vle32.v v16, (a1)
  save
  window a0, 9
  window a1, 10
  vsetvli t0, zero, e32, m8, ta, ma
  .balign 32
  vle32.v v8, (a0)
  vle32.v v16, (a1), v0.t
  save

  # A store and a load of the same words
  window a0, 11
  vsetvli t0, zero, e32, m8, ta, ma
  .balign 32
  vse32.v v24, (a0)
  vle32.v v16, (a0)
  save

  # Eight LMUL 1 loads
  window a0, 12
  window a1, 13
  window a2, 14
  window a3, 15
  window a4, 16
  window a5, 17
  window a6, 18
  window a7, 19
  vsetvli t0, zero, e32, m1, ta, ma
  .balign 32
  vle32.v v8, (a0)
  vle32.v v9, (a1)
  vle32.v v10, (a2)
  vle32.v v11, (a3)
  vle32.v v12, (a4)
  vle32.v v13, (a5)
  vle32.v v14, (a6)
  vle32.v v15, (a7)
  save

  # The pass's windows and saved registers go to DRAM for the compare
  mv a0, s0
  la a1, vt_result
  li t0, FM_TCDM_BASE
  sub t0, s0, t0
  add a1, a1, t0
  sub a2, s3, s0
  call dma_copy

  li t0, PASS_STRIDE
  add s0, s0, t0
  addi s1, s1, -1
  bnez s1, pass
  li a0, 0
  j fm_exit

#include "top_dma.inc"

  .data
  .align 12
  .globl vt_source
vt_source:
  .zero PASS_BYTES
  .globl vt_source_end
vt_source_end:
  .align 12
  .globl vt_result
vt_result:
  .zero RESULT_BYTES
  .globl vt_result_end
vt_result_end:
