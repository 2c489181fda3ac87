# Every instruction of the vector subset at every SEW and LMUL, on every core
# of cluster 0 and of the last cluster at once
#include "fm_test.h"
#include "vector_common.inc"

  .equ VEC_ARITHMETIC, 1
  .equ VEC_MEMORY, 2

  .text
  .globl main
main:
  call vector_identity
  call vector_barrier_setup
  call vector_fill_pool
  call vector_fill_index
  call vector_fill_registers

  # sections as the harness asks, both where it asks for none
  la t0, vec_sections
  lw t0, 0(t0)
  bnez t0, 1f
  li t0, VEC_ARITHMETIC | VEC_MEMORY
1:
  addi sp, sp, -16
  sw t0, 0(sp)
  andi t0, t0, VEC_ARITHMETIC
  beqz t0, 2f

  # element-wise, every SEW, vstart on half of the cases
  la a0, table_elementwise
  la a1, table_elementwise_end
  li a2, 7
  li a3, 1
  call run_table

  # single-width and widening reductions, vstart zero
  la a0, table_reduction
  la a1, table_reduction_end
  li a2, 7
  li a3, 0
  call run_table
  la a0, table_widening
  la a1, table_widening_end
  li a2, 3
  li a3, 0
  call run_table

  # mask logic, population count, first set bit and scalar moves
  la a0, table_mask
  la a1, table_mask_end
  li a2, 7
  li a3, 0
  call run_table

  # custom-0 at their own SEW
  la a0, table_custom32
  la a1, table_custom32_end
  li a2, 4
  li a3, 1
  call run_table
  la a0, table_custom16
  la a1, table_custom16_end
  li a2, 2
  li a3, 1
  call run_table

2:
  lw t0, 0(sp)
  andi t0, t0, VEC_MEMORY
  beqz t0, 3f
  call run_memory
  call run_vstart_traps

3:
  call vector_signature
  j vector_finish

# Runs the stub pairs from a0 up to a1 at every SEW of the mask in a2 and
# every LMUL, unmasked (first stub) and masked (second stub). With a3 set, one
# case of each pair and configuration starts at a random nonzero vstart.
run_table:
  addi sp, sp, -16
  sw ra, 12(sp)
  mv s7, a0
  mv s8, a1
  mv s9, a2
  mv s10, a3
1:
  call vector_reload
  li a5, 0
2:
  srl t0, s9, a5
  andi t0, t0, 1
  beqz t0, 5f
  li a6, 0
3:
  call vector_config
  li t3, 0
4:
  vector_case
  addi t3, t3, 1
  li t0, 2
  blt t3, t0, 4b
  addi a6, a6, 1
  li t0, 4
  blt a6, t0, 3b
5:
  addi a5, a5, 1
  li t0, 3
  blt a5, t0, 2b
  addi s7, s7, 16
  bltu s7, s8, 1b
  lw ra, 12(sp)
  addi sp, sp, 16
  ret

# Loads and stores: every EEW and kind at every SEW and LMUL where the data
# and index groups are legal. Loads read the pool, stores write the target
# area, and indexed accesses use distinct offsets so that an unordered store
# has one outcome.
run_memory:
  addi sp, sp, -16
  sw ra, 12(sp)
  li tp, 0
1:
  li t4, 0
2:
  la s7, table_memory
  slli t0, tp, 3
  add t0, t0, t4
  slli t0, t0, 4
  add s7, s7, t0
  li s9, 7
  # vstart on, and only loads go to the ring
  andi s10, t4, 1
  slli s10, s10, 1
  ori s10, s10, 1
  call vector_reload
  li a5, 0
3:
  li a6, 0
4:
  # EEW / SEW x LMUL at most 8
  sub t0, tp, a5
  add t0, t0, a6
  li t1, 3
  bgt t0, t1, 7f
  call vector_config
  li t0, 4
  blt t4, t0, 5f
  call memory_index
5:
  li t3, 0
6:
  call memory_address
  vector_case
  addi t3, t3, 1
  li t0, 2
  blt t3, t0, 6b
7:
  addi a6, a6, 1
  li t0, 4
  blt a6, t0, 4b
  addi a5, a5, 1
  li t0, 3
  blt a5, t0, 3b
  addi t4, t4, 1
  li t0, 8
  blt t4, t0, 2b
  addi tp, tp, 1
  li t0, 3
  blt tp, t0, 1b
  lw ra, 12(sp)
  addi sp, sp, 16
  ret

# Index group v24 for EEW tp and SEW a5: the table of (77 i + 13) mod 256,
# reduced modulo VLMAX of the SEW at LMUL 8 and scaled to the element size
memory_index:
  mv t2, ra
  slli t0, tp, 3
  ori t0, t0, 3
  vsetvl t1, zero, t0
  slli t0, tp, 8
  add a0, s4, t0
  li t0, VEC_INDEX
  add a0, a0, t0
  la t0, table_index_load
  slli t1, tp, 3
  add t0, t0, t1
  jalr t0
  li t1, 255
  srl t1, t1, a5
  vand.vx v24, v24, t1
  vsll.vx v24, v24, a5
  mv ra, t2
  ret

