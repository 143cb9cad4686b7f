// Segment decision of the TCP engine, for packets of tracked flows.
// The decide copy (BUILD = 0) maps the cell record to the record to write back and passes its
// compares and sums on in o_pre. Those compares are made for the record as read, for a direction
// that starts with this segment and for a new flow side by side, and the flow's case picks one late,
// which keeps the record loop short. The build copy (BUILD = 1) takes them from i_pre a cycle later
// and gives the output descriptors, events, out-of-order segment and retire.
module mly_tcpt_core
  import mly_pkg::*;
  import mly_tcpt_pkg::*;
#(
    parameter bit BUILD = 1'b0
) (
    // Clock, reset and valid serve the assertions only
    input  logic      i_clk,
    input  logic      i_rst_n,
    input  logic      i_valid,
    // Whole records and descriptors go in, and each step reads a few fields of them
    /* verilator lint_off UNUSEDSIGNAL */
    input  titem_t    i_item,
    input  flow_rec_t i_rec,
    input  flow_rec_t i_rec_new,
    input  logic      i_two_room,
    input  logic      i_quiet,
    input  tpre_t     i_pre,
    output flow_rec_t o_rec,
    output tres_t     o_res,
    output logic      o_notice_keep,
    output logic      o_free_owed,
    output logic      o_end_defer,
    output tslot_t    o_end_slot,
    output tpre_t     o_pre
);

  function automatic logic port_reuse(input flow_rec_t rec, input kdesc_t desc);
    return rec.body.key.proto == PROTO_TCP && desc.ho.state == HO_DONE &&
        (desc.ho.isn_init != rec.body.dirs[0].isn || desc.ho.isn_resp != rec.body.dirs[1].isn);
  endfunction

  // First segment of a direction not seen yet
  function automatic dir_state_t start_direction(input dir_state_t prior, input titem_t item);
    pdesc_t pkt;
    pkt = item.disp.desc.pkt;
    prior.isn = item.seq_prev;
    prior.rcv_nxt = pkt.seq;
    prior.started = 1'b1;
    prior.hi_ack = pkt.flags.ack ? pkt.ack : 32'd0;
    return prior;
  endfunction

  function automatic logic starts_direction(input dir_state_t prior, input titem_t item,
                                            input logic is_udp);
    return !is_udp && !item.disp.desc.pkt.flags.syn && !prior.started;
  endfunction

  // Compares and sums of a segment against one candidate record
  function automatic tcheck_t check_segment(input flow_rec_t rec, input titem_t item);
    tcheck_t check;
    pdesc_t pkt;
    logic dir;
    logic is_udp;
    logic fin;
    dir_state_t prior;
    dir_state_t reverse;
    logic [31:0] window;
    logic [31:0] rel;
    logic [31:0] end_rel;
    logic [HOLE_END_W-1:0] hole_dist;
    logic [31:0] hole_rel;
    logic [16:0] advance;
    logic [16:0] advance_fin;

    pkt = item.disp.desc.pkt;
    is_udp = (rec.body.key.proto == PROTO_UDP);
    dir = item.disp.desc.dir ^ rec.body.init_dir;
    prior = rec.body.dirs[dir];
    reverse = rec.body.dirs[!dir];
    fin = !is_udp && pkt.flags.fin;
    window = scaled_window(reverse);
    rel = pkt.seq - prior.rcv_nxt;
    end_rel = item.seq_end - prior.rcv_nxt;
    advance = 17'(item.seq_end - prior.rcv_nxt);
    advance_fin = 17'(item.seq_end_fin - prior.rcv_nxt);

    check.behind = rel[31];
    check.ahead = !rel[31] && (rel != '0);
    check.in_window = (rel == '0) || below_window(pkt.seq, prior.rcv_nxt, window);
    check.entirely_before = rel[31] && (end_rel == '0 || end_rel[31]);
    check.fin_ok = fin && (end_rel == '0 || below_window(item.seq_end, prior.rcv_nxt, window));
    check.ack_pass = pkt.flags.ack && reverse.rsum.ooo_active && seq_gt(pkt.ack, reverse.rcv_nxt);
    // The record keeps the low bits of hole_end, which lies less than 64 slices above rcv_nxt
    hole_dist = prior.rsum.hole_end - prior.rcv_nxt[HOLE_END_W-1:0];
    hole_rel = rel - 32'(hole_dist);
    check.hole_pass = !hole_rel[31];
    check.ack_ahead = seq_gt(pkt.ack, prior.hi_ack);
    check.trim = rel[31] ? prior.rcv_nxt - pkt.seq : 32'd0;
    check.avail = rel[31] ? end_rel : 32'(pkt.pl_len);

    // A UDP datagram always sits at rcv_nxt
    if (is_udp) begin
      check.behind = 1'b0;
      check.ahead = 1'b0;
      check.in_window = 1'b1;
      check.entirely_before = 1'b0;
      check.trim = '0;
      check.avail = 32'(pkt.pl_len);
      advance = 17'(pkt.pl_len);
      advance_fin = 17'(pkt.pl_len);
    end

    check.offset = {prior.wrap, prior.rcv_nxt - prior.isn - 32'd1};
    check.past_limit = offset_past(prior.rcv_nxt, prior.isn, prior.wrap, rec.body.byte_limit);
    check.room = 32'(rec.body.byte_limit) + prior.isn + 32'd1 - prior.rcv_nxt;
    // Both advances are tried, and the FIN check picks one
    check.carry = check.fin_ok ? offset_carry(prior.rcv_nxt, prior.isn, advance_fin) :
        offset_carry(prior.rcv_nxt, prior.isn, advance);
    return check;
  endfunction

  // Candidates: the record as read, the same with this segment's direction started, a new flow
  flow_rec_t start_rec;
  flow_rec_t new_rec;
  tcheck_t check_read;
  tcheck_t check_start;
  tcheck_t check_new;
  logic read_dir;
  logic [1:0][REC_PKTS_W-1:0] pkts_plus;
  logic [1:0][REC_BYTES_W-1:0] bytes_plus;
  logic [1:0][31:0] udp_rcv_plus;

  assign read_dir = i_item.disp.desc.dir ^ i_rec.body.init_dir;

  always_comb begin
    start_rec = i_rec;
    start_rec.body.dirs[read_dir] = start_direction(i_rec.body.dirs[read_dir], i_item);
    new_rec = init_flow(i_rec, i_item);
  end

  assign check_read  = check_segment(i_rec, i_item);
  assign check_start = check_segment(start_rec, i_item);
  assign check_new   = check_segment(new_rec, i_item);

  // Counter sums of the record as read, so that a new flow only selects
  for (genvar d = 0; d < 2; d++) begin : g_sums
    assign pkts_plus[d] = i_rec.body.dirs[d].pkts + REC_PKTS_W'(1);
    assign bytes_plus[d] = i_rec.body.dirs[d].bytes + REC_BYTES_W'(i_item.disp.desc.pkt.pl_len);
    assign udp_rcv_plus[d] = i_rec.body.dirs[d].rcv_nxt + 32'(i_item.disp.desc.pkt.pl_len);
  end

  // Packet of a tracked flow
  function automatic tstate_t do_packet(input tstate_t st, input titem_t item);
    flow_id_t id;
    logic new_flow;

    new_flow = 1'b0;
    id = make_flow_id(item.bucket, item.way, st.rec.body.gen);

    if (item.disp.load == LOAD_NEW) begin
      st.rec = init_flow(st.rec, item);
      st.anom_told = '0;
      new_flow = 1'b1;
    end

    // Packets behind the end of their flow count as untracked
    st.res.ret.end_flow = !st.rec.body.valid;
    if (!st.rec.body.valid || st.rec.body.state == FST_ENDING) begin
      st = untracked_packet(st, item);
    end else if (st.pre.reuse && item.queue_full &&
                 (st.rec.body.dirs[0].rsum.gap_pending || st.rec.body.dirs[1].rsum.gap_pending ||
                  st.rec.body.rrec_valid || st.rec.body.dirs[0].rsum.ooo_active ||
                  st.rec.body.dirs[1].rsum.ooo_active)) begin
      // The old flow waits to end and the packet goes untracked. Records that mly_reasm releases
      // for an old flow after a reuse have no record to keep a pending gap in, so the end item
      // waits for the retry.
      st.rec.body.state = FST_ENDING;
      st.rec.body.end_reason = END_REUSED;
      st = untracked_packet(st, item);
    end else begin
      st = do_segment(st, item, new_flow, id);
    end
    return st;
  endfunction

  // Segment of a live flow
  function automatic tstate_t do_segment(input tstate_t st, input titem_t item,
                                         input logic new_flow_in, input flow_id_t id_in);
    kdesc_t desc;
    pdesc_t pkt;
    flow_id_t id;
    logic queue_full;
    logic new_flow;
    logic dir;
    logic is_udp;
    logic started;
    dir_state_t prior;
    dir_state_t reverse;
    logic payload;
    logic fin;
    tcheck_t check;
    disposition_e disp;
    rec_flags_t flags;
    action_e action;

    desc = item.disp.desc;
    pkt = desc.pkt;
    queue_full = item.queue_full;
    new_flow = new_flow_in;
    id = id_in;

    // Port reuse: a completed handshake with other ISNs starts a new flow in the cell
    if (st.pre.reuse) begin
      flags = flow_flags(st.rec);
      flags.flow_end = 1'b1;
      for (int d = 0; d < 2; d++) begin
        if (st.rec.body.dirs[d].rsum.gap_pending) begin
          st = final_gap(st, d, id, pkt.ts, flags, item.h2_low);
        end
      end
      st = tell_anomalies(st, id);
      st = post_end(
          st,
          make_event(
              EVT_FLOW_END, 8'd0, STATUS_OK, END_REUSED, id, st.rec
          ),
          has_reasm(
              st.rec
          ),
          item
      );
      st.res.cnt[CNT_REUSED_PORTS] = 1'b1;

      // The old flow's reassembly state ends with it, and the retire of that item stands for the
      // packet's own
      if (has_reasm(st.rec)) begin
        st.res.rseg_valid = 1'b1;
        st.res.rseg = make_rseg(ROP_END, st.rec, item, id, 1'b0);
        st.res.ret_valid = 1'b0;
      end

      st.rec.body.gen = st.rec.body.gen + 1'b1;
      st.rec = init_flow(st.rec, item);
      st.rec.body.rrec_valid = 1'b0;
      st.rec.body.rrec_block = '0;
      st.rec.body.anomalies[ANOM_REUSED] = 1'b1;
      st.anom_told = '0;
      id.gen = st.rec.body.gen;
      new_flow = 1'b1;
    end

    is_udp = (st.rec.body.key.proto == PROTO_UDP);
    dir = desc.dir ^ st.rec.body.init_dir;
    action = st.rec.body.action;
    started = !starts_direction(st.rec.body.dirs[dir], item, is_udp);

    // Statistics, from sums of the record as read unless the flow is new
    st.rec.body.last_seen = item.now;
    if (BUILD) begin
      for (int d = 0; d < 2; d++) begin
        st.rec.body.dirs[d].pkts  = i_rec_new.body.dirs[d].pkts;
        st.rec.body.dirs[d].bytes = i_rec_new.body.dirs[d].bytes;
      end
    end else if (new_flow) begin
      st.rec.body.dirs[dir].pkts  = REC_PKTS_W'(1);
      st.rec.body.dirs[dir].bytes = REC_BYTES_W'(pkt.pl_len);
    end else begin
      st.rec.body.dirs[dir].pkts  = pkts_plus[dir];
      st.rec.body.dirs[dir].bytes = bytes_plus[dir];
    end

    // Flow start marker
    if (new_flow && action != ACT_DROP && queue_full) begin
      st.res.skip_extra = 1'b1;
    end else if (new_flow && action != ACT_DROP) begin
      flags = flow_flags(st.rec);
      flags.flow_start = 1'b1;
      st.res.od[st.res.od_count] = make_store_rec(
          REC_DATA,
          id,
          dir,
          stream_offset(
              st.rec.body.dirs[dir]
          ),
          32'd0,
          pkt.ts,
          flags,
          item.h2_low,
          '0,
          '0
      );
      st.res.od_count = st.res.od_count + 1'b1;
    end

    // A direction not seen yet starts at its first segment
    if (!started) begin
      st.rec.body.dirs[dir] = start_direction(st.rec.body.dirs[dir], item);
    end

    // Compares of the candidate that applies
    if (BUILD) begin
      check = st.pre.check;
    end else if (new_flow) begin
      check = check_new;
    end else if (!started) begin
      check = check_start;
    end else begin
      check = check_read;
    end
    st.pre.check = check;

    prior = st.rec.body.dirs[dir];
    reverse = st.rec.body.dirs[!dir];
    fin = !is_udp && pkt.flags.fin;
    payload = (pkt.pl_len != '0);

    // Disposition
    if (is_udp) begin
      disp = DISP_INORDER;
    end else if (pkt.flags.syn) begin
      disp = DISP_FREE;
    end else if (pkt.flags.rst) begin
      disp = check.in_window ? DISP_RST : DISP_OOW;
    end else if ((payload || fin) && check.ahead && !check.in_window) begin
      disp = DISP_OOW;
    end else if (payload && !check.behind && !check.ahead && reverse.window == '0) begin
      // A closed window takes no payload, even at rcv_nxt
      disp = DISP_OOW;
    end else if (fin && !check.fin_ok && !payload) begin
      disp = DISP_OOW;
    end else if (payload || fin) begin
      if (payload && check.entirely_before && !check.fin_ok) begin
        disp = DISP_TRIM;
      end else if (prior.rsum.ooo_active || check.ahead) begin
        // The summary is exact only while nothing of the flow is left inside mly_reasm
        if (prior.rsum.ooo_active && prior.rsum.at_quota && prior.rsum.range_count != '0 &&
            payload && check.hole_pass && i_quiet) begin
          disp = DISP_QUOTA;
        end else begin
          disp = DISP_OOO;
        end
      end else begin
        disp = DISP_INORDER;
      end
    end else if (check.ack_pass) begin
      disp = DISP_ACK_PASS;
    end else begin
      disp = DISP_FREE;
    end

    // Out of window: counted, state untouched
    if (disp == DISP_OOW) begin
      if (pkt.flags.rst) begin
        st.res.cnt[CNT_OOW_RST] = 1'b1;
        st.rec.body.anomalies[ANOM_OOW_RST] = 1'b1;
      end else if (fin) begin
        st.res.cnt[CNT_OOW_FIN] = 1'b1;
        st.rec.body.anomalies[ANOM_OOW_FIN] = 1'b1;
      end else begin
        st.res.cnt[CNT_OOW_DATA] = 1'b1;
        st.rec.body.anomalies[ANOM_OOW_DATA] = 1'b1;
      end
    end else begin
      // A FIN outside the window is ignored while the segment's bytes are taken
      if (fin && !check.fin_ok) begin
        st.res.cnt[CNT_OOW_FIN] = 1'b1;
        st.rec.body.anomalies[ANOM_OOW_FIN] = 1'b1;
      end
      st = do_accept(st, item, disp, dir, prior, reverse, id, check, new_flow);
    end

    // A skipped flow-start record counts in this cycle unless the data skip already does
    if (st.res.skip_extra && !st.res.cnt[CNT_QUEUE_SKIP]) begin
      st.res.cnt[CNT_QUEUE_SKIP] = 1'b1;
      st.res.skip_extra = 1'b0;
    end

    if (st.rec.body.valid) begin
      st = tell_anomalies(st, id);
    end
    return st;
  endfunction

  // Accepted segment: window, in-order advance and output by action
  function automatic tstate_t do_accept(
      input tstate_t st, input titem_t item, input disposition_e disp, input logic dir,
      input dir_state_t prior, input dir_state_t reverse, input flow_id_t id, input tcheck_t check,
      input logic new_flow);
    flow_rec_t prior_rec;
    kdesc_t desc;
    pdesc_t pkt;
    logic queue_full;
    logic is_udp;
    logic fin;
    logic notice;
    logic bypass_done;
    logic [31:0] len;
    rec_flags_t flags;
    odesc_t data;
    action_e action;

    prior_rec = st.rec;
    desc = item.disp.desc;
    pkt = desc.pkt;
    queue_full = item.queue_full;
    is_udp = (st.rec.body.key.proto == PROTO_UDP);
    fin = check.fin_ok;
    action = st.rec.body.action;
    bypass_done = (action == ACT_BYPASS) && check.past_limit;

    // Window and acknowledgment of the sender
    if (!is_udp && !pkt.flags.syn) begin
      st.rec.body.dirs[dir].window = pkt.window;
      if (pkt.flags.ack && check.ack_ahead) begin
        st.rec.body.dirs[dir].hi_ack = pkt.ack;
      end
    end

    // In-order advance, for every action
    if (disp == DISP_INORDER) begin
      if (is_udp) begin
        st.rec.body.dirs[dir].rcv_nxt = new_flow ? 32'(pkt.pl_len) : udp_rcv_plus[dir];
      end else begin
        st.rec.body.dirs[dir].rcv_nxt = fin ? item.seq_end_fin : item.seq_end;
      end
      if (check.carry) begin
        st.rec.body.dirs[dir].wrap = prior.wrap + 1'b1;
      end
      if (fin) begin
        st.rec.body.dirs[dir].fin = 1'b1;
        st.rec.body.state = (st.rec.body.dirs[!dir].fin) ? FST_CLOSED : FST_HALF_CLOSED;
      end
    end

    // Bytes all delivered before count as a retransmission, also when the FIN is then taken
    if (disp == DISP_TRIM || (disp == DISP_INORDER && check.avail == '0 && pkt.pl_len != '0)) begin
      st.res.cnt[CNT_RETRANS_TRIM] = 1'b1;
    end
    if (disp == DISP_QUOTA) begin
      st.rec.body.anomalies[ANOM_QUOTA] = 1'b1;
    end

    // Output by action
    flags = flow_flags(st.rec);
    flags.fin = fin && (disp == DISP_INORDER);
    case (action)
      ACT_DROP: begin
        st.res.cnt[CNT_ACTION_DROP] = 1'b1;
      end
      ACT_HEADERS: begin
        // A header record carries no stream bytes, so its offset is zero
        data = make_store_rec(
            REC_HEADER,
            id,
            dir,
            64'd0,
            32'(pkt.pl_offset),
            pkt.ts,
            flags,
            item.h2_low,
            pkt.store_cell,
            '0
        );
        data.hdr.flags.fin = 1'b0;
        if (queue_full) begin
          st.res.cnt[CNT_QUEUE_SKIP] = 1'b1;
        end else if (pkt.pl_offset != '0) begin
          st.res.od[st.res.od_count] = data;
          st.res.od_count = st.res.od_count + 1'b1;
          st.res.ret.free_frame = 1'b0;
        end
      end
      default: begin
        if (disp == DISP_INORDER) begin
          // A bypass record is cut at the byte limit
          len = check.avail;
          if (bypass_done) begin
            len = '0;
          end else if (action == ACT_BYPASS && len > check.room) begin
            len = check.room;
          end
          data = make_store_rec(
              REC_DATA,
              id,
              dir,
              64'(check.offset),
              len,
              pkt.ts,
              flags,
              item.h2_low,
              pkt.store_cell,
              pkt.pl_offset + FLEN_W'(check.trim)
          );

          // The cut never leaves a bypass record empty below the limit, so whether bytes go out
          // is known from avail alone, and the record state does not wait for the cut
          data.src = OSRC_STORE;
          data.store_cell = pkt.store_cell;
          data.byte_offset = pkt.pl_offset + FLEN_W'(check.trim);
          data.free_frame = 1'b1;
          if (check.avail != '0 && !bypass_done) begin
            st = deliver(st, dir, prior, len, data, queue_full);
          end
        end else if (disp == DISP_QUOTA) begin
          st.res.cnt[CNT_QUOTA_DROP] = 1'b1;
        end else if ((disp == DISP_OOO || disp == DISP_ACK_PASS) && !bypass_done &&
                     st.res.rseg_valid && !i_two_room) begin
          // The item already carries the end of the old flow and the segment queue has no room for
          // a second item, so these bytes are dropped and will later lie inside a gap
          st.res.cnt[CNT_OOO_DROP] = 1'b1;
        end else if ((disp == DISP_OOO || disp == DISP_ACK_PASS) && !bypass_done) begin
          // Beside the old flow's end item the segment goes as a second item, right behind it
          if (st.res.rseg_valid) begin
            st.res.rseg_two = 1'b1;
            st.res.rseg_end = st.res.rseg;
          end
          if (disp == DISP_OOO) begin
            st.rec.body.dirs[dir].rsum.ooo_active = 1'b1;
            st.rec.body.dirs[dir].rsum.sent_count = prior.rsum.sent_count + 1'b1;
          end else begin
            st.rec.body.dirs[!dir].rsum.sent_count = reverse.rsum.sent_count + 1'b1;
          end
          st.res.rseg_valid = 1'b1;
          st.res.rseg = make_rseg(ROP_SEGMENT, st.rec, item, id, dir);
          st.res.rseg.desc.pkt.flags.fin = fin;
          st.res.rseg.fresh = (disp == DISP_OOO) && !prior.rsum.ooo_active;
          st.res.ret_valid = 1'b0;
        end

        // Acknowledgment notice for the holes of the reverse direction
        notice = check.ack_pass && !bypass_done && !st.res.rseg_valid &&
            (disp == DISP_INORDER || disp == DISP_TRIM || disp == DISP_QUOTA);

        // It leaves as a pure ACK, so its retire returns from mly_reasm and holds the flow
        if (notice) begin
          st.rec.body.dirs[!dir].rsum.sent_count = reverse.rsum.sent_count + 1'b1;
          st.res.rseg_valid = 1'b1;
          st.res.rseg = make_rseg(ROP_SEGMENT, st.rec, item, id, dir);
          st.res.rseg.desc.pkt.pl_len = '0;
          st.res.rseg.desc.pkt.flags.fin = 1'b0;
          st.notice_keep = !st.res.ret.free_frame;
          st.res.ret_valid = 1'b0;
        end
      end
    endcase

    if (disp == DISP_RST) begin
      st = end_flow(st, END_RST, 8'd0, id, queue_full, pkt.ts, item.h2_low, item);
      st = end_reassembly(st, prior_rec, item, id);
    end
    return st;
  endfunction

  always_comb begin
    tstate_t st;
    logic dir;
    st  = item_start(i_rec, i_item);

    // Sums of the record as read
    dir = read_dir;
    if (BUILD) begin
      st.pre = i_pre;
    end else begin
      st.pre.reuse   = i_item.disp.load != LOAD_NEW && port_reuse(i_rec, i_item.disp.desc);
      st.pre.gap_len = i_rec.body.dirs[dir].rcv_nxt - i_rec.body.dirs[dir].rsum.gap_start;
      for (int d = 0; d < 2; d++) begin
        st.pre.ends[d] = final_gap_sums(i_rec.body.dirs[d]);
      end
    end

    st = do_packet(st, i_item);

    // The retire of an end item frees nothing, so a frame that this retire would have freed is
    // owed to it
    o_free_owed = st.res.rseg_valid && st.res.rseg.op == ROP_END && st.res.ret.free_frame;

    // The old flow's end after a port reuse takes the positions of the record as read
    if (BUILD && st.res.rseg_valid) begin
      st.res.rseg = rseg_positions(st.res.rseg,
                                   (st.res.rseg.op == ROP_END && st.pre.reuse) ? i_rec : i_rec_new);
    end
    if (BUILD && st.res.rseg_two) begin
      st.res.rseg_end = rseg_positions(st.res.rseg_end, i_rec);
    end
    st.res.ret.rec = st.rec;
    o_rec = st.rec;
    o_res = st.res;
    o_notice_keep = st.notice_keep;
    o_end_defer = st.end_defer;
    o_end_slot = st.end_slot;
    o_pre = st.pre;
  end

  /* verilator lint_on UNUSEDSIGNAL */

`ifndef SYNTHESIS
  a_counts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid |-> 32'(o_res.od_count) <= MAX_OD);
  a_retire_or_segment :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid |-> o_res.ret_valid != o_res.rseg_valid);
  a_end_clears_gaps :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && o_res.ret.end_flow && i_rec.body.valid && i_item.disp.load != LOAD_NEW |->
        !o_rec.body.dirs[0].rsum.gap_pending && !o_rec.body.dirs[1].rsum.gap_pending);
  a_gap_one_way :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_item.disp.load == LOAD_JOIN && i_rec.body.dirs[0].rsum.gap_pending &&
        i_rec.body.valid && i_rec.body.state != FST_ENDING |->
        o_rec.body.dirs[0].rsum.gap_start == i_rec.body.dirs[0].rsum.gap_start ||
        !o_rec.body.dirs[0].rsum.gap_pending || o_rec.body.gen != i_rec.body.gen);
`endif

endmodule
