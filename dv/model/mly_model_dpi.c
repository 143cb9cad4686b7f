/* DPI-C entry points of the reference model, the pcap reader and the register map */
#include <stdlib.h>
#include <string.h>

#include "mly_model.h"
#include "mly_pcap.h"
#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

#define HDR_BITS 209
#define EVENT_BITS 384

static uint8_t frame_bytes[65536];

static void put_bits(svBitVecVal *v, int lo, int width, uint64_t value) {
  int i;
  for (i = 0; i < width; i++) {
    int bit = lo + i;
    if (value >> i & 1) v[bit >> 5] |= 1u << (bit & 31);
    else v[bit >> 5] &= ~(1u << (bit & 31));
  }
}

static uint64_t get_bits(const svBitVecVal *v, int lo, int width) {
  uint64_t value = 0;
  int i;
  for (i = 0; i < width; i++) {
    int bit = lo + i;
    if (v[bit >> 5] >> (bit & 31) & 1) value |= (uint64_t)1 << i;
  }
  return value;
}

/* out_hdr_t: rtype, flow_id, dir, offset, len, ts, flags, err (err least significant) */
static void pack_hdr(const mly_hdr_t *h, svBitVecVal *v) {
  memset(v, 0, ((HDR_BITS + 31) / 32) * sizeof(svBitVecVal));
  put_bits(v, 0, 5, h->err);
  put_bits(v, 5, 8, h->flags);
  put_bits(v, 13, 64, h->ts);
  put_bits(v, 77, 32, h->len);
  put_bits(v, 109, 64, h->offset);
  put_bits(v, 173, 1, h->dir);
  put_bits(v, 174, 32, h->flow_id);
  put_bits(v, 206, 3, h->rtype);
}

/* event_body_t in the low bits of event_t */
static void pack_event(const mly_event_t *e, svBitVecVal *v) {
  memset(v, 0, (EVENT_BITS / 32) * sizeof(svBitVecVal));
  put_bits(v, 0, 36, e->bytes[1]);
  put_bits(v, 36, 36, e->bytes[0]);
  put_bits(v, 72, 32, e->pkts[1]);
  put_bits(v, 104, 32, e->pkts[0]);
  put_bits(v, 136, 32, e->len);
  put_bits(v, 168, 64, e->offset);
  put_bits(v, 232, 8, e->anomalies);
  put_bits(v, 240, 32, e->flow_id);
  put_bits(v, 272, 1, e->dir);
  put_bits(v, 273, 3, e->reason);
  put_bits(v, 276, 4, e->status);
  put_bits(v, 280, 8, e->tag);
  put_bits(v, 288, 4, e->etype);
}

void mly_dpi_init(void) { mly_model_init(); }

void mly_dpi_select(int instance) { mly_model_select(instance); }

void mly_dpi_reset(int keep_table) { mly_model_reset(keep_table); }

void mly_dpi_table_init(void) { mly_model_table_init(); }

int mly_dpi_set(const char *name, unsigned long long value) { return mly_model_set(name, value); }

void mly_dpi_frame(int port, unsigned long long ts, int status, const svOpenArrayHandle bytes, int len) {
  int i;
  if (len > (int)sizeof(frame_bytes)) len = (int)sizeof(frame_bytes);
  for (i = 0; i < len; i++) frame_bytes[i] = *(const uint8_t *)svGetArrElemPtr1(bytes, i);
  mly_model_frame(port, ts, (unsigned)status, frame_bytes, len);
}

static int copy_payload(const svOpenArrayHandle payload, const uint8_t *bytes, uint32_t len) {
  int size = svSize(payload, 1);
  int i;
  for (i = 0; i < (int)len && i < size; i++) *(uint8_t *)svGetArrElemPtr1(payload, i) = bytes[i];
  return (int)len <= size;
}

int mly_dpi_next_record(int queue, svBitVecVal *hdr, const svOpenArrayHandle payload) {
  mly_hdr_t h;
  static uint8_t bytes[1 << 20];
  if (!mly_model_next_record(queue, &h, bytes, sizeof(bytes))) return 0;
  pack_hdr(&h, hdr);
  copy_payload(payload, bytes, h.rtype == MLY_REC_GAP ? 0 : h.len);
  return 1;
}

int mly_dpi_next_any(int *queue, svBitVecVal *hdr, const svOpenArrayHandle payload) {
  mly_hdr_t h;
  static uint8_t bytes[1 << 20];
  if (!mly_model_next_any(queue, &h, bytes, sizeof(bytes))) return 0;
  pack_hdr(&h, hdr);
  copy_payload(payload, bytes, h.rtype == MLY_REC_GAP ? 0 : h.len);
  return 1;
}

int mly_dpi_any_waiting(void) { return mly_model_any_waiting(); }

int mly_dpi_next_event(svBitVecVal *event) {
  mly_event_t e;
  if (!mly_model_next_event(&e)) return 0;
  pack_event(&e, event);
  return 1;
}

unsigned long long mly_dpi_counter(int index) { return mly_model_counter(index); }

int mly_dpi_counter_index(const char *name) { return mly_model_counter_index(name); }

const char *mly_dpi_counter_name(int index) { return mly_model_counter_name(index); }

int mly_dpi_error_index(const char *name) { return mly_model_error_index(name); }

/* Command beats as 128-bit words, beat 0 first */
void mly_dpi_command(const svBitVecVal *beat0, const svBitVecVal *beat1, const svBitVecVal *beat2,
                     const svBitVecVal *beat3, int nbeats) {
  uint8_t bytes[64];
  const svBitVecVal *beats[4];
  int b;
  int i;
  beats[0] = beat0;
  beats[1] = beat1;
  beats[2] = beat2;
  beats[3] = beat3;
  for (b = 0; b < 4; b++)
    for (i = 0; i < 16; i++) bytes[16 * b + i] = (uint8_t)get_bits(beats[b], 8 * i, 8);
  mly_model_command(bytes, nbeats);
}

void mly_dpi_age(unsigned long long ts) { mly_model_age(ts); }

void mly_dpi_read_error(void) { mly_model_read_error(); }

void mly_dpi_read_error_ports(int ports) { mly_model_read_error_ports((unsigned)ports); }

void mly_dpi_write_fault(int ports) { mly_model_write_fault((unsigned)ports); }

void mly_dpi_queue_skip(int queue, unsigned bytes) { mly_model_queue_skip(queue, bytes); }

unsigned long long mly_dpi_queue_skipped(int queue) { return mly_model_queue_skipped(queue); }

int mly_dpi_gap_seen(unsigned flow_id) { return mly_model_gap_seen(flow_id); }

int mly_dpi_bad_full(void) { return mly_model_bad_full(); }

unsigned mly_dpi_free_blocks(void) { return mly_model_free_blocks(); }

unsigned mly_dpi_last_flow_id(void) { return mly_model_last_flow_id(); }

void mly_dpi_ho_sweep(unsigned long long ts) { mly_model_ho_sweep(ts); }

unsigned mly_dpi_ho_occupancy(void) { return mly_model_ho_occupancy(); }

/* Key of a frame for the calls below; returns 0 when the frame forms no key */
static int key_of_frame(const svOpenArrayHandle bytes, int len, mly_key_t *key) {
  mly_desc_t d;
  int dir;
  int i;
  if (len > (int)sizeof(frame_bytes)) len = (int)sizeof(frame_bytes);
  for (i = 0; i < len; i++) frame_bytes[i] = *(const uint8_t *)svGetArrElemPtr1(bytes, i);
  mly_model_parse(frame_bytes, len, 0, &d);
  if (!d.key_formed) return 0;
  mly_model_key(&d, key, &dir);
  return 1;
}

/* Flow ID of the frame's flow in the model's table, 0 when absent */
unsigned mly_dpi_flow_of(const svOpenArrayHandle bytes, int len) {
  mly_key_t key;
  return key_of_frame(bytes, len, &key) ? mly_model_flow_of(&key) : 0;
}

/* Failed write-back of the frame's flow; returns the ended flow's ID, 0 when absent */
unsigned mly_dpi_write_error(const svOpenArrayHandle bytes, int len) {
  mly_key_t key;
  return key_of_frame(bytes, len, &key) ? mly_model_write_error(&key) : 0;
}

/* Buffered bytes of the frame's flow lost at a failed record or index-block load; returns 0 when the
   flow is absent */
int mly_dpi_buffer_lost(const svOpenArrayHandle bytes, int len, int dirs) {
  mly_key_t key;
  return key_of_frame(bytes, len, &key) ? mly_model_buffer_lost(&key, (unsigned)dirs) : 0;
}

/* Eviction command of the frame's flow at time ts; returns 1 when the flow gave up buffered data */
int mly_dpi_evict(const svOpenArrayHandle bytes, int len, unsigned long long ts) {
  mly_key_t key;
  return key_of_frame(bytes, len, &key) ? mly_model_evict(&key, ts) : 0;
}

/* Counts of one direction of the frame's flow, rdir 0 from the initiator; returns 0 when the flow is
   absent */
int mly_dpi_set_counts(const svOpenArrayHandle bytes, int len, int rdir, unsigned pkts,
                       unsigned long long payload_bytes) {
  mly_key_t key;
  return key_of_frame(bytes, len, &key) ? mly_model_set_counts(&key, (unsigned)rdir, pkts, payload_bytes) : 0;
}

int mly_dpi_release_inside(unsigned flow_id, int dir, unsigned long long offset) {
  return mly_model_release_inside(flow_id, (unsigned)dir, offset);
}

int mly_dpi_release_groups(void) { return (int)mly_model_release_groups(); }

/* Canonical key of a frame as flow_key_t, and its H2; returns 0 when the frame forms no key */
int mly_dpi_frame_key(const svOpenArrayHandle bytes, int len, svBitVecVal *key, unsigned *h1, unsigned *h2) {
  mly_desc_t d;
  mly_key_t k;
  int dir;
  int i;
  if (len > (int)sizeof(frame_bytes)) len = (int)sizeof(frame_bytes);
  for (i = 0; i < len; i++) frame_bytes[i] = *(const uint8_t *)svGetArrElemPtr1(bytes, i);
  mly_model_parse(frame_bytes, len, 0, &d);
  if (!d.key_formed) return 0;
  mly_model_key(&d, &k, &dir);
  mly_model_hash(&k, h1, h2);
  memset(key, 0, 10 * sizeof(svBitVecVal));
  put_bits(key, 0, 12, k.vid);
  put_bits(key, 12, 8, k.proto);
  put_bits(key, 20, 16, k.port_hi);
  put_bits(key, 36, 16, k.port_lo);
  for (i = 0; i < 16; i++) {
    put_bits(key, 52 + 8 * i, 8, k.addr_hi[15 - i]);
    put_bits(key, 180 + 8 * i, 8, k.addr_lo[15 - i]);
  }
  put_bits(key, 308, 1, (uint64_t)k.ipv6);
  return 1;
}

/* Pcap traces */
void *mly_dpi_pcap_open(const char *path) {
  mly_pcap_t *pcap = (mly_pcap_t *)calloc(1, sizeof(mly_pcap_t));
  if (!mly_pcap_open(pcap, path)) {
    free(pcap);
    return NULL;
  }
  return pcap;
}

int mly_dpi_pcap_next(void *handle, const svOpenArrayHandle bytes, int *len, unsigned long long *ts) {
  mly_pcap_t *pcap = (mly_pcap_t *)handle;
  uint64_t stamp;
  int i;
  if (!pcap || !mly_pcap_next(pcap, frame_bytes, (int)sizeof(frame_bytes), len, &stamp)) return 0;
  for (i = 0; i < *len && i < svSize(bytes, 1); i++) *(uint8_t *)svGetArrElemPtr1(bytes, i) = frame_bytes[i];
  *ts = stamp;
  return 1;
}

void mly_dpi_pcap_close(void *handle) {
  mly_pcap_t *pcap = (mly_pcap_t *)handle;
  if (!pcap) return;
  mly_pcap_close(pcap);
  free(pcap);
}

/* Register addresses by name, from the register header */
int mly_dpi_reg(const char *name) {
  static const struct {
    const char *name;
    unsigned address;
  } regs[] = {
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
  unsigned i;
  int counter = mly_model_counter_index(name);
  if (counter >= 0) return (int)MLY_REG_COUNTER(counter);
  for (i = 0; i < sizeof(regs) / sizeof(regs[0]); i++)
    if (!strcmp(regs[i].name, name)) return (int)regs[i].address;
  return -1;
}

/* Bit fields of the control and mode registers */
unsigned mly_dpi_field(const char *name) {
  if (!strcmp(name, "DP_ENABLE")) return MLY_CTRL_DP_ENABLE;
  if (!strcmp(name, "INIT_START")) return MLY_CTRL_INIT_START;
  if (!strcmp(name, "FLUSH_START")) return MLY_CTRL_FLUSH_START;
  if (!strcmp(name, "CNT_CLEAR")) return MLY_CTRL_CNT_CLEAR;
  if (!strcmp(name, "INIT_DONE")) return MLY_STATUS_INIT_DONE;
  if (!strcmp(name, "INIT_BUSY")) return MLY_STATUS_INIT_BUSY;
  if (!strcmp(name, "FLUSH_BUSY")) return MLY_STATUS_FLUSH_BUSY;
  if (!strcmp(name, "DP_ENABLED")) return MLY_STATUS_DP_ENABLED;
  if (!strcmp(name, "TAB_BAD_FULL")) return MLY_STATUS_TAB_BAD_FULL;
  if (!strcmp(name, "OVERLAP_LAST_WINS")) return MLY_MODE_OVERLAP_LAST_WINS;
  if (!strcmp(name, "PICKUP_EN")) return MLY_MODE_PICKUP_EN;
  if (!strcmp(name, "CSUM_ENFORCE")) return MLY_MODE_CSUM_ENFORCE;
  if (!strcmp(name, "EXC_MALFORMED_EN")) return MLY_MODE_EXC_MALFORMED_EN;
  if (!strcmp(name, "EXC_OTHER_EN")) return MLY_MODE_EXC_OTHER_EN;
  return 0;
}

#ifdef __cplusplus
}
#endif
