/* Wallowa-RX register map */

#ifndef WR_REGS_H
#define WR_REGS_H

/* Global registers */
#define WR_ID                 0x000u
#define WR_CTRL               0x004u
#define WR_GAIN_TARGET        0x008u
#define WR_POWER              0x00Cu
#define WR_GAIN               0x010u
#define WR_IRQ_STATUS         0x014u
#define WR_IRQ_ENABLE         0x018u
#define WR_COMMIT_MASK        0x020u
#define WR_COMMIT             0x024u
#define WR_EPOCH              0x028u
#define WR_MISSED_WINDOWS     0x02Cu
#define WR_OVERFLOWS          0x030u
#define WR_LATE_RESULTS       0x034u
#define WR_POWER_B            0x038u
#define WR_GAIN_B             0x03Cu
#define WR_TB_STEP_NS         0x040u
#define WR_TB_STEP_FRAC       0x044u
#define WR_TB_NOW_LO          0x048u
#define WR_TB_NOW_HI          0x04Cu
#define WR_TB_LOAD_LO         0x050u
#define WR_TB_LOAD_HI         0x054u
#define WR_TB_CTRL            0x058u
#define WR_PPS_CAPTURE_LO     0x05Cu
#define WR_PPS_CAPTURE_HI     0x060u
#define WR_OVERFLOWS_B        0x064u
#define WR_B_SLIPS            0x068u
#define WR_B_LOSS_FRAMES      0x06Cu
#define WR_B_STATUS           0x070u
#define WR_NODE_CTRL          0x074u
#define WR_MAX_AGE            0x078u
#define WR_NODE_LOAD          0x07Cu
#define WR_NODE_STATUS        0x080u
#define WR_NODE_INDEX         0x084u
#define WR_NODE_FREQ          0x088u
#define WR_NODE_TIME          0x08Cu
#define WR_NODE_WRITE         0x090u

#define WR_ID_VALUE           0x57520001u

/* CTRL fields */
#define WR_CTRL_AGC_FREEZE        (1u << 0)
#define WR_CTRL_POWER_LOG2_SHIFT  4
#define WR_CTRL_POWER_LOG2_MASK   (0xFu << 4)
#define WR_CTRL_POWER_LOG2_MIN    10u
#define WR_CTRL_DC_SHIFT_SHIFT    8
#define WR_CTRL_DC_SHIFT_MASK     (0xFu << 8)
#define WR_CTRL_B_ENABLE          (1u << 12)

/* B_STATUS bits */
#define WR_B_STATUS_PAIRED        (1u << 0)
#define WR_B_STATUS_LOST          (1u << 1)

/* Node memory */
#define WR_NODE_ENTRIES           256u
#define WR_NODE_CTRL_UPDATE       (1u << 0)
#define WR_NODE_CTRL_CLEAR        (1u << 1)
#define WR_MAX_AGE_MASK           0x7FFFFFu
#define WR_NODE_LOAD_NODE_SHIFT   0
#define WR_NODE_LOAD_CHANNEL_SHIFT 8
#define WR_NODE_STATUS_FRESH      (1u << 0)
#define WR_NODE_STATUS_VALID      (1u << 1)
#define WR_NODE_TIME_MASK         0xFFFFFFu
#define WR_NODE_TIME_FRESH        (1u << 30)
#define WR_NODE_TIME_VALID        (1u << 31)
#define WR_NODE_TIME_LSB          30

/* IRQ_STATUS and IRQ_ENABLE bits */
#define WR_IRQ_RING_RECORDS(n)    (1u << (n))
#define WR_IRQ_RING_ERROR(n)      (1u << (4 + (n)))
#define WR_IRQ_RING_DROP(n)       (1u << (8 + (n)))
#define WR_IRQ_OVERFLOW           (1u << 12)
#define WR_IRQ_MISSED_WINDOW      (1u << 13)
#define WR_IRQ_PPS                (1u << 14)
#define WR_IRQ_LATE_RESULT        (1u << 15)
#define WR_IRQ_B_LOST             (1u << 16)
#define WR_IRQ_B_OVERFLOW         (1u << 17)
#define WR_IRQ_RECORDS_MASK       0x0000Fu
#define WR_IRQ_EVENTS_MASK        0x3FFF0u

