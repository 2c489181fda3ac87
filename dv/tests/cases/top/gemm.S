# 64x64x64 INT8 GEMM on every core of cluster 0, from shared memory
#include "fm_test.h"
#include "top_macros.inc"

  .equ DIM, 64
  # A rows are padded to 17 words so that the four rows of a block fall on
  # different banks
  .equ A_PITCH, 68
  .equ A_TCDM, FM_TCDM_BASE
  .equ B_TCDM, FM_TCDM_BASE + 0x1400
  .equ C_TCDM, FM_TCDM_BASE + 0x2400
  .equ RECORDS, FM_TCDM_BASE + 0x3400
  .equ GROUP_BYTES, 256
  .equ MATRIX_BYTES, DIM * DIM
  .equ BLOCK_ROWS, 4

# mcycle into word \slot of this core's record, which s4 points to. The
# records stay in shared memory until the end, because a fence would wait
# for a posted store to DRAM. Uses t2.
.macro record_cycles slot
  csrr t2, mcycle
  sw t2, 4 * \slot(s4)
.endm

  .text
  .globl main
main:
  cluster0_only
  li t0, FM_EBP_CORE_ID
  lw s5, 0(t0)
  la t0, gemm_params
  lw s6, 0(t0)
  lw s10, 4(t0)
  bgeu s5, s6, park
  slli s4, s5, 4
  li t0, RECORDS
  add s4, s4, t0
  # only core 0 records the end of the kernel, so the others clear that slot
  sw zero, 12(s4)

  record_cycles 0
  bnez s5, follower

  # operands in, then release the other cores
  li t1, 1
  sll t1, t1, s6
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
  mv s7, a7
  la a0, gemm_b
  li a1, B_TCDM
  li a2, MATRIX_BYTES
  li a3, 1
  li a4, 0
  li a5, 0
  call dma_push

  # While the DMA runs, one pass over a block with vl = 0 brings the
  # measured code into the instruction cache and changes no data, so that
  # the compute loop of every core runs warm, as it does for every tile of a
  # layer but the first. Its scalar loads read a zeroed part of C, because
  # A is still arriving.
  li t0, C_TCDM
  li t3, C_TCDM + 512
  vsetvli t1, zero, e32, m8, ta, ma
  slli t1, t1, 2
  vmv.v.i v0, 0
1:
  vse32.v v0, (t0)
  add t0, t0, t1
  bltu t0, t3, 1b
  call core_rows
  li s0, C_TCDM
  li s1, C_TCDM
  li tp, 1
  li t4, GROUP_BYTES
  sub t4, t4, t5
  vsetivli zero, 0, e32, m4, ta, ma
  call measure

  call dma_wait
  slli t0, s7, 2
  li t1, FM_DMA_DESC_STATUS(0)
  add t0, t0, t1
  lw t1, 0(t0)
  li t0, FM_DMA_DONE
  bne t1, t0, dma_failed
  li t1, 1
  sll t1, t1, s6
  addi t1, t1, -2
  li t0, FM_EBP_SW_EVENT
  sw t1, 0(t0)
  j compute

follower:
  li a0, FM_EVT_SOFTWARE
  call wait_event

compute:
  call core_rows
  vsetvli t0, zero, e32, m4, ta, ma
  call measure
  fence
  barrier_wait 0
  bnez s5, park

  # result and records out
  li a0, C_TCDM
  la a1, gemm_c
  li a2, MATRIX_BYTES
  li a3, 1
  li a4, 0
  li a5, 0
  call dma_push
  call dma_wait
  record_cycles 3
  fence
  li a0, RECORDS
  la a1, gemm_cycles
  slli a2, s6, 4
  li a3, 1
  li a4, 0
  li a5, 0
  call dma_push
  call dma_wait
  li a0, 0
  j fm_exit

# The compute loop between records 1 and 2, at the current vl. Uses s8 and
# what gemm_blocks uses.
measure:
  mv s8, ra
  record_cycles 1
  call gemm_blocks
  fence
  record_cycles 2
  mv ra, s8
  ret

# Rows of this core: the first block's A in s0, its C in s1, and the rows
# of blocks in tp. Also sets the first column offset in t4, the bytes of a
# column block in t5 and the constants of gemm_blocks. Uses t0 to t2.
core_rows:
  csrr t5, vlenb
  slli t5, t5, 2
  li t4, 0
  li t0, DIM
  divu t0, t0, s6
  mul t1, t0, s5
  srli tp, t0, 2
  li t2, A_PITCH
  mul s0, t1, t2
  li t2, A_TCDM
  add s0, s0, t2
  slli t1, t1, 6
  li t2, C_TCDM
  add s1, t1, t2
  li s11, 0x80808080
  li s2, 256
  ret

