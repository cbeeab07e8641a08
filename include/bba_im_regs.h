/* ============================================================================
 * bba_im_regs.h : front end registers and fields
 * ============================================================================ */

#ifndef BBA_IM_REGS_H
#define BBA_IM_REGS_H

/* ============================================================================
 * Register offsets
 * ============================================================================ */
#define BBA_IM_ID                       0x000u
#define BBA_IM_STATUS                   0x004u
#define BBA_IM_IRQ_STATUS               0x008u
#define BBA_IM_IRQ_ENABLE               0x00Cu
#define BBA_IM_COMMIT                   0x010u
#define BBA_IM_SAMPLE_COUNT             0x014u
#define BBA_IM_MISSED_COUNT             0x018u

#define BBA_IM_BLANK_CTRL               0x040u
#define BBA_IM_BLANK_THRESHOLD          0x044u
#define BBA_IM_BLANK_ABSOLUTE           0x048u
#define BBA_IM_BLANK_POST               0x04Cu
#define BBA_IM_AGC_CTRL                 0x050u
#define BBA_IM_AGC_TARGET               0x054u
#define BBA_IM_GAIN                     0x058u
#define BBA_IM_GAIN_MIN                 0x05Cu
#define BBA_IM_GAIN_MAX                 0x060u
#define BBA_IM_MON_CTRL                 0x064u
#define BBA_IM_RESTART                  0x068u

#define BBA_IM_STAGE_COUNT              4u
#define BBA_IM_NOTCH_BASE               0x080u
#define BBA_IM_NOTCH_STRIDE             0x010u
#define BBA_IM_NOTCH_CTRL(k)            (BBA_IM_NOTCH_BASE + BBA_IM_NOTCH_STRIDE * (k) + 0x0u)
#define BBA_IM_NOTCH_RATIO(k)           (BBA_IM_NOTCH_BASE + BBA_IM_NOTCH_STRIDE * (k) + 0x4u)
#define BBA_IM_NOTCH_ZERO(k)            (BBA_IM_NOTCH_BASE + BBA_IM_NOTCH_STRIDE * (k) + 0x8u)

#define BBA_IM_MON_INDEX                0x100u
#define BBA_IM_MON_IN_POWER_LO          0x104u
#define BBA_IM_MON_IN_POWER_HI          0x108u
#define BBA_IM_MON_RQ_POWER_LO          0x10Cu
#define BBA_IM_MON_RQ_POWER_HI          0x110u
#define BBA_IM_MON_OUT_POWER            0x114u
#define BBA_IM_MON_BLANKED              0x118u
#define BBA_IM_MON_PULSES               0x11Cu
#define BBA_IM_MON_SUSPENSIONS          0x120u
#define BBA_IM_MON_IN_CLIPS             0x124u
#define BBA_IM_MON_OUT_CLIPS            0x128u
#define BBA_IM_MON_LOST                 0x12Cu
#define BBA_IM_MON_FLOOR                0x130u
#define BBA_IM_MON_GAIN                 0x134u

#define BBA_IM_MON_STAGE_BASE           0x140u
#define BBA_IM_MON_STAGE_STRIDE         0x020u
#define BBA_IM_MON_ZERO_I(k)            (BBA_IM_MON_STAGE_BASE + BBA_IM_MON_STAGE_STRIDE * (k) + 0x00u)
#define BBA_IM_MON_ZERO_Q(k)            (BBA_IM_MON_STAGE_BASE + BBA_IM_MON_STAGE_STRIDE * (k) + 0x04u)
#define BBA_IM_MON_STAGE(k)             (BBA_IM_MON_STAGE_BASE + BBA_IM_MON_STAGE_STRIDE * (k) + 0x08u)
#define BBA_IM_MON_AVG_X(k)             (BBA_IM_MON_STAGE_BASE + BBA_IM_MON_STAGE_STRIDE * (k) + 0x0Cu)
#define BBA_IM_MON_AVG_Y(k)             (BBA_IM_MON_STAGE_BASE + BBA_IM_MON_STAGE_STRIDE * (k) + 0x10u)

/* ============================================================================
 * Identification
 * ============================================================================ */
#define BBA_IM_ID_BLOCK                 0xBBA2u
#define BBA_IM_ID_VERSION               0x10u

/* ============================================================================
 * STATUS
 * ============================================================================ */
