# fm-test: qemu=none cores=2
# Event unit registers: IDs, software events between cores, sticky status
# cleared by writing ones, and the host interrupt register
#include "fm_test.h"

  .equ FLAG, FM_TCDM_BASE + 0x8000

  .text
  .globl main
main:
  mv s11, ra
  li t0, FM_EBP_CORE_ID
  lw s1, 0(t0)
  fm_check_reg s1, a0, 1
  li t0, FM_EBP_CLUSTER_ID
  lw t1, 0(t0)
  fm_check t1, 0, 2
  li t0, FM_EBP_EVT_MASK
  li t1, FM_EVT_SOFTWARE
  sw t1, 0(t0)
  bnez s1, core1

  # core 0 wakes core 1, then waits for its answer
  li t0, FM_EBP_SW_EVENT
  li t1, 2
  sw t1, 0(t0)
  li t0, FM_EBP_EVT_WAIT
  lw t1, 0(t0)
  fm_check t1, FM_EVT_SOFTWARE, 3
  li t0, FLAG
  lw t1, 0(t0)
  fm_check t1, 0x600d, 4

  # status stays set until cleared, and only the written ones clear
  li t0, FM_EBP_EVT_STATUS
  lw t1, 0(t0)
  fm_check t1, FM_EVT_SOFTWARE, 5
  li t1, FM_EVT_DMA
  sw t1, 0(t0)
  lw t1, 0(t0)
  fm_check t1, FM_EVT_SOFTWARE, 6
  li t1, FM_EVT_SOFTWARE
  sw t1, 0(t0)
  lw t1, 0(t0)
  fm_check t1, 0, 7

  li t0, FM_EBP_HOST_IRQ
  li t1, 0x5
  sw t1, 0(t0)

  mv ra, s11
  li a0, 0
  ret

core1:
  li t0, FM_EBP_EVT_WAIT
  lw t1, 0(t0)
  li t0, FM_EBP_EVT_STATUS
  li t1, FM_EVT_SOFTWARE
  sw t1, 0(t0)
  li t0, FLAG
  li t1, 0x600d
  sw t1, 0(t0)
  fence
  li t0, FM_EBP_SW_EVENT
  li t1, 1
  sw t1, 0(t0)
1:
  wfi
  j 1b
