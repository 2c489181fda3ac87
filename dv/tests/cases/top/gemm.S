# 64x64x64 INT8 GEMM on every core of cluster 0, from shared memory
#include "fm_test.h"
#include "top_macros.inc"

  .equ DIM, 64
  # A rows are padded to 17 words so that the eight rows of a block fall on
  # different banks
  .equ A_PITCH, 68
  .equ A_TCDM, FM_TCDM_BASE
  .equ B_TCDM, FM_TCDM_BASE + 0x1400
  .equ C_TCDM, FM_TCDM_BASE + 0x2400
  .equ GROUP_BYTES, 256
  .equ MATRIX_BYTES, DIM * DIM
  .equ BLOCK_ROWS, 8

# mcycle into word \slot of this core's record in gemm_cycles. Uses t0 to t2.
.macro record_cycles slot
  csrr t2, mcycle
  li t0, FM_EBP_CORE_ID
  lw t0, 0(t0)
  slli t0, t0, 4
  la t1, gemm_cycles
  add t0, t0, t1
  sw t2, 4 * \slot(t0)
.endm

  .text
  .globl main
main:
  cluster0_only
  li t0, FM_EBP_CORE_ID
  lw s1, 0(t0)
  la t0, gemm_params
  lw s0, 0(t0)
  lw s10, 4(t0)
  bgeu s1, s0, park

  record_cycles 0
  bnez s1, follower

  # operands in, then release the other cores
  li t1, 1
  sll t1, t1, s0
  addi t1, t1, -1
  li t0, FM_EBP_BAR_MASK(0)
  sw t1, 0(t0)
  la a0, gemm_a
  li a1, A_TCDM
  li a2, DIM
  li a3, DIM
  li a4, DIM
  li a5, A_PITCH
  call dma_push
  mv s2, a7
  la a0, gemm_b
  li a1, B_TCDM
  li a2, MATRIX_BYTES
  li a3, 1
  li a4, 0
  li a5, 0
  call dma_push
  call dma_wait
  slli t0, s2, 2
  li t1, FM_DMA_DESC_STATUS(0)
  add t0, t0, t1
  lw t1, 0(t0)
  li t0, FM_DMA_DONE
  bne t1, t0, dma_failed
  li t1, 1
  sll t1, t1, s0
  addi t1, t1, -2
  li t0, FM_EBP_SW_EVENT
  sw t1, 0(t0)
  j compute

follower:
  li a0, FM_EVT_SOFTWARE
  call wait_event

compute:
  # rows of this core, and the first block's A and C addresses
  li t0, DIM
  divu t0, t0, s0
  mul t1, t0, s1
  srli tp, t0, 3
  li t2, A_PITCH
  mul s0, t1, t2
  li t2, A_TCDM
  add s0, s0, t2
  slli t1, t1, 6
  li t2, C_TCDM
  add s1, t1, t2
  li s11, 0x80808080
  vsetvli t5, zero, e32, m2, ta, ma
  slli t5, t5, 2

  record_cycles 1
  vmv.v.i v0, 0
  vmv.v.i v2, 0
  vmv.v.i v4, 0
  vmv.v.i v6, 0
  vmv.v.i v8, 0
  vmv.v.i v10, 0
  vmv.v.i v12, 0
  vmv.v.i v14, 0

  li t4, 0
  li t2, B_TCDM
  vle32.v v16, (t2)
  mv t0, s0
  lw a0, 0*A_PITCH(t0)
  lw a1, 1*A_PITCH(t0)
  lw a2, 2*A_PITCH(t0)
  lw a3, 3*A_PITCH(t0)
  lw a4, 4*A_PITCH(t0)
  lw a5, 5*A_PITCH(t0)
  lw a6, 6*A_PITCH(t0)
  lw a7, 7*A_PITCH(t0)

block:
  mv t0, s0
  addi t1, s0, DIM
  li t2, B_TCDM
  add t2, t2, t4
  addi t3, t2, GROUP_BYTES

  # Two groups of four k per pass. Even groups multiply B in v16 by A in
  # a0 to a7, odd groups B in v18 by A in s2 to s9, and each half loads the
  # operands of the other.
k_loop:
  vle32.v v18, (t3)
  lw s2, 0*A_PITCH+4(t0)
  vdot4_vx 0, 16, 10
  lw s3, 1*A_PITCH+4(t0)
  vdot4_vx 2, 16, 11
  lw s4, 2*A_PITCH+4(t0)
  vdot4_vx 4, 16, 12
  lw s5, 3*A_PITCH+4(t0)
  vdot4_vx 6, 16, 13
  lw s6, 4*A_PITCH+4(t0)
  vdot4_vx 8, 16, 14
  lw s7, 5*A_PITCH+4(t0)
  vdot4_vx 10, 16, 15
  lw s8, 6*A_PITCH+4(t0)
  vdot4_vx 12, 16, 16
  lw s9, 7*A_PITCH+4(t0)
  vdot4_vx 14, 16, 17
  addi t0, t0, 8
  beq t0, t1, k_last
  addi t2, t2, 2 * GROUP_BYTES
  vle32.v v16, (t2)
  lw a0, 0*A_PITCH(t0)
  vdot4_vx 0, 18, 18
  lw a1, 1*A_PITCH(t0)
  vdot4_vx 2, 18, 19
  lw a2, 2*A_PITCH(t0)
  vdot4_vx 4, 18, 20
  lw a3, 3*A_PITCH(t0)
  vdot4_vx 6, 18, 21
  lw a4, 4*A_PITCH(t0)
  vdot4_vx 8, 18, 22
  lw a5, 5*A_PITCH(t0)
  vdot4_vx 10, 18, 23
  lw a6, 6*A_PITCH(t0)
  vdot4_vx 12, 18, 24
  lw a7, 7*A_PITCH(t0)
  vdot4_vx 14, 18, 25
  addi t3, t3, 2 * GROUP_BYTES
  j k_loop

k_last:
  vdot4_vx 0, 18, 18
  vdot4_vx 2, 18, 19
  vdot4_vx 4, 18, 20
  vdot4_vx 6, 18, 21
  vdot4_vx 8, 18, 22
  vdot4_vx 10, 18, 23
  vdot4_vx 12, 18, 24
  vdot4_vx 14, 18, 25

  # The next block's first A and B are loaded before this block's results
  # are packed, so that they do not wait behind the stores and the queue of
  # vector instructions. After the last block B is read again, which is
  # harmless, but A would be read past its end.
  add t6, s1, t4
  add t4, t4, t5
  li t0, GROUP_BYTES
  bltu t4, t0, 1f
  li t4, 0
  addi s0, s0, BLOCK_ROWS * A_PITCH
  addi s1, s1, 2 * GROUP_BYTES
  addi tp, tp, -1
1:
  li t2, B_TCDM
  add t2, t2, t4
  vle32.v v16, (t2)
  beqz tp, 2f
  mv t0, s0
  lw a0, 0*A_PITCH(t0)
  lw a1, 1*A_PITCH(t0)
  lw a2, 2*A_PITCH(t0)
  lw a3, 3*A_PITCH(t0)
  lw a4, 4*A_PITCH(t0)
  lw a5, 5*A_PITCH(t0)
  lw a6, 6*A_PITCH(t0)
  lw a7, 7*A_PITCH(t0)
2:

  # Requantize and pack four rows to a word, as in the layout of B. With the
  # rows sign-extended, r0 + r1 << 8 + r2 << 16 + r3 << 24 plus 0x80808080 has
  # each byte offset by 0x80, which the XOR removes. The shifts run as
  # multiplies so that the ALU is left with the bias and the clearing.
  li t0, 1 << 8
  li t1, 1 << 16
  li t2, 1 << 24
  vrequant_vx 0, 0, 26
  vrequant_vx 2, 2, 26
  vrequant_vx 4, 4, 26
  vrequant_vx 6, 6, 26
  vmacc.vx v0, t0, v2
  vmacc.vx v0, t1, v4
  vmacc.vx v0, t2, v6
  vrequant_vx 8, 8, 26
  vrequant_vx 10, 10, 26
  vrequant_vx 12, 12, 26
  vrequant_vx 14, 14, 26
  vmacc.vx v8, t0, v10
  vmacc.vx v8, t1, v12
  vmacc.vx v8, t2, v14
  vmv.v.i v2, 0
  vmv.v.i v4, 0
  vmv.v.i v6, 0
  vadd.vx v0, v0, s11
  vxor.vx v0, v0, s11
  vse32.v v0, (t6)
  vmv.v.i v10, 0
  vmv.v.i v12, 0
  vmv.v.i v14, 0
  vadd.vx v8, v8, s11
  vxor.vx v8, v8, s11
  addi t6, t6, GROUP_BYTES
  vse32.v v8, (t6)
  vmv.v.i v0, 0
  vmv.v.i v8, 0
  bnez tp, block

  fence
  record_cycles 2
  barrier_wait 0
  li t0, FM_EBP_CORE_ID
  lw t1, 0(t0)
  bnez t1, park

  # result out
  li a0, C_TCDM
  la a1, gemm_c
  li a2, MATRIX_BYTES
  li a3, 1
  li a4, 0
  li a5, 0
  call dma_push
  call dma_wait
  record_cycles 3
  li a0, 0
  j fm_exit

  park_routine

  wait_event_routine

# Pushes a3 rows of a2 bytes from a0 to a1, with row strides a4 and a5,
# and leaves the descriptor ID in a7. Uses t0 and t1.
dma_push:
  dma_addresses
  li t0, FM_DMA_COUNT1
  sw a3, 0(t0)
  li t0, FM_DMA_SRC_STRIDE1
  sw a4, 0(t0)
  li t0, FM_DMA_DST_STRIDE1
  sw a5, 0(t0)
  li t1, 1
  li t0, FM_DMA_COUNT2
  sw t1, 0(t0)
  li t0, FM_DMA_SRC_STRIDE2
  sw zero, 0(t0)
  li t0, FM_DMA_DST_STRIDE2
  sw zero, 0(t0)
  li t0, FM_DMA_PUSH
  lw a7, 0(t0)
  bltz a7, dma_failed
  ret

# Waits until descriptor a7 has completed, and with it every descriptor
# pushed before it, and fails unless a7 is done. Uses t0 to t3.
dma_wait:
  li t0, FM_EBP_EVT_MASK
  li t1, FM_EVT_DMA
  sw t1, 0(t0)
  slli t3, a7, 2
  li t0, FM_DMA_DESC_STATUS(0)
  add t3, t3, t0
1:
  li t0, FM_EBP_EVT_WAIT
  lw t1, 0(t0)
  li t0, FM_EBP_EVT_STATUS
  li t1, FM_EVT_DMA
  sw t1, 0(t0)
  lw t1, 0(t3)
  beqz t1, 1b
  li t0, FM_DMA_DONE
  bne t1, t0, dma_failed
  ret

dma_failed:
  li a0, 2
  j fm_exit

  .data
  .align 6
  .globl gemm_params
gemm_params:
  .word 0, 0
  .align 6
  .globl gemm_a
gemm_a:
  .zero MATRIX_BYTES
  .globl gemm_b
gemm_b:
  .zero MATRIX_BYTES
  .globl gemm_c
gemm_c:
  .zero MATRIX_BYTES
  .globl gemm_c_end
gemm_c_end:
  .globl gemm_cycles
gemm_cycles:
  .zero 64