#define BBA_IM_STATUS_BANK              (1u << 0)
#define BBA_IM_STATUS_LOCKOUT           (1u << 1)
#define BBA_IM_STATUS_SUSPENDED         (1u << 2)
#define BBA_IM_STATUS_AGC_LIMIT         (1u << 3)
#define BBA_IM_STATUS_ENGAGED_SHIFT     4u
#define BBA_IM_STATUS_ENGAGED_MASK      (0xFu << 4)

/* ============================================================================
 * IRQ_STATUS and IRQ_ENABLE
 * ============================================================================ */
#define BBA_IM_IRQ_WINDOW               (1u << 0)
#define BBA_IM_IRQ_MISSED               (1u << 1)
#define BBA_IM_IRQ_LOST                 (1u << 2)
#define BBA_IM_IRQ_SUSPENSION           (1u << 3)
#define BBA_IM_IRQ_CHANGE(k)            (1u << (4u + (k)))
#define BBA_IM_IRQ_AGC_LIMIT            (1u << 8)
#define BBA_IM_IRQ_ALL                  0x1FFu

/* ============================================================================
 * COMMIT and RESTART
 * ============================================================================ */
#define BBA_IM_COMMIT_GO                (1u << 0)
#define BBA_IM_RESTART_STAGE(k)         (1u << (k))
#define BBA_IM_RESTART_AGC              (1u << 4)
#define BBA_IM_LOCKOUT_CYCLES           576u
#define BBA_IM_LATENCY_CYCLES           416u

/* ============================================================================
 * BLANK_CTRL, BLANK_THRESHOLD, BLANK_ABSOLUTE, BLANK_POST
 * ============================================================================ */
#define BBA_IM_BLANK_ENABLE             (1u << 0)
#define BBA_IM_BLANK_ABSOLUTE_MODE      (1u << 1)
#define BBA_IM_BLANK_FLOOR_SHIFT(f)     (((f) & 0x1Fu) << 8)
#define BBA_IM_BLANK_RUN_LIMIT(l)       (((l) & 0x1Fu) << 16)
#define BBA_IM_BLANK_PRE(p)             (((p) & 0xFu) << 24)
#define BBA_IM_BLANK_FACTOR_MASK        0xFFFFu
#define BBA_IM_BLANK_LEVEL_MASK         0xFFFFFFu
#define BBA_IM_BLANK_POST_MASK          0x3FFu

/* ============================================================================
 * AGC_CTRL, AGC_TARGET, GAIN, GAIN_MIN, GAIN_MAX, MON_GAIN
 * ============================================================================ */
#define BBA_IM_AGC_AUTO                 (1u << 0)
#define BBA_IM_AGC_WINDOW(w)            (((w) & 0x1Fu) << 8)
#define BBA_IM_AGC_STEP(k)              (((k) & 0xFu) << 16)
#define BBA_IM_AGC_LEVEL(l)             (((l) & 0x7u) << 24)
#define BBA_IM_AGC_TARGET_MASK          0xFFFFu
#define BBA_IM_GAIN_VALUE(m, s)         (((m) & 0xFFFFu) | (((s) & 0x1Fu) << 16))
#define BBA_IM_GAIN_MANTISSA(v)         ((v) & 0xFFFFu)
#define BBA_IM_GAIN_SHIFT(v)            (((v) >> 16) & 0x1Fu)

/* ============================================================================
 * MON_CTRL
 * ============================================================================ */
#define BBA_IM_MON_WINDOW(w)            ((w) & 0x1Fu)

/* ============================================================================
 * NOTCH_CTRL, NOTCH_RATIO, NOTCH_ZERO, MON_STAGE
 * ============================================================================ */
#define BBA_IM_MODE_OFF                 0u
#define BBA_IM_MODE_ON                  1u
#define BBA_IM_MODE_AUTO                2u
#define BBA_IM_NOTCH_MODE(m)            ((m) & 0x3u)
#define BBA_IM_NOTCH_WIDTH(b)           (((b) & 0xFu) << 4)
#define BBA_IM_NOTCH_STEP(m)            (((m) & 0xFu) << 8)
#define BBA_IM_NOTCH_AVERAGE(t)         (((t) & 0x1Fu) << 16)
#define BBA_IM_NOTCH_RATIOS(e, r)       (((e) & 0xFFFFu) | (((r) & 0xFFFFu) << 16))
#define BBA_IM_NOTCH_ZERO_VALUE(re, im) (((re) & 0xFFFFu) | (((im) & 0xFFFFu) << 16))
#define BBA_IM_MON_STAGE_MODE(v)        ((v) & 0x3u)
#define BBA_IM_MON_STAGE_ENGAGED        (1u << 4)

#endif /* BBA_IM_REGS_H */
