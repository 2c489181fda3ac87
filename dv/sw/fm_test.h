/* Test conventions, peripheral addresses and custom-0 macros for C and assembly */
#ifndef FM_TEST_H
#define FM_TEST_H

/* Test end: the model and the harness watch the DRAM mailbox, QEMU the finisher */
#define FM_TEST_MAILBOX 0x90000000
#define FM_QEMU_FINISHER 0x00100000

/* Address map */
#define FM_TCDM_BASE 0x10000000
#define FM_TCDM_STRIDE 0x01000000
#define FM_L2_BASE 0x1C000000
#define FM_PERIPH_BASE 0x1F000000
#define FM_DRAM_BASE 0x80000000

/* Event and barrier unit */
#define FM_EBP_BASE (FM_PERIPH_BASE + 0x0000)
#define FM_EBP_CORE_ID (FM_EBP_BASE + 0x000)
#define FM_EBP_CLUSTER_ID (FM_EBP_BASE + 0x004)
#define FM_EBP_EVT_MASK (FM_EBP_BASE + 0x010)
#define FM_EBP_EVT_STATUS (FM_EBP_BASE + 0x014)
#define FM_EBP_EVT_IRQ_MASK (FM_EBP_BASE + 0x018)
#define FM_EBP_EVT_WAIT (FM_EBP_BASE + 0x01C)
#define FM_EBP_SW_EVENT (FM_EBP_BASE + 0x020)
#define FM_EBP_BAR_MASK(b) (FM_EBP_BASE + 0x040 + 4 * (b))
#define FM_EBP_BAR_ARRIVE(b) (FM_EBP_BASE + 0x060 + 4 * (b))
#define FM_EBP_HOST_IRQ (FM_EBP_BASE + 0x080)
#define FM_EBP_DOORBELL (FM_EBP_BASE + 0x084)

#define FM_EVT_BARRIER(b) (1 << (b))
#define FM_EVT_DMA (1 << 8)
#define FM_EVT_DOORBELL (1 << 9)
#define FM_EVT_SOFTWARE (1 << 10)
#define FM_EVT_BUS_ERROR (1 << 11)

/* DMA */
#define FM_DMA_BASE (FM_PERIPH_BASE + 0x1000)
#define FM_DMA_SRC (FM_DMA_BASE + 0x00)
#define FM_DMA_DST (FM_DMA_BASE + 0x04)
#define FM_DMA_LENGTH (FM_DMA_BASE + 0x08)
#define FM_DMA_SRC_STRIDE1 (FM_DMA_BASE + 0x0C)
#define FM_DMA_DST_STRIDE1 (FM_DMA_BASE + 0x10)
#define FM_DMA_COUNT1 (FM_DMA_BASE + 0x14)
#define FM_DMA_SRC_STRIDE2 (FM_DMA_BASE + 0x18)
#define FM_DMA_DST_STRIDE2 (FM_DMA_BASE + 0x1C)
#define FM_DMA_COUNT2 (FM_DMA_BASE + 0x20)
#define FM_DMA_PUSH (FM_DMA_BASE + 0x24)
#define FM_DMA_STATUS (FM_DMA_BASE + 0x28)
#define FM_DMA_ABORT (FM_DMA_BASE + 0x2C)
#define FM_DMA_DESC_STATUS(d) (FM_DMA_BASE + 0x40 + 4 * (d))

#define FM_DMA_PENDING 0
#define FM_DMA_DONE 1
#define FM_DMA_ERROR 2
#define FM_DMA_ABORTED 3

/* Instruction cache control */
#define FM_ICACHE_FLUSH (FM_PERIPH_BASE + 0x2000)

/* Trap causes */
#define FM_CAUSE_FETCH_ACCESS 1
#define FM_CAUSE_ILLEGAL 2
#define FM_CAUSE_BREAKPOINT 3
#define FM_CAUSE_LOAD_MISALIGNED 4
#define FM_CAUSE_LOAD_ACCESS 5
#define FM_CAUSE_STORE_MISALIGNED 6
#define FM_CAUSE_STORE_ACCESS 7
#define FM_CAUSE_ECALL_U 8
#define FM_CAUSE_ECALL_M 11
#define FM_CAUSE_EXTERNAL_IRQ 0x8000000B
#define FM_CAUSE_POSTED_STORE_IRQ 0x80000010

#ifdef __ASSEMBLER__

/* Stop with code 0 (pass) or the given code */
.macro fm_pass
  li a0, 0
  j fm_exit
.endm

.macro fm_fail code
  li a0, \code
  j fm_exit
.endm

/* Fail with the code unless the register holds the value. Uses t6. */
.macro fm_check reg, value, code
  li t6, \value
  beq \reg, t6, .Lfm_check_ok\@
  li a0, \code
  j fm_exit
.Lfm_check_ok\@:
.endm

/* Fail with the code unless the two registers are equal */
.macro fm_check_reg reg, expected, code
  beq \reg, \expected, .Lfm_check_reg_ok\@
  li a0, \code
  j fm_exit
.Lfm_check_reg_ok\@:
.endm

/* Give user mode access to everything through PMP entry 0 */
.macro fm_user_all_access
  li t0, -1
  csrw pmpaddr0, t0
  li t0, 0x1f
  csrw pmpcfg0, t0
.endm

/* Drop to user mode at the label */
.macro fm_enter_user target
  li t0, 0x1800
  csrc mstatus, t0
  la t0, \target
  csrw mepc, t0
  mret
.endm

/* A software-raised interrupt: the event unit's software event on our
   platform, the CLINT software interrupt on QEMU's virt machine */
#ifdef FM_TARGET_QEMU
#define FM_IRQ_ENABLE (1 << 3)
#define FM_IRQ_CAUSE 0x80000003
.macro fm_irq_setup
.endm
.macro fm_irq_raise
  li t0, 0x02000000
  li t1, 1
  sw t1, 0(t0)
.endm
.macro fm_irq_clear
  li t0, 0x02000000
  sw zero, 0(t0)
.endm
#else
#define FM_IRQ_ENABLE (1 << 11)
#define FM_IRQ_CAUSE FM_CAUSE_EXTERNAL_IRQ
.macro fm_irq_setup
  li t0, FM_EBP_EVT_IRQ_MASK
  li t1, FM_EVT_SOFTWARE
  sw t1, 0(t0)
.endm
.macro fm_irq_raise
  li t0, FM_EBP_CORE_ID
  lw t1, 0(t0)
  li t0, 1
  sll t1, t0, t1
  li t0, FM_EBP_SW_EVENT
  sw t1, 0(t0)
.endm
.macro fm_irq_clear
  li t0, FM_EBP_EVT_STATUS
  li t1, FM_EVT_SOFTWARE
  sw t1, 0(t0)
.endm
#endif

/* Custom-0 vector instructions, register numbers as plain integers */
.macro fm_custom funct6, funct3, vd, src1, vs2, vm
  .insn r 0x0b, \funct3, ((\funct6 << 1) | \vm), x\vd, x\src1, x\vs2
.endm

.macro vdot4_vv vd, vs2, vs1, vm=1
  fm_custom 0x00, 0, \vd, \vs1, \vs2, \vm
.endm
.macro vdot4_vx vd, vs2, rs1, vm=1
  fm_custom 0x00, 4, \vd, \rs1, \vs2, \vm
.endm
.macro vdot4u_vv vd, vs2, vs1, vm=1
  fm_custom 0x01, 0, \vd, \vs1, \vs2, \vm
.endm
.macro vdot4u_vx vd, vs2, rs1, vm=1
  fm_custom 0x01, 4, \vd, \rs1, \vs2, \vm
.endm
.macro vrequant_vx vd, vs2, rs1, vm=1
  fm_custom 0x02, 4, \vd, \rs1, \vs2, \vm
.endm
.macro vexp_vx vd, vs2, rs1, vm=1
  fm_custom 0x10, 4, \vd, \rs1, \vs2, \vm
.endm
.macro vrecmul_vx vd, vs2, rs1, vm=1
  fm_custom 0x11, 4, \vd, \rs1, \vs2, \vm
.endm
.macro vrsqrt_v vd, vs2, vm=1
  fm_custom 0x12, 2, \vd, 0, \vs2, \vm
.endm
.macro vrsqrtmul_vx vd, vs2, rs1, vm=1
  fm_custom 0x13, 4, \vd, \rs1, \vs2, \vm
.endm
.macro vgelu_v vd, vs2, vm=1
  fm_custom 0x14, 2, \vd, 0, \vs2, \vm
.endm

#else

#include <stddef.h>
#include <stdint.h>

void fm_exit(int code) __attribute__((noreturn));

static inline void fm_write32(uintptr_t address, uint32_t value) {
  *(volatile uint32_t *)address = value;
}

static inline uint32_t fm_read32(uintptr_t address) { return *(volatile uint32_t *)address; }

static inline void fm_fence(void) { __asm__ volatile("fence" ::: "memory"); }

void *memcpy(void *destination, const void *source, size_t length);
void *memmove(void *destination, const void *source, size_t length);
void *memset(void *destination, int value, size_t length);
int memcmp(const void *a, const void *b, size_t length);

#endif

#endif
