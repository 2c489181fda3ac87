# 64x64x64 BF16 GEMM on every core of cluster 0, from shared memory
#include "fm_test.h"
#include "top_macros.inc"
#include "fp_macros.inc"

  .equ DIM, 64
  .equ ROW_BYTES, 2 * DIM
  # A rows are padded to 33 words so that the four rows of a block fall on
  # different banks
  .equ A_PITCH, ROW_BYTES + 4
  .equ A_TCDM, FM_TCDM_BASE
  .equ B_TCDM, FM_TCDM_BASE + 0x2400
  .equ C_TCDM, FM_TCDM_BASE + 0x4400
  .equ RECORDS, FM_TCDM_BASE + 0x6400
  .equ GROUP_BYTES, 256
  .equ MATRIX_BYTES, 2 * DIM * DIM
  .equ BLOCK_ROWS, 4
  .equ MAX_CORES, 4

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
  bgeu s5, s6, park
  mv s1, s5
  mv s2, s6
  barrier_setup

  slli s4, s5, 4
  li t0, RECORDS
  add s4, s4, t0
  # only core 0 records the end of the kernel, so the others clear that slot
  sw zero, 12(s4)
  record_cycles 0
  bnez s5, compute

  # operands in, then release the other cores
  la a0, gemm_a
  li a1, A_TCDM
  li a2, ROW_BYTES
  li a3, DIM
  li a4, ROW_BYTES
  li a5, A_PITCH
  call dma_push
  la a0, gemm_b
  li a1, B_TCDM
  li a2, MATRIX_BYTES
  li a3, 1
  li a4, 0
  li a5, 0
  call dma_push

  # While the DMA runs, one pass over a block with vl = 0 brings the
  # measured code into the instruction cache and changes no data. Its scalar
  # loads read a zeroed part of C, because A is still arriving.
  li t0, C_TCDM
  li t3, C_TCDM + 1024
  vsetvli t1, zero, e32, m8, ta, ma
  slli t1, t1, 2
  vmv.v.i v0, 0
1:
  vse32.v v0, (t0)
  add t0, t0, t1
  bltu t0, t3, 1b
  fence
  call core_rows
  li s0, C_TCDM
  li s1, C_TCDM
  li tp, 1
  li t4, GROUP_BYTES
  sub t4, t4, t5
  vsetivli zero, 0, e32, m4, ta, ma
  call measure
  call dma_wait

compute:
  barrier_wait 0
  call core_rows
  vsetvli t0, zero, e32, m4, ta, ma
  call measure
  fence
  barrier_wait 0
  bnez s5, park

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

  # only the records that the cores wrote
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

# The compute loop between records 1 and 2, at the
# current vl. Uses s8 and what the blocks use.
measure:
  mv s8, ra
  record_cycles 1
  call gemm_blocks_bf16
  fence
  record_cycles 2
  mv ra, s8
  ret

# Rows of this core: the first block's A in s0, its C in s1, and the rows
# of blocks in tp. Also sets the first column offset in t4 and the bytes of
# a column block in t5. Uses t0 to t2.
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
  slli t1, t1, 7
  li t2, C_TCDM
  add s1, t1, t2
  ret

# Every block of tp rows of blocks from s0 and s1, starting at column
# offset t4, at the current vl. Uses a0 to a3, t0 to t6, and s0, s1 and tp.
gemm_blocks_bf16:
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

  # A block is four rows by VLMAX columns at LMUL 4, with one FP32
  # accumulator per row. Each pass takes two pairs of k: B of the even pair
  # is in v16 and of the odd one in v20, and each half loads the other's B.
  # A dot product takes its A word at issue, so the load of the next pair's
  # word into the same register may follow it at once.
.Lblock:
  addi t1, s0, ROW_BYTES
  .balign 32
.Lk_loop:
  vle32.v v20, (t2)
  addi t2, t2, GROUP_BYTES
  vfdot2_vx 4, 16, 11
  lw a1, 1*A_PITCH+4(t0)
  vfdot2_vx 8, 16, 12
  lw a2, 2*A_PITCH+4(t0)
  vfdot2_vx 12, 16, 13
  lw a3, 3*A_PITCH+4(t0)
  vfdot2_vx 0, 16, 10
  lw a0, 0*A_PITCH+4(t0)
  addi t0, t0, 8
  beq t0, t1, .Lk_last
  vle32.v v16, (t2)
  addi t2, t2, GROUP_BYTES
  vfdot2_vx 4, 20, 11
  lw a1, 1*A_PITCH(t0)
  vfdot2_vx 8, 20, 12
  lw a2, 2*A_PITCH(t0)
  vfdot2_vx 12, 20, 13
  lw a3, 3*A_PITCH(t0)
  vfdot2_vx 0, 20, 10
  lw a0, 0*A_PITCH(t0)
  j .Lk_loop

.Lk_last:
  vfdot2_vx 4, 20, 11
  vfdot2_vx 8, 20, 12
  vfdot2_vx 12, 20, 13
  vfdot2_vx 0, 20, 10

  # The next block's first B and A go ahead of this block's results, so
  # that they do not wait behind the conversion and the store. After the
  # last block B is read again, which is harmless, but A would be read past
  # its end.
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
  addi t2, t2, GROUP_BYTES
  beqz tp, 2f
  mv t0, s0
  lw a0, 0*A_PITCH(t0)
  lw a1, 1*A_PITCH(t0)
  lw a2, 2*A_PITCH(t0)
  lw a3, 3*A_PITCH(t0)
2:

  # Back to BF16, then each pair of rows packed to a word as in the layout
  # of B: r0 | r1 << 16 and r2 | r3 << 16. The codes are zero-extended, so
  # a shift and an OR are enough. Each accumulator is cleared as soon as the
  # packing has read it.
  vfcvt_f32_bf16 12, 12
  vfcvt_f32_bf16 8, 8
  vfcvt_f32_bf16 4, 4
  vfcvt_f32_bf16 0, 0
  vsll.vi v12, v12, 16
  vor.vv v8, v8, v12
  vmv.v.i v12, 0
  vsll.vi v4, v4, 16
  vor.vv v0, v0, v4
  vmv.v.i v4, 0
  addi t1, t6, GROUP_BYTES
  vse32.v v8, (t1)
  vmv.v.i v8, 0
  vse32.v v0, (t6)
  vmv.v.i v0, 0
  bnez tp, .Lblock
  ret

  park_routine

  wait_event_routine

#include "gemm_dma.inc"

  .data
  .align 6
  .globl gemm_params
gemm_params:
  .word 0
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
  .zero MAX_CORES * 16
