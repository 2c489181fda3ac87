# fm-test: qemu=compare qemu-map=0x80400000:0x10000000:0x1000,0x80410000:0x1c000000:0x1000,0x80430000:0x1f00f000:0x100 core-args=min_parked_entry=200,min_arrive_entry=20
# A blocking load behind vector instructions that wait in write-back for an
# entry of the full vector issue queue
#include "fm_test.h"

  .equ VECTOR_BUSY, 0x030
  .equ REMOTE_LATENCY, 0x034
  .equ REMOTE_WORD, 1080

# Three to eight multiplies, an add and the given numbers of filler
# instructions go ahead of the load. The stub takes each instruction for
# three cycles per register, so the queue fills at every LMUL and the add,
# or a vector filler behind it, waits in write-back for an entry. A scalar
# filler lets the load reach the memory stage only after that wait.
.macro queue_sweep code, filler, distances:vararg
  .irp count, 3, 4, 5, 6, 7, 8
  .irp distance, \distances
  .irp latency, 2, 3, 5, 9, 14
  li a2, \latency
  sw a2, REMOTE_LATENCY(s3)
  fence
  .rept \count
  vmul.vv v8, v16, v24
  .endr
  vadd.vv v16, v8, v24
  .rept \distance
  \filler
  .endr
  lw s8, REMOTE_WORD(tp)
  fm_check s8, 0x5eed1234, \code
  .endr
  .endr
  .endr
.endm

.macro lmul_sweep code, filler, distances:vararg
  vsetvli t4, zero, e32, m1, ta, ma
  queue_sweep \code, "\filler", \distances
  vsetvli t4, zero, e32, m2, ta, ma
  queue_sweep \code + 1, "\filler", \distances
  vsetvli t4, zero, e32, m4, ta, ma
  queue_sweep \code + 2, "\filler", \distances
  vsetvli t4, zero, e32, m8, ta, ma
  queue_sweep \code + 3, "\filler", \distances
.endm

  .text
  .globl main
main:
  mv s11, ra

  # Window bases: local, L2, test controls
  la t0, window_bases
  lw s0, 0(t0)
  lw s1, 4(t0)
  lw s3, 8(t0)

  li t0, 0x5eed1234
  sw t0, REMOTE_WORD(s1)
  mv tp, s1
  li t0, 3
  sw t0, VECTOR_BUSY(s3)
  fence

  # The load right behind the add, then behind one to three scalar, vector
  # arithmetic or local vector load instructions
  addi a1, s0, 0x100
  lmul_sweep 1, "nop", 0
  lmul_sweep 5, "addi a5, a5, 1", 1, 2, 3
  lmul_sweep 9, "vadd.vv v0, v8, v16", 1, 2, 3
  lmul_sweep 13, "vle32.v v24, (a1)", 1, 2, 3

  sw zero, VECTOR_BUSY(s3)
  sw zero, REMOTE_LATENCY(s3)
  fence
  mv ra, s11
  li a0, 0
  ret

  .data
  .align 4
window_bases:
#ifdef FM_TARGET_QEMU
  .word 0x80400000, 0x80410000, 0x80430000
#else
  .word FM_TCDM_BASE, FM_L2_BASE, 0x1F00F000
#endif
