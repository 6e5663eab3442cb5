/* ---------------------------------------------------------------------------
 * wgx_dsa_regs.h  Register map and record layout of wgx_dsa
 * --------------------------------------------------------------------------- */

#ifndef WGX_DSA_REGS_H
#define WGX_DSA_REGS_H

/* ---------------------------------------------------------------------------
 * Register offsets
 * --------------------------------------------------------------------------- */
#define WGX_ID                      0x000u
#define WGX_VERSION                 0x004u
#define WGX_CONTROL                 0x008u
#define WGX_STATUS                  0x00Cu
#define WGX_IRQ_STATUS              0x010u
#define WGX_IRQ_ENABLE              0x014u
#define WGX_CHANNEL_ID              0x018u
#define WGX_DET_LATENCY             0x01Cu
#define WGX_QUEUE_WORD(n)           (0x020u + 4u * (n))
#define WGX_QUEUE_STATUS            0x040u

#define WGX_FE_DC                   0x100u
#define WGX_FE_GAIN                 0x104u
#define WGX_FE_AGC                  0x108u
#define WGX_FE_AGC_LEN              0x10Cu
#define WGX_FE_ASYM                 0x110u
#define WGX_TR_STEP                 0x114u
#define WGX_TR_GAIN                 0x118u
#define WGX_TR_ACQ                  0x11Cu
#define WGX_TR_FIT                  0x120u
#define WGX_TR_OFFSET               0x124u
#define WGX_TR_GEAR                 0x128u
#define WGX_EQ_TAP(i)               (0x130u + 4u * (i))
#define WGX_EQ_CTRL                 0x158u
#define WGX_TARGET_GAIN             0x15Cu
#define WGX_TARGET_TAP(i)           (0x160u + 4u * (i))
#define WGX_SYNC_MARK               0x170u
#define WGX_SYNC_CTRL               0x174u
#define WGX_SYNC_WINDOW             0x178u
#define WGX_CHK_VERIFY              0x180u
#define WGX_CHK_SLIP                0x184u
#define WGX_CHK_LIMITS              0x188u
#define WGX_CHK_LOCK_BITS           0x18Cu
#define WGX_EVENT_GAP               0x190u
#define WGX_USER_LEN                0x194u
#define WGX_DEFAULTS                0x198u
#define WGX_NP_TAPS                 0x19Cu
#define WGX_NP_CTRL                 0x1A0u

#define WGX_DMA_BASE_LO(c)          (0x200u + 16u * (c))
#define WGX_DMA_BASE_HI(c)          (0x204u + 16u * (c))
#define WGX_DMA_SIZE(c)             (0x208u + 16u * (c))
#define WGX_RING_WR                 0x250u
#define WGX_RING_RD                 0x254u

#define WGX_COUNTER_LO(i)           (0x300u + 8u * (i))
#define WGX_COUNTER_HI(i)           (0x304u + 8u * (i))
#define WGX_USER_PATTERN(w)         (0x800u + 4u * (w))

/* ---------------------------------------------------------------------------
 * Identification and sizes
 * --------------------------------------------------------------------------- */
#define WGX_ID_VALUE                0x57475844u
#define WGX_VERSION_VALUE           0x00010001u
#define WGX_DET_LATENCY_VALUE       256u
#define WGX_EQ_TAPS                 10u
#define WGX_TARGET_TAPS             4u
#define WGX_QUEUE_DEPTH             16u
#define WGX_ABORT_DEPTH             4u
#define WGX_DESC_WORDS              8u
#define WGX_USER_PATTERN_WORDS      128u
#define WGX_USER_PATTERN_BITS       4096u
#define WGX_NUM_COUNTERS            26u
#define WGX_NUM_LIVE_COUNTERS       27u
#define WGX_RECORD_BYTES            256u
#define WGX_RECORD_WORDS            64u

/* ---------------------------------------------------------------------------
 * CONTROL and STATUS
 * --------------------------------------------------------------------------- */
#define WGX_CONTROL_SETUP_COMMIT    (1u << 0)

#define WGX_STATUS_PRIMARY_BUSY     (1u << 0)
#define WGX_STATUS_CAPTURE_BUSY     (1u << 1)
#define WGX_STATUS_STREAM_BUSY      (1u << 2)
#define WGX_STATUS_HISTO_BUSY       (1u << 3)
#define WGX_STATUS_GATE             (1u << 4)
#define WGX_STATUS_RECORD_WAIT      (1u << 6)
#define WGX_STATUS_SETUP_COMMIT     (1u << 7)

/* ---------------------------------------------------------------------------
 * IRQ_STATUS and IRQ_ENABLE
 * --------------------------------------------------------------------------- */
#define WGX_IRQ_RECORD              (1u << 0)
#define WGX_IRQ_QUEUE_OVERFLOW      (1u << 1)
#define WGX_IRQ_DESC_ERROR          (1u << 2)
#define WGX_IRQ_BUS_ERROR           (1u << 3)
#define WGX_IRQ_TRUNCATED           (1u << 4)
#define WGX_IRQ_OVERRUN             (1u << 5)
#define WGX_IRQ_ALL                 0x3Fu

/* ---------------------------------------------------------------------------
 * CHANNEL_ID and QUEUE_STATUS
 * --------------------------------------------------------------------------- */
#define WGX_CHANNEL_ID_MASK         0x3u

#define WGX_QUEUE_STATUS_COUNT_MASK 0x1Fu
#define WGX_QUEUE_STATUS_FULL       (1u << 8)
#define WGX_QUEUE_STATUS_EMPTY      (1u << 9)

/* ---------------------------------------------------------------------------
 * Setup register fields, as shift and mask
 * --------------------------------------------------------------------------- */
#define WGX_FE_DC_ENABLE_SHIFT             0
#define WGX_FE_DC_ENABLE_MASK              0x1u
#define WGX_FE_DC_SHIFT_SHIFT              8
#define WGX_FE_DC_SHIFT_MASK               0x1Fu

#define WGX_FE_GAIN_SHIFT                  0
#define WGX_FE_GAIN_MASK                   0xFFFu

#define WGX_FE_AGC_ENABLE_SHIFT            0
#define WGX_FE_AGC_ENABLE_MASK             0x1u
#define WGX_FE_AGC_SHIFT_SHIFT             8
#define WGX_FE_AGC_SHIFT_MASK              0x1Fu
#define WGX_FE_AGC_TARGET_SHIFT            16
#define WGX_FE_AGC_TARGET_MASK             0x3FFu

#define WGX_FE_AGC_LEN_CYCLES_SHIFT        0
#define WGX_FE_AGC_LEN_CYCLES_MASK         0xFFFFu

#define WGX_FE_ASYM_SHIFT                  0
#define WGX_FE_ASYM_MASK                   0x3FFu

#define WGX_TR_STEP_FRAC_BITS              28

#define WGX_TR_GAIN_KP_ACQ_SHIFT           0
#define WGX_TR_GAIN_KI_ACQ_SHIFT           8
#define WGX_TR_GAIN_KP_TRK_SHIFT           16
#define WGX_TR_GAIN_KI_TRK_SHIFT           24
#define WGX_TR_GAIN_FIELD_MASK             0x1Fu

#define WGX_TR_ACQ_LEN_SHIFT               0
#define WGX_TR_ACQ_LEN_MASK                0xFFFFu
#define WGX_TR_ACQ_ZPS_ENABLE_SHIFT        16
#define WGX_TR_ACQ_ZPS_ENABLE_MASK         0x1u

#define WGX_TR_FIT_START_SHIFT             0
#define WGX_TR_FIT_START_MASK              0xFFFu
#define WGX_TR_FIT_LEN_SHIFT               16
#define WGX_TR_FIT_LEN_MASK                0x3FFu

#define WGX_TR_OFFSET_PHASE_SHIFT          0
#define WGX_TR_OFFSET_PHASE_MASK           0xFFFFu
#define WGX_TR_OFFSET_QUARTER_SHIFT        16
#define WGX_TR_OFFSET_QUARTER_MASK         0x3u

#define WGX_TR_GEAR_END_SHIFT              0
#define WGX_TR_GEAR_END_MASK               0xFFFFu

#define WGX_EQ_TAP_MASK                    0x3FFu

#define WGX_EQ_CTRL_MAIN_TAP_SHIFT         0
#define WGX_EQ_CTRL_MAIN_TAP_MASK          0xFu
#define WGX_EQ_CTRL_MU_SHIFT_SHIFT         8
#define WGX_EQ_CTRL_MU_SHIFT_MASK          0x1Fu
#define WGX_EQ_CTRL_FREEZE_SHIFT           16
#define WGX_EQ_CTRL_FREEZE_MASK            0x1u

#define WGX_TARGET_GAIN_MASK               0x3FFu
#define WGX_TARGET_TAP_MASK                0x3FFu

#define WGX_SYNC_CTRL_TOLERANCE_SHIFT      0
#define WGX_SYNC_CTRL_TOLERANCE_MASK       0x1Fu

#define WGX_SYNC_WINDOW_START_SHIFT        0
#define WGX_SYNC_WINDOW_START_MASK         0xFFFFu
#define WGX_SYNC_WINDOW_LENGTH_SHIFT       16
#define WGX_SYNC_WINDOW_LENGTH_MASK        0xFFFFu

#define WGX_CHK_VERIFY_LEN_SHIFT           0
#define WGX_CHK_VERIFY_LEN_MASK            0xFFFFu

#define WGX_CHK_SLIP_WINDOW_SHIFT          0
#define WGX_CHK_SLIP_WINDOW_MASK           0xFFFFu
#define WGX_CHK_SLIP_THRESHOLD_SHIFT       16
#define WGX_CHK_SLIP_THRESHOLD_MASK        0xFFFFu

#define WGX_CHK_LIMITS_SYNC_FAIL_SHIFT     0
#define WGX_CHK_LIMITS_LOCK_FAIL_SHIFT     8
#define WGX_CHK_LIMITS_NO_PROGRESS_SHIFT   16
#define WGX_CHK_LIMITS_FIELD_MASK          0xFFu

#define WGX_EVENT_GAP_MASK                 0x1Fu
#define WGX_USER_LEN_MASK                  0x1FFFu

#define WGX_DEFAULTS_PATTERN_SHIFT         0
#define WGX_DEFAULTS_PATTERN_MASK          0x7u
#define WGX_DEFAULTS_TARGET_SHIFT          4
#define WGX_DEFAULTS_TARGET_MASK           0x3u
#define WGX_DEFAULTS_EQ_ADAPT              (1u << 8)
#define WGX_DEFAULTS_DET_MODE              (1u << 9)
#define WGX_DEFAULTS_RESET                 0x13u

#define WGX_NP_TAP0_SHIFT                  0
#define WGX_NP_TAP1_SHIFT                  16
#define WGX_NP_TAP_MASK                    0x1FFu
#define WGX_NP_TAP_ONE                     128
#define WGX_NP_CTRL_ADAPT                  (1u << 0)
#define WGX_NP_CTRL_FREEZE                 (1u << 1)
#define WGX_NP_CTRL_MU_SHIFT_SHIFT         8
#define WGX_NP_CTRL_MU_SHIFT_MASK          0x1Fu
#define WGX_NP_CTRL_RESET                  0x800u

/* ---------------------------------------------------------------------------
 * DMA windows and record ring
 * --------------------------------------------------------------------------- */
#define WGX_DMA_STREAM              0u
#define WGX_DMA_CAPTURE             1u
#define WGX_DMA_HISTO               2u
#define WGX_DMA_AVERAGE             3u
#define WGX_DMA_RECORD              4u
#define WGX_DMA_CLIENTS             5u
#define WGX_DMA_ALIGN_MASK          0xFFFFFF00u
#define WGX_DMA_BASE_HI_MASK        0xFFu
#define WGX_RING_INDEX_MASK         0xFFFFu

/* ---------------------------------------------------------------------------
 * Counters
 * --------------------------------------------------------------------------- */
#define WGX_CNT_BITS                0u
#define WGX_CNT_CHECKED             1u
#define WGX_CNT_ERRORS              2u
#define WGX_CNT_SLIPS               3u
#define WGX_CNT_SLIP_NET            4u
#define WGX_CNT_SYNC_MISS           5u
#define WGX_CNT_LOCK_LOSS           6u
#define WGX_CNT_GATES               7u
#define WGX_CNT_ENERGY              8u
#define WGX_CNT_MSE                 9u
#define WGX_CNT_EVENT(len)          (9u + (len))
#define WGX_CNT_PRED_ERR            26u
#define WGX_CNT_HI_MASK             0xFFFFu

/* ---------------------------------------------------------------------------
 * Descriptor word 0, common to every command
 * --------------------------------------------------------------------------- */
#define WGX_DESC_OPCODE_SHIFT       0
#define WGX_DESC_OPCODE_MASK        0xFFu
#define WGX_DESC_CHANNEL_SHIFT      8
#define WGX_DESC_CHANNEL_MASK       0x3u
#define WGX_DESC_WAIT_INDEX         (1u << 12)
#define WGX_DESC_COMMIT_SETUP       (1u << 13)
#define WGX_DESC_COOKIE_SHIFT       16
#define WGX_DESC_COOKIE_MASK        0xFFFFu

#define WGX_OP_MEASURE              1u
#define WGX_OP_AVERAGE              2u
#define WGX_OP_SCOPE                3u
#define WGX_OP_STREAM               4u
#define WGX_OP_HISTO                5u
#define WGX_OP_ABORT                6u

/* Word 1 of measure and average */
#define WGX_DESC_PATTERN_SHIFT      0
#define WGX_DESC_PATTERN_MASK       0x7u
#define WGX_DESC_TARGET_SHIFT       4
#define WGX_DESC_TARGET_MASK        0x3u
#define WGX_DESC_EQ_ADAPT           (1u << 8)
#define WGX_DESC_DET_MODE           (1u << 9)

#define WGX_DET_ML                  0u
#define WGX_DET_NP                  1u

#define WGX_PAT_PRBS7               0u
#define WGX_PAT_PRBS9               1u
#define WGX_PAT_PRBS11              2u
#define WGX_PAT_PRBS15              3u
#define WGX_PAT_PRBS23              4u
#define WGX_PAT_PRBS31              5u
#define WGX_PAT_USER                6u

#define WGX_TGT_PR4                 0u
#define WGX_TGT_EPR4                1u
#define WGX_TGT_CUSTOM              2u

/* Measure, words 2 and 3 */
#define WGX_MEASURE_BITS_LO_WORD    2u
#define WGX_MEASURE_BITS_HI_WORD    3u
#define WGX_MEASURE_BITS_HI_MASK    0xFFFFu

/* Average, word 2 */
#define WGX_AVERAGE_PERIODS_SHIFT   0
#define WGX_AVERAGE_PERIODS_MASK    0xFFFFu
#define WGX_AVERAGE_PHASES_SHIFT    16
#define WGX_AVERAGE_PHASES_MASK     0x7u

/* Average region size in bytes for pattern period p and 1, 2 or 4 phases */
#define WGX_AVERAGE_TRANSITION_OFFSET(p, phases) (16u * (((phases) * (p) + 3u) / 4u))
#define WGX_AVERAGE_BYTES(p, phases) \
  (WGX_AVERAGE_TRANSITION_OFFSET(p, phases) + 16u * ((65u * (phases) + 3u) / 4u))
#define WGX_AVERAGE_PERIOD_MIN      127u
#define WGX_AVERAGE_PERIOD_MAX      2047u

/* Scope, words 1 to 3, 6 and 7 */
#define WGX_SCOPE_PROBE_SHIFT       0
#define WGX_SCOPE_PROBE_MASK        0x7u
#define WGX_SCOPE_TRIGGER_SHIFT     4
#define WGX_SCOPE_TRIGGER_MASK      0x7u
#define WGX_SCOPE_FALLING           (1u << 8)
#define WGX_SCOPE_PRE_WORD          2u
#define WGX_SCOPE_POST_WORD         3u
#define WGX_SCOPE_LEN_MASK          0xFFFFu
#define WGX_SCOPE_LEVEL_WORD        6u
#define WGX_SCOPE_LEVEL_MASK        0xFFFFu
#define WGX_SCOPE_POSITION_WORD     7u
#define WGX_SCOPE_MAX_SAMPLES       32768u
#define WGX_SCOPE_SAMPLE_ALIGN      8u
#define WGX_SCOPE_BYTES(pre, post)  (2u * ((pre) + (post)))

#define WGX_PROBE_ADC               0u
#define WGX_PROBE_FRONT_END         1u
#define WGX_PROBE_INTERPOLATED      2u
#define WGX_PROBE_EQUALIZED         3u
#define WGX_PROBE_ERROR             4u
#define WGX_PROBE_BITS              5u
#define WGX_PROBE_TIMING            6u
#define WGX_PROBE_OFFSET            7u

#define WGX_TRIG_GATE_RISE          0u
#define WGX_TRIG_GATE_FALL          1u
#define WGX_TRIG_SYNC               2u
#define WGX_TRIG_ERROR_EVENT        3u
#define WGX_TRIG_POSITION           4u
#define WGX_TRIG_LEVEL              5u

/* Stream and histo */
#define WGX_STREAM_ERROR_FLAGS      (1u << 0)
#define WGX_STREAM_MIN_BYTES        32u
#define WGX_GATES_WORD              2u
#define WGX_GATES_MASK              0xFFFFu
#define WGX_HISTO_SOURCE_SHIFT      0
#define WGX_HISTO_SOURCE_MASK       0x7u
#define WGX_HISTO_SHIFT_SHIFT       8
#define WGX_HISTO_SHIFT_MASK        0xFu
#define WGX_HISTO_OFFSET_SHIFT      16
#define WGX_HISTO_OFFSET_MASK       0x3FFu
#define WGX_HISTO_BINS              256u
#define WGX_HISTO_BYTES             1024u

#define WGX_SOURCE_ADC              0u
#define WGX_SOURCE_FRONT_END        1u
#define WGX_SOURCE_INTERPOLATED     2u
#define WGX_SOURCE_EQUALIZED        3u
#define WGX_SOURCE_ERROR            4u

/* Region of average, scope, stream and histo */
#define WGX_REGION_OFFSET_WORD      4u
#define WGX_REGION_LENGTH_WORD      5u

/* ---------------------------------------------------------------------------
 * Record words
 * --------------------------------------------------------------------------- */
#define WGX_REC_HEAD                0u
#define WGX_REC_FLAGS               1u
#define WGX_REC_SEQUENCE            2u
#define WGX_REC_SATURATED           3u
#define WGX_REC_COUNTER_LO(i)       (4u + 2u * (i))
#define WGX_REC_COUNTER_HI(i)       (5u + 2u * (i))
#define WGX_REC_ADDRESS_LO          56u
#define WGX_REC_ADDRESS_HI          57u
#define WGX_REC_LENGTH              58u
#define WGX_REC_RESULT(n)           (59u + (n))

#define WGX_REC_HEAD_OPCODE_SHIFT   0
#define WGX_REC_HEAD_OPCODE_MASK    0xFFu
#define WGX_REC_HEAD_STATUS_SHIFT   8
#define WGX_REC_HEAD_STATUS_MASK    0xFFu
#define WGX_REC_HEAD_COOKIE_SHIFT   16
#define WGX_REC_HEAD_COOKIE_MASK    0xFFFFu

#define WGX_REC_FLAG_SATURATED      (1u << 0)
#define WGX_REC_FLAG_BUS_ERROR      (1u << 1)
#define WGX_REC_FLAG_SLIP_UNRESOLVED (1u << 2)
#define WGX_REC_FLAG_NO_PEAK        (1u << 3)
#define WGX_REC_FLAG_CAUSE_SHIFT    8
#define WGX_REC_FLAG_CAUSE_MASK     0xFu

/* Result words, index n of WGX_REC_RESULT(n) */
#define WGX_RES_MEASURE_DET_MODE    0u
#define WGX_RES_MEASURE_NP_TAPS     1u
#define WGX_RES_MEASURE_PRED_ERR_LO 2u
#define WGX_RES_MEASURE_PRED_ERR_HI 3u

#define WGX_RES_AVERAGE_PEAK        0u
#define WGX_RES_AVERAGE_PEAK_TIME   1u
#define WGX_RES_AVERAGE_PW50        2u
#define WGX_RES_AVERAGE_PERIODS     3u
#define WGX_RES_AVERAGE_GATES       4u
#define WGX_RES_AVERAGE_FRAC_BITS   16

#define WGX_RES_SCOPE_PRE           0u
#define WGX_RES_SCOPE_POST          1u
#define WGX_RES_SCOPE_IGNORED       2u
#define WGX_RES_SCOPE_LANE          3u

#define WGX_RES_STREAM_BITS_LO      0u
#define WGX_RES_STREAM_BITS_HI      1u
#define WGX_RES_STREAM_GATES        2u
#define WGX_RES_STREAM_BEATS        3u

#define WGX_RES_HISTO_SAMPLES_LO    0u
#define WGX_RES_HISTO_SAMPLES_HI    1u
#define WGX_RES_HISTO_GATES         2u

/* ---------------------------------------------------------------------------
 * Record status codes
 * --------------------------------------------------------------------------- */
#define WGX_ST_DONE                 0u
#define WGX_ST_ABORTED              1u
#define WGX_ST_FLUSHED              2u
#define WGX_ST_DESC_ERROR           3u
#define WGX_ST_SYNC_FAIL            4u
#define WGX_ST_LOCK_FAIL            5u
#define WGX_ST_NO_PROGRESS          6u
#define WGX_ST_TRUNCATED            7u
#define WGX_ST_BUS_ERROR            8u
#define WGX_ST_OVERRUN              9u

/* ---------------------------------------------------------------------------
 * Descriptor error causes, FLAGS bits 11:8
 * --------------------------------------------------------------------------- */
#define WGX_DERR_NONE               0u
#define WGX_DERR_OPCODE             1u
#define WGX_DERR_CHANNEL            2u
#define WGX_DERR_PATTERN            3u
#define WGX_DERR_TARGET             4u
#define WGX_DERR_PERIOD             5u
#define WGX_DERR_RANGE              6u
#define WGX_DERR_WINDOW             7u
#define WGX_DERR_COMMIT             8u

#endif /* WGX_DSA_REGS_H */
