/* ============================================================================
 * bba_trk_regs.h : tracking bank registers, fields and record layout
 * ============================================================================ */

#ifndef BBA_TRK_REGS_H
#define BBA_TRK_REGS_H

/* ============================================================================
 * Register offsets
 * ============================================================================ */
#define BBA_TRK_ID                      0x0000u
#define BBA_TRK_STATUS                  0x0004u
#define BBA_TRK_IRQ_ENABLE              0x0008u
#define BBA_TRK_SAMPLE_COUNT            0x000Cu
#define BBA_TRK_IF_WORD                 0x0010u
#define BBA_TRK_RECORD_STATUS           0x0014u
#define BBA_TRK_WATERMARK               0x0018u
#define BBA_TRK_CHANGE                  0x001Cu
#define BBA_TRK_ACTIVE                  0x0020u
#define BBA_TRK_AID_CARRIER             0x0030u
#define BBA_TRK_AID_RATE                0x0034u
#define BBA_TRK_AID_CODE                0x0038u
#define BBA_TRK_AID_TIME                0x003Cu

#define BBA_TRK_COEFF_COUNT             7u
#define BBA_TRK_PROFILE_COUNT           4u
#define BBA_TRK_PROFILE_STAGE(i)        (0x0040u + 4u * (i))
#define BBA_TRK_PROFILE_COMMIT          0x005Cu
#define BBA_TRK_PROFILE_BASE            0x0080u
#define BBA_TRK_PROFILE_STRIDE          0x0020u
#define BBA_TRK_PROFILE(p, i)           (BBA_TRK_PROFILE_BASE + BBA_TRK_PROFILE_STRIDE * (p) + 4u * (i))

#define BBA_TRK_SLOT_COUNT              32u
#define BBA_TRK_SLOT_BASE               0x0100u
#define BBA_TRK_SLOT_STRIDE             0x0008u
#define BBA_TRK_SLOT_CFG(s)             (BBA_TRK_SLOT_BASE + BBA_TRK_SLOT_STRIDE * (s) + 0x0u)
#define BBA_TRK_SLOT_SEC_CODE(s)        (BBA_TRK_SLOT_BASE + BBA_TRK_SLOT_STRIDE * (s) + 0x4u)

#define BBA_TRK_CHANNEL_MAX             24u
#define BBA_TRK_CH_BASE                 0x0800u
#define BBA_TRK_CH_STRIDE               0x0040u
#define BBA_TRK_CH(c, r)                (BBA_TRK_CH_BASE + BBA_TRK_CH_STRIDE * (c) + (r))
#define BBA_TRK_CH_COMMAND(c)           BBA_TRK_CH((c), 0x00u)
#define BBA_TRK_CH_STATUS(c)            BBA_TRK_CH((c), 0x04u)
#define BBA_TRK_CH_SETUP(c)             BBA_TRK_CH((c), 0x08u)
#define BBA_TRK_CH_CODE_START(c)        BBA_TRK_CH((c), 0x0Cu)
#define BBA_TRK_CH_CODE_FRAC(c)         BBA_TRK_CH((c), 0x10u)
#define BBA_TRK_CH_CODE_WORD(c)         BBA_TRK_CH((c), 0x14u)
#define BBA_TRK_CH_RATIO(c)             BBA_TRK_CH((c), 0x18u)
#define BBA_TRK_CH_SPACING(c)           BBA_TRK_CH((c), 0x1Cu)
#define BBA_TRK_CH_EPOCH(c)             BBA_TRK_CH((c), 0x20u)
#define BBA_TRK_CH_CARRIER(c)           BBA_TRK_CH((c), 0x24u)
#define BBA_TRK_CH_RATE(c)              BBA_TRK_CH((c), 0x28u)
#define BBA_TRK_CH_START_TIME(c)        BBA_TRK_CH((c), 0x2Cu)
#define BBA_TRK_CH_LOOP(c)              BBA_TRK_CH((c), 0x30u)
#define BBA_TRK_CH_LOCK(c)              BBA_TRK_CH((c), 0x34u)
#define BBA_TRK_CH_FREQ_LEVEL(c)        BBA_TRK_CH((c), 0x38u)
#define BBA_TRK_CH_SIGNAL_LEVEL(c)      BBA_TRK_CH((c), 0x3Cu)

