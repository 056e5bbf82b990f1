/* Bamberg-TCSPC register map: byte offsets from the APB base, field shifts and masks */
#ifndef BMB_TCSPC_REGS_H
#define BMB_TCSPC_REGS_H

/* Identity and control */
#define BMB_ID                      0x000u
#define BMB_ID_VALUE                0x424D5443u
#define BMB_BUILD                   0x004u
#define BMB_BUILD_PIXELS_SHIFT      0u
#define BMB_BUILD_PIXELS_MASK       0x000000FFu
#define BMB_BUILD_COARSE_LOG2_SHIFT 8u
#define BMB_BUILD_COARSE_LOG2_MASK  0x00000F00u
#define BMB_BUILD_FINE_LOG2_SHIFT   12u
#define BMB_BUILD_FINE_LOG2_MASK    0x0000F000u
#define BMB_BUILD_COUNTER_BITS_SHIFT 16u
#define BMB_BUILD_COUNTER_BITS_MASK 0x001F0000u
#define BMB_BUILD_FINE_TICKS_LOG2_SHIFT 24u
#define BMB_BUILD_FINE_TICKS_LOG2_MASK 0x0F000000u
#define BMB_CTRL                    0x008u
#define BMB_CTRL_ENABLE             0x00000001u
#define BMB_STATUS                  0x00Cu
#define BMB_STATUS_IDLE             0x00000001u
#define BMB_STATUS_CLEARED          0x00000002u
#define BMB_STATUS_PHASE_SHIFT      2u
#define BMB_STATUS_PHASE_MASK       0x0000000Cu
#define BMB_STATUS_RING_HALTED      0x00000010u
#define BMB_STATUS_SELFTEST_BUSY    0x00000020u
#define BMB_STATUS_RING_REARM       0x00000040u
#define BMB_STATUS_FRAME_SHIFT      16u
#define BMB_STATUS_FRAME_MASK       0x0FFF0000u

#define BMB_PHASE_IDLE              0u
#define BMB_PHASE_COARSE            1u
#define BMB_PHASE_GAP               2u
#define BMB_PHASE_FINE              3u

/* Frame timing and sequencing */
#define BMB_COARSE_SHOTS            0x010u
#define BMB_GAP_SHOTS               0x014u
#define BMB_FINE_SHOTS              0x018u
#define BMB_SHOTS_MASK              0x0000FFFFu
#define BMB_SHOTS_LIMIT             65536u
#define BMB_WINDOW_TICKS            0x01Cu
#define BMB_WINDOW_TICKS_MASK       0x00007FFFu
#define BMB_WINDOW_TICKS_MAX        16384u
#define BMB_SEQ_LIMIT               0x020u
#define BMB_SEQ_LIMIT_MASK          0x0000FFFFu
#define BMB_MARKER_TIMEOUT          0x024u
#define BMB_MARKER_TIMEOUT_MASK     0x00FFFFFFu
#define BMB_TS_PRESCALE             0x028u
#define BMB_TS_PRESCALE_MASK        0x0000FFFFu
#define BMB_TIMESTAMP               0x02Cu
#define BMB_TIMESTAMP_MASK          0x0000FFFFu
#define BMB_WATCHDOG                0x030u
#define BMB_WATCHDOG_MASK           0x00FFFFFFu

/* Estimation */
#define BMB_PEAK_K                  0x040u
#define BMB_PEAK_K_MASK             0x000000FFu
#define BMB_PULSE_TAPS              0x044u
#define BMB_PULSE_TAP_SHIFT(t)      (8u * (t))
#define BMB_PULSE_TAP_MASK(t)       (0xFFu << (8u * (t)))
#define BMB_FINE_K                  0x048u
#define BMB_FINE_K_MASK             0x000000FFu
#define BMB_FINE_SCALE              0x04Cu
#define BMB_FINE_SCALE_MASK         0x0000FFFFu
#define BMB_FINE_SPAN               0x050u
#define BMB_FINE_SPAN_MASK          0x0000000Fu
#define BMB_FINE_SPAN_MAX           8u

/* Interrupts */
#define BMB_IRQ_VECTOR              0x060u
#define BMB_IRQ_VECTOR_SOURCE_SHIFT 0u
#define BMB_IRQ_VECTOR_SOURCE_MASK  0x0000000Fu
#define BMB_IRQ_VECTOR_CLASS_SHIFT  4u
#define BMB_IRQ_VECTOR_CLASS_MASK   0x00000030u
#define BMB_IRQ_VECTOR_VALID        0x80000000u
#define BMB_IRQ_STATUS              0x064u
#define BMB_IRQ_STATUS_COUNT_MASK   0x0000001Fu
#define BMB_IRQ_STATUS_LOST         0x00000100u
#define BMB_EVENT_STATUS            0x068u
#define BMB_EVENT_ENABLE            0x06Cu
#define BMB_EVENT_MASK              0x0000FFFFu
#define BMB_IRQ_QUEUE_DEPTH         16u

#define BMB_CLASS_THRESHOLD         0u
#define BMB_CLASS_OVERFLOW          1u
#define BMB_CLASS_ERROR             2u
#define BMB_CLASS_SELF_TEST         3u

#define BMB_SRC_RING_THRESHOLD      0u
#define BMB_SRC_RING_OVERFLOW       1u
#define BMB_SRC_RESULT_OVERFLOW     2u
#define BMB_SRC_LANE_DROP           3u
#define BMB_SRC_RING_ERROR          4u
#define BMB_SRC_LANE_PARITY         5u
#define BMB_SRC_MARKER_PARITY       6u
#define BMB_SRC_SEQ_GAP             7u
#define BMB_SRC_FRAME_ABORT         8u
#define BMB_SRC_ECC_UNCORRECTABLE   9u
#define BMB_SRC_DEADLINE            10u
#define BMB_SRC_WATCHDOG            11u
#define BMB_SRC_MARKER_TIMEOUT      12u
#define BMB_SRC_ECC_CORRECTED       13u
#define BMB_SRC_TABLE_ERROR         14u
#define BMB_SRC_SELF_TEST           15u

/* Result ring */
#define BMB_RING_BASE               0x080u
#define BMB_RING_SIZE               0x084u
#define BMB_RING_SIZE_MASK          0x0000001Fu
#define BMB_RING_SIZE_MIN           4u
#define BMB_RING_SIZE_MAX           20u
#define BMB_RING_CTRL               0x088u
#define BMB_RING_CTRL_ENABLE        0x00000001u
#define BMB_RING_WPTR               0x08Cu
#define BMB_RING_RPTR               0x090u
#define BMB_RING_LEVEL              0x094u
#define BMB_RING_PTR_MASK           0x001FFFFFu
#define BMB_RING_SENT               0x098u
#define BMB_RING_DROP_FULL          0x09Cu
#define BMB_RING_DROP_FIFO          0x0A0u
#define BMB_RING_DROP_AGE           0x0A4u
#define BMB_RING_ERR_ADDR           0x0A8u
#define BMB_RING_ERR_CAUSE          0x0ACu
#define BMB_RING_ERR_CAUSE_MASK     0x00000003u
#define BMB_RING_ERR_NONE           0u
#define BMB_RING_ERR_TIMEOUT        1u
#define BMB_RING_ERR_SLVERR         2u
#define BMB_RING_ERR_DECERR         3u
#define BMB_RECORD_BYTES            16u

/* Counters */
#define BMB_REJ_PARITY              0x100u
#define BMB_REJ_PIXEL               0x104u
#define BMB_REJ_WINDOW              0x108u
#define BMB_REJ_PHASE               0x10Cu
#define BMB_REJ_FINE                0x110u
#define BMB_ACCEPTED                0x114u
#define BMB_DROPPED                 0x118u
#define BMB_MARKER_PARITY           0x11Cu
#define BMB_SHOTS_LOST              0x120u
#define BMB_FRAMES                  0x124u
#define BMB_DEGRADED_FRAMES         0x128u
#define BMB_TURNAROUND              0x12Cu
#define BMB_DEADLINE_MISSES         0x130u
#define BMB_ECC_CORRECTED           0x134u
#define BMB_ECC_UNCORRECTABLE       0x138u
#define BMB_WATCHDOGS               0x13Cu
#define BMB_TABLE_UPDATES           0x140u
#define BMB_TABLE_CORRECTED         0x144u
#define BMB_TABLE_UNCORRECTABLE     0x148u
#define BMB_SWEEPS                  0x14Cu
#define BMB_SWEEP_MARKED            0x150u
#define BMB_TABLE_CHECK_ERRORS      0x154u

