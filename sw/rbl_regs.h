/* Roblin-ECG register map */

#ifndef RBL_REGS_H
#define RBL_REGS_H

/* Register offsets */
#define RBL_ID                    0x000u
#define RBL_CTRL                  0x004u
#define RBL_STATUS                0x008u
#define RBL_TIME_LO               0x010u
#define RBL_TIME_HI               0x014u
#define RBL_IRQ_STATUS            0x020u
#define RBL_IRQ_ENABLE            0x024u
#define RBL_BEAT_COUNT            0x030u
#define RBL_SLOT_OVERFLOW         0x034u
#define RBL_SEARCH_BACK           0x038u
#define RBL_SEARCH_BACK_DROP      0x03Cu
#define RBL_COND_SELECT           0x040u
#define RBL_COND_COMMIT           0x044u
#define RBL_COND_COEF_INDEX       0x048u
#define RBL_COND_COEF_DATA        0x04Cu
#define RBL_BEAT_SHIFT            0x050u
#define RBL_LEAD_OFF_DEBOUNCE     0x060u
#define RBL_RUN_LIMIT             0x064u
#define RBL_FLAT_THRESHOLD        0x068u
#define RBL_NOISE_THRESHOLD       0x06Cu
#define RBL_QUALITY               0x070u
#define RBL_LEAD_RESTORES         0x074u
#define RBL_RSYNC_DELAY           0x080u
#define RBL_RSYNC_WIDTH           0x084u
#define RBL_REFRACTORY            0x088u
#define RBL_PAUSE                 0x08Cu
#define RBL_LEAD_ENABLE           0x090u
#define RBL_RSYNC_POLARITY        0x094u
#define RBL_LEARN_TICKS           0x098u
#define RBL_RSYNC_LATE            0x09Cu
#define RBL_PRE_FIDUCIAL          0x0A0u
#define RBL_JOIN_QUIET            0x0A4u
#define RBL_LEAD_JOINED           0x0A8u
#define RBL_MODEL_ADDR            0x0C0u
#define RBL_MODEL_LOAD            0x0C4u
#define RBL_MODEL_STATUS          0x0C8u
#define RBL_MODEL_PENDING         0x0CCu
#define RBL_WRITE_BURSTS          0x160u
#define RBL_PACER_CTRL            0x180u
#define RBL_PACER_SLOPE           0x184u
#define RBL_PACER_WIDTH           0x188u
#define RBL_PACER_BLANK           0x18Cu
#define RBL_PACER_COUNT           0x190u
#define RBL_EVENT_ENABLE          0x1A0u
#define RBL_HEART_RATE_INTERVAL   0x1A4u
#define RBL_RUN_LENGTH            0x1A8u
#define RBL_BIGEMINY_LENGTH       0x1ACu
#define RBL_HEART_RATE            0x1B0u
#define RBL_EVENT_DROPS           0x1B4u
#define RBL_SNIPPET_POLICY        0x1C0u
#define RBL_SNIPPET_REQUEST       0x1C4u
#define RBL_SNIPPET_TRUNCATED     0x1C8u

/* Ring registers, ring r = 0 beats, 1 events, 2 snippets */
#define RBL_RING_COUNT            3u
#define RBL_RING_STRIDE           0x20u
#define RBL_RING_CTRL(r)          (0x100u + RBL_RING_STRIDE * (r))
#define RBL_RING_BASE(r)          (0x104u + RBL_RING_STRIDE * (r))
#define RBL_RING_SIZE(r)          (0x108u + RBL_RING_STRIDE * (r))
#define RBL_RING_HEAD(r)          (0x10Cu + RBL_RING_STRIDE * (r))
#define RBL_RING_TAIL(r)          (0x110u + RBL_RING_STRIDE * (r))
#define RBL_RING_DROPS(r)         (0x114u + RBL_RING_STRIDE * (r))
#define RBL_RING_FAILED(r)        (0x118u + RBL_RING_STRIDE * (r))
#define RBL_RING_ERROR(r)         (0x11Cu + RBL_RING_STRIDE * (r))
#define RBL_RING_BEATS            0u
#define RBL_RING_EVENTS           1u
#define RBL_RING_SNIPPETS         2u

