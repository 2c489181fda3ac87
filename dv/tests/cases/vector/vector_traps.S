# fm-test: qemu=none
# Precise vector memory traps: vstart and mtval at the first faulting element,
# earlier elements done, later ones untouched, and a restart from vstart
#include "fm_test.h"

  .text
  .globl main
main:
  mv s11, ra
  la a0, fm_skip_trap
  csrw mtvec, a0
  la s0, buffer
  li s1, FM_L2_BASE + 0x80000 - 8

  # fill v8 with a marker
  vsetivli t0, 8, e32, m1, ta, ma
  li t1, 0x55555555
  vmv.v.x v8, t1

  # misaligned unit-stride base faults at element 0
  addi a0, s0, 2
  vle32.v v8, (a0)
  fm_check s8, FM_CAUSE_LOAD_MISALIGNED, 1
  sub t0, s7, a0
  fm_check t0, 0, 2
  csrr t1, vstart
  fm_check t1, 0, 3

  # a unit-stride load running off the end of L2 faults at element 2
  li t1, 0x11111111
  sw t1, 0(s1)
  sw t1, 4(s1)
  vle32.v v8, (s1)
  fm_check s8, FM_CAUSE_LOAD_ACCESS, 4
  li t1, FM_L2_BASE + 0x80000
  sub t0, s7, t1
  fm_check t0, 0, 5
  csrr t1, vstart
  fm_check t1, 2, 6
  vmv.x.s t2, v8
  fm_check t2, 0x11111111, 7

  # restart from vstart with a valid base: elements 2 to 7 come from the buffer
  csrwi vstart, 2
  vle32.v v8, (s0)
  csrr t1, vstart
  fm_check t1, 0, 8
  addi a3, s0, 64
  vse32.v v8, (a3)
  lw t2, 64(s0)
  fm_check t2, 0x11111111, 9
  lw t2, 72(s0)
  fm_check t2, 0x03020100 + 0x08080808, 10

  # a store that faults part way writes only the earlier elements
  vsetivli t0, 4, e32, m1, ta, ma
  vse32.v v8, (s1)
  fm_check s8, FM_CAUSE_STORE_ACCESS, 11
  csrr t1, vstart
  fm_check t1, 2, 12
  csrw vstart, zero

  # strided: a stride of 2 misaligns element 1
  li a4, FM_TCDM_BASE
  li a5, 2
  vsetivli t0, 3, e32, m1, ta, ma
  vlse32.v v9, (a4), a5
  fm_check s8, FM_CAUSE_LOAD_MISALIGNED, 13
  csrr t1, vstart
  fm_check t1, 1, 14
  addi t2, a4, 2
  sub t2, s7, t2
  fm_check t2, 0, 15
  csrw vstart, zero

  # strided: a stride that wraps the address space faults at element 1
  li a4, 0x80000000
  li a5, 0x80000000
  vlse32.v v9, (a4), a5
  fm_check s8, FM_CAUSE_LOAD_ACCESS, 16
  fm_check s7, 0, 17
  csrr t1, vstart
  fm_check t1, 1, 18
  csrw vstart, zero

  # indexed: the third index points outside the map
  la t0, bad_index
  vle32.v v10, (t0)
  vluxei32.v v11, (s0), v10
  fm_check s8, FM_CAUSE_LOAD_ACCESS, 19
  csrr t1, vstart
  fm_check t1, 2, 20
  csrw vstart, zero

  # masked-off elements never fault
  vsetivli t0, 4, e8, m1, ta, ma
  li t1, 0x3
  vmv.s.x v0, t1
  vsetivli t0, 4, e32, m1, ta, ma
  addi t1, s1, 0
  vle32.v v12, (t1), v0.t
  fm_check s9, 6, 21

  # lanes do not reach the peripheral window
  li t1, FM_EBP_CORE_ID
  vle32.v v12, (t1)
  fm_check s8, FM_CAUSE_LOAD_ACCESS, 22
  csrw vstart, zero

  # user mode: PMP denies a vector store part way
  li t0, FM_TCDM_BASE + 16
  srli t0, t0, 2
  ori t0, t0, 1
  csrw pmpaddr0, t0
  li t0, -1
  csrw pmpaddr1, t0
  li t0, 0x1f18
  csrw pmpcfg0, t0
  li a6, FM_TCDM_BASE + 8
  la s10, 1f
  fm_enter_user user
user:
  vsetivli t0, 4, e32, m1, ta, ma
  vse32.v v8, (a6)
  csrr a7, vstart
  ecall
1:
  fm_check a7, 2, 23
  fm_check s9, 9, 24
  csrw pmpcfg0, zero
  csrw vstart, zero

  mv ra, s11
  li a0, 0
  ret

  .data
  .align 6
buffer:
  .byte 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15
  .byte 16, 17, 18, 19, 20, 21, 22, 23, 24, 25, 26, 27, 28, 29, 30, 31
  .skip 96
bad_index:
  .word 0, 4, 0x7ffffff0, 8
