# Code written by stores runs after fence.i or a FLUSH write, from DRAM and L2
#include "fm_test.h"
#include "top_macros.inc"

  .option arch, +zifencei
  .equ ICACHE_MISSES, FM_PERIPH_BASE + 0x2004
  .equ L2_ROUTINE, FM_L2_BASE + 0x2000
  .equ LI_A0, 0x00000513
  .equ RET, 0x00008067
  # c.li a0, 3 and c.jr ra in one word
  .equ C_LI_A0_3_RET, 0x8082450d

  .text
  .globl main
main:
  cluster0_cores
  li t0, 2
  bgeu s1, t0, park
  li s2, 2
  barrier_setup 2
  bnez s1, writer

  # Core 0 rewrites a routine in DRAM and runs it after its own fence.i
  la s0, dram_routine
  call dram_routine
  fm_check a0, 1, 1
  li t0, LI_A0 | (2 << 20)
  sw t0, 0(s0)
  li t0, RET
  sw t0, 4(s0)
  fence.i
  jalr ra, 0(s0)
  fm_check a0, 2, 2
  li t0, C_LI_A0_3_RET
  sw t0, 0(s0)
  fence.i
  jalr ra, 0(s0)
  fm_check a0, 3, 3

  # The same in L2, twice, so that the second run finds the first in the cache
  li s3, L2_ROUTINE
  li t0, LI_A0 | (4 << 20)
  sw t0, 0(s3)
  li t0, RET
  sw t0, 4(s3)
  fence.i
  jalr ra, 0(s3)
  fm_check a0, 4, 4
  li t0, LI_A0 | (5 << 20)
  sw t0, 0(s3)
  fence.i
  jalr ra, 0(s3)
  fm_check a0, 5, 5

  # Core 1 rewrites a routine that core 0 has just run and writes FLUSH.
  # Core 0 reaches the routine through a register only after the barrier.
  la s0, shared_routine
  jalr ra, 0(s0)
  fm_check a0, 1, 6
  li t0, ICACHE_MISSES
  lw s4, 0(t0)
  barrier_wait 0
  barrier_wait 1
  la s0, shared_routine
  jalr ra, 0(s0)
  fm_check a0, 6, 7
  li t0, ICACHE_MISSES
  lw s5, 0(t0)
  bltu s4, s5, 1f
  fm_fail 8
1:
  la t0, icache_result
  sw a0, 0(t0)
  li a0, 0
  j fm_exit

writer:
  barrier_wait 0
  la s0, shared_routine
  li t0, LI_A0 | (6 << 20)
  sw t0, 0(s0)
  li t0, RET
  sw t0, 4(s0)
  fence
  li t0, FM_ICACHE_FLUSH
  sw zero, 0(t0)
  barrier_wait 1
  j park

  park_routine

  wait_event_routine

  .data
  .align 6
dram_routine:
  li a0, 1
  ret
  .skip 8
  .align 6
shared_routine:
  li a0, 1
  ret
  .align 4
  .globl icache_result
icache_result:
  .word 0xFFFFFFFF
  .globl icache_result_end
icache_result_end:
