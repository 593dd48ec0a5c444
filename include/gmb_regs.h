/* ============================================================================
 * gmb_regs.h  Register map, frame-table record and ring header
 * ============================================================================
 */

#ifndef GMB_REGS_H
#define GMB_REGS_H

/* ============================================================================
 * Global registers
 * ============================================================================
 */

#define GMB_ID                       0x0000u
#define GMB_BUILD                    0x0004u
#define GMB_CTRL                     0x0008u
#define GMB_COMMIT                   0x000Cu
#define GMB_STATUS                   0x0010u
#define GMB_BANK_GEN                 0x0014u
#define GMB_LAST_TX                  0x0018u
#define GMB_FRAME                    0x001Cu
#define GMB_IRQ_STATUS               0x0020u
#define GMB_IRQ_ENABLE               0x0024u
#define GMB_IRQ_MOD_COUNT            0x0028u
#define GMB_IRQ_MOD_HOLDOFF          0x002Cu
#define GMB_RING_BASE_LO             0x0030u
#define GMB_RING_BASE_HI             0x0034u
#define GMB_RING_SLOTS               0x0038u
#define GMB_RING_SLOT_SHIFT          0x003Cu
#define GMB_RING_PRODUCER            0x0040u
#define GMB_RING_CONSUMER            0x0044u
#define GMB_RING_ERR_SLOT            0x0048u
#define GMB_CNT_TRIG_OVERRUN         0x0050u
#define GMB_CNT_REC_REJECT           0x0054u
#define GMB_CNT_REC_LATE             0x0058u
#define GMB_CNT_REC_BUS_ERR          0x005Cu
#define GMB_CNT_LINE_DROP            0x0060u
#define GMB_CNT_BUS_ERR              0x0064u
#define GMB_CNT_WIN_FAULT            0x0068u
#define GMB_CNT_TRANSMITS            0x006Cu
#define GMB_CNT_RECORDS              0x0070u
#define GMB_STICKY_ERR               0x0074u
#define GMB_ISSUED_LO                0x0078u
#define GMB_ISSUED_HI                0x007Cu
#define GMB_CNT_MISSING(s)           (0x0080u + 4u * (unsigned)(s))
#define GMB_CNT_EXTRA(s)             (0x00A0u + 4u * (unsigned)(s))
#define GMB_CNT_IQ_SAT               0x00C0u
#define GMB_IQ_OPS_LO                0x00C4u
#define GMB_IQ_OPS_HI                0x00C8u
#define GMB_CNT_LOST_COMP            0x00CCu

#define GMB_ID_VALUE                 0x474D4231u

/* BUILD */
#define GMB_BUILD_CHANNELS_SHIFT     0
#define GMB_BUILD_CHANNELS_MASK      0x000000FFu
#define GMB_BUILD_STREAMS_SHIFT      8
#define GMB_BUILD_STREAMS_MASK       0x00000F00u
#define GMB_BUILD_SLICES_SHIFT       12
#define GMB_BUILD_SLICES_MASK        0x0001F000u

/* CTRL and COMMIT */
#define GMB_CTRL_ENABLE_SHIFT        0
#define GMB_CTRL_ENABLE_MASK         0x00000001u
#define GMB_COMMIT_COMMIT_SHIFT      0
#define GMB_COMMIT_COMMIT_MASK       0x00000001u

/* STATUS */
#define GMB_STATUS_RECORDING_SHIFT       0
#define GMB_STATUS_RECORDING_MASK        0x00000001u
#define GMB_STATUS_SHADOW_LOCKED_SHIFT   1
#define GMB_STATUS_SHADOW_LOCKED_MASK    0x00000002u
#define GMB_STATUS_COMMIT_PENDING_SHIFT  2
#define GMB_STATUS_COMMIT_PENDING_MASK   0x00000004u
#define GMB_STATUS_ACTIVE_BANK_SHIFT     3
#define GMB_STATUS_ACTIVE_BANK_MASK      0x00000008u
#define GMB_STATUS_DMA_IDLE_SHIFT        4
#define GMB_STATUS_DMA_IDLE_MASK         0x00000010u
#define GMB_STATUS_TICK_LOCKED_SHIFT     5
#define GMB_STATUS_TICK_LOCKED_MASK      0x00000020u
#define GMB_STATUS_IDLE_SHIFT            6
#define GMB_STATUS_IDLE_MASK             0x00000040u

