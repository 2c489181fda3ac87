# Core 0 of cluster 0 queues an LMUL 8 vexp with a chained store and goes to sleep at once
#include "fm_test.h"
#include "top_macros.inc"

  .equ INPUT_BASE, FM_TCDM_BASE + 0x1000
  .equ OUTPUT_BASE, FM_TCDM_BASE + 0x2000
  .equ COMMAND_RUN, 1
  .equ COMMAND_DUMP, 2
  .equ COMMAND_EXIT, 4

  .text
  .globl main
main:
  cluster0_only
  li t0, FM_EBP_CORE_ID
  lw t1, 0(t0)
  bnez t1, park

  la t0, vector_boots
  lw s2, 0(t0)
  addi s2, s2, 1
  sw s2, 0(t0)
  la t0, vector_max
  lw s3, 0(t0)
  li s4, INPUT_BASE
  li s5, OUTPUT_BASE
  vsetvli s6, zero, e16, m8, ta, ma
  slli s7, s6, 1

  # the input row goes to shared memory on every boot, the output only on the first
  la t0, vector_input
  vle16.v v8, (t0)
  vse16.v v8, (s4)
  li t1, 1
  bne s2, t1, 1f
  vmv.v.i v16, 0
  vse16.v v16, (s5)
1:
  fence

  # boot number and wait count, posted so that the core sleeps right after a RUN
  slli s9, s2, 16
command_loop:
  addi s9, s9, 1
  la t0, vector_waits
  sw s9, 0(t0)
  li t0, FM_EBP_EVT_MASK
  li t1, FM_EVT_DOORBELL
  sw t1, 0(t0)
  li t0, FM_EBP_EVT_WAIT
  lw t1, 0(t0)
  li t0, FM_EBP_DOORBELL
  lw s8, 0(t0)
  sw s8, 0(t0)
  li t0, FM_EBP_EVT_STATUS
  li t1, FM_EVT_DOORBELL
  sw t1, 0(t0)

  andi t0, s8, COMMAND_RUN
  beqz t0, 2f
  # No fence, so the store can still be queued behind the exponential when we sleep
  vle16.v v8, (s4)
  vexp_vx 16, 8, 19
  vse16.v v16, (s5)
  j command_loop
2:
  andi t0, s8, COMMAND_DUMP
  beqz t0, 3f
  fence
  la t0, vector_dumps
  lw t1, 0(t0)
  la t2, vector_dump
  mul t3, t1, s7
  add t2, t2, t3
  vle16.v v24, (s5)
  vse16.v v24, (t2)
  vmv.v.i v16, 0
  vse16.v v16, (s5)
  fence
  addi t1, t1, 1
  sw t1, 0(t0)
  j command_loop
3:
  andi t0, s8, COMMAND_EXIT
  beqz t0, command_loop
  li a0, 0
  j fm_exit

park:
  wfi
  j park

  .data
  .align 6
  .globl vector_boots
vector_boots:
  .word 0
  .globl vector_waits
vector_waits:
  .word 0
  .globl vector_dumps
vector_dumps:
  .word 0
  .globl vector_max
vector_max:
  .word 0
  .align 6
  .globl vector_input
vector_input:
  .zero 256
  .align 6
  .globl vector_dump
vector_dump:
  .zero 24 * 256
