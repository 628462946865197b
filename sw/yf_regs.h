/* =============================================================================
 * yf_regs.h : Yamba-FEC register offsets and fields
 * ============================================================================= */

#ifndef YF_REGS_H
#define YF_REGS_H

/* =============================================================================
 * Register offsets
 * ============================================================================= */
#define YF_REG_ID                       0x000u
#define YF_REG_VERSION                  0x004u
#define YF_REG_CTRL                     0x008u
#define YF_REG_STATUS                   0x00Cu
#define YF_REG_INT_STATUS               0x010u
#define YF_REG_INT_ENABLE               0x014u
#define YF_REG_ALIGN                    0x020u
#define YF_REG_PILOT_CHECK              0x024u
#define YF_REG_LOS_TIMEOUT              0x028u
#define YF_REG_EXT_SCALE                0x030u
#define YF_REG_INJECT_CTRL              0x040u
#define YF_REG_INJECT_RATE              0x044u
#define YF_REG_INJECT_SEED              0x048u
#define YF_REG_ALARM_INTERVAL           0x050u
#define YF_REG_SD_SET                   0x054u
#define YF_REG_SD_CLEAR                 0x058u
#define YF_REG_SF_SET                   0x05Cu
#define YF_REG_CNT_CTRL                 0x060u
#define YF_REG_CNT_CORRECTED_ONES_LO    0x080u
#define YF_REG_CNT_CORRECTED_ONES_HI    0x084u
#define YF_REG_CNT_CORRECTED_ZEROS_LO   0x088u
#define YF_REG_CNT_CORRECTED_ZEROS_HI   0x08Cu
#define YF_REG_CNT_UNCORRECTABLE_LO     0x090u
#define YF_REG_CNT_UNCORRECTABLE_HI     0x094u
#define YF_REG_CNT_FAILED_BEATS_LO      0x098u
#define YF_REG_CNT_FAILED_BEATS_HI      0x09Cu
#define YF_REG_CNT_RX_FRAMES_LO         0x0A0u
#define YF_REG_CNT_RX_FRAMES_HI         0x0A4u
#define YF_REG_CNT_LOCK_LOSSES_LO       0x0A8u
#define YF_REG_CNT_LOCK_LOSSES_HI       0x0ACu
#define YF_REG_CNT_FIFO_DROPS_LO        0x0B0u
#define YF_REG_CNT_FIFO_DROPS_HI        0x0B4u
#define YF_REG_CNT_TX_UNDERRUNS_LO      0x0B8u
#define YF_REG_CNT_TX_UNDERRUNS_HI      0x0BCu
#define YF_REG_GANG                     0x200u
#define YF_REG_GANG_STATUS              0x204u
#define YF_REG_GANG_LEAD                0x208u
#define YF_REG_GANG_INT_STATUS          0x210u
#define YF_REG_GANG_INT_ENABLE          0x214u

/* =============================================================================
 * Reset values
 * ============================================================================= */
