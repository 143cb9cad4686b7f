/* Flows and frames of the full-size throughput run, drawn from a seed */
#include <stdint.h>
#include <stdlib.h>
#include <string.h>

#include "mly_model.h"
#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

#define PAYLOAD 6

typedef struct {
  uint32_t addr[2];
  uint16_t port[2];
  uint32_t isn[2];
  uint32_t sent[2];
  uint32_t acked[2];
  int touched;
} tflow_t;

typedef struct {
  int flow;
  int dir;
  uint32_t offset;
} tpkt_t;

static tflow_t *tflows;
static int tflow_count;
static tpkt_t *tpkts;
static int tpkt_count;
static uint32_t trng = 1;
static uint8_t tframe[64];

static uint32_t trand(void) {
  trng ^= trng << 13;
  trng ^= trng >> 17;
  trng ^= trng << 5;
  return trng;
}

static void wr16(uint8_t *p, unsigned v) {
  p[0] = (uint8_t)(v >> 8);
  p[1] = (uint8_t)v;
}

static void wr32(uint8_t *p, uint32_t v) {
  wr16(p, v >> 16);
  wr16(p + 2, v & 0xffff);
}

static uint32_t add16(uint32_t sum, const uint8_t *p, int len) {
  int i;
  for (i = 0; i + 1 < len; i += 2) sum += ((uint32_t)p[i] << 8) | p[i + 1];
  if (len & 1) sum += (uint32_t)p[len - 1] << 8;
  return sum;
}

static unsigned fold16(uint32_t sum) {
  while (sum >> 16) sum = (sum & 0xffff) + (sum >> 16);
  return ~sum & 0xffff;
}

/* 60-byte IPv4 TCP frame with six payload bytes, 64 bytes on the wire with its FCS */
static int tbuild(const tflow_t *f, int dir, uint32_t offset, uint32_t ack_offset) {
  uint8_t *ip = tframe + 14;
  uint8_t *tcp = ip + 20;
  uint32_t sum;
  int i;
  memset(tframe, 0, sizeof(tframe));
  wr32(tframe, 0x02000000u);
  wr16(tframe + 4, 1);
  wr32(tframe + 6, 0x02000000u);
  wr16(tframe + 10, 2);
  wr16(tframe + 12, 0x0800);
  ip[0] = 0x45;
  wr16(ip + 2, 20 + 20 + PAYLOAD);
  ip[8] = 64;
  ip[9] = 6;
  wr32(ip + 12, f->addr[dir]);
  wr32(ip + 16, f->addr[dir ^ 1]);
  wr16(ip + 10, fold16(add16(0, ip, 20)));
  wr16(tcp, f->port[dir]);
  wr16(tcp + 2, f->port[dir ^ 1]);
  wr32(tcp + 4, f->isn[dir] + 1 + offset);
  wr32(tcp + 8, f->isn[dir ^ 1] + 1 + ack_offset);
  tcp[12] = 5 << 4;
  tcp[13] = 0x18;
  wr16(tcp + 14, 1024);
  for (i = 0; i < PAYLOAD; i++) tcp[20 + i] = (uint8_t)((offset + (uint32_t)i) * 131u + (uint32_t)dir * 7u + f->port[0]);
  sum = add16(0, ip + 12, 8) + 6 + 20 + PAYLOAD;
  sum = add16(sum, tcp, 20 + PAYLOAD);
  wr16(tcp + 16, fold16(sum));
  return 60;
}

/* Flows sit in their home way, one per (bucket, way), so no hint bit is needed after the preload */
int mly_t1_setup(int flows, int table_log2, int seed, int packets, int displace_pct) {
  uint32_t mask = (1u << table_log2) - 1;
  uint8_t *used = (uint8_t *)calloc(((size_t)mask + 1) * 4 / 8 + 1, 1);
  int n = 0;
  int i;
  int touched = 0;
  free(tflows);
  free(tpkts);
  trng = (uint32_t)seed * 2654435761u + 1;
  tflows = (tflow_t *)calloc((size_t)flows, sizeof(tflow_t));
  while (n < flows) {
    tflow_t *f = &tflows[n];
    mly_desc_t d;
    mly_key_t k;
    int cdir;
    uint32_t h1;
    uint32_t h2;
    size_t slot;
    f->addr[0] = 0x0a000000u | (trand() & 0xffffff);
    f->addr[1] = 0xc0a80000u | (trand() & 0xffff);
    f->port[0] = (uint16_t)(1024 + trand() % 60000);
    f->port[1] = 443;
    f->isn[0] = trand();
    f->isn[1] = trand();
    mly_model_parse(tframe, tbuild(f, 0, 0, 0), 0, &d);
    mly_model_key(&d, &k, &cdir);
    mly_model_hash(&k, &h1, &h2);
    slot = (size_t)(h1 & mask) * 4 + (h2 & 3);
    if (used[slot / 8] & (1u << (slot % 8))) continue;
    used[slot / 8] |= (uint8_t)(1u << (slot % 8));
    n++;
  }
  free(used);
  tflow_count = flows;

  /* Packets drawn uniformly over the flows, each taking the next offset of its direction */
  tpkt_count = packets;
  tpkts = (tpkt_t *)calloc((size_t)packets, sizeof(tpkt_t));
  for (i = 0; i < packets; i++) {
    tflow_t *f;
    tpkts[i].flow = (int)(trand() % (uint32_t)flows);
    tpkts[i].dir = (int)(trand() & 1);
    f = &tflows[tpkts[i].flow];
    tpkts[i].offset = f->sent[tpkts[i].dir];
    f->sent[tpkts[i].dir] += PAYLOAD;
    if (!f->touched) touched++;
    f->touched = 1;
  }

  /* Displaced packets move up to four places later */
  for (i = 0; i + 4 < packets; i++) {
    if ((int)(trand() % 100) < displace_pct) {
      int by = 1 + (int)(trand() % 4);
      tpkt_t moved = tpkts[i];
      memmove(&tpkts[i], &tpkts[i + 1], (size_t)by * sizeof(tpkt_t));
      tpkts[i + by] = moved;
      i += by;
    }
  }
  return touched;
}

int mly_t1_touched(int flow) { return flow < tflow_count && tflows[flow].touched; }

unsigned mly_t1_isn(int flow, int dir) { return tflows[flow].isn[dir]; }

static void copy_frame(const svOpenArrayHandle bytes, int len) {
  int i;
  for (i = 0; i < len; i++) *(uint8_t *)svGetArrElemPtr1(bytes, i) = tframe[i];
}

/* A frame of the flow from its initiator, for its key */
int mly_t1_flow_frame(int flow, const svOpenArrayHandle bytes) {
  int len = tbuild(&tflows[flow], 0, 0, 0);
  copy_frame(bytes, len);
  return len;
}

/* Packet n; the acknowledgment is the other direction's in-order frontier as it has arrived */
int mly_t1_frame(int n, const svOpenArrayHandle bytes, int *port, int *flow) {
  tpkt_t *p;
  tflow_t *f;
  int len;
  if (n >= tpkt_count) return 0;
  p = &tpkts[n];
  f = &tflows[p->flow];
  len = tbuild(f, p->dir, p->offset, f->acked[p->dir ^ 1]);
  if (p->offset == f->acked[p->dir]) f->acked[p->dir] += PAYLOAD;
  copy_frame(bytes, len);
  *port = p->dir;
  *flow = p->flow;
  return len;
}

#ifdef __cplusplus
}
#endif
