# fm-test: qemu=none
# AMOs and LR/SC on the own cluster's shared memory
#include "fm_test.h"

  .option arch, +a
  .text
  .globl main
main:
  mv s11, ra
  li s0, FM_TCDM_BASE + 0x100
  li a0, 10
  sw a0, 0(s0)

  li a1, 5
  amoadd.w a2, a1, (s0)
  fm_check a2, 10, 1
  amoswap.w a2, a1, (s0)
  fm_check a2, 15, 2
  li a1, 0x0c
  amoxor.w a2, a1, (s0)
  amoand.w a2, a1, (s0)
  amoor.w a2, a1, (s0)
  lw a3, 0(s0)
  fm_check a3, 0x0c, 3
  li a1, -4
  amomin.w a2, a1, (s0)
  amomax.w a2, a1, (s0)
  fm_check a2, -4, 4
  li a1, 7
  amominu.w a2, a1, (s0)
  amomaxu.w a2, a1, (s0)
  lw a3, 0(s0)
  fm_check a3, 7, 5
  amoadd.w zero, a1, (s0)

  # LR/SC pairs
  lr.w a4, (s0)
  addi a4, a4, 1
  sc.w a5, a4, (s0)
  fm_check a5, 0, 6
  sc.w a5, a4, (s0)
  fm_check a5, 1, 7

  # a store to the reserved word clears the reservation
  lr.w a4, (s0)
  sw a4, 0(s0)
  sc.w a5, a4, (s0)
  fm_check a5, 1, 8

  # a store elsewhere does not, another LR moves it
  lr.w a4, (s0)
  sw a4, 4(s0)
  sc.w a5, a4, (s0)
  fm_check a5, 0, 9
  lr.w a4, (s0)
  addi t0, s0, 8
  lr.w a4, (t0)
  sc.w a5, a4, (s0)
  fm_check a5, 1, 10

  # an AMO to the reserved word also clears it
  lr.w a4, (s0)
  amoadd.w zero, a1, (s0)
  sc.w a5, a4, (s0)
  fm_check a5, 1, 11

  mv ra, s11
  li a0, 0
  ret
