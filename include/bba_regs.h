/* ============================================================================
 * bba_regs.h : Brownbul-ACQ registers, fields and report layout
 * ============================================================================ */

#ifndef BBA_REGS_H
#define BBA_REGS_H

/* ============================================================================
 * Register offsets
 * ============================================================================ */
#define BBA_ID                      0x000u
#define BBA_STATUS                  0x004u
#define BBA_IRQ_ENABLE              0x008u
#define BBA_QUEUE_STATUS            0x00Cu
#define BBA_SAMPLE_COUNT            0x010u
#define BBA_ABORT                   0x014u
#define BBA_JOB_TAG                 0x020u
#define BBA_JOB_MODE                0x024u
#define BBA_JOB_DWELL               0x028u
#define BBA_JOB_WINDOW              0x02Cu
#define BBA_JOB_CARRIER             0x030u
#define BBA_JOB_RATE                0x034u
#define BBA_JOB_CODE_RATE           0x038u
#define BBA_JOB_THRESHOLD           0x03Cu
#define BBA_JOB_START               0x040u
#define BBA_JOB_SUBMIT              0x044u

#define BBA_SLOT_COUNT              8u
#define BBA_SLOT_BASE               0x100u
#define BBA_SLOT_STRIDE             0x010u
#define BBA_SLOT_LENGTH(s)          (BBA_SLOT_BASE + BBA_SLOT_STRIDE * (s) + 0x0u)
#define BBA_SLOT_SEC_CODE(s)        (BBA_SLOT_BASE + BBA_SLOT_STRIDE * (s) + 0x4u)
#define BBA_SLOT_SEC_CFG(s)         (BBA_SLOT_BASE + BBA_SLOT_STRIDE * (s) + 0x8u)

#define BBA_REPLICA_BASE            0x800u
#define BBA_REPLICA_SLOT_STRIDE     0x100u
#define BBA_REPLICA_WORDS           64u
#define BBA_REPLICA(s, w)           (BBA_REPLICA_BASE + BBA_REPLICA_SLOT_STRIDE * (s) + 4u * (w))

/* ============================================================================
 * Register fields
 * ============================================================================ */
#define BBA_ID_BLOCK_SHIFT                  16u
#define BBA_ID_BLOCK_MASK                   0xFFFF0000u
#define BBA_ID_BLOCK_VALUE                  0xBBA0u
#define BBA_ID_VERSION_SHIFT                8u
#define BBA_ID_VERSION_MASK                 0x0000FF00u
#define BBA_ID_VERSION_VALUE                0x10u
#define BBA_ID_VERSION_MAJOR(v)             (((v) >> 4) & 0xFu)
#define BBA_ID_VERSION_MINOR(v)             ((v) & 0xFu)
#define BBA_ID_NEIGHBORHOOD                 (1u << 2)
#define BBA_ID_DOPPLER_RATE                 (1u << 1)
#define BBA_ID_SECONDARY                    (1u << 0)

/* STATUS is write-one-to-clear and IRQ_ENABLE uses the same bits */
#define BBA_STATUS_INPUT_OVERFLOW           (1u << 3)
#define BBA_STATUS_ABORT_MISSED             (1u << 2)
#define BBA_STATUS_JOB_ERROR                (1u << 1)
#define BBA_STATUS_REPORT                   (1u << 0)
#define BBA_STATUS_MASK                     0x0000000Fu

#define BBA_QUEUE_STATUS_RECORDS_SHIFT      16u
#define BBA_QUEUE_STATUS_RECORDS_MASK       0x001F0000u
#define BBA_QUEUE_STATUS_RUNNING            (1u << 8)
#define BBA_QUEUE_STATUS_QUEUED_SHIFT       0u
#define BBA_QUEUE_STATUS_QUEUED_MASK        0x0000000Fu

#define BBA_ABORT_ALL                       (1u << 31)
#define BBA_ABORT_TAG_SHIFT                 0u
#define BBA_ABORT_TAG_MASK                  0x0000FFFFu

#define BBA_JOB_TAG_SHIFT                   0u
#define BBA_JOB_TAG_MASK                    0x0000FFFFu

#define BBA_JOB_MODE_SEC_WIPE               (1u << 9)
#define BBA_JOB_MODE_IMMEDIATE              (1u << 8)
#define BBA_JOB_MODE_SLOT_SHIFT             0u
#define BBA_JOB_MODE_SLOT_MASK              0x00000007u

#define BBA_JOB_DWELL_L32                   (1u << 24)
#define BBA_JOB_DWELL_K_SHIFT               16u
#define BBA_JOB_DWELL_K_MASK                0x007F0000u
#define BBA_JOB_DWELL_M_SHIFT               0u
#define BBA_JOB_DWELL_M_MASK                0x000001FFu

#define BBA_JOB_WINDOW_SEC_INDEX_SHIFT      23u
#define BBA_JOB_WINDOW_SEC_INDEX_MASK       0x0F800000u
#define BBA_JOB_WINDOW_SEC_POS_SHIFT        12u
#define BBA_JOB_WINDOW_SEC_POS_MASK         0x007FF000u
#define BBA_JOB_WINDOW_HALF                 (1u << 11)
#define BBA_JOB_WINDOW_CHIP_SHIFT           0u
#define BBA_JOB_WINDOW_CHIP_MASK            0x000007FFu