# Base in a2 and stride in a3 (-3 to 4 elements) for kind t4 at EEW tp, with
# the base aligned to the data element (SEW for indexed kinds). Loads use the
# pool, stores the target area, and a negative stride starts near the end.
memory_address:
  rand
  li t1, -1
  mv t2, tp
  li t0, 4
  blt t4, t0, 4f
  mv t2, a5
4:
  sll t1, t1, t2
  andi t0, s5, 63
  and t0, t0, t1
  addi a2, s4, VEC_POOL
  andi t1, t4, 1
  beqz t1, 1f
  li a2, VEC_TARGET
  add a2, a2, s4
1:
  add a2, a2, t0
  li a3, 0
  srli t1, t4, 1
  li t0, 1
  bne t1, t0, 3f
  srli a3, s5, 8
  andi a3, a3, 7
  addi a3, a3, -3
  sll a3, a3, tp
  # a zero stride store leaves a free outcome, so stores take stride 1 instead
  bnez a3, 2f
  andi t1, t4, 1
  beqz t1, 3f
  li a3, 1
  sll a3, a3, tp
2:
  bgez a3, 3f
  addi a2, a2, 960
3:
  ret

# Illegal with a nonzero vstart: reductions, vcpop.m and vfirst.m. The trap
# handler counts the traps in s9 and skips the instruction.
run_vstart_traps:
  la t0, fm_skip_trap
  csrw mtvec, t0
  li s9, 0
  vsetivli t0, 13, e16, m2, tu, mu
  csrwi vstart, 3
  vredsum.vs v8, v16, v24
  csrwi vstart, 1
  vwredsumu.vs v8, v16, v24, v0.t
  csrwi vstart, 2
  vcpop.m a4, v16
  csrwi vstart, 5
  vfirst.m a4, v16, v0.t
  csrr a4, vstart
  la t0, fm_unexpected_trap
  csrw mtvec, t0
  li t0, 4
  beq s9, t0, 1f
  li a0, 2
  j fm_exit
1:
  vsetvli t0, zero, e8, m1, tu, mu
  vse8.v v8, (s6)

  # vl zero writes nothing, and the scalar results are 0 and -1
  vsetivli t0, 0, e16, m2, tu, mu
  vadd.vv v8, v16, v24
  vredsum.vs v8, v16, v24
  vmv.s.x v8, a1
  vse16.v v8, (s6)
  vcpop.m a4, v16
  vfirst.m a5, v16
  vmv.x.s a6, v16
  vsetvli t0, zero, e8, m2, tu, mu
  vse8.v v8, (s6)
  ret

# Stubs: 16 bytes a pair, unmasked first

  .macro pair first, second
  .balign 8
  \first
  ret
  .balign 8
  \second
  ret
  .endm

  .macro pair_vv op
  pair "\op\().vv v8, v16, v24", "\op\().vv v8, v16, v24, v0.t"
  .endm

  .macro pair_vx op
  pair "\op\().vx v8, v16, a1", "\op\().vx v8, v16, a1, v0.t"
  .endm

  .macro pair_vi op, imm
  pair "\op\().vi v8, v16, \imm", "\op\().vi v8, v16, \imm, v0.t"
  .endm

  .macro pair_vs op
  pair "\op\().vs v8, v16, v24", "\op\().vs v8, v16, v24, v0.t"
  .endm

  .balign 16
table_elementwise:
  pair_vv vadd
  pair_vx vadd
  pair_vi vadd, -7
  pair_vv vsub
  pair_vx vsub
  pair_vx vrsub
  pair_vi vrsub, 5
  pair_vv vand
  pair_vx vand
  pair_vi vand, -3
  pair_vv vor
  pair_vx vor
  pair_vi vor, 9
  pair_vv vxor
  pair_vx vxor
  pair_vi vxor, -1
  pair_vv vsll
  pair_vx vsll
  pair_vi vsll, 3
  pair_vv vsrl
  pair_vx vsrl
  pair_vi vsrl, 13
  pair_vv vsra
  pair_vx vsra
  pair_vi vsra, 31
  pair_vv vmin
  pair_vx vmin
  pair_vv vminu
  pair_vx vminu
  pair_vv vmax
  pair_vx vmax
  pair_vv vmaxu
  pair_vx vmaxu
  pair_vv vmseq
  pair_vx vmseq
  pair_vi vmseq, -2
  pair_vv vmsne
  pair_vx vmsne
  pair_vi vmsne, 0
  pair_vv vmslt
  pair_vx vmslt
  pair_vv vmsltu
  pair_vx vmsltu
  pair_vv vmsle
  pair_vx vmsle
  pair_vi vmsle, 4
  pair_vv vmsleu
  pair_vx vmsleu
  pair_vi vmsleu, -9
  pair_vx vmsgt
  pair_vi vmsgt, -5
  pair_vx vmsgtu
  pair_vi vmsgtu, 6
  pair_vv vmul
  pair_vx vmul
  pair_vv vmulh
  pair_vx vmulh
  pair_vv vmulhu
  pair_vx vmulhu
  pair "vmacc.vv v8, v24, v16", "vmacc.vv v8, v24, v16, v0.t"
  pair "vmacc.vx v8, a1, v16", "vmacc.vx v8, a1, v16, v0.t"
  pair "vmv.v.v v8, v24", "vmerge.vvm v8, v16, v24, v0"
  pair "vmv.v.x v8, a1", "vmerge.vxm v8, v16, a1, v0"
  pair "vmv.v.i v8, -5", "vmerge.vim v8, v16, 7, v0"

  # destination among the sources
  pair "vadd.vv v8, v8, v24", "vsub.vv v8, v24, v8, v0.t"
  pair "vmul.vv v8, v8, v8", "vmulh.vx v8, v8, a1, v0.t"
  pair "vmslt.vv v8, v8, v24", "vmsne.vi v8, v8, 3, v0.t"
  pair "vsra.vv v8, v16, v8", "vmaxu.vx v8, v8, a1, v0.t"
