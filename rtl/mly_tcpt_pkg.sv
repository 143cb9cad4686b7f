// Types and record builders internal to the TCP engine
package mly_tcpt_pkg;
  import mly_pkg::*;

  // The builders below take whole records and read a few fields of them
  /* verilator lint_off UNUSEDSIGNAL */

  localparam int unsigned MAX_OD = 4;
  localparam int unsigned MAX_EV = 3;
  localparam int unsigned OD_CNT_W = $clog2(MAX_OD + 1);
  localparam int unsigned EV_CNT_W = $clog2(MAX_EV + 1);
  localparam int unsigned OD_IDX_W = $clog2(MAX_OD);
  localparam int unsigned EV_IDX_W = $clog2(MAX_EV);
  localparam int unsigned MARK_W = 8;
  // Notices out per frame, see the notice counts of mly_tcpt
  localparam int unsigned NOTICE_W = 3;
  localparam logic [NOTICE_W-1:0] NOTICE_MAX = '1;
  localparam int unsigned END_SLOTS = 4;
  localparam int unsigned END_SLOT_W = $clog2(END_SLOTS);
  // Items of a cell's flow inside mly_reasm, kept beside the cell record
  localparam int unsigned ITEMS_W = 8;

  localparam logic [SKIP_BYTES_W-1:0] SKIP_BYTES_MAX = '1;

  // Window scale assumed for a picked-up flow or a direction not yet started
  localparam logic [3:0] WSCALE_MAX = 4'd14;
  localparam logic [7:0] EXC_BYTES = 8'd128;

  localparam logic [3:0] STATUS_OK = 4'd0;
  localparam logic [3:0] STATUS_NO_FLOW = 4'd1;

  typedef enum logic [2:0] {
    DISP_FREE,
    DISP_OOW,
    DISP_TRIM,
    DISP_RST,
    DISP_INORDER,
    DISP_OOO,
    DISP_QUOTA,
    DISP_ACK_PASS
  } disposition_e;

  // Compares and sums of one segment against its direction and the reverse direction
  typedef struct packed {
    logic behind;
    logic ahead;
    logic in_window;
    logic entirely_before;
    logic fin_ok;
    logic ack_pass;
    logic hole_pass;
    logic ack_ahead;
    logic past_limit;
    logic carry;
    logic [31:0] trim;
    logic [31:0] avail;
    logic [47:0] offset;
    logic [31:0] room;
  } tcheck_t;

  // Final gap of one direction: its length and the stream offset where it ends
  typedef struct packed {
    logic [31:0] len;
    logic [63:0] upto;
  } tgap_t;

  // Results of the decide stage that the build stage takes instead of computing them again
  typedef struct packed {
    logic reuse;
    tcheck_t check;
    logic due_closed;
    logic due_idle;
    logic [31:0] gap_len;
    tgap_t [1:0] ends;
  } tpre_t;

  // A flow that has ended while its stream is not complete: the items it still has out at
  // mly_reasm, the gaps it owes its queue and the flow-end event held for them
  typedef struct packed {
    logic [ECELL_W-1:0] ecell;
    flow_id_t id;
    logic [ITEMS_W-1:0] left;
    logic [15:0] h2_low;
    logic [QUEUE_W-1:0] out_queue;
    logic [TS_W-1:0] ts;
    rec_flags_t flags;
    logic [7:0] raised;
    logic [1:0] gap_valid;
    logic [1:0][63:0] gap_from;
    logic [1:0][63:0] gap_upto;
    event_body_t held;
  } tslot_t;

  // One pipeline item: a dispatch, a return from the out-of-order path, or the flush of an end slot
  typedef struct packed {
    logic is_slot;
    logic [END_SLOT_W-1:0] slot;
    logic is_rret;
    dispatch_t disp;
    rret_t rret;
    logic [QUEUE_W-1:0] out_queue;
    logic queue_full;
    logic [RTIME_W-1:0] now;
    logic [15:0] h2_low;
    bucket_t bucket;
    way_t way;
    logic [TS_W-1:0] ts;
    logic [31:0] seq_end;
    logic [31:0] seq_end_fin;
    logic [31:0] seq_prev;
    logic [31:0] ack_prev;
    logic [31:0] isn_init_next;
    logic [31:0] isn_resp_next;
  } titem_t;

  // Everything one item produces
  typedef struct packed {
    logic [OD_CNT_W-1:0] od_count;
    odesc_t [MAX_OD-1:0] od;
    logic [EV_CNT_W-1:0] ev_count;
    event_t [MAX_EV-1:0] ev;
    logic rseg_valid;
    rseg_t rseg;
    logic rseg_two;
    rseg_t rseg_end;
    logic ret_valid;
    retire_t ret;
    cnt_inc_t cnt;
    logic skip_extra;
    logic [QUEUE_W-1:0] skip_queue;
    logic [SKIP_BYTES_W-1:0] skip_bytes;
  } tres_t;

  // Record and results while an item is decided, with the anomaly flags already reported
  typedef struct packed {
    flow_rec_t rec;
    tres_t res;
    tpre_t pre;
    logic notice_keep;
    logic [7:0] anom_told;
    // A new end slot, and the next state of the slot that the item belongs to
    logic end_defer;
    tslot_t end_slot;
    tslot_t slot;
    logic slot_keep;
  } tstate_t;

  // Retire queue entry with the output counts it waits for
  typedef struct packed {
    logic [MARK_W-1:0] od_mark;
    logic [MARK_W-1:0] ev_mark;
    retire_t ret;
  } tret_entry_t;

  // Serial-number order
  function automatic logic seq_lt(logic [31:0] a, logic [31:0] b);
    logic [31:0] diff;
    diff = a - b;
    return diff[31];
  endfunction

  function automatic logic seq_gt(logic [31:0] a, logic [31:0] b);
    return seq_lt(b, a);
  endfunction

  // An in-order advance of adv bytes carries into the wrap count when it passes isn + 1. Only the
  // low 17 bits need a compare, because the advance is never above 2^16 + 1.
  function automatic logic offset_carry(logic [31:0] rcv_nxt, logic [31:0] isn, logic [16:0] adv);
    logic [31:0] ahead;
    ahead = isn - rcv_nxt;
    return ahead[31:17] == '0 && adv > ahead[16:0];
  endfunction

  // The stream offset {wrap, rcv_nxt - isn - 1} is at or past limit. The subtraction of the limit
  // is one four-input sum, so it does not wait for the offset.
  function automatic logic offset_past(logic [31:0] rcv_nxt, logic [31:0] isn, logic [15:0] wrap,
                                       logic [23:0] limit);
    logic [34:0] u;
    u = {3'b000, rcv_nxt} - {3'b000, isn} - 35'd1 - {11'd0, limit};
    return wrap != '0 || ((rcv_nxt > isn) ? !u[34] : (u[34:32] == 3'b111));
  endfunction

  // Elapsed time now - last (modulo, a negative one counts as zero) is above limit
  function automatic logic elapsed_over(logic [RTIME_W-1:0] now, logic [RTIME_W-1:0] last,
                                        logic [RTIME_W-1:0] limit);
    logic [RTIME_W-1:0] elapsed;
    logic [RTIME_W+2:0] u;
    elapsed = now - last;
    u = {3'b000, now} - {3'b000, last} - {3'b000, limit} - 1'b1;
    return !elapsed[RTIME_W-1] &&
        ((now >= last) ? !u[RTIME_W+2] : (u[RTIME_W+2:RTIME_W] == 3'b111));
  endfunction

  // Stream offset minus a length below 2^32, with the upper word taken from a decrement beside the
  // low subtraction
  function automatic logic [63:0] offset_minus(logic [63:0] upto, logic [31:0] len);
    logic [32:0] low;
    low = {1'b0, upto[31:0]} - {1'b0, len};
    return {low[32] ? upto[63:32] - 32'd1 : upto[63:32], low[31:0]};
  endfunction

  // Final gap arithmetic of one direction, up to the last stream byte. A taken FIN holds the last
  // sequence number but no stream byte.
  function automatic tgap_t final_gap_sums(dir_state_t dir_state);
    tgap_t gap;
    logic [31:0] rel;
    logic [31:0] rel_fin;
    rel = dir_state.rcv_nxt - dir_state.isn - 32'd1;
    rel_fin = dir_state.rcv_nxt - dir_state.isn - 32'd2;
    gap.len = dir_state.rcv_nxt - dir_state.rsum.gap_start - 32'(dir_state.fin);
    if (!dir_state.fin) begin
      gap.upto = {16'd0, dir_state.wrap, rel};
    end else if (rel != '0) begin
      gap.upto = {16'd0, dir_state.wrap, rel_fin};
    end else begin
      gap.upto = {(dir_state.wrap == '0) ? 16'hFFFF : 16'd0, dir_state.wrap - 16'd1, rel_fin};
    end
    return gap;
  endfunction

  // Serial distance from rcv to seq below w, with one three-input subtraction instead of two in a
  // row. u = seq - rcv - w is exact in 35 bits; when seq - rcv borrows, the distance is u + 2^32.
  function automatic logic below_window(logic [31:0] seq, logic [31:0] rcv, logic [31:0] w);
    logic [34:0] u;
    u = {3'b000, seq} - {3'b000, rcv} - {3'b000, w};
    return (seq < rcv) ? (u[34:32] == 3'b110) : u[34];
  endfunction

  // Stream offset of a sequence number at or after isn + 1 in the current wrap
  function automatic logic [63:0] stream_offset(dir_state_t dir_state);
    logic [31:0] rel;
    rel = dir_state.rcv_nxt - dir_state.isn - 32'd1;
    return {16'd0, dir_state.wrap, rel};
  endfunction

  // Scaled window of the receiver, with an unknown scale taken as the largest
  function automatic logic [31:0] scaled_window(dir_state_t dir_state);
    logic [3:0] scale;
    scale = (dir_state.wscale > WSCALE_MAX) ? WSCALE_MAX : dir_state.wscale;
    return {16'd0, dir_state.window} << scale;
  endfunction

  function automatic rec_flags_t flow_flags(flow_rec_t rec);
    rec_flags_t flags;
    flags = '0;
    flags.udp = (rec.body.key.proto == PROTO_UDP);
    flags.pickup = rec.body.pickup;
    return flags;
  endfunction

  function automatic flow_id_t make_flow_id(bucket_t bucket, way_t way, logic [GEN_W-1:0] gen);
    flow_id_t id;
    id.bucket = bucket;
    id.way = way;
    id.gen = gen;
    return id;
  endfunction

  // Gap record of len bytes that ends at stream offset upto
  function automatic odesc_t make_gap(flow_id_t id, logic dir, logic [31:0] len, logic [63:0] upto,
                                      logic [TS_W-1:0] ts, rec_flags_t flags, logic [15:0] h2_low);
    odesc_t od;
    od = '0;
    od.hdr.rtype = REC_GAP;
    od.hdr.flow_id = id;
    od.hdr.dir = dir;
    od.hdr.offset = offset_minus(upto, len);
    od.hdr.len = len;
    od.hdr.ts = ts;
    od.hdr.flags = flags;
    od.hdr.err = PERR_NONE;
    od.h2_low = h2_low;
    od.src = OSRC_NONE;
    return od;
  endfunction

  // Record of bytes or headers read from the packet store
  function automatic odesc_t make_store_rec(
      rec_type_e rtype, flow_id_t id, logic dir, logic [63:0] offset, logic [31:0] len,
      logic [TS_W-1:0] ts, rec_flags_t flags, logic [15:0] h2_low, logic [PS_CELL_W-1:0] store_cell,
      logic [FLEN_W-1:0] byte_offset);
    odesc_t od;
    od = '0;
    od.hdr.rtype = rtype;
    od.hdr.flow_id = id;
    od.hdr.dir = dir;
    od.hdr.offset = offset;
    od.hdr.len = len;
    od.hdr.ts = ts;
    od.hdr.flags = flags;
    od.hdr.err = PERR_NONE;
    od.h2_low = h2_low;
    od.src = (len == '0) ? OSRC_NONE : OSRC_STORE;
    od.store_cell = (len == '0) ? '0 : store_cell;
    od.byte_offset = (len == '0) ? '0 : byte_offset;
    od.free_frame = (len != '0);
    return od;
  endfunction

  function automatic event_t make_event(evt_type_e etype, logic [7:0] tag, logic [3:0] status,
                                        end_reason_e reason, flow_id_t id, flow_rec_t rec);
    event_t ev;
    ev = '0;
    ev.body.etype = etype;
    ev.body.tag = tag;
    ev.body.status = status;
    ev.body.reason = reason;
    ev.body.flow_id = id;
    ev.body.anomalies = rec.body.anomalies;
    ev.body.pkts0 = 32'(rec.body.dirs[0].pkts);
    ev.body.pkts1 = 32'(rec.body.dirs[1].pkts);
    ev.body.bytes0 = 36'(rec.body.dirs[0].bytes);
    ev.body.bytes1 = 36'(rec.body.dirs[1].bytes);
    return ev;
  endfunction

  // Item for the out-of-order path, positions taken from the record after the decision
  function automatic rseg_t make_rseg(input rop_e op, input flow_rec_t rec, input titem_t item,
                                      input flow_id_t id, input logic rdir);
    rseg_t seg;
    rpos_t other;
    seg = '0;
    seg.op = op;
    seg.ecell = item.disp.ecell;
    seg.flow_id = id;
    seg.dir = item.disp.desc.dir;
    seg.rdir = rdir;
    seg.desc = item.disp.desc;
    seg.desc.pkt.ts = item.ts;
    seg.rcv_nxt = rec.body.dirs[rdir].rcv_nxt;
    seg.wrap = rec.body.dirs[rdir].wrap;
    seg.isn = rec.body.dirs[rdir].isn;
    other.rcv_nxt = rec.body.dirs[!rdir].rcv_nxt;
    other.wrap = rec.body.dirs[!rdir].wrap;
    other.isn = rec.body.dirs[!rdir].isn;
    seg.reverse = other;
    seg.rrec_valid = rec.body.rrec_valid;
    seg.rrec_block = rec.body.rrec_block;
    return seg;
  endfunction

  // State before an item is decided: retire of its cell, frame freed, nothing else
  function automatic tstate_t item_start(flow_rec_t rec, titem_t item);
    tstate_t st;
    st.rec = rec;
    st.res = '0;
    st.pre = '0;
    st.notice_keep = 1'b0;
    st.anom_told = rec.body.anomalies;
    st.end_defer = 1'b0;
    st.end_slot = '0;
    st.slot = '0;
    st.slot_keep = 1'b0;
    st.res.ret_valid = 1'b1;
    st.res.ret.ecell = item.is_rret ? item.rret.ecell : item.disp.ecell;
    st.res.ret.free_frame = 1'b1;
    st.res.ret.store_cell = item.disp.desc.pkt.store_cell;
    st.res.skip_queue = item.out_queue;
    return st;
  endfunction

  // Descriptor that only returns the block of a skipped segment record, in the record's queue
  function automatic odesc_t free_only(odesc_t skipped);
    odesc_t od;
    od = '0;
    od.hdr.rtype = REC_DATA;
    od.hdr.flow_id = skipped.hdr.flow_id;
    od.hdr.dir = skipped.hdr.dir;
    od.hdr.offset = skipped.hdr.offset;
    od.hdr.ts = skipped.hdr.ts;
    od.hdr.err = PERR_NONE;
    od.h2_low = skipped.h2_low;
    od.src = OSRC_FREE;
    od.block = skipped.block;
    od.free_frame = 1'b1;
    return od;
  endfunction

  // Payload bytes of a skipped record as reported to mly_out
  function automatic logic [SKIP_BYTES_W-1:0] skip_size(logic [31:0] len);
    return (len > 32'(SKIP_BYTES_MAX)) ? SKIP_BYTES_MAX : SKIP_BYTES_W'(len);
  endfunction

  // Positions of an out-of-order item taken from the record that the decide stage wrote
  function automatic rseg_t rseg_positions(rseg_t seg, flow_rec_t rec);
    rpos_t other;
    seg.rcv_nxt = rec.body.dirs[seg.rdir].rcv_nxt;
    seg.wrap = rec.body.dirs[seg.rdir].wrap;
    seg.isn = rec.body.dirs[seg.rdir].isn;
    other.rcv_nxt = rec.body.dirs[!seg.rdir].rcv_nxt;
    other.wrap = rec.body.dirs[!seg.rdir].wrap;
    other.isn = rec.body.dirs[!seg.rdir].isn;
    seg.reverse = other;
    seg.rrec_valid = rec.body.rrec_valid;
    seg.rrec_block = rec.body.rrec_block;
    return seg;
  endfunction

  function automatic logic has_reasm(flow_rec_t rec);
    return rec.body.rrec_valid || rec.body.dirs[0].rsum.ooo_active ||
        rec.body.dirs[1].rsum.ooo_active;
  endfunction

  // A flow-end event is queued at once, or held in an end slot while mly_reasm still has to end
  // the flow or its gaps wait for room. A held event goes out behind every gap and record of the
  // flow.
  function automatic tstate_t post_end(input tstate_t st, input event_t ev, input logic defer,
                                       input titem_t item);
    if (defer) begin
      st.end_defer = 1'b1;
      st.end_slot.held = ev.body;
      st.end_slot.ts = item.ts;
      st.end_slot.flags = flow_flags(st.rec);
      st.end_slot.flags.flow_end = 1'b1;
      st.end_slot.flags.rst = (ev.body.reason == END_RST);
    end else begin
      st.res.ev[st.res.ev_count] = ev;
      st.res.ev_count = st.res.ev_count + 1'b1;
    end
    return st;
  endfunction

  // A flow that ends with reassembly state tells mly_reasm, whose retire then stands for the item's
  function automatic tstate_t end_reassembly(input tstate_t st, input flow_rec_t start_rec,
                                             input titem_t item, input flow_id_t id);
    if (st.res.ret.end_flow && start_rec.body.valid && !st.res.rseg_valid && has_reasm(
            start_rec
        )) begin
      st.res.rseg_valid = 1'b1;
      st.res.rseg = make_rseg(ROP_END, st.rec, item, id, 1'b0);
      st.res.ret_valid = 1'b0;
    end
    return st;
  endfunction

  // Anomaly event for the flags raised since the last report. The write-error bit only ever
  // appears in the flow-end event.
  function automatic tstate_t tell_anomalies(input tstate_t st, input flow_id_t id);
    logic [7:0] raised;
    raised = st.rec.body.anomalies & ~st.anom_told;
    raised[ANOM_WRITE_ERR] = 1'b0;
    if (raised != '0) begin
      st.res.ev[st.res.ev_count] = make_event(EVT_ANOMALY, 8'd0, STATUS_OK, END_NONE, id, st.rec);
      st.res.ev[st.res.ev_count].body.anomalies = raised;
      st.res.ev_count = st.res.ev_count + 1'b1;
      st.anom_told = st.rec.body.anomalies;
    end
    return st;
  endfunction

  // The held events of an end slot: an anomaly event for the flags raised since the end, then the
  // flow-end event with them
  function automatic tstate_t finish_slot(input tstate_t st, input tslot_t slot);
    logic [7:0] raised;
    event_t ev;
    raised = slot.raised & ~slot.held.anomalies;
    raised[ANOM_WRITE_ERR] = 1'b0;
    ev = '0;
    ev.body = slot.held;
    if (raised != '0) begin
      st.res.ev[st.res.ev_count] = ev;
      st.res.ev[st.res.ev_count].body.etype = EVT_ANOMALY;
      st.res.ev[st.res.ev_count].body.tag = 8'd0;
      st.res.ev[st.res.ev_count].body.reason = END_NONE;
      st.res.ev[st.res.ev_count].body.anomalies = raised;
      st.res.ev_count = st.res.ev_count + 1'b1;
    end
    ev.body.anomalies = slot.held.anomalies | slot.raised;
    st.res.ev[st.res.ev_count] = ev;
    st.res.ev_count = st.res.ev_count + 1'b1;
    return st;
  endfunction

  // Final gap of one direction, its sums taken from the decide stage
  function automatic tstate_t final_gap(input tstate_t st, input int d, input flow_id_t id,
                                        input logic [TS_W-1:0] ts, input rec_flags_t flags,
                                        input logic [15:0] h2_low);
    st.res.od[st.res.od_count] =
        make_gap(id, d[0], st.pre.ends[d].len, st.pre.ends[d].upto, ts, flags, h2_low);
    st.res.od_count = st.res.od_count + 1'b1;
    st.rec.body.dirs[d].rsum.gap_pending = 1'b0;
    st.rec.body.anomalies[ANOM_GAP] = 1'b1;
    return st;
  endfunction

  // Flow-end with its final gaps, or a deferral while the queue is full
  function automatic tstate_t end_flow(input tstate_t st, input end_reason_e reason,
                                       input logic [7:0] tag, input flow_id_t id,
                                       input logic queue_full, input logic [TS_W-1:0] ts,
                                       input logic [15:0] h2_low, input titem_t item);
    rec_flags_t flags;
    flags = flow_flags(st.rec);
    flags.flow_end = 1'b1;
    flags.rst = (reason == END_RST);
    if (reason == END_RST) begin
      st.rec.body.state = FST_RESET;
    end
    if ((st.rec.body.dirs[0].rsum.gap_pending || st.rec.body.dirs[1].rsum.gap_pending) && queue_full) begin
      st.rec.body.state = FST_ENDING;
      st.rec.body.end_reason = reason;
    end else begin
      for (int d = 0; d < 2; d++) begin
        if (st.rec.body.dirs[d].rsum.gap_pending) begin
          st = final_gap(st, d, id, ts, flags, h2_low);
        end
      end
      st = tell_anomalies(st, id);
      st = post_end(st, make_event(EVT_FLOW_END, tag, STATUS_OK, reason, id, st.rec),
                    has_reasm(st.rec), item);
      st.rec.body.valid = 1'b0;
      st.res.ret.end_flow = 1'b1;
    end
    return st;
  endfunction

  // Data bytes [start, start + len) of one direction, or a pending gap when the queue is full
  function automatic tstate_t deliver(input tstate_t st, input logic dir, input dir_state_t prior,
                                      input logic [31:0] len, input odesc_t data,
                                      input logic queue_full);
    if (queue_full) begin
      if (!st.rec.body.dirs[dir].rsum.gap_pending) begin
        st.rec.body.dirs[dir].rsum.gap_pending = 1'b1;
        st.rec.body.dirs[dir].rsum.gap_start   = prior.rcv_nxt;
      end
      st.res.cnt[CNT_QUEUE_SKIP] = 1'b1;
      if (data.hdr.rtype == REC_DATA) begin
        st.res.skip_bytes = skip_size(data.hdr.len);
      end
    end else begin
      if (st.rec.body.dirs[dir].rsum.gap_pending) begin
        st.rec.body.anomalies[ANOM_GAP] = 1'b1;
        st.res.od[st.res.od_count] = make_gap(
            data.hdr.flow_id,
            dir,
            st.pre.gap_len,
            data.hdr.offset,
            data.hdr.ts,
            flow_flags(
                st.rec
            ),
            data.h2_low
        );
        st.res.od_count = st.res.od_count + 1'b1;
        st.rec.body.dirs[dir].rsum.gap_pending = 1'b0;
      end
      if (len != '0) begin
        st.res.od[st.res.od_count] = data;
        st.res.od_count = st.res.od_count + 1'b1;
        st.res.ret.free_frame = st.res.ret.free_frame && !data.free_frame;
      end
    end
    return st;
  endfunction

  // Fresh flow state from the first packet, the handshake note or an insert
  function automatic flow_rec_t init_flow(flow_rec_t base, titem_t item);
    flow_rec_t rec;
    logic is_cmd;
    kdesc_t desc;
    logic [RTIME_W-1:0] now;
    desc = item.disp.desc;
    now = item.now;
    rec = '0;
    rec.body.valid = 1'b1;
    rec.body.gen = base.body.gen;
    rec.body.key = base.body.key;
    rec.body.rrec_valid = base.body.rrec_valid;
    rec.body.rrec_block = base.body.rrec_block;
    rec.body.state = FST_OPEN;
    rec.body.action = desc.pkt.mode.default_action;
    rec.body.byte_limit = desc.pkt.mode.default_byte_limit;
    rec.body.first_seen = now;
    rec.body.last_seen = now;
    rec.body.end_reason = END_NONE;
    is_cmd = (desc.kind == KIND_CMD);
    if (is_cmd && desc.cmd.op == CMD_INSERT) begin
      rec.body.action = desc.cmd.action;
      rec.body.byte_limit = desc.cmd.byte_limit;
    end
    for (int d = 0; d < 2; d++) begin
      rec.body.dirs[d].window = 16'hFFFF;
      rec.body.dirs[d].wscale = WSCALE_MAX;
    end

    if (base.body.key.proto == PROTO_UDP) begin
      rec.body.init_dir = is_cmd ? 1'b0 : desc.dir;
      for (int d = 0; d < 2; d++) begin
        rec.body.dirs[d].isn = 32'hFFFF_FFFF;
        rec.body.dirs[d].started = 1'b1;
      end
    end else if (is_cmd) begin
      rec.body.pickup = 1'b1;
    end else if (desc.ho.state == HO_DONE) begin
      rec.body.init_dir = desc.ho.init_dir;
      rec.body.dirs[0].started = 1'b1;
      rec.body.dirs[1].started = 1'b1;
      rec.body.dirs[0].isn = desc.ho.isn_init;
      rec.body.dirs[1].isn = desc.ho.isn_resp;
      rec.body.dirs[0].rcv_nxt = item.isn_init_next;
      rec.body.dirs[1].rcv_nxt = item.isn_resp_next;
      rec.body.dirs[0].hi_ack = item.isn_resp_next;
      rec.body.dirs[1].hi_ack = item.isn_init_next;
      rec.body.dirs[0].wscale = desc.ho.ws_ok ? desc.ho.ws_init : 4'd0;
      rec.body.dirs[1].wscale = desc.ho.ws_ok ? desc.ho.ws_resp : 4'd0;
    end else begin
      rec.body.pickup = 1'b1;
      rec.body.init_dir = desc.dir;
      rec.body.dirs[0].isn = item.seq_prev;
      rec.body.dirs[0].rcv_nxt = desc.pkt.seq;
      rec.body.dirs[0].hi_ack = desc.pkt.flags.ack ? desc.pkt.ack : 32'd0;
      rec.body.dirs[0].started = 1'b1;
      if (desc.pkt.flags.ack) begin
        rec.body.dirs[1].isn = item.ack_prev;
        rec.body.dirs[1].rcv_nxt = desc.pkt.ack;
        rec.body.dirs[1].hi_ack = desc.pkt.seq;
        rec.body.dirs[1].started = 1'b1;
      end
    end
    return rec;
  endfunction

  // Packet without a flow to join: counted, and reported when enabled
  function automatic tstate_t untracked_packet(input tstate_t st, input titem_t item);
    kdesc_t desc;
    logic enable;
    logic malformed;
    logic [31:0] len;
    rec_flags_t flags;
    odesc_t exc;
    desc = item.disp.desc;
    len = (desc.pkt.frame_len > FLEN_W'(EXC_BYTES)) ? 32'(EXC_BYTES) : 32'(desc.pkt.frame_len);
    flags = '0;
    malformed = (desc.kind == KIND_EXC) && (desc.pkt.err != PERR_NONE) && (desc.pkt.err != PERR_PROTO);
    if (desc.kind == KIND_EXC) begin
      enable = malformed ? desc.pkt.mode.exc_malformed_en : desc.pkt.mode.exc_other_en;
    end else if (desc.pkt.flags.syn && desc.pkt.proto == PROTO_TCP) begin
      enable = 1'b0;
    end else begin
      st.res.cnt[CNT_UNTRACKED] = 1'b1;
      flags.untracked = 1'b1;
      enable = desc.pkt.mode.exc_other_en;
    end

    if (enable && item.queue_full) begin
      st.res.cnt[CNT_QUEUE_SKIP] = 1'b1;
    end else if (enable) begin
      // A malformed frame may have no usable key, so its record goes to queue 0 and names its port
      exc = make_store_rec(
          REC_EXCEPTION,
          '0,
          desc.pkt.port,
          64'd0,
          len,
          desc.pkt.ts,
          flags,
          malformed ? 16'd0 : item.h2_low,
          desc.pkt.store_cell,
          '0
      );
      exc.hdr.err = desc.pkt.err;
      st.res.od[st.res.od_count] = exc;
      st.res.od_count = st.res.od_count + 1'b1;
      st.res.ret.free_frame = 1'b0;
    end
    return st;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

endpackage
