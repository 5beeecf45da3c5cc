/* =============================================================================
 * mk_tiadc_regs.h : Merak-TIADC register offsets, fields and reset values
 * ============================================================================= */

#ifndef MK_TIADC_REGS_H
#define MK_TIADC_REGS_H

#include <stdint.h>

/* -----------------------------------------------------------------------------
 * Register offsets (bytes from the block base)
 * ----------------------------------------------------------------------------- */
#define MK_TIADC_ID                        0x000u
#define MK_TIADC_CTRL                      0x004u
#define MK_TIADC_MSIGMA                    0x008u
#define MK_TIADC_LEAD                      0x00Cu
#define MK_TIADC_LANE_DELAY                0x010u
#define MK_TIADC_MU                        0x014u
#define MK_TIADC_ZETA                      0x018u
#define MK_TIADC_REF_FREQ                  0x01Cu
#define MK_TIADC_REF_AMP                   0x020u
#define MK_TIADC_TRIM_PHASE                0x024u
#define MK_TIADC_TRIM_AMP                  0x028u
#define MK_TIADC_COMMIT_INTERVAL           0x02Cu
#define MK_TIADC_CMD                       0x030u
#define MK_TIADC_STATUS                    0x034u
#define MK_TIADC_FIFO_LEVEL                0x038u
#define MK_TIADC_LATENCY                   0x03Cu
#define MK_TIADC_IRQ_STATUS                0x040u
#define MK_TIADC_IRQ_ENABLE                0x044u
#define MK_TIADC_OVR_STATUS                0x048u
#define MK_TIADC_GUARD_CTRL                0x04Cu
#define MK_TIADC_OUTLIER_MULT              0x050u
#define MK_TIADC_OUTLIER_FLOOR             0x054u
#define MK_TIADC_OUTLIER_CEIL              0x058u
#define MK_TIADC_ACQ_EXIT                  0x05Cu
#define MK_TIADC_OOB_THRESH                0x060u
#define MK_TIADC_WDOG_MULT                 0x064u
#define MK_TIADC_WDOG_WINDOW               0x068u
#define MK_TIADC_REJECT_RESTART            0x06Cu
#define MK_TIADC_RESIDUAL                  0x074u
#define MK_TIADC_RESIDUAL_FLOOR            0x078u
#define MK_TIADC_OOB_POWER                 0x07Cu
#define MK_TIADC_CNT_REJ_OVR               0x080u
#define MK_TIADC_CNT_REJ_INVALID           0x084u
#define MK_TIADC_CNT_REJ_OUTLIER           0x088u
#define MK_TIADC_CNT_BUSY_SKIP             0x08Cu
#define MK_TIADC_CNT_CLAMP                 0x090u
#define MK_TIADC_CNT_FREEZE                0x094u
#define MK_TIADC_CNT_OVERFLOW              0x098u
#define MK_TIADC_CNT_OOB                   0x09Cu
#define MK_TIADC_CNT_UPDATE                0x0A0u
#define MK_TIADC_CNT_COMMIT                0x0A4u

/* Per sub-ADC regions, k = 0..15 */
#define MK_TIADC_SUBADCS                   16u
#define MK_TIADC_STAGE(k)                  (0x100u + 16u * (uint32_t)(k))
#define MK_TIADC_LIVE(k)                   (0x200u + 16u * (uint32_t)(k))
#define MK_TIADC_BANK_A(k)                 (0x300u + 16u * (uint32_t)(k))
#define MK_TIADC_BANK_B(k)                 (0x400u + 16u * (uint32_t)(k))
#define MK_TIADC_DERIVED(k)                (0x500u + 16u * (uint32_t)(k))

/* Word offsets inside an entry */
#define MK_TIADC_ENTRY_ALPHA               0x0u  /* STAGE, LIVE, BANK_A, BANK_B */
#define MK_TIADC_ENTRY_BETA                0x4u
#define MK_TIADC_ENTRY_PHI                 0x8u
#define MK_TIADC_ENTRY_G                   0xCu  /* BANK_A, BANK_B */
#define MK_TIADC_ENTRY_O                   0x0u  /* DERIVED */
#define MK_TIADC_ENTRY_HINV                0x4u
#define MK_TIADC_ENTRY_HP1                 0x8u
#define MK_TIADC_ENTRY_HP23                0xCu

