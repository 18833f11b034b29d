// =============================================================================
// mc_regs.h : Maratea-C2C register offsets, fields and reset values
// =============================================================================

#ifndef MC_REGS_H
#define MC_REGS_H

// =============================================================================
// Offsets
// =============================================================================

#define MC_ID                 0x000u
#define MC_VERSION            0x004u
#define MC_CTRL               0x008u
#define MC_STATUS             0x00Cu
#define MC_LANE_MAP           0x010u
#define MC_INT_STATUS         0x014u
#define MC_INT_ENABLE         0x018u
#define MC_ERR_LOG            0x01Cu
#define MC_REPLAY_TIMER       0x020u
#define MC_NAK_TIMER          0x024u
#define MC_REPLAY_LIMIT       0x028u
#define MC_TRAIN_TIMEOUT      0x02Cu
#define MC_SHARE_SHIFT        0x030u
#define MC_RELEASE_IDLE       0x034u
#define MC_RELEASE_FLOOR      0x038u
#define MC_MARKER_ERR_LIMIT   0x03Cu
#define MC_COUNT(i)           (0x040u + 4u * (unsigned)(i))
#define MC_CHAN_SEL           0x080u
#define MC_CHAN_RESV          0x084u
#define MC_CHAN_CAP           0x088u
#define MC_CHAN_QUANTUM       0x08Cu
#define MC_CHAN_QUOTA         0x090u
#define MC_ERR_INFO           0x094u
#define MC_COUNT_HI           0x098u
#define MC_TX_SHARE_SHIFT     0x09Cu
#define MC_STAT_SEL           0x0C0u
#define MC_STAT_LO            0x0C4u
#define MC_STAT_HI            0x0C8u
#define MC_STAT_CLEAR         0x0CCu

// Link counters 0 to 15 sit at 0x040, counters 16 and 17 at 0x0A0
#define MC_COUNT_ANY(i)       ((unsigned)(i) < 16u ? MC_COUNT(i) : (0x0A0u + 4u * ((unsigned)(i) - 16u)))

#define MC_COUNTS             18u

// =============================================================================
// Fields
// =============================================================================

// CTRL
#define MC_CTRL_LINK_EN       (1u << 0)
#define MC_CTRL_RETRAIN       (1u << 1)

// STATUS
#define MC_STATUS_STATE_SHIFT     0u
#define MC_STATUS_STATE_MASK      0x00000007u
#define MC_STATUS_TX_WIDTH_SHIFT  4u
#define MC_STATUS_TX_WIDTH_MASK   0x00000030u
#define MC_STATUS_RX_WIDTH_SHIFT  6u
#define MC_STATUS_RX_WIDTH_MASK   0x000000C0u
#define MC_STATUS_TX_LANES_SHIFT  8u
#define MC_STATUS_TX_LANES_MASK   0x0000FF00u
#define MC_STATUS_RX_LANES_SHIFT  16u
#define MC_STATUS_RX_LANES_MASK   0x00FF0000u

// STATUS.STATE
#define MC_STATE_RESET        0u
#define MC_STATE_WAIT_PHY     1u
#define MC_STATE_DISCOVER     2u
#define MC_STATE_EXCHANGE     3u
#define MC_STATE_ACTIVE       4u
#define MC_STATE_RETRAIN      5u
#define MC_STATE_DOWN         6u

// STATUS.TX_WIDTH and RX_WIDTH
#define MC_WIDTH_NONE         0u
#define MC_WIDTH_X2           1u
#define MC_WIDTH_X4           2u
#define MC_WIDTH_X8           3u

// LANE_MAP: logical lane of physical lane i
#define MC_LANE_MAP_LANE(value, i)  (((value) >> (3u * (unsigned)(i))) & 0x7u)

// ERR_LOG
#define MC_ERR_LOG_VALID          (1u << 31)
#define MC_ERR_LOG_KIND_SHIFT     24u
#define MC_ERR_LOG_KIND_MASK      0x07000000u
#define MC_ERR_LOG_MORE_MASK      0x0000FFFFu

// ERR_INFO
#define MC_ERR_INFO_CHANNEL_MASK  0x000000FFu
#define MC_ERR_INFO_CHANNEL_VALID (1u << 8)
#define MC_ERR_INFO_SEQ_SHIFT     16u
#define MC_ERR_INFO_SEQ_MASK      0x03FF0000u
#define MC_ERR_INFO_SEQ_VALID     (1u << 31)

// COUNT_HI
#define MC_COUNT_HI_MASK          0x0000FFFFu

// STAT_SEL
#define MC_STAT_SEL_CHANNEL_MASK  0x000000FFu
#define MC_STAT_SEL_COUNTER_SHIFT 8u
#define MC_STAT_SEL_COUNTER_MASK  0x00000700u
#define MC_STAT_SEL_CLEAR_ON_READ (1u << 16)

