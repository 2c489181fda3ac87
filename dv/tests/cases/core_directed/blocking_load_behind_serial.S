# fm-test: qemu=compare qemu-map=0x80400000:0x10000000:0x1000,0x80410000:0x1c000000:0x1000,0x80420000:0x11000000:0x1000,0x80430000:0x1f00f000:0x100 core-args=min_parked_done=60,min_arrive_done=6
# A blocking load or AMO right behind a serial vector access from a nonzero
# vstart, whose response comes before, with or after the access's completion
#include "fm_test.h"

  .option arch, +a

  .equ VMEM_DELAY, 0x018
  .equ REMOTE_LATENCY, 0x034
  .equ LATENCY_LAST, 24
  .equ REMOTE_WORD, 1080

# One access form from the given vstart, over three completion delays and
# response latencies of 2 to LATENCY_LAST cycles. The access covers local words that the load never
# touches, so the load issues as soon as the access is in write-back.
.macro serial_sweep code, vtype, vstart, access, load, result, expected
  .irp delay, 0, 6, 16
  li s5, \delay
  sw s5, VMEM_DELAY(s3)
  li s6, 2
1:
  sw s6, REMOTE_LATENCY(s3)
  fence
  li a2, 7
  vsetvli t4, a2, \vtype
  li a3, \vstart
  csrw vstart, a3
  \access
  \load
  fm_check \result, \expected, \code
  addi s6, s6, 1
  li a3, LATENCY_LAST
  bleu s6, a3, 1b
  .endr
.endm

  .text
  .globl main
main:
  mv s11, ra

  # Window bases: local, L2, other cluster, test controls
  la t0, window_bases
  lw s0, 0(t0)
  lw s1, 4(t0)
  lw s2, 8(t0)
  lw s3, 12(t0)

  # Words the loads read
  li t0, 0x13572468
  sw t0, REMOTE_WORD(s1)
  li t0, 0x2468ace0
  sw t0, REMOTE_WORD(s2)
  fence

  # Operands of the accesses
  addi a1, s0, 0x100
  li t5, 4
  mv tp, s1
  addi a0, s2, REMOTE_WORD - 64
  addi a4, s2, REMOTE_WORD

  # Unit-stride and strided loads and stores, masked or not, to L2 and to
  # the other cluster
  serial_sweep 1, "e32, m2, ta, ma", 3, "vlse8.v v26, (a1), t5", "lw s8, REMOTE_WORD(tp)", s8, 0x13572468
  serial_sweep 2, "e8, m1, ta, ma", 1, "vle8.v v26, (a1)", "lbu s8, REMOTE_WORD+1(tp)", s8, 0x24
  serial_sweep 3, "e16, m4, ta, mu", 6, "vsse8.v v24, (a1), t5, v0.t", "lh s8, REMOTE_WORD+2(tp)", s8, 0x1357
  serial_sweep 4, "e32, m8, ta, ma", 2, "vse8.v v24, (a1)", "c.lw a5, 64(a0)", a5, 0x2468ace0
  serial_sweep 5, "e32, m1, tu, mu", 5, "vle8.v v26, (a1), v0.t", "amoadd.w s8, zero, (a4)", s8, 0x2468ace0
  serial_sweep 6, "e16, m2, ta, ma", 4, "vlse8.v v26, (a1), t5, v0.t", "lb s8, REMOTE_WORD+3(tp)", s8, 0x13

  sw zero, VMEM_DELAY(s3)
  sw zero, REMOTE_LATENCY(s3)
  fence
  mv ra, s11
  li a0, 0
  ret

  .data
  .align 4
window_bases:
#ifdef FM_TARGET_QEMU
  .word 0x80400000, 0x80410000, 0x80420000, 0x80430000
#else
  .word FM_TCDM_BASE, FM_L2_BASE, FM_TCDM_BASE + FM_TCDM_STRIDE, 0x1F00F000
#endif
