/* Transaction-level reference model of Malayaite-SFE, written from the interface specification */
#include "mly_model.h"

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define SEQ_LT(a, b) ((int32_t)((uint32_t)(a) - (uint32_t)(b)) < 0)
#define SEQ_LEQ(a, b) ((int32_t)((uint32_t)(a) - (uint32_t)(b)) <= 0)

enum { ST_OPEN = 0, ST_HALF_CLOSED = 1, ST_CLOSED = 2, ST_RESET = 3 };
enum { HO_FREE = 0, HO_SYN = 1, HO_SYNACK = 2 };

typedef struct {
  uint64_t start;
  uint64_t stop;
  uint8_t *bytes;
  uint64_t ts;
  int conflict;
} range_t;

typedef struct {
  int started;
  uint32_t isn;
  uint32_t rcv_nxt;
  uint64_t off_nxt;
  uint32_t window;
  int window_seen;
  unsigned wscale;
  uint32_t hi_ack;
  int acked;
  int fin;
  int fin_buffered;
  uint64_t fin_off;
  uint32_t pkts;
  uint64_t bytes;
  uint64_t delivered;
  int nranges;
  range_t ranges[MLY_MAX_RANGES];
  uint32_t hole_since;
} dir_t;

typedef struct {
  int valid;
  uint8_t gen;
  int state;
  mly_key_t key;
  int init_cdir;
  int pickup;
  int udp;
  int ws_ok;
  unsigned action;
  uint32_t byte_limit;
  uint32_t first_seen;
  uint32_t last_seen;
  unsigned anomalies;
  int start_pending;
  int cached;
  unsigned cache_set;
  int host_only;
  uint32_t h2;
  uint32_t id;
  int rrec_dir;
  unsigned charged[2];
  dir_t dirs[2];
} flow_t;

typedef struct {
  int state;
  mly_key_t key;
  int init_cdir;
  uint32_t isn_init;
  uint32_t isn_resp;
  int ws_init_valid;
  unsigned ws_init;
  int ws_resp_valid;
  unsigned ws_resp;
  uint32_t time;
  uint64_t order;
} ho_t;

typedef struct {
  flow_t *f;
} cache_way_t;

/* Bucket with a table place whose last write failed */
typedef struct {
  uint32_t bucket;
  unsigned ways;
} bad_place_t;

#define MLY_BAD_BUCKETS 16
#define MLY_SEG_BLOCKS 1048575u
#define MLY_PREFIX_COUNTERS 1024

typedef struct {
  int queue;
  mly_hdr_t hdr;
  uint8_t *bytes;
} orec_t;

/* Stream bytes [start, stop) of the records that one segment or command released from the
   out-of-order path in one direction. The block queues such a release whole or skips it whole,
   depending on its queue's fill when the first record reaches the engine's output. The model does
   not see that fill, so it only notes each release for the testbench. */
typedef struct {
  uint32_t id;
  unsigned dir;
  uint64_t start;
  uint64_t stop;
  unsigned records;
} group_t;

typedef struct {
  mly_cfg_t cfg;
  flow_t **buckets;
  unsigned buckets_log2;
  ho_t *ho;
  unsigned ho_count;
  uint64_t ho_updates;
  uint64_t counters[MLY_NUM_COUNTERS];
  orec_t *recs;
  size_t rec_count;
  size_t rec_cap;
  size_t queue_cursor[MLY_NUM_QUEUES];
  size_t any_cursor;
  mly_event_t *events;
  size_t evt_count;
  size_t evt_cap;
  size_t evt_cursor;
  uint32_t last_flow_id;
  cache_way_t cache[MLY_CACHE_SETS][MLY_CACHE_WAYS];
  unsigned cache_next[MLY_CACHE_SETS];
  uint64_t now_ts;
  bad_place_t bad[MLY_BAD_BUCKETS];
  int bad_count;
  uint8_t bad_sets[MLY_CACHE_SETS];
  int bad_full;
  unsigned read_fault_ports;
  unsigned write_fault_ports;
  uint64_t queue_skipped[MLY_NUM_QUEUES];
  uint32_t blocks_used;
  uint32_t prefix_blocks[MLY_PREFIX_COUNTERS];
  group_t *groups;
  size_t group_count;
  size_t group_cap;
  group_t open_groups[4];
  int open_count;
  int releasing;
} model_t;

/* Two instances, so a behavioural stand-in of the block can run beside the reference */
static model_t models[2];
static model_t *current = &models[0];
#define m (*current)

void mly_model_select(int instance) { current = &models[instance & 1]; }

/* Byte access */
static unsigned rd16(const uint8_t *p) { return ((unsigned)p[0] << 8) | p[1]; }
static uint32_t rd32(const uint8_t *p) {
  return ((uint32_t)p[0] << 24) | ((uint32_t)p[1] << 16) | ((uint32_t)p[2] << 8) | p[3];
}

static uint32_t csum_add(uint32_t sum, const uint8_t *p, int len) {
  int i;
  for (i = 0; i + 1 < len; i += 2) sum += rd16(p + i);
  if (len & 1) sum += (uint32_t)p[len - 1] << 8;
  return sum;
}

static unsigned csum_fold(uint32_t sum) {
  while (sum >> 16) sum = (sum & 0xffff) + (sum >> 16);
  return sum & 0xffff;
}

static void set_err(mly_desc_t *d, unsigned err) {
  if (d->err == MLY_PERR_NONE || err < d->err) d->err = err;
}

/* A fixed L4 header of hlen bytes must lie in the frame and in its first 256 bytes, and then gives
   the ports and the key */
static int l4_ports(const uint8_t *f, int len, int l4, int hlen, mly_desc_t *d) {
  if (l4 + hlen > len) {
    set_err(d, MLY_PERR_RUNT);
    return 0;
  }
  if (l4 + hlen > 256) {
    set_err(d, MLY_PERR_CHAIN);
    return 0;
  }
  d->sport = rd16(f + l4);
  d->dport = rd16(f + l4 + 2);
  d->key_formed = 1;
  return 1;
}

/* Parser */
static void parse_tcp_options(const uint8_t *h, int hlen, mly_desc_t *d) {
  int i = 20;
  while (i < hlen) {
    unsigned kind = h[i];
    unsigned olen;
    if (kind == 0) break;
    if (kind == 1) {
      i++;
      continue;
    }
    if (i + 1 >= hlen) {
      set_err(d, MLY_PERR_TCP_OPT);
      return;
    }
    olen = h[i + 1];
    if (olen < 2 || i + (int)olen > hlen) {
      set_err(d, MLY_PERR_TCP_OPT);
      return;
    }
    if ((kind == 2 && olen != 4) || (kind == 3 && olen != 3) || (kind == 4 && olen != 2) ||
        (kind == 8 && olen != 10)) {
      set_err(d, MLY_PERR_TCP_OPT);
      return;
    }
    if (kind == 3) {
      d->ws_valid = 1;
      d->ws = h[i + 2] > 14 ? 14 : h[i + 2];
    }
    i += olen;
  }
}

static int l4_csum_ok(const uint8_t *f, const mly_desc_t *d, int l4len) {
  uint32_t sum = 0;
  const uint8_t *l4 = f + d->l4_offset;
  if (d->proto == 17 && !d->ipv6 && rd16(l4 + 6) == 0) return 1;
  if (d->ipv6) {
    sum = csum_add(sum, d->src, 16);
    sum = csum_add(sum, d->final_dst, 16);
  } else {
    sum = csum_add(sum, d->src + 12, 4);
    sum = csum_add(sum, d->dst + 12, 4);
  }
  sum += d->proto;
  sum += (uint32_t)l4len;
  sum = csum_add(sum, l4, l4len);
  return csum_fold(sum) == 0xffff;
}

/* Final destination of a routing header with segments left, for the checksum pseudo-header */
static void routing_final_dst(const uint8_t *h, int hlen, mly_desc_t *d) {
  unsigned type = h[2];
  int count = h[1] / 2;
  if (type == 0 && count > 0 && 8 + 16 * count <= hlen) memcpy(d->final_dst, h + 8 + 16 * (count - 1), 16);
  else if ((type == 2 || type == 4) && hlen >= 24) memcpy(d->final_dst, h + 8, 16);
}

unsigned mly_model_parse(const uint8_t *f, int len, unsigned status, mly_desc_t *d) {
  int off;
  unsigned ethertype;
  int ip_end;
  int l4;
  int ip_payload;

  /* Frames flagged by the MAC or too long still have their headers read, for the key */
  memset(d, 0, sizeof(*d));
  if (status & 1) set_err(d, MLY_PERR_FCS);
  if (status & 2) set_err(d, MLY_PERR_TRUNC);
  if (len > MLY_MAX_FRAME) {
    set_err(d, MLY_PERR_OVERSIZE);
    len = MLY_MAX_FRAME;
  }
  if (len < 14) {
    set_err(d, MLY_PERR_RUNT);
    return d->err;
  }

  /* Ethernet and up to two VLAN tags */
  ethertype = rd16(f + 12);
  off = 14;
  while ((ethertype == 0x8100 || ethertype == 0x88a8) && d->vlan_count < 2) {
    if (off + 4 > len) {
      set_err(d, MLY_PERR_RUNT);
      return d->err;
    }
    if (d->vlan_count == 0) d->vid = rd16(f + off) & 0xfff;
    ethertype = rd16(f + off + 2);
    off += 4;
    d->vlan_count++;
  }

  if (ethertype == 0x0800) {
    int ihl;
    unsigned total;
    if (off + 20 > len) {
      set_err(d, MLY_PERR_RUNT);
      return d->err;
    }
    if ((f[off] >> 4) != 4) {
      set_err(d, MLY_PERR_IP_VERSION);
      return d->err;
    }
    ihl = f[off] & 15;
    if (ihl < 5) {
      set_err(d, MLY_PERR_IHL);
      return d->err;
    }
    if (off + ihl * 4 > len) {
      set_err(d, MLY_PERR_RUNT);
      return d->err;
    }
    total = rd16(f + off + 2);
    if ((int)total < ihl * 4 || off + (int)total > len) set_err(d, MLY_PERR_IP_LEN);
    if (csum_fold(csum_add(0, f + off, ihl * 4)) != 0xffff) set_err(d, MLY_PERR_IP_CSUM);
    if (rd16(f + off + 6) & 0x3fff) {
      set_err(d, MLY_PERR_FRAGMENT);
      return d->err;
    }
    memcpy(d->src + 12, f + off + 12, 4);
    memcpy(d->dst + 12, f + off + 16, 4);
    d->proto = f[off + 9];
    l4 = off + ihl * 4;
    ip_end = off + (int)total;
  } else if (ethertype == 0x86dd) {
    unsigned plen;
    unsigned next;
    int first = 1;
    int count = 0;
    if (off + 40 > len) {
      set_err(d, MLY_PERR_RUNT);
      return d->err;
    }
    if ((f[off] >> 4) != 6) {
      set_err(d, MLY_PERR_IP_VERSION);
      return d->err;
    }
    d->ipv6 = 1;
    plen = rd16(f + off + 4);
    if (plen == 0 || off + 40 + (int)plen > len) set_err(d, MLY_PERR_IP_LEN);
    memcpy(d->src, f + off + 8, 16);
    memcpy(d->dst, f + off + 24, 16);
    memcpy(d->final_dst, d->dst, 16);
    next = f[off + 6];
    l4 = off + 40;
    ip_end = off + 40 + (int)plen;

    /* Extension headers: hop-by-hop first only, routing, destination options */
    for (;;) {
      int hlen;
      if (!((next == 0 && first) || next == 43 || next == 60)) break;
      if (++count > 8) {
        set_err(d, MLY_PERR_CHAIN);
        return d->err;
      }
      if (l4 + 2 > len) {
        set_err(d, MLY_PERR_RUNT);
        return d->err;
      }
      hlen = (f[l4 + 1] + 1) * 8;
      if (l4 + hlen > len) {
        set_err(d, MLY_PERR_RUNT);
        return d->err;
      }
      if (l4 + hlen > 256) {
        set_err(d, MLY_PERR_CHAIN);
        return d->err;
      }
      if (next == 43 && f[l4 + 3] != 0) routing_final_dst(f + l4, hlen, d);
      next = f[l4];
      l4 += hlen;
      first = 0;
    }
    if (next == 44) {
      set_err(d, MLY_PERR_FRAGMENT);
      return d->err;
    }
    d->proto = (uint8_t)next;
  } else {
    set_err(d, MLY_PERR_ETHERTYPE);
    return d->err;
  }

  d->l4_offset = l4;
  ip_payload = ip_end - l4;

  if (d->proto == 6) {
    int doff;
    const uint8_t *h = f + l4;
    if (!l4_ports(f, len, l4, 20, d)) return d->err;
    doff = h[12] >> 4;
    if (doff < 5) {
      set_err(d, MLY_PERR_TCP_DOFF);
      return d->err;
    }
    if (l4 + doff * 4 > len) {
      set_err(d, MLY_PERR_RUNT);
      return d->err;
    }
    if (l4 + doff * 4 > 256) {
      set_err(d, MLY_PERR_CHAIN);
      return d->err;
    }
    if (doff * 4 > ip_payload) set_err(d, MLY_PERR_TCP_DOFF);
    d->seq = rd32(h + 4);
    d->ack = rd32(h + 8);
    d->tcp_flags = h[13];
    d->window = (uint16_t)rd16(h + 14);
    parse_tcp_options(h, doff * 4, d);
    d->pl_offset = l4 + doff * 4;
    d->pl_len = ip_payload - doff * 4;
    if (d->pl_len < 0) d->pl_len = 0;
    if (d->err == MLY_PERR_NONE && m.cfg.csum_enforce && !l4_csum_ok(f, d, ip_payload)) set_err(d, MLY_PERR_L4_CSUM);
  } else if (d->proto == 17) {
    unsigned ulen;
    const uint8_t *h = f + l4;
    if (!l4_ports(f, len, l4, 8, d)) return d->err;
    ulen = rd16(h + 4);
    if (ulen < 8 || (int)ulen > ip_payload) {
      set_err(d, MLY_PERR_UDP_LEN);
      return d->err;
    }
    d->pl_offset = l4 + 8;
    d->pl_len = (int)ulen - 8;
    if (d->err == MLY_PERR_NONE && m.cfg.csum_enforce && !l4_csum_ok(f, d, (int)ulen)) set_err(d, MLY_PERR_L4_CSUM);
  } else {
    /* Other protocols form a key from the addresses, with zero ports */
    d->key_formed = 1;
    set_err(d, MLY_PERR_PROTO);
  }
  return d->err;
}