/* Error log */
#define BMB_ERRLOG_KIND             0x180u
#define BMB_ERRLOG_KIND_KIND_MASK   0x00000003u
#define BMB_ERRLOG_KIND_SLICE_SHIFT 2u
#define BMB_ERRLOG_KIND_SLICE_MASK  0x0000000Cu
#define BMB_ERRLOG_KIND_HALF        0x00000010u
#define BMB_ERRLOG_BANK             0x184u
#define BMB_ERRLOG_BANK_MASK        0x00000007u
#define BMB_ERRLOG_ROW              0x188u
#define BMB_ERRLOG_ROW_MASK         0x000007FFu
#define BMB_ERRLOG_SYNDROME         0x18Cu
#define BMB_ERRLOG_SYNDROME_MASK    0x000000FFu
#define BMB_ERRLOG_PIXEL            0x190u
#define BMB_ERRLOG_PIXEL_MASK       0x0000007Fu
#define BMB_ERRLOG_FRAME            0x194u
#define BMB_ERRLOG_FRAME_MASK       0x00000FFFu

#define BMB_ECC_NONE                0u
#define BMB_ECC_KIND_CORRECTED      1u
#define BMB_ECC_KIND_DOUBLE         2u
#define BMB_ECC_KIND_ADDRESS        3u

/* Maintenance */
#define BMB_MAINT_CTRL              0x1C0u
#define BMB_MAINT_CTRL_GO           0x00000001u
#define BMB_MAINT_CTRL_WRITE        0x00000002u
#define BMB_MAINT_CTRL_RAW          0x00000004u
#define BMB_MAINT_ADDR              0x1C4u
#define BMB_MAINT_DATA0             0x1C8u
#define BMB_MAINT_DATA1             0x1CCu
#define BMB_MAINT_DATA2             0x1D0u
#define BMB_MAINT_DATA2_MASK        0x0000FFFFu
#define BMB_MAINT_CHECK             0x1D4u
#define BMB_MAINT_STATUS            0x1D8u
#define BMB_MAINT_STATUS_BUSY       0x00000001u
#define BMB_MAINT_STATUS_DONE       0x00000002u
#define BMB_MAINT_STATUS_TIMEOUT    0x00000004u
#define BMB_MAINT_STATUS_PENDING    0x00000008u
#define BMB_MAINT_STATUS_CORRECTED_SHIFT 4u
#define BMB_MAINT_STATUS_CORRECTED_MASK 0x00000070u
#define BMB_MAINT_STATUS_UNCORRECTABLE_SHIFT 8u
#define BMB_MAINT_STATUS_UNCORRECTABLE_MASK 0x00000700u
#define BMB_MAINT_STATUS_ADDRESS_SHIFT 12u
#define BMB_MAINT_STATUS_ADDRESS_MASK 0x00007000u
#define BMB_MAINT_SYNDROME          0x1DCu
#define BMB_SLICE_BYTE_SHIFT(s)     (8u * (s))

/* Injection */
#define BMB_INJECT_CTRL             0x1E0u
#define BMB_INJECT_CTRL_ARM         0x00000001u
#define BMB_INJECT_CTRL_SLICE_SHIFT 4u
#define BMB_INJECT_CTRL_SLICE_MASK  0x00000030u
#define BMB_INJECT_ADDR             0x1E4u
#define BMB_INJECT_FLIP             0x1E8u
#define BMB_INJECT_FLIP_HIGH        0x1ECu
#define BMB_INJECT_FLIP_HIGH_MASK   0x0000007Fu
#define BMB_INJECT_FOLD             0x1F0u
#define BMB_INJECT_FOLD_MASK        0x00003FFFu

