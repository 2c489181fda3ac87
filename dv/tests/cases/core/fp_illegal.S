# fm-test: qemu=none
# Legal and illegal forms of the floating-point custom-0 instructions, and of the integer ones
#include "fm_test.h"

  .equ FORM_VV, 0
  .equ FORM_UNARY, 2
  .equ FORM_VI, 3
  .equ FORM_VX, 4

  # funct6, vm, vs2, vs1 or rs1, funct3, vd
  .macro c0 funct6, vm, vs2, vs1, funct3, vd
  .word (\funct6 << 26) | (\vm << 25) | (\vs2 << 20) | (\vs1 << 15) | (\funct3 << 12) | (\vd << 7) | 0x0b
  .endm

  .text
  .globl main
main:
  mv s11, ra
  la a0, fm_skip_trap
  csrw mtvec, a0

  # Legal at SEW 32 and LMUL 2: none traps
  li a0, 8
  vsetvli t0, a0, e32, m2, ta, ma
  # vfadd.vv, vfsub.vx, vfmul.vv masked, vfmin.vv, vfmax.vx
  c0 0x20, 1, 4, 6, FORM_VV, 2
  c0 0x21, 1, 4, 10, FORM_VX, 2
  c0 0x22, 0, 4, 6, FORM_VV, 2
  c0 0x23, 1, 2, 2, FORM_VV, 2
  c0 0x24, 1, 8, 11, FORM_VX, 8
  # vfmacc, vfdot2, vfdot4.e4m3, vfdot4.e5m2
  c0 0x25, 1, 4, 6, FORM_VV, 2
  c0 0x26, 1, 4, 11, FORM_VX, 2
  c0 0x27, 0, 4, 6, FORM_VV, 2
  c0 0x28, 1, 4, 12, FORM_VX, 30
  # vfcvt.v with every conversion code
  .irp code, 0, 1, 2, 3, 4, 5, 6, 7
  c0 0x29, 1, 4, \code, FORM_UNARY, 2
  .endr
  # Reductions: vd and vs1 are single registers, vd may be v0 when masked
  c0 0x2c, 1, 4, 3, FORM_VV, 1
  c0 0x2d, 0, 4, 5, FORM_VV, 0
  c0 0x2e, 1, 6, 7, FORM_VV, 7
  # vfexp.vx, vfrecmul.vx, vfrsqrt.v, vfrsqrtmul.vx, vfgelu.v
  c0 0x30, 1, 4, 10, FORM_VX, 2
  c0 0x31, 0, 4, 10, FORM_VX, 2
  c0 0x32, 1, 4, 0, FORM_UNARY, 2
  c0 0x33, 1, 4, 10, FORM_VX, 2
  c0 0x34, 1, 4, 0, FORM_UNARY, 2
  fm_check s9, 0, 1

  # Forms that the table does not give
  c0 0x20, 1, 4, 6, FORM_UNARY, 2
  c0 0x22, 1, 4, 6, FORM_VI, 2
  c0 0x26, 1, 4, 6, 1, 2
  c0 0x29, 1, 4, 0, FORM_VV, 2
  c0 0x29, 1, 4, 0, FORM_VX, 2
  c0 0x29, 1, 4, 8, FORM_UNARY, 2
  c0 0x29, 1, 4, 31, FORM_UNARY, 2
  c0 0x2c, 1, 4, 3, FORM_VX, 1
  c0 0x2d, 1, 4, 3, FORM_UNARY, 1
  c0 0x30, 1, 4, 6, FORM_VV, 2
  c0 0x32, 1, 4, 0, FORM_VX, 2
  c0 0x32, 1, 4, 1, FORM_UNARY, 2
  c0 0x34, 1, 4, 16, FORM_UNARY, 2
  fm_check s9, 13, 2
  fm_check s8, FM_CAUSE_ILLEGAL, 3

  # Codes without an instruction
  c0 0x2a, 1, 4, 6, FORM_VV, 2
  c0 0x2b, 1, 4, 6, FORM_VX, 2
  c0 0x2f, 1, 4, 6, FORM_VV, 2
  c0 0x35, 1, 4, 6, FORM_VX, 2
  c0 0x38, 1, 4, 0, FORM_UNARY, 2
  c0 0x3f, 1, 4, 6, FORM_VV, 2
  fm_check s9, 19, 4

  # Register groups misaligned for LMUL 2, and a masked vd of v0
  c0 0x20, 1, 4, 6, FORM_VV, 3
  c0 0x20, 1, 5, 6, FORM_VV, 2
  c0 0x20, 1, 4, 7, FORM_VV, 2
  c0 0x26, 1, 5, 10, FORM_VX, 2
  c0 0x29, 1, 3, 1, FORM_UNARY, 2
  c0 0x2c, 1, 5, 2, FORM_VV, 2
  c0 0x31, 1, 4, 10, FORM_VX, 9
  c0 0x34, 1, 7, 0, FORM_UNARY, 2
  c0 0x20, 0, 4, 6, FORM_VV, 0
  c0 0x29, 0, 4, 3, FORM_UNARY, 0
  c0 0x30, 0, 4, 10, FORM_VX, 0
  fm_check s9, 30, 5

  # Every other SEW
  vsetvli t0, a0, e16, m1, ta, ma
  c0 0x20, 1, 4, 6, FORM_VV, 2
  c0 0x29, 1, 4, 1, FORM_UNARY, 2
  c0 0x2c, 1, 4, 3, FORM_VV, 1
  c0 0x30, 1, 4, 10, FORM_VX, 2
  c0 0x34, 1, 4, 0, FORM_UNARY, 2
  vsetvli t0, a0, e8, m1, ta, ma
  c0 0x27, 1, 4, 6, FORM_VV, 2
  c0 0x29, 1, 4, 6, FORM_UNARY, 2
  c0 0x2e, 1, 4, 3, FORM_VV, 1
  c0 0x32, 1, 4, 0, FORM_UNARY, 2
  fm_check s9, 39, 6

  # LMUL 8 at SEW 32
  vsetvli t0, a0, e32, m8, ta, ma
  c0 0x25, 1, 8, 16, FORM_VV, 24
  c0 0x2c, 1, 8, 9, FORM_VV, 31
  c0 0x29, 1, 16, 5, FORM_UNARY, 24
  fm_check s9, 39, 7
  c0 0x25, 1, 8, 12, FORM_VV, 24
  c0 0x2c, 1, 12, 9, FORM_VV, 31
  c0 0x29, 1, 16, 5, FORM_UNARY, 28
  fm_check s9, 42, 8

  # A reduction after a non-zero vstart is illegal, as for the integer reductions
  vsetvli t0, a0, e32, m1, ta, ma
  csrwi vstart, 1
  c0 0x2c, 1, 4, 3, FORM_VV, 1
  c0 0x2d, 1, 4, 3, FORM_VV, 1
  c0 0x2e, 0, 4, 3, FORM_VV, 0
  fm_check s9, 45, 9
  csrw vstart, zero

  # Integer forms at SEW 16: vgelu.v with a vs1 field, vexp.vv and an
  # unlisted funct6 trap, vgelu.v does not
  vsetvli t0, a0, e16, m1, ta, ma
  c0 0x14, 1, 4, 5, FORM_UNARY, 2
  c0 0x10, 1, 4, 6, FORM_VV, 2
  c0 0x14, 1, 4, 0, FORM_UNARY, 2
  c0 0x15, 1, 4, 0, FORM_UNARY, 2
  fm_check s9, 48, 10

  # And at SEW 32: vrequant.vv, vrsqrt.v with a vs1 field, a unary vdot4 and
  # an unlisted funct6 trap, vdot4.vv does not
  vsetvli t0, a0, e32, m1, ta, ma
  c0 0x02, 1, 4, 6, FORM_VV, 2
  c0 0x12, 1, 4, 3, FORM_UNARY, 2
  c0 0x00, 1, 4, 6, FORM_UNARY, 2
  c0 0x05, 1, 4, 6, FORM_VV, 2
  c0 0x00, 1, 4, 6, FORM_VV, 2
  fm_check s9, 52, 11

  mv ra, s11
  li a0, 0
  ret
