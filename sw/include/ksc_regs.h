/* Kagu-SCL registers as software sees them: the receive build on APB4 and the
 * transmit build through the receive build's forwarding registers.
 * Written by hand; dv/unit/control/tb_regs_header.sv compares it with the RTL. */

#ifndef KSC_REGS_H
#define KSC_REGS_H

/* ------------------------------------------------------------------------- */
/* Receive build: global registers (APB byte addresses)                      */
/* ------------------------------------------------------------------------- */

#define KSC_RX_REG_ID           0x000u
#define KSC_RX_REG_CTRL         0x004u
#define KSC_RX_REG_PERIOD       0x008u
#define KSC_RX_REG_LATENCY      0x00Cu
#define KSC_RX_REG_ROUND        0x010u
#define KSC_RX_REG_RETRY_BUDGET 0x014u
#define KSC_RX_REG_LANE_CFG     0x018u
#define KSC_RX_REG_LANE_ALLOW   0x01Cu
#define KSC_RX_REG_VOQ_CAP      0x020u
#define KSC_RX_REG_IRQ_STATUS   0x024u
#define KSC_RX_REG_IRQ_ENABLE   0x028u
#define KSC_RX_REG_COMMIT       0x02Cu
#define KSC_RX_REG_LANE_STATUS  0x030u
#define KSC_RX_REG_CYCLE        0x034u
#define KSC_RX_REG_FWD_CFG      0x038u

#define KSC_RX_ID_VALUE 0x4B534331u

/* CTRL */
#define KSC_RX_CTRL_ENABLE_SHIFT 0
#define KSC_RX_CTRL_ENABLE_WIDTH 1
#define KSC_RX_CTRL_ENABLE_MASK  0x00000001u
#define KSC_RX_CTRL_RESET        0x00000000u

/* PERIOD: round period P in cycles, staged */
#define KSC_RX_PERIOD_VALUE_SHIFT 0
#define KSC_RX_PERIOD_VALUE_WIDTH 13
#define KSC_RX_PERIOD_VALUE_MASK  0x00001FFFu
#define KSC_RX_PERIOD_RESET       360u

/* LATENCY: release latency L in cycles, staged */
#define KSC_RX_LATENCY_VALUE_SHIFT 0
#define KSC_RX_LATENCY_VALUE_WIDTH 14
#define KSC_RX_LATENCY_VALUE_MASK  0x00003FFFu
#define KSC_RX_LATENCY_RESET       1024u

/* ROUND: a write gives the next strobe's round, a read the current round */
#define KSC_RX_ROUND_VALUE_SHIFT   0
#define KSC_RX_ROUND_VALUE_WIDTH   16
#define KSC_RX_ROUND_VALUE_MASK    0x0000FFFFu
#define KSC_RX_ROUND_PENDING_SHIFT 16
#define KSC_RX_ROUND_PENDING_WIDTH 1
#define KSC_RX_ROUND_PENDING_MASK  0x00010000u
#define KSC_RX_ROUND_RESET         0x0000FFFFu

/* RETRY_BUDGET: cycles a NAK retry needs */
#define KSC_RX_RETRY_BUDGET_VALUE_SHIFT 0
#define KSC_RX_RETRY_BUDGET_VALUE_WIDTH 16
#define KSC_RX_RETRY_BUDGET_VALUE_MASK  0x0000FFFFu
#define KSC_RX_RETRY_BUDGET_RESET       512u

/* LANE_CFG */
#define KSC_RX_LANE_CFG_BAD_SHIFT     0
#define KSC_RX_LANE_CFG_BAD_WIDTH     4
#define KSC_RX_LANE_CFG_BAD_MASK      0x0000000Fu
#define KSC_RX_LANE_CFG_GOOD_SHIFT    4
#define KSC_RX_LANE_CFG_GOOD_WIDTH    4
#define KSC_RX_LANE_CFG_GOOD_MASK     0x000000F0u
#define KSC_RX_LANE_CFG_INVALID_SHIFT 8
#define KSC_RX_LANE_CFG_INVALID_WIDTH 8
#define KSC_RX_LANE_CFG_INVALID_MASK  0x0000FF00u
#define KSC_RX_LANE_CFG_RESET         0x00004023u