#define WR_COMMIT_ABORT           (1u << 0)
#define WR_TB_CTRL_ARM            (1u << 0)

/* Ring registers */
#define WR_NUM_RINGS              4
#define WR_RING_BASE(n)           (0x100u + 0x40u * (n))
#define WR_RING_BASE_LO           0x00u
#define WR_RING_BASE_HI           0x04u
#define WR_RING_SIZE              0x08u
#define WR_RING_APPLY             0x0Cu
#define WR_RING_PRODUCER          0x10u
#define WR_RING_CONSUMER          0x14u
#define WR_RING_STATUS            0x18u
#define WR_RING_RESTART           0x1Cu
#define WR_RING_DROPS             0x20u
#define WR_RING_ERROR_ADDR_LO     0x24u
#define WR_RING_ERROR_ADDR_HI     0x28u
#define WR_RING_COALESCE_COUNT    0x2Cu
#define WR_RING_COALESCE_TIMEOUT  0x30u
#define WR_RING_LAST_PRODUCER     0x34u

#define WR_RING_STATUS_APPLIED    (1u << 0)
#define WR_RING_STATUS_HALTED     (1u << 1)
#define WR_RING_STATUS_RESP_SHIFT 2
#define WR_RING_STATUS_RESP_MASK  (3u << 2)

/* Channel shadow bank */
#define WR_NUM_CHANNELS           32
#define WR_CHAN_SHADOW(c)         (0x1000u + 0x20u * (c))
#define WR_CHAN_CFG               0x00u
#define WR_CHAN_SEARCH            0x04u
#define WR_CHAN_SYNC              0x08u
#define WR_CHAN_LOOP              0x0Cu
#define WR_CHAN_AID               0x10u
#define WR_CHAN_AID_FREQ          0x14u

/* Channel status */
#define WR_CHAN_STATUS(c)         (0x2000u + 0x20u * (c))
#define WR_CHAN_STATE             0x00u
#define WR_CHAN_ACTIVE_CFG        0x04u
#define WR_CHAN_ACTIVE_SEARCH     0x08u
#define WR_CHAN_ACTIVE_SYNC       0x0Cu
#define WR_CHAN_ACTIVE_LOOP       0x10u
#define WR_CHAN_ACTIVE_AID        0x14u
#define WR_CHAN_ACTIVE_AID_FREQ   0x18u

/* CFG fields */
#define WR_CFG_ENABLE             (1u << 0)
#define WR_CFG_RATE_SHIFT         1
#define WR_CFG_RATE_MASK          (7u << 1)
#define WR_CFG_TIMING_BLOCK_SHIFT 4
#define WR_CFG_TIMING_BLOCK_MASK  (3u << 4)
#define WR_CFG_TOLERANCE_SHIFT    8
#define WR_CFG_TOLERANCE_MASK     (7u << 8)
#define WR_CFG_LENGTH_LIMIT_SHIFT 16
#define WR_CFG_LENGTH_LIMIT_MASK  (0xFFu << 16)
#define WR_CFG_ANTENNA_SHIFT      24
#define WR_CFG_ANTENNA_MASK       (3u << 24)

/* ANTENNA codes; 3 acts as A */
#define WR_ANTENNA_A              0u
#define WR_ANTENNA_B              1u
#define WR_ANTENNA_COMBINED       2u

/* SEARCH fields */
#define WR_SEARCH_RANGE_SHIFT     0
#define WR_SEARCH_RANGE_MASK      0x3FFu
#define WR_SEARCH_THRESHOLD_SHIFT 16
#define WR_SEARCH_THRESHOLD_MASK  (0xFFFFu << 16)

/* LOOP fields */
#define WR_LOOP_KP_SHIFT          0
#define WR_LOOP_KI_SHIFT          4
#define WR_LOOP_TIMING_GAIN_SHIFT 8
#define WR_LOOP_LOCK_WINDOWS_SHIFT 12
#define WR_LOOP_COMBINE_SPAN_SHIFT 16
#define WR_LOOP_COMBINE_SPAN_MASK (7u << 16)

/* AID fields */
#define WR_AID_ENABLE             (1u << 0)
#define WR_AID_RANGE_SHIFT        8
#define WR_AID_RANGE_MASK         (0x3Fu << 8)
#define WR_AID_THRESHOLD_SHIFT    16
#define WR_AID_THRESHOLD_MASK     (0xFFFFu << 16)
#define WR_AID_THRESHOLD_SINGLE   0x0E00u
#define WR_AID_THRESHOLD_COMBINED 0x0E00u
#define WR_AID_TOLERANCE          4u

/* STATE fields */
#define WR_STATE_MASK             0x7u
#define WR_STATE_PENDING          (1u << 3)
#define WR_STATE_EPOCH_SHIFT      16

/* Reset values */
#define WR_CTRL_RESET             0x00000AA0u
#define WR_GAIN_TARGET_RESET      0x00000800u
#define WR_TB_STEP_NS_RESET       12u
#define WR_TB_STEP_FRAC_RESET     0x80000000u
#define WR_GAIN_B_RESET           0x00000030u
#define WR_B_LOSS_FRAMES_RESET    0x00000010u
#define WR_CFG_RESET              0x0080021Au
#define WR_SEARCH_RESET           0x18000300u
#define WR_SYNC_RESET             0x1ACFFC1Du
#define WR_LOOP_RESET             0x00004495u
#define WR_AID_RESET              0x0E001000u
#define WR_AID_FREQ_RESET         0u
#define WR_NODE_CTRL_RESET        0x00000001u

/* Channel states */
#define WR_STATE_OFF              0u
#define WR_STATE_SEARCH           1u
#define WR_STATE_TIMING           2u
#define WR_STATE_TRACK            3u
#define WR_STATE_FRAME            4u
#define WR_STATE_DRAIN            5u

/* Record slots */
#define WR_SLOT_BYTES             256u
#define WR_RECORD_HEADER_BYTES    32u
#define WR_PAYLOAD_OFFSET         32u

/* Record word 0 */
#define WR_REC_VALID              (1ull << 0)
#define WR_REC_AIDED              (1ull << 1)
#define WR_REC_STATUS_SHIFT       4
#define WR_REC_CHANNEL_SHIFT      8
#define WR_REC_ANTENNA_SHIFT      13
#define WR_REC_ANTENNA_MASK       (3ull << 13)
#define WR_REC_EPOCH_SHIFT        16
#define WR_REC_SEQUENCE_SHIFT     32
#define WR_REC_NODE_SHIFT         48
#define WR_REC_LENGTH_SHIFT       56

/* Record word 2 */
#define WR_REC_FREQUENCY_SHIFT    0
#define WR_REC_ESN0_SHIFT         32
#define WR_REC_B_SHARE_SHIFT      48
#define WR_REC_B_SHARE_MASK       (0xFFull << 48)
#define WR_REC_FLAG_INVERTED      (1ull << 56)
#define WR_REC_FLAG_IN_PROGRESS   (1ull << 57)
#define WR_REC_FLAG_HAS_PAYLOAD   (1ull << 58)
#define WR_REC_EXPONENT_SHIFT     59

/* Record status codes */
#define WR_RS_DECODED             0u
#define WR_RS_CRC_ERROR           1u
#define WR_RS_HEADER              2u
#define WR_RS_NO_TIMING           3u
#define WR_RS_NO_SYNC             4u
#define WR_RS_LOST_LOCK           5u
#define WR_RS_BUSY                6u
#define WR_RS_ABORTED             7u

#endif
