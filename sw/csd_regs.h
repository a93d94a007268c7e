/* Clarkston-SDE register map */
#ifndef CSD_REGS_H
#define CSD_REGS_H

/*
 * Byte offsets from the block base. Every register is 32 bits wide and must
 * be accessed as a whole word. Fields read back zero-extended; signed fields
 * (OFFSET, EYE_X) must be sign-extended by software. The build size selects
 * the frame limits, as in rtl/csd_pkg.sv: define CSD_CFG_TEST or
 * CSD_CFG_LAYOUT for the smaller builds, nothing for the full-size one.
 */

#if defined(CSD_CFG_TEST)
#define CSD_W_MAX 256u
#define CSD_H_MAX 128u
#define CSD_D_MAX 63u
#define CSD_FRAME_W_MASK 0x000001FFu
#define CSD_FRAME_H_MASK 0x000000FFu
#elif defined(CSD_CFG_LAYOUT)
#define CSD_W_MAX 640u
#define CSD_H_MAX 480u
#define CSD_D_MAX 63u
#define CSD_FRAME_W_MASK 0x000003FFu
#define CSD_FRAME_H_MASK 0x000001FFu
#else
#define CSD_W_MAX 1920u
#define CSD_H_MAX 1440u
#define CSD_D_MAX 255u
#define CSD_FRAME_W_MASK 0x000007FFu
#define CSD_FRAME_H_MASK 0x000007FFu
#endif

/* Addresses */
#define CSD_REG_ID              0x000u
#define CSD_REG_CTRL            0x004u
#define CSD_REG_STATUS          0x008u
#define CSD_REG_FRAME_W         0x010u
#define CSD_REG_FRAME_H         0x014u
#define CSD_REG_OFFSET          0x018u
#define CSD_REG_EYE_X           0x01Cu
#define CSD_REG_EYE_DIST        0x020u
#define CSD_REG_DMAX            0x024u
#define CSD_REG_ALPHA           0x028u
#define CSD_REG_TEX_THRESH      0x02Cu
#define CSD_REG_MASK_MIN        0x030u
#define CSD_REG_MASK_MAX        0x034u
#define CSD_REG_OUT_DELAY       0x038u
#define CSD_REG_MARGIN          0x03Cu
#define CSD_REG_PRIOR_BASE0_LO  0x040u
#define CSD_REG_PRIOR_BASE0_HI  0x044u
#define CSD_REG_PRIOR_BASE1_LO  0x048u
#define CSD_REG_PRIOR_BASE1_HI  0x04Cu
#define CSD_REG_MAP_BASE0_LO    0x050u
#define CSD_REG_MAP_BASE0_HI    0x054u
#define CSD_REG_MAP_BASE1_LO    0x058u
#define CSD_REG_MAP_BASE1_HI    0x05Cu
#define CSD_REG_LINE_PERIOD     0x060u
#define CSD_REG_OUT_DELAY_MAX   0x064u
#define CSD_REG_FRAME_COUNT     0x068u
#define CSD_REG_IRQ_STATUS      0x080u
#define CSD_REG_IRQ_ENABLE      0x084u
#define CSD_REG_CNT_OVERRUN     0x0A0u
#define CSD_REG_CNT_LINE_ERR    0x0A4u
#define CSD_REG_CNT_LATE_PRIOR  0x0A8u
#define CSD_REG_CNT_LATE_LINE   0x0ACu
#define CSD_REG_CNT_DRAM_ERR    0x0B0u
#define CSD_REG_STAT_G_SEARCH   0x0C0u
#define CSD_REG_STAT_G_KEEP     0x0C4u
#define CSD_REG_STAT_G_REJECT   0x0C8u
#define CSD_REG_STAT_L_SEARCH   0x0CCu
#define CSD_REG_STAT_L_KEEP     0x0D0u
#define CSD_REG_STAT_L_REJECT   0x0D4u
#define CSD_REG_STAT_TEXTURED   0x0D8u

/* ID, read-only: block code, major and minor version */
#define CSD_ID_VALUE            0x43530100u
#define CSD_ID_BLOCK_SHIFT      16u
#define CSD_ID_BLOCK_MASK       0xFFFF0000u
#define CSD_ID_MAJOR_SHIFT      8u
#define CSD_ID_MAJOR_MASK       0x0000FF00u
#define CSD_ID_MINOR_SHIFT      0u
#define CSD_ID_MINOR_MASK       0x000000FFu

/* CTRL */
#define CSD_CTRL_PRIOR_EN_SHIFT 0u
#define CSD_CTRL_PRIOR_EN_MASK  0x00000001u
#define CSD_CTRL_MAP_EN_SHIFT   1u
#define CSD_CTRL_MAP_EN_MASK    0x00000002u

/* STATUS, read-only */
#define CSD_STATUS_DELAY_OVER_SHIFT 0u
#define CSD_STATUS_DELAY_OVER_MASK  0x00000001u
#define CSD_STATUS_MASK_ON_SHIFT    1u
#define CSD_STATUS_MASK_ON_MASK     0x00000002u

/* Frame size, W a multiple of 32 and H a multiple of 16 */
#define CSD_FRAME_W_SHIFT       0u
#define CSD_FRAME_H_SHIFT       0u

/* Matching and rendering parameters */
#define CSD_OFFSET_SHIFT        0u
#define CSD_OFFSET_MASK         0x000001FFu
#define CSD_EYE_X_SHIFT         0u
#define CSD_EYE_X_MASK          0x0000FFFFu
#define CSD_EYE_DIST_SHIFT      0u
#define CSD_EYE_DIST_MASK       0x0000FFFFu
#define CSD_DMAX_SHIFT          0u
#define CSD_DMAX_MASK           0x000000FFu
#define CSD_ALPHA_G_SHIFT       0u
#define CSD_ALPHA_G_MASK        0x000000FFu
#define CSD_ALPHA_L_SHIFT       8u
#define CSD_ALPHA_L_MASK        0x0000FF00u
#define CSD_TEX_THRESH_SHIFT    0u
#define CSD_TEX_THRESH_MASK     0x000003FFu
#define CSD_MASK_MIN_SHIFT      0u
#define CSD_MASK_MIN_MASK       0x0000FFFFu
#define CSD_MASK_MAX_SHIFT      0u
#define CSD_MASK_MAX_MASK       0x0000FFFFu
#define CSD_OUT_DELAY_SHIFT     0u
#define CSD_OUT_DELAY_MASK      0x00FFFFFFu
#define CSD_MARGIN_G_SHIFT      0u
#define CSD_MARGIN_G_MASK       0x00000FFFu
#define CSD_MARGIN_L_SHIFT      16u
#define CSD_MARGIN_L_MASK       0x0FFF0000u

/* DRAM bases, 40 bits, 4 KB aligned: LO holds bits 31:12, HI bits 39:32 */
#define CSD_BASE_LO_SHIFT       12u
#define CSD_BASE_LO_MASK        0xFFFFF000u
#define CSD_BASE_HI_SHIFT       0u
#define CSD_BASE_HI_MASK        0x000000FFu

/* Measured values, read-only */
#define CSD_LINE_PERIOD_MASK    0xFFFFFFFFu
#define CSD_OUT_DELAY_MAX_MASK  0xFFFFFFFFu
#define CSD_FRAME_COUNT_MASK    0xFFFFFFFFu

/* IRQ_STATUS (write one to clear) and IRQ_ENABLE */
#define CSD_IRQ_FRAME_DONE_SHIFT 0u
#define CSD_IRQ_FRAME_DONE_MASK  0x00000001u
#define CSD_IRQ_ERROR_SHIFT      1u
#define CSD_IRQ_ERROR_MASK       0x00000002u
#define CSD_IRQ_MAP_DONE_SHIFT   2u
#define CSD_IRQ_MAP_DONE_MASK    0x00000004u
#define CSD_IRQ_DELAY_OVER_SHIFT 3u
#define CSD_IRQ_DELAY_OVER_MASK  0x00000008u
#define CSD_IRQ_ALL_MASK         0x0000000Fu

/* Error counters saturate; any write clears them */
#define CSD_CNT_SHIFT           0u
#define CSD_CNT_MASK            0x0000FFFFu

/* Per-frame statistics, read-only */
#define CSD_STAT_SHIFT          0u
#define CSD_STAT_MASK           0x000FFFFFu

/* Reset values */
#define CSD_CTRL_RESET          0x00000000u
#define CSD_STATUS_RESET        0x00000000u
#define CSD_FRAME_W_RESET       CSD_W_MAX
#define CSD_FRAME_H_RESET       CSD_H_MAX
#define CSD_OFFSET_RESET        0x00000000u
#define CSD_EYE_X_RESET         0x00000000u
#define CSD_EYE_DIST_RESET      64u
#define CSD_DMAX_RESET          CSD_D_MAX
#define CSD_ALPHA_RESET         0x00000810u
#define CSD_TEX_THRESH_RESET    32u
#define CSD_MARGIN_RESET        0x002D0080u
#define CSD_MASK_MIN_RESET      0x00000001u
#define CSD_MASK_MAX_RESET      0x00000000u
#define CSD_OUT_DELAY_RESET     151104u
#define CSD_BASE_RESET          0x00000000u
#define CSD_LINE_PERIOD_RESET   0x00000000u
#define CSD_OUT_DELAY_MAX_RESET 0x00000000u
#define CSD_FRAME_COUNT_RESET   0x00000000u
#define CSD_IRQ_STATUS_RESET    0x00000000u
#define CSD_IRQ_ENABLE_RESET    0x00000000u
#define CSD_CNT_RESET           0x00000000u
#define CSD_STAT_RESET          0x00000000u

#endif /* CSD_REGS_H */