#define BBA_TRK_CODE_BASE               0x2000u
#define BBA_TRK_CODE_SLOT_STRIDE        0x0100u
#define BBA_TRK_CODE_WORDS              64u
#define BBA_TRK_CODE(s, w)              (BBA_TRK_CODE_BASE + BBA_TRK_CODE_SLOT_STRIDE * (s) + 4u * (w))

/* ============================================================================
 * Register fields
 * ============================================================================ */
#define BBA_TRK_ID_BLOCK_SHIFT                  16u
#define BBA_TRK_ID_BLOCK_MASK                   0xFFFF0000u
#define BBA_TRK_ID_BLOCK_VALUE                  0xBBA1u
#define BBA_TRK_ID_VERSION_SHIFT                8u
#define BBA_TRK_ID_VERSION_MASK                 0x0000FF00u
#define BBA_TRK_ID_VERSION_VALUE                0x10u
#define BBA_TRK_ID_VERSION_MAJOR(v)             (((v) >> 4) & 0xFu)
#define BBA_TRK_ID_VERSION_MINOR(v)             ((v) & 0xFu)
#define BBA_TRK_ID_CHANNELS_SHIFT               0u
#define BBA_TRK_ID_CHANNELS_MASK                0x0000001Fu

/* STATUS is write-one-to-clear and IRQ_ENABLE uses the same bits */
#define BBA_TRK_STATUS_INTERNAL_ERROR           (1u << 4)
#define BBA_TRK_STATUS_SAMPLE_LOST              (1u << 3)
#define BBA_TRK_STATUS_RECORD_DROPPED           (1u << 2)
#define BBA_TRK_STATUS_CHANNEL_CHANGE           (1u << 1)
#define BBA_TRK_STATUS_WATERMARK                (1u << 0)
#define BBA_TRK_STATUS_MASK                     0x0000001Fu

#define BBA_TRK_RECORD_STATUS_BEATS_SHIFT       0u
#define BBA_TRK_RECORD_STATUS_BEATS_MASK        0x000001FFu
#define BBA_TRK_WATERMARK_BEATS_SHIFT           0u
#define BBA_TRK_WATERMARK_BEATS_MASK            0x000001FFu

/* CHANGE and ACTIVE hold bit c for channel c */
#define BBA_TRK_CHANNEL_BIT(c)                  (1u << (c))
#define BBA_TRK_CHANNEL_MASK                    0x00FFFFFFu

#define BBA_TRK_AID_RATE_RATE_SHIFT             0u
#define BBA_TRK_AID_RATE_RATE_MASK              0x00FFFFFFu

#define BBA_TRK_COEFF_SHIFT_SHIFT               16u
#define BBA_TRK_COEFF_SHIFT_MASK                0x003F0000u
#define BBA_TRK_COEFF_SHIFT_MIN                 0u
#define BBA_TRK_COEFF_SHIFT_MAX                 63u
#define BBA_TRK_COEFF_MANTISSA_SHIFT            0u
#define BBA_TRK_COEFF_MANTISSA_MASK             0x0000FFFFu
#define BBA_TRK_PROFILE_COMMIT_PROFILE_SHIFT    0u
#define BBA_TRK_PROFILE_COMMIT_PROFILE_MASK     0x00000003u

/* Coefficient index within a profile */
#define BBA_TRK_COEFF_K1P                       0u
#define BBA_TRK_COEFF_K2P                       1u
#define BBA_TRK_COEFF_K3P                       2u
#define BBA_TRK_COEFF_K1F                       3u
#define BBA_TRK_COEFF_K2F                       4u
#define BBA_TRK_COEFF_K1D                       5u
#define BBA_TRK_COEFF_K2D                       6u

