/* Flows and frames of the full-size throughput run, drawn from a seed */
#include <stdint.h>
#include <stdlib.h>
#include <string.h>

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

/* 60-byte IPv4 TCP frame, 64 bytes on the wire with its FCS, with six payload bytes or none */
static int tframe_of(const tflow_t *f, int dir, uint32_t seq, uint32_t ack, unsigned flags, int payload) {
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
  wr16(ip + 2, (unsigned)(20 + 20 + payload));
  ip[8] = 64;
  ip[9] = 6;
  wr32(ip + 12, f->addr[dir]);
  wr32(ip + 16, f->addr[dir ^ 1]);
  wr16(ip + 10, fold16(add16(0, ip, 20)));
  wr16(tcp, f->port[dir]);
  wr16(tcp + 2, f->port[dir ^ 1]);
  wr32(tcp + 4, seq);
  wr32(tcp + 8, ack);
  tcp[12] = 5 << 4;
  tcp[13] = (uint8_t)flags;
  wr16(tcp + 14, 1024);
  for (i = 0; i < payload; i++) tcp[20 + i] = (uint8_t)((seq + (uint32_t)i) * 131u + (uint32_t)dir * 7u);
  sum = add16(0, ip + 12, 8) + 6 + 20 + (uint32_t)payload;
  sum = add16(sum, tcp, 20 + payload);
  wr16(tcp + 16, fold16(sum));
  return 60;
}

static int tbuild(const tflow_t *f, int dir, uint32_t offset, uint32_t ack_offset) {
  return tframe_of(f, dir, f->isn[dir] + 1 + offset, f->isn[dir ^ 1] + 1 + ack_offset, 0x18, PAYLOAD);
}

int mly_t1_setup(int flows, int seed, int packets, int displace_pct) {
  int i;
  int touched = 0;
  free(tflows);
  free(tpkts);
  trng = (uint32_t)seed * 2654435761u + 1;
  tflows = (tflow_t *)calloc((size_t)flows, sizeof(tflow_t));
  for (i = 0; i < flows; i++) {
    tflow_t *f = &tflows[i];
    f->addr[0] = 0x0a000000u | (trand() & 0xffffff);
    f->addr[1] = 0xc0a80000u | (trand() & 0xffff);
    f->port[0] = (uint16_t)(1024 + trand() % 60000);
    f->port[1] = 443;
    f->isn[0] = trand();
    f->isn[1] = trand();
  }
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

/* Swaps a share of the packets, given in parts per 10,000, with the next packet of their flow and
   direction. The later packet is sent first and the earlier one right behind it on the same input. */
int mly_t1_swap(int per_10k) {
  int i;
  int j;
  int swapped = 0;
  for (i = 0; i + 1 < tpkt_count; i++) {
    tpkt_t later;
    if ((int)(trand() % 10000) >= per_10k) continue;
    for (j = i + 1; j < tpkt_count; j++)
      if (tpkts[j].flow == tpkts[i].flow && tpkts[j].dir == tpkts[i].dir) break;
    if (j == tpkt_count) continue;
    later = tpkts[j];
    memmove(&tpkts[i + 1], &tpkts[i], (size_t)(j - i) * sizeof(tpkt_t));
    tpkts[i] = later;
    swapped++;
    i++;
  }
  return swapped;
}

int mly_t1_touched(int flow) { return flow < tflow_count && tflows[flow].touched; }

static void copy_frame(const svOpenArrayHandle bytes, int len) {
  int i;
  for (i = 0; i < len; i++) *(uint8_t *)svGetArrElemPtr1(bytes, i) = tframe[i];
}

/* Handshake of a flow: step 0 the SYN, 1 the SYN-ACK, 2 the completing ACK */
int mly_t1_handshake(int flow, int step, const svOpenArrayHandle bytes, int *port) {
  const tflow_t *f = &tflows[flow];
  int len;
  if (step == 0) len = tframe_of(f, 0, f->isn[0], 0, 0x02, 0);
  else if (step == 1) len = tframe_of(f, 1, f->isn[1], f->isn[0] + 1, 0x12, 0);
  else len = tframe_of(f, 0, f->isn[0] + 1, f->isn[1] + 1, 0x10, 0);
  copy_frame(bytes, len);
  *port = step == 1;
  return len;
}

/* Pickup segment of a flow: six bytes of direction 0 just below the first drawn packet, with the
   acknowledgment at the start of direction 1, so both directions start where the packets do */
int mly_t1_pickup(int flow, const svOpenArrayHandle bytes, int *port) {
  const tflow_t *f = &tflows[flow];
  int len = tframe_of(f, 0, f->isn[0] + 1 - PAYLOAD, f->isn[1] + 1, 0x18, PAYLOAD);
  copy_frame(bytes, len);
  *port = 0;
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