/* Self-test */
#define BMB_SELFTEST_CTRL           0x200u
#define BMB_SELFTEST_CTRL_GO        0x00000001u
#define BMB_SELFTEST_STATUS         0x204u
#define BMB_SELFTEST_STATUS_BUSY    0x00000001u
#define BMB_SELFTEST_STATUS_DONE    0x00000002u
#define BMB_SELFTEST_STATUS_TIMEOUT 0x00000004u
#define BMB_SELFTEST_STATUS_PENDING 0x00000008u
#define BMB_SELFTEST_STATUS_STEP_SHIFT 16u
#define BMB_SELFTEST_STATUS_STEP_MASK 0x001F0000u
#define BMB_SELFTEST_PASS_CORRECTED 0x00000100u
#define BMB_SELFTEST_PASS_DOUBLE    0x00000200u
#define BMB_SELFTEST_PASS_ADDRESS   0x00000400u
#define BMB_SELFTEST_PASS_TABLE_CORRUPT 0x00000800u
#define BMB_SELFTEST_PASS_TABLE_STALE 0x00001000u
#define BMB_SELFTEST_PASS_CLEARED   0x00002000u
#define BMB_SELFTEST_PASS_ALL       0x00003F00u

/* Last-good table injection */
#define BMB_LG_INJECT_CTRL          0x210u
#define BMB_LG_INJECT_CTRL_ARM      0x00000001u
#define BMB_LG_INJECT_CTRL_SLICE_SHIFT 4u
#define BMB_LG_INJECT_CTRL_SLICE_MASK 0x00000030u
#define BMB_LG_INJECT_CTRL_PIXEL_SHIFT 8u
#define BMB_LG_INJECT_CTRL_PIXEL_MASK 0x00007F00u
#define BMB_LG_INJECT_FLIP          0x214u
#define BMB_LG_INJECT_FLIP_HIGH     0x218u
#define BMB_LG_INJECT_FOLD          0x21Cu
#define BMB_LG_INJECT_FOLD_MASK     0x0000007Fu

/* Bank and row fields of MAINT_ADDR and INJECT_ADDR */
#define BMB_ADDR_ROW_MASK           0x000007FFu
#define BMB_ADDR_BANK_SHIFT         16u
#define BMB_ADDR_BANK_MASK          0x00070000u

/* Per-pixel tables */
#define BMB_LOSS(p)                 (0x1000u + 4u * (p))
#define BMB_LOSS_MASK               0x00FFFFFFu
#define BMB_WINDOW0(p)              (0x1400u + 8u * (p))
#define BMB_WINDOW1(p)              (0x1404u + 8u * (p))
#define BMB_WINDOW_BASE_MASK        0x00003FFFu
#define BMB_WINDOW_VALID            0x00004000u
#define BMB_WINDOW_TAG_SHIFT        16u
#define BMB_WINDOW_TAG_MASK         0x00030000u
#define BMB_OFFSET(p)               (0x1800u + 4u * (p))
#define BMB_WALK(i)                 (0x1C00u + 4u * (i))
#define BMB_WALK_ENTRIES            64u
#define BMB_Q88_MASK                0x0000FFFFu

/* Last-good table: four words per pixel, word 0 first (it takes the snapshot) */
#define BMB_LG(p, w)                (0x2000u + 16u * (p) + 4u * (w))
#define BMB_LG_WORDS                4u
#define BMB_LG_ERROR                0x80000000u
#define BMB_LG_EMPTY                0x80000001u
#define BMB_LG_STALE                0x80000002u
#define BMB_LG_CORRUPT              0x80000003u
#define BMB_LG_NO_SNAPSHOT          0x80000004u
#define BMB_ERRLOG_NO_SNAPSHOT      BMB_LG_NO_SNAPSHOT

/* Maximum record age per pixel, in timestamp ticks */
#define BMB_MAX_AGE(p)              (0x2800u + 4u * (p))
#define BMB_MAX_AGE_MASK            0x00003FFFu

/* Context of the last peak search per pixel */
#define BMB_CONTEXT0(p)             (0x3000u + 8u * (p))
#define BMB_CONTEXT_AMBIENT_MASK    0x00FFFFFFu
#define BMB_CONTEXT1(p)             (0x3004u + 8u * (p))
#define BMB_CONTEXT_WIN_VALID_MASK  0x00000003u
#define BMB_CONTEXT_TAG_SHIFT       2u
#define BMB_CONTEXT_TAG_MASK        0x0000000Cu
#define BMB_CONTEXT_CAUSE_SHIFT     4u
#define BMB_CONTEXT_CAUSE_MASK      0x00000070u
#define BMB_CONTEXT_SATURATED       0x00000080u

#endif /* BMB_TCSPC_REGS_H */