/* BANK_GEN, LAST_TX, FRAME */
#define GMB_BANK_GEN_SHIFT           0
#define GMB_BANK_GEN_MASK            0x0000FFFFu
#define GMB_LAST_TX_SHIFT            0
#define GMB_LAST_TX_MASK             0x00000FFFu
#define GMB_FRAME_SHIFT              0
#define GMB_FRAME_MASK               0x0000FFFFu

/* Interrupt causes, in IRQ_STATUS and IRQ_ENABLE */
#define GMB_IRQ_RECORD_DONE          0x00000001u
#define GMB_IRQ_TRIG_OVERRUN         0x00000002u
#define GMB_IRQ_RECORD_ERROR         0x00000004u
#define GMB_IRQ_LINE_DROP            0x00000008u
#define GMB_IRQ_BUS_ERROR            0x00000010u
#define GMB_IRQ_STREAM_ERROR         0x00000020u
#define GMB_IRQ_FAULT                0x00000040u
#define GMB_IRQ_COMPOUND_LOSS        0x00000080u
#define GMB_IRQ_ALL                  0x000000FFu

/* Moderation */
#define GMB_IRQ_MOD_COUNT_SHIFT      0
#define GMB_IRQ_MOD_COUNT_MASK       0x0000FFFFu
#define GMB_IRQ_MOD_HOLDOFF_SHIFT    0
#define GMB_IRQ_MOD_HOLDOFF_MASK     0x00FFFFFFu

/* Ring */
#define GMB_RING_BASE_LO_MASK        0xFFFFFFFFu
#define GMB_RING_BASE_HI_SHIFT       0
#define GMB_RING_BASE_HI_MASK        0x000000FFu
#define GMB_RING_SLOTS_SHIFT         0
#define GMB_RING_SLOTS_MASK          0x0000FFFFu
#define GMB_RING_SLOT_SHIFT_SHIFT    0
#define GMB_RING_SLOT_SHIFT_MASK     0x0000001Fu
#define GMB_RING_BASE_ALIGN_MASK     0x00000FFFu
#define GMB_RING_SLOTS_MIN           2u
#define GMB_RING_SLOT_SHIFT_MIN      12u
#define GMB_RING_SLOT_SHIFT_MAX      17u
#define GMB_RING_END_MAX             0x10000000000ull
#define GMB_RING_PRODUCER_SHIFT      0
#define GMB_RING_PRODUCER_MASK       0x0000FFFFu
#define GMB_RING_CONSUMER_SHIFT      0
#define GMB_RING_CONSUMER_MASK       0x0000FFFFu
#define GMB_RING_ERR_SLOT_SLOT_SHIFT  0
#define GMB_RING_ERR_SLOT_SLOT_MASK   0x0000FFFFu
#define GMB_RING_ERR_SLOT_VALID_SHIFT 31
#define GMB_RING_ERR_SLOT_VALID_MASK  0x80000000u

/* STICKY_ERR */
#define GMB_STICKY_ERR_WINDOW_FAULT_SHIFT  0
#define GMB_STICKY_ERR_WINDOW_FAULT_MASK   0x00000001u
#define GMB_STICKY_ERR_TAG_MISMATCH_SHIFT  1
#define GMB_STICKY_ERR_TAG_MISMATCH_MASK   0x00000002u
#define GMB_STICKY_ERR_COMPOUND_LOSS_SHIFT 2
#define GMB_STICKY_ERR_COMPOUND_LOSS_MASK  0x00000004u

/* ISSUED_HI */
#define GMB_ISSUED_HI_SHIFT          0
#define GMB_ISSUED_HI_MASK           0x0000FFFFu

/* ============================================================================
 * Banked registers, shadow bank
 * ============================================================================
 */

#define GMB_WINDOW_LEN               0x1000u
#define GMB_TX_PER_FRAME             0x1004u
#define GMB_FRAME_TABLE_LO           0x1008u
#define GMB_FRAME_TABLE_HI           0x100Cu
#define GMB_PITCH                    0x1010u
#define GMB_FORMAT                   0x1014u
#define GMB_CHANNEL(g)               (0x1100u + 4u * (unsigned)(g))
#define GMB_GAIN(l, k)               ((unsigned)(l) < 4u ? \
                                      (0x1400u + 4u * (65u * (unsigned)(l) + (unsigned)(k))) : \
                                      (0x2000u + 4u * (65u * ((unsigned)(l) - 4u) + (unsigned)(k))))
#define GMB_DEPTH_WEIGHT(k)          (0x1900u + 4u * (unsigned)(k))
#define GMB_IQ_CTRL                  0x1018u
#define GMB_IQ_PHASE_INC             0x101Cu
#define GMB_IQ_COEFF(i)              (0x1B00u + 4u * (unsigned)(i))
#define GMB_LINE_MODE                0x1020u

#define GMB_WINDOW_LEN_SHIFT         0
#define GMB_WINDOW_LEN_MASK          0x00007FFFu
#define GMB_TX_PER_FRAME_SHIFT       0
#define GMB_TX_PER_FRAME_MASK        0x00001FFFu
#define GMB_FRAME_TABLE_LO_MASK      0xFFFFFFFFu
#define GMB_FRAME_TABLE_HI_SHIFT     0
#define GMB_FRAME_TABLE_HI_MASK      0x000000FFu
#define GMB_PITCH_SHIFT              0
#define GMB_PITCH_MASK               0x00000FFFu
#define GMB_FORMAT_16BIT_SHIFT       0
#define GMB_FORMAT_16BIT_MASK        0x00000001u

#define GMB_CHANNEL_LANE_SHIFT       0
#define GMB_CHANNEL_LANE_MASK        0x0000000Fu
#define GMB_CHANNEL_DEAD_SHIFT       8
#define GMB_CHANNEL_DEAD_MASK        0x00000100u
#define GMB_CHANNEL_OFFSET_SHIFT     16
#define GMB_CHANNEL_OFFSET_MASK      0x3FFF0000u

#define GMB_GAIN_SHIFT               0
#define GMB_GAIN_MASK                0x0000FFFFu
#define GMB_GAIN_ONE                 16384u
#define GMB_DEPTH_WEIGHT_SHIFT       0
#define GMB_DEPTH_WEIGHT_MASK        0x0001FFFFu
#define GMB_DEPTH_WEIGHT_ONE         32768u

#define GMB_LINES                    4u
#define GMB_MAX_LINES                16u
#define GMB_TABLE_POINTS             65u

/* LINE_MODE */
#define GMB_LINE_MODE_SHIFT          0
#define GMB_LINE_MODE_MASK           0x00000003u
#define GMB_LINE_MODE_4              0u
#define GMB_LINE_MODE_8              1u
#define GMB_LINE_MODE_16             2u
#define GMB_LINE_MODE_NONE           3u

/* IQ demodulation, D = 2^DECIMATION */
#define GMB_IQ_CTRL_ENABLE_SHIFT     0
#define GMB_IQ_CTRL_ENABLE_MASK      0x00000001u
#define GMB_IQ_CTRL_DECIMATION_SHIFT 1
#define GMB_IQ_CTRL_DECIMATION_MASK  0x00000006u
#define GMB_IQ_PHASE_INC_SHIFT       0
#define GMB_IQ_PHASE_INC_MASK        0x0000FFFFu
#define GMB_IQ_COEFF_SHIFT           0
#define GMB_IQ_COEFF_MASK            0x0003FFFFu
#define GMB_IQ_COEFF_ONE             65536u
#define GMB_IQ_TAPS                  64u

/* ============================================================================
 * Frame-table record, byte offsets
 * ============================================================================
 */