/* Canonical key: lo endpoint has the lower address, or the lower port */
void mly_model_key(const mly_desc_t *d, mly_key_t *k, int *dir) {
  /* An IPv6 routing header with segments left keys on its final destination */
  const uint8_t *dst = d->ipv6 ? d->final_dst : d->dst;
  int c = memcmp(d->src, dst, 16);
  int src_is_hi = c > 0 || (c == 0 && d->sport > d->dport);
  memset(k, 0, sizeof(*k));
  k->ipv6 = d->ipv6;
  k->proto = d->proto;
  k->vid = d->vid;
  if (src_is_hi) {
    memcpy(k->addr_lo, dst, 16);
    memcpy(k->addr_hi, d->src, 16);
    k->port_lo = d->dport;
    k->port_hi = d->sport;
  } else {
    memcpy(k->addr_lo, d->src, 16);
    memcpy(k->addr_hi, dst, 16);
    k->port_lo = d->sport;
    k->port_hi = d->dport;
  }
  *dir = src_is_hi;
}

static int key_eq(const mly_key_t *a, const mly_key_t *b) {
  return a->ipv6 == b->ipv6 && !memcmp(a->addr_lo, b->addr_lo, 16) && !memcmp(a->addr_hi, b->addr_hi, 16) &&
         a->port_lo == b->port_lo && a->port_hi == b->port_hi && a->proto == b->proto && a->vid == b->vid;
}

void mly_model_hash(const mly_key_t *k, uint32_t *h1, uint32_t *h2) {
  mly_hash_key(k, m.cfg.h1_key, m.cfg.h2_key, h1, h2);
}

unsigned mly_model_queue_of(uint32_t h2) { return (unsigned)(((h2 & 0xffffu) * m.cfg.queue_count) >> 16); }

static uint32_t flow_id_of(uint32_t bucket, unsigned way, unsigned gen) { return (bucket << 10) | (way << 8) | gen; }

static uint32_t rtime(uint64_t ts) { return (uint32_t)(ts >> m.cfg.time_shift); }

/* Output and events */
static void emit(int queue, const mly_hdr_t *h, const uint8_t *bytes, uint32_t len) {
  orec_t *r;
  if (m.rec_count == m.rec_cap) {
    m.rec_cap = m.rec_cap ? m.rec_cap * 2 : 1024;
    m.recs = (orec_t *)realloc(m.recs, m.rec_cap * sizeof(orec_t));
  }
  r = &m.recs[m.rec_count++];
  r->queue = queue;
  r->hdr = *h;
  r->bytes = NULL;
  if (len) {
    r->bytes = (uint8_t *)malloc(len);
    memcpy(r->bytes, bytes, len);
  }
}

static void post_event(const mly_event_t *e) {
  if (m.evt_count == m.evt_cap) {
    m.evt_cap = m.evt_cap ? m.evt_cap * 2 : 256;
    m.events = (mly_event_t *)realloc(m.events, m.evt_cap * sizeof(mly_event_t));
  }
  m.events[m.evt_count++] = *e;
}

typedef struct {
  flow_t *f;
  uint32_t id;
} fref_t;

static unsigned flow_flags(flow_t *f) {
  unsigned flags = 0;
  if (f->udp) flags |= MLY_FLAG_UDP;
  if (f->pickup) flags |= MLY_FLAG_PICKUP;
  return flags;
}

/* Release groups */
static void group_note(uint32_t id, int rdir, uint64_t offset, uint64_t len) {
  group_t *g = NULL;
  int i;
  if (!m.releasing) return;
  for (i = 0; i < m.open_count; i++)
    if (m.open_groups[i].id == id && m.open_groups[i].dir == (unsigned)rdir) g = &m.open_groups[i];
  if (!g) {
    if (m.open_count == 4) return;
    g = &m.open_groups[m.open_count++];
    g->id = id;
    g->dir = (unsigned)rdir;
    g->start = offset;
    g->stop = offset;
    g->records = 0;
  }
  if (offset < g->start) g->start = offset;
  if (offset + len > g->stop) g->stop = offset + len;
  g->records++;
}

static void group_commit(void) {
  int i;
  for (i = 0; i < m.open_count; i++) {
    if (m.group_count == m.group_cap) {
      m.group_cap = m.group_cap ? m.group_cap * 2 : 256;
      m.groups = (group_t *)realloc(m.groups, m.group_cap * sizeof(group_t));
    }
    m.groups[m.group_count++] = m.open_groups[i];
  }
  m.open_count = 0;
}

static void emit_flow(fref_t *fr, unsigned rtype, int rdir, uint64_t offset, uint32_t len, uint64_t ts,
                      unsigned extra, const uint8_t *bytes, uint32_t nbytes) {
  mly_hdr_t h;
  memset(&h, 0, sizeof(h));
  h.rtype = rtype;
  h.flow_id = fr->id;
  h.dir = (unsigned)rdir;
  h.offset = offset;
  h.len = len;
  h.ts = ts;
  h.flags = flow_flags(fr->f) | extra;
  emit((int)mly_model_queue_of(fr->f->h2), &h, bytes, nbytes);
}

/* Empty record that announces a new flow ahead of its first packet's records */
static void flow_start(fref_t *fr, int rdir, uint64_t ts) {
  if (!fr->f->start_pending) return;
  fr->f->start_pending = 0;
  if (fr->f->action == MLY_ACT_DROP) return;
  emit_flow(fr, MLY_REC_DATA, rdir, 0, 0, ts, MLY_FLAG_FLOW_START, NULL, 0);
}

/* The first raise of a flag sends an anomaly event. The write-error flag is only reported in the
   flow-end event of its flow. */
static void anomaly(flow_t *f, int bit) {
  mly_event_t e;
  if (f->anomalies >> bit & 1) return;
  f->anomalies |= 1u << bit;
  if (bit == MLY_ANOM_WRITE_ERR) return;
  memset(&e, 0, sizeof(e));
  e.etype = MLY_EVT_ANOMALY;
  e.flow_id = f->id;
  e.anomalies = 1u << bit;
  post_event(&e);
}

/* Data records of one direction, with the bypass limit applied */
static void deliver(fref_t *fr, int rdir, uint64_t offset, const uint8_t *bytes, uint32_t len, uint64_t ts,
                    unsigned extra) {
  flow_t *f = fr->f;
  dir_t *d = &f->dirs[rdir];
  uint32_t n = len;
  group_note(fr->id, rdir, offset, len);
  if (f->action == MLY_ACT_DROP || f->action == MLY_ACT_HEADERS) {
    d->delivered += len;
    return;
  }
  if (f->action == MLY_ACT_BYPASS) {
    if (d->delivered >= f->byte_limit) n = 0;
    else if (d->delivered + len > f->byte_limit) {
      n = (uint32_t)(f->byte_limit - d->delivered);
      extra &= ~(unsigned)MLY_FLAG_FIN;
    }
  }
  d->delivered += len;
  if (n == 0) return;
  emit_flow(fr, MLY_REC_DATA, rdir, offset, n, ts, extra, bytes, n);
}

static void gap(fref_t *fr, int rdir, uint64_t offset, uint64_t len, uint64_t ts, unsigned extra) {
  flow_t *f = fr->f;
  group_note(fr->id, rdir, offset, len);
  m.counters[MLY_CNT_GAP_RECORDS]++;
  f->dirs[rdir].delivered += len;
  if (f->action == MLY_ACT_DROP || f->action == MLY_ACT_HEADERS) return;
  if (f->action == MLY_ACT_BYPASS && f->dirs[rdir].delivered - len >= f->byte_limit) return;
  anomaly(f, MLY_ANOM_GAP);
  emit_flow(fr, MLY_REC_GAP, rdir, offset, (uint32_t)len, ts, extra, NULL, 0);
}

/* Out-of-order path */
static void range_free(range_t *r) {
  free(r->bytes);
  r->bytes = NULL;
}

static void set_rcv_to(dir_t *d, uint64_t off) {
  d->rcv_nxt += (uint32_t)(off - d->off_nxt);
  d->off_nxt = off;
}

/* Records of bytes [from, to) of a released range, one per 256-byte slice piece, each with the
   range's timestamp. A buffered FIN goes on the last piece of the range that ends at it. */
