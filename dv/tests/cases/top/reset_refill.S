# Boot line for the resets with an instruction-cache refill outstanding
#include "fm_test.h"

  .text
  .globl main
main:
  li a0, 0x7f
  j fm_exit

# The host boots here and rewrites the first instruction while the cluster
# is in reset, so a stale refill would show as exit code 1
  .align 5
  .globl reset_entry
reset_entry:
  .option push
  .option norvc
  addi a0, zero, 1
  j fm_exit
  .option pop