#define GMB_RECORD_BYTES             64u
#define GMB_REC_TX_INDEX             0u
#define GMB_REC_MODE                 2u
#define GMB_REC_FNUMBER              3u
#define GMB_REC_SINE_TX              4u
#define GMB_REC_SINE(l)              (8u + 2u * (unsigned)(l))
#define GMB_REC_COSINE(l)            (16u + 2u * (unsigned)(l))
#define GMB_REC_ZONE_BOUND(j)        (24u + 2u * (unsigned)(j))
#define GMB_REC_SPACING(j)           (30u + (unsigned)(j))

#define GMB_REC_TX_INDEX_MASK        0x0FFFu
#define GMB_REC_MODE_OVERLAP_SHIFT   0
#define GMB_REC_MODE_OVERLAP_MASK    0x01u
#define GMB_REC_MODE_SHAPE_SHIFT     1
#define GMB_REC_MODE_SHAPE_MASK      0x06u

/* Record of an 8- or 16-line bank, at FRAME_TABLE + 128 t */
#define GMB_WIDE_RECORD_BYTES        128u
#define GMB_WREC_TX_INDEX            0u
#define GMB_WREC_MODE                2u
#define GMB_WREC_FNUMBER             3u
#define GMB_WREC_SINE_TX             4u
#define GMB_WREC_GROUP_SIZE          6u
#define GMB_WREC_POSITION            7u
#define GMB_WREC_SOURCE_X            8u
#define GMB_WREC_SOURCE_Z            12u
#define GMB_WREC_ZONE_BOUND(j)       (24u + 2u * (unsigned)(j))
#define GMB_WREC_SPACING(j)          (30u + (unsigned)(j))
#define GMB_WREC_SINE(l)             (64u + 2u * (unsigned)(l))
#define GMB_WREC_COSINE(l)           (96u + 2u * (unsigned)(l))

#define GMB_REC_MODE_DIVERGING_SHIFT 3
#define GMB_REC_MODE_DIVERGING_MASK  0x08u
#define GMB_REC_MODE_COMPOUND_SHIFT  4
#define GMB_REC_MODE_COMPOUND_MASK   0x10u
#define GMB_GROUP_SIZE_MAX           8u

#define GMB_SHAPE_RECTANGULAR        0u
#define GMB_SHAPE_HANN               1u
#define GMB_SHAPE_HAMMING            2u
#define GMB_SHAPE_TUKEY              3u

/* ============================================================================
 * Line record header, byte offsets within the slot
 * ============================================================================
 */

#define GMB_HEADER_BYTES             32u
#define GMB_HDR_FRAME                0u
#define GMB_HDR_TX_INDEX             2u
#define GMB_HDR_LINE                 4u
#define GMB_HDR_MODE                 5u
#define GMB_HDR_DIRECTION            6u
#define GMB_HDR_ANGLE                8u
#define GMB_HDR_IQ                   10u
#define GMB_HDR_CONTRIB              11u
#define GMB_HDR_STATUS               12u
#define GMB_HDR_SAMPLES              16u
#define GMB_HDR_LENGTH               20u
#define GMB_HDR_SLOT                 24u
#define GMB_HDR_LINES                28u
#define GMB_DATA_OFFSET              32u

#define GMB_HDR_MODE_OVERLAP         0x01u
#define GMB_HDR_MODE_16BIT           0x02u
#define GMB_HDR_MODE_COMPOUND        0x04u
#define GMB_HDR_MODE_DIVERGING       0x08u

#define GMB_HDR_IQ_ENABLE            0x01u
#define GMB_HDR_IQ_DECIMATION_SHIFT  1
#define GMB_HDR_IQ_DECIMATION_MASK   0x06u

#define GMB_HDR_MISSING_SAMPLE       0x00000001u
#define GMB_HDR_WINDOW_FAULT         0x00000002u
#define GMB_HDR_DROPPED              0x00000004u
#define GMB_HDR_BUS_ERROR            0x00000008u
#define GMB_HDR_NO_PARTNER           0x00000010u
#define GMB_HDR_COMBINED             0x00000020u
#define GMB_HDR_TAG_ERROR            0x00000040u
#define GMB_HDR_NO_FIT               0x00000080u
#define GMB_HDR_SATURATED            0x00000100u
#define GMB_HDR_INCOMPLETE           0x00000200u

#endif