/* LANE_ALLOW and LANE_STATUS: two lane bits per link */
#define KSC_RX_LANE_SHIFT(link)     (2u * (link))
#define KSC_RX_LANE_WIDTH           2
#define KSC_RX_LANE_MASK(link)      (0x3u << KSC_RX_LANE_SHIFT(link))
#define KSC_RX_LANE_ALLOW_RESET(links) ((1u << (2u * (links))) - 1u)
#define KSC_RX_LANE_STATUS_RESET    0x00000000u

/* VOQ_CAP: cells per VOQ */
#define KSC_RX_VOQ_CAP_VALUE_SHIFT 0
#define KSC_RX_VOQ_CAP_VALUE_WIDTH 9
#define KSC_RX_VOQ_CAP_VALUE_MASK  0x000001FFu
#define KSC_RX_VOQ_CAP_RESET       256u

/* IRQ_STATUS (write one to clear) and IRQ_ENABLE */
#define KSC_RX_IRQ_RESTART_SHIFT        0
#define KSC_RX_IRQ_LANE_DOWN_SHIFT      1
#define KSC_RX_IRQ_LANE_UP_SHIFT        2
#define KSC_RX_IRQ_DECODER_FAULT_SHIFT  3
#define KSC_RX_IRQ_FWD_FAIL_SHIFT       4
#define KSC_RX_IRQ_CONFIG_ERROR_SHIFT   5
#define KSC_RX_IRQ_NUMBERING_SHIFT      6
#define KSC_RX_IRQ_WORD_DROP_SHIFT      7
#define KSC_RX_IRQ_REFERENCE_SHIFT      8
#define KSC_RX_IRQ_WIDTH                9
#define KSC_RX_IRQ_MASK                 0x000001FFu
#define KSC_RX_IRQ_STATUS_RESET         0x00000000u
#define KSC_RX_IRQ_ENABLE_RESET         0x00000000u

/* COMMIT: a write gives the switch round, a read shows the last commit */
#define KSC_RX_COMMIT_ROUND_SHIFT   0
#define KSC_RX_COMMIT_ROUND_WIDTH   16
#define KSC_RX_COMMIT_ROUND_MASK    0x0000FFFFu
#define KSC_RX_COMMIT_PENDING_SHIFT 16
#define KSC_RX_COMMIT_PENDING_WIDTH 1
#define KSC_RX_COMMIT_PENDING_MASK  0x00010000u
#define KSC_RX_COMMIT_REFUSED_SHIFT 17
#define KSC_RX_COMMIT_REFUSED_WIDTH 1
#define KSC_RX_COMMIT_REFUSED_MASK  0x00020000u
#define KSC_RX_COMMIT_ACTIVE_SHIFT  18
#define KSC_RX_COMMIT_ACTIVE_WIDTH  1
#define KSC_RX_COMMIT_ACTIVE_MASK   0x00040000u
#define KSC_RX_COMMIT_RESET         0x00000000u

/* CYCLE: free-running cycle counter, counting from 0 after reset */
#define KSC_RX_CYCLE_VALUE_SHIFT 0
#define KSC_RX_CYCLE_VALUE_WIDTH 24
#define KSC_RX_CYCLE_VALUE_MASK  0x00FFFFFFu

/* FWD_CFG */
#define KSC_RX_FWD_CFG_TIMEOUT_SHIFT 0
#define KSC_RX_FWD_CFG_TIMEOUT_WIDTH 16
#define KSC_RX_FWD_CFG_TIMEOUT_MASK  0x0000FFFFu
#define KSC_RX_FWD_CFG_RETRY_SHIFT   16
#define KSC_RX_FWD_CFG_RETRY_WIDTH   4
#define KSC_RX_FWD_CFG_RETRY_MASK    0x000F0000u
#define KSC_RX_FWD_CFG_RESET         0x00031000u

/* ------------------------------------------------------------------------- */
/* Receive build: patch map, staged                                          */
/* ------------------------------------------------------------------------- */

#define KSC_RX_MAP_BASE           0x100u
#define KSC_RX_MAP(link, patch)   (KSC_RX_MAP_BASE + 4u * (16u * (link) + (patch)))
#define KSC_RX_MAP_ENABLE_SHIFT   0
#define KSC_RX_MAP_ENABLE_WIDTH   1
#define KSC_RX_MAP_ENABLE_MASK    0x00000001u
#define KSC_RX_MAP_BITMAP_SHIFT   1
#define KSC_RX_MAP_BITMAP_WIDTH   1
#define KSC_RX_MAP_BITMAP_MASK    0x00000002u
#define KSC_RX_MAP_SLOT_SHIFT     2
#define KSC_RX_MAP_SLOT_WIDTH     4
#define KSC_RX_MAP_SLOT_MASK      0x0000003Cu
#define KSC_RX_MAP_PORT_SHIFT     6
#define KSC_RX_MAP_PORT_WIDTH     3
#define KSC_RX_MAP_PORT_MASK      0x000001C0u
#define KSC_RX_MAP_RESET          0x00000000u

/* ------------------------------------------------------------------------- */
/* Receive build: forwarding queue of each link                              */
/* ------------------------------------------------------------------------- */

#define KSC_RX_FWD_BASE          0x400u
#define KSC_RX_FWD_STRIDE        16u
#define KSC_RX_FWD_DATA(link)    (KSC_RX_FWD_BASE + KSC_RX_FWD_STRIDE * (link) + 0x0u)
#define KSC_RX_FWD_ADDR(link)    (KSC_RX_FWD_BASE + KSC_RX_FWD_STRIDE * (link) + 0x4u)
#define KSC_RX_FWD_STATUS(link)  (KSC_RX_FWD_BASE + KSC_RX_FWD_STRIDE * (link) + 0x8u)
#define KSC_RX_TX_STATUS(link)   (KSC_RX_FWD_BASE + KSC_RX_FWD_STRIDE * (link) + 0xCu)

/* FWD_ADDR: transmit register address */
#define KSC_RX_FWD_ADDR_VALUE_SHIFT 0
#define KSC_RX_FWD_ADDR_VALUE_WIDTH 8
#define KSC_RX_FWD_ADDR_VALUE_MASK  0x000000FFu

/* FWD_STATUS */
#define KSC_RX_FWD_STATUS_BUSY_SHIFT     0
#define KSC_RX_FWD_STATUS_BUSY_WIDTH     1
#define KSC_RX_FWD_STATUS_BUSY_MASK      0x00000001u
#define KSC_RX_FWD_STATUS_ACKED_SHIFT    1
#define KSC_RX_FWD_STATUS_ACKED_WIDTH    1
#define KSC_RX_FWD_STATUS_ACKED_MASK     0x00000002u
#define KSC_RX_FWD_STATUS_FAILED_SHIFT   2
#define KSC_RX_FWD_STATUS_FAILED_WIDTH   1
#define KSC_RX_FWD_STATUS_FAILED_MASK    0x00000004u
#define KSC_RX_FWD_STATUS_REFUSED_SHIFT  3
#define KSC_RX_FWD_STATUS_REFUSED_WIDTH  1
#define KSC_RX_FWD_STATUS_REFUSED_MASK   0x00000008u
#define KSC_RX_FWD_STATUS_TAG_SHIFT      8
#define KSC_RX_FWD_STATUS_TAG_WIDTH      8
#define KSC_RX_FWD_STATUS_TAG_MASK       0x0000FF00u
#define KSC_RX_FWD_STATUS_ATTEMPTS_SHIFT 16
#define KSC_RX_FWD_STATUS_ATTEMPTS_WIDTH 4
#define KSC_RX_FWD_STATUS_ATTEMPTS_MASK  0x000F0000u

/* TX_STATUS: the link's last STATUS payload, byte 0 and bytes 2 and 3 */
#define KSC_RX_TX_STATUS_RESTART_SHIFT   0
#define KSC_RX_TX_STATUS_RESTART_WIDTH   1
#define KSC_RX_TX_STATUS_RESTART_MASK    0x00000001u
#define KSC_RX_TX_STATUS_LOCKED_SHIFT    1
#define KSC_RX_TX_STATUS_LOCKED_WIDTH    1
#define KSC_RX_TX_STATUS_LOCKED_MASK     0x00000002u
#define KSC_RX_TX_STATUS_LANES_SHIFT     2
#define KSC_RX_TX_STATUS_LANES_WIDTH     2
#define KSC_RX_TX_STATUS_LANES_MASK      0x0000000Cu
#define KSC_RX_TX_STATUS_ENABLED_SHIFT   4
#define KSC_RX_TX_STATUS_ENABLED_WIDTH   1
#define KSC_RX_TX_STATUS_ENABLED_MASK    0x00000010u
#define KSC_RX_TX_STATUS_DROPS_SHIFT     16
#define KSC_RX_TX_STATUS_DROPS_WIDTH     16
#define KSC_RX_TX_STATUS_DROPS_MASK      0xFFFF0000u

/* Every forwarding register reads 0 after reset */
#define KSC_RX_FWD_RESET 0x00000000u

/* ------------------------------------------------------------------------- */
/* Receive build: counters, 32 bits, saturating; a write clears              */
/* ------------------------------------------------------------------------- */

#define KSC_RX_LINK_CNT_BASE   0x800u
#define KSC_RX_LINK_CNT_STRIDE 64u
#define KSC_RX_PORT_CNT_BASE   0xC00u
#define KSC_RX_PORT_CNT_STRIDE 32u
#define KSC_RX_LINK_CNT(link, index) \
  (KSC_RX_LINK_CNT_BASE + KSC_RX_LINK_CNT_STRIDE * (link) + 4u * (index))
#define KSC_RX_PORT_CNT(port, index) \
  (KSC_RX_PORT_CNT_BASE + KSC_RX_PORT_CNT_STRIDE * (port) + 4u * (index))
#define KSC_RX_CNT_RESET 0x00000000u

/* Link counter indices */
#define KSC_RX_LCNT_SEGMENTS   0
#define KSC_RX_LCNT_HEADER_BAD 1
#define KSC_RX_LCNT_CRC_BAD    2
#define KSC_RX_LCNT_MISSING    3
#define KSC_RX_LCNT_DUPLICATE  4
#define KSC_RX_LCNT_NAK_SENT   5
#define KSC_RX_LCNT_REPLAY_OK  6
#define KSC_RX_LCNT_NUMBERING  7
#define KSC_RX_LCNT_WINDOW     8
#define KSC_RX_LCNT_OVERFLOW   9
#define KSC_RX_LCNT_LANE_DOWN  10
#define KSC_RX_LCNT_RESTART    11
#define KSC_RX_LCNT_BUFFER     12
#define KSC_RX_LCNT_DISABLED   13
#define KSC_RX_LCNT_PAIR       14
#define KSC_RX_LCNT_REFERENCE  15
#define KSC_RX_LINK_COUNTERS   16

/* Port counter indices */
#define KSC_RX_PCNT_FAULT_CYCLES 0
#define KSC_RX_PCNT_STALL_DROPS  1
#define KSC_RX_PCNT_LATE         2
#define KSC_RX_PCNT_ERASURES     3
#define KSC_RX_PCNT_DELIVERED    4
#define KSC_RX_PCNT_BUDGET       5
#define KSC_RX_PCNT_WORD_DROP    6
#define KSC_RX_PORT_COUNTERS     7

/* ------------------------------------------------------------------------- */
/* Receive build: release records, 4 bits per slot of a release word         */
/* ------------------------------------------------------------------------- */

#define KSC_RX_REC_UNUSED     0u
#define KSC_RX_REC_DATA       1u
#define KSC_RX_REC_DATA_RESET 2u
#define KSC_RX_REC_MISSING    3u
#define KSC_RX_REC_CORRUPTED  4u
#define KSC_RX_REC_DROPPED    5u
#define KSC_RX_REC_READOUT    6u
#define KSC_RX_REC_INCOMPLETE 7u
#define KSC_RX_REC_OVERFLOW   8u
#define KSC_RX_REC_LATE       9u
#define KSC_RX_REC_HISTORY    10u
#define KSC_RX_REC_REFERENCE  11u

/* ------------------------------------------------------------------------- */
/* Transmit build: registers written through FWD_DATA and FWD_ADDR            */
/* ------------------------------------------------------------------------- */

#define KSC_TX_REG_CTRL          0x00u
#define KSC_TX_REG_SEND_DEADLINE 0x01u
#define KSC_TX_REG_RETRY_HORIZON 0x02u
#define KSC_TX_REG_COMMIT        0x04u
#define KSC_TX_REG_KEY_INTERVAL  0x05u
#define KSC_TX_REG_NAK_WAIT      0x06u
#define KSC_TX_REG_PATCH_BASE    0x10u
#define KSC_TX_REG_PATCH_CFG(patch) (KSC_TX_REG_PATCH_BASE + (patch))

/* CTRL */
#define KSC_TX_CTRL_ENABLE_SHIFT 0
#define KSC_TX_CTRL_ENABLE_WIDTH 1
#define KSC_TX_CTRL_ENABLE_MASK  0x00000001u
#define KSC_TX_CTRL_RESET        0x00000000u

/* SEND_DEADLINE and RETRY_HORIZON: cycles after the deadline reference */
#define KSC_TX_SEND_DEADLINE_VALUE_SHIFT 0
#define KSC_TX_SEND_DEADLINE_VALUE_WIDTH 16
#define KSC_TX_SEND_DEADLINE_VALUE_MASK  0x0000FFFFu
#define KSC_TX_SEND_DEADLINE_RESET       965u
#define KSC_TX_SEND_DEADLINE_MAX         965u
#define KSC_TX_RETRY_HORIZON_VALUE_SHIFT 0
#define KSC_TX_RETRY_HORIZON_VALUE_WIDTH 16
#define KSC_TX_RETRY_HORIZON_VALUE_MASK  0x0000FFFFu
#define KSC_TX_RETRY_HORIZON_RESET       0x0000FFFFu

/* COMMIT: switch round of the staged patch configuration */
#define KSC_TX_COMMIT_ROUND_SHIFT 0
#define KSC_TX_COMMIT_ROUND_WIDTH 16
#define KSC_TX_COMMIT_ROUND_MASK  0x0000FFFFu
#define KSC_TX_COMMIT_RESET       0x00000000u

/* KEY_INTERVAL: pair-coded rounds of a patch in a row, 1 to 15; 0 is refused */
#define KSC_TX_KEY_INTERVAL_VALUE_SHIFT 0
#define KSC_TX_KEY_INTERVAL_VALUE_WIDTH 4
#define KSC_TX_KEY_INTERVAL_VALUE_MASK  0x0000000Fu
#define KSC_TX_KEY_INTERVAL_RESET       8u

/* NAK_WAIT: cycles from the end of a patch's original until it may pair again */
#define KSC_TX_NAK_WAIT_VALUE_SHIFT 0
#define KSC_TX_NAK_WAIT_VALUE_WIDTH 16
#define KSC_TX_NAK_WAIT_VALUE_MASK  0x0000FFFFu
#define KSC_TX_NAK_WAIT_RESET       1024u

/* PATCH_CFG, staged */
#define KSC_TX_PATCH_ENABLE_SHIFT        0
#define KSC_TX_PATCH_ENABLE_WIDTH        1
#define KSC_TX_PATCH_ENABLE_MASK         0x00000001u
#define KSC_TX_PATCH_DISTANCE_SHIFT      1
#define KSC_TX_PATCH_DISTANCE_WIDTH      4
#define KSC_TX_PATCH_DISTANCE_MASK       0x0000001Eu
#define KSC_TX_PATCH_MODE_SHIFT          5
#define KSC_TX_PATCH_MODE_WIDTH          2
#define KSC_TX_PATCH_MODE_MASK           0x00000060u
#define KSC_TX_PATCH_HISTORY_RESET_SHIFT 7
#define KSC_TX_PATCH_HISTORY_RESET_WIDTH 1
#define KSC_TX_PATCH_HISTORY_RESET_MASK  0x00000080u
#define KSC_TX_PATCH_PAIR_SHIFT          8
#define KSC_TX_PATCH_PAIR_WIDTH          2
#define KSC_TX_PATCH_PAIR_MASK           0x00000300u
#define KSC_TX_PATCH_CFG_RESET           0x00000000u

/* Compression modes */
#define KSC_TX_MODE_AUTO   0u
#define KSC_TX_MODE_RAW    1u
#define KSC_TX_MODE_SPARSE 2u
#define KSC_TX_MODE_RICE   3u

/* Pair modes */
#define KSC_TX_PAIR_OFF    0u
#define KSC_TX_PAIR_AUTO   1u
#define KSC_TX_PAIR_ALWAYS 2u

/* WRITE_ACK status; anything but DONE sets the refused bit of FWD_STATUS */
#define KSC_TX_ACK_DONE    0u
#define KSC_TX_ACK_UNKNOWN 1u
#define KSC_TX_ACK_REFUSED 2u
#define KSC_TX_ACK_VALUE_REFUSED 3u

#endif /* KSC_REGS_H */