/* Reset values */
#define RBL_ID_VALUE                  0x52424C01u
#define RBL_COND_SELECT_RESET         0x01u
#define RBL_BEAT_SHIFT_RESET          8u
#define RBL_LEAD_OFF_DEBOUNCE_RESET   16u
#define RBL_RUN_LIMIT_RESET           64u
#define RBL_FLAT_THRESHOLD_RESET      0x002000u
#define RBL_NOISE_THRESHOLD_RESET     0x00060000u
#define RBL_RSYNC_DELAY_RESET         25u
#define RBL_RSYNC_WIDTH_RESET         10u
#define RBL_REFRACTORY_RESET          200u
#define RBL_PAUSE_RESET               2000u
#define RBL_LEAD_ENABLE_RESET         0x7u
#define RBL_RSYNC_POLARITY_RESET      0u
#define RBL_LEARN_TICKS_RESET         2560u
#define RBL_PRE_FIDUCIAL_RESET        96u
#define RBL_JOIN_QUIET_RESET          64u
#define RBL_WRITE_BURSTS_RESET        4u
#define RBL_PACER_CTRL_RESET          1u
#define RBL_PACER_SLOPE_RESET         2200u
#define RBL_PACER_WIDTH_RESET         0x2402u
#define RBL_PACER_BLANK_RESET         24u
#define RBL_EVENT_ENABLE_RESET        0x1Fu
#define RBL_HEART_RATE_INTERVAL_RESET 60u
#define RBL_RUN_LENGTH_RESET          3u
#define RBL_BIGEMINY_LENGTH_RESET     6u

/* Clamp limits */
#define RBL_RSYNC_DELAY_MIN       25u
#define RBL_RSYNC_DELAY_MAX       25u
#define RBL_RSYNC_WIDTH_MAX       191u
#define RBL_RSYNC_WIDTH_MIN       1u
#define RBL_REFRACTORY_MIN        198u
#define RBL_PAUSE_MIN             400u
#define RBL_PAUSE_MAX             3000u
#define RBL_LEARN_TICKS_MIN       674u
#define RBL_PRE_FIDUCIAL_MIN      96u
#define RBL_PRE_FIDUCIAL_MAX      128u
#define RBL_PACER_WIDTH_MIN_MIN   1u
#define RBL_PACER_WIDTH_MAX_MAX   40u
#define RBL_PACER_BLANK_MIN       1u
#define RBL_HEART_RATE_INTERVAL_MIN 1u
#define RBL_RUN_LENGTH_MIN        2u
#define RBL_BIGEMINY_LENGTH_MIN   4u
#define RBL_WRITE_BURSTS_MIN      1u
#define RBL_WRITE_BURSTS_MAX      4u

/* CTRL */
#define RBL_CTRL_RUN_SHIFT            0u
#define RBL_CTRL_RUN_MASK             0x00000001u
#define RBL_CTRL_SOFT_RESET_SHIFT     1u
#define RBL_CTRL_SOFT_RESET_MASK      0x00000002u

/* STATUS */
#define RBL_STATUS_SOFT_RESET_BUSY_MASK   0x00000001u
#define RBL_STATUS_COMMIT_PENDING_MASK    0x00000002u
#define RBL_STATUS_MODEL_LOADING_MASK     0x00000004u
#define RBL_STATUS_MODEL_PENDING_MASK     0x00000008u
#define RBL_STATUS_MODEL_VALID_MASK       0x00000010u
#define RBL_STATUS_ACTIVE_BANK_MASK       0x00000020u

/* TIME_HI */
#define RBL_TIME_HI_MASK              0x0000FFFFu

/* Counters */
#define RBL_SLOT_OVERFLOW_MASK        0x0000FFFFu
#define RBL_SEARCH_BACK_MASK          0x0000FFFFu
#define RBL_SEARCH_BACK_DROP_MASK     0x0000FFFFu
#define RBL_RSYNC_LATE_MASK           0x0000FFFFu

/* COND_SELECT */
#define RBL_COND_SELECT_HP_HIGH_MASK        0x00000001u
#define RBL_COND_SELECT_NOTCH_60_MASK       0x00000002u
#define RBL_COND_SELECT_LP_HIGH_MASK        0x00000004u
#define RBL_COND_SELECT_HP_BYPASS_MASK      0x00000010u
#define RBL_COND_SELECT_NOTCH_BYPASS_MASK   0x00000020u
#define RBL_COND_SELECT_LP_BYPASS_MASK      0x00000040u

/* COND_COMMIT, COND_COEF_INDEX, COND_COEF_DATA */
#define RBL_COND_COMMIT_MASK          0x00000001u
#define RBL_COND_COEF_INDEX_MASK      0x000000FFu
#define RBL_COND_SECTION_HIGH_PASS    0u
#define RBL_COND_SECTION_NOTCH        1u
#define RBL_COND_SECTION_LOW_PASS     2u
#define RBL_COND_COEF_A1              0u
#define RBL_COND_COEF_A2              1u
#define RBL_COND_COEF_D               2u
#define RBL_COND_COEF_C1              3u
#define RBL_COND_COEF_C2              4u
#define RBL_COND_COEF_INDEX_OF(s, c)  (8u * (s) + (c))
#define RBL_COND_COEF_MANTISSA_MASK   0x00000FFFu
#define RBL_COND_COEF_SHIFT_SHIFT     16u
#define RBL_COND_COEF_SHIFT_MASK      0x001F0000u

/* Unit configuration fields */
#define RBL_BEAT_SHIFT_MASK           0x0000000Fu
#define RBL_LEAD_OFF_DEBOUNCE_MASK    0x000000FFu
#define RBL_RUN_LIMIT_MASK            0x0000FFFFu
#define RBL_FLAT_THRESHOLD_MASK       0x00FFFFFFu
#define RBL_NOISE_THRESHOLD_MASK      0xFFFFFFFFu
#define RBL_RSYNC_DELAY_MASK          0x0000003Fu
#define RBL_RSYNC_WIDTH_MASK          0x000000FFu
#define RBL_REFRACTORY_MASK           0x00000FFFu
#define RBL_PAUSE_MASK                0x00000FFFu
#define RBL_LEAD_ENABLE_MASK          0x00000007u
#define RBL_RSYNC_POLARITY_MASK       0x0000003Fu
#define RBL_RSYNC_POLARITY_SHIFT(k)   (2u * (k))
#define RBL_RSYNC_POLARITY_LEARNED    0u
#define RBL_RSYNC_POLARITY_POSITIVE   1u
#define RBL_RSYNC_POLARITY_NEGATIVE   2u
#define RBL_LEARN_TICKS_MASK          0x00000FFFu
#define RBL_PRE_FIDUCIAL_MASK         0x000000FFu
#define RBL_JOIN_QUIET_MASK           0x000000FFu

/* QUALITY, lead k in bits [4k+3:4k] */
#define RBL_QUALITY_SHIFT(k)          (4u * (k))
#define RBL_QUALITY_LEAD_OFF_MASK     0x1u
#define RBL_QUALITY_SATURATION_MASK   0x2u
#define RBL_QUALITY_FLAT_MASK         0x4u
#define RBL_QUALITY_NOISE_MASK        0x8u

/* Lead return, lead k in bits [8k+7:8k] of LEAD_RESTORES and bit k of LEAD_JOINED */
#define RBL_LEAD_RESTORES_SHIFT(k)    (8u * (k))
#define RBL_LEAD_RESTORES_MASK        0xFFu
#define RBL_LEAD_JOINED_MASK          0x00000007u

/* Model loader */
#define RBL_MODEL_ADDR_MASK               0xFFFFFFFCu
#define RBL_MODEL_LOAD_MASK               0x00000001u
#define RBL_MODEL_STATUS_LOADING_MASK     0x00000001u
#define RBL_MODEL_STATUS_PENDING_MASK     0x00000002u
#define RBL_MODEL_STATUS_VALID_MASK       0x00000004u
#define RBL_MODEL_STATUS_BANK_MASK        0x00000008u
#define RBL_MODEL_STATUS_REASON_SHIFT     8u
#define RBL_MODEL_STATUS_REASON_MASK      0x00000F00u
#define RBL_MODEL_STATUS_VERSION_SHIFT    16u
#define RBL_MODEL_STATUS_VERSION_MASK     0xFFFF0000u
#define RBL_MODEL_PENDING_MASK            0x0000FFFFu

/* Ring fields */
#define RBL_RING_CTRL_ENABLE_MASK     0x00000001u
/* Wait for BUSY to read 0, clearing RING_ERROR, before a base or size write
   or a new enable */
#define RBL_RING_CTRL_BUSY_MASK       0x00000002u
#define RBL_RING_BASE_MASK            0xFFFFFFFCu
#define RBL_RING_INDEX_MASK           0x0000FFFFu
#define RBL_RING_ERROR_VALID_SHIFT    31u
#define RBL_RING_ERROR_VALID_MASK     0x80000000u
#define RBL_RING_ERROR_INDEX_MASK     0x0000FFFFu

/* WRITE_BURSTS */
#define RBL_WRITE_BURSTS_MASK         0x0000000Fu

/* Pacer detector */
#define RBL_PACER_CTRL_ENABLE_MASK        0x00000001u
#define RBL_PACER_SLOPE_MASK              0x0000FFFFu
#define RBL_PACER_WIDTH_MIN_SHIFT         0u
#define RBL_PACER_WIDTH_MIN_MASK          0x000000FFu
#define RBL_PACER_WIDTH_MAX_SHIFT         8u
#define RBL_PACER_WIDTH_MAX_MASK          0x0000FF00u
#define RBL_PACER_BLANK_MASK              0x000000FFu

/* Rhythm events, bit k-1 of EVENT_ENABLE enables event kind k */
#define RBL_EVENT_KIND_HEART_RATE         1u
#define RBL_EVENT_KIND_PAUSE              2u
#define RBL_EVENT_KIND_VENTRICULAR_RUN    3u
#define RBL_EVENT_KIND_BIGEMINY           4u
#define RBL_EVENT_KIND_PACER              5u
#define RBL_EVENT_ENABLE_MASK             0x0000001Fu
#define RBL_HEART_RATE_INTERVAL_MASK      0x000000FFu
#define RBL_RUN_LENGTH_MASK               0x000000FFu
#define RBL_BIGEMINY_LENGTH_MASK          0x000000FFu
#define RBL_HEART_RATE_MASK               0x0000FFFFu
#define RBL_EVENT_DROPS_MASK              0x0000FFFFu

/* Snippets */
#define RBL_SNIPPET_POLICY_CLASS_SHIFT    0u
#define RBL_SNIPPET_POLICY_CLASS_MASK     0x0000001Fu
#define RBL_SNIPPET_POLICY_EVERY_SHIFT    8u
#define RBL_SNIPPET_POLICY_EVERY_MASK     0x0000FF00u
#define RBL_SNIPPET_REQUEST_MASK          0x00000001u
#define RBL_SNIPPET_TRUNCATED_MASK        0x0000FFFFu

/* Interrupt bits of IRQ_STATUS and IRQ_ENABLE */
#define RBL_IRQ_BEAT_RECORD       0u
#define RBL_IRQ_EVENT_RECORD      1u
#define RBL_IRQ_SNIPPET_RECORD    2u
#define RBL_IRQ_RING_DROP         3u
#define RBL_IRQ_RING_ERROR        4u
#define RBL_IRQ_MODEL_ACCEPTED    5u
#define RBL_IRQ_MODEL_REJECTED    6u
#define RBL_IRQ_MODEL_SWAPPED     7u
#define RBL_IRQ_SLOT_OVERFLOW     8u
#define RBL_IRQ_SEARCH_BACK_DROP  9u
#define RBL_IRQ_SOFT_RESET_DONE   10u
#define RBL_IRQ_COND_COMMITTED    11u
#define RBL_IRQ_MASK              0x00000FFFu

/* Model load reason codes in MODEL_STATUS */
#define RBL_LOAD_OK               0u
#define RBL_LOAD_READ_ERROR       1u
#define RBL_LOAD_BAD_HEADER       2u
#define RBL_LOAD_BAD_COUNTS       3u
#define RBL_LOAD_BAD_DESCRIPTOR   4u
#define RBL_LOAD_BAD_TREE_TABLE   5u
#define RBL_LOAD_BAD_CHILD        6u
#define RBL_LOAD_TOO_DEEP         7u
#define RBL_LOAD_BAD_FEATURE      8u
#define RBL_LOAD_UNCLOSED         9u
#define RBL_LOAD_BAD_CRC          10u
#define RBL_LOAD_OVER_BUDGET      11u
#define RBL_LOAD_ABORTED          12u

/* Record sizes in bytes and record types */
#define RBL_BEAT_RECORD_BYTES     36u
#define RBL_EVENT_RECORD_BYTES    16u
#define RBL_SNIPPET_RECORD_BYTES  1556u
#define RBL_RECORD_TYPE_BEAT      1u
#define RBL_RECORD_TYPE_EVENT     2u
#define RBL_RECORD_TYPE_SNIPPET   3u

/* Word 0 of every record */
#define RBL_RECORD_SEQUENCE_MASK      0x0000FFFFu
#define RBL_RECORD_TYPE_SHIFT         16u
#define RBL_RECORD_TYPE_MASK          0x00FF0000u

/* Beat record, flags in word 0 and class and quality in word 2 */
#define RBL_BEAT_FLAG_SEARCH_BACK     0x01000000u
#define RBL_BEAT_FLAG_LATE            0x02000000u
#define RBL_BEAT_FLAG_PACER           0x04000000u
#define RBL_BEAT_FLAG_NO_MODEL        0x08000000u
#define RBL_BEAT_FLAG_PAUSE           0x10000000u
#define RBL_BEAT_FLAG_SETTLING        0x20000000u
#define RBL_BEAT_CLASS_SHIFT          16u
#define RBL_BEAT_CLASS_MASK           0x00070000u
#define RBL_BEAT_QUALITY_SHIFT        20u
#define RBL_BEAT_QUALITY_MASK         0xFFF00000u
#define RBL_CLASS_NORMAL              0u
#define RBL_CLASS_SUPRAVENTRICULAR    1u
#define RBL_CLASS_VENTRICULAR         2u
#define RBL_CLASS_FUSION              3u
#define RBL_CLASS_UNCLASSIFIABLE      4u

/* Event record, kind in word 0 */
#define RBL_EVENT_KIND_SHIFT          24u
#define RBL_EVENT_KIND_MASK           0xFF000000u

/* Snippet record, sample j of lead l in the half (j & 1) of word RBL_SNIPPET_SAMPLE_WORD(l, j) */
#define RBL_SNIPPET_PRE_FIDUCIAL_SHIFT    24u
#define RBL_SNIPPET_PRE_FIDUCIAL_MASK     0xFF000000u
#define RBL_SNIPPET_BEAT_SEQUENCE_SHIFT   16u
#define RBL_SNIPPET_BEAT_SEQUENCE_MASK    0xFFFF0000u
#define RBL_SNIPPET_QUALITY_MASK          0x00000FFFu
#define RBL_SNIPPET_CLASS_SHIFT           16u
#define RBL_SNIPPET_CLASS_MASK            0x00070000u
#define RBL_SNIPPET_SAMPLES               256u
#define RBL_SNIPPET_SAMPLE_WORD(l, j)     (4u + 128u * (l) + ((j) >> 1))
#define RBL_SNIPPET_STATUS_WORD           388u
#define RBL_SNIPPET_STATUS_INTACT_SHIFT   16u
#define RBL_SNIPPET_STATUS_INTACT_MASK    0x01FF0000u
#define RBL_SNIPPET_STATUS_TRUNCATED_MASK 0x80000000u

#endif
