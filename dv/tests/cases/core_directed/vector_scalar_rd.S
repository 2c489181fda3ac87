# fm-test: qemu=compare qemu-map=0x80400000:0x10000000:0x1000,0x80430000:0x1f00f000:0x100
# Vector instructions leave the scalar register that their vd field names
# alone, and the scalar-returning ones write their rd
#include "fm_test.h"

  .equ VDONE_RESULT, 0x010
  .equ VECTOR_BUSY, 0x030

# Registers that vd fields name, each holding 0xA5000000 plus its number.
# s2 to s4 hold the bases, s11 the return address, t3 is scratch and t6
# belongs to fm_check.
#define NAMED 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16, 17, 21, 22, 24, 29, 30

.macro set_named
  .irp reg, NAMED
  li x\reg, 0xA5000000 + \reg
  .endr
.endm

.macro check_named code
  .irp reg, NAMED
  fm_check x\reg, 0xA5000000 + \reg, \code + \reg
  .endr
.endm

  .text
  .globl main
main:
  mv s11, ra

  # Window bases: local, test controls
  la t0, window_bases
  lw s2, 0(t0)
  lw s3, 4(t0)
  addi s4, s2, 0x100
  set_named

  # Arithmetic, unmasked and masked
  vsetvli t3, zero, e32, m1, ta, ma
  fm_check t3, 8, 1
  vadd.vx v5, v1, x10
  vadd.vv v6, v7, v12
  vmul.vx v7, v2, x11
  vmv.v.i v14, 0
  vadd.vx v15, v1, x16, v0.t
  vsub.vv v16, v17, v9, v0.t
  check_named 100

  # Fast local loads and stores from vstart 0, unit-stride and strided
  li t3, 4
  vle32.v v8, (s4)
  vse32.v v9, (s4)
  vlse32.v v10, (s4), t3
  vsse32.v v11, (s4), t3
  vle32.v v12, (s4), v0.t
  vse32.v v13, (s4), v0.t
  check_named 200

  # Serial accesses: from a nonzero vstart, and indexed
  li t3, 2
  csrw vstart, t3
  vle32.v v17, (s4)
  csrw vstart, t3
  vse32.v v21, (s4)
  vluxei32.v v22, (s4), v14
  vsuxei32.v v24, (s4), v14
  check_named 300

  # Scalar-returning instructions write their rd with the result, which the
  # stub returns as configured
  vmv.v.x v0, x22
  vmv.v.x v4, x24
  li t3, 0xA5000018
  sw t3, VDONE_RESULT(s3)
  fence
  vmv.x.s s7, v4
  fm_check s7, 0xA5000018, 2
  li t3, 3
  sw t3, VDONE_RESULT(s3)
  fence
  vcpop.m s9, v0
  fm_check s9, 3, 3
  li t3, 1
  sw t3, VDONE_RESULT(s3)
  fence
  vfirst.m s10, v0
  fm_check s10, 1, 4
  check_named 400

  # A stub that takes four cycles per instruction fills the issue queue, so
  # the later instructions wait in write-back for an entry
  li t3, 4
  sw t3, VECTOR_BUSY(s3)
  fence
  vadd.vx v5, v1, x10
  vadd.vx v6, v1, x11
  vadd.vv v7, v2, v12
  vmul.vx v8, v3, x13
  vadd.vx v9, v1, x14
  vle32.v v10, (s4)
  vadd.vx v11, v1, x15
  vse32.v v12, (s4)
  vsub.vv v13, v5, v16
  vadd.vx v29, v1, x17
  vadd.vx v30, v1, x21
  vle32.v v4, (s4)
  fence
  check_named 500
  sw zero, VECTOR_BUSY(s3)
  fence

  mv ra, s11
  li a0, 0
  ret

  .data
  .align 4
window_bases:
#ifdef FM_TARGET_QEMU
  .word 0x80400000, 0x80430000
#else
  .word FM_TCDM_BASE, 0x1F00F000
#endif