table_elementwise_end:

  .balign 16
table_reduction:
  pair_vs vredsum
  pair_vs vredand
  pair_vs vredor
  pair_vs vredxor
  pair_vs vredmin
  pair_vs vredminu
  pair_vs vredmax
  pair_vs vredmaxu
  pair "vredsum.vs v8, v16, v8", "vredxor.vs v8, v8, v8, v0.t"
table_reduction_end:

  .balign 16
table_widening:
  pair_vs vwredsum
  pair_vs vwredsumu
table_widening_end:

  .balign 16
table_mask:
  pair "vmand.mm v8, v16, v24", "vmnand.mm v8, v16, v24"
  pair "vmandn.mm v8, v16, v24", "vmor.mm v8, v16, v24"
  pair "vmnor.mm v8, v16, v24", "vmorn.mm v8, v16, v24"
  pair "vmxor.mm v8, v16, v24", "vmxnor.mm v8, v16, v24"
  pair "vcpop.m a4, v16", "vcpop.m a4, v16, v0.t"
  pair "vfirst.m a4, v16", "vfirst.m a4, v16, v0.t"
  pair "vmv.x.s a4, v16", "vmv.s.x v8, a1"
  pair "vlm.v v8, (a2)", "vsm.v v16, (a3)"
table_mask_end:

  .balign 16
table_custom32:
  pair "vdot4_vv 8, 16, 24, 1", "vdot4_vv 8, 16, 24, 0"
  pair "vdot4_vx 8, 16, 11, 1", "vdot4_vx 8, 16, 11, 0"
  pair "vdot4u_vv 8, 16, 24, 1", "vdot4u_vv 8, 16, 24, 0"
  pair "vdot4u_vx 8, 16, 11, 1", "vdot4u_vx 8, 16, 11, 0"
  pair "vrequant_vx 8, 16, 11, 1", "vrequant_vx 8, 16, 11, 0"
  pair "vrsqrt_v 8, 16, 1", "vrsqrt_v 8, 16, 0"
  pair "vdot4_vv 8, 8, 8, 1", "vrequant_vx 8, 8, 11, 0"
table_custom32_end:

  .balign 16
table_custom16:
  pair "vexp_vx 8, 16, 11, 1", "vexp_vx 8, 16, 11, 0"
  pair "vrecmul_vx 8, 16, 11, 1", "vrecmul_vx 8, 16, 11, 0"
  pair "vrsqrtmul_vx 8, 16, 11, 1", "vrsqrtmul_vx 8, 16, 11, 0"
  pair "vgelu_v 8, 16, 1", "vgelu_v 8, 16, 0"
table_custom16_end:

  .macro memory_pairs eew
  pair "vle\eew\().v v8, (a2)", "vle\eew\().v v8, (a2), v0.t"
  pair "vse\eew\().v v16, (a2)", "vse\eew\().v v16, (a2), v0.t"
  pair "vlse\eew\().v v8, (a2), a3", "vlse\eew\().v v8, (a2), a3, v0.t"
  pair "vsse\eew\().v v16, (a2), a3", "vsse\eew\().v v16, (a2), a3, v0.t"
  pair "vluxei\eew\().v v8, (a2), v24", "vluxei\eew\().v v8, (a2), v24, v0.t"
  pair "vsuxei\eew\().v v16, (a2), v24", "vsuxei\eew\().v v16, (a2), v24, v0.t"
  pair "vloxei\eew\().v v8, (a2), v24", "vloxei\eew\().v v8, (a2), v24, v0.t"
  pair "vsoxei\eew\().v v16, (a2), v24", "vsoxei\eew\().v v16, (a2), v24, v0.t"
  .endm

  .balign 16
table_memory:
  memory_pairs 8
  memory_pairs 16
  memory_pairs 32

  .balign 16
table_index_load:
  pair "vle8.v v24, (a0)", "vle16.v v24, (a0)"
  .balign 8
  vle32.v v24, (a0)
  ret

  .data
  .balign 4
# Sections to run, written by the harness
  .globl vec_sections
vec_sections:
  .word 0