static void release_pieces(fref_t *fr, int rdir, const range_t *r, uint64_t from, uint64_t to, unsigned flags) {
  dir_t *d = &fr->f->dirs[rdir];
  if (r->conflict) flags |= MLY_FLAG_CONFLICT;
  while (from < to) {
    uint64_t cut = (from | 255) + 1;
    unsigned last = 0;
    if (cut > to) cut = to;
    if (cut == r->stop && d->fin_buffered && d->fin_off == r->stop) {
      d->fin = 1;
      d->fin_buffered = 0;
      last = MLY_FLAG_FIN;
    }
    deliver(fr, rdir, from, r->bytes + (from - r->start), (uint32_t)(cut - from), r->ts, flags | last);
    from = cut;
  }
}

/* Ranges that have become contiguous with rcv_nxt leave whole */
static void release(fref_t *fr, int rdir) {
  dir_t *d = &fr->f->dirs[rdir];
  while (d->nranges && d->ranges[0].start == d->off_nxt) {
    range_t r = d->ranges[0];
    memmove(&d->ranges[0], &d->ranges[1], (size_t)(d->nranges - 1) * sizeof(range_t));
    d->nranges--;
    set_rcv_to(d, r.stop);
    release_pieces(fr, rdir, &r, r.start, r.stop, 0);
    range_free(&r);
  }
}

/* An acknowledgment past the end of the lowest hole abandons it whole and releases the range above
   it. One inside the hole gives up only the bytes below it, and the rest of the hole stays open. Each
   hole it passes in turn is treated the same way. */
static void abandon_holes(fref_t *fr, int rdir, uint32_t ack, uint64_t ts) {
  dir_t *d = &fr->f->dirs[rdir];
  while (d->nranges && SEQ_LT(d->rcv_nxt, ack)) {
    uint64_t from = d->off_nxt;
    uint64_t to = d->ranges[0].start;
    uint64_t acked = from + (uint32_t)(ack - d->rcv_nxt);
    if (acked < to) {
      gap(fr, rdir, from, acked - from, ts, 0);
      set_rcv_to(d, acked);
      return;
    }
    gap(fr, rdir, from, to - from, ts, 0);
    set_rcv_to(d, to);
    release(fr, rdir);
  }
}

static void flush_ranges(fref_t *fr, int rdir, uint64_t ts) {
  dir_t *d = &fr->f->dirs[rdir];
  while (d->nranges) {
    uint64_t from = d->off_nxt;
    uint64_t to = d->ranges[0].start;
    gap(fr, rdir, from, to - from, ts, 0);
    set_rcv_to(d, to);
    release(fr, rdir);
  }
}

/* Slices of 256 stream bytes that hold a buffered byte of a direction, counting [lo, hi) as buffered
   too. The window base is rounded down to 256, so slices are aligned on stream offsets. */
static unsigned slices_of(const dir_t *d, uint64_t lo, uint64_t hi) {
  uint64_t starts[MLY_MAX_RANGES + 1];
  uint64_t stops[MLY_MAX_RANGES + 1];
  int n = 0;
  int i;
  unsigned slices = 0;
  int64_t last = -1;
  for (i = 0; i < d->nranges; i++) {
    if (hi > lo && lo < d->ranges[i].start && n == i) {
      starts[n] = lo;
      stops[n++] = hi;
    }
    starts[n] = d->ranges[i].start;
    stops[n++] = d->ranges[i].stop;
  }
  if (hi > lo && n == d->nranges) {
    starts[n] = lo;
    stops[n++] = hi;
  }
  for (i = 0; i < n; i++) {
    int64_t first = (int64_t)(starts[i] / 256);
    int64_t final = (int64_t)((stops[i] - 1) / 256);
    if (first <= last) first = last + 1;
    if (final >= first) slices += (unsigned)(final - first + 1);
    if (final > last) last = final;
  }
  return slices;
}

/* Blocks a flow holds: its reassembly record, an index block per buffering direction and a data
   block per slice, with [lo, hi) of direction rdir counted as buffered */
static unsigned blocks_held(const flow_t *f, int rdir, uint64_t lo, uint64_t hi) {
  unsigned blocks = 0;
  int x;
  for (x = 0; x < 2; x++) {
    const dir_t *d = &f->dirs[x];
    int with = x == rdir && hi > lo;
    if (d->nranges || with) blocks += 1 + slices_of(d, with ? lo : 0, with ? hi : 0);
  }
  return blocks ? blocks + 1 : 0;
}

/* Prefix counter of the sender of a direction: its address cut to the prefix length and hashed
   with H1_KEY as a key of its own */
static unsigned prefix_slot(const flow_t *f, int rdir) {
  mly_key_t k;
  uint32_t h1;
  uint32_t h2;
  int hi = rdir ^ f->init_cdir;
  const uint8_t *addr = hi ? f->key.addr_hi : f->key.addr_lo;
  unsigned bits = f->key.ipv6 ? m.cfg.prefix_len_v6 : m.cfg.prefix_len_v4;
  int first = f->key.ipv6 ? 0 : 12;
  int i;
  memset(&k, 0, sizeof(k));
  k.ipv6 = f->key.ipv6;
  for (i = 0; i < (f->key.ipv6 ? 16 : 4); i++) {
    unsigned keep = bits >= 8u * (unsigned)(i + 1) ? 8 : bits > 8u * (unsigned)i ? bits - 8u * (unsigned)i : 0;
    k.addr_lo[first + i] = (uint8_t)(addr[first + i] & (0xff00u >> keep));
  }
  mly_hash_key(&k, m.cfg.h1_key, m.cfg.h2_key, &h1, &h2);
  return h1 & (MLY_PREFIX_COUNTERS - 1);
}

/* Brings the free-block count and the prefix counters to the blocks the flow holds now. Blocks of a
   direction are charged to its sender, and the reassembly record to the sender of the segment that
   allocated it. */
static void sync_blocks(flow_t *f) {
  int x;
  int any = f->dirs[0].nranges || f->dirs[1].nranges;
  if (!any) f->rrec_dir = -1;
  for (x = 0; x < 2; x++) {
    const dir_t *d = &f->dirs[x];
    unsigned want = d->nranges ? 1 + slices_of(d, 0, 0) : 0;
    unsigned slot;
    if (any && f->rrec_dir == x) want++;
    if (want == f->charged[x]) continue;
    slot = prefix_slot(f, x);
    if (want > f->charged[x]) {
      m.prefix_blocks[slot] += want - f->charged[x];
      m.blocks_used += want - f->charged[x];
    } else {
      unsigned freed = f->charged[x] - want;
      m.prefix_blocks[slot] = m.prefix_blocks[slot] > freed ? m.prefix_blocks[slot] - freed : 0;
      m.blocks_used -= freed;
    }
    f->charged[x] = want;
  }
}

static void quota_drop(flow_t *f) {
  m.counters[MLY_CNT_QUOTA_DROP]++;
  anomaly(f, MLY_ANOM_QUOTA);
}

/* Overlap compare of a segment [start, start + len) against a buffered range. The differing bytes
   are noted for the conflict event, and with last-wins the segment's bytes replace the range's. */
typedef struct {
  int found;
  uint64_t first;
  uint64_t last;
} diff_t;

static void compare_overlap(range_t *r, uint64_t start, const uint8_t *bytes, uint32_t len, diff_t *diff) {
  uint64_t from = r->start > start ? r->start : start;
  uint64_t to = r->stop < start + len ? r->stop : start + len;
  uint64_t p;
  for (p = from; p < to; p++) {
    uint8_t *old = &r->bytes[p - r->start];
    if (*old == bytes[p - start]) continue;
    if (!diff->found) diff->first = p;
    diff->found = 1;
    diff->last = p;
    if (m.cfg.overlap_last_wins) *old = bytes[p - start];
  }
}

static void conflict_event(fref_t *fr, int rdir, const diff_t *diff) {
  mly_event_t e;
  if (!diff->found) return;
  memset(&e, 0, sizeof(e));
  e.etype = MLY_EVT_CONFLICT;
  e.flow_id = fr->id;
  e.dir = (unsigned)rdir;
  e.offset = diff->first;
  e.len = (uint32_t)(diff->last - diff->first + 1);
  post_event(&e);
  m.counters[MLY_CNT_CONFLICT]++;
  anomaly(fr->f, MLY_ANOM_CONFLICT);
}

/* A segment from rcv_nxt on fills the lowest hole. Its own bytes leave from its frame, one record per
   hole it fills and one above the last range it reaches, with its own timestamp, and the ranges it
   reaches leave whole in between. It is merged with those ranges, so when it differs from one of
   them or reaches a marked one, every record it releases carries flags.conflict. */
static void fill_hole(fref_t *fr, int rdir, uint64_t start, const uint8_t *bytes, uint32_t len, int fin,
                      uint64_t ts) {
  dir_t *d = &fr->f->dirs[rdir];
  uint64_t stop = start + len;
  uint64_t pos = start;
  int reached = 0;
  int i;
  unsigned flags = 0;
  diff_t diff = {0, 0, 0};

  while (reached < d->nranges && d->ranges[reached].start <= stop) {
    compare_overlap(&d->ranges[reached], start, bytes, len, &diff);
    if (d->ranges[reached].conflict) flags = MLY_FLAG_CONFLICT;
    reached++;
  }
  if (diff.found) flags = MLY_FLAG_CONFLICT;
  conflict_event(fr, rdir, &diff);
  if (fin && !d->fin) {
    d->fin_buffered = 1;
    d->fin_off = stop;
  }

  for (i = 0; i < reached; i++) {
    range_t *r = &d->ranges[i];
    if (r->start > pos) deliver(fr, rdir, pos, bytes + (pos - start), (uint32_t)(r->start - pos), ts, flags);
    set_rcv_to(d, r->stop);
    release_pieces(fr, rdir, r, r->start, r->stop, flags);
    pos = r->stop;
    range_free(r);
  }
  memmove(&d->ranges[0], &d->ranges[reached], (size_t)(d->nranges - reached) * sizeof(range_t));
  d->nranges -= reached;
  if (stop > pos) {
    set_rcv_to(d, stop);
    if (d->fin_buffered && d->fin_off == stop) {
      d->fin = 1;
      d->fin_buffered = 0;
      flags |= MLY_FLAG_FIN;
    }
    deliver(fr, rdir, pos, bytes + (pos - start), (uint32_t)(stop - pos), ts, flags);
  }
}

static int range_ends_at(const dir_t *d, uint64_t off) {
  int i;
  for (i = 0; i < d->nranges; i++)
    if (d->ranges[i].stop == off) return 1;
  return 0;
}

/* Set when the segment being handled reaches the out-of-order path, for CNT_OOO_SEGMENTS */
static int in_path;

