# fm-test: qemu=none
# Access rules of the address map: fetch regions, peripheral width, atomics
#include "fm_test.h"

  .option arch, +a, +zifencei
  .text
  .globl main
main:
  mv s11, ra
  la a0, fm_skip_trap
  csrw mtvec, a0

  # data accesses to shared memory and L2 are fine
  li s0, FM_TCDM_BASE
  li s1, FM_L2_BASE
  li a0, 0x600d
  sw a0, 0(s0)
  sw a0, 0(s1)
  lw a1, 0(s0)
  lw a2, 0(s1)
  li s2, FM_TCDM_BASE + 3 * FM_TCDM_STRIDE
  sw a0, 0(s2)
  lw a3, 0(s2)
  fm_check s9, 0, 1

  # past the end of shared memory and L2
  li t0, FM_TCDM_BASE + 0x20000
  lw a1, 0(t0)
  li t0, FM_L2_BASE + 0x80000
  sw a1, 0(t0)
  fm_check s9, 2, 2

  # peripherals take 32-bit accesses only
  li s3, FM_EBP_CORE_ID
  lw a4, 0(s3)
  fm_check a4, 0, 3
  lb a4, 0(s3)
  lhu a4, 0(s3)
  sb zero, 16(s3)
  sh zero, 16(s3)
  fm_check s9, 6, 4
  fm_check s8, FM_CAUSE_STORE_ACCESS, 5

  # fetch only from L2 and DRAM
  la s10, 1f
  jr s0
1:
  fm_check s8, FM_CAUSE_FETCH_ACCESS, 6
  la s10, 2f
  jr s3
2:
  li t0, 0x00008067
  sw t0, 4(s1)
  fence.i
  addi t0, s1, 4
  jalr t0
  fm_check s9, 8, 7

  # atomics: AMOs on any shared memory, LR and SC on the own cluster only
  li a0, 5
  amoadd.w a1, a0, (s0)
  amoadd.w a2, a0, (s2)
  amoadd.w a3, a0, (s1)
  fm_check s8, FM_CAUSE_STORE_ACCESS, 8
  lr.w a4, (s2)
  fm_check s8, FM_CAUSE_LOAD_ACCESS, 9
  sc.w a5, a0, (s2)
  fm_check s8, FM_CAUSE_STORE_ACCESS, 10
  lr.w a4, (s1)
  fm_check s9, 12, 11
  lr.w a4, (s0)
  sc.w a5, a0, (s0)
  fm_check a5, 0, 12
  addi t0, s0, 2
  amoswap.w a1, a0, (t0)
  fm_check s8, FM_CAUSE_STORE_MISALIGNED, 13
  fm_check s9, 13, 14

  mv ra, s11
  li a0, 0
  ret