#define YF_ID_RESET                     0x59464543u
#define YF_VERSION_RESET                0x00000300u
#define YF_CTRL_RESET                   0x00000000u
#define YF_STATUS_RESET                 0x00000000u
#define YF_INT_STATUS_RESET             0x00000000u
#define YF_INT_ENABLE_RESET             0x00000000u
#define YF_ALIGN_RESET                  0x000C0302u
#define YF_PILOT_CHECK_RESET            0x00800010u
#define YF_LOS_TIMEOUT_RESET            0x00000100u
#define YF_EXT_SCALE_RESET              0x000C0A08u
#define YF_INJECT_CTRL_RESET            0x00000000u
#define YF_INJECT_RATE_RESET            0x130B4240u
#define YF_INJECT_SEED_RESET            0x00000001u
#define YF_ALARM_INTERVAL_RESET         0x0008C618u
#define YF_SD_SET_RESET                 0x00001700u
#define YF_SD_CLEAR_RESET               0x0000024Du
#define YF_SF_SET_RESET                 0x000001E3u
#define YF_CNT_CTRL_RESET               0x00000000u
#define YF_CNT_CORRECTED_ONES_LO_RESET  0x00000000u
#define YF_CNT_CORRECTED_ONES_HI_RESET  0x00000000u
#define YF_CNT_CORRECTED_ZEROS_LO_RESET 0x00000000u
#define YF_CNT_CORRECTED_ZEROS_HI_RESET 0x00000000u
#define YF_CNT_UNCORRECTABLE_LO_RESET   0x00000000u
#define YF_CNT_UNCORRECTABLE_HI_RESET   0x00000000u
#define YF_CNT_FAILED_BEATS_LO_RESET    0x00000000u
#define YF_CNT_FAILED_BEATS_HI_RESET    0x00000000u
#define YF_CNT_RX_FRAMES_LO_RESET       0x00000000u
#define YF_CNT_RX_FRAMES_HI_RESET       0x00000000u
#define YF_CNT_LOCK_LOSSES_LO_RESET     0x00000000u
#define YF_CNT_LOCK_LOSSES_HI_RESET     0x00000000u
#define YF_CNT_FIFO_DROPS_LO_RESET      0x00000000u
#define YF_CNT_FIFO_DROPS_HI_RESET      0x00000000u
#define YF_CNT_TX_UNDERRUNS_LO_RESET    0x00000000u
#define YF_CNT_TX_UNDERRUNS_HI_RESET    0x00000000u
#define YF_GANG_RESET                   0x00000000u
#define YF_GANG_STATUS_RESET            0x00000000u
#define YF_GANG_LEAD_RESET              0x00000000u
#define YF_GANG_INT_STATUS_RESET        0x00000000u
#define YF_GANG_INT_ENABLE_RESET        0x00000000u

/* =============================================================================
 * CTRL
 * ============================================================================= */
#define YF_CTRL_MODE_SHIFT              0u
#define YF_CTRL_MODE_MASK               0x00000001u
#define YF_CTRL_TX_ENABLE_SHIFT         4u
#define YF_CTRL_TX_ENABLE_MASK          0x00000010u
#define YF_CTRL_RX_ENABLE_SHIFT         5u
#define YF_CTRL_RX_ENABLE_MASK          0x00000020u
#define YF_CTRL_TX_SOFT_RESET_SHIFT     8u
#define YF_CTRL_TX_SOFT_RESET_MASK      0x00000100u
#define YF_CTRL_RX_SOFT_RESET_SHIFT     9u
#define YF_CTRL_RX_SOFT_RESET_MASK      0x00000200u
#define YF_CTRL_LOOPBACK_SHIFT          12u
#define YF_CTRL_LOOPBACK_MASK           0x00001000u

/* MODE values, also used by STATUS.TX_MODE */
#define YF_MODE_BRAIDED                 0u
#define YF_MODE_STAIRCASE               1u

/* =============================================================================
 * STATUS
 * ============================================================================= */
#define YF_STATUS_TX_ACTIVE_SHIFT       0u
#define YF_STATUS_TX_ACTIVE_MASK        0x00000001u
#define YF_STATUS_TX_MODE_SHIFT         1u
#define YF_STATUS_TX_MODE_MASK          0x00000002u
#define YF_STATUS_RX_LOCKED_SHIFT       4u
#define YF_STATUS_RX_LOCKED_MASK        0x00000010u
#define YF_STATUS_SD_SHIFT              8u
#define YF_STATUS_SD_MASK               0x00000100u
#define YF_STATUS_SF_SHIFT              9u
#define YF_STATUS_SF_MASK               0x00000200u

/* =============================================================================
 * INT_STATUS and INT_ENABLE
 * ============================================================================= */
#define YF_INT_TX_UNDERRUN_SHIFT        0u
#define YF_INT_TX_UNDERRUN_MASK         0x00000001u
#define YF_INT_RX_LOCK_SHIFT            1u
#define YF_INT_RX_LOCK_MASK             0x00000002u
#define YF_INT_RX_LOCK_LOSS_SHIFT       2u
#define YF_INT_RX_LOCK_LOSS_MASK        0x00000004u
#define YF_INT_RX_LOS_SHIFT             3u
#define YF_INT_RX_LOS_MASK              0x00000008u
#define YF_INT_FIFO_DROP_SHIFT          4u
#define YF_INT_FIFO_DROP_MASK           0x00000010u
#define YF_INT_SD_SHIFT                 5u
#define YF_INT_SD_MASK                  0x00000020u
#define YF_INT_SF_SHIFT                 6u
#define YF_INT_SF_MASK                  0x00000040u

#define YF_INT_IMPLEMENTED_MASK         0x0000007Fu

/* =============================================================================
 * ALIGN
 * ============================================================================= */
#define YF_ALIGN_LOCK_COUNT_SHIFT       0u
#define YF_ALIGN_LOCK_COUNT_MASK        0x0000000Fu
#define YF_ALIGN_LOSS_COUNT_SHIFT       8u
#define YF_ALIGN_LOSS_COUNT_MASK        0x00000F00u
#define YF_ALIGN_FAW_TOLERANCE_SHIFT    16u
#define YF_ALIGN_FAW_TOLERANCE_MASK     0x007F0000u

/* =============================================================================
 * PILOT_CHECK
 * ============================================================================= */
#define YF_PILOT_CHECK_WINDOW_SHIFT     0u
#define YF_PILOT_CHECK_WINDOW_MASK      0x000000FFu
#define YF_PILOT_CHECK_THRESHOLD_SHIFT  16u
#define YF_PILOT_CHECK_THRESHOLD_MASK   0x0FFF0000u

/* =============================================================================
 * LOS_TIMEOUT
 * ============================================================================= */
#define YF_LOS_TIMEOUT_CYCLES_SHIFT     0u
#define YF_LOS_TIMEOUT_CYCLES_MASK      0x0000FFFFu

/* =============================================================================
 * EXT_SCALE
 * ============================================================================= */
#define YF_EXT_SCALE_STAGE1_SHIFT       0u
#define YF_EXT_SCALE_STAGE1_MASK        0x0000001Fu
#define YF_EXT_SCALE_STAGE2_SHIFT       8u
#define YF_EXT_SCALE_STAGE2_MASK        0x00001F00u
#define YF_EXT_SCALE_STAGE3_SHIFT       16u
#define YF_EXT_SCALE_STAGE3_MASK        0x001F0000u

/* =============================================================================
 * INJECT_CTRL, INJECT_RATE and INJECT_SEED
 * ============================================================================= */
#define YF_INJECT_CTRL_ENABLE_SHIFT     0u
#define YF_INJECT_CTRL_ENABLE_MASK      0x00000001u
#define YF_INJECT_RATE_GAP_BASE_SHIFT   0u
#define YF_INJECT_RATE_GAP_BASE_MASK    0x00FFFFFFu
#define YF_INJECT_RATE_GAP_SPREAD_SHIFT 24u
#define YF_INJECT_RATE_GAP_SPREAD_MASK  0x1F000000u
#define YF_INJECT_SEED_SEED_SHIFT       0u
#define YF_INJECT_SEED_SEED_MASK        0xFFFFFFFFu

/* effective limits, rate = 1 / (GAP_BASE + (2^GAP_SPREAD - 1) / 2) */
#define YF_INJECT_GAP_BASE_MIN          32u
#define YF_INJECT_GAP_SPREAD_MAX        23u

/* =============================================================================
 * ALARM_INTERVAL, SD_SET, SD_CLEAR and SF_SET
 * ============================================================================= */
#define YF_ALARM_INTERVAL_CYCLES_SHIFT  0u
#define YF_ALARM_INTERVAL_CYCLES_MASK   0x00FFFFFFu
#define YF_SD_SET_BITS_SHIFT            0u
#define YF_SD_SET_BITS_MASK             0xFFFFFFFFu
#define YF_SD_CLEAR_BITS_SHIFT          0u
#define YF_SD_CLEAR_BITS_MASK           0xFFFFFFFFu
#define YF_SF_SET_BEATS_SHIFT           0u
#define YF_SF_SET_BEATS_MASK            0x00FFFFFFu

/* =============================================================================
 * CNT_CTRL and counters
 * ============================================================================= */
#define YF_CNT_CTRL_SNAPSHOT_SHIFT      0u
#define YF_CNT_CTRL_SNAPSHOT_MASK       0x00000001u
#define YF_CNT_CTRL_CLEAR_SHIFT         1u
#define YF_CNT_CTRL_CLEAR_MASK          0x00000002u

/* counter n has its low word at YF_REG_CNT_BASE + 8 * n */
#define YF_REG_CNT_BASE                 0x080u
#define YF_REG_CNT_STRIDE               8u
#define YF_CNT_CORRECTED_ONES           0u
#define YF_CNT_CORRECTED_ZEROS          1u
#define YF_CNT_UNCORRECTABLE            2u
#define YF_CNT_FAILED_BEATS             3u
#define YF_CNT_RX_FRAMES                4u
#define YF_CNT_LOCK_LOSSES              5u
#define YF_CNT_FIFO_DROPS               6u
#define YF_CNT_TX_UNDERRUNS             7u
#define YF_CNT_COUNT                    8u
#define YF_REG_CNT_LO(n)                (YF_REG_CNT_BASE + YF_REG_CNT_STRIDE * (n))
#define YF_REG_CNT_HI(n)                (YF_REG_CNT_BASE + YF_REG_CNT_STRIDE * (n) + 4u)

/* high word of a counter holds bits 47:32 */
#define YF_CNT_LO_SHIFT                 0u
#define YF_CNT_LO_MASK                  0xFFFFFFFFu
#define YF_CNT_HI_SHIFT                 0u
#define YF_CNT_HI_MASK                  0x0000FFFFu
#define YF_CNT_WIDTH                    48u

/* =============================================================================
 * GANG, GANG_STATUS and GANG_LEAD
 * ============================================================================= */
#define YF_GANG_ENABLE_SHIFT            0u
#define YF_GANG_ENABLE_MASK             0x00000001u
#define YF_GANG_PRIMARY_SHIFT           1u
#define YF_GANG_PRIMARY_MASK            0x00000002u
#define YF_GANG_STATUS_PARTNER_SHIFT    0u
#define YF_GANG_STATUS_PARTNER_MASK     0x00000001u
#define YF_GANG_STATUS_FORMED_SHIFT     1u
#define YF_GANG_STATUS_FORMED_MASK      0x00000002u
#define YF_GANG_STATUS_LOCKED_SHIFT     2u
#define YF_GANG_STATUS_LOCKED_MASK      0x00000004u
#define YF_GANG_STATUS_LEAD_VALID_SHIFT 3u
#define YF_GANG_STATUS_LEAD_VALID_MASK  0x00000008u
#define YF_GANG_STATUS_TX_RUN_SHIFT     4u
#define YF_GANG_STATUS_TX_RUN_MASK      0x00000010u
#define YF_GANG_STATUS_RX_RUN_SHIFT     5u
#define YF_GANG_STATUS_RX_RUN_MASK      0x00000020u
#define YF_GANG_LEAD_LEAD_SHIFT         0u
#define YF_GANG_LEAD_LEAD_MASK          0x0000FFFFu

/* =============================================================================
 * GANG_INT_STATUS and GANG_INT_ENABLE
 * ============================================================================= */
#define YF_GANG_INT_PARTNER_SHIFT       0u
#define YF_GANG_INT_PARTNER_MASK        0x00000001u
#define YF_GANG_INT_LEAD_SHIFT          1u
#define YF_GANG_INT_LEAD_MASK           0x00000002u
#define YF_GANG_INT_FLUSH_SHIFT         2u
#define YF_GANG_INT_FLUSH_MASK          0x00000004u
#define YF_GANG_INT_LOCK_SHIFT          3u
#define YF_GANG_INT_LOCK_MASK           0x00000008u

#define YF_GANG_INT_IMPLEMENTED_MASK    0x0000000Fu

#endif /* YF_REGS_H */