#define BBA_JOB_CARRIER_FREQ_MASK           0xFFFFFFFFu
#define BBA_JOB_RATE_RATE_SHIFT             0u
#define BBA_JOB_RATE_RATE_MASK              0x00FFFFFFu
#define BBA_JOB_CODE_RATE_RATE_MASK         0xFFFFFFFFu
#define BBA_JOB_THRESHOLD_MULT_SHIFT        0u
#define BBA_JOB_THRESHOLD_MULT_MASK         0x00FFFFFFu
#define BBA_JOB_THRESHOLD_FRACTION_BITS     16u
#define BBA_JOB_START_TIME_MASK             0xFFFFFFFFu

#define BBA_SLOT_LENGTH_LENGTH_SHIFT        0u
#define BBA_SLOT_LENGTH_LENGTH_MASK         0x000007FFu
#define BBA_SLOT_SEC_CODE_CODE_MASK         0xFFFFFFFFu
#define BBA_SLOT_SEC_CFG_CHIP_LENGTH_SHIFT  16u
#define BBA_SLOT_SEC_CFG_CHIP_LENGTH_MASK   0x07FF0000u
#define BBA_SLOT_SEC_CFG_LENGTH_SHIFT       0u
#define BBA_SLOT_SEC_CFG_LENGTH_MASK        0x0000003Fu

/* ============================================================================
 * Job limits
 * ============================================================================ */
#define BBA_M_MIN                   32u
#define BBA_M_MAX                   511u
#define BBA_K_MIN                   1u
#define BBA_K_MAX                   64u
#define BBA_SEGMENT_SAMPLES_MAX     16368u
#define BBA_CODE_LENGTH_MIN         127u
#define BBA_CODE_LENGTH_MAX         2046u
#define BBA_SEC_CHIP_LENGTH_MAX     2046u
#define BBA_SEC_LENGTH_MAX          32u
#define BBA_QUEUE_DEPTH             8u
#define BBA_RECORD_COUNT            16u
#define BBA_HYPOTHESES              384u

/* ============================================================================
 * Reports
 * ============================================================================ */
#define BBA_REPORT_STATUS_DONE      0u
#define BBA_REPORT_STATUS_ABORTED   1u
#define BBA_REPORT_STATUS_LATE      2u
#define BBA_REPORT_STATUS_OVERRUN   3u

#define BBA_REPORT_START_CODE       0xBBACu
#define BBA_REPORT_BEATS_FULL       10u
#define BBA_REPORT_BEATS_SHORT      5u
#define BBA_RESULT_FIFO_BEATS       32u

/* Beat 0 */
#define BBA_BEAT0_START_CODE_SHIFT  48u
#define BBA_BEAT0_START_CODE_MASK   0xFFFF000000000000ull
#define BBA_BEAT0_BEATS_SHIFT       40u
#define BBA_BEAT0_BEATS_MASK        0x0000FF0000000000ull
#define BBA_BEAT0_SEQUENCE_SHIFT    32u
#define BBA_BEAT0_SEQUENCE_MASK     0x000000FF00000000ull
#define BBA_BEAT0_TAG_SHIFT         16u
#define BBA_BEAT0_TAG_MASK          0x00000000FFFF0000ull
#define BBA_BEAT0_STATUS_SHIFT      14u
#define BBA_BEAT0_STATUS_MASK       0x000000000000C000ull
#define BBA_BEAT0_DETECT            (1ull << 13)

/* Beat 1 */
#define BBA_BEAT1_START_SHIFT       0u
#define BBA_BEAT1_START_MASK        0x00000000FFFFFFFFull
#define BBA_BEAT1_DWELL_SCALE_SHIFT 32u
#define BBA_BEAT1_DWELL_SCALE_MASK  0x0000000F00000000ull
#define BBA_BEAT1_CROSSINGS_SHIFT   36u
#define BBA_BEAT1_CROSSINGS_MASK    0x0003FFF000000000ull

/* Beats 2 (peak) and 3 (second peak) */
#define BBA_BEAT_PEAK_VALUE_SHIFT   0u
#define BBA_BEAT_PEAK_VALUE_MASK    0x0000000000FFFFFFull
#define BBA_BEAT_PEAK_BIN_SHIFT     24u
#define BBA_BEAT_PEAK_BIN_MASK      0x000000001F000000ull
#define BBA_BEAT_PEAK_HYP_SHIFT     32u
#define BBA_BEAT_PEAK_HYP_MASK      0x000001FF00000000ull

/* Beat 4 */
#define BBA_BEAT4_SUM_SHIFT         0u
#define BBA_BEAT4_SUM_MASK          0x0000003FFFFFFFFFull
#define BBA_BEAT4_FLOOR_SHIFT       40u
#define BBA_BEAT4_FLOOR_MASK        0xFFFFFF0000000000ull

/* Beats 5 to 9: neighborhood cell 2 j low, cell 2 j + 1 high, in beat 5 + j */
#define BBA_BEAT_NEIGHBOR_LOW_SHIFT   0u
#define BBA_BEAT_NEIGHBOR_LOW_MASK    0x0000000000FFFFFFull
#define BBA_BEAT_NEIGHBOR_HIGH_SHIFT  32u
#define BBA_BEAT_NEIGHBOR_HIGH_MASK   0x00FFFFFF00000000ull
#define BBA_NEIGHBOR_COUNT            9u

#endif /* BBA_REGS_H */
