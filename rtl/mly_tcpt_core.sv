// Segment decision of the TCP engine, for packets of tracked flows.
// It takes the cell record as selected by the read stage and gives the record to write back plus
// every output descriptor, event, out-of-order segment and retire that the packet produces. All of
// it is combinational, so a same-flow item in the next cycle sees the written record.
module mly_tcpt_core
  import mly_pkg::*;
  import mly_tcpt_pkg::*;
(
    // Clock, reset and valid serve the assertions only
    input  logic      i_clk,
    input  logic      i_rst_n,
    input  logic      i_valid,
    // Whole records and descriptors go in, and each step reads a few fields of them
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t      i_cfg,
    input  titem_t    i_item,
    input  flow_rec_t i_rec,
    input  logic      i_notice_room,
    output flow_rec_t o_rec,
    output tres_t     o_res,
    output logic      o_notice_keep
);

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

  function automatic logic port_reuse(input flow_rec_t rec, input kdesc_t desc);
    return rec.body.key.proto == PROTO_TCP && desc.ho.state == HO_DONE &&
        (desc.ho.isn_init != rec.body.dirs[0].isn || desc.ho.isn_resp != rec.body.dirs[1].isn);
  endfunction

  // Packet of a tracked flow
  function automatic tstate_t do_packet(input tstate_t st, input titem_t item, input cfg_t cfg,
                                        input logic notice_room);
    flow_id_t id;
    logic new_flow;

    new_flow = 1'b0;
    id = make_flow_id(item.bucket, item.way, st.rec.body.gen);

    if (item.disp.load == LOAD_NEW) begin
      st.rec = init_flow(st.rec, item, cfg);
      st.anom_told = '0;
      new_flow = 1'b1;
    end

    // Packets behind the end of their flow count as untracked
    st.res.ret.end_flow = !st.rec.body.valid;
    if (!st.rec.body.valid || st.rec.body.state == FST_ENDING) begin
      st = untracked_packet(st, item, cfg);
    end else if (!new_flow && port_reuse(
            st.rec, item.disp.desc
        ) && item.queue_full &&
            (st.rec.body.dirs[0].rsum.gap_pending || st.rec.body.dirs[1].rsum.gap_pending)) begin
      // The old flow keeps its final gaps and waits to end, and the packet goes untracked, so the
      // old stream is still covered exactly once
      st.rec.body.state = FST_ENDING;
      st.rec.body.end_reason = END_REUSED;
      st = untracked_packet(st, item, cfg);
    end else begin
      st = do_segment(st, item, cfg, new_flow, id, notice_room);
    end
    return st;
  endfunction

  // Segment of a live flow
  function automatic tstate_t do_segment(input tstate_t st, input titem_t item, input cfg_t cfg,
                                         input logic new_flow_in, input flow_id_t id_in,
                                         input logic notice_room);
    kdesc_t desc;
    pdesc_t pkt;
    flow_id_t id;
    logic queue_full;
    logic new_flow;
    logic dir;
    logic is_udp;
    dir_state_t prior;
    dir_state_t reverse;
    logic [31:0] seq;
    logic [31:0] window;
    logic [31:0] rel;
    logic [31:0] end_rel;
    logic behind;
    logic ahead;
    logic in_window;
    logic entirely_before;
    logic payload;
    logic fin;
    logic fin_ok;
    logic ack_pass;
    disposition_e disp;
    rec_flags_t flags;
    action_e action;

    desc = item.disp.desc;
    pkt = desc.pkt;
    queue_full = item.queue_full;
    new_flow = new_flow_in;
    id = id_in;

    // Port reuse: a completed handshake with other ISNs starts a new flow in the cell
    if (!new_flow && port_reuse(st.rec, desc)) begin
      flags = flow_flags(st.rec);
      flags.flow_end = 1'b1;
      for (int d = 0; d < 2; d++) begin
        if (st.rec.body.dirs[d].rsum.gap_pending) begin
          st = final_gap(st, d, id, pkt.ts, flags, item.h2_low);
        end
      end
      st = tell_anomalies(st, id);
      st.res.ev[st.res.ev_count] =
          make_event(EVT_FLOW_END, 8'd0, STATUS_OK, END_REUSED, id, st.rec);
      st.res.ev_count = st.res.ev_count + 1'b1;
      st.res.cnt[CNT_REUSED_PORTS] = 1'b1;
      st.rec.body.gen = st.rec.body.gen + 1'b1;
      st.rec = init_flow(st.rec, item, cfg);
      st.rec.body.anomalies[ANOM_REUSED] = 1'b1;
      st.anom_told = '0;
      id.gen = st.rec.body.gen;
      new_flow = 1'b1;
    end

    is_udp = (st.rec.body.key.proto == PROTO_UDP);
    dir = desc.dir ^ st.rec.body.init_dir;
    action = st.rec.body.action;

    // Statistics
    st.rec.body.last_seen = item.now;
    st.rec.body.dirs[dir].pkts = st.rec.body.dirs[dir].pkts + 1'b1;
    st.rec.body.dirs[dir].bytes = st.rec.body.dirs[dir].bytes + 34'(pkt.pl_len);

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
    if (!is_udp && !pkt.flags.syn && !st.rec.body.dirs[dir].started) begin
      st.rec.body.dirs[dir].isn = item.seq_prev;
      st.rec.body.dirs[dir].rcv_nxt = pkt.seq;
      st.rec.body.dirs[dir].started = 1'b1;
      st.rec.body.dirs[dir].hi_ack = pkt.flags.ack ? pkt.ack : 32'd0;
    end

    prior = st.rec.body.dirs[dir];
    reverse = st.rec.body.dirs[!dir];
    seq = is_udp ? prior.rcv_nxt : pkt.seq;
    fin = !is_udp && pkt.flags.fin;
    window = scaled_window(reverse);
    rel = seq - prior.rcv_nxt;
    end_rel = is_udp ? 32'(pkt.pl_len) : item.seq_end - prior.rcv_nxt;
    behind = rel[31];
    ahead = !behind && (rel != '0);
    in_window = (rel == '0) || below_window(seq, prior.rcv_nxt, window);
    entirely_before = behind && (end_rel == '0 || end_rel[31]);
    payload = (pkt.pl_len != '0);

    // The FIN sits at seq + len and must fall in the window as it was before the segment
    fin_ok = fin && (end_rel == '0 || below_window(item.seq_end, prior.rcv_nxt, window));
    ack_pass = pkt.flags.ack && reverse.rsum.ooo_active && seq_gt(pkt.ack, reverse.rcv_nxt);

    // Disposition
    if (is_udp) begin
      disp = DISP_INORDER;
    end else if (pkt.flags.syn) begin
      disp = DISP_FREE;
    end else if (pkt.flags.rst) begin
      disp = in_window ? DISP_RST : DISP_OOW;
    end else if ((payload || fin) && ahead && !in_window) begin
      disp = DISP_OOW;
    end else if (fin && !fin_ok && !payload) begin
      disp = DISP_OOW;
    end else if (payload || fin) begin
      if (payload && entirely_before && !fin_ok) begin
        disp = DISP_TRIM;
      end else if (prior.rsum.ooo_active || ahead) begin
        if (prior.rsum.ooo_active && prior.rsum.at_quota && payload && !seq_lt(
                seq, prior.rsum.hole_end
            )) begin
          disp = DISP_QUOTA;
        end else begin
          disp = DISP_OOO;
        end
      end else begin
        disp = DISP_INORDER;
      end
    end else if (ack_pass) begin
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
      if (fin && !fin_ok) begin
        st.res.cnt[CNT_OOW_FIN] = 1'b1;
        st.rec.body.anomalies[ANOM_OOW_FIN] = 1'b1;
      end
      st = do_accept(st, item, cfg, disp, dir, prior, reverse, id, fin_ok, ack_pass, end_rel,
                     notice_room);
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
      input tstate_t st, input titem_t item, input cfg_t cfg, input disposition_e disp,
      input logic dir, input dir_state_t prior, input dir_state_t reverse, input flow_id_t id,
      input logic fin, input logic ack_pass, input logic [31:0] end_rel, input logic notice_room);
    flow_rec_t prior_rec;
    kdesc_t desc;
    pdesc_t pkt;
    logic queue_full;
    logic is_udp;
    logic [31:0] seq;
    logic [31:0] rel;
    logic behind;
    logic notice;
    logic [31:0] trim;
    logic [31:0] avail;
    logic [31:0] rcv_new;
    logic [31:0] rel_old;
    logic [16:0] advance;
    logic [63:0] offset;
    logic [31:0] len;
    logic [63:0] limit;
    rec_flags_t flags;
    odesc_t data;
    action_e action;

    prior_rec = st.rec;
    desc = item.disp.desc;
    pkt = desc.pkt;
    queue_full = item.queue_full;
    is_udp = (st.rec.body.key.proto == PROTO_UDP);
    seq = is_udp ? prior.rcv_nxt : pkt.seq;
    rel = seq - prior.rcv_nxt;
    behind = rel[31];
    action = st.rec.body.action;

    // Window and acknowledgment of the sender
    if (!is_udp && !pkt.flags.syn) begin
      st.rec.body.dirs[dir].window = pkt.window;
      if (pkt.flags.ack && seq_gt(pkt.ack, prior.hi_ack)) begin
        st.rec.body.dirs[dir].hi_ack = pkt.ack;
      end
    end

    // In-order advance, for every action. Trim and the bytes left come from subtractions of their
    // own rather than from rel, to keep the adders side by side.
    trim   = behind ? prior.rcv_nxt - seq : 32'd0;
    avail  = behind ? end_rel : 32'(pkt.pl_len);
    offset = stream_offset(prior);
    if (disp == DISP_INORDER) begin
      // Sums of the packet alone come from the accept stage to keep them off the record loop
      if (is_udp) begin
        rcv_new = prior.rcv_nxt + 32'(pkt.pl_len);
        advance = 17'(pkt.pl_len);
      end else begin
        rcv_new = fin ? item.seq_end_fin : item.seq_end;
        advance = 17'(item.seq_end - prior.rcv_nxt) + 17'(fin);
      end
      rel_old = prior.rcv_nxt - prior.isn - 32'd1;
      st.rec.body.dirs[dir].rcv_nxt = rcv_new;
      if (offset_carry(rel_old, advance)) begin
        st.rec.body.dirs[dir].wrap = prior.wrap + 1'b1;
      end
      if (fin) begin
        st.rec.body.dirs[dir].fin = 1'b1;
        st.rec.body.state = (st.rec.body.dirs[!dir].fin) ? FST_CLOSED : FST_HALF_CLOSED;
      end
    end

    // Bytes all delivered before count as a retransmission, also when the FIN is then taken
    if (disp == DISP_TRIM || (disp == DISP_INORDER && avail == '0 && pkt.pl_len != '0)) begin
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
        limit = {40'd0, st.rec.body.byte_limit};
        if (disp == DISP_INORDER) begin
          len = avail;
          if (action == ACT_BYPASS) begin
            if (offset >= limit) begin
              len = '0;
            end else if (offset + 64'(len) > limit) begin
              len = 32'(limit - offset);
            end
          end
          data = make_store_rec(
              REC_DATA,
              id,
              dir,
              offset,
              len,
              pkt.ts,
              flags,
              item.h2_low,
              pkt.store_cell,
              pkt.pl_offset + FLEN_W'(trim)
          );
          if (len != '0) begin
            st = deliver(st, dir, prior, len, data, queue_full);
          end
        end else if (disp == DISP_QUOTA) begin
          st.res.cnt[CNT_QUOTA_DROP] = 1'b1;
        end else if ((disp == DISP_OOO || disp == DISP_ACK_PASS) &&
                     !(action == ACT_BYPASS && offset >= limit)) begin
          if (disp == DISP_OOO) begin
            st.rec.body.dirs[dir].rsum.ooo_active = 1'b1;
            st.rec.body.dirs[dir].rsum.sent_count = prior.rsum.sent_count + 1'b1;
          end else begin
            st.rec.body.dirs[!dir].rsum.sent_count = reverse.rsum.sent_count + 1'b1;
          end
          st.res.cnt[CNT_OOO_SEGMENTS] = 1'b1;
          st.res.rseg_valid = 1'b1;
          st.res.rseg = make_rseg(ROP_SEGMENT, st.rec, item, id, dir, cfg);
          st.res.rseg.desc.pkt.flags.fin = fin;
          st.res.rseg.fresh = (disp == DISP_OOO) && !prior.rsum.ooo_active;
          st.res.ret_valid = 1'b0;
        end

        // Acknowledgment notice for the holes of the reverse direction
        notice = ack_pass && (disp == DISP_INORDER || disp == DISP_TRIM || disp == DISP_QUOTA) &&
            !(action == ACT_BYPASS && offset >= limit);

        // A notice whose frame a record holds needs a slot, or the segment retires here instead
        if (notice && (st.res.ret.free_frame || notice_room)) begin
          // It leaves as a pure ACK, so its retire returns from mly_reasm and holds the flow
          st.rec.body.dirs[!dir].rsum.sent_count = reverse.rsum.sent_count + 1'b1;
          st.res.cnt[CNT_OOO_SEGMENTS] = 1'b1;
          st.res.rseg_valid = 1'b1;
          st.res.rseg = make_rseg(ROP_SEGMENT, st.rec, item, id, dir, cfg);
          st.res.rseg.desc.pkt.pl_len = '0;
          st.res.rseg.desc.pkt.flags.fin = 1'b0;
          st.notice_keep = !st.res.ret.free_frame;
          st.res.ret_valid = 1'b0;
        end
      end
    endcase

    if (disp == DISP_RST) begin
      st = end_flow(st, END_RST, 8'd0, id, queue_full, pkt.ts, item.h2_low);
      st = end_reassembly(st, prior_rec, item, id, cfg);
    end
    return st;
  endfunction

  always_comb begin
    tstate_t st;
    st.rec = i_rec;
    st.res = '0;
    st.notice_keep = 1'b0;
    st.anom_told = i_rec.body.anomalies;
    st.res.ret_valid = 1'b1;
    st.res.ret.ecell = i_item.is_rret ? i_item.rret.ecell : i_item.disp.ecell;
    st.res.ret.free_frame = 1'b1;
    st.res.ret.store_cell = i_item.disp.desc.pkt.store_cell;
    st = do_packet(st, i_item, i_cfg, i_notice_room);
    st.res.ret.rec = st.rec;
    o_rec = st.rec;
    o_res = st.res;
    o_notice_keep = st.notice_keep;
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
