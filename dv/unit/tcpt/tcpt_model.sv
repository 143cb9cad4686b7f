// Transaction-level reference of one TCP engine, predicting records, events, segments and retires
package tcpt_model_pkg;
  import mly_pkg::*;

  // Reference hashes of the key unit
  import "DPI-C" function void mly_hash(
    input bit [KEY_W-1:0] key,
    input bit [127:0] k1,
    input bit [127:0] k2,
    output int h1,
    output int h2
  );

  class tcpt_model;
    cfg_t cfg;
    flow_rec_t cells[CELLS_PER_ENGINE];
    logic [15:0] side_h2[CELLS_PER_ENGINE];
    bucket_t side_bucket[CELLS_PER_ENGINE];
    way_t side_way[CELLS_PER_ENGINE];

    odesc_t exp_od[$];
    event_t exp_ev[$];
    rseg_t exp_rseg[$];
    retire_t exp_ret[$];
    int ret_need_od[$];
    int ret_need_ev[$];
    int n_od;
    int n_ev;
    longint cnt[NUM_COUNTERS];
    bit [NUM_COUNTERS-1:0] item_cnt;
    bit verbose;
    // Notices out at mly_reasm whose frame a record holds, by frame
    int keep_frame[$];
    // Frames owed a free by the next retire from mly_reasm that names them: returned records
    // skipped for a full queue, and packets whose retire an end item replaced
    int skip_cell[$];
    int skip_frame[$];
    // Skip reports: queue and payload bytes of each data record skipped for a full queue
    int exp_skip_queue[$];
    int exp_skip_bytes[$];
    // Free-only descriptors and final gaps of victim ends sent to each full queue since its flag
    // was last seen low
    localparam int FORCED_LIMIT = 2;
    int free_used[NUM_QUEUES];
    // Room in the engine's segment queue for a port reuse's two items, taken from the engine like
    // the queue flags, and the cells that owe a retire standing for no dispatch
    bit two_room;
    bit extra_retire[CELLS_PER_ENGINE];
    // Items of each cell's flow out at mly_reasm, and flow ends held until mly_reasm has retired
    // the end item and every item of the flow ahead of it, and until their kept gaps found room
    typedef struct {
      int ecell;
      flow_id_t id;
      int left;
      event_t ev;
      logic [7:0] anom;
      int queue;
      logic [15:0] h2;
      logic [63:0] ts;
      rec_flags_t flags;
      bit gap_valid[2];
      logic [63:0] gap_from[2];
      logic [63:0] gap_upto[2];
    } held_end_t;
    int items[CELLS_PER_ENGINE];
    held_end_t held[$];
    // Final gaps of the victim being decided that found no room
    bit kept_valid[2];
    logic [63:0] kept_from[2];
    logic [63:0] kept_upto[2];

    function new();
      reset();
    endfunction

    function void reset();
      exp_od.delete();
      exp_ev.delete();
      exp_rseg.delete();
      exp_ret.delete();
      ret_need_od.delete();
      ret_need_ev.delete();
      n_od = 0;
      n_ev = 0;
      keep_frame.delete();
      skip_cell.delete();
      skip_frame.delete();
      exp_skip_queue.delete();
      exp_skip_bytes.delete();
      foreach (free_used[q]) free_used[q] = 0;
      foreach (extra_retire[c]) extra_retire[c] = 0;
      foreach (items[c]) items[c] = 0;
      held.delete();
      kept_valid[0] = 0;
      kept_valid[1] = 0;
    endfunction

    function void send(rseg_t s);
      exp_rseg.push_back(s);
      items[s.ecell]++;
    endfunction

    // The flow-end event just predicted waits in an end slot, with the victim's kept gaps
    function void hold_end(int ecell, flow_id_t id, int left, logic [15:0] h2, logic [63:0] ts,
                           rec_flags_t flags);
      held_end_t h;
      int i;
      for (i = exp_ev.size() - 1; i >= 0; i--)
        if (exp_ev[i].body.etype == EVT_FLOW_END && exp_ev[i].body.flow_id == id) break;
      if (i < 0) $fatal(1, "model: held end without a flow-end event");
      h.ecell = ecell;
      h.id = id;
      h.left = left;
      h.ev = exp_ev[i];
      h.anom = 0;
      h.h2 = h2;
      h.queue = queue_of(h2);
      h.ts = ts;
      h.flags = flags;
      h.flags.flow_end = 1;
      h.flags.rst = h.ev.body.reason == END_RST;
      for (int d = 0; d < 2; d++) begin
        h.gap_valid[d] = kept_valid[d];
        h.gap_from[d] = kept_from[d];
        h.gap_upto[d] = kept_upto[d];
        kept_valid[d] = 0;
      end
      exp_ev.delete(i);
      n_ev--;
      cnt[CNT_FLOW_END]--;
      held.push_back(h);
    endfunction

    // An end item takes the flow's items along
    function void send_end(rseg_t s, flow_rec_t r);
      exp_rseg.push_back(s);
      hold_end(s.ecell, s.flow_id, items[s.ecell] + 1, s.desc.h2[15:0], s.desc.pkt.ts,
               base_flags(r));
      items[s.ecell] = 0;
    endfunction

    function void finish_held(int i);
      event_t e;
      logic [7:0] raised;
      e = held[i].ev;
      raised = held[i].anom & ~e.body.anomalies;
      raised[ANOM_WRITE_ERR] = 0;
      if (raised != 0) begin
        event_t a;
        a = e;
        a.body.etype = EVT_ANOMALY;
        a.body.tag = 0;
        a.body.reason = END_NONE;
        a.body.anomalies = raised;
        exp_ev.push_back(a);
        n_ev++;
      end
      e.body.anomalies |= held[i].anom;
      exp_ev.push_back(e);
      n_ev++;
      cnt[CNT_FLOW_END]++;
      held.delete(i);
    endfunction

    // The engine's flush of an end slot whose items have all retired, taken in its decide cycle
    function void flush_held(int ecell, flow_id_t id, logic [NUM_QUEUES-1:0] qfull);
      foreach (held[i]) begin
        if (held[i].ecell == ecell && held[i].id == id) begin
          if (qfull[held[i].queue]) return;
          for (int d = 0; d < 2; d++) begin
            if (held[i].gap_valid[d]) begin
              odesc_t o;
              o = '0;
              o.hdr.rtype = REC_GAP;
              o.hdr.flow_id = id;
              o.hdr.dir = d[0];
              o.hdr.len = 32'(held[i].gap_upto[d] - held[i].gap_from[d]);
              o.hdr.offset = held[i].gap_upto[d] - 64'(o.hdr.len);
              o.hdr.ts = held[i].ts;
              o.hdr.flags = held[i].flags;
              o.h2_low = held[i].h2;
              put_od(o);
              held[i].anom[ANOM_GAP] = 1;
            end
          end
          finish_held(i);
          return;
        end
      end
      $fatal(1, "model: flush of an end slot it does not hold");
    endfunction

    // Final gaps of a victim whose queue is full and whose forced room is used up wait for room
    function void keep_gaps(flow_rec_t r);
      for (int d = 0; d < 2; d++) begin
        kept_valid[d] = r.body.dirs[d].rsum.gap_pending;
        kept_upto[d] = offset_of(r.body.dirs[d]) - 64'(r.body.dirs[d].fin);
        kept_from[d] = kept_upto[d] -
            64'(32'(r.body.dirs[d].rcv_nxt - 32'(r.body.dirs[d].fin) - r.body.dirs[d].rsum.gap_start));
      end
    endfunction

    function int held_of(rret_t rr);
      foreach (held[i])
        if (held[i].ecell == int'(rr.ecell) && held[i].id == rr.odesc.hdr.flow_id) return i;
      return -1;
    endfunction

    // Flags of one cycle, taken after that cycle's decision
    function void watch_flags(logic [NUM_QUEUES-1:0] qfull);
      foreach (free_used[q]) if (!qfull[q]) free_used[q] = 0;
    endfunction

    function void owe_frame(int ecell, int frame);
      skip_cell.push_back(ecell);
      skip_frame.push_back(frame);
    endfunction

    // Helpers
    function automatic bit older(logic [31:0] a, logic [31:0] b);
      int signed d;
      d = int'(a - b);
      return d < 0;
    endfunction

    // The record keeps the low bits of hole_end, which lies less than 64 slices above rcv_nxt
    function automatic logic [31:0] hole_end_of(dir_state_t s);
      logic [HOLE_END_W-1:0] distance;
      distance = s.rsum.hole_end - s.rcv_nxt[HOLE_END_W-1:0];
      return s.rcv_nxt + 32'(distance);
    endfunction

    function automatic logic [63:0] offset_of(dir_state_t s);
      logic [31:0] r;
      r = s.rcv_nxt - s.isn - 1;
      return {16'h0, s.wrap, r};
    endfunction

    function automatic int queue_of(logic [15:0] h2);
      int unsigned p;
      p = (int'(h2) * int'(cfg.queue_count)) >> 16;
      return p & (NUM_QUEUES - 1);
    endfunction

    function automatic rec_flags_t base_flags(flow_rec_t r);
      rec_flags_t f;
      f = '0;
      f.udp = r.body.key.proto == PROTO_UDP;
      f.pickup = r.body.pickup;
      return f;
    endfunction

    function void put_od(odesc_t o);
      exp_od.push_back(o);
      n_od++;
    endfunction

    function void put_ev(evt_type_e t, logic [7:0] tag, logic [3:0] status, end_reason_e why,
                         flow_id_t id, flow_rec_t r);
      event_t e;
      e = '0;
      e.body.etype = t;
      e.body.tag = tag;
      e.body.status = status;
      e.body.reason = why;
      e.body.flow_id = id;
      e.body.anomalies = r.body.anomalies;
      e.body.pkts0 = r.body.dirs[0].pkts;
      e.body.pkts1 = r.body.dirs[1].pkts;
      e.body.bytes0 = r.body.dirs[0].bytes;
      e.body.bytes1 = r.body.dirs[1].bytes;
      exp_ev.push_back(e);
      n_ev++;
      if (t == EVT_FLOW_END) cnt[CNT_FLOW_END]++;
    endfunction

    function void put_ret(retire_t r);
      exp_ret.push_back(r);
      ret_need_od.push_back(n_od);
      ret_need_ev.push_back(n_ev);
    endfunction

    // A skipped flow-start record counts beside a skipped data record of the same item
    int skip_extra = 0;

    function void close_item();
      for (int i = 0; i < NUM_COUNTERS; i++) if (item_cnt[i]) cnt[i]++;
      cnt[CNT_QUEUE_SKIP] += skip_extra;
      item_cnt   = '0;
      skip_extra = 0;
    endfunction

    function automatic odesc_t gap_rec(flow_id_t id, logic dir, logic [31:0] from,
                                       logic [31:0] upto, logic [63:0] upto_off, logic [63:0] ts,
                                       rec_flags_t f, logic [15:0] h2);
      odesc_t o;
      o = '0;
      o.hdr.rtype = REC_GAP;
      o.hdr.flow_id = id;
      o.hdr.dir = dir;
      o.hdr.len = upto - from;
      o.hdr.offset = upto_off - 64'(o.hdr.len);
      o.hdr.ts = ts;
      o.hdr.flags = f;
      o.h2_low = h2;
      return o;
    endfunction

    function automatic odesc_t store_rec(rec_type_e t, flow_id_t id, logic dir, logic [63:0] off,
                                         int unsigned len, logic [63:0] ts, rec_flags_t f,
                                         logic [15:0] h2, int cell_no, int byte_off);
      odesc_t o;
      o = '0;
      o.hdr.rtype = t;
      o.hdr.flow_id = id;
      o.hdr.dir = dir;
      o.hdr.offset = off;
      o.hdr.len = len;
      o.hdr.ts = ts;
      o.hdr.flags = f;
      o.h2_low = h2;
      if (len > 0) begin
        o.src = OSRC_STORE;
        o.store_cell = PS_CELL_W'(cell_no);
        o.byte_offset = FLEN_W'(byte_off);
        o.free_frame = 1;
      end
      return o;
    endfunction

    // New record, following the rules for the first packet, the handshake and the insert
    function automatic flow_rec_t start_flow(flow_rec_t base, kdesc_t k, logic [31:0] now);
      flow_rec_t r;
      r = '0;
      r.body.valid = 1;
      r.body.gen = base.body.gen;
      r.body.key = base.body.key;
      r.body.rrec_valid = base.body.rrec_valid;
      r.body.rrec_block = base.body.rrec_block;
      r.body.state = FST_OPEN;
      r.body.first_seen = now;
      r.body.last_seen = now;
      r.body.action = k.pkt.mode.default_action;
      r.body.byte_limit = k.pkt.mode.default_byte_limit;
      if (k.kind == KIND_CMD && k.cmd.op == CMD_INSERT) begin
        r.body.action = k.cmd.action;
        r.body.byte_limit = k.cmd.byte_limit;
      end
      r.body.dirs[0].window = 16'hffff;
      r.body.dirs[1].window = 16'hffff;
      r.body.dirs[0].wscale = 14;
      r.body.dirs[1].wscale = 14;
      if (base.body.key.proto == PROTO_UDP) begin
        r.body.init_dir = (k.kind == KIND_CMD) ? 0 : k.dir;
        r.body.dirs[0].isn = '1;
        r.body.dirs[1].isn = '1;
        r.body.dirs[0].started = 1;
        r.body.dirs[1].started = 1;
      end else if (k.kind == KIND_CMD) begin
        r.body.pickup = 1;
      end else if (k.ho.state == HO_DONE) begin
        r.body.init_dir = k.ho.init_dir;
        r.body.dirs[0].started = 1;
        r.body.dirs[1].started = 1;
        r.body.dirs[0].wscale = 0;
        r.body.dirs[1].wscale = 0;
        r.body.dirs[0].isn = k.ho.isn_init;
        r.body.dirs[0].rcv_nxt = k.ho.isn_init + 1;
        r.body.dirs[0].hi_ack = k.ho.isn_resp + 1;
        r.body.dirs[1].isn = k.ho.isn_resp;
        r.body.dirs[1].rcv_nxt = k.ho.isn_resp + 1;
        r.body.dirs[1].hi_ack = k.ho.isn_init + 1;
        if (k.ho.ws_ok) begin
          r.body.dirs[0].wscale = k.ho.ws_init;
          r.body.dirs[1].wscale = k.ho.ws_resp;
        end
      end else begin
        r.body.pickup = 1;
        r.body.init_dir = k.dir;
        r.body.dirs[0].isn = k.pkt.seq - 1;
        r.body.dirs[0].rcv_nxt = k.pkt.seq;
        r.body.dirs[0].started = 1;
        if (k.pkt.flags.ack) begin
          r.body.dirs[0].hi_ack = k.pkt.ack;
          r.body.dirs[1].isn = k.pkt.ack - 1;
          r.body.dirs[1].rcv_nxt = k.pkt.ack;
          r.body.dirs[1].hi_ack = k.pkt.seq;
          r.body.dirs[1].started = 1;
        end
      end
      return r;
    endfunction

    // Item for the out-of-order path, positions from the record after the decision
    function automatic rseg_t mk_rseg(rop_e op, flow_rec_t r, dispatch_t dp, flow_id_t id, int d,
                                      logic [63:0] ts);
      rseg_t s;
      s = '0;
      s.op = op;
      s.ecell = dp.ecell;
      s.flow_id = id;
      s.dir = dp.desc.dir;
      s.rdir = d[0];
      s.desc = dp.desc;
      s.desc.pkt.ts = ts;
      s.rcv_nxt = r.body.dirs[d].rcv_nxt;
      s.wrap = r.body.dirs[d].wrap;
      s.isn = r.body.dirs[d].isn;
      s.reverse.rcv_nxt = r.body.dirs[1-d].rcv_nxt;
      s.reverse.wrap = r.body.dirs[1-d].wrap;
      s.reverse.isn = r.body.dirs[1-d].isn;
      s.rrec_valid = r.body.rrec_valid;
      s.rrec_block = r.body.rrec_block;
      return s;
    endfunction

    function automatic bit has_reasm(flow_rec_t r);
      return r.body.rrec_valid || r.body.dirs[0].rsum.ooo_active || r.body.dirs[1].rsum.ooo_active;
    endfunction

    // Anomaly flags already reported for the flow of the current item
    logic [7:0] anom_told;

    function void tell(ref flow_rec_t r, input flow_id_t id);
      logic [7:0] raised;
      raised = r.body.anomalies & ~anom_told;
      raised[ANOM_WRITE_ERR] = 0;
      if (raised != 0) begin
        put_ev(EVT_ANOMALY, 0, 0, END_NONE, id, r);
        exp_ev[$].body.anomalies = raised;
        anom_told = r.body.anomalies;
      end
    endfunction

    function void end_gaps(ref flow_rec_t r, input flow_id_t id, input logic [63:0] ts,
                           input logic [15:0] h2, input bit rst);
      rec_flags_t f;
      f = base_flags(r);
      f.flow_end = 1;
      f.rst = rst;
      for (int d = 0; d < 2; d++) begin
        if (r.body.dirs[d].rsum.gap_pending) begin
          put_od(gap_rec(
                 id,
                 d[0],
                 r.body.dirs[d].rsum.gap_start,
                 r.body.dirs[d].rcv_nxt - 32'(r.body.dirs[d].fin),
                 offset_of(
                     r.body.dirs[d]
                 ) - 64'(r.body.dirs[d].fin),
                 ts,
                 f,
                 h2
                 ));
          r.body.dirs[d].rsum.gap_pending = 0;
          r.body.anomalies[ANOM_GAP] = 1;
        end
      end
    endfunction

    // Ends the flow, or parks it as ending when its final gap cannot go out
    function automatic void finish_flow(ref flow_rec_t r, ref retire_t rt, input end_reason_e why,
                                        input logic [7:0] tag, input flow_id_t id, input bit full,
                                        input logic [63:0] ts, input logic [15:0] h2);
      rec_flags_t f;
      bit pending;
      if (why == END_RST) r.body.state = FST_RESET;
      pending = r.body.dirs[0].rsum.gap_pending | r.body.dirs[1].rsum.gap_pending;
      if (pending && full) begin
        r.body.state = FST_ENDING;
        r.body.end_reason = why;
        return;
      end
      end_gaps(r, id, ts, h2, why == END_RST);
      tell(r, id);
      put_ev(EVT_FLOW_END, tag, 0, why, id, r);
      r.body.valid = 0;
      rt.end_flow  = 1;
    endfunction

    // Bytes that reach the output, or a pending gap while the queue is full
    function automatic void emit_bytes(ref flow_rec_t r, ref retire_t rt, input int d,
                                       input logic [31:0] from, input odesc_t o, input bit full,
                                       input int queue);
      if (full) begin
        if (o.hdr.rtype == REC_DATA && o.hdr.len != 0) begin
          exp_skip_queue.push_back(queue);
          exp_skip_bytes.push_back((o.hdr.len > 65535) ? 65535 : int'(o.hdr.len));
        end
        if (!r.body.dirs[d].rsum.gap_pending) begin
          r.body.dirs[d].rsum.gap_pending = 1;
          r.body.dirs[d].rsum.gap_start   = from;
        end
        item_cnt[CNT_QUEUE_SKIP] = 1;
        return;
      end
      if (r.body.dirs[d].rsum.gap_pending) begin
        r.body.anomalies[ANOM_GAP] = 1;
        put_od(gap_rec(
               o.hdr.flow_id,
               d[0],
               r.body.dirs[d].rsum.gap_start,
               from,
               o.hdr.offset,
               o.hdr.ts,
               base_flags(
                   r
               ),
               o.h2_low
               ));
        r.body.dirs[d].rsum.gap_pending = 0;
      end
      put_od(o);
      if (o.free_frame) rt.free_frame = 0;
    endfunction

    // An ended flow with a final gap sends it to the queue of its own H2, computed from its key
    function automatic bit hashes_key(dispatch_t dp);
      return dp.desc.kind == KIND_CMD && (dp.load == LOAD_UNTRACKED || dp.load == LOAD_RECORD) &&
          (dp.desc.cmd.op == CMD_VICTIM || dp.desc.cmd.op == CMD_WERR_END) &&
          (dp.rec.body.dirs[0].rsum.gap_pending || dp.rec.body.dirs[1].rsum.gap_pending ||
           (dp.load == LOAD_RECORD && has_reasm(dp.rec)));
    endfunction

    function automatic logic [31:0] ended_h2_full(dispatch_t dp);
      int h1;
      int h2;
      if (hashes_key(dp)) begin
        mly_hash(dp.rec.body.key, cfg.h1_key, cfg.h2_key, h1, h2);
        return h2;
      end
      return dp.desc.h2;
    endfunction

    function automatic logic [15:0] ended_h2(dispatch_t dp);
      logic [31:0] h2;
      h2 = ended_h2_full(dp);
      return h2[15:0];
    endfunction

    function void dispatch(dispatch_t dp, logic [NUM_QUEUES-1:0] qfull);
      bit full;
      item_cnt = '0;
      full = qfull[queue_of(ended_h2(dp))];
      if (dp.desc.kind == KIND_EXC && dp.desc.pkt.err != PERR_NONE && dp.desc.pkt.err != PERR_PROTO)
        full = qfull[0];
      if (dp.desc.kind == KIND_EXC || dp.load == LOAD_UNTRACKED) begin
        untracked(dp, full);
      end else begin
        if (dp.load != LOAD_JOIN) begin
          items[dp.ecell] = 0;
          side_h2[dp.ecell] = dp.desc.h2[15:0];
          side_bucket[dp.ecell] = dp.flow_id.bucket;
          side_way[dp.ecell] = dp.flow_id.way;
        end
        if (dp.desc.kind == KIND_CMD) command(dp, full);
        else packet(dp, full);
      end
      close_item();
    endfunction

    function void untracked(dispatch_t dp, bit full);
      retire_t rt;
      kdesc_t k;
      bit want;
      bit bad;
      rec_flags_t f;
      odesc_t o;
      int unsigned len;
      k = dp.desc;
      rt = '0;
      rt.ecell = dp.ecell;
      rt.untracked = 1;
      rt.rec = dp.rec;
      if (k.kind == KIND_CMD) begin
        if (k.cmd.op == CMD_VICTIM || k.cmd.op == CMD_WERR_END) begin
          flow_id_t  id;
          flow_rec_t ended;
          int gaps;
          id = dp.flow_id;
          id.gen = dp.rec.body.gen;
          ended = dp.rec;
          anom_told = ended.body.anomalies;
          // The record is gone after this, so final gaps that find the queue full go to the room
          // kept above its mark while there is some, and are lost otherwise
          gaps = int'(ended.body.dirs[0].rsum.gap_pending) + int'(ended.body.dirs[1].rsum.gap_pending);
          if (full && gaps != 0 && free_used[queue_of(ended_h2(dp))] + gaps > FORCED_LIMIT) begin
            keep_gaps(ended);
          end else begin
            if (full) free_used[queue_of(ended_h2(dp))] += gaps;
            end_gaps(ended, id, k.pkt.ts, ended_h2(dp), 0);
          end
          tell(ended, id);
          // The anomaly flags of the specification: bit 6 marks a failed write-back
          if (k.cmd.op == CMD_WERR_END) ended.body.anomalies[ANOM_WRITE_ERR] = 1'b1;
          put_ev(EVT_FLOW_END, k.cmd.tag, 0,
                 (k.cmd.op == CMD_WERR_END) ? END_WRITE_ERR : END_REPLACED, id, ended);
          if (kept_valid[0] || kept_valid[1])
            hold_end(dp.ecell, id, 0, ended_h2(dp), k.cmd.ts, base_flags(ended));
          rt.end_flow = 1;
        end else if (k.cmd.src == CSRC_HOST) begin
          put_ev((k.cmd.op == CMD_QUERY) ? EVT_QUERY : EVT_CMD_DONE, k.cmd.tag, 1, END_NONE, '0,
                 dp.rec);
        end
        put_ret(rt);
        return;
      end
      untracked_pkt(dp, full, rt);
      put_ret(rt);
    endfunction

    // A packet without a flow to join, also one behind the end of its flow
    function void untracked_pkt(dispatch_t dp, bit full, ref retire_t rt);
      kdesc_t k;
      bit want;
      bit bad;
      rec_flags_t f;
      odesc_t o;
      int unsigned len;
      k = dp.desc;
      rt.store_cell = k.pkt.store_cell;
      rt.free_frame = 1;
      f = '0;
      bad = (k.kind == KIND_EXC) && (k.pkt.err != PERR_NONE) && (k.pkt.err != PERR_PROTO);
      if (k.kind == KIND_EXC) begin
        want = bad ? k.pkt.mode.exc_malformed_en : k.pkt.mode.exc_other_en;
      end else if (k.pkt.proto == PROTO_TCP && k.pkt.flags.syn) begin
        want = 0;
      end else begin
        item_cnt[CNT_UNTRACKED] = 1;
        f.untracked = 1;
        want = k.pkt.mode.exc_other_en;
      end
      if (want) begin
        if (full) begin
          item_cnt[CNT_QUEUE_SKIP] = 1;
        end else begin
          len = (k.pkt.frame_len > 128) ? 128 : k.pkt.frame_len;
          o = store_rec(
              REC_EXCEPTION,
              '0,
              k.pkt.port,
              0,
              len,
              k.pkt.ts,
              f,
              bad ? 16'd0 : k.h2[15:0],
              k.pkt.store_cell,
              0
          );
          o.hdr.err = k.pkt.err;
          put_od(o);
          rt.free_frame = 0;
        end
      end
    endfunction

    function void command(dispatch_t dp, bit full);
      flow_rec_t r;
      flow_rec_t start;
      retire_t rt;
      icmd_t c;
      flow_id_t id;
      logic [31:0] now;
      logic [31:0] quiet;
      logic [63:0] ts;
      logic [15:0] h2;
      c   = dp.desc.cmd;
      ts  = c.ts;
      now = 32'(ts >> cfg.time_shift);
      h2  = dp.desc.h2[15:0];
      r   = (dp.load == LOAD_JOIN) ? cells[dp.ecell] : dp.rec;
      if (dp.load == LOAD_NEW) r = start_flow(r, dp.desc, now);
      rt = '0;
      rt.ecell = dp.ecell;
      id = dp.flow_id;
      id.gen = r.body.gen;
      anom_told = r.body.anomalies;
      quiet = now - r.body.last_seen;
      if (quiet[31]) quiet = 0;
      start = r;
      if (!r.body.valid) begin
        rt.end_flow = 1;
        if (c.src == CSRC_HOST)
          put_ev((c.op == CMD_QUERY) ? EVT_QUERY : EVT_CMD_DONE, c.tag, 1, END_NONE, '0, r);
      end else begin
        case (c.op)
          CMD_QUERY: put_ev(EVT_QUERY, c.tag, 0, END_NONE, id, r);
          CMD_SET_ACTION, CMD_INSERT: begin
            if (r.body.state != FST_ENDING) begin
              r.body.action = c.action;
              r.body.byte_limit = c.byte_limit;
            end
            put_ev(EVT_CMD_DONE, c.tag, 0, END_NONE, id, r);
          end
          CMD_DELETE, CMD_FLUSH: begin
            if (r.body.state == FST_ENDING)
              finish_flow(r, rt, end_reason_e'(r.body.end_reason), c.tag, id, full, ts, h2);
            else finish_flow(r, rt, END_HOST, c.tag, id, full, ts, h2);
            if (c.src == CSRC_HOST) put_ev(EVT_CMD_DONE, c.tag, 0, END_NONE, id, r);
          end
          CMD_AGE: begin
            if (r.body.state == FST_ENDING)
              finish_flow(r, rt, end_reason_e'(r.body.end_reason), c.tag, id, full, ts, h2);
            else if ((r.body.state == FST_CLOSED || r.body.state == FST_RESET) &&
                     quiet > cfg.closed_timeout)
              finish_flow(r, rt, END_FIN, c.tag, id, full, ts, h2);
            else if (quiet > cfg.idle_timeout)
              finish_flow(r, rt, END_IDLE, c.tag, id, full, ts, h2);
          end
          CMD_VICTIM, CMD_WERR_END: begin
            // A victim on a tracked load ends at once, and its end item carries its own H2
            int gaps;
            h2 = ended_h2(dp);
            dp.desc.h2 = ended_h2_full(dp);
            gaps = int'(r.body.dirs[0].rsum.gap_pending) + int'(r.body.dirs[1].rsum.gap_pending);
            if (full && gaps != 0 && free_used[queue_of(h2)] + gaps > FORCED_LIMIT) begin
              keep_gaps(r);
            end else begin
              if (full) free_used[queue_of(h2)] += gaps;
              end_gaps(r, id, ts, h2, 0);
            end
            tell(r, id);
            begin
              flow_rec_t ended;
              ended = r;
              if (c.op == CMD_WERR_END) ended.body.anomalies[ANOM_WRITE_ERR] = 1'b1;
              put_ev(EVT_FLOW_END, c.tag, 0, (c.op == CMD_WERR_END) ? END_WRITE_ERR : END_REPLACED,
                     id, ended);
            end
            r.body.valid = 0;
            rt.end_flow = 1;
          end
          default:   ;
        endcase
        if (rt.end_flow && (kept_valid[0] || kept_valid[1]) && !has_reasm(start))
          hold_end(dp.ecell, id, 0, h2, ts, base_flags(start));
        if (rt.end_flow && has_reasm(start)) begin
          cells[dp.ecell] = r;
          send_end(mk_rseg(ROP_END, r, dp, id, 0, ts), start);
          return;
        end
        if (r.body.valid && ((c.op == CMD_AGE && (r.body.dirs[0].rsum.ooo_active ||
                                                  r.body.dirs[1].rsum.ooo_active)) ||
                             c.op == CMD_EVICT)) begin
          cells[dp.ecell] = r;
          send(mk_rseg((c.op == CMD_AGE) ? ROP_AGE : ROP_EVICT, r, dp, id, 0, ts));
          return;
        end
      end
      cells[dp.ecell] = r;
      rt.rec = r;
      put_ret(rt);
    endfunction

    function void packet(dispatch_t dp, bit full);
      kdesc_t k;
      pdesc_t p;
      flow_rec_t r;
      retire_t rt;
      flow_id_t id;
      bit fresh;
      bit udp;
      bit fin;
      int d;
      int e;
      logic [31:0] now;
      logic [31:0] seq;
      logic [31:0] rcv;
      logic [31:0] delta;
      logic [31:0] span;
      logic [31:0] win;
      bit in_win;
      bit back;
      bit fwd;
      bit stale;
      bit data;
      bit fin_in;
      bit acked;
      logic [63:0] off;
      logic [31:0] skip;
      logic [31:0] give;
      rec_flags_t f;
      odesc_t o;
      string what;
      int sc;
      bit reuse;
      bit old_end;

      k = dp.desc;
      p = k.pkt;
      now = 32'(p.ts >> cfg.time_shift);
      r = (dp.load == LOAD_JOIN) ? cells[dp.ecell] : dp.rec;
      fresh = 0;
      rt = '0;
      rt.ecell = dp.ecell;
      rt.store_cell = p.store_cell;
      rt.free_frame = 1;
      old_end = 0;
      if (dp.load == LOAD_NEW) begin
        r = start_flow(r, k, now);
        fresh = 1;
      end
      id.bucket = side_bucket[dp.ecell];
      id.way = side_way[dp.ecell];
      id.gen = r.body.gen;
      anom_told = r.body.anomalies;
      reuse = !fresh && r.body.key.proto == PROTO_TCP && k.ho.state == HO_DONE &&
          (k.ho.isn_init != r.body.dirs[0].isn || k.ho.isn_resp != r.body.dirs[1].isn);

      if (!r.body.valid || r.body.state == FST_ENDING) begin
        rt.end_flow = !r.body.valid;
        untracked_pkt(dp, full, rt);
      end else if (reuse && full &&
                   (r.body.dirs[0].rsum.gap_pending || r.body.dirs[1].rsum.gap_pending ||
                    has_reasm(r))) begin
        // The old flow waits to send its final gaps, and the packet is untracked
        r.body.state = FST_ENDING;
        r.body.end_reason = END_REUSED;
        untracked_pkt(dp, full, rt);
      end else begin
        // Port reuse ends the old flow with its final gaps
        if (reuse) begin
          f = base_flags(r);
          f.flow_end = 1;
          for (int x = 0; x < 2; x++)
          if (r.body.dirs[x].rsum.gap_pending) begin
            put_od(gap_rec(
                   id,
                   x[0],
                   r.body.dirs[x].rsum.gap_start,
                   r.body.dirs[x].rcv_nxt - 32'(r.body.dirs[x].fin),
                   offset_of(
                       r.body.dirs[x]
                   ) - 64'(r.body.dirs[x].fin),
                   p.ts,
                   f,
                   k.h2[15:0]
                   ));
            r.body.anomalies[ANOM_GAP] = 1;
          end
          tell(r, id);
          put_ev(EVT_FLOW_END, 0, 0, END_REUSED, id, r);
          item_cnt[CNT_REUSED_PORTS] = 1;
          // The old flow's reassembly state ends with it, through an end item whose retire
          // stands for this packet's
          if (has_reasm(r)) begin
            send_end(mk_rseg(ROP_END, r, dp, id, 0, p.ts), r);
            old_end = 1;
          end
          r.body.gen++;
          r = start_flow(r, k, now);
          r.body.rrec_valid = 0;
          r.body.rrec_block = 0;
          r.body.anomalies[ANOM_REUSED] = 1;
          anom_told = 0;
          id.gen = r.body.gen;
          fresh = 1;
        end

        udp = r.body.key.proto == PROTO_UDP;
        d = k.dir ^ r.body.init_dir;
        e = 1 - d;
        r.body.last_seen = now;
        r.body.dirs[d].pkts++;
        r.body.dirs[d].bytes += p.pl_len;

        if (fresh && r.body.action != ACT_DROP && full) begin
          skip_extra = 1;
        end else if (fresh && r.body.action != ACT_DROP) begin
          f = base_flags(r);
          f.flow_start = 1;
          put_od(store_rec(
                 REC_DATA, id, d[0], offset_of(r.body.dirs[d]), 0, p.ts, f, k.h2[15:0], 0, 0));
        end

        if (!udp && !p.flags.syn && !r.body.dirs[d].started) begin
          r.body.dirs[d].isn = p.seq - 1;
          r.body.dirs[d].rcv_nxt = p.seq;
          r.body.dirs[d].started = 1;
          r.body.dirs[d].hi_ack = p.flags.ack ? p.ack : 0;
        end

        rcv = r.body.dirs[d].rcv_nxt;
        seq = udp ? rcv : p.seq;
        fin = !udp && p.flags.fin;
        sc = r.body.dirs[e].wscale > 14 ? 14 : r.body.dirs[e].wscale;
        win = 32'(r.body.dirs[e].window) << sc;
        delta = seq - rcv;
        in_win = (delta == 0) || (delta < win);
        back = older(seq, rcv);
        fwd = !back && delta != 0;
        span = delta + p.pl_len;
        stale = back && (span == 0 || span[31]);
        data = p.pl_len != 0;
        // The FIN's own sequence number is seq + len, in the window before the segment
        fin_in = fin && (span == 0 || span < win);
        acked = p.flags.ack && r.body.dirs[e].rsum.ooo_active &&
            older(r.body.dirs[e].rcv_nxt, p.ack);

        // Classify
        if (udp) what = "inorder";
        else if (p.flags.syn) what = "free";
        else if (p.flags.rst) what = in_win ? "rst" : "oow";
        else if ((data || fin) && fwd && !in_win) what = "oow";
        else if (data && !back && !fwd && win == 0) what = "oow";
        else if (fin && !fin_in && !data) what = "oow";
        else if (data || fin) begin
          if (data && stale && !fin_in) what = "trim";
          else if (r.body.dirs[d].rsum.ooo_active || fwd) begin
            // The engine trusts the summary only while nothing of the cell is out at mly_reasm
            if (r.body.dirs[d].rsum.ooo_active && r.body.dirs[d].rsum.at_quota && p.pl_len != 0 &&
                r.body.dirs[d].rsum.range_count != 0 && items[dp.ecell] == 0 &&
                !older(
                    seq, hole_end_of(r.body.dirs[d])
                ))
              what = "quota";
            else what = "ooo";
          end else what = "inorder";
        end else if (acked) what = "ackpass";
        else what = "free";

        if (verbose)
          $display(
              "model: cell %0d dir %0d seq %0d len %0d flags %b rcv %0d -> %s",
              dp.ecell,
              d,
              seq,
              p.pl_len,
              p.flags,
              rcv,
              what
          );
        if (what == "oow") begin
          if (p.flags.rst) begin
            item_cnt[CNT_OOW_RST] = 1;
            r.body.anomalies[ANOM_OOW_RST] = 1;
          end else if (fin) begin
            item_cnt[CNT_OOW_FIN] = 1;
            r.body.anomalies[ANOM_OOW_FIN] = 1;
          end else begin
            item_cnt[CNT_OOW_DATA] = 1;
            r.body.anomalies[ANOM_OOW_DATA] = 1;
          end
        end else begin
          dir_state_t old;
          if (fin && !fin_in) begin
            item_cnt[CNT_OOW_FIN] = 1;
            r.body.anomalies[ANOM_OOW_FIN] = 1;
          end
          fin = fin_in;
          old = r.body.dirs[d];
          if (!udp && !p.flags.syn) begin
            r.body.dirs[d].window = p.window;
            if (p.flags.ack && older(old.hi_ack, p.ack)) r.body.dirs[d].hi_ack = p.ack;
          end
          skip = back ? rcv - seq : 0;
          off  = offset_of(old);
          if (what == "inorder") begin
            logic [31:0] nxt;
            nxt = seq + p.pl_len + (fin ? 1 : 0);
            r.body.dirs[d].rcv_nxt = nxt;
            if ((nxt - old.isn - 1) < (rcv - old.isn - 1)) r.body.dirs[d].wrap++;
            if (fin) begin
              r.body.dirs[d].fin = 1;
              r.body.state = r.body.dirs[e].fin ? FST_CLOSED : FST_HALF_CLOSED;
            end
          end
          if (what == "trim" || (what == "inorder" && data && stale))
            item_cnt[CNT_RETRANS_TRIM] = 1;
          if (what == "quota") r.body.anomalies[ANOM_QUOTA] = 1;
          f = base_flags(r);
          f.fin = fin && what == "inorder";
          if (r.body.action == ACT_DROP) begin
            item_cnt[CNT_ACTION_DROP] = 1;
          end else if (r.body.action == ACT_HEADERS) begin
            f.fin = 0;
            if (full) item_cnt[CNT_QUEUE_SKIP] = 1;
            else if (p.pl_offset != 0) begin
              put_od(store_rec(
                     REC_HEADER, id, d[0], 0, p.pl_offset, p.ts, f, k.h2[15:0], p.store_cell, 0));
              rt.free_frame = 0;
            end
          end else begin
            logic [63:0] lim;
            lim = 64'(r.body.byte_limit);
            if (what == "inorder") begin
              give = p.pl_len - skip;
              if (r.body.action == ACT_BYPASS) begin
                if (off >= lim) give = 0;
                else if (off + give > lim) give = 32'(lim - off);
              end
              if (give != 0)
                emit_bytes(r, rt, d, rcv, store_rec(
                           REC_DATA,
                           id,
                           d[0],
                           off,
                           give,
                           p.ts,
                           f,
                           k.h2[15:0],
                           p.store_cell,
                           p.pl_offset + skip
                           ), full, queue_of(k.h2[15:0]));
            end else if (what == "quota") begin
              item_cnt[CNT_QUOTA_DROP] = 1;
            end else if ((what == "ooo" || what == "ackpass") &&
                         !(r.body.action == ACT_BYPASS && off >= lim) && old_end &&
                         !(two_room && !extra_retire[dp.ecell])) begin
              item_cnt[CNT_OOO_DROP] = 1;
            end else if ((what == "ooo" || what == "ackpass") &&
                         !(r.body.action == ACT_BYPASS && off >= lim)) begin
              rseg_t s;
              // Behind the old flow's end item, and one later retire of the cell stands for it
              if (old_end) extra_retire[dp.ecell] = 1;
              if (what == "ooo") begin
                r.body.dirs[d].rsum.ooo_active = 1;
                r.body.dirs[d].rsum.sent_count++;
              end else begin
                r.body.dirs[e].rsum.sent_count++;
              end
              s = mk_rseg(ROP_SEGMENT, r, dp, id, d, p.ts);
              s.desc.pkt.flags.fin = fin;
              s.fresh = (what == "ooo") && !old.rsum.ooo_active;
              send(s);
              tell(r, id);
              cells[dp.ecell] = r;
              return;
            end
            // A segment settled here passes its ACK on as a pure ACK
            if (acked && !old_end && (what == "inorder" || what == "trim" || what == "quota") &&
                !(r.body.action == ACT_BYPASS && off >= lim)) begin
              rseg_t s;
              r.body.dirs[e].rsum.sent_count++;
              s = mk_rseg(ROP_SEGMENT, r, dp, id, d, p.ts);
              s.desc.pkt.pl_len = 0;
              s.desc.pkt.flags.fin = 0;
              send(s);
              if (!rt.free_frame) keep_frame.push_back(int'(p.store_cell));
              tell(r, id);
              cells[dp.ecell] = r;
              return;
            end
          end
          if (what == "rst") begin
            bit held;
            held = has_reasm(r);
            finish_flow(r, rt, END_RST, 0, id, full, p.ts, k.h2[15:0]);
            // The end of a flow with reassembly state retires through mly_reasm
            if (rt.end_flow && held) begin
              send_end(mk_rseg(ROP_END, r, dp, id, 0, p.ts), r);
              if (rt.free_frame) owe_frame(dp.ecell, int'(p.store_cell));
              cells[dp.ecell] = r;
              return;
            end
          end
        end
        if (r.body.valid) tell(r, id);
      end
      cells[dp.ecell] = r;
      if (old_end) begin
        if (rt.free_frame) owe_frame(dp.ecell, int'(p.store_cell));
        return;
      end
      rt.rec = r;
      put_ret(rt);
    endfunction

    // Items returned by the out-of-order path
    function void give_back(rret_t rr, logic [NUM_QUEUES-1:0] qfull);
      flow_rec_t r;
      int hold;
      int first_od;
      int d;
      int rq;
      bit full;
      item_cnt = '0;
      r = cells[rr.ecell];
      d = rr.dir;
      // A returned record goes to the queue of its own H2
      rq = (rr.kind == RRET_OUTPUT) ? queue_of(rr.odesc.h2_low) : queue_of(side_h2[rr.ecell]);
      full = qfull[rq];
      anom_told = r.body.anomalies;
      hold = held_of(rr);
      first_od = exp_od.size();
      case (rr.kind)
        RRET_OUTPUT: begin
          retire_t unused;
          unused = '0;
          if (hold >= 0) begin
            // A record of an ended flow: a skipped one joins the slot's kept gap, which goes out
            // ahead of the next record that finds room
            int dd;
            odesc_t o;
            dd = rr.odesc.hdr.dir;
            o = rr.odesc;
            o.hdr.flags.pickup = held[hold].flags.pickup;
            if (full) begin
              item_cnt[CNT_QUEUE_SKIP] = 1;
              if (o.hdr.rtype == REC_DATA && o.hdr.len != 0) begin
                exp_skip_queue.push_back(rq);
                exp_skip_bytes.push_back((o.hdr.len > 65535) ? 65535 : int'(o.hdr.len));
              end
              if (!held[hold].gap_valid[dd]) held[hold].gap_from[dd] = o.hdr.offset;
              held[hold].gap_valid[dd] = 1;
              held[hold].gap_upto[dd] = o.hdr.offset + 64'(o.hdr.len);
            end else begin
              if (held[hold].gap_valid[dd]) begin
                odesc_t g;
                g = '0;
                g.hdr.rtype = REC_GAP;
                g.hdr.flow_id = o.hdr.flow_id;
                g.hdr.dir = dd[0];
                g.hdr.len = 32'(o.hdr.offset - held[hold].gap_from[dd]);
                g.hdr.offset = o.hdr.offset - 64'(g.hdr.len);
                g.hdr.ts = o.hdr.ts;
                g.hdr.flags = held[hold].flags;
                g.hdr.flags.flow_end = 0;
                g.hdr.flags.rst = 0;
                g.h2_low = o.h2_low;
                put_od(g);
                held[hold].gap_valid[dd] = 0;
                held[hold].anom[ANOM_GAP] = 1;
              end
              put_od(o);
              if (o.hdr.rtype == REC_GAP) held[hold].anom[ANOM_GAP] = 1;
            end
          end else if (rr.odesc.hdr.flow_id.gen != r.body.gen) begin
            // A record of a flow that a port reuse ended goes out unchanged, or is lost
            if (full) begin
              item_cnt[CNT_QUEUE_SKIP] = 1;
              if (rr.odesc.hdr.rtype == REC_DATA && rr.odesc.hdr.len != 0) begin
                exp_skip_queue.push_back(rq);
                exp_skip_bytes.push_back((rr.odesc.hdr.len > 65535) ? 65535 : int'(rr.odesc.hdr.len));
              end
            end else put_od(rr.odesc);
          end else begin
            // Records of a picked-up flow say so, whichever path delivered them
            rr.odesc.hdr.flags.pickup = r.body.pickup;
            emit_bytes(r, unused, d, r.body.dirs[d].isn + 1 + rr.odesc.hdr.offset[31:0], rr.odesc,
                       full, rq);
            if (rr.odesc.hdr.rtype == REC_GAP && !full) r.body.anomalies[ANOM_GAP] = 1;
          end
          if (full && rr.odesc.free_frame && rr.odesc.src == OSRC_STORE)
            owe_frame(rr.ecell, int'(rr.odesc.store_cell));
          // The block of a skipped segment record goes back behind its queue's records
          if (full && rr.odesc.free_frame && rr.odesc.src == OSRC_SEGMENT &&
              free_used[rq] < FORCED_LIMIT) begin
            odesc_t f;
            f = '0;
            f.hdr.rtype = REC_DATA;
            f.hdr.flow_id = rr.odesc.hdr.flow_id;
            f.hdr.dir = rr.odesc.hdr.dir;
            f.hdr.offset = rr.odesc.hdr.offset;
            f.hdr.ts = rr.odesc.hdr.ts;
            f.h2_low = rr.odesc.h2_low;
            f.src = OSRC_FREE;
            f.block = rr.odesc.block;
            f.free_frame = 1;
            put_od(f);
            free_used[rq]++;
          end
        end
        RRET_SUMMARY, RRET_HANDBACK: begin
          // Segments count as out of order when mly_reasm says so, whatever the generation
          if (rr.kind == RRET_SUMMARY && rr.ooo_segment) item_cnt[CNT_OOO_SEGMENTS] = 1;
          if (hold >= 0) held[hold].anom |= rr.anomalies;
          if (rr.odesc.hdr.flow_id.gen == r.body.gen) begin
            r.body.anomalies |= rr.anomalies;
            r.body.rrec_valid = rr.rrec_valid;
            r.body.rrec_block = rr.rrec_block;
            if (rr.kind == RRET_SUMMARY || rr.processed == r.body.dirs[d].rsum.sent_count) begin
              r.body.dirs[d].rcv_nxt = rr.rcv_nxt;
              r.body.dirs[d].wrap = rr.wrap;
              r.body.dirs[d].rsum.range_count = rr.rsum.range_count;
              r.body.dirs[d].rsum.hole_end = rr.rsum.hole_end;
              r.body.dirs[d].rsum.blocks = rr.rsum.blocks;
              r.body.dirs[d].rsum.at_quota = rr.rsum.at_quota;
              if (rr.fin) begin
                r.body.dirs[d].fin = 1;
                r.body.state = r.body.dirs[1-d].fin ? FST_CLOSED : FST_HALF_CLOSED;
              end
              if (rr.kind == RRET_HANDBACK) begin
                r.body.dirs[d].rsum.ooo_active = 0;
                r.body.dirs[d].rsum.sent_count = 0;
              end
            end
          end
        end
        default: begin
          retire_t rt;
          rt = '0;
          rt.ecell = rr.ecell;
          rt.end_flow = !r.body.valid;
          rt.untracked = extra_retire[rr.ecell];
          extra_retire[rr.ecell] = 0;
          rt.free_frame = rr.odesc.free_frame;
          rt.store_cell = rr.odesc.store_cell;
          // Any retire that frees a frame with a notice out frees nothing, whichever cell it is of
          foreach (keep_frame[i]) begin
            if (rr.odesc.free_frame && keep_frame[i] == int'(rr.odesc.store_cell)) begin
              rt.free_frame = 0;
              keep_frame.delete(i);
              break;
            end
          end
          foreach (skip_cell[i]) begin
            if (skip_frame[i] == int'(rr.odesc.store_cell)) begin
              rt.free_frame = 1;
              skip_cell.delete(i);
              skip_frame.delete(i);
              break;
            end
          end
          if (hold < 0) begin
            if (items[rr.ecell] > 0) items[rr.ecell]--;
          end else if (--held[hold].left == 0 && !held[hold].gap_valid[0] &&
                       !held[hold].gap_valid[1]) begin
            // The held flow end goes out behind everything mly_reasm returned for the flow
            finish_held(hold);
          end
          rt.rec = r;
          put_ret(rt);
        end
      endcase
      if (r.body.valid) begin
        flow_id_t id;
        id.bucket = side_bucket[rr.ecell];
        id.way = side_way[rr.ecell];
        id.gen = r.body.gen;
        tell(r, id);
      end
      cells[rr.ecell] = r;
      close_item();
    endfunction
  endclass

endpackage
