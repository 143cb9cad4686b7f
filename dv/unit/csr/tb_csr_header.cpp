// Register header constants, looked up by name for the register test
#include <cstdint>
#include <cstring>

#include "../../../include/mly_regs.h"

namespace {

struct Entry {
  const char *name;
  long value;
};

const Entry registers[] = {
    {"ID", MLY_REG_ID},
    {"VERSION", MLY_REG_VERSION},
    {"CTRL", MLY_REG_CTRL},
    {"STATUS", MLY_REG_STATUS},
    {"TABLE_LOG2", MLY_REG_TABLE_LOG2},
    {"QUEUE_COUNT", MLY_REG_QUEUE_COUNT},
    {"MODE", MLY_REG_MODE},
    {"DEFAULT_BYTE_LIMIT", MLY_REG_DEFAULT_BYTE_LIMIT},
    {"TIME_SHIFT", MLY_REG_TIME_SHIFT},
    {"IDLE_TIMEOUT", MLY_REG_IDLE_TIMEOUT},
    {"CLOSED_TIMEOUT", MLY_REG_CLOSED_TIMEOUT},
    {"HOLE_TIMEOUT", MLY_REG_HOLE_TIMEOUT},
    {"HO_TIMEOUT", MLY_REG_HO_TIMEOUT},
    {"HO_SYNACK_FLOOR", MLY_REG_HO_SYNACK_FLOOR},
    {"HO_STEP0", MLY_REG_HO_STEP(0)},
    {"HO_STEP1", MLY_REG_HO_STEP(1)},
    {"HO_STEP2", MLY_REG_HO_STEP(2)},
    {"HO_STEP3", MLY_REG_HO_STEP(3)},
    {"QUOTA_FLOW", MLY_REG_QUOTA_FLOW},
    {"QUOTA_PREFIX", MLY_REG_QUOTA_PREFIX},
    {"PREFIX_LEN", MLY_REG_PREFIX_LEN},
    {"LOW_WATER", MLY_REG_LOW_WATER},
    {"WALK_INTERVAL", MLY_REG_WALK_INTERVAL},
    {"QUEUE_MARK", MLY_REG_QUEUE_MARK},
    {"QUEUE_CELL_LIMIT", MLY_REG_QUEUE_CELL_LIMIT},
    {"TOTAL_CELL_LIMIT", MLY_REG_TOTAL_CELL_LIMIT},
    {"OOO_SHARE", MLY_REG_OOO_SHARE},
    {"H1_KEY0", MLY_REG_H1_KEY(0)},
    {"H1_KEY1", MLY_REG_H1_KEY(1)},
    {"H1_KEY2", MLY_REG_H1_KEY(2)},
    {"H1_KEY3", MLY_REG_H1_KEY(3)},
    {"H2_KEY0", MLY_REG_H2_KEY(0)},
    {"H2_KEY1", MLY_REG_H2_KEY(1)},
    {"H2_KEY2", MLY_REG_H2_KEY(2)},
    {"H2_KEY3", MLY_REG_H2_KEY(3)},
    {"HO_OCCUPANCY", MLY_REG_HO_OCCUPANCY},
    {"FREE_BLOCKS", MLY_REG_FREE_BLOCKS},
    {"IFT_USED", MLY_REG_IFT_USED},
    {"OOO_HELD", MLY_REG_OOO_HELD},
};

const Entry counters[] = {
    {"CNT_RX0_FRAMES", MLY_CNT_RX0_FRAMES},
    {"CNT_RX1_FRAMES", MLY_CNT_RX1_FRAMES},
    {"CNT_RX_FCS", MLY_CNT_RX_FCS},
    {"CNT_RX_TRUNC", MLY_CNT_RX_TRUNC},
    {"CNT_RX_OVERSIZE", MLY_CNT_RX_OVERSIZE},
    {"CNT_RX_RUNT", MLY_CNT_RX_RUNT},
    {"CNT_RX_ETHERTYPE", MLY_CNT_RX_ETHERTYPE},
    {"CNT_RX_IP_VERSION", MLY_CNT_RX_IP_VERSION},
    {"CNT_RX_IHL", MLY_CNT_RX_IHL},
    {"CNT_RX_IP_LEN", MLY_CNT_RX_IP_LEN},
    {"CNT_RX_IP_CSUM", MLY_CNT_RX_IP_CSUM},
    {"CNT_RX_FRAGMENT", MLY_CNT_RX_FRAGMENT},
    {"CNT_RX_CHAIN", MLY_CNT_RX_CHAIN},
    {"CNT_RX_TCP_DOFF", MLY_CNT_RX_TCP_DOFF},
    {"CNT_RX_TCP_OPT", MLY_CNT_RX_TCP_OPT},
    {"CNT_RX_UDP_LEN", MLY_CNT_RX_UDP_LEN},
    {"CNT_RX_L4_CSUM", MLY_CNT_RX_L4_CSUM},
    {"CNT_RX_PROTO", MLY_CNT_RX_PROTO},
    {"CNT_RX_DISABLED", MLY_CNT_RX_DISABLED},
    {"CNT_HO_EVICT_SYN", MLY_CNT_HO_EVICT_SYN},
    {"CNT_HO_EVICT_SYNACK", MLY_CNT_HO_EVICT_SYNACK},
    {"CNT_HO_EXPIRED", MLY_CNT_HO_EXPIRED},
    {"CNT_HO_PROMOTED", MLY_CNT_HO_PROMOTED},
    {"CNT_TAB_INSERT", MLY_CNT_TAB_INSERT},
    {"CNT_TAB_INSERT_FAIL", MLY_CNT_TAB_INSERT_FAIL},
    {"CNT_TAB_REPLACED", MLY_CNT_TAB_REPLACED},
    {"CNT_UNTRACKED", MLY_CNT_UNTRACKED},
    {"CNT_MEM_RD_ERR", MLY_CNT_MEM_RD_ERR},
    {"CNT_MEM_WR_ERR", MLY_CNT_MEM_WR_ERR},
    {"CNT_PARKED_DROP", MLY_CNT_PARKED_DROP},
    {"CNT_OOW_RST", MLY_CNT_OOW_RST},
    {"CNT_OOW_FIN", MLY_CNT_OOW_FIN},
    {"CNT_OOW_DATA", MLY_CNT_OOW_DATA},
    {"CNT_RETRANS_TRIM", MLY_CNT_RETRANS_TRIM},
    {"CNT_OOO_SEGMENTS", MLY_CNT_OOO_SEGMENTS},
    {"CNT_OOO_DROP", MLY_CNT_OOO_DROP},
    {"CNT_QUOTA_DROP", MLY_CNT_QUOTA_DROP},
    {"CNT_RANGE_DROP", MLY_CNT_RANGE_DROP},
    {"CNT_CONFLICT", MLY_CNT_CONFLICT},
    {"CNT_GAP_RECORDS", MLY_CNT_GAP_RECORDS},
    {"CNT_QUEUE_SKIP", MLY_CNT_QUEUE_SKIP},
    {"CNT_ACTION_DROP", MLY_CNT_ACTION_DROP},
    {"CNT_EVT_DROP", MLY_CNT_EVT_DROP},
    {"CNT_FLOW_END", MLY_CNT_FLOW_END},
    {"CNT_REUSED_PORTS", MLY_CNT_REUSED_PORTS},
    {"CNT_SEG_ALLOC_FAIL", MLY_CNT_SEG_ALLOC_FAIL},
    {"CNT_SEG_FLOW_QUOTA", MLY_CNT_SEG_FLOW_QUOTA},
    {"CNT_SEG_PREFIX_QUOTA", MLY_CNT_SEG_PREFIX_QUOTA},
    {"CNT_SEG_EVICT", MLY_CNT_SEG_EVICT},
    {"CNT_SEG_RD_ERR", MLY_CNT_SEG_RD_ERR},
    {"CNT_SEG_WR_ERR", MLY_CNT_SEG_WR_ERR},
    {"CNT_HOLE_EXPIRED", MLY_CNT_HOLE_EXPIRED},
    {"CNT_END_FIN", MLY_CNT_END_FIN},
    {"CNT_END_RST", MLY_CNT_END_RST},
    {"CNT_END_IDLE", MLY_CNT_END_IDLE},
    {"CNT_END_HOST", MLY_CNT_END_HOST},
    {"CNT_END_REPLACED", MLY_CNT_END_REPLACED},
    {"CNT_END_WRITE_ERR", MLY_CNT_END_WRITE_ERR},
    {"CNT_BAD_PLACE_FULL", MLY_CNT_BAD_PLACE_FULL},
    {"CNT_OOO_SHARE_DROP", MLY_CNT_OOO_SHARE_DROP},
    {"CNT_CMP_SKIP", MLY_CNT_CMP_SKIP},
};

long lookup(const Entry *table, size_t count, const char *name) {
  for (size_t i = 0; i < count; i++) {
    if (std::strcmp(table[i].name, name) == 0) {
      return table[i].value;
    }
  }
  return -1;
}

}  // namespace

extern "C" int mly_header_register(const char *name) {
  return static_cast<int>(lookup(registers, sizeof registers / sizeof registers[0], name));
}

extern "C" int mly_header_counter(const char *name) {
  return static_cast<int>(lookup(counters, sizeof counters / sizeof counters[0], name));
}

extern "C" int mly_header_counter_count(void) { return MLY_NUM_COUNTERS; }

// The helper composes the two words of a counter in a plain word array
extern "C" int mly_header_helper_ok(void) {
  static uint32_t window[0x600 / 4];
  const unsigned counter = 5;
  window[MLY_REG_COUNTER(counter) / 4] = 0x89ABCDEFu;
  window[MLY_REG_COUNTER(counter) / 4 + 1] = 0x01234567u;
  return mly_read_counter(window, counter) == 0x0123456789ABCDEFull;
}