/* -----------------------------------------------------------------------------
 * Reset values
 * ----------------------------------------------------------------------------- */
#define MK_TIADC_ID_VALUE                  0x4D4B5401u
#define MK_TIADC_CTRL_RESET                0x00000168u
#define MK_TIADC_MSIGMA_RESET              0x00000007u
#define MK_TIADC_LEAD_RESET                0x00000000u
#define MK_TIADC_LANE_DELAY_RESET          0x00000000u
#define MK_TIADC_MU_RESET                  0x00010000u
#define MK_TIADC_ZETA_RESET                0x00000432u
#define MK_TIADC_REF_FREQ_RESET            0x09800000u
#define MK_TIADC_REF_AMP_RESET             0x00000400u
#define MK_TIADC_TRIM_PHASE_RESET          0x00000000u
#define MK_TIADC_TRIM_AMP_RESET            0x00008000u
#define MK_TIADC_COMMIT_INTERVAL_RESET     0x00000400u
#define MK_TIADC_LATENCY_VALUE             0x0000006Bu
#define MK_TIADC_IRQ_ENABLE_RESET          0x00000000u
#define MK_TIADC_GUARD_CTRL_RESET          0x00000002u
#define MK_TIADC_STATUS_RESET              0x0000000Cu
#define MK_TIADC_RESIDUAL_RESET            0x00800000u

/* -----------------------------------------------------------------------------
 * CTRL
 * ----------------------------------------------------------------------------- */
#define MK_TIADC_CTRL_MODE_SHIFT           0u
#define MK_TIADC_CTRL_MODE_MASK            0x00000003u
#define MK_TIADC_CTRL_MODEL_SHIFT          2u
#define MK_TIADC_CTRL_MODEL_MASK           0x00000004u
#define MK_TIADC_CTRL_FORM_SHIFT           3u
#define MK_TIADC_CTRL_FORM_MASK            0x00000008u
#define MK_TIADC_CTRL_ITER_SHIFT           4u
#define MK_TIADC_CTRL_ITER_MASK            0x00000070u
#define MK_TIADC_CTRL_EST_LMS_SHIFT        7u
#define MK_TIADC_CTRL_EST_LMS_MASK         0x00000080u
#define MK_TIADC_CTRL_CM_REMOVE_SHIFT      8u
#define MK_TIADC_CTRL_CM_REMOVE_MASK       0x00000100u

#define MK_TIADC_MODE_AUTO                 0u
#define MK_TIADC_MODE_FREEZE               1u
#define MK_TIADC_MODE_MANUAL               2u
#define MK_TIADC_MODE_OFF                  3u
#define MK_TIADC_MODEL_TIMING              0u
#define MK_TIADC_MODEL_BANDWIDTH           1u
#define MK_TIADC_FORM_GSI                  0u
#define MK_TIADC_FORM_AGSI                 1u

/* -----------------------------------------------------------------------------
 * Other fields
 * ----------------------------------------------------------------------------- */
#define MK_TIADC_MSIGMA_MASK               0x0000003Fu  /* odd, 7 to 63 */
#define MK_TIADC_MSIGMA_MIN                7u
#define MK_TIADC_MSIGMA_MAX                63u
#define MK_TIADC_LEAD_MASK                 0x0000003Fu
#define MK_TIADC_LANE_DELAY_SHIFT(k)       (2u * (uint32_t)(k))
#define MK_TIADC_LANE_DELAY_MASK(k)        (0x3u << MK_TIADC_LANE_DELAY_SHIFT(k))
#define MK_TIADC_MU_MASK                   0x0003FFFFu  /* unsigned Q2.16 */
#define MK_TIADC_MU_MAX                    0x0001FFFFu  /* below 2.0 */
#define MK_TIADC_ZETA_MASK                 0x00FFFFFFu  /* LSB 2^-30 */
#define MK_TIADC_REF_AMP_MASK              0x00000FFFu
#define MK_TIADC_TRIM_AMP_MASK             0x0003FFFFu  /* unsigned Q2.16 */
#define MK_TIADC_TRIM_AMP_MAX              0x000145A2u  /* 1.2720 of full scale */
#define MK_TIADC_COMMIT_INTERVAL_MASK      0x000FFFFFu
#define MK_TIADC_COMMIT_INTERVAL_MIN       128u
#define MK_TIADC_GUARD_CTRL_OVR_HOLD_MASK  0x0000000Fu
#define MK_TIADC_OUTLIER_MULT_MASK         0x000000FFu  /* unsigned Q4.4 */
#define MK_TIADC_OUTLIER_FLOOR_MASK        0x00FFFFFFu  /* LSB 2^-22 */
#define MK_TIADC_OUTLIER_CEIL_MASK         0x00FFFFFFu  /* LSB 2^-22 */
#define MK_TIADC_ACQ_EXIT_MASK             0x00FFFFFFu  /* LSB 2^-22 */
#define MK_TIADC_WDOG_MULT_MASK            0x000000FFu  /* unsigned Q4.4 */
#define MK_TIADC_WDOG_WINDOW_MASK          0x00FFFFFFu  /* clocks */
#define MK_TIADC_REJECT_RESTART_MASK       0x000000FFu
#define MK_TIADC_RESIDUAL_MASK             0x00FFFFFFu  /* LSB 2^-22 */
#define MK_TIADC_FIFO_LEVEL_MASK           0x0000007Fu
#define MK_TIADC_OVR_STATUS_MASK           0x0000FFFFu

