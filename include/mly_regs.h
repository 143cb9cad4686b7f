/* Malayaite-SFE register map: byte offsets from the block's APB base */
#ifndef MLY_REGS_H
#define MLY_REGS_H

#include <stdint.h>

#define MLY_ID_VALUE      0x4D4C5953u
#define MLY_VERSION_VALUE 0x00010000u

/* Identification and control */
#define MLY_REG_ID                0x000u
#define MLY_REG_VERSION           0x004u
#define MLY_REG_CTRL              0x008u
#define MLY_REG_STATUS            0x00Cu

#define MLY_CTRL_DP_ENABLE        (1u << 0)
#define MLY_CTRL_INIT_START       (1u << 1)
#define MLY_CTRL_FLUSH_START      (1u << 2)
#define MLY_CTRL_CNT_CLEAR        (1u << 3)

#define MLY_STATUS_INIT_DONE      (1u << 0)
#define MLY_STATUS_INIT_BUSY      (1u << 1)
#define MLY_STATUS_FLUSH_BUSY     (1u << 2)
#define MLY_STATUS_DP_ENABLED     (1u << 3)
#define MLY_STATUS_TAB_BAD_FULL   (1u << 4)

/* Sizes, writable only while the datapath is disabled */
#define MLY_REG_TABLE_LOG2        0x010u
#define MLY_REG_QUEUE_COUNT       0x014u

#define MLY_TABLE_LOG2_MIN        4u
#define MLY_TABLE_LOG2_MAX        22u
#define MLY_QUEUE_COUNT_MIN       1u
#define MLY_QUEUE_COUNT_MAX       16u

/* Modes */
#define MLY_REG_MODE              0x018u
#define MLY_REG_DEFAULT_BYTE_LIMIT 0x01Cu
#define MLY_REG_TIME_SHIFT        0x020u

#define MLY_MODE_DEFAULT_ACTION_SHIFT 0
#define MLY_MODE_DEFAULT_ACTION_MASK  (3u << 0)
#define MLY_MODE_OVERLAP_LAST_WINS    (1u << 2)
#define MLY_MODE_PICKUP_EN            (1u << 3)
#define MLY_MODE_CSUM_ENFORCE         (1u << 4)
#define MLY_MODE_EXC_MALFORMED_EN     (1u << 5)
#define MLY_MODE_EXC_OTHER_EN         (1u << 6)

#define MLY_ACTION_REASSEMBLE     0u
#define MLY_ACTION_HEADERS        1u
#define MLY_ACTION_BYPASS         2u
#define MLY_ACTION_DROP           3u

/* Timeouts, in record-time units */
#define MLY_REG_IDLE_TIMEOUT      0x024u
#define MLY_REG_CLOSED_TIMEOUT    0x028u
#define MLY_REG_HOLE_TIMEOUT      0x02Cu
#define MLY_REG_HO_TIMEOUT        0x030u
#define MLY_REG_HO_SYNACK_FLOOR   0x034u
#define MLY_REG_HO_STEP(n)        (0x038u + 4u * (n))

#define MLY_HO_STEP_THRESHOLD_SHIFT 0
#define MLY_HO_STEP_THRESHOLD_MASK  0x0000FFFFu
#define MLY_HO_STEP_SHIFT_SHIFT     16
#define MLY_HO_STEP_SHIFT_MASK      0x001F0000u

/* Segment buffer */
#define MLY_REG_QUOTA_FLOW        0x048u
#define MLY_REG_QUOTA_PREFIX      0x04Cu
#define MLY_REG_PREFIX_LEN        0x050u
#define MLY_REG_LOW_WATER         0x054u

#define MLY_PREFIX_LEN_V4_SHIFT   0
#define MLY_PREFIX_LEN_V4_MASK    0x0000003Fu
#define MLY_PREFIX_LEN_V6_SHIFT   8
#define MLY_PREFIX_LEN_V6_MASK    0x00007F00u

/* Aging and output */
#define MLY_REG_WALK_INTERVAL     0x058u
#define MLY_REG_QUEUE_MARK        0x05Cu
#define MLY_REG_QUEUE_CELL_LIMIT  0x060u
#define MLY_REG_TOTAL_CELL_LIMIT  0x064u

/* Share of the out-of-order path */
#define MLY_REG_OOO_SHARE         0x068u
#define MLY_OOO_SHARE_ENTRIES_MASK 0x000001FFu
#define MLY_OOO_SHARE_CELLS_SHIFT 16
#define MLY_OOO_SHARE_CELLS_MASK  0x07FF0000u

/* Hash keys, word 0 holds key bits [31:0] */
#define MLY_REG_H1_KEY(n)         (0x080u + 4u * (n))
#define MLY_REG_H2_KEY(n)         (0x090u + 4u * (n))

/* Status */
#define MLY_REG_HO_OCCUPANCY      0x0C0u
#define MLY_REG_FREE_BLOCKS       0x0C4u
#define MLY_REG_IFT_USED          0x0C8u
#define MLY_REG_OOO_HELD          0x0CCu

/* Counters, 64 bits each: low word at the counter's offset, high word 4 bytes above */
#define MLY_REG_COUNTER(n)        (0x400u + 8u * (n))

enum mly_counter {
  MLY_CNT_RX0_FRAMES = 0,
  MLY_CNT_RX1_FRAMES,
  MLY_CNT_RX_FCS,
  MLY_CNT_RX_TRUNC,
  MLY_CNT_RX_OVERSIZE,
  MLY_CNT_RX_RUNT,
  MLY_CNT_RX_ETHERTYPE,
  MLY_CNT_RX_IP_VERSION,
  MLY_CNT_RX_IHL,
  MLY_CNT_RX_IP_LEN,
  MLY_CNT_RX_IP_CSUM,
  MLY_CNT_RX_FRAGMENT,
  MLY_CNT_RX_CHAIN,
  MLY_CNT_RX_TCP_DOFF,
  MLY_CNT_RX_TCP_OPT,
  MLY_CNT_RX_UDP_LEN,
  MLY_CNT_RX_L4_CSUM,
  MLY_CNT_RX_PROTO,
  MLY_CNT_RX_DISABLED,
  MLY_CNT_HO_EVICT_SYN,
  MLY_CNT_HO_EVICT_SYNACK,
  MLY_CNT_HO_EXPIRED,
  MLY_CNT_HO_PROMOTED,
  MLY_CNT_TAB_INSERT,
  MLY_CNT_TAB_INSERT_FAIL,
  MLY_CNT_TAB_REPLACED,
  MLY_CNT_UNTRACKED,
  MLY_CNT_MEM_RD_ERR,
  MLY_CNT_MEM_WR_ERR,
  MLY_CNT_PARKED_DROP,
  MLY_CNT_OOW_RST,
  MLY_CNT_OOW_FIN,
  MLY_CNT_OOW_DATA,
  MLY_CNT_RETRANS_TRIM,
  MLY_CNT_OOO_SEGMENTS,
  MLY_CNT_OOO_DROP,
  MLY_CNT_QUOTA_DROP,
  MLY_CNT_RANGE_DROP,
  MLY_CNT_CONFLICT,
  MLY_CNT_GAP_RECORDS,
  MLY_CNT_QUEUE_SKIP,
  MLY_CNT_ACTION_DROP,
  MLY_CNT_EVT_DROP,
  MLY_CNT_FLOW_END,
  MLY_CNT_REUSED_PORTS,
  MLY_CNT_SEG_ALLOC_FAIL,
  MLY_CNT_SEG_FLOW_QUOTA,
  MLY_CNT_SEG_PREFIX_QUOTA,
  MLY_CNT_SEG_EVICT,
  MLY_CNT_SEG_RD_ERR,
  MLY_CNT_SEG_WR_ERR,
  MLY_CNT_HOLE_EXPIRED,
  MLY_CNT_END_FIN,
  MLY_CNT_END_RST,
  MLY_CNT_END_IDLE,
  MLY_CNT_END_HOST,
  MLY_CNT_END_REPLACED,
  MLY_CNT_END_WRITE_ERR,
  MLY_CNT_BAD_PLACE_FULL,
  MLY_CNT_OOO_SHARE_DROP,
  MLY_CNT_CMP_SKIP,
  MLY_NUM_COUNTERS
};

/*
 * Reads one counter as a 64-bit value. The low word must be read first: that read latches the
 * counter's high word, and the following read of the high word returns the latched copy.
 */
static inline uint64_t mly_read_counter(volatile const uint32_t *base, unsigned counter)
{
  uint32_t low = base[MLY_REG_COUNTER(counter) / 4u];
  uint32_t high = base[(MLY_REG_COUNTER(counter) + 4u) / 4u];
  return ((uint64_t)high << 32) | low;
}

#endif
