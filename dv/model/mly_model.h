/* Transaction-level reference model of Malayaite-SFE */
#ifndef MLY_MODEL_H
#define MLY_MODEL_H

#include <stddef.h>
#include <stdint.h>

#include "mly_regs.h"

#ifdef __cplusplus
extern "C" {
#endif

#define MLY_NUM_QUEUES 16
#define MLY_MAX_FRAME 2048
#define MLY_EXC_BYTES 128
#define MLY_MAX_RANGES 8
/* A flow record's byte counts are 34 bits and wrap */
#define MLY_REC_BYTES_MASK ((1ull << 34) - 1)
#define MLY_HO_SETS 16384
#define MLY_HO_WAYS 4
#define MLY_CACHE_SETS 1024
#define MLY_CACHE_WAYS 4

/* Record types */
enum { MLY_REC_DATA = 0, MLY_REC_GAP = 1, MLY_REC_HEADER = 2, MLY_REC_EXCEPTION = 3 };

/* Record flags, bit positions in out_hdr_t.flags */
enum {
  MLY_FLAG_UNTRACKED = 0x01,
  MLY_FLAG_CONFLICT = 0x02,
  MLY_FLAG_FLOW_END = 0x04,
  MLY_FLAG_FLOW_START = 0x08,
  MLY_FLAG_PICKUP = 0x10,
  MLY_FLAG_UDP = 0x20,
  MLY_FLAG_RST = 0x40,
  MLY_FLAG_FIN = 0x80
};

/* Parser error classes, lowest value wins */
enum {
  MLY_PERR_NONE = 0,
  MLY_PERR_FCS,
  MLY_PERR_TRUNC,
  MLY_PERR_OVERSIZE,
  MLY_PERR_RUNT,
  MLY_PERR_ETHERTYPE,
  MLY_PERR_IP_VERSION,
  MLY_PERR_IHL,
  MLY_PERR_IP_LEN,
  MLY_PERR_IP_CSUM,
  MLY_PERR_FRAGMENT,
  MLY_PERR_CHAIN,
  MLY_PERR_TCP_DOFF,
  MLY_PERR_TCP_OPT,
  MLY_PERR_UDP_LEN,
  MLY_PERR_L4_CSUM,
  MLY_PERR_PROTO
};

enum { MLY_ACT_REASSEMBLE = 0, MLY_ACT_HEADERS = 1, MLY_ACT_BYPASS = 2, MLY_ACT_DROP = 3 };

enum {
  MLY_EVT_FLOW_END = 1,
  MLY_EVT_CONFLICT = 2,
  MLY_EVT_ANOMALY = 3,
  MLY_EVT_QUERY = 4,
  MLY_EVT_CMD_DONE = 5,
  MLY_EVT_QUEUE_OVERFLOW = 6,
  MLY_EVT_MEM_ERROR = 7
};

enum {
  MLY_END_NONE = 0,
  MLY_END_FIN,
  MLY_END_RST,
  MLY_END_IDLE,
  MLY_END_HOST,
  MLY_END_REPLACED,
  MLY_END_WRITE_ERR,
  MLY_END_REUSED
};

/* Anomaly flag bits */
enum {
  MLY_ANOM_OOW_RST = 0,
  MLY_ANOM_OOW_FIN,
  MLY_ANOM_OOW_DATA,
  MLY_ANOM_CONFLICT,
  MLY_ANOM_QUOTA,
  MLY_ANOM_GAP,
  MLY_ANOM_WRITE_ERR,
  MLY_ANOM_REUSED
};

/* Counter numbers (MLY_CNT_*, MLY_NUM_COUNTERS) come from the register header */
/* Canonical flow key; addresses are 128-bit big-endian, IPv4 in bytes 12..15 */
typedef struct {
  int ipv6;
  uint8_t addr_lo[16];
  uint8_t addr_hi[16];
  uint16_t port_lo;
  uint16_t port_hi;
  uint8_t proto;
  uint16_t vid;
} mly_key_t;

/* Record header, fields of out_hdr_t */
typedef struct {
  unsigned rtype;
  uint32_t flow_id;
  unsigned dir;
  uint64_t offset;
  uint32_t len;
  uint64_t ts;
  unsigned flags;
  unsigned err;
} mly_hdr_t;

typedef struct {
  unsigned etype;
  unsigned tag;
  unsigned status;
  unsigned reason;
  unsigned dir;
  uint32_t flow_id;
  unsigned anomalies;
  uint64_t offset;
  uint32_t len;
  uint32_t pkts[2];
  uint64_t bytes[2];
} mly_event_t;

typedef struct {
  unsigned threshold;
  unsigned shift;
} mly_ho_step_t;

/* Register values the model needs */
typedef struct {
  int dp_enable;
  unsigned table_log2;
  unsigned queue_count;
  unsigned default_action;
  uint32_t default_byte_limit;
  int overlap_last_wins;
  int pickup_en;
  int csum_enforce;
  int exc_malformed_en;
  int exc_other_en;
  unsigned time_shift;
  uint32_t idle_timeout;
  uint32_t closed_timeout;
  uint32_t hole_timeout;
  uint32_t ho_timeout;
  uint32_t ho_synack_floor;
  mly_ho_step_t ho_steps[4];
  unsigned quota_flow;
  unsigned quota_prefix;
  unsigned prefix_len_v4;
  unsigned prefix_len_v6;
  unsigned ooo_share_entries;
  unsigned ooo_share_cells;
  uint8_t h1_key[16];
  uint8_t h2_key[16];

  /* Model options, not registers */
  int reasm_model;
  int age_each_frame;
} mly_cfg_t;

/* Parsed frame */
typedef struct {
  unsigned err;
  int key_formed;
  int vlan_count;
  uint16_t vid;
  int ipv6;
  uint8_t src[16];
  uint8_t dst[16];
  uint8_t final_dst[16];
  uint8_t proto;
  uint16_t sport;
  uint16_t dport;
  uint32_t seq;
  uint32_t ack;
  unsigned tcp_flags;
  uint16_t window;
  int ws_valid;
  unsigned ws;
  int l4_offset;
  int pl_offset;
  int pl_len;
} mly_desc_t;

#define MLY_TCP_FIN 0x01
#define MLY_TCP_SYN 0x02
#define MLY_TCP_RST 0x04
#define MLY_TCP_PSH 0x08
#define MLY_TCP_ACK 0x10

/* Model life */
void mly_model_select(int instance);
void mly_model_init(void);
void mly_model_reset(int keep_table);
mly_cfg_t *mly_model_cfg(void);
int mly_model_set(const char *name, uint64_t value);
void mly_model_table_init(void);

/* Stimulus */
void mly_model_frame(int port, uint64_t ts, unsigned status, const uint8_t *bytes, int len);
void mly_model_command(const uint8_t *beats, int nbeats);
void mly_model_age(uint64_t ts);
void mly_model_ho_sweep(uint64_t ts);
unsigned mly_model_ho_occupancy(void);
void mly_model_read_error(void);
void mly_model_read_error_ports(unsigned ports);
void mly_model_write_fault(unsigned ports);
uint32_t mly_model_flow_of(const mly_key_t *key);
uint32_t mly_model_write_error(const mly_key_t *key);
int mly_model_buffer_lost(const mly_key_t *key, unsigned dirs);
int mly_model_evict(const mly_key_t *key, uint64_t ts);
int mly_model_set_counts(const mly_key_t *key, unsigned rdir, uint32_t pkts, uint64_t bytes);
void mly_model_cache_forget(void);

/* Expected results */
int mly_model_next_record(int queue, mly_hdr_t *hdr, uint8_t *payload, int max);
int mly_model_next_any(int *queue, mly_hdr_t *hdr, uint8_t *payload, int max);
int mly_model_any_waiting(void);
int mly_model_next_event(mly_event_t *event);
uint64_t mly_model_counter(int index);
void mly_model_queue_skip(int queue, uint32_t bytes);
uint64_t mly_model_queue_skipped(int queue);
int mly_model_gap_seen(uint32_t flow_id);
int mly_model_bad_full(void);
uint32_t mly_model_free_blocks(void);
int mly_model_release_inside(uint32_t flow_id, unsigned dir, uint64_t offset);
size_t mly_model_release_groups(void);

/* Helpers for the self-test and the testbench */
unsigned mly_model_parse(const uint8_t *bytes, int len, unsigned status, mly_desc_t *desc);
void mly_model_key(const mly_desc_t *desc, mly_key_t *key, int *dir);
void mly_model_hash(const mly_key_t *key, uint32_t *h1, uint32_t *h2);
uint32_t mly_model_last_flow_id(void);
const char *mly_model_counter_name(int index);
int mly_model_counter_index(const char *name);
int mly_model_error_index(const char *name);
unsigned mly_model_queue_of(uint32_t h2);

/* Hash of the canonical key, provided by the hash source file */
void mly_hash_key(const mly_key_t *key, const uint8_t h1_key[16], const uint8_t h2_key[16], uint32_t *h1,
                  uint32_t *h2);

#ifdef __cplusplus
}
#endif

#endif