static void ooo_segment(fref_t *fr, int rdir, uint64_t start, const uint8_t *bytes, uint32_t len, int fin,
                        uint64_t ts) {
  flow_t *f = fr->f;
  dir_t *d = &f->dirs[rdir];
  range_t merged[MLY_MAX_RANGES + 1];
  int count = 0;
  int joined = 0;
  int i;
  uint64_t stop = start + len;
  uint64_t lo;
  uint64_t hi;
  uint64_t range_ts = ts;
  uint8_t *buf;
  int conflict = 0;
  diff_t diff = {0, 0, 0};

  /* Segments settled at once never reach the out-of-order path: one whose bytes were all delivered,
     and at quota one from the lowest buffered range on */
  if (stop <= d->off_nxt) {
    m.counters[MLY_CNT_RETRANS_TRIM]++;
    return;
  }
  if (start > d->off_nxt && m.cfg.quota_flow && blocks_held(f, rdir, 0, 0) >= m.cfg.quota_flow && d->nranges &&
      start >= d->ranges[0].start) {
    quota_drop(f);
    return;
  }
  in_path = 1;

  /* Beyond the hole, a segment must fit in the 64 slices of the window and get every block it needs,
     or it keeps none. The hole filler needs no block. */
  if (start > d->off_nxt) {
    unsigned held;
    unsigned need;
    unsigned prefix;
    unsigned i;
    sync_blocks(f);
    held = blocks_held(f, rdir, 0, 0);
    need = blocks_held(f, rdir, start, stop);
    prefix = m.prefix_blocks[prefix_slot(f, rdir)];
    if (stop > (d->off_nxt & ~(uint64_t)255) + 64 * 256) {
      m.counters[MLY_CNT_OOO_DROP]++;
      quota_drop(f);
      return;
    }

    /* Allocations one block at a time, each checked against the flow quota, the prefix quota and
       the free blocks in that order */
    for (i = 0; held + i < need; i++) {
      int refused = -1;
      if (held + i >= m.cfg.quota_flow) refused = MLY_CNT_SEG_FLOW_QUOTA;
      else if (prefix + i >= m.cfg.quota_prefix) refused = MLY_CNT_SEG_PREFIX_QUOTA;
      else if (m.blocks_used + i >= MLY_SEG_BLOCKS) refused = MLY_CNT_SEG_ALLOC_FAIL;
      if (refused < 0) continue;
      m.counters[refused]++;
      m.counters[MLY_CNT_OOO_DROP]++;
      quota_drop(f);
      return;
    }
    if (f->rrec_dir < 0) f->rrec_dir = rdir;
  }
  if (start < d->off_nxt) {
    bytes += d->off_nxt - start;
    len -= (uint32_t)(d->off_nxt - start);
    start = d->off_nxt;
  }
  if (start == d->off_nxt) {
    m.releasing++;
    fill_hole(fr, rdir, start, bytes, len, fin, ts);
    m.releasing--;
    return;
  }

  /* Union with the overlapping and adjacent ranges, which keeps the timestamp of the lowest of them */
  lo = start;
  hi = stop;
  for (i = 0; i < d->nranges; i++) {
    if (d->ranges[i].stop < start || d->ranges[i].start > stop) continue;
    if (d->ranges[i].start < lo) lo = d->ranges[i].start;
    if (d->ranges[i].stop > hi) hi = d->ranges[i].stop;
    if (!joined++) range_ts = d->ranges[i].ts;
  }
  if (d->nranges - joined + 1 > MLY_MAX_RANGES) {
    m.counters[MLY_CNT_RANGE_DROP]++;
    m.counters[MLY_CNT_OOO_DROP]++;
    return;
  }

  buf = (uint8_t *)malloc((size_t)(hi - lo));
  memcpy(buf + (start - lo), bytes, len);
  for (i = 0; i < d->nranges; i++) {
    range_t *r = &d->ranges[i];
    uint64_t p;
    if (r->stop < start || r->start > stop) {
      merged[count++] = *r;
      continue;
    }
    compare_overlap(r, start, bytes, len, &diff);
    for (p = r->start; p < r->stop; p++) buf[p - lo] = r->bytes[p - r->start];
    conflict |= r->conflict;
    range_free(r);
  }

  /* Keep ranges sorted */
  {
    range_t nr;
    int pos = 0;
    nr.start = lo;
    nr.stop = hi;
    nr.bytes = buf;
    nr.ts = range_ts;
    nr.conflict = conflict || diff.found;
    while (pos < count && merged[pos].start < lo) pos++;
    memmove(&merged[pos + 1], &merged[pos], (size_t)(count - pos) * sizeof(range_t));
    merged[pos] = nr;
    count++;
  }
  if (d->nranges == 0) d->hole_since = rtime(ts);
  memcpy(d->ranges, merged, (size_t)count * sizeof(range_t));
  d->nranges = count;
  conflict_event(fr, rdir, &diff);
  if (fin && !d->fin) {
    d->fin_buffered = 1;
    d->fin_off = stop;
  }
}

/* Flow table */
static flow_t *bucket_ways(uint32_t bucket) {
  if (!m.buckets[bucket]) m.buckets[bucket] = (flow_t *)calloc(4, sizeof(flow_t));
  return m.buckets[bucket];
}

/* Context cache: four flows per set, the set being the bucket modulo 1,024. A fill takes the lowest
   free line, or else the set's next line in round-robin order. */
static void cache_drop(flow_t *f) {
  int i;
  if (!f->cached) return;
  for (i = 0; i < MLY_CACHE_WAYS; i++)
    if (m.cache[f->cache_set][i].f == f) m.cache[f->cache_set][i].f = NULL;
  f->cached = 0;
}

static void cache_touch(flow_t *f, uint32_t bucket) {
  unsigned set = bucket % MLY_CACHE_SETS;
  cache_way_t *ways = m.cache[set];
  int slot = -1;
  int i;
  if (f->cached) return;
  for (i = 0; i < MLY_CACHE_WAYS && slot < 0; i++)
    if (!ways[i].f) slot = i;
  if (slot < 0) {
    slot = (int)m.cache_next[set];
    m.cache_next[set] = (m.cache_next[set] + 1) % MLY_CACHE_WAYS;
    ways[slot].f->cached = 0;
  }
  ways[slot].f = f;
  f->cached = 1;
  f->cache_set = set;
}

static void clear_flow(flow_t *f) {
  int rdir;
  int i;
  cache_drop(f);
  for (rdir = 0; rdir < 2; rdir++) {
    for (i = 0; i < f->dirs[rdir].nranges; i++) range_free(&f->dirs[rdir].ranges[i]);
    f->dirs[rdir].nranges = 0;
  }
  if (f->valid) sync_blocks(f);
  {
    uint8_t gen = f->gen;
    memset(f, 0, sizeof(*f));
    f->gen = gen;
  }
}

void mly_model_table_init(void) {
  size_t n;
  size_t b;
  if (m.buckets) {
    n = (size_t)1 << m.buckets_log2;
    for (b = 0; b < n; b++) {
      if (m.buckets[b]) {
        int w;
        for (w = 0; w < 4; w++) clear_flow(&m.buckets[b][w]);
        free(m.buckets[b]);
      }
    }
    free(m.buckets);
  }
  memset(m.cache, 0, sizeof(m.cache));
  memset(m.cache_next, 0, sizeof(m.cache_next));
  memset(m.bad, 0, sizeof(m.bad));
  m.bad_count = 0;
  memset(m.bad_sets, 0, sizeof(m.bad_sets));
  m.bad_full = 0;
  m.buckets_log2 = m.cfg.table_log2;
  m.buckets = (flow_t **)calloc((size_t)1 << m.buckets_log2, sizeof(flow_t *));
}

static void end_flow(fref_t *fr, unsigned reason, uint64_t ts) {
  flow_t *f = fr->f;
  mly_event_t e;
  size_t first_rec = m.rec_count;
  int rdir;
  m.releasing++;
  for (rdir = 0; rdir < 2; rdir++) flush_ranges(fr, rdir, ts);
  m.releasing--;
  if (m.rec_count > first_rec) {
    m.recs[m.rec_count - 1].hdr.flags |= MLY_FLAG_FLOW_END;
    if (reason == MLY_END_RST) m.recs[m.rec_count - 1].hdr.flags |= MLY_FLAG_RST;
  }
  memset(&e, 0, sizeof(e));
  e.etype = MLY_EVT_FLOW_END;
  e.reason = reason;
  e.flow_id = fr->id;
  e.anomalies = f->anomalies;
  for (rdir = 0; rdir < 2; rdir++) {
    e.pkts[rdir] = f->dirs[rdir].pkts;
    e.bytes[rdir] = f->dirs[rdir].bytes & 0xfffffffffull;
  }
  post_event(&e);
  m.counters[MLY_CNT_FLOW_END]++;
  switch (reason) {
    case MLY_END_FIN: m.counters[MLY_CNT_END_FIN]++; break;
    case MLY_END_RST: m.counters[MLY_CNT_END_RST]++; break;
    case MLY_END_IDLE: m.counters[MLY_CNT_END_IDLE]++; break;
    case MLY_END_HOST: m.counters[MLY_CNT_END_HOST]++; break;
    case MLY_END_REPLACED: m.counters[MLY_CNT_END_REPLACED]++; break;
    case MLY_END_WRITE_ERR: m.counters[MLY_CNT_END_WRITE_ERR]++; break;
    default: break;
  }
  clear_flow(f);
}

static int lookup(const mly_key_t *k, uint32_t h1, fref_t *fr) {
  uint32_t bucket = h1 & (((uint32_t)1 << m.buckets_log2) - 1);
  flow_t *ways = bucket_ways(bucket);
  int w;
  for (w = 0; w < 4; w++) {
    if (m.bad_sets[bucket % MLY_CACHE_SETS] && !ways[w].cached) continue;
    if (ways[w].valid && key_eq(&ways[w].key, k)) {
      fr->f = &ways[w];
      fr->id = flow_id_of(bucket, (unsigned)w, ways[w].gen);
      return 1;
    }
  }
  return 0;
}

static int is_closed(const flow_t *f) { return f->state == ST_CLOSED || f->state == ST_RESET; }

/* Memory-error event of a table operation: status[1:0] port, [2] write, [3] no room for the bad place */
static void mem_error_event(uint32_t flow_id, unsigned status) {
  mly_event_t e;
  memset(&e, 0, sizeof(e));
  e.etype = MLY_EVT_MEM_ERROR;
  e.flow_id = flow_id;
  e.status = status;
  post_event(&e);
}

/* A failed table write holds its place as bad. Sixteen buckets can hold bad places; a failure in a
   seventeenth takes every bucket of its cache set out of use until table initialization. Returns the
   status bit for a failure that found no room. */
static unsigned bad_place(uint32_t bucket, unsigned way) {
  int i;
  for (i = 0; i < m.bad_count; i++) {
    if (m.bad[i].bucket == bucket) {
      m.bad[i].ways |= 1u << way;
      return 0;
    }
  }
  if (m.bad_count < MLY_BAD_BUCKETS) {
    m.bad[m.bad_count].bucket = bucket;
    m.bad[m.bad_count].ways = 1u << way;
    m.bad_count++;
    return 0;
  }
  m.counters[MLY_CNT_BAD_PLACE_FULL]++;
  m.bad_sets[bucket % MLY_CACHE_SETS] = 1;
  m.bad_full = 1;
  return 8;
}

static void place_written(uint32_t bucket, unsigned way) {
  int i;
  for (i = 0; i < m.bad_count; i++) {
    if (m.bad[i].bucket != bucket) continue;
    m.bad[i].ways &= ~(1u << way);
    if (!m.bad[i].ways) {
      m.bad[i] = m.bad[m.bad_count - 1];
      m.bad_count--;
    }
    return;
  }
}