# Every block of tp rows of blocks from s0 and s1, starting at column
# offset t4, at the current vl. Uses a0 to a3, t0 to t6, and s0, s1 and tp.
gemm_blocks:
  vmv.v.i v0, 0
  vmv.v.i v4, 0
  vmv.v.i v8, 0
  vmv.v.i v12, 0
  li t2, B_TCDM
  vle32.v v16, (t2)
  addi t2, t2, GROUP_BYTES
  mv t0, s0
  lw a0, 0*A_PITCH(t0)
  lw a1, 1*A_PITCH(t0)
  lw a2, 2*A_PITCH(t0)
  lw a3, 3*A_PITCH(t0)

  # A block is four rows by VLMAX columns at LMUL 4, with one accumulator
  # per row. Each pass takes two groups of four k: B of the even group is in
  # v16 and of the odd one in v20, and each half loads the other's B. A dot
  # product takes its A word at issue, so the load of the next group's word
  # into the same register may follow it at once.
block:
  addi t1, s0, DIM
  .balign 32
k_loop:
  vle32.v v20, (t2)
  addi t2, t2, GROUP_BYTES
  vdot4_vx 4, 16, 11
  lw a1, 1*A_PITCH+4(t0)
  vdot4_vx 8, 16, 12
  lw a2, 2*A_PITCH+4(t0)
  vdot4_vx 12, 16, 13
  lw a3, 3*A_PITCH+4(t0)
  vdot4_vx 0, 16, 10
  lw a0, 0*A_PITCH+4(t0)
  addi t0, t0, 8
  beq t0, t1, k_last
  vle32.v v16, (t2)
  addi t2, t2, GROUP_BYTES
  vdot4_vx 4, 20, 11
  lw a1, 1*A_PITCH(t0)
  vdot4_vx 8, 20, 12
  lw a2, 2*A_PITCH(t0)
  vdot4_vx 12, 20, 13
  lw a3, 3*A_PITCH(t0)
  vdot4_vx 0, 20, 10
  lw a0, 0*A_PITCH(t0)
  j k_loop

k_last:
  vdot4_vx 4, 20, 11
  vdot4_vx 8, 20, 12
  vdot4_vx 12, 20, 13
  vdot4_vx 0, 20, 10

  # The next block's first B and A go ahead of this block's results, so
  # that they do not wait behind the requantize and the store. After the
  # last block B is read again, which is harmless, but A would be read past
  # its end.
  add t6, s1, t4
  add t4, t4, t5
  li t0, GROUP_BYTES
  bltu t4, t0, 1f
  li t4, 0
  addi s0, s0, BLOCK_ROWS * A_PITCH
  addi s1, s1, GROUP_BYTES
  addi tp, tp, -1
1:
  li t2, B_TCDM
  add t2, t2, t4
  vle32.v v16, (t2)
  addi t2, t2, GROUP_BYTES
  beqz tp, 2f
  mv t0, s0
  lw a0, 0*A_PITCH(t0)
  lw a1, 1*A_PITCH(t0)
  lw a2, 2*A_PITCH(t0)
  lw a3, 3*A_PITCH(t0)
2:

  # Requantize, then pack the four rows to a word as in the layout of B:
  # r0 + (r1 + (r2 + r3 << 8) << 8) << 8. With the rows sign-extended, adding
  # 0x80808080 leaves each byte offset by 0x80, which the XOR removes. Each
  # accumulator is cleared as soon as the packing has read it, and v0, whose
  # chain is the longest, is the last one the next block adds to.
  vrequant_vx 0, 0, 26
  vrequant_vx 4, 4, 26
  vrequant_vx 8, 8, 26
  vrequant_vx 12, 12, 26
  vmacc.vx v8, s2, v12
  vmv.v.i v12, 0
  vmacc.vx v4, s2, v8
  vmv.v.i v8, 0
  vmacc.vx v0, s2, v4
  vmv.v.i v4, 0
  vadd.vx v0, v0, s11
  vxor.vx v0, v0, s11
  vse32.v v0, (t6)
  vmv.v.i v0, 0
  bnez tp, block
  ret

  park_routine

  wait_event_routine

#include "gemm_dma.inc"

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
