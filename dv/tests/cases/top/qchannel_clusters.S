# Core 0 of every cluster counts its boots and folds each doorbell into a hash
#include "fm_test.h"
#include "top_macros.inc"

  .equ EXIT, 0x80
  .equ MAX_CLUSTERS, 4

  .text
  .globl main
main:
  li t0, FM_EBP_CLUSTER_ID
  lw s0, 0(t0)
  slli s1, s0, 2

  # boots survive the cluster reset in DRAM
  la t0, cluster_boots
  add t0, t0, s1
  lw s2, 0(t0)
  addi s2, s2, 1
  sw s2, 0(t0)

  li t0, FM_EBP_EVT_MASK
  li t1, FM_EVT_DOORBELL
  sw t1, 0(t0)

wait_loop:
  la t0, cluster_waits
  add t0, t0, s1
  lw t1, 0(t0)
  addi t1, t1, 1
  sw t1, 0(t0)
  fence
  li t0, FM_EBP_EVT_WAIT
  lw t1, 0(t0)

  li t0, FM_EBP_DOORBELL
  lw s3, 0(t0)
  sw s3, 0(t0)
  li t0, FM_EBP_EVT_STATUS
  li t1, FM_EVT_DOORBELL
  sw t1, 0(t0)
  andi t1, s3, EXIT
  bnez t1, finish

  # hash = hash * 31 + (doorbell ^ boots << 8 ^ cluster << 16)
  slli t2, s2, 8
  xor t2, t2, s3
  slli t3, s0, 16
  xor t2, t2, t3
  la t0, cluster_hashes
  add t0, t0, s1
  lw t1, 0(t0)
  li t3, 31
  mul t1, t1, t3
  add t1, t1, t2
  sw t1, 0(t0)
  j wait_loop

finish:
  li a0, 0
  j fm_exit

  .data
  .align 6
  .globl cluster_boots
cluster_boots:
  .zero 4 * MAX_CLUSTERS
  .globl cluster_waits
cluster_waits:
  .zero 4 * MAX_CLUSTERS
  .globl cluster_hashes
cluster_hashes:
  .zero 4 * MAX_CLUSTERS