/* Insert: home way, its pair partner, then the lower free way of the other pair, else replace */
static int insert(const mly_key_t *k, uint32_t h1, uint32_t h2, uint64_t ts, fref_t *fr) {
  uint32_t bucket = h1 & (((uint32_t)1 << m.buckets_log2) - 1);
  flow_t *ways = bucket_ways(bucket);
  unsigned home = h2 & 3;
  unsigned order[4];
  int way = -1;
  int i;
  order[0] = home;
  order[1] = home ^ 1;
  order[2] = (home ^ 2) & 2;
  order[3] = ((home ^ 2) & 2) | 1;
  if (m.bad_sets[bucket % MLY_CACHE_SETS]) {
    m.counters[MLY_CNT_TAB_INSERT_FAIL]++;
    return 0;
  }
  for (i = 0; i < 4 && way < 0; i++)
    if (!ways[order[i]].valid) way = (int)order[i];
  if (way < 0) {
    for (i = 0; i < 4; i++) {
      flow_t *c = &ways[i];
      flow_t *b;
      if (c->cached) continue;
      if (way < 0) {
        way = i;
        continue;
      }
      b = &ways[way];
      if (is_closed(c) != is_closed(b)) {
        if (is_closed(c)) way = i;
      } else if (c->last_seen < b->last_seen) {
        way = i;
      }
    }
    if (way < 0) {
      m.counters[MLY_CNT_TAB_INSERT_FAIL]++;
      return 0;
    }
    {
      fref_t victim;
      victim.f = &ways[way];
      victim.id = flow_id_of(bucket, (unsigned)way, ways[way].gen);
      end_flow(&victim, MLY_END_REPLACED, ts);
      m.counters[MLY_CNT_TAB_REPLACED]++;
    }
  }
  {
    flow_t *f = &ways[way];
    uint8_t gen = (uint8_t)(f->gen + 1);
    clear_flow(f);
    f->valid = 1;
    f->gen = gen;
    f->key = *k;
    f->h2 = h2;
    f->action = m.cfg.default_action;
    f->byte_limit = m.cfg.default_byte_limit;
    f->first_seen = rtime(ts);
    f->last_seen = rtime(ts);
    f->start_pending = 1;
    f->id = flow_id_of(bucket, (unsigned)way, gen);
    cache_touch(f, bucket);
    fr->f = f;
    fr->id = f->id;
  }
  m.counters[MLY_CNT_TAB_INSERT]++;

  /* The new record's write; a flow whose write failed goes on from its on-chip context */
  if (m.write_fault_ports >> (way >> 1) & 1) {
    unsigned full = bad_place(bucket, (unsigned)way);
    m.counters[MLY_CNT_MEM_WR_ERR]++;
    mem_error_event(fr->id, (unsigned)(way >> 1) | 4 | full);
  } else {
    place_written(bucket, (unsigned)way);
  }
  return 1;
}

/* Half-open table */
static uint32_t ho_timeout_now(void) {
  unsigned shift = 0;
  int i;
  for (i = 0; i < 4; i++)
    if (m.cfg.ho_steps[i].threshold && m.ho_count >= m.cfg.ho_steps[i].threshold) shift = m.cfg.ho_steps[i].shift;
  return m.cfg.ho_timeout >> shift;
}

static ho_t *ho_set(uint32_t h2) { return &m.ho[((h2 >> 2) & (MLY_HO_SETS - 1)) * MLY_HO_WAYS]; }

static void ho_expire(ho_t *set, uint32_t now) {
  uint32_t timeout = ho_timeout_now();
  int i;
  for (i = 0; i < MLY_HO_WAYS; i++) {
    uint32_t limit = timeout;
    if (set[i].state == HO_FREE) continue;
    if (set[i].state == HO_SYNACK && limit < m.cfg.ho_synack_floor) limit = m.cfg.ho_synack_floor;
    if (now - set[i].time > limit) {
      set[i].state = HO_FREE;
      m.ho_count--;
      m.counters[MLY_CNT_HO_EXPIRED]++;
    }
  }
}

/* The half-open sweep: every set visited at the time of the last descriptor. The block walks the
   sets one at a time, so a test calls this only after the input was idle for two whole passes. */
void mly_model_ho_sweep(uint64_t ts) {
  unsigned set;
  for (set = 0; set < MLY_HO_SETS; set++) ho_expire(&m.ho[set * MLY_HO_WAYS], rtime(ts));
}

unsigned mly_model_ho_occupancy(void) { return m.ho_count; }

static ho_t *ho_find(ho_t *set, const mly_key_t *k) {
  int i;
  for (i = 0; i < MLY_HO_WAYS; i++)
    if (set[i].state != HO_FREE && key_eq(&set[i].key, k)) return &set[i];
  return NULL;
}

static void ho_syn(const mly_key_t *k, int cdir, const mly_desc_t *d, uint32_t h2, uint32_t now) {
  ho_t *set = ho_set(h2);
  ho_t *e;
  int i;
  ho_expire(set, now);
  e = ho_find(set, k);
  if (e && e->init_cdir == cdir && e->isn_init == d->seq) {
    e->time = now;
    e->order = ++m.ho_updates;
    return;
  }
  if (!e) {
    for (i = 0; i < MLY_HO_WAYS && !e; i++)
      if (set[i].state == HO_FREE) e = &set[i];
    if (e) m.ho_count++;
  }
  /* Oldest by the order of updates, not by stamp, because many updates share one record time */
  if (!e) {
    int want;
    for (want = HO_SYN; want <= HO_SYNACK && !e; want++) {
      for (i = 0; i < MLY_HO_WAYS; i++)
        if (set[i].state == want && (!e || set[i].order < e->order)) e = &set[i];
    }
    m.counters[e->state == HO_SYN ? MLY_CNT_HO_EVICT_SYN : MLY_CNT_HO_EVICT_SYNACK]++;
  }
  memset(e, 0, sizeof(*e));
  e->state = HO_SYN;
  e->key = *k;
  e->init_cdir = cdir;
  e->isn_init = d->seq;
  e->ws_init_valid = d->ws_valid;
  e->ws_init = d->ws;
  e->time = now;
  e->order = ++m.ho_updates;
}

static void ho_synack(const mly_key_t *k, int cdir, const mly_desc_t *d, uint32_t h2, uint32_t now) {
  ho_t *set = ho_set(h2);
  ho_t *e;
  ho_expire(set, now);
  e = ho_find(set, k);
  if (!e || e->init_cdir == cdir || d->ack != e->isn_init + 1) return;
  e->state = HO_SYNACK;
  e->time = now;
  e->order = ++m.ho_updates;
  e->isn_resp = d->seq;
  e->ws_resp_valid = d->ws_valid;
  e->ws_resp = d->ws;
}

/* Untracked packets and malformed frames */
static void exception(int port, const uint8_t *bytes, int len, uint64_t ts, unsigned err, unsigned flags,
                      int queue) {
  mly_hdr_t h;
  uint32_t n = (uint32_t)(len < MLY_EXC_BYTES ? len : MLY_EXC_BYTES);
  memset(&h, 0, sizeof(h));
  h.rtype = MLY_REC_EXCEPTION;
  h.dir = (unsigned)port;
  h.len = n;
  h.ts = ts;
  h.flags = flags;
  h.err = err;
  emit(queue, &h, bytes, n);
}

static int frame_port;

static void untracked(const uint8_t *bytes, int len, uint64_t ts, uint32_t h2) {
  m.counters[MLY_CNT_UNTRACKED]++;
  if (m.cfg.exc_other_en)
    exception(frame_port, bytes, len, ts, MLY_PERR_NONE, MLY_FLAG_UNTRACKED, (int)mly_model_queue_of(h2));
}

static void start_dir(dir_t *d, uint32_t seq) {
  d->started = 1;
  d->isn = seq - 1;
  d->rcv_nxt = seq;
  d->off_nxt = 0;
}

/* One tracked TCP segment */
static void tcp_segment(fref_t *fr, int cdir, const mly_desc_t *desc, const uint8_t *frame, uint64_t ts) {
  flow_t *f = fr->f;
  int rdir = cdir ^ f->init_cdir;
  dir_t *d = &f->dirs[rdir];
  dir_t *r = &f->dirs[rdir ^ 1];
  const uint8_t *payload = frame + desc->pl_offset;
  uint32_t len = (uint32_t)desc->pl_len;
  int fin = (desc->tcp_flags & MLY_TCP_FIN) != 0;
  int fin_ok = 0;
  int fin_in_window;
  uint64_t window;
  uint32_t next;

  f->last_seen = rtime(ts);
  d->pkts++;
  d->bytes = (d->bytes + len) & MLY_REC_BYTES_MASK;
  if (!d->started) start_dir(d, desc->seq);
  flow_start(fr, rdir, ts);

  if (f->action == MLY_ACT_HEADERS)
    emit_flow(fr, MLY_REC_HEADER, rdir, 0, (uint32_t)desc->pl_offset, ts, 0, frame, (uint32_t)desc->pl_offset);
  if (f->action == MLY_ACT_DROP) m.counters[MLY_CNT_ACTION_DROP]++;

  /* Receive window as it stood before the segment. The windows of the SYN and the SYN-ACK are not
     kept, so it is 65,535 scaled until the other side has sent a segment. A taken FIN holds a
     sequence number of its own, which d->rcv_nxt leaves out, so the window starts one later. */
  window = (uint64_t)(d->window_seen ? d->window : 0xffffu) << f->dirs[rdir ^ 1].wscale;
  next = d->rcv_nxt + (uint32_t)d->fin;
  fin_in_window = fin && ((uint64_t)(uint32_t)(desc->seq + len - next) < window || desc->seq + len == next);

  /* Reset in the receive window */
  if (desc->tcp_flags & MLY_TCP_RST) {
    uint32_t off = desc->seq - next;
    int accept = window == 0 ? desc->seq == next : off < window;
    if (!accept) {
      m.counters[MLY_CNT_OOW_RST]++;
      anomaly(f, MLY_ANOM_OOW_RST);
      return;
    }
    f->state = ST_RESET;
    end_flow(fr, MLY_END_RST, ts);
    return;
  }

  /* Payload that starts the window or more ahead, so at rcv_nxt itself when the window is closed */
  if (len > 0 && SEQ_LEQ(next, desc->seq) && (uint64_t)(uint32_t)(desc->seq - next) >= window) {
    m.counters[MLY_CNT_OOW_DATA]++;
    anomaly(f, MLY_ANOM_OOW_DATA);
    if (fin) {
      m.counters[MLY_CNT_OOW_FIN]++;
      anomaly(f, MLY_ANOM_OOW_FIN);
    }
    return;
  }

  /* Window from this side, acknowledgment when ACK is set. A segment whose acknowledgment passes a
     hole of the other direction reaches the out-of-order path for it. */
  r->window = desc->window;
  r->window_seen = 1;
  in_path = 0;
  if (desc->tcp_flags & MLY_TCP_ACK) {
    if (m.cfg.reasm_model && r->nranges && SEQ_LT(r->rcv_nxt, desc->ack)) in_path = 1;
    if (!r->started) start_dir(r, desc->ack);
    if (!r->acked || SEQ_LT(r->hi_ack, desc->ack)) r->hi_ack = desc->ack;
    r->acked = 1;
    m.releasing++;
    abandon_holes(fr, rdir ^ 1, desc->ack, ts);
    m.releasing--;
  }

  if (len > 0 && d->nranges == 0 && SEQ_LEQ(desc->seq, d->rcv_nxt)) {
    uint32_t end = desc->seq + len;
    if (SEQ_LEQ(end, d->rcv_nxt)) {
      m.counters[MLY_CNT_RETRANS_TRIM]++;
      if (fin_in_window && !d->fin && end == d->rcv_nxt) {
        d->fin = 1;
        fin_ok = 1;
      }
    } else {
      uint32_t skip = d->rcv_nxt - desc->seq;
      uint64_t offset = d->off_nxt;
      d->rcv_nxt = end;
      d->off_nxt += len - skip;
      if (fin_in_window && !d->fin) {
        d->fin = 1;
        fin_ok = 1;
      }
      deliver(fr, rdir, offset, payload + skip, len - skip, ts, fin_ok ? MLY_FLAG_FIN : 0);
    }
  } else if (len > 0) {
    uint64_t start = d->off_nxt + (uint64_t)(int64_t)(int32_t)(desc->seq - d->rcv_nxt);
    if (m.cfg.reasm_model) {
      ooo_segment(fr, rdir, start, payload, len, fin_in_window && !d->fin, ts);
      fin_ok = fin_in_window && !d->fin;
    } else {
      m.counters[MLY_CNT_OOO_DROP]++;
    }
  } else if (fin && !d->fin) {
    if (m.cfg.reasm_model && d->nranges) in_path = 1;
    if (desc->seq == d->rcv_nxt && d->nranges == 0) {
      d->fin = 1;
      fin_ok = 1;
    } else if (SEQ_LT(d->rcv_nxt, desc->seq) && fin_in_window) {
      /* A lone FIN above rcv_nxt stays only with the range that ends at it. Otherwise it is
         dropped uncounted, and a range that grows up to it later leaves without it. */
      uint64_t off = d->off_nxt + (desc->seq - d->rcv_nxt);
      if (m.cfg.reasm_model && range_ends_at(d, off)) {
        d->fin_buffered = 1;
        d->fin_off = off;
      }
      fin_ok = 1;
    }
  }
  if (fin && !fin_ok) {
    m.counters[MLY_CNT_OOW_FIN]++;
    anomaly(f, MLY_ANOM_OOW_FIN);
  }
  if (in_path) m.counters[MLY_CNT_OOO_SEGMENTS]++;
  if (f->dirs[0].fin && f->dirs[1].fin) f->state = ST_CLOSED;
  else if (f->dirs[0].fin || f->dirs[1].fin) f->state = ST_HALF_CLOSED;
}

static void udp_datagram(fref_t *fr, int cdir, const mly_desc_t *desc, const uint8_t *frame, uint64_t ts) {
  flow_t *f = fr->f;
  int rdir = cdir ^ f->init_cdir;
  dir_t *d = &f->dirs[rdir];
  uint32_t len = (uint32_t)desc->pl_len;
  f->last_seen = rtime(ts);
  d->pkts++;
  d->bytes = (d->bytes + len) & MLY_REC_BYTES_MASK;
  flow_start(fr, rdir, ts);
  if (f->action == MLY_ACT_HEADERS)
    emit_flow(fr, MLY_REC_HEADER, rdir, 0, (uint32_t)desc->pl_offset, ts, 0, frame, (uint32_t)desc->pl_offset);
  if (f->action == MLY_ACT_DROP) m.counters[MLY_CNT_ACTION_DROP]++;
  if (len == 0) return;
  {
    uint64_t offset = d->off_nxt;
    d->off_nxt += len;
    deliver(fr, rdir, offset, frame + desc->pl_offset, len, ts, 0);
  }
}

static void pickup_start(flow_t *f, int cdir, const mly_desc_t *desc) {
  f->init_cdir = cdir;
  f->pickup = 1;
  f->host_only = 0;
  f->dirs[0].wscale = 14;
  f->dirs[1].wscale = 14;
  start_dir(&f->dirs[0], desc->seq);
  if (desc->tcp_flags & MLY_TCP_ACK) start_dir(&f->dirs[1], desc->ack);
}

/* The table reads of the next frame's lookup fail on the ports of the mask: when the lookup reads a
   way there, its packet is dropped and no context is built */
static unsigned read_error_ports;

void mly_model_read_error(void) { read_error_ports = 3; }

void mly_model_read_error_ports(unsigned ports) { read_error_ports = ports & 3; }

/* Insert writes fail on the ports of the mask until it is cleared */
void mly_model_write_fault(unsigned ports) { m.write_fault_ports = ports & 3; }

/* Lowest failing port among those a lookup reads, or -1. The lookup reads the home way, the other
   way of the home pair when the pair holds a displaced flow, and the other pair when that does. */
static int lookup_failed_port(uint32_t h1, uint32_t h2) {
  uint32_t bucket = h1 & (((uint32_t)1 << m.buckets_log2) - 1);
  flow_t *ways = bucket_ways(bucket);
  unsigned home = h2 & 3;
  unsigned read = 1u << (home >> 1);
  int w;
  for (w = 0; w < 4; w++)
    if (ways[w].valid && (ways[w].h2 & 3) != (unsigned)w && (unsigned)(w >> 1) != (home >> 1)) read |= 1u << (w >> 1);
  read &= read_error_ports;
  if (!read) return -1;
  return (read & 1) ? 0 : 1;
}

/* Flow ID of a key in the table, 0 when absent */
uint32_t mly_model_flow_of(const mly_key_t *key) {
  uint32_t h1;
  uint32_t h2;
  fref_t fr;
  mly_model_hash(key, &h1, &h2);
  return lookup(key, h1, &fr) ? fr.id : 0;
}

/* A write-back of the flow failed: it ends from its on-chip copy with anomaly bit 6, and its place
   is free. */
uint32_t mly_model_write_error(const mly_key_t *key) {
  uint32_t h1;
  uint32_t h2;
  fref_t fr;
  mly_model_hash(key, &h1, &h2);
  if (!lookup(key, h1, &fr)) return 0;
  m.counters[MLY_CNT_MEM_WR_ERR]++;
  mem_error_event(fr.id, ((fr.id >> 9) & 1) | 4 | bad_place(fr.id >> 10, (fr.id >> 8) & 3));
  anomaly(fr.f, MLY_ANOM_WRITE_ERR);
  end_flow(&fr, MLY_END_WRITE_ERR, 0);
  group_commit();
  return fr.id;
}

/* A load of the flow's reassembly record or of an index block failed on the next item that needs
   it. The directions of the mask (bit 0 for direction 0) lose their buffered bytes and go on with
   nothing buffered, keeping rcv_nxt. The model frees their blocks, although the block keeps those
   that only the unreadable block named, so FREE_BLOCKS is then the testbench's to work out. */
int mly_model_buffer_lost(const mly_key_t *key, unsigned dirs) {
  uint32_t h1;
  uint32_t h2;
  fref_t fr;
  int rdir;
  int i;
  mly_model_hash(key, &h1, &h2);
  if (!lookup(key, h1, &fr)) return 0;
  for (rdir = 0; rdir < 2; rdir++) {
    dir_t *d = &fr.f->dirs[rdir];
    if (!(dirs >> rdir & 1)) continue;
    for (i = 0; i < d->nranges; i++) range_free(&d->ranges[i]);
    d->nranges = 0;
    d->fin_buffered = 0;
  }
  sync_blocks(fr.f);
  return 1;
}

/* Eviction command of the flow under LOW_WATER, made at time ts. Every hole of both directions is
   abandoned as a gap and the ranges above it leave, and the flow stays. A flow that buffers nothing
   is left alone. Returns 1 when the flow gave up buffered data. */
int mly_model_evict(const mly_key_t *key, uint64_t ts) {
  uint32_t h1;
  uint32_t h2;
  fref_t fr;
  int rdir;
  mly_model_hash(key, &h1, &h2);
  if (!lookup(key, h1, &fr)) return 0;
  if (!fr.f->dirs[0].nranges && !fr.f->dirs[1].nranges) return 0;
  m.counters[MLY_CNT_SEG_EVICT]++;
  m.releasing++;
  for (rdir = 0; rdir < 2; rdir++) flush_ranges(&fr, rdir, ts);
  m.releasing--;
  sync_blocks(fr.f);
  group_commit();
  return 1;
}

/* Segment and byte counts of one direction of a live flow (rdir 0 from the initiator), as a test
   writes them into its table record; returns 0 when the flow is absent */
int mly_model_set_counts(const mly_key_t *key, unsigned rdir, uint32_t pkts, uint64_t bytes) {
  uint32_t h1;
  uint32_t h2;
  fref_t fr;
  mly_model_hash(key, &h1, &h2);
  if (rdir > 1 || !lookup(key, h1, &fr)) return 0;
  fr.f->dirs[rdir].pkts = pkts;
  fr.f->dirs[rdir].bytes = bytes & MLY_REC_BYTES_MASK;
  return 1;
}

/* One frame through the whole block */
static void frame_body(int port, uint64_t ts, unsigned status, const uint8_t *bytes, int len);

/* With the age walk running, a timed-out flow ends at the first frame time past its timeout. The
   block may end it up to one walk pass later, which a test must leave room for. */
void mly_model_frame(int port, uint64_t ts, unsigned status, const uint8_t *bytes, int len) {
  frame_body(port, ts, status, bytes, len);
  group_commit();
  if (m.cfg.age_each_frame && m.cfg.dp_enable) mly_model_age(m.now_ts);
}

static void frame_body(int port, uint64_t ts, unsigned status, const uint8_t *bytes, int len) {
  mly_desc_t desc;
  mly_key_t key;
  int cdir = 0;
  uint32_t h1 = 0;
  uint32_t h2 = 0;
  uint32_t now = rtime(ts);
  unsigned err;
  fref_t fr;

  m.last_flow_id = 0;
  frame_port = port;
  m.counters[port ? MLY_CNT_RX1_FRAMES : MLY_CNT_RX0_FRAMES]++;
  if (!m.cfg.dp_enable) {
    m.counters[MLY_CNT_RX_DISABLED]++;
    return;
  }
  if (ts > m.now_ts) m.now_ts = ts;

  err = mly_model_parse(bytes, len, status, &desc);
  if (desc.key_formed) {
    mly_model_key(&desc, &key, &cdir);
    mly_model_hash(&key, &h1, &h2);
  }
  if (err != MLY_PERR_NONE) {
    m.counters[MLY_CNT_RX_FCS + err - MLY_PERR_FCS]++;
    /* Malformed frames go to queue 0, other protocols to the queue of their key */
    if (err == MLY_PERR_PROTO && m.cfg.exc_other_en)
      exception(port, bytes, len, ts, err, 0, (int)mly_model_queue_of(h2));
    else if (err != MLY_PERR_PROTO && m.cfg.exc_malformed_en)
      exception(port, bytes, len, ts, err, 0, 0);
    return;
  }

  /* UDP */
  if (desc.proto == 17) {
    if (!lookup(&key, h1, &fr)) {
      if (!insert(&key, h1, h2, ts, &fr)) {
        untracked(bytes, len, ts, h2);
        return;
      }
      fr.f->udp = 1;
      fr.f->init_cdir = cdir;
    }
    cache_touch(fr.f, fr.id >> 10);
    m.last_flow_id = fr.id;
    if (fr.f->host_only) {
      fr.f->host_only = 0;
      fr.f->udp = 1;
      fr.f->init_cdir = cdir;
      fr.f->start_pending = 1;
    }
    udp_datagram(&fr, cdir, &desc, bytes, ts);
    return;
  }

  /* TCP handshake */
  if (desc.tcp_flags & MLY_TCP_SYN) {
    if (desc.tcp_flags & MLY_TCP_ACK) ho_synack(&key, cdir, &desc, h2, now);
    else ho_syn(&key, cdir, &desc, h2, now);
    return;
  }

  if (read_error_ports) {
    int failed = lookup_failed_port(h1, h2);
    read_error_ports = 0;
    if (failed >= 0) {
      uint32_t bucket = h1 & (((uint32_t)1 << m.buckets_log2) - 1);
      m.counters[MLY_CNT_MEM_RD_ERR]++;
      m.counters[MLY_CNT_PARKED_DROP]++;
      mem_error_event(flow_id_of(bucket, h2 & 3, 0), (unsigned)failed);
      return;
    }
  }

  {
    ho_t *set = ho_set(h2);
    ho_t *e;
    int hit;
    ho_expire(set, now);
    e = ho_find(set, &key);
    hit = lookup(&key, h1, &fr);
    if (e && e->state == HO_SYNACK && e->init_cdir == cdir && (desc.tcp_flags & MLY_TCP_ACK) &&
        !(desc.tcp_flags & MLY_TCP_RST) && desc.ack == e->isn_resp + 1) {
      ho_t note = *e;
      e->state = HO_FREE;
      m.ho_count--;
      m.counters[MLY_CNT_HO_PROMOTED]++;
      if (hit && fr.f->dirs[0].isn == note.isn_init && fr.f->dirs[1].isn == note.isn_resp && !fr.f->pickup) {
        /* same connection already in the table */
      } else {
        if (hit) {
          uint32_t bucket = fr.id >> 10;
          unsigned way = (fr.id >> 8) & 3;
          uint8_t gen;
          end_flow(&fr, MLY_END_REUSED, ts);
          m.counters[MLY_CNT_REUSED_PORTS]++;
          gen = (uint8_t)(fr.f->gen + 1);
          clear_flow(fr.f);
          fr.f->valid = 1;
          fr.f->gen = gen;
          fr.f->key = key;
          fr.f->h2 = h2;
          fr.f->action = m.cfg.default_action;
          fr.f->byte_limit = m.cfg.default_byte_limit;
          fr.f->first_seen = now;
          fr.f->last_seen = now;
          fr.f->start_pending = 1;
          fr.id = flow_id_of(bucket, way, gen);
          fr.f->id = fr.id;
          /* The new flow takes the old one's place without a table insert and starts with the mark,
             which is its first raise */
          anomaly(fr.f, MLY_ANOM_REUSED);
        } else if (!insert(&key, h1, h2, ts, &fr)) {
          untracked(bytes, len, ts, h2);
          return;
        }
        fr.f->init_cdir = note.init_cdir;
        fr.f->ws_ok = note.ws_init_valid && note.ws_resp_valid;
        start_dir(&fr.f->dirs[0], note.isn_init + 1);
        start_dir(&fr.f->dirs[1], note.isn_resp + 1);
        fr.f->dirs[0].wscale = fr.f->ws_ok ? note.ws_init : 0;
        fr.f->dirs[1].wscale = fr.f->ws_ok ? note.ws_resp : 0;
      }
    } else if (!hit) {
      if ((desc.tcp_flags & MLY_TCP_RST) || !m.cfg.pickup_en) {
        untracked(bytes, len, ts, h2);
        return;
      }
      if (!insert(&key, h1, h2, ts, &fr)) {
        untracked(bytes, len, ts, h2);
        return;
      }
      pickup_start(fr.f, cdir, &desc);
    } else if (fr.f->host_only) {
      pickup_start(fr.f, cdir, &desc);
      fr.f->start_pending = 1;
    }
  }
  cache_touch(fr.f, fr.id >> 10);
  m.last_flow_id = fr.id;
  tcp_segment(&fr, cdir, &desc, bytes, ts);
  if (fr.f->valid) sync_blocks(fr.f);
}

/* Host commands */
static uint64_t bits_of(const uint8_t *b, int lo, int width) {
  uint64_t v = 0;
  int i;
  for (i = 0; i < width; i++) {
    int bit = lo + i;
    if (b[bit >> 3] >> (bit & 7) & 1) v |= (uint64_t)1 << i;
  }
  return v;
}

static void addr_of(const uint8_t *b, int lo, uint8_t *addr) {
  int i;
  for (i = 0; i < 16; i++) addr[15 - i] = (uint8_t)bits_of(b, lo + 8 * i, 8);
}

static void cmd_done(unsigned tag, unsigned status) {
  mly_event_t e;
  memset(&e, 0, sizeof(e));
  e.etype = MLY_EVT_CMD_DONE;
  e.tag = tag;
  e.status = status;
  post_event(&e);
}

static void command_body(const uint8_t *beats, int nbeats);

void mly_model_command(const uint8_t *beats, int nbeats) {
  command_body(beats, nbeats);
  group_commit();
}

static void command_body(const uint8_t *beats, int nbeats) {
  unsigned op = (unsigned)bits_of(beats, 0, 4);
  unsigned tag = (unsigned)bits_of(beats, 4, 8);
  unsigned action = (unsigned)bits_of(beats, 12, 2);
  uint32_t limit = (uint32_t)bits_of(beats, 14, 24);
  mly_key_t key;
  uint32_t h1;
  uint32_t h2;
  fref_t fr;
  int hit = 0;

  if (op == 5 && nbeats == 1) {
    size_t n = (size_t)1 << m.buckets_log2;
    size_t b;
    for (b = 0; b < n; b++) {
      int w;
      if (!m.buckets[b]) continue;
      for (w = 0; w < 4; w++) {
        if (!m.buckets[b][w].valid) continue;
        fr.f = &m.buckets[b][w];
        fr.id = flow_id_of((uint32_t)b, (unsigned)w, fr.f->gen);
        end_flow(&fr, MLY_END_HOST, m.now_ts);
      }
    }
    cmd_done(tag, 0);
    return;
  }
  if (op < 1 || op > 5 || nbeats != 4) {
    cmd_done(tag, 4);
    return;
  }

  /* Key in the low 309 bits of beats 1 to 3 */
  {
    const uint8_t *k = beats + 16;
    memset(&key, 0, sizeof(key));
    key.vid = (uint16_t)bits_of(k, 0, 12);
    key.proto = (uint8_t)bits_of(k, 12, 8);
    key.port_hi = (uint16_t)bits_of(k, 20, 16);
    key.port_lo = (uint16_t)bits_of(k, 36, 16);
    addr_of(k, 52, key.addr_hi);
    addr_of(k, 180, key.addr_lo);
    key.ipv6 = (int)bits_of(k, 308, 1);
  }
  mly_model_hash(&key, &h1, &h2);
  hit = lookup(&key, h1, &fr);
  if (hit) cache_touch(fr.f, fr.id >> 10);

  switch (op) {
    case 1:
      if (!hit) {
        if (!insert(&key, h1, h2, m.now_ts, &fr)) {
          cmd_done(tag, 2);
          return;
        }
        fr.f->host_only = 1;
        fr.f->udp = key.proto == 17;
      }
      fr.f->action = action;
      fr.f->byte_limit = limit;
      cmd_done(tag, 0);
      break;
    case 2:
      if (hit) end_flow(&fr, MLY_END_HOST, m.now_ts);
      cmd_done(tag, hit ? 0 : 1);
      break;
    case 3: {
      mly_event_t e;
      int rdir;
      memset(&e, 0, sizeof(e));
      e.etype = MLY_EVT_QUERY;
      e.tag = tag;
      e.status = hit ? 0 : 1;
      if (hit) {
        e.flow_id = fr.id;
        e.anomalies = fr.f->anomalies;
        for (rdir = 0; rdir < 2; rdir++) {
          e.pkts[rdir] = fr.f->dirs[rdir].pkts;
          e.bytes[rdir] = fr.f->dirs[rdir].bytes & 0xfffffffffull;
        }
      }
      post_event(&e);
      break;
    }
    case 4:
      if (hit) {
        fr.f->action = action;
        fr.f->byte_limit = limit;
      }
      cmd_done(tag, hit ? 0 : 1);
      break;
    default:
      break;
  }
}

/* A timeout of 2**31 or more never expires, and an age that is negative in serial arithmetic is 0 */
static int timed_out(uint32_t now, uint32_t since, uint32_t timeout) {
  int32_t age = (int32_t)(now - since);
  return timeout < 0x80000000u && age > 0 && (uint32_t)age > timeout;
}

/* Age walk at time ts over every flow */
void mly_model_age(uint64_t ts) {
  uint32_t now = rtime(ts);
  size_t n = (size_t)1 << m.buckets_log2;
  size_t b;
  for (b = 0; b < n; b++) {
    int w;
    if (!m.buckets[b]) continue;
    for (w = 0; w < 4; w++) {
      flow_t *f = &m.buckets[b][w];
      fref_t fr;
      int rdir;
      if (!f->valid) continue;
      fr.f = f;
      fr.id = flow_id_of((uint32_t)b, (unsigned)w, f->gen);
      for (rdir = 0; rdir < 2; rdir++)
        if (f->dirs[rdir].nranges && timed_out(now, f->dirs[rdir].hole_since, m.cfg.hole_timeout)) {
          dir_t *d = &f->dirs[rdir];
          uint64_t to = d->ranges[0].start;
          m.counters[MLY_CNT_HOLE_EXPIRED]++;
          m.releasing++;
          gap(&fr, rdir, d->off_nxt, to - d->off_nxt, ts, 0);
          set_rcv_to(d, to);
          release(&fr, rdir);
          m.releasing--;
          d->hole_since = now;
          sync_blocks(f);
        }
      if (is_closed(f) && timed_out(now, f->last_seen, m.cfg.closed_timeout)) end_flow(&fr, MLY_END_FIN, ts);
      else if (timed_out(now, f->last_seen, m.cfg.idle_timeout)) end_flow(&fr, MLY_END_IDLE, ts);
      group_commit();
    }
  }
}

void mly_model_cache_forget(void) {
  size_t n = (size_t)1 << m.buckets_log2;
  size_t b;
  for (b = 0; b < n; b++) {
    int w;
    if (!m.buckets[b]) continue;
    for (w = 0; w < 4; w++) m.buckets[b][w].cached = 0;
  }
  memset(m.cache, 0, sizeof(m.cache));
  memset(m.cache_next, 0, sizeof(m.cache_next));
}

/* Expected records and events */
static int copy_out(size_t i, int *queue, mly_hdr_t *hdr, uint8_t *payload, int max) {
  orec_t *r = &m.recs[i];
  uint32_t n = r->bytes ? r->hdr.len : 0;
  if (queue) *queue = r->queue;
  *hdr = r->hdr;
  if (payload && n) memcpy(payload, r->bytes, n > (uint32_t)max ? (size_t)max : n);
  return 1;
}

int mly_model_next_record(int queue, mly_hdr_t *hdr, uint8_t *payload, int max) {
  size_t *c = &m.queue_cursor[queue & 15];
  while (*c < m.rec_count && m.recs[*c].queue != queue) (*c)++;
  if (*c >= m.rec_count) return 0;
  copy_out((*c)++, NULL, hdr, payload, max);
  return 1;
}

int mly_model_next_any(int *queue, mly_hdr_t *hdr, uint8_t *payload, int max) {
  if (m.any_cursor >= m.rec_count) return 0;
  copy_out(m.any_cursor++, queue, hdr, payload, max);
  return 1;
}

int mly_model_any_waiting(void) { return m.any_cursor < m.rec_count; }

int mly_model_next_event(mly_event_t *e) {
  if (m.evt_cursor >= m.evt_count) return 0;
  *e = m.events[m.evt_cursor++];
  return 1;
}

uint64_t mly_model_counter(int index) { return index >= 0 && index < MLY_NUM_COUNTERS ? m.counters[index] : 0; }

uint32_t mly_model_last_flow_id(void) { return m.last_flow_id; }

/* Records the block skipped at a full queue, which the model cannot time. The testbench names the
   data bytes of each skipped record, and a gap it saw raises the flow's gap-sent flag: 1 when that
   is the flag's first raise, 0 when it was raised before, -1 when the flow has ended. */
void mly_model_queue_skip(int queue, uint32_t bytes) { m.queue_skipped[queue & 15] += bytes; }

uint64_t mly_model_queue_skipped(int queue) { return m.queue_skipped[queue & 15]; }

int mly_model_gap_seen(uint32_t flow_id) {
  uint32_t bucket = flow_id >> 10;
  flow_t *f;
  if (!m.buckets || bucket >> m.buckets_log2 || !m.buckets[bucket]) return -1;
  f = &m.buckets[bucket][(flow_id >> 8) & 3];
  if (!f->valid || f->id != flow_id) return -1;
  if (f->anomalies >> MLY_ANOM_GAP & 1) return 0;
  anomaly(f, MLY_ANOM_GAP);
  return 1;
}

int mly_model_bad_full(void) { return m.bad_full; }

uint32_t mly_model_free_blocks(void) { return MLY_SEG_BLOCKS - m.blocks_used; }

/* A stream offset strictly inside a release, where a gap of a skipped release may neither start
   nor end */
int mly_model_release_inside(uint32_t flow_id, unsigned dir, uint64_t offset) {
  size_t i;
  for (i = 0; i < m.group_count; i++) {
    const group_t *g = &m.groups[i];
    if (g->id == flow_id && g->dir == dir && g->start < offset && offset < g->stop) return 1;
  }
  return 0;
}

size_t mly_model_release_groups(void) { return m.group_count; }

mly_cfg_t *mly_model_cfg(void) { return &m.cfg; }

static void drop_outputs(void) {
  size_t i;
  for (i = 0; i < m.rec_count; i++) free(m.recs[i].bytes);
  m.rec_count = 0;
  m.any_cursor = 0;
  memset(m.queue_cursor, 0, sizeof(m.queue_cursor));
  m.evt_count = 0;
  m.evt_cursor = 0;
  memset(m.queue_skipped, 0, sizeof(m.queue_skipped));
  m.group_count = 0;
  m.open_count = 0;
  m.releasing = 0;
}

/* Reset values of the registers the model reads */
static void cfg_defaults(void) {
  static const uint32_t h1_reset[4] = {0x243F6A88u, 0x85A308D3u, 0x13198A2Eu, 0x03707344u};
  static const uint32_t h2_reset[4] = {0xA4093822u, 0x299F31D0u, 0x082EFA98u, 0xEC4E6C89u};
  static const uint32_t step_reset[4] = {0x00018000u, 0x0002C000u, 0x0003E000u, 0x0004F000u};
  int reasm = m.cfg.reasm_model;
  int i;
  char name[16];
  memset(&m.cfg, 0, sizeof(m.cfg));
  m.cfg.table_log2 = 4;
  m.cfg.queue_count = 16;
  m.cfg.pickup_en = 1;
  m.cfg.csum_enforce = 1;
  m.cfg.time_shift = 10;
  m.cfg.idle_timeout = 0x10000000u;
  m.cfg.closed_timeout = 0x00800000u;
  m.cfg.hole_timeout = 0x00100000u;
  m.cfg.ho_timeout = 0x00800000u;
  m.cfg.ho_synack_floor = 0x00100000u;
  m.cfg.quota_flow = 64;
  m.cfg.quota_prefix = 4096;
  m.cfg.prefix_len_v4 = 24;
  m.cfg.prefix_len_v6 = 48;
  m.cfg.ooo_share_entries = 64;
  m.cfg.ooo_share_cells = 256;
  for (i = 0; i < 4; i++) {
    snprintf(name, sizeof(name), "HO_STEP%d", i);
    mly_model_set(name, step_reset[i]);
    snprintf(name, sizeof(name), "H1_KEY%d", i);
    mly_model_set(name, h1_reset[i]);
    snprintf(name, sizeof(name), "H2_KEY%d", i);
    mly_model_set(name, h2_reset[i]);
  }
  m.cfg.reasm_model = reasm;
}

void mly_model_reset(int keep_table) {
  drop_outputs();
  memset(m.counters, 0, sizeof(m.counters));
  m.now_ts = 0;
  m.blocks_used = 0;
  memset(m.prefix_blocks, 0, sizeof(m.prefix_blocks));
  memset(m.ho, 0, (size_t)MLY_HO_SETS * MLY_HO_WAYS * sizeof(ho_t));
  m.ho_count = 0;
  if (keep_table) {
    mly_model_cache_forget();
    {
      unsigned log2 = m.buckets_log2;
      cfg_defaults();
      m.cfg.table_log2 = log2;
    }
  } else {
    cfg_defaults();
    mly_model_table_init();
  }
}

void mly_model_init(void) {
  if (!m.ho) m.ho = (ho_t *)calloc((size_t)MLY_HO_SETS * MLY_HO_WAYS, sizeof(ho_t));
  m.cfg.reasm_model = 1;
  mly_model_reset(0);
}

/* OOO_SHARE_DROP and CMP_SKIP stay at zero here, because whether the share is used up or a compare
   finds read beats left depends on timing the model does not see */
static const char *const counter_names[MLY_NUM_COUNTERS] = {
    "RX0_FRAMES",     "RX1_FRAMES",      "RX_FCS",         "RX_TRUNC",      "RX_OVERSIZE",  "RX_RUNT",
    "RX_ETHERTYPE",   "RX_IP_VERSION",   "RX_IHL",         "RX_IP_LEN",     "RX_IP_CSUM",   "RX_FRAGMENT",
    "RX_CHAIN",       "RX_TCP_DOFF",     "RX_TCP_OPT",     "RX_UDP_LEN",    "RX_L4_CSUM",   "RX_PROTO",
    "RX_DISABLED",    "HO_EVICT_SYN",    "HO_EVICT_SYNACK", "HO_EXPIRED",   "HO_PROMOTED",  "TAB_INSERT",
    "TAB_INSERT_FAIL", "TAB_REPLACED",   "UNTRACKED",      "MEM_RD_ERR",    "MEM_WR_ERR",   "PARKED_DROP",
    "OOW_RST",        "OOW_FIN",         "OOW_DATA",       "RETRANS_TRIM",  "OOO_SEGMENTS", "OOO_DROP",
    "QUOTA_DROP",     "RANGE_DROP",      "CONFLICT",       "GAP_RECORDS",   "QUEUE_SKIP",   "ACTION_DROP",
    "EVT_DROP",       "FLOW_END",        "REUSED_PORTS",
    "SEG_ALLOC_FAIL", "SEG_FLOW_QUOTA", "SEG_PREFIX_QUOTA", "SEG_EVICT", "SEG_RD_ERR", "SEG_WR_ERR", "HOLE_EXPIRED", "END_FIN", "END_RST", "END_IDLE", "END_HOST", "END_REPLACED", "END_WRITE_ERR", "BAD_PLACE_FULL",
    "OOO_SHARE_DROP", "CMP_SKIP"};

static const char *const error_names[] = {"NONE",     "FCS",      "TRUNC",    "OVERSIZE", "RUNT",    "ETHERTYPE",
                                          "IP_VERSION", "IHL",    "IP_LEN",   "IP_CSUM",  "FRAGMENT", "CHAIN",
                                          "TCP_DOFF", "TCP_OPT",  "UDP_LEN",  "L4_CSUM",  "PROTO"};

const char *mly_model_counter_name(int index) {
  return index >= 0 && index < MLY_NUM_COUNTERS ? counter_names[index] : "";
}

int mly_model_counter_index(const char *name) {
  int i;
  for (i = 0; i < MLY_NUM_COUNTERS; i++)
    if (!strcmp(counter_names[i], name)) return i;
  return -1;
}

int mly_model_error_index(const char *name) {
  unsigned i;
  for (i = 0; i < sizeof(error_names) / sizeof(error_names[0]); i++)
    if (!strcmp(error_names[i], name)) return (int)i;
  return -1;
}

/* Register values by name */
int mly_model_set(const char *name, uint64_t v) {
  mly_cfg_t *c = &m.cfg;
  if (!strcmp(name, "DP_ENABLE")) c->dp_enable = (int)v;
  else if (!strcmp(name, "TABLE_LOG2")) c->table_log2 = (unsigned)v;
  else if (!strcmp(name, "QUEUE_COUNT")) c->queue_count = (unsigned)v;
  else if (!strcmp(name, "DEFAULT_ACTION")) c->default_action = (unsigned)v & 3;
  else if (!strcmp(name, "DEFAULT_BYTE_LIMIT")) c->default_byte_limit = (uint32_t)v & 0xffffff;
  else if (!strcmp(name, "OVERLAP_LAST_WINS")) c->overlap_last_wins = (int)v;
  else if (!strcmp(name, "PICKUP_EN")) c->pickup_en = (int)v;
  else if (!strcmp(name, "CSUM_ENFORCE")) c->csum_enforce = (int)v;
  else if (!strcmp(name, "EXC_MALFORMED_EN")) c->exc_malformed_en = (int)v;
  else if (!strcmp(name, "EXC_OTHER_EN")) c->exc_other_en = (int)v;
  else if (!strcmp(name, "TIME_SHIFT")) c->time_shift = (unsigned)v;
  else if (!strcmp(name, "IDLE_TIMEOUT")) c->idle_timeout = (uint32_t)v;
  else if (!strcmp(name, "CLOSED_TIMEOUT")) c->closed_timeout = (uint32_t)v;
  else if (!strcmp(name, "HOLE_TIMEOUT")) c->hole_timeout = (uint32_t)v;
  else if (!strcmp(name, "HO_TIMEOUT")) c->ho_timeout = (uint32_t)v;
  else if (!strcmp(name, "HO_SYNACK_FLOOR")) c->ho_synack_floor = (uint32_t)v;
  else if (!strncmp(name, "HO_STEP", 7) && name[7] >= '0' && name[7] <= '3') {
    c->ho_steps[name[7] - '0'].threshold = (unsigned)(v & 0xffff);
    c->ho_steps[name[7] - '0'].shift = (unsigned)(v >> 16) & 31;
  } else if (!strcmp(name, "QUOTA_FLOW")) c->quota_flow = (unsigned)v & 0xffff;
  else if (!strcmp(name, "QUOTA_PREFIX")) c->quota_prefix = (unsigned)v & 0xffff;
  else if (!strcmp(name, "PREFIX_LEN")) {
    c->prefix_len_v4 = (unsigned)v & 63;
    c->prefix_len_v6 = (unsigned)(v >> 8) & 127;
    if (c->prefix_len_v4 > 32) c->prefix_len_v4 = 32;
    if (c->prefix_len_v6 > 128) c->prefix_len_v6 = 128;
  }
  else if (!strncmp(name, "H1_KEY", 6) || !strncmp(name, "H2_KEY", 6)) {
    /* H1_KEY0..3 and H2_KEY0..3, word 0 least significant */
    uint8_t *key = name[1] == '1' ? c->h1_key : c->h2_key;
    int word = name[6] ? name[6] - '0' : 0;
    int i;
    if (word < 0 || word > 3) return 0;
    for (i = 0; i < 4; i++) key[15 - (word * 4 + i)] = (uint8_t)(v >> (8 * i));
  } else if (!strcmp(name, "OOO_SHARE")) {
    c->ooo_share_entries = (unsigned)v & 0x1ff;
    c->ooo_share_cells = (unsigned)(v >> 16) & 0x7ff;
  } else if (!strcmp(name, "REASM_MODEL")) c->reasm_model = (int)v;
  else if (!strcmp(name, "AGE_EACH_FRAME")) c->age_each_frame = (int)v;
  else return 0;
  return 1;
}
