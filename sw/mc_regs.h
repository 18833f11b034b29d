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

#define MC_COUNTS             16u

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
#define MC_ERR_LOG_VALID      (1u << 31)
#define MC_ERR_LOG_INDEX_MASK 0x0000000Fu

// Field widths of the settings
#define MC_REPLAY_TIMER_MASK      0x0000FFFFu
#define MC_NAK_TIMER_MASK         0x0000FFFFu
#define MC_REPLAY_LIMIT_MASK      0x000000FFu
#define MC_TRAIN_TIMEOUT_MASK     0x00FFFFFFu
#define MC_SHARE_SHIFT_MASK       0x0000000Fu
#define MC_RELEASE_IDLE_MASK      0x0000FFFFu
#define MC_RELEASE_FLOOR_MASK     0x00000FFFu
#define MC_MARKER_ERR_LIMIT_MASK  0x000000FFu
#define MC_CHAN_SEL_MASK          0x000000FFu
#define MC_CHAN_RESV_MASK         0x00000FFFu
#define MC_CHAN_CAP_MASK          0x00000FFFu
#define MC_CHAN_QUANTUM_MASK      0x0000FFFFu
#define MC_CHAN_QUOTA_MASK        0x000003FFu

// =============================================================================
// Events (bit of INT_STATUS and INT_ENABLE, index of COUNT and ERR_LOG)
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

#define MC_EV_ERRORS          0x3F18u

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
#define MC_RELEASE_IDLE_RESET       1024u
#define MC_RELEASE_FLOOR_RESET      16u
#define MC_MARKER_ERR_LIMIT_RESET   4u
#define MC_CHAN_RESV_RESET          4u
#define MC_CHAN_CAP_RESET           512u
#define MC_CHAN_QUANTUM_RESET       256u
#define MC_CHAN_QUOTA_RESET         512u

#endif
