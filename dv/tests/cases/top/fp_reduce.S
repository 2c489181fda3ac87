# FP32 reductions at every LMUL, unmasked and masked, alone and next to the
# other pipes, on every core of cluster 0 and of the last cluster at once
#include "fm_test.h"
#include "fp_common.inc"

  .text
  .globl main
main:
  call vector_identity
  call vector_barrier_setup
  call vector_fill_pool
  call fp_fill_pool
  call vector_fill_registers

  # vl near VLMAX, then any vl
  la a0, table_reduce
  la a1, table_reduce_end
  li a3, 0
  call fp_run_table
  la a0, table_reduce
  la a1, table_reduce_end
  li a3, 2
  call fp_run_table

  # next to other pipes, any vl
  la a0, table_beside
  la a1, table_beside_end
  li a3, 2
  call fp_run_table

  call reduce_vstart
  call reduce_sums
  call vector_signature
  j vector_finish

# Reductions that start at a nonzero vstart. Whether they run or trap, the
# handler resumes after them with vstart cleared, and the ring gets the
# destination and the count of traps.
reduce_vstart:
  mv t4, ra
  la t0, reduce_trap
  csrw mtvec, t0
  li tp, 0
  li t0, 13
  vsetvli t0, t0, e32, m2, tu, mu
  csrwi vstart, 3
  vfredsum_vs 8, 16, 24
  csrwi vstart, 1
  vfredmax_vs 8, 16, 8, 0
  csrwi vstart, 5
  vfredmin_vs 8, 16, 24
  csrwi vstart, 12
  vfredsum_vs 8, 16, 8, 0
  la t0, fm_unexpected_trap
  csrw mtvec, t0
  vsetvli t0, zero, e32, m1, tu, mu
  vmv.s.x v9, tp
  ring_store 32, 8
  ring_store 32, 9
  mv ra, t4
  ret

# Long sums from one accumulator to the next: the result of each sum is the
# scalar of the next, through four reductions of the largest group, so that
# every accumulator and the tree see values that cancel and grow
reduce_sums:
  mv t4, ra
  vsetvli t0, zero, e32, m8, tu, mu
  vfredsum_vs 8, 16, 24
  vfredsum_vs 8, 24, 8
  vfmul_vv 16, 16, 24
  vfredsum_vs 8, 16, 8
  vfsub_vv 24, 24, 16
  vfredsum_vs 8, 24, 8
  vsetvli t0, zero, e32, m1, tu, mu
  ring_store 32, 8
  mv ra, t4
  ret

  .align 2
reduce_trap:
  csrr t5, mepc
  addi t5, t5, 4
  csrw mepc, t5
  csrw vstart, zero
  addi tp, tp, 1
  mret

  .balign 64
table_reduce:
  fp_stub "vfredsum_vs 8, 16, 24"
  fp_stub "vfredsum_vs 8, 16, 24, 0"
  fp_stub "vfredmax_vs 8, 16, 24"
  fp_stub "vfredmax_vs 8, 16, 24, 0"
  fp_stub "vfredmin_vs 8, 16, 24"
  fp_stub "vfredmin_vs 8, 16, 24, 0"
  # the destination as the scalar, and as a source
  fp_stub "vfredsum_vs 8, 16, 8"
  fp_stub "vfredmax_vs 8, 8, 8, 0"
  fp_stub "vfredmin_vs 8, 8, 24"
  fp_stub "vfredsum_vs 8, 8, 8, 0"
table_reduce_end:

  .balign 64
table_beside:
  # a source from the NLU, then overwritten by the multiply pipe
  fp_stub "vfexp_vx 16, 16, 11; vfredsum_vs 8, 16, 24; vfmul_vv 16, 16, 24"
  fp_stub "vfgelu_v 16, 24; vfredmax_vs 8, 16, 24, 0; vfadd_vx 16, 24, 11"
  # an integer reduction on either side of an FP one
  fp_stub "vredsum.vs v8, v16, v24; vfredsum_vs 8, 24, 8; vredmax.vs v8, v16, v8"
  fp_stub "vfredmin_vs 8, 16, 24, 0; vredxor.vs v8, v24, v8; vfredsum_vs 8, 16, 8, 0"
  # the ALU, the multiply pipe and a load around a sum
  fp_stub "vle32.v v16, (a2); vfredsum_vs 8, 16, 24; vadd.vv v24, v24, v16"
  fp_stub "vfmacc_vv 16, 24, 16; vfredsum_vs 8, 16, 24, 0; vse32.v v16, (a3)"
  # back-to-back sums and a maximum that read each other's result
  fp_stub "vfredsum_vs 8, 16, 24; vfredsum_vs 8, 24, 8; vfredmax_vs 8, 16, 8"
  fp_stub "vfredsum_vs 8, 16, 24, 0; vfredmin_vs 8, 16, 8, 0; vfredsum_vs 8, 24, 8, 0"
  # a conversion and an NLU result summed at once
  fp_stub "vfcvt_bf16_f32 16, 24; vfrecmul_vx 24, 16, 11; vfredsum_vs 8, 24, 16"
  fp_stub "vfcvt_f32_e4m3 16, 16; vfcvt_e4m3_f32 16, 16; vfredsum_vs 8, 16, 24, 0"
table_beside_end:
