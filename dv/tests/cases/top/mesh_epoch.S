# Boot lines for two quick ndmresets with a read from before the first one
# still outstanding. The host boots each entry in turn, and the exit code
# tells which line the core ran.
#include "fm_test.h"

  .text
  .globl main
main:
  li a0, 0x7f
  j fm_exit

# One entry per 256 bytes, so that the delayed ranges of the memory model
# hold exactly one line each. The host boots the entries directly, so gp is
# not set up and the addresses must not be relaxed into gp offsets.
  .option push
  .option norvc
  .option norelax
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

# The same with the exit code loaded from DRAM, so that the read left out is
# a core load instead of a refill
  .align 8
  .globl epoch_load_1
epoch_load_1:
  la t0, epoch_word_1
  lw a0, 0(t0)
  j fm_exit

  .align 8
  .globl epoch_load_3
epoch_load_3:
  la t0, epoch_word_3
  lw a0, 0(t0)
  j fm_exit
  .align 8
  .option pop

  .data
  .align 8
  .globl epoch_word_1
epoch_word_1:
  .word 0x11
  .align 8
  .globl epoch_word_3
epoch_word_3:
  .word 0x33
  .align 8
