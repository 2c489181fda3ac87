# One ordered indexed store into DRAM over a whole LMUL=8 register group
#include "fm_test.h"

  .equ ELEMENTS, 256
  .equ DATA_PATTERN, 0xA5

  .text
  .globl main
main:
  csrr t0, mhartid
  bnez t0, park

  # index 5i mod 128, so on the large build elements i and i + 128 write
  # one byte and i + 128 must win
  la t0, serial_index
  la t1, serial_data
  li t2, 0
  li t5, ELEMENTS
1:
  slli t3, t2, 2
  add t3, t3, t2
  andi t3, t3, 0x7F
  add t4, t0, t2
  sb t3, 0(t4)
  xori t3, t2, DATA_PATTERN
  add t4, t1, t2
  sb t3, 0(t4)
  addi t2, t2, 1
  bltu t2, t5, 1b
  fence

  li t2, -1
  vsetvli zero, t2, e8, m8, ta, ma
  vle8.v v8, (t1)
  vle8.v v16, (t0)
  la a0, serial_result
  vsoxei8.v v8, (a0), v16
  fence
  li a0, 0
  ret

park:
  wfi
  j park

  .data
  .align 6
serial_index:
  .zero ELEMENTS
serial_data:
  .zero ELEMENTS
  .globl serial_result
serial_result:
  .zero ELEMENTS
  .globl serial_result_end
serial_result_end:
