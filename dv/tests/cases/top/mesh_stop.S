# The last cluster sleeps and is stopped by the host while every other
# cluster keeps loading from its shared memory
#include "fm_test.h"
#include "top_macros.inc"

  .equ REGION_OFFSET, 0x3000
  .equ REGION_WORDS, 64
  .equ PATTERN, 0x51A70000

  .text
  .globl main
main:
  call mesh_identity
  addi t0, s2, -1
  beq s0, t0, target

  # s5 the region, s6 our record: loads, faults, wrong values, done
  li s5, FM_TCDM_BASE + REGION_OFFSET
  slli t0, t0, 24
  add s5, s5, t0
  la s6, stop_records
  slli t0, s3, 4
  add s6, s6, t0
  la t0, fm_skip_trap
  csrw mtvec, t0
  li s9, 0
  li a4, 0
  li a5, 0
  li a6, 0
  la s11, stop_release
  la t0, stop_target_ready
1:
  lw t1, 0(t0)
  beqz t1, 1b

  # every word must read as its pattern or fault, until the host is done.
  # The trap handler counts faults in s9 and uses s7, s8 and t4 to t6.
2:
  andi t0, a6, REGION_WORDS - 1
  slli t1, t0, 2
  add t1, t1, s5
  li t2, PATTERN
  or t2, t2, t0
  mv a3, s9
  li t3, 0
  lw t3, 0(t1)
  bne s9, a3, 3f
  addi a4, a4, 1
  beq t3, t2, 3f
  addi a5, a5, 1
3:
  addi a6, a6, 1
  sw a4, 0(s6)
  sw s9, 4(s6)
  sw a5, 8(s6)
  lw t0, 0(s11)
  beqz t0, 2b
  li t0, 1
  sw t0, 12(s6)
  fence
  bnez s3, mesh_park

  # hart 0 ends the test once every loader and the target have finished
  la t0, stop_records
  li t1, 0
  addi t2, s2, -1
  mul t2, t2, s2
4:
  lw t3, 12(t0)
  beqz t3, 4b
  addi t0, t0, 16
  addi t1, t1, 1
  bltu t1, t2, 4b
  la t0, stop_target_checked
5:
  lw t3, 0(t0)
  beqz t3, 5b
  li a0, 0
  j fm_exit

  # the target writes its region on the first boot and checks it on the
  # second, since shared memory keeps its contents over the stop
target:
  bnez s1, 8f
  la t0, stop_boots
  lw t1, 0(t0)
  addi t1, t1, 1
  sw t1, 0(t0)
  li t0, FM_TCDM_BASE + REGION_OFFSET
  slli t2, s0, 24
  add t0, t0, t2
  li t2, 0
  li t4, PATTERN
  li t5, 1
  bne t1, t5, 7f
6:
  or t3, t4, t2
  sw t3, 0(t0)
  addi t0, t0, 4
  addi t2, t2, 1
  li t3, REGION_WORDS
  bltu t2, t3, 6b
  fence
  la t0, stop_target_ready
  li t1, 1
  sw t1, 0(t0)
  fence
  j 8f
7:
  lw t3, 0(t0)
  or t5, t4, t2
  fm_check_reg t3, t5, 1
  addi t0, t0, 4
  addi t2, t2, 1
  li t3, REGION_WORDS
  bltu t2, t3, 7b
  la t0, stop_target_checked
  li t1, 1
  sw t1, 0(t0)
  fence
8:
  j mesh_park

#include "mesh_common.inc"

  .data
  .align 6
  .globl stop_boots
stop_boots:
  .word 0
  .globl stop_target_ready
stop_target_ready:
  .word 0
  .globl stop_target_checked
stop_target_checked:
  .word 0
  .globl stop_release
stop_release:
  .word 0
  .globl stop_records
stop_records:
  .zero 16 * 16
