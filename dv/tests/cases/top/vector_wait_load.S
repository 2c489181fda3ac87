# Blocking loads behind a vector instruction that waits in write-back
#include "fm_test.h"

  .equ SOURCE, FM_TCDM_BASE + 0x1000
  .equ SOURCE_WORDS, 256
  .equ SINK, FM_TCDM_BASE + 0x2000
  .equ SPILL, FM_TCDM_BASE + 0x3000
  .equ FINAL, FM_TCDM_BASE + 0x4000
  .equ L2_TARGET, FM_L2_BASE + 0x4000
  .equ REMOTE_TARGET, FM_TCDM_BASE + FM_TCDM_STRIDE + 0x1000
  .equ LOAD_OFFSET, 1080
  .equ TARGET_WORDS, 8
  .equ STRIDE, 8
  # Elements left after vstart in a serial access, so that a case stays short
  # at LMUL 8 and still outlasts the load's round trip
  .equ SERIAL_ELEMENTS, 12
  .equ SERIAL_CASES, 6 * 4 * 2 + 2
  .equ QUEUE_CASES, 6 * 4 * 4
  .equ TARGETS, 3
  # SEW 32, tail and mask agnostic, LMUL 1 in the low bits
  .equ VTYPE_E32, 0xD0
  .equ CASES, TARGETS * (SERIAL_CASES + QUEUE_CASES)

  # Serial vector accesses: vstart is nonzero, so the access waits in
  # write-back until its last element while the load behind it issues
  .macro access_load
  vle32.v v8, (a0)
  .endm
  .macro access_store
  vse32.v v8, (a1)
  .endm
  .macro access_strided_load
  vlse32.v v8, (a0), t5
  .endm
  .macro access_strided_store
  vsse32.v v8, (a1), t5
  .endm
  .macro access_masked_load
  vle32.v v8, (a0), v0.t
  .endm
  .macro access_masked_store
  vse32.v v8, (a1), v0.t
  .endm

  .macro filler distance
  .rept \distance
  addi t0, t0, 1
  .endr
  .endm

  # The loaded group goes to shared memory for the store comparison
  .macro spill kind
  .ifc \kind, load
  vse32.v v8, (a2)
  .endif
  .ifc \kind, strided_load
  vse32.v v8, (a2)
  .endif
  .ifc \kind, masked_load
  vse32.v v8, (a2)
  .endif
  .endm

  # One stub per access and distance, at the vtype in s7
  .macro serial_case kind, distance
case_serial_\kind\()_d\distance:
  addi s11, s11, 1
  vsetvl t4, t6, s7
  addi t3, t4, -SERIAL_ELEMENTS
  li t2, 3
  bge t3, t2, 1f
  mv t3, t2
1:
  csrw vstart, t3
  access_\kind
  filler \distance
  lw s8, LOAD_OFFSET(tp)
  add s5, s5, s8
  spill \kind
  ret
  .endm

  # EEW 8 at SEW 32 and LMUL 2, from vstart 3
  .macro narrow_case distance
case_serial_vlse8_d\distance:
  addi s11, s11, 1
  vsetvli t4, t6, e32, m2, ta, ma
  li t3, 3
  csrw vstart, t3
  vlse8.v v26, (a0), t5
  filler \distance
  lw s8, LOAD_OFFSET(tp)
  add s5, s5, s8
  vse8.v v26, (a2)
  ret
  .endm

  # The last s6 multiplies of the run fill the four-entry issue queue, so
  # the add waits in write-back for an entry while the load behind it issues
  .macro queue_case distance
case_queue_d\distance:
  addi s11, s11, 1
  vsetvl t4, t6, s7
  slli t0, s6, 2
  la t1, 2f
  sub t1, t1, t0
  jr t1
  .rept 8
  vmul.vv v8, v16, v24
  .endr
2:
  vadd.vv v16, v8, v24
  filler \distance
  lw s8, LOAD_OFFSET(tp)
  add s5, s5, s8
  ret
  .endm

  .text
  .globl main
main:
  csrr t0, mhartid
  bnez t0, park
  mv s9, ra

  # Vector sources in shared memory, and the words the loads read
  li a0, SOURCE
  li t1, SOURCE_WORDS
  li t2, 0x9E3779B9
  mv t3, t2
