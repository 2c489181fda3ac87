# Access rules of the address map on the real fabric: widths, holes, fetch, atomics, vector and DMA
#include "fm_test.h"
#include "top_macros.inc"

  .option arch, +a, +zifencei
  .equ LOCAL_BASE, FM_TCDM_BASE + 0x1000
  .equ REMOTE_BASE, FM_TCDM_BASE + FM_TCDM_STRIDE + 0x1000
  .equ L2_WORDS, FM_L2_BASE + 0x1000
  .equ L2_CODE, FM_L2_BASE + 0x1100
  .equ DMA_TARGET, FM_TCDM_BASE + 0x2000
  .equ DMA_SPARE, FM_TCDM_BASE + 0x2800
  .equ DMA_BYTES, 64

# The trap handler counts traps in s9 and keeps mcause in s8 and mtval in s7.
# s6 counts the traps we expect, so each access is checked on its own.
.macro faulted cause, address, code
  addi s6, s6, 1
  fm_check_reg s9, s6, \code
  fm_check s8, \cause, \code
  fm_check_reg s7, \address, \code
.endm

# A load and a store to an address that nothing answers
.macro hole reg, code
  mv a0, \reg
  lw a1, 0(a0)
  faulted FM_CAUSE_LOAD_ACCESS, a0, \code
  sw a1, 0(a0)
  faulted FM_CAUSE_STORE_ACCESS, a0, \code + 1
  lbu a1, 0(a0)
  faulted FM_CAUSE_LOAD_ACCESS, a0, \code + 2
.endm

# A fetch that must fault, resumed at the label after it
.macro bad_fetch reg, code
  mv a0, \reg
  la s10, 1f
  jalr ra, 0(a0)
1:
  faulted FM_CAUSE_FETCH_ACCESS, a0, \code
.endm

# vstart after a vector fault, which is then cleared for the next instruction
.macro vector_faulted cause, address, first, code
  faulted \cause, \address, \code
  csrr t0, vstart
  fm_check t0, \first, \code + 1
  csrw vstart, zero
.endm

  .text
  .globl main
main:
  cluster0_only
  li t0, FM_EBP_CORE_ID
  lw t1, 0(t0)
  bnez t1, park
  mv s11, ra
  la t0, fm_skip_trap
  csrw mtvec, t0
  li s9, 0
  li s6, 0

  # Sizes of the build: s3 shared memory, s4 L2, s5 clusters
  csrr t0, vlenb
  li t1, 16
  li s3, 0x8000
  li s4, 0x20000
  li s5, 2
  beq t0, t1, 1f
  li s3, 0x20000
  li s4, 0x80000
  li s5, 4
1:

  # Every width in own and remote shared memory, L2 and DRAM
  li a0, LOCAL_BASE
  call widths
  fm_check a1, 0x6EF181CE, 1
  li a0, REMOTE_BASE
  call widths
  fm_check a1, 0x6EF181CE, 2
  li a0, L2_WORDS
  call widths
  fm_check a1, 0x6EF181CE, 3
  la a0, dram_words
  call widths
  fm_check a1, 0x6EF181CE, 4
  fm_check s9, 0, 5

  # Holes: past the end of each shared memory and of L2, a missing cluster,
  # between the windows, past the peripheral window and low memory
  li t0, FM_TCDM_BASE
  add s0, t0, s3
  hole s0, 10
  li t0, FM_TCDM_BASE + FM_TCDM_STRIDE
  add a2, t0, s3
  hole a2, 13
  li t0, FM_TCDM_STRIDE
  mul a2, t0, s5
  li t0, FM_TCDM_BASE
  add a2, a2, t0
  hole a2, 16
  li t0, FM_L2_BASE
  add s1, t0, s4
  hole s1, 19
  li a2, 0x1E000000
  hole a2, 22
  li a2, FM_PERIPH_BASE + 0x10000
  hole a2, 25
  li a2, FM_PERIPH_BASE + 0x3000
  hole a2, 28
  li a2, 0x20000000
  hole a2, 31
  li a2, 0x00000100
  hole a2, 34
  li a2, 0x7FFFFFFC
  hole a2, 37

  # Peripherals take 32-bit accesses only
  li s2, FM_EBP_CORE_ID
  lw a1, 0(s2)
  fm_check a1, 0, 40
  lb a1, 0(s2)
  faulted FM_CAUSE_LOAD_ACCESS, s2, 41
  lhu a1, 0(s2)
  faulted FM_CAUSE_LOAD_ACCESS, s2, 42
  li a2, FM_EBP_EVT_MASK
  li a1, FM_EVT_SOFTWARE
  sb a1, 1(a2)
  addi a3, a2, 1
  faulted FM_CAUSE_STORE_ACCESS, a3, 43
  sh a1, 0(a2)
  faulted FM_CAUSE_STORE_ACCESS, a2, 44
  lw a1, 0(a2)
  fm_check a1, 0, 45

  # Instructions come from L2 and DRAM only
  li a2, LOCAL_BASE
  bad_fetch a2, 50
  li a2, REMOTE_BASE
  bad_fetch a2, 51
  li a2, FM_EBP_CORE_ID
  bad_fetch a2, 52
  li a2, 0x20000000
  bad_fetch a2, 53
  bad_fetch s1, 54
  li a2, L2_CODE
  li t0, 0x00700513
  sw t0, 0(a2)
  li t0, 0x00008067
  sw t0, 4(a2)
  fence.i
  li a0, 0
  jalr ra, 0(a2)
  fm_check a0, 7, 55

  # AMOs on any shared memory, LR and SC on the own cluster only
  li a2, LOCAL_BASE
  li a3, REMOTE_BASE
  li a4, L2_WORDS
  la a5, dram_words
  li a1, 5
  amoadd.w a0, a1, (a2)
  fm_check a0, 0x7FF180EF, 60
  amoadd.w a0, a1, (a3)
  fm_check a0, 0x7FF180EF, 61
  lw a0, 0(a3)
  fm_check a0, 0x7FF180F4, 62
  amoadd.w a0, a1, (a4)
  faulted FM_CAUSE_STORE_ACCESS, a4, 63
  amoswap.w a0, a1, (a5)
  faulted FM_CAUSE_STORE_ACCESS, a5, 64
  amoor.w a0, a1, (s2)
  faulted FM_CAUSE_STORE_ACCESS, s2, 65
  lr.w a0, (a3)
  faulted FM_CAUSE_LOAD_ACCESS, a3, 66
  sc.w a0, a1, (a3)
  faulted FM_CAUSE_STORE_ACCESS, a3, 67
  lr.w a0, (a4)
  faulted FM_CAUSE_LOAD_ACCESS, a4, 68
  sc.w a0, a1, (a5)
  faulted FM_CAUSE_STORE_ACCESS, a5, 69
  lr.w a0, (a2)
  sc.w a0, a1, (a2)
  fm_check a0, 0, 70
  lw a0, 0(a2)
  fm_check a0, 5, 71
  lw a0, 0(a4)
  fm_check a0, 0x7FF180EF, 72

  # Vector elements: none in the peripheral window, none past the end of a
  # memory, and the ones before a fault are done
  vsetivli zero, 4, e32, m1, tu, mu
  vmv.v.i v1, -1
  vmv.v.i v2, -1
  li a2, FM_PERIPH_BASE
  vle32.v v1, (a2)
  vector_faulted FM_CAUSE_LOAD_ACCESS, a2, 0, 80
  li a2, FM_EBP_EVT_MASK
  vse32.v v2, (a2)
  vector_faulted FM_CAUSE_STORE_ACCESS, a2, 0, 82
  lw a1, 0(a2)
  fm_check a1, 0, 84

  li t0, 0x1111
  sw t0, -8(s0)
  li t0, 0x2222
  sw t0, -4(s0)
  addi a2, s0, -8
  vle32.v v1, (a2)
  vector_faulted FM_CAUSE_LOAD_ACCESS, s0, 2, 85
  vmv.x.s a1, v1
  fm_check a1, 0x1111, 87

  vmv.v.i v2, 9
  addi a2, s1, -4
  vse32.v v2, (a2)
  vector_faulted FM_CAUSE_STORE_ACCESS, s1, 1, 88
  lw a1, -4(s1)
  fm_check a1, 9, 90

  # Indexed, with the third element on the peripheral window
  la a3, index_table
  li t0, LOCAL_BASE + 0x40
  sw t0, 0(a3)
  addi t1, t0, 4
  sw t1, 4(a3)
  li t1, FM_EBP_CORE_ID
  sw t1, 8(a3)
  addi t1, t0, 8
  sw t1, 12(a3)
  li t1, 0x3333
  sw t1, 0(t0)
  sw t1, 4(t0)
  sw t1, 8(t0)
  vle32.v v3, (a3)
  vmv.v.i v4, -1
  vluxei32.v v4, (zero), v3
  li a2, FM_EBP_CORE_ID
  vector_faulted FM_CAUSE_LOAD_ACCESS, a2, 2, 91

  la a3, vector_result
  vse32.v v1, (a3)
  addi a3, a3, 16
  vse32.v v4, (a3)
  fm_check s9, 51, 93

  # DMA: unreachable addresses and invalid shapes complete with error
  li a2, DMA_TARGET
  li t0, 0x5A5A5A5A
  li t1, DMA_BYTES / 4
2:
  sw t0, 0(a2)
  addi a2, a2, 4
  addi t1, t1, -1
  bnez t1, 2b
  dma_single_row

  li a0, 0x20000000
  li a1, DMA_SPARE
  li a2, DMA_BYTES
  call dma_run
  fm_check a0, FM_DMA_ERROR, 100
  li a0, LOCAL_BASE
  li t0, FM_TCDM_STRIDE
  mul a1, t0, s5
  li t0, FM_TCDM_BASE
  add a1, a1, t0
  li a2, DMA_BYTES
  call dma_run
  fm_check a0, FM_DMA_ERROR, 101
  la a0, dma_source
  li a1, FM_PERIPH_BASE + 0x800
  li a2, DMA_BYTES
  call dma_run
  fm_check a0, FM_DMA_ERROR, 102
  addi a0, s1, -32
  li a1, DMA_SPARE
  li a2, DMA_BYTES
  call dma_run
  fm_check a0, FM_DMA_ERROR, 103
  la a0, dma_source
  li a1, DMA_TARGET
  li a2, 6
  call dma_run
  fm_check a0, FM_DMA_ERROR, 104
  la a0, dma_source
  addi a0, a0, 2
  li a1, DMA_TARGET
  li a2, DMA_BYTES
  call dma_run
  fm_check a0, FM_DMA_ERROR, 105
  li t0, FM_DMA_COUNT1
  sw zero, 0(t0)
  la a0, dma_source
  li a1, DMA_TARGET
  li a2, DMA_BYTES
  call dma_run
  fm_check a0, FM_DMA_ERROR, 106

  # The shapes moved nothing, and a good descriptor still runs
  li a2, DMA_TARGET
  lw a1, 0(a2)
  fm_check a1, 0x5A5A5A5A, 107
  lw a1, DMA_BYTES - 4(a2)
  fm_check a1, 0x5A5A5A5A, 108
  li t0, FM_DMA_COUNT1
  li t1, 1
  sw t1, 0(t0)
  la a0, dma_source
  li a1, DMA_TARGET
  li a2, DMA_BYTES
  call dma_run
  fm_check a0, FM_DMA_DONE, 109
  li a2, DMA_TARGET
  la a3, map_result
  li t1, DMA_BYTES / 4
3:
  lw t0, 0(a2)
  sw t0, 0(a3)
  addi a2, a2, 4
  addi a3, a3, 4
  addi t1, t1, -1
  bnez t1, 3b

  la a3, map_result
  sw s9, DMA_BYTES(a3)

  # Lockstep reports a store seen only in the RTL once it is 20000 cycles
  # old, so we go on committing for longer than that before the end
  li t0, 12000
14:
  addi t0, t0, -1
  bnez t0, 14b

  mv ra, s11
  li a0, 0
  ret

# Stores every width at a0 and loads it back, returning the sum in a1
widths:
  li t0, 0x89ABCDEF
  sw t0, 0(a0)
  li t1, 0x7FF1
  sh t1, 2(a0)
  li t1, 0x80
  sb t1, 1(a0)
  sw zero, 4(a0)
  sb t0, 7(a0)
  lw a1, 0(a0)
  lh t1, 0(a0)
  add a1, a1, t1
  lhu t1, 2(a0)
  add a1, a1, t1
  lb t1, 1(a0)
  add a1, a1, t1
  lbu t1, 3(a0)
  add a1, a1, t1
  lw t1, 4(a0)
  add a1, a1, t1
  ret

# Pushes the staged descriptor from a0 to a1 of a2 bytes and returns its
# final status in a0
dma_run:
  dma_addresses
  li t0, FM_DMA_PUSH
  lw t1, 0(t0)
  slli t1, t1, 2
  li t0, FM_DMA_DESC_STATUS(0)
  add t0, t0, t1
1:
  lw a0, 0(t0)
  beqz a0, 1b
  ret

  park_routine

  .data
  .align 4
dram_words:
  .word 0, 0
index_table:
  .word 0, 0, 0, 0
dma_source:
  .rept DMA_BYTES / 4
  .word 0xC0DE0000 + . - dma_source
  .endr
  .align 4
  .globl map_result
map_result:
  .skip DMA_BYTES + 16
vector_result:
  .skip 32
  .globl map_result_end
map_result_end:
