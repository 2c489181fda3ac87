# fm-test: qemu=none core-args=data_stall=0,fetch_stall=0,fetch_miss=0,store_hold=0
# Local shared-memory load-use distance and back-to-back rates, with every
# request accepted in its first cycle at the port. Each figure is the
# difference between a run of 32 and a run of 16, so fixed costs cancel.
#include "fm_test.h"

  .equ TCDM, 0x10000000
  .equ RING_WORDS, 8

# Cycles of \count repetitions of \body into \reg
.macro timed reg, count, body
  csrr s2, mcycle
  .rept \count
  \body
  .endr
  csrr s3, mcycle
  sub \reg, s3, s2
.endm

.macro chase
  lw a2, 0(a0)
  lw a0, 0(a2)
.endm

# The destination is also the base, so each load also waits until the
# older load's data is written
.macro chase_same
  lw a0, 0(a0)
.endm

.macro independent_loads
  lw s0, 0(a1)
  lw s1, 4(a1)
  lw a2, 8(a1)
  lw a3, 12(a1)
  lw a4, 16(a1)
  lw a5, 20(a1)
  lw a0, 24(a1)
  lw t0, 28(a1)
.endm

.macro stores
  sw a2, 0(a1)
  sw a2, 4(a1)
  sw a2, 8(a1)
  sw a2, 12(a1)
  sw a2, 16(a1)
  sw a2, 20(a1)
  sw a2, 24(a1)
  sw a2, 28(a1)
.endm

# A load, three or four independent instructions, then its use
.macro use_after_three
  lw a0, 0(a1)
  addi a2, a2, 1
  addi a3, a3, 1
  addi a4, a4, 1
  add a5, a5, a0
.endm

.macro use_after_four
  lw a0, 0(a1)
  addi a2, a2, 1
  addi a3, a3, 1
  addi a4, a4, 1
  addi s0, s0, 1
  add a5, a5, a0
.endm

  .text
  .globl main
main:
  mv s11, ra

  # A ring of pointers in the local shared memory
  li a1, TCDM
  li t0, RING_WORDS - 1
  mv t1, a1
1:
  addi t2, t1, 4
  sw t2, 0(t1)
  mv t1, t2
  addi t0, t0, -1
  bnez t0, 1b
  sw a1, 0(t1)
  fence

  # Dependent loads: five cycles from one load's execute to the next, six
  # when each load overwrites its own base
  mv a0, a1
  timed s4, 8, chase
  timed s5, 16, chase
  sub t0, s5, s4
  fm_check t0, 16 * 5, 1

  timed s4, 16, chase_same
  timed s5, 32, chase_same
  sub t0, s5, s4
  fm_check t0, 16 * 6, 6

  # Independent loads: one per cycle
  timed s4, 2, independent_loads
  timed s5, 4, independent_loads
  sub t0, s5, s4
  fm_check t0, 16, 2

  # Stores: one per cycle
  timed s4, 2, stores
  timed s5, 4, stores
  sub t0, s5, s4
  fm_check t0, 16, 3
  fence

  # Four independent instructions hide the load, three leave one stall
  timed s4, 16, use_after_four
  timed s5, 32, use_after_four
  sub t0, s5, s4
  fm_check t0, 16 * 6, 4

  timed s4, 16, use_after_three
  timed s5, 32, use_after_three
  sub t0, s5, s4
  fm_check t0, 16 * 6, 5

  mv ra, s11
  li a0, 0
  ret