#define BBA_TRK_SLOT_CFG_SEC_LENGTH_SHIFT       16u
#define BBA_TRK_SLOT_CFG_SEC_LENGTH_MASK        0x003F0000u
#define BBA_TRK_SLOT_CFG_LENGTH_SHIFT           0u
#define BBA_TRK_SLOT_CFG_LENGTH_MASK            0x000007FFu

#define BBA_TRK_CH_COMMAND_AID                  (1u << 3)
#define BBA_TRK_CH_COMMAND_STOP                 (1u << 2)
#define BBA_TRK_CH_COMMAND_TIMED                (1u << 1)
#define BBA_TRK_CH_COMMAND_START                (1u << 0)

#define BBA_TRK_CH_STATUS_GENERATION_SHIFT      8u
#define BBA_TRK_CH_STATUS_GENERATION_MASK       0x0000FF00u
#define BBA_TRK_CH_STATUS_SIGNAL_LOST           (1u << 5)
#define BBA_TRK_CH_STATUS_FREQ_LOCK             (1u << 4)
#define BBA_TRK_CH_STATUS_PHASE_LOCK            (1u << 3)
#define BBA_TRK_CH_STATUS_STAGE                 (1u << 2)
#define BBA_TRK_CH_STATUS_STATE_SHIFT           0u
#define BBA_TRK_CH_STATUS_STATE_MASK            0x00000003u

#define BBA_TRK_CH_SETUP_PILOT                  (1u << 24)
#define BBA_TRK_CH_SETUP_SLOT_SHIFT             16u
#define BBA_TRK_CH_SETUP_SLOT_MASK              0x001F0000u
#define BBA_TRK_CH_SETUP_TAG_SHIFT              0u
#define BBA_TRK_CH_SETUP_TAG_MASK               0x0000FFFFu

#define BBA_TRK_CH_CODE_START_SEC_INDEX_SHIFT   16u
#define BBA_TRK_CH_CODE_START_SEC_INDEX_MASK    0x001F0000u
#define BBA_TRK_CH_CODE_START_CHIP_SHIFT        0u
#define BBA_TRK_CH_CODE_START_CHIP_MASK         0x000007FFu

#define BBA_TRK_CH_RATIO_RATIO_MASK             0x00FFFFFFu
#define BBA_TRK_CH_RATIO_FRACTION_BITS          24u
#define BBA_TRK_CH_SPACING_MAX                  0x80000000u
#define BBA_TRK_CH_RATE_RATE_MASK               0x00FFFFFFu

#define BBA_TRK_CH_LOOP_FILTER_SHIFT_SHIFT      24u
#define BBA_TRK_CH_LOOP_FILTER_SHIFT_MASK       0x0F000000u
#define BBA_TRK_CH_LOOP_CODE_OPEN               (1u << 19)
#define BBA_TRK_CH_LOOP_CARRIER_OPEN            (1u << 18)
#define BBA_TRK_CH_LOOP_FORCE_STAGE             (1u << 17)
#define BBA_TRK_CH_LOOP_AUTO                    (1u << 16)
#define BBA_TRK_CH_LOOP_LOCK_PROFILE_SHIFT      12u
#define BBA_TRK_CH_LOOP_LOCK_PROFILE_MASK       0x00003000u
#define BBA_TRK_CH_LOOP_PULL_PROFILE_SHIFT      8u
#define BBA_TRK_CH_LOOP_PULL_PROFILE_MASK       0x00000300u
#define BBA_TRK_CH_LOOP_N_SHIFT                 0u
#define BBA_TRK_CH_LOOP_N_MASK                  0x0000001Fu
#define BBA_TRK_CH_LOOP_RESET                   0x00010001u

#define BBA_TRK_CH_LOCK_DEMOTE_SHIFT            16u
#define BBA_TRK_CH_LOCK_DEMOTE_MASK             0x00FF0000u
#define BBA_TRK_CH_LOCK_PROMOTE_SHIFT           8u
#define BBA_TRK_CH_LOCK_PROMOTE_MASK            0x0000FF00u
#define BBA_TRK_CH_LOCK_PHASE_FRACTION_SHIFT    0u
#define BBA_TRK_CH_LOCK_PHASE_FRACTION_MASK     0x000000FFu

