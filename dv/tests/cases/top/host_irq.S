# Hart 0 sets HOST_IRQ bit 0 on every doorbell, until doorbell bit 1 ends the program
#include "fm_test.h"
#include "top_macros.inc"

  .equ STOP_BELL, 2

  .text
  .globl main
main:
  cluster0_only
  li t0, FM_EBP_CORE_ID
  lw t1, 0(t0)
  bnez t1, park
  li s0, FM_EBP_BASE
  li t1, FM_EVT_DOORBELL
  sw t1, FM_EBP_EVT_MASK - FM_EBP_BASE(s0)
  li s1, 1
  li s2, 0
  la t0, irq_ready
  sw s1, 0(t0)
  fence

  # the store to HOST_IRQ follows the wake directly, so its cycle does not
  # depend on the doorbell value
wait:
  lw t2, FM_EBP_EVT_WAIT - FM_EBP_BASE(s0)
  sw s1, FM_EBP_HOST_IRQ - FM_EBP_BASE(s0)
  lw t3, FM_EBP_DOORBELL - FM_EBP_BASE(s0)
  sw t3, FM_EBP_DOORBELL - FM_EBP_BASE(s0)
  li t1, FM_EVT_DOORBELL
  sw t1, FM_EBP_EVT_STATUS - FM_EBP_BASE(s0)
  andi t3, t3, STOP_BELL
  bnez t3, done
  addi s2, s2, 1
  j wait

done:
  la t0, irq_rounds
  sw s2, 0(t0)
  fm_pass

  park_routine

  .data
  .align 2
  .globl irq_rounds
irq_rounds:
  .word 0
  .globl irq_ready
irq_ready:
  .word 0
