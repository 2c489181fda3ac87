# Boot lines for two quick ndmresets with a refill from before the first one
# still outstanding. The host boots each entry in turn, and the exit code
# tells which line the core ran.
#include "fm_test.h"

  .text
  .globl main
main:
  li a0, 0x7f
  j fm_exit

# One entry per 256 bytes, so that the delayed ranges of the memory model
# hold exactly one line each
  .option push
  .option norvc
  .align 8
  .globl epoch_entry_1
epoch_entry_1:
  addi a0, zero, 0x11
  j fm_exit

  .align 8
  .globl epoch_entry_2
epoch_entry_2:
  addi a0, zero, 0x22
  j fm_exit

  .align 8
  .globl epoch_entry_3
epoch_entry_3:
  addi a0, zero, 0x33
  j fm_exit
  .align 8
  .option pop
