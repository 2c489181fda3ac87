# User mode under the four PMP regions, with scalar and vector accesses to the cluster's memories
#include "fm_test.h"
#include "top_macros.inc"

  .equ READ_ONLY, FM_TCDM_BASE + 0x2000
  .equ READ_ONLY_BYTES, 0x2000
  .equ CFG_R, 0x01
  .equ CFG_RWX, 0x07
  .equ CFG_TOR, 0x08
  .equ CFG_NA4, 0x10
  .equ CFG_NAPOT, 0x18
  .equ CFG_LOCK, 0x80
  .equ MSTATUS_MPRV, 0x20000
  .equ MSTATUS_TW, 0x200000
  .equ MSTATUS_VS, 0x600

# The trap handler counts traps in s9 and keeps mcause in s8 and mtval in s7.
# s6 counts the traps we expect.
.macro trapped cause, code
  addi s6, s6, 1
  fm_check_reg s9, s6, \code
  fm_check s8, \cause, \code
.endm

.macro faulted cause, address, code
  trapped \cause, \code
  fm_check_reg s7, \address, \code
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

  # Data that user mode reads
  li s0, READ_ONLY
  li t0, 0x600D0001
  sw t0, 0(s0)
  sw t0, 4(s0)
  sw t0, 8(s0)
  sw t0, 12(s0)
  la s1, guard
  li t0, 0x600D0002
  sw t0, 0(s1)
  sw t0, 4(s1)

  # Entry 0: NA4, the guard word read-only. Entry 1: TOR, the rest of the
  # guard block without any access. Entry 2: NAPOT, 8 KiB of shared memory
  # read-only. Entry 3: NAPOT, everything.
  srli t0, s1, 2
  csrw pmpaddr0, t0
  addi t0, s1, 64
  srli t0, t0, 2
  csrw pmpaddr1, t0
  li t0, (READ_ONLY >> 2) | (READ_ONLY_BYTES / 8 - 1)
  csrw pmpaddr2, t0
  li t0, -1
  csrw pmpaddr3, t0
  li t0, (CFG_NA4 | CFG_R) | (CFG_TOR << 8) | ((CFG_NAPOT | CFG_R) << 16) | ((CFG_NAPOT | CFG_RWX) << 24)
  csrw pmpcfg0, t0
  csrr t1, pmpcfg0
  fm_check_reg t1, t0, 1
  li t0, MSTATUS_TW
  csrs mstatus, t0

  la s10, 1f
  fm_enter_user user_code
1:
  trapped FM_CAUSE_FETCH_ACCESS, 30
  li t0, MSTATUS_TW
  csrc mstatus, t0

  # Machine mode ignores unlocked entries
  li t0, 0x600D0003
  sw t0, 0(s0)
  sw t0, 0(s1)
  sw t0, 4(s1)
  lw t1, 4(s1)
  fm_check_reg t1, t0, 31

  # With MPRV and MPP at user, machine loads and stores take the user rules
  li t0, 0x1800
  csrc mstatus, t0
  li t0, MSTATUS_MPRV
  csrs mstatus, t0
  lw t1, 0(s0)
  sw t1, 0(s0)
  faulted FM_CAUSE_STORE_ACCESS, s0, 32
  li t0, MSTATUS_MPRV
  csrc mstatus, t0
  li t0, 0x1800
  csrs mstatus, t0
  sw t1, 0(s0)
  fm_check s9, 10, 33

  # A locked entry binds machine mode and ignores writes to itself
  csrr t0, pmpcfg0
  ori t0, t0, CFG_LOCK
  csrw pmpcfg0, t0
  lw t1, 0(s1)
  li t2, 0x600D0003
  fm_check_reg t1, t2, 34
  sw t1, 0(s1)
  faulted FM_CAUSE_STORE_ACCESS, s1, 35
  csrr t2, pmpaddr0
  csrw pmpaddr0, zero
  csrr t3, pmpaddr0
  fm_check_reg t3, t2, 36
  csrr t2, pmpcfg0
  andi t3, t2, -256
  ori t3, t3, CFG_NAPOT | CFG_RWX
  csrw pmpcfg0, t3
  csrr t3, pmpcfg0
  fm_check_reg t3, t2, 37
  sw t1, 4(s1)
  lw t2, 4(s1)
  fm_check_reg t2, t1, 38

  # Vector instructions and vector CSRs trap while mstatus.VS is off
  li t0, MSTATUS_VS
  csrc mstatus, t0
  vadd.vv v1, v2, v3
  trapped FM_CAUSE_ILLEGAL, 40
  csrr t1, vl
  trapped FM_CAUSE_ILLEGAL, 41
  li t0, 0x200
  csrs mstatus, t0
  vsetivli zero, 4, e32, m1, tu, mu
  vmv.v.i v1, 7
  csrr t1, mstatus
  srli t1, t1, 31
  fm_check t1, 1, 42

  la t0, pmp_result
  sw s9, 0(t0)

  # Lockstep reports a store seen only in the RTL once it is 20000 cycles
  # old, so we go on committing for longer than that before the end
  li t0, 12000
14:
  addi t0, t0, -1
  bnez t0, 14b

  mv ra, s11
  li a0, 0
  ret

# User mode. Each check runs on return from the handler, which keeps us in
# user mode except after the last fetch fault.
user_code:
  lw a1, 0(s0)
  li t0, 0x600D0001
  fm_check_reg a1, t0, 10
  sw a1, 0(s0)
  faulted FM_CAUSE_STORE_ACCESS, s0, 11
  sb a1, 7(s0)
  addi a2, s0, 7
  faulted FM_CAUSE_STORE_ACCESS, a2, 12

  # Vector elements below the read-only block are stored, the first inside faults
  vsetivli zero, 4, e32, m1, tu, mu
  vmv.v.i v1, 5
  addi a2, s0, -8
  vse32.v v1, (a2)
  faulted FM_CAUSE_STORE_ACCESS, s0, 13
  csrr t0, vstart
  fm_check t0, 2, 14
  csrw vstart, zero
  lw a3, -8(s0)
  fm_check a3, 5, 15
  lw a3, -4(s0)
  fm_check a3, 5, 16
  vle32.v v2, (s0)
  vmv.x.s a3, v2
  fm_check_reg a3, a1, 17

  # The guard word reads, the rest of its block does nothing
  lw a3, 0(s1)
  li t0, 0x600D0002
  fm_check_reg a3, t0, 18
  sw a3, 0(s1)
  faulted FM_CAUSE_STORE_ACCESS, s1, 19
  lw a3, 4(s1)
  addi a2, s1, 4
  faulted FM_CAUSE_LOAD_ACCESS, a2, 20
  vle32.v v2, (s1)
  faulted FM_CAUSE_LOAD_ACCESS, a2, 21
  csrr t0, vstart
  fm_check t0, 1, 22
  csrw vstart, zero

  # Machine CSRs and WFI with mstatus.TW set
  csrr a3, mscratch
  trapped FM_CAUSE_ILLEGAL, 23
  wfi
  trapped FM_CAUSE_ILLEGAL, 24

  # No execute in the guard block: the handler returns to machine mode at s10
  addi a2, s1, 8
  jalr ra, 0(a2)
  fm_fail 25

  park_routine

  .data
  .align 6
guard:
  .skip 64
  .align 4
  .globl pmp_result
pmp_result:
  .word 0xFFFFFFFF
  .globl pmp_result_end
pmp_result_end:
