/* Fumitory-MCC register map for software */
#ifndef FM_REGS_H
#define FM_REGS_H

#include <stdint.h>

/* Address map */
#define FM_TCDM_BASE(c)          (0x10000000u + ((uint32_t)(c) << 24))
#define FM_L2_BASE               0x1C000000u
#define FM_PERIPH_BASE           0x1F000000u
#define FM_DRAM_BASE             0x80000000u

/* Host registers, offsets from the APB base */
#define FM_APB_ID                0x000u
#define FM_APB_CONFIG            0x004u
#define FM_APB_BOOT_ADDR         0x010u
#define FM_APB_FETCH_EN          0x014u
#define FM_APB_POWER_REQ         0x018u
#define FM_APB_DOORBELL(c)       (0x020u + 4u * (c))
#define FM_APB_IRQ_STATUS(c)     (0x040u + 4u * (c))
#define FM_APB_IRQ_MASK(c)       (0x060u + 4u * (c))
#define FM_APB_QSTATE            0x080u
#define FM_APB_DMI(n)            (0x400u + 4u * (n))
#define FM_APB_ID_VALUE          0x464D0100u

/* Debug module registers, for FM_APB_DMI(n) */
#define FM_DMI_DATA0             0x04u
#define FM_DMI_DMCONTROL         0x10u
#define FM_DMI_DMSTATUS          0x11u
#define FM_DMI_HARTINFO          0x12u
#define FM_DMI_ABSTRACTCS        0x16u
#define FM_DMI_COMMAND           0x17u
#define FM_DMI_SBCS              0x38u
#define FM_DMI_SBADDRESS0        0x39u
#define FM_DMI_SBDATA0           0x3Cu
#define FM_DMI_HALTSUM0          0x40u

/* Event and barrier unit */
#define FM_EBP_BASE              (FM_PERIPH_BASE + 0x0000u)
#define FM_EBP_CORE_ID           (FM_EBP_BASE + 0x000u)
#define FM_EBP_CLUSTER_ID        (FM_EBP_BASE + 0x004u)
#define FM_EBP_EVT_MASK          (FM_EBP_BASE + 0x010u)
#define FM_EBP_EVT_STATUS        (FM_EBP_BASE + 0x014u)
#define FM_EBP_EVT_IRQ_MASK      (FM_EBP_BASE + 0x018u)
#define FM_EBP_EVT_WAIT          (FM_EBP_BASE + 0x01Cu)
#define FM_EBP_SW_EVENT          (FM_EBP_BASE + 0x020u)
#define FM_EBP_BAR_MASK(b)       (FM_EBP_BASE + 0x040u + 4u * (b))
#define FM_EBP_BAR_ARRIVE(b)     (FM_EBP_BASE + 0x060u + 4u * (b))
#define FM_EBP_HOST_IRQ          (FM_EBP_BASE + 0x080u)
#define FM_EBP_DOORBELL          (FM_EBP_BASE + 0x084u)
#define FM_EBP_ACTIVITY(u)       (FM_EBP_BASE + 0x100u + 4u * (u))

#define FM_EVT_BARRIER(b)        (1u << (b))
#define FM_EVT_DMA               (1u << 8)
#define FM_EVT_DOORBELL          (1u << 9)
#define FM_EVT_SOFTWARE          (1u << 10)
#define FM_EVT_BUS_ERROR         (1u << 11)

/* DMA */
#define FM_DMA_BASE              (FM_PERIPH_BASE + 0x1000u)
#define FM_DMA_SRC               (FM_DMA_BASE + 0x00u)
#define FM_DMA_DST               (FM_DMA_BASE + 0x04u)
#define FM_DMA_LENGTH            (FM_DMA_BASE + 0x08u)
#define FM_DMA_SRC_STRIDE1       (FM_DMA_BASE + 0x0Cu)
#define FM_DMA_DST_STRIDE1       (FM_DMA_BASE + 0x10u)
#define FM_DMA_COUNT1            (FM_DMA_BASE + 0x14u)
#define FM_DMA_SRC_STRIDE2       (FM_DMA_BASE + 0x18u)
#define FM_DMA_DST_STRIDE2       (FM_DMA_BASE + 0x1Cu)
#define FM_DMA_COUNT2            (FM_DMA_BASE + 0x20u)
#define FM_DMA_PUSH              (FM_DMA_BASE + 0x24u)
#define FM_DMA_STATUS            (FM_DMA_BASE + 0x28u)
#define FM_DMA_ABORT             (FM_DMA_BASE + 0x2Cu)
#define FM_DMA_DESC_STATUS(d)    (FM_DMA_BASE + 0x40u + 4u * (d))

#define FM_DMA_PUSH_FULL         0xFFFFFFFFu
#define FM_DMA_PENDING           0u
#define FM_DMA_DONE              1u
#define FM_DMA_ERROR             2u
#define FM_DMA_ABORTED           3u

/* Instruction cache control */
#define FM_ICACHE_BASE           (FM_PERIPH_BASE + 0x2000u)
#define FM_ICACHE_FLUSH          (FM_ICACHE_BASE + 0x00u)
#define FM_ICACHE_MISSES         (FM_ICACHE_BASE + 0x04u)

/* Custom-0 functions */
#define FM_C0_VDOT4              0x00u
#define FM_C0_VDOT4U             0x01u
#define FM_C0_VREQUANT           0x02u
#define FM_C0_VEXP               0x10u
#define FM_C0_VRECMUL            0x11u
#define FM_C0_VRSQRT             0x12u
#define FM_C0_VRSQRTMUL          0x13u
#define FM_C0_VGELU              0x14u
#define FM_C0_VFADD              0x20u
#define FM_C0_VFSUB              0x21u
#define FM_C0_VFMUL              0x22u
#define FM_C0_VFMIN              0x23u
#define FM_C0_VFMAX              0x24u
#define FM_C0_VFMACC             0x25u
#define FM_C0_VFDOT2             0x26u
#define FM_C0_VFDOT4_E4M3        0x27u
#define FM_C0_VFDOT4_E5M2        0x28u
#define FM_C0_VFCVT              0x29u
#define FM_C0_VFREDSUM           0x2Cu
#define FM_C0_VFREDMAX           0x2Du
#define FM_C0_VFREDMIN           0x2Eu
#define FM_C0_VFEXP              0x30u
#define FM_C0_VFRECMUL           0x31u
#define FM_C0_VFRSQRT            0x32u
#define FM_C0_VFRSQRTMUL         0x33u
#define FM_C0_VFGELU             0x34u

/* vfcvt.v conversions, in the vs1 field */
#define FM_VFCVT_F32_TO_BF16     0u
#define FM_VFCVT_BF16_TO_F32     1u
#define FM_VFCVT_F32_TO_E4M3     2u
#define FM_VFCVT_E4M3_TO_F32     3u
#define FM_VFCVT_F32_TO_E5M2     4u
#define FM_VFCVT_E5M2_TO_F32     5u
#define FM_VFCVT_F32_TO_I32      6u
#define FM_VFCVT_I32_TO_F32      7u

#define FM_REG32(addr)           (*(volatile uint32_t *)(uintptr_t)(addr))

#endif
