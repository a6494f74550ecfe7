/* Iisalmi-J2K register map */

#ifndef IJ2_REGS_H
#define IJ2_REGS_H

#include <stdint.h>

/* Register offsets */
#define IJ2_REG_ID             0x000u
#define IJ2_REG_VERSION        0x004u
#define IJ2_REG_CTRL           0x008u
#define IJ2_REG_STATUS         0x00Cu
#define IJ2_REG_IRQ_STATUS     0x010u
#define IJ2_REG_IRQ_ENABLE     0x014u
#define IJ2_REG_LOG_STATUS     0x018u
#define IJ2_REG_LOG_DATA_LO    0x01Cu
#define IJ2_REG_LOG_DATA_HI    0x020u
#define IJ2_REG_LOG_POP        0x024u
#define IJ2_REG_FENCE          0x028u
#define IJ2_REG_FRAME_COUNT    0x02Cu
#define IJ2_REG_COR_COUNT(i)   (0x030u + 4u * (uint32_t)(i))

#define IJ2_REG_STAGE_BASE     0x060u
#define IJ2_REG_STAGE_LOG2     0x064u
#define IJ2_REG_SLOT_BASE      0x068u
#define IJ2_REG_SLOT_CFG       0x06Cu
#define IJ2_REG_CW_OFF         0x070u
#define IJ2_REG_REC_OFF        0x074u
#define IJ2_REG_HULL_OFF       0x078u
#define IJ2_REG_TP_OFF         0x07Cu
#define IJ2_REG_SPARE_OFF      0x080u
#define IJ2_REG_ROI_OFF        0x084u
#define IJ2_REG_WDOG_BASE      0x088u
#define IJ2_REG_WDOG_BP        0x08Cu
#define IJ2_REG_FENCE_WIN      0x090u
#define IJ2_REG_SCRUB          0x094u

/* Shadow set, copied into a frame bank at a frame's first SOF */
#define IJ2_REG_IMG_SIZE       0x100u
#define IJ2_REG_TILING         0x104u
#define IJ2_REG_CODING         0x108u
#define IJ2_REG_ROI_SHIFT      0x10Cu
#define IJ2_REG_ROI_RECT0(j)   (0x110u + 8u * (uint32_t)(j))
#define IJ2_REG_ROI_RECT1(j)   (0x114u + 8u * (uint32_t)(j))
#define IJ2_REG_LAYER_RATE(l)  (0x130u + 4u * (uint32_t)(l))
#define IJ2_REG_QSTEP(i)       (0x150u + 4u * (uint32_t)(i))
#define IJ2_REG_SHADOW_END     0x190u

#define IJ2_NUM_BANDS          4u
#define IJ2_NUM_ENGINES        8u
#define IJ2_NUM_COR            6u
#define IJ2_NUM_ROI_RECTS      4u
#define IJ2_NUM_LAYERS         8u
#define IJ2_NUM_QSTEPS         16u
#define IJ2_LOG_DEPTH          32u

/* Fixed values */
#define IJ2_ID_VALUE           0x494A3200u
#define IJ2_VERSION_VALUE      0x00010000u

/* VERSION */
#define IJ2_VERSION_MAJOR_SHIFT     16u
#define IJ2_VERSION_MAJOR_MASK      0xFFFF0000u
#define IJ2_VERSION_MINOR_SHIFT     0u
#define IJ2_VERSION_MINOR_MASK      0x0000FFFFu

/* Extract or place a field: IJ2_GET(IJ2_TILING_LEVELS, reg) */
#define IJ2_GET(field, reg)    (((uint32_t)(reg) & field##_MASK) >> field##_SHIFT)
#define IJ2_SET(field, value)  (((uint32_t)(value) << field##_SHIFT) & field##_MASK)

/* CTRL */
#define IJ2_CTRL_ENABLE_SHIFT       0u
#define IJ2_CTRL_ENABLE_MASK        0x00000001u
#define IJ2_CTRL_COMMIT_SHIFT       1u
#define IJ2_CTRL_COMMIT_MASK        0x00000002u
#define IJ2_CTRL_WITHDRAW_SHIFT     2u
#define IJ2_CTRL_WITHDRAW_MASK      0x00000004u
#define IJ2_CTRL_FENCE_CLEAR_SHIFT  3u
#define IJ2_CTRL_FENCE_CLEAR_MASK   0x00000008u
#define IJ2_CTRL_ABORT_SHIFT        4u
#define IJ2_CTRL_ABORT_MASK         0x000000F0u

/* STATUS */
#define IJ2_STATUS_BANK_BUSY_SHIFT  0u
#define IJ2_STATUS_BANK_BUSY_MASK   0x00000003u
#define IJ2_STATUS_PENDING_SHIFT    2u
#define IJ2_STATUS_PENDING_MASK     0x00000004u
#define IJ2_STATUS_IDLE_SHIFT       3u
#define IJ2_STATUS_IDLE_MASK        0x00000008u
#define IJ2_STATUS_FENCED_SHIFT     8u
#define IJ2_STATUS_FENCED_MASK      0x0000FF00u
#define IJ2_STATUS_IN_FRAME_SHIFT   16u
#define IJ2_STATUS_IN_FRAME_MASK    0x000F0000u

/* IRQ_STATUS and IRQ_ENABLE */
#define IJ2_IRQ_EVENT               0x00000001u
#define IJ2_IRQ_LOG_OVF             0x00000002u
#define IJ2_IRQ_FRAME_DONE          0x00000004u
#define IJ2_IRQ_SOF_HELD            0x00000008u
#define IJ2_IRQ_VOTE_UNC            0x00000010u
#define IJ2_IRQ_ALL                 0x0000001Fu

/* LOG_STATUS and LOG_POP */
#define IJ2_LOG_COUNT_SHIFT         0u
#define IJ2_LOG_COUNT_MASK          0x0000003Fu
#define IJ2_LOG_LOST_SHIFT          16u
#define IJ2_LOG_LOST_MASK           0xFFFF0000u
#define IJ2_LOG_POP_MASK            0x00000001u

/* FENCE */
#define IJ2_FENCE_ENGINES_SHIFT     0u
#define IJ2_FENCE_ENGINES_MASK      0x000000FFu

/* COR_COUNT sources */
#define IJ2_COR_DWT                 0u
#define IJ2_COR_BLKMEM              1u
#define IJ2_COR_STATE               2u
#define IJ2_COR_T2                  3u
#define IJ2_COR_LOG                 4u
#define IJ2_COR_VOTE                5u

/* STAGE_BASE, SLOT_BASE */
#define IJ2_BASE_ADDR_MASK          0xFFFFFFF0u

/* STAGE_LOG2 */
#define IJ2_STAGE_LOG2_SHIFT        0u
#define IJ2_STAGE_LOG2_MASK         0x0000001Fu

/* SLOT_CFG */
#define IJ2_SLOT_CFG_COUNT_SHIFT    0u
#define IJ2_SLOT_CFG_COUNT_MASK     0x000000FFu
#define IJ2_SLOT_CFG_SLOT_LOG2_SHIFT 8u
#define IJ2_SLOT_CFG_SLOT_LOG2_MASK 0x00001F00u
#define IJ2_SLOT_CFG_CW_LOG2_SHIFT  16u
#define IJ2_SLOT_CFG_CW_LOG2_MASK   0x001F0000u

/* WDOG_BP, FENCE_WIN, SCRUB */
#define IJ2_WDOG_BP_SHIFT           0u
#define IJ2_WDOG_BP_MASK            0x0000FFFFu
#define IJ2_FENCE_WIN_SHIFT         0u
#define IJ2_FENCE_WIN_MASK          0x000000FFu
#define IJ2_SCRUB_PERIOD_SHIFT      0u
#define IJ2_SCRUB_PERIOD_MASK       0x0000FFFFu