#define BBA_TRK_CH_FREQ_LEVEL_LEVEL_MASK        0x0000FFFFu

/* ============================================================================
 * Channel states
 * ============================================================================ */
#define BBA_TRK_STATE_IDLE              0u
#define BBA_TRK_STATE_PENDING           1u
#define BBA_TRK_STATE_RUNNING           2u
#define BBA_TRK_STATE_STOPPING          3u

#define BBA_TRK_STAGE_PULL_IN           0u
#define BBA_TRK_STAGE_LOCK              1u

/* ============================================================================
 * Limits
 * ============================================================================ */
#define BBA_TRK_CODE_LENGTH_MIN         127u
#define BBA_TRK_CODE_LENGTH_MAX         2046u
#define BBA_TRK_SEC_LENGTH_MIN          1u
#define BBA_TRK_SEC_LENGTH_MAX          32u
#define BBA_TRK_N_MIN                   1u
#define BBA_TRK_N_MAX                   20u
#define BBA_TRK_MIN_LEAD                8u
#define BBA_TRK_MAX_LEAD                0x7FFFFF80u
#define BBA_TRK_UPDATE_DELAY            128u
#define BBA_TRK_INPUT_FIFO_DEPTH        4u
#define BBA_TRK_RECORD_FIFO_BEATS       256u
#define BBA_TRK_CODE_WORD_MAX           0x40000000u

/* ============================================================================
 * Records
 * ============================================================================ */
#define BBA_TRK_RECORD_START_CODE       0xBBA7u
#define BBA_TRK_RECORD_BEATS_DUMP       10u
#define BBA_TRK_RECORD_BEATS_STOPPED    2u
#define BBA_TRK_RECORD_KIND_DUMP        0u
#define BBA_TRK_RECORD_KIND_STOPPED     1u

/* Beat 0 */
#define BBA_TRK_BEAT0_START_CODE_SHIFT  48u
#define BBA_TRK_BEAT0_START_CODE_MASK   0xFFFF000000000000ull
#define BBA_TRK_BEAT0_BEATS_SHIFT       44u
#define BBA_TRK_BEAT0_BEATS_MASK        0x0000F00000000000ull
#define BBA_TRK_BEAT0_KIND_SHIFT        40u
#define BBA_TRK_BEAT0_KIND_MASK         0x00000F0000000000ull
#define BBA_TRK_BEAT0_CHANNEL_SHIFT     32u
#define BBA_TRK_BEAT0_CHANNEL_MASK      0x0000001F00000000ull
#define BBA_TRK_BEAT0_SEQUENCE_SHIFT    24u
#define BBA_TRK_BEAT0_SEQUENCE_MASK     0x00000000FF000000ull
#define BBA_TRK_BEAT0_GENERATION_SHIFT  16u
#define BBA_TRK_BEAT0_GENERATION_MASK   0x0000000000FF0000ull
#define BBA_TRK_BEAT0_TAG_SHIFT         0u
#define BBA_TRK_BEAT0_TAG_MASK          0x000000000000FFFFull

/* Beat 1 of a dump record */
#define BBA_TRK_BEAT1_EPOCH_SHIFT       32u
#define BBA_TRK_BEAT1_EPOCH_MASK        0xFFFFFFFF00000000ull
#define BBA_TRK_BEAT1_DUMP_SAMPLE_SHIFT 0u
#define BBA_TRK_BEAT1_DUMP_SAMPLE_MASK  0x00000000FFFFFFFFull

/* Beat 1 of a STOPPED record */
#define BBA_TRK_STOP_DROPS_SHIFT        32u
#define BBA_TRK_STOP_DROPS_MASK         0x000000FF00000000ull
#define BBA_TRK_STOP_SAMPLE_SHIFT       0u
#define BBA_TRK_STOP_SAMPLE_MASK        0x00000000FFFFFFFFull

