# fm-test: qemu=none builds=large,small
# RVV instructions outside the implemented subset, fractional LMUL and custom SEW checks
#include "fm_test.h"

  .text
  .globl main
main:
  mv s11, ra
  la a0, fm_skip_trap
  csrw mtvec, a0
  li a0, 4

  # fractional LMUL sets vill
  vsetvli t0, a0, e8, mf2, ta, ma
  csrr a1, vtype
  fm_check a1, 0x80000000, 1
  fm_check t0, 0, 2

  vsetvli t0, a0, e32, m1, ta, ma
  vmulhsu.vv v1, v2, v3
  vmadd.vv v1, v2, v3
  vnmsac.vv v1, v2, v3
  vnmsub.vx v1, a0, v3
  vid.v v1
  viota.m v1, v2
  vslideup.vi v1, v2, 1
  vadc.vvm v1, v2, v3, v0
  vsaddu.vv v1, v2, v3
  vwadd.vv v2, v4, v5
  vmsbf.m v1, v2
  vrgather.vv v1, v2, v3
  vl1re32.v v1, (sp)
  vle32ff.v v1, (sp)
  vlseg2e32.v v2, (sp)
  fm_check s9, 15, 3

  # custom-0 at the wrong SEW or in an undefined form
  vsetvli t0, a0, e16, m1, ta, ma
  vdot4_vv 1, 2, 3
  vrequant_vx 1, 2, 10
  vrsqrt_v 1, 2
  vsetvli t0, a0, e32, m1, ta, ma
  vexp_vx 1, 2, 10
  vgelu_v 1, 2
  fm_custom 0x02, 0, 1, 3, 2, 1
  fm_custom 0x14, 4, 1, 10, 2, 1
  fm_custom 0x15, 0, 1, 3, 2, 1
  fm_custom 0x00, 2, 1, 0, 2, 1
  fm_check s9, 24, 4

  mv ra, s11
  li a0, 0
  ret