// STAT_CLEAR
#define MC_STAT_CLEAR_CHANNEL_MASK 0x000000FFu
#define MC_STAT_CLEAR_ALL          (1u << 8)

// Channel statistics counters (STAT_SEL.COUNTER) and their widths
#define MC_STAT_TX_PACKETS    0u
#define MC_STAT_TX_BYTES      1u
#define MC_STAT_RX_PACKETS    2u
#define MC_STAT_RX_BYTES      3u
#define MC_STAT_RX_ABORTS     4u
#define MC_STAT_COUNTERS      5u
#define MC_STAT_PACKETS_BITS  48u
#define MC_STAT_BYTES_BITS    56u

// Field widths of the settings
#define MC_REPLAY_TIMER_MASK      0x0000FFFFu
#define MC_NAK_TIMER_MASK         0x0000FFFFu
#define MC_REPLAY_LIMIT_MASK      0x000000FFu
#define MC_TRAIN_TIMEOUT_MASK     0x00FFFFFFu
#define MC_SHARE_SHIFT_MASK       0x0000000Fu
#define MC_TX_SHARE_SHIFT_MASK    0x0000000Fu
#define MC_RELEASE_IDLE_MASK      0x0000FFFFu
#define MC_RELEASE_FLOOR_MASK     0x00000FFFu
#define MC_MARKER_ERR_LIMIT_MASK  0x000000FFu
#define MC_CHAN_SEL_MASK          0x000000FFu
#define MC_CHAN_RESV_MASK         0x00000FFFu
#define MC_CHAN_CAP_MASK          0x00000FFFu
#define MC_CHAN_QUANTUM_MASK      0x0000FFFFu
#define MC_CHAN_QUOTA_MASK        0x000003FFu

// =============================================================================
// Link counters (index of COUNT)
// =============================================================================

#define MC_EV_FLIT_TX         0u
#define MC_EV_DATA_TX         1u
#define MC_EV_FLIT_RX         2u
#define MC_EV_CRC_ERR         3u
#define MC_EV_SEQ_ERR         4u
#define MC_EV_NAK_TX          5u
#define MC_EV_NAK_RX          6u
#define MC_EV_REPLAY          7u
#define MC_EV_REPLAY_LIMIT    8u
#define MC_EV_RETRAIN         9u
#define MC_EV_REC_DROP        10u
#define MC_EV_MARKER_ERR      11u
#define MC_EV_TKEEP_ERR       12u
#define MC_EV_TRAIN_TIMEOUT   13u
#define MC_EV_LINK_UP         14u
#define MC_EV_LINK_DOWN       15u
#define MC_EV_DATA_RX         16u
#define MC_EV_DEGRADE         17u

// Counters 48 bits wide that wrap, the others are 32 bits and saturate
#define MC_EV_TRAFFIC         0x10007u

// =============================================================================
// Interrupt sources (bit of INT_STATUS and INT_ENABLE, KIND of ERR_LOG)
// =============================================================================

#define MC_INT_CRC_ERR        0u
#define MC_INT_SEQ_ERR        1u
#define MC_INT_REC_DROP       2u
#define MC_INT_MARKER_ERR     3u
#define MC_INT_TKEEP_ERR      4u
#define MC_INT_TRAIN_TIMEOUT  5u
#define MC_INT_LINK_UP        6u
#define MC_INT_LINK_DOWN      7u
#define MC_INT_RETRAIN        8u
#define MC_INT_DEGRADE        9u
#define MC_INT_REPLAY_LIMIT   10u

#define MC_INT_SOURCES        11u
#define MC_INT_MASK           0x000007FFu
#define MC_INT_ERRORS         0x0000003Fu

// =============================================================================
// Reset values
// =============================================================================

#define MC_ID_VALUE                 0x4D433243u
#define MC_VERSION_VALUE            0x00010000u
#define MC_CTRL_RESET               0x00000001u
#define MC_REPLAY_TIMER_RESET       640u
#define MC_NAK_TIMER_RESET          512u
#define MC_REPLAY_LIMIT_RESET       8u
#define MC_TRAIN_TIMEOUT_RESET      65536u
#define MC_SHARE_SHIFT_RESET        0u
#define MC_TX_SHARE_SHIFT_RESET     2u
#define MC_RELEASE_IDLE_RESET       1024u
#define MC_RELEASE_FLOOR_RESET      16u
#define MC_MARKER_ERR_LIMIT_RESET   4u
#define MC_CHAN_RESV_RESET          4u
#define MC_CHAN_CAP_RESET           512u
#define MC_CHAN_QUANTUM_RESET       256u
#define MC_CHAN_QUANTUM_MIN         68u
#define MC_CHAN_QUOTA_RESET         512u

#endif