/* Beats 2 (early), 3 (prompt) and 4 (late): I low, Q high */
#define BBA_TRK_BEAT_SUM_Q_SHIFT        32u
#define BBA_TRK_BEAT_SUM_Q_MASK         0xFFFFFFFF00000000ull
#define BBA_TRK_BEAT_SUM_I_SHIFT        0u
#define BBA_TRK_BEAT_SUM_I_MASK         0x00000000FFFFFFFFull

/* Beat 5 */
#define BBA_TRK_BEAT5_N_SHIFT           59u
#define BBA_TRK_BEAT5_N_MASK            0xF800000000000000ull
#define BBA_TRK_BEAT5_CODE_OPEN         (1ull << 58)
#define BBA_TRK_BEAT5_CARRIER_OPEN      (1ull << 57)
#define BBA_TRK_BEAT5_FLL_VALID         (1ull << 56)
#define BBA_TRK_BEAT5_SIGNAL_LOST       (1ull << 55)
#define BBA_TRK_BEAT5_FREQ_LOCK         (1ull << 54)
#define BBA_TRK_BEAT5_PHASE_LOCK        (1ull << 53)
#define BBA_TRK_BEAT5_STAGE             (1ull << 52)
#define BBA_TRK_BEAT5_SAMPLE_LOST       (1ull << 51)
#define BBA_TRK_BEAT5_SAT_L             (1ull << 50)
#define BBA_TRK_BEAT5_SAT_P             (1ull << 49)
#define BBA_TRK_BEAT5_SAT_E             (1ull << 48)
#define BBA_TRK_BEAT5_DLL_SHIFT         32u
#define BBA_TRK_BEAT5_DLL_MASK          0x0000FFFF00000000ull
#define BBA_TRK_BEAT5_FLL_SHIFT         16u
#define BBA_TRK_BEAT5_FLL_MASK          0x00000000FFFF0000ull
#define BBA_TRK_BEAT5_PLL_SHIFT         0u
#define BBA_TRK_BEAT5_PLL_MASK          0x000000000000FFFFull

/* Beat 6 */
#define BBA_TRK_BEAT6_LOCK_POWER_SHIFT  32u
#define BBA_TRK_BEAT6_LOCK_POWER_MASK   0xFFFFFFFF00000000ull
#define BBA_TRK_BEAT6_LOCK_DIFF_SHIFT   0u
#define BBA_TRK_BEAT6_LOCK_DIFF_MASK    0x00000000FFFFFFFFull

/* Beat 7 */
#define BBA_TRK_BEAT7_CODE_LOOP_SHIFT   32u
#define BBA_TRK_BEAT7_CODE_LOOP_MASK    0xFFFFFFFF00000000ull
#define BBA_TRK_BEAT7_SEC_INDEX_SHIFT   24u
#define BBA_TRK_BEAT7_SEC_INDEX_MASK    0x000000001F000000ull
#define BBA_TRK_BEAT7_DROPS_SHIFT       16u
#define BBA_TRK_BEAT7_DROPS_MASK        0x0000000000FF0000ull
#define BBA_TRK_BEAT7_LOCK_FREQ_SHIFT   0u
#define BBA_TRK_BEAT7_LOCK_FREQ_MASK    0x000000000000FFFFull

/* Beat 8 */
#define BBA_TRK_BEAT8_CARRIER_CYCLES_SHIFT  32u
#define BBA_TRK_BEAT8_CARRIER_CYCLES_MASK   0xFFFFFFFF00000000ull
#define BBA_TRK_BEAT8_CARRIER_PHASE_SHIFT   0u
#define BBA_TRK_BEAT8_CARRIER_PHASE_MASK    0x00000000FFFFFFFFull

/* Beat 9 */
#define BBA_TRK_BEAT9_CARRIER_LOOP_SHIFT    32u
#define BBA_TRK_BEAT9_CARRIER_LOOP_MASK     0xFFFFFFFF00000000ull
#define BBA_TRK_BEAT9_CODE_FRAC_SHIFT       0u
#define BBA_TRK_BEAT9_CODE_FRAC_MASK        0x00000000FFFFFFFFull

#endif /* BBA_TRK_REGS_H */