/* IMG_SIZE */
#define IJ2_IMG_SIZE_WIDTH_SHIFT    0u
#define IJ2_IMG_SIZE_WIDTH_MASK     0x00007FFFu
#define IJ2_IMG_SIZE_HEIGHT_SHIFT   16u
#define IJ2_IMG_SIZE_HEIGHT_MASK    0x7FFF0000u

/* TILING */
#define IJ2_TILING_TILE_SHIFT       0u
#define IJ2_TILING_TILE_MASK        0x00000003u
#define IJ2_TILING_LEVELS_SHIFT     4u
#define IJ2_TILING_LEVELS_MASK      0x00000070u
#define IJ2_TILING_WAVELET_SHIFT    8u
#define IJ2_TILING_WAVELET_MASK     0x00000100u
#define IJ2_TILING_PROG_SHIFT       9u
#define IJ2_TILING_PROG_MASK        0x00000200u
#define IJ2_TILING_LAYERS_SHIFT     12u
#define IJ2_TILING_LAYERS_MASK      0x0000F000u

#define IJ2_WAVELET_53              0u
#define IJ2_WAVELET_97              1u
#define IJ2_PROG_LRCP               0u
#define IJ2_PROG_RPCL               1u

/* CODING */
#define IJ2_CODING_BAND_EN_SHIFT    0u
#define IJ2_CODING_BAND_EN_MASK     0x0000000Fu
#define IJ2_CODING_CBSTYLE_SHIFT    8u
#define IJ2_CODING_CBSTYLE_MASK     0x00003F00u
#define IJ2_CODING_SOP_SHIFT        16u
#define IJ2_CODING_SOP_MASK         0x00010000u
#define IJ2_CODING_EPH_SHIFT        17u
#define IJ2_CODING_EPH_MASK         0x00020000u
#define IJ2_CODING_DROP_SHIFT       20u
#define IJ2_CODING_DROP_MASK        0x00F00000u
#define IJ2_CODING_OMIT_HH_SHIFT    24u
#define IJ2_CODING_OMIT_HH_MASK     0x01000000u
#define IJ2_CODING_PAD_SHIFT        25u
#define IJ2_CODING_PAD_MASK         0x02000000u
#define IJ2_CODING_ROI_EN_SHIFT     26u
#define IJ2_CODING_ROI_EN_MASK      0x04000000u

/* Code-block style bits of CODING.CBSTYLE, as in the COD marker */
#define IJ2_CBS_BYPASS              0x01u
#define IJ2_CBS_RESET               0x02u
#define IJ2_CBS_TERMALL             0x04u
#define IJ2_CBS_VCAUSAL             0x08u
#define IJ2_CBS_PTERM               0x10u
#define IJ2_CBS_SEGSYM              0x20u

/* ROI_SHIFT */
#define IJ2_ROI_SHIFT_SHIFT         0u
#define IJ2_ROI_SHIFT_MASK          0x0000001Fu

/* ROI_RECT words: x0 and y0 in word 0, x1 and y1 (exclusive) in word 1 */
#define IJ2_ROI_X_SHIFT             0u
#define IJ2_ROI_X_MASK              0x00007FFFu
#define IJ2_ROI_Y_SHIFT             16u
#define IJ2_ROI_Y_MASK              0x7FFF0000u

/* LAYER_RATE, 1/256 bit per sample, 0 takes every remaining pass */
#define IJ2_LAYER_RATE_SHIFT        0u
#define IJ2_LAYER_RATE_MASK         0x0000FFFFu

/* QSTEP */
#define IJ2_QSTEP_MANT_SHIFT        0u
#define IJ2_QSTEP_MANT_MASK         0x000007FFu
#define IJ2_QSTEP_EXP_SHIFT         11u
#define IJ2_QSTEP_EXP_MASK          0x0000F800u
#define IJ2_QSTEP_RECIP_SHIFT       16u
#define IJ2_QSTEP_RECIP_MASK        0xFFFF0000u

/* Event log entry, LOG_DATA_HI:LOG_DATA_LO */
#define IJ2_EV_CODE(entry)          ((uint32_t)(((uint64_t)(entry) >> 58) & 0x3Fu))
#define IJ2_EV_BAND(entry)          ((uint32_t)(((uint64_t)(entry) >> 56) & 0x3u))
#define IJ2_EV_TILE(entry)          ((uint32_t)(((uint64_t)(entry) >> 44) & 0xFFFu))
#define IJ2_EV_RES(entry)           ((uint32_t)(((uint64_t)(entry) >> 41) & 0x7u))
#define IJ2_EV_SB(entry)            ((uint32_t)(((uint64_t)(entry) >> 39) & 0x3u))
#define IJ2_EV_BLOCK(entry)         ((uint32_t)(((uint64_t)(entry) >> 28) & 0x7FFu))
#define IJ2_EV_ENGINE(entry)        ((uint32_t)(((uint64_t)(entry) >> 24) & 0xFu))
#define IJ2_EV_BANK(entry)          ((uint32_t)(((uint64_t)(entry) >> 23) & 0x1u))
#define IJ2_EV_DETAIL(entry)        ((uint32_t)((uint64_t)(entry) & 0x7FFFFFu))
#define IJ2_EV_ENGINE_NONE          0xFu

/* Event codes */
#define IJ2_EVC_LINE_SHORT          0x01u
#define IJ2_EVC_LINE_LONG           0x02u
#define IJ2_EVC_SOF_EARLY           0x03u
#define IJ2_EVC_NO_SOF              0x04u
#define IJ2_EVC_STAGE_WERR          0x05u
#define IJ2_EVC_BAND_ABORT          0x06u
#define IJ2_EVC_PIX_UNC             0x07u
#define IJ2_EVC_STAGE_RERR          0x08u
#define IJ2_EVC_DWT_UNC             0x09u
#define IJ2_EVC_COEF_WERR           0x0Cu
#define IJ2_EVC_SEG_UNC             0x0Du
#define IJ2_EVC_CST_VOTE            0x0Eu
#define IJ2_EVC_SUM_UNC             0x0Fu
#define IJ2_EVC_BLKMEM_UNC          0x10u
#define IJ2_EVC_STATE_UNC           0x11u
#define IJ2_EVC_WATCHDOG            0x12u
#define IJ2_EVC_COEF_RERR           0x13u
#define IJ2_EVC_CW_WERR             0x14u
#define IJ2_EVC_MQ_CTX              0x15u
#define IJ2_EVC_RETRY_LIMIT         0x16u
#define IJ2_EVC_FENCE               0x17u
#define IJ2_EVC_OMITTED             0x18u
#define IJ2_EVC_PCRD_MERR           0x1Cu
#define IJ2_EVC_BUDGET_LOW          0x1Du
#define IJ2_EVC_T2_MERR             0x20u
#define IJ2_EVC_T2_VOTE             0x21u
#define IJ2_EVC_T2_UNC              0x22u
#define IJ2_EVC_CRC_MISMATCH        0x24u
#define IJ2_EVC_CW_RERR             0x25u
#define IJ2_EVC_TP_WERR             0x26u
#define IJ2_EVC_READBACK_ERR        0x27u
#define IJ2_EVC_REENCODE_FAIL       0x28u
#define IJ2_EVC_REBUILD             0x29u
#define IJ2_EVC_VOTE_UNC            0x30u
#define IJ2_EVC_QUEUE_UNC           0x31u

/* Reset values */
#define IJ2_IMG_SIZE_RESET          0x01000100u
#define IJ2_TILING_RESET            0x00001050u
#define IJ2_CODING_RESET            0x00000001u
#define IJ2_SLOT_CFG_RESET          0x000E0004u
#define IJ2_WDOG_BASE_RESET         0x00040000u
#define IJ2_WDOG_BP_RESET           0x00008000u
#define IJ2_FENCE_WIN_RESET         0x00000040u
#define IJ2_SCRUB_RESET             0x00000010u

#endif