/* CMD, write 1 to act */
#define MK_TIADC_CMD_COMMIT                0x00000001u
#define MK_TIADC_CMD_DISCARD               0x00000002u
#define MK_TIADC_CMD_CNT_CLEAR             0x00000004u
#define MK_TIADC_CMD_OVR_CLEAR             0x00000008u

/* STATUS */
#define MK_TIADC_STATUS_ACTIVE_BANK        0x00000001u
#define MK_TIADC_STATUS_COMMIT_PENDING     0x00000002u
#define MK_TIADC_STATUS_EST_BUSY           0x00000004u
#define MK_TIADC_STATUS_ACQUISITION        0x00000008u
#define MK_TIADC_STATUS_LEAD_DRAINING      0x00000010u
#define MK_TIADC_STATUS_BANK_MODEL         0x00000020u
#define MK_TIADC_STATUS_LAST_GOOD          0x00000040u
#define MK_TIADC_STATUS_BACKOFF_SHIFT      7u
#define MK_TIADC_STATUS_BACKOFF_MASK       0x00000380u
#define MK_TIADC_STATUS_OOB                0x00000400u
#define MK_TIADC_STATUS_REF_ERROR          0x00000800u

/* IRQ_STATUS (W1C) and IRQ_ENABLE */
#define MK_TIADC_IRQ_OVERFLOW              0x00000001u
#define MK_TIADC_IRQ_REJECT                0x00000002u
#define MK_TIADC_IRQ_CLAMP                 0x00000004u
#define MK_TIADC_IRQ_COMMIT                0x00000008u
#define MK_TIADC_IRQ_OOB                   0x00000010u
#define MK_TIADC_IRQ_ROLLBACK              0x00000020u
#define MK_TIADC_IRQ_BUSY_SKIP             0x00000040u
#define MK_TIADC_IRQ_ACQUIRE               0x00000080u
#define MK_TIADC_IRQ_REF_ERROR             0x00000100u
#define MK_TIADC_IRQ_ALL                   0x000001FFu

/* -----------------------------------------------------------------------------
 * Parameter formats
 * ----------------------------------------------------------------------------- */
/* alpha, beta, phi: 24-bit Q2.22, read sign-extended */
#define MK_TIADC_PAR_MASK                  0x00FFFFFFu
#define MK_TIADC_PAR_FRAC                  22u
/* g and hinv: Q2.18, o: LSB 2^-29, hp1..hp3: LSB 2^-22 */
#define MK_TIADC_G_FRAC                    18u
#define MK_TIADC_O_FRAC                    29u
#define MK_TIADC_HINV_FRAC                 18u
#define MK_TIADC_HP_FRAC                   22u
/* DERIVED +C packs hp2 and hp3, with the sign of hp3 in bit 31 */
#define MK_TIADC_HP2_SHIFT                 0u
#define MK_TIADC_HP2_MASK                  0x0001FFFFu
#define MK_TIADC_HP3_SHIFT                 17u
#define MK_TIADC_HP3_MASK                  0x7FFE0000u

#endif /* MK_TIADC_REGS_H */
