# fm-test: qemu=none core-args=data_stall=0,fetch_stall=0,fetch_miss=0,store_hold=0
# Requests held at the port: stores traced before their commit, and the cost
# of a local load that waits one or two cycles for its grant
#include "fm_test.h"

  .equ CONTROL, 0x1F00F000
  .equ PORT_HOLD, 0x028
  .equ TRACE_HOLD, 0x02C
  .equ TCDM, 0x10000000

# A store held for \cycles, followed by two ALU instructions
.macro held_store cycles, value, code
  li t0, \cycles
  li t1, \value
  sw t0, PORT_HOLD(s10)
  sw t1, 0(a1)
  addi a2, a2, 1
  addi a3, a3, 1
  lw t2, 0(a1)
  fm_check t2, \value, \code
.endm

# Cycles into \cycles_reg and trace hold cycles into \hold_reg of a local
# load held for \cycles and followed by eight ALU instructions
.macro held_load cycles, cycles_reg, hold_reg
  lw s4, TRACE_HOLD(s10)
  li t0, \cycles
  sw t0, PORT_HOLD(s10)
  csrr s2, mcycle
  lw a0, 0(a1)
  .rept 8
  addi a2, a2, 1
  .endr
  csrr s3, mcycle
  sub \cycles_reg, s3, s2
  lw s5, TRACE_HOLD(s10)
  sub \hold_reg, s5, s4
.endm

  .text
  .globl main
main:
  mv s11, ra
  li s10, CONTROL
  li a1, TCDM

  # The store trace shows each store before the commit of its instruction,
  # which the testbench checks
  held_store 3, 0x1111, 1
  held_store 6, 0x2222, 2
  held_store 1, 0x3333, 3

  # One cycle of waiting costs nothing, two cost two cycles of trace hold
  held_load 0, s6, s7
  fm_check s7, 0, 4
  held_load 1, s8, s9
  fm_check s9, 0, 5
  sub t0, s8, s6
  fm_check t0, 0, 6
  held_load 2, s8, s9
  fm_check s9, 2, 7
  sub t0, s8, s6
  fm_check t0, 2, 8

  mv ra, s11
  li a0, 0
  ret