1:
  sw t3, 0(a0)
  add t3, t3, t2
  addi a0, a0, 4
  addi t1, t1, -1
  bnez t1, 1b
  li a0, L2_TARGET + LOAD_OFFSET
  li a1, REMOTE_TARGET + LOAD_OFFSET
  li t1, TARGET_WORDS
  li t3, 0x1C000000
1:
  sw t3, 0(a0)
  xori t4, t3, 0x7FF
  sw t4, 0(a1)
  addi t3, t3, 0x101
  addi a0, a0, 4
  addi a1, a1, 4
  addi t1, t1, -1
  bnez t1, 1b
  fence

  # Every vector register from the source, and odd multipliers
  li a0, SOURCE
  li t6, -1
  vsetvli t0, t6, e32, m8, ta, ma
  vle32.v v0, (a0)
  addi t1, a0, 100
  vle32.v v8, (t1)
  addi t1, a0, 200
  vle32.v v16, (t1)
  addi t1, a0, 300
  vle32.v v24, (t1)
  vor.vi v24, v24, 1

  li a1, SINK
  li a2, SPILL
  li t5, STRIDE
  li s5, 0
  li s11, 0
  li s10, 0
pass:
  la t0, wait_targets
  slli t1, s10, 2
  add t0, t0, t1
  lw tp, 0(t0)
  call serial_cases
  call queue_cases
  addi s10, s10, 1
  li t0, TARGETS
  bltu s10, t0, pass

  # Final register groups and the load sum
  vsetvli t0, t6, e32, m8, ta, ma
  slli t0, t0, 2
  li t1, FINAL
  vse32.v v8, (t1)
  add t1, t1, t0
  vse32.v v16, (t1)
  add t1, t1, t0
  vse32.v v24, (t1)
  la t0, wait_result
  sw s5, 0(t0)
  sw s11, 4(t0)
  fence
  li a0, 0
  li t0, CASES
  beq s11, t0, 1f
  li a0, 3
1:
  mv ra, s9
  ret

park:
  wfi
  j park

# Every serial stub at LMUL 1 to 8, then the stubs of the first sequence
serial_cases:
  mv s4, ra
  li s7, VTYPE_E32
1:
  la s3, serial_table
2:
  lw t0, 0(s3)
  jalr t0
  addi s3, s3, 4
  la t0, serial_table_end
  bltu s3, t0, 2b
  addi s7, s7, 1
  li t0, VTYPE_E32 + 4
  bltu s7, t0, 1b
  .irp distance, 0, 2
  call case_serial_vlse8_d\distance
  .endr
  mv ra, s4
  ret

# Every queue stub with 3 to 8 multiplies at LMUL 1 to 8
queue_cases:
  mv s4, ra
  li s7, VTYPE_E32
1:
  li s6, 3
2:
  .irp distance, 0, 1, 2, 3
  call case_queue_d\distance
  .endr
  addi s6, s6, 1
  li t0, 9
  bltu s6, t0, 2b
  addi s7, s7, 1
  li t0, VTYPE_E32 + 4
  bltu s7, t0, 1b
  mv ra, s4
  ret

  .irp kind, load, store, strided_load, strided_store, masked_load, masked_store
  .irp distance, 0, 2
  serial_case \kind, \distance
  .endr
  .endr
  .irp distance, 0, 2
  narrow_case \distance
  .endr
  .irp distance, 0, 1, 2, 3
  queue_case \distance
  .endr

  .section .rodata
  .align 2
serial_table:
  .irp kind, load, store, strided_load, strided_store, masked_load, masked_store
  .irp distance, 0, 2
  .word case_serial_\kind\()_d\distance
  .endr
  .endr
serial_table_end:

  .data
  .align 2
wait_targets:
  .word L2_TARGET, REMOTE_TARGET, wait_dram

  .align 6
wait_dram:
  .zero LOAD_OFFSET
  .word 0x80D0A001, 0x80D0A102, 0x80D0A203, 0x80D0A304
  .align 6
  .globl wait_result
wait_result:
  .zero 8
  .globl wait_result_end
wait_result_end:
