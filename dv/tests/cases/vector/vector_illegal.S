# fm-test: qemu=compare builds=large,small
# Reserved vector encodings that every RVV implementation rejects
#include "fm_test.h"

  .text
  .globl main
main:
  mv s11, ra
  la a0, fm_skip_trap
  csrw mtvec, a0

  # SEW 64 sets vill and any vector instruction is then illegal
  li a0, 4
  vsetvli t0, a0, e64, m1, ta, ma
  csrr a1, vtype
  csrr a2, vl
  vadd.vv v1, v2, v3
  fm_check s9, 1, 1

  # register groups misaligned for LMUL
  vsetvli t0, a0, e32, m2, ta, ma
  vadd.vv v1, v2, v4
  vadd.vv v2, v3, v4
  vle32.v v3, (sp)
  vsetvli t0, a0, e8, m8, ta, ma
  vand.vv v8, v12, v16
  fm_check s9, 5, 2

  # masked destination on v0
  vsetvli t0, a0, e16, m1, ta, ma
  vadd.vv v0, v2, v3, v0.t
  vle16.v v0, (sp), v0.t
  fm_check s9, 7, 3

  # widening sum into 64 bits, reductions and vcpop after a non-zero vstart
  vsetvli t0, a0, e32, m1, ta, ma
  vwredsum.vs v1, v2, v3
  csrwi vstart, 1
  vredsum.vs v1, v2, v3
  csrwi vstart, 1
  vcpop.m a3, v2
  fm_check s9, 10, 4
  csrw vstart, zero

  # a mask load with a mask
  # vlm.v v1, (sp), v0.t
  .word 0x00b10087
  fm_check s9, 11, 5

  mv ra, s11
  li a0, 0
  ret
