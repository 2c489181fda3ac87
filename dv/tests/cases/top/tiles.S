# Tile exchange between the cores of cluster 0 across a barrier
#include "fm_test.h"
#include "top_macros.inc"

  .equ TILE_BYTES, 1024
  .equ TAIL_BYTES, 64
  .equ TILE_BASE, FM_TCDM_BASE + 0x1000
  .equ KEY_STEP, 0x01000193

  .text
  .globl main
main:
  cluster0_cores

  # own tile and key, neighbour's tile and key
  li s3, TILE_BYTES
  li t3, TILE_BASE
  mul s4, s1, s3
  add s4, s4, t3
  addi s8, s1, 1
  remu s8, s8, s2
  mul s5, s8, s3
  add s5, s5, t3
  li t2, KEY_STEP
  mul s6, s1, t2
  addi s6, s6, 7
  mul s7, s8, t2
  addi s7, s7, 7

  # core 0 sets up both barriers before it lets the others go
  barrier_setup 2
  la a0, tile_pattern
  mv a1, s4
  li t4, TILE_BYTES / 4
  tile_write

  # the tail is rewritten with byte stores, still queued when we fence
  li t0, TAIL_BYTES
  vsetvli zero, t0, e8, m4, ta, ma
  addi t1, s1, 0x40
  vmv.v.x v4, t1
  addi a1, s4, TILE_BYTES - TAIL_BYTES
  vse8.v v4, (a1)
  fence
  barrier_wait 0

  # neighbour's words and tail bytes, scalar
  li s9, 0
  la a0, tile_pattern
  mv a1, s5
  li t4, (TILE_BYTES - TAIL_BYTES) / 4
2:
  lw t0, 0(a0)
  add t0, t0, s7
  lw t1, 0(a1)
  beq t0, t1, 3f
  addi s9, s9, 1
3:
  addi a0, a0, 4
  addi a1, a1, 4
  addi t4, t4, -1
  bnez t4, 2b
  addi t2, s8, 0x40
  li t4, TAIL_BYTES
4:
  lbu t1, 0(a1)
  beq t1, t2, 5f
  addi s9, s9, 1
5:
  addi a1, a1, 1
  addi t4, t4, -1
  bnez t4, 4b

  # and the words once more with vector loads
  la a0, tile_pattern
  mv a1, s5
  li t4, (TILE_BYTES - TAIL_BYTES) / 4
6:
  vsetvli t0, t4, e32, m8, ta, ma
  vle32.v v8, (a0)
  vadd.vx v8, v8, s7
  vle32.v v16, (a1)
  vmsne.vv v0, v8, v16
  vcpop.m t1, v0
  add s9, s9, t1
  sub t4, t4, t0
  slli t0, t0, 2
  add a0, a0, t0
  add a1, a1, t0
  bnez t4, 6b

  la t0, tile_errors
  slli t1, s1, 2
  add t0, t0, t1
  sw s9, 0(t0)
  fence
  barrier_wait 1
  bnez s1, park

  # core 0 copies every tile out and adds up the errors
  li a0, TILE_BASE
  la a1, tile_image
  mul a2, s2, s3
  call dma_copy
  la t0, tile_errors
  li a0, 0
  mv t4, s2
7:
  lw t1, 0(t0)
  add a0, a0, t1
  addi t0, t0, 4
  addi t4, t4, -1
  bnez t4, 7b
  j fm_exit

  park_routine

  wait_event_routine

#include "top_dma.inc"

  .data
  .align 6
tile_pattern:
  .set index, 0
  .rept TILE_BYTES / 4
  .word (index * 0x9E3779B1 + 0x12345) & 0xFFFFFFFF
  .set index, index + 1
  .endr

  .align 6
  .globl tile_errors
tile_errors:
  .zero 16
  .globl tile_image
tile_image:
  .zero 4 * TILE_BYTES
  .globl tile_image_end
tile_image_end:
