// Commands, descriptors without a flow context and items returned by the out-of-order path.
// Like the segment decision, the decide copy maps the selected cell record to the record to write
// back and passes its compares and sums on, and the build copy makes the item's results from them.
module mly_tcpt_ctl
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
    input  cfg_t      i_cfg,
    input  titem_t    i_item,
    input  flow_rec_t i_rec,
    input  flow_rec_t i_rec_new,
    input  logic      i_notice_hit,
    input  logic      i_owed_hit,
    input  logic      i_free_room,
    input  logic      i_end_room,
    input  logic      i_extra_hit,
    // End slot of the item: a return item of an ended flow, or the flush of the slot
    input  logic      i_slot_hit,
    input  tslot_t    i_slot,
    input  tpre_t     i_pre,
    output flow_rec_t o_rec,
    output logic      o_rec_we,
    output tres_t     o_res,
    output logic      o_end_defer,
    output tslot_t    o_end_slot,
    output tslot_t    o_slot,
    output logic      o_slot_keep,
    output tpre_t     o_pre
);

  // Command on a tracked flow
  function automatic tstate_t do_command(input tstate_t st, input titem_t item,
                                         input logic end_room);
    icmd_t cmd;
    flow_id_t id;
    logic host;
    flow_rec_t start_rec;
    cmd = item.disp.desc.cmd;
    host = (cmd.src == CSRC_HOST);
    st.res.ret.free_frame = 1'b0;
    st.res.ret.store_cell = '0;
    if (item.disp.load == LOAD_NEW) begin
      st.rec = init_flow(st.rec, item);
    end
    id = make_flow_id(item.bucket, item.way, st.rec.body.gen);

    if (!st.rec.body.valid) begin
      st.res.ret.end_flow = 1'b1;
      if (host) begin
        st.res.ev[0] = make_event(
            (cmd.op == CMD_QUERY) ? EVT_QUERY : EVT_CMD_DONE,
            cmd.tag,
            STATUS_NO_FLOW,
            END_NONE,
            '0,
            st.rec
        );
        st.res.ev_count = 1;
      end
    end else begin
      start_rec = st.rec;
      st = apply_command(st, item, id, end_room);
      st = end_reassembly(st, start_rec, item, id);

      // A live flow with holes hears of age checks and evictions, and mly_reasm retires the item
      if (!st.res.rseg_valid && st.rec.body.valid &&
          ((cmd.op == CMD_AGE && (st.rec.body.dirs[0].rsum.ooo_active ||
                                  st.rec.body.dirs[1].rsum.ooo_active)) || cmd.op == CMD_EVICT)) begin
        st.res.rseg_valid = 1'b1;
        st.res.rseg = make_rseg((cmd.op == CMD_AGE) ? ROP_AGE : ROP_EVICT, st.rec, item, id, 1'b0);
        st.res.ret_valid = 1'b0;
      end
    end
    return st;
  endfunction

  function automatic tstate_t apply_command(input tstate_t st, input titem_t item,
                                            input flow_id_t id, input logic end_room);
    icmd_t cmd;
    cmd = item.disp.desc.cmd;
    case (cmd.op)
      CMD_QUERY: begin
        st.res.ev[0] = make_event(EVT_QUERY, cmd.tag, STATUS_OK, END_NONE, id, st.rec);
        st.res.ev_count = 1;
      end
      CMD_SET_ACTION, CMD_INSERT: begin
        if (st.rec.body.state != FST_ENDING) begin
          st.rec.body.action = cmd.action;
          st.rec.body.byte_limit = cmd.byte_limit;
        end
        st.res.ev[0] = make_event(EVT_CMD_DONE, cmd.tag, STATUS_OK, END_NONE, id, st.rec);
        st.res.ev_count = 1;
      end
      CMD_DELETE, CMD_FLUSH: begin
        st = end_flow(
            st,
            (st.rec.body.state == FST_ENDING) ? end_reason_e'(st.rec.body.end_reason) : END_HOST,
            cmd.tag,
            id,
            item.queue_full,
            item.ts,
            item.h2_low,
            item
        );
        if (cmd.src == CSRC_HOST) begin
          st.res.ev[st.res.ev_count] =
              make_event(EVT_CMD_DONE, cmd.tag, STATUS_OK, END_NONE, id, st.rec);
          st.res.ev_count = st.res.ev_count + 1'b1;
        end
      end
      CMD_AGE: begin
        if (st.rec.body.state == FST_ENDING) begin
          st = end_flow(
              st,
              end_reason_e'(st.rec.body.end_reason),
              cmd.tag,
              id,
              item.queue_full,
              item.ts,
              item.h2_low,
              item
          );
        end else if ((st.rec.body.state == FST_CLOSED || st.rec.body.state == FST_RESET) &&
                     st.pre.due_closed) begin
          st = end_flow(st, END_FIN, cmd.tag, id, item.queue_full, item.ts, item.h2_low, item);
        end else if (st.pre.due_idle) begin
          st = end_flow(st, END_IDLE, cmd.tag, id, item.queue_full, item.ts, item.h2_low, item);
        end
      end
      CMD_VICTIM, CMD_WERR_END: begin
        // The place already belongs to the flow that replaced this one, so the end is never put off
        st = end_untracked(st, item, end_room);
        st.rec.body.valid = 1'b0;
      end
      default: begin
      end
    endcase
    return st;
  endfunction

  // A victim or a flow whose write-back failed ends from the record in the dispatch
  function automatic tstate_t end_untracked(input tstate_t st, input titem_t item,
                                            input logic end_room);
    kdesc_t desc;
    flow_id_t id;
    rec_flags_t flags;
    event_t ev;
    logic keep;
    desc = item.disp.desc;
    st.rec = item.disp.rec;
    st.anom_told = item.disp.rec.body.anomalies;
    id = make_flow_id(item.bucket, item.way, item.disp.rec.body.gen);
    flags = flow_flags(st.rec);
    flags.flow_end = 1'b1;

    // The record is not kept, so a full queue takes the gaps in its forced room, or they wait in
    // an end slot with the flow-end event until the queue has room
    keep = item.queue_full && !end_room;
    for (int d = 0; d < 2; d++) begin
      if (st.rec.body.dirs[d].rsum.gap_pending && keep) begin
        st.end_slot.gap_valid[d] = 1'b1;
        st.end_slot.gap_from[d] = offset_minus(st.pre.ends[d].upto, st.pre.ends[d].len);
        st.end_slot.gap_upto[d] = st.pre.ends[d].upto;
        st.rec.body.dirs[d].rsum.gap_pending = 1'b0;
      end else if (st.rec.body.dirs[d].rsum.gap_pending) begin
        st = final_gap(st, d, id, item.ts, flags, item.h2_low);
      end
    end
    st = tell_anomalies(st, id);

    ev = make_event(
        EVT_FLOW_END,
        desc.cmd.tag,
        STATUS_OK,
        (desc.cmd.op == CMD_WERR_END) ? END_WRITE_ERR : END_REPLACED,
        id,
        st.rec
    );
    ev.body.anomalies[ANOM_WRITE_ERR] = (desc.cmd.op == CMD_WERR_END);
    st = post_end(
        st,
        ev,
        st.end_slot.gap_valid != '0 ||
                  (item.disp.load == LOAD_RECORD && st.rec.body.valid && has_reasm(
            st.rec
        )),
        item
    );
    st.res.ret.end_flow = 1'b1;
    return st;
  endfunction

  // Descriptor without a flow context
  function automatic tstate_t do_untracked(input tstate_t st, input titem_t item,
                                           input logic end_room);
    kdesc_t desc;
    desc = item.disp.desc;
    st.res.ret.untracked = 1'b1;

    if (desc.kind == KIND_CMD) begin
      st.res.ret.free_frame = 1'b0;
      st.res.ret.store_cell = '0;
      if (desc.cmd.op == CMD_VICTIM || desc.cmd.op == CMD_WERR_END) begin
        st = end_untracked(st, item, end_room);
      end else if (desc.cmd.src == CSRC_HOST) begin
        st.res.ev[0] = make_event(
            (desc.cmd.op == CMD_QUERY) ? EVT_QUERY : EVT_CMD_DONE,
            desc.cmd.tag,
            STATUS_NO_FLOW,
            END_NONE,
            '0,
            item.disp.rec
        );
        st.res.ev_count = 1;
      end
    end else begin
      st = untracked_packet(st, item);
    end
    return st;
  endfunction

  // Record returned for an ended flow. One that finds its queue full becomes part of a gap kept in
  // the end slot, and that gap goes out ahead of the flow's next record or with its flow end.
  function automatic tstate_t slot_output(input tstate_t st, input rret_t rret,
                                          input logic queue_full);
    logic dir;
    odesc_t data;
    rec_flags_t flags;
    dir = rret.odesc.hdr.dir;
    data = rret.odesc;
    data.hdr.flags.pickup = i_slot.flags.pickup;
    flags = i_slot.flags;
    flags.flow_end = 1'b0;
    flags.rst = 1'b0;
    if (queue_full) begin
      st.res.cnt[CNT_QUEUE_SKIP] = 1'b1;
      if (data.hdr.rtype == REC_DATA) begin
        st.res.skip_bytes = skip_size(data.hdr.len);
      end
      if (!i_slot.gap_valid[dir]) begin
        st.slot.gap_from[dir] = data.hdr.offset;
      end
      st.slot.gap_valid[dir] = 1'b1;
      st.slot.gap_upto[dir]  = data.hdr.offset + 64'(data.hdr.len);
    end else begin
      if (i_slot.gap_valid[dir]) begin
        st.res.od[st.res.od_count] = make_gap(
            data.hdr.flow_id,
            dir,
            data.hdr.offset[31:0] - i_slot.gap_from[dir][31:0],
            data.hdr.offset,
            data.hdr.ts,
            flags,
            data.h2_low
        );
        st.res.od_count = st.res.od_count + 1'b1;
        st.slot.gap_valid[dir] = 1'b0;
        st.slot.raised[ANOM_GAP] = 1'b1;
      end
      st.res.od[st.res.od_count] = data;
      st.res.od_count = st.res.od_count + 1'b1;
      if (data.hdr.rtype == REC_GAP) begin
        st.slot.raised[ANOM_GAP] = 1'b1;
      end
    end
    return st;
  endfunction

  // Flush of an end slot whose items have all retired: its kept gaps, then its held events
  function automatic tstate_t do_slot(input tstate_t st, input titem_t item);
    st.res.ret_valid = 1'b0;
    st.slot = i_slot;
    st.slot_keep = 1'b1;
    if (!item.queue_full) begin
      for (int d = 0; d < 2; d++) begin
        if (i_slot.gap_valid[d]) begin
          st.res.od[st.res.od_count] = make_gap(
              i_slot.id,
              d[0],
              i_slot.gap_upto[d][31:0] - i_slot.gap_from[d][31:0],
              i_slot.gap_upto[d],
              i_slot.ts,
              i_slot.flags,
              i_slot.h2_low
          );
          st.res.od_count = st.res.od_count + 1'b1;
          st.slot.raised[ANOM_GAP] = 1'b1;
        end
      end
      st.slot.gap_valid = '0;
      st = finish_slot(st, st.slot);
      st.slot_keep = 1'b0;
    end
    return st;
  endfunction

  // Item from the out-of-order path
  function automatic tstate_t do_return(input tstate_t st, input titem_t item,
                                        input logic notice_hit, input logic owed_hit,
                                        input logic free_room, input logic extra_hit);
    rret_t rret;
    logic dir;
    logic earlier;
    dir_state_t prior;
    flow_id_t id;
    rret = item.rret;
    id = make_flow_id(item.bucket, item.way, st.rec.body.gen);
    dir = rret.dir;
    prior = st.rec.body.dirs[dir];
    earlier = rret.odesc.hdr.flow_id.gen != st.rec.body.gen;
    st.res.ret_valid = 1'b0;
    st.slot = i_slot;
    st.slot_keep = i_slot_hit;
    case (rret.kind)
      RRET_OUTPUT: begin
        if (i_slot_hit) begin
          st = slot_output(st, rret, item.queue_full);
        end else if (earlier) begin
          // A record of the flow that a port reuse ended leaves as it is, or is lost when its queue
          // is full, because no record of that flow is kept
          if (item.queue_full) begin
            st.res.cnt[CNT_QUEUE_SKIP] = 1'b1;
            if (rret.odesc.hdr.rtype == REC_DATA) begin
              st.res.skip_bytes = skip_size(rret.odesc.hdr.len);
            end
          end else begin
            st.res.od[0] = rret.odesc;
            st.res.od_count = 1;
          end
        end else begin
          // mly_reasm does not know the pickup mark, which every record of the flow carries
          rret.odesc.hdr.flags.pickup = st.rec.body.pickup;
          prior.rcv_nxt = prior.isn + 32'd1 + rret.odesc.hdr.offset[31:0];
          st = deliver(st, dir, prior, 32'd1, rret.odesc, item.queue_full);
          if (rret.odesc.hdr.rtype == REC_GAP && !item.queue_full) begin
            st.rec.body.anomalies[ANOM_GAP] = 1'b1;
          end
        end

        // A skipped record that ends its block's use still returns the block, behind the
        // records of that block already queued
        if (item.queue_full && rret.odesc.src == OSRC_SEGMENT && rret.odesc.free_frame &&
            free_room) begin
          st.res.od[st.res.od_count] = free_only(rret.odesc);
          st.res.od_count = st.res.od_count + 1'b1;
        end
      end
      RRET_SUMMARY, RRET_HANDBACK: begin
        // mly_reasm tells which segments it took out of order, because the direction may have
        // caught up before a segment sent here arrived
        st.res.cnt[CNT_OOO_SEGMENTS] = rret.kind == RRET_SUMMARY && rret.ooo_segment;
        st.slot.raised = i_slot.raised | rret.anomalies;
        if (!earlier) begin
          // Flow-level fields apply even to a hand-back that is refused
          st.rec.body.anomalies  = st.rec.body.anomalies | rret.anomalies;
          st.rec.body.rrec_valid = rret.rrec_valid;
          st.rec.body.rrec_block = rret.rrec_block;
          if (rret.kind == RRET_SUMMARY || rret.processed == prior.rsum.sent_count) begin
            st.rec.body.dirs[dir].rcv_nxt = rret.rcv_nxt;
            st.rec.body.dirs[dir].wrap = rret.wrap;
            st.rec.body.dirs[dir].rsum.range_count = rret.rsum.range_count;
            st.rec.body.dirs[dir].rsum.hole_end = rret.rsum.hole_end;
            st.rec.body.dirs[dir].rsum.blocks = rret.rsum.blocks;
            st.rec.body.dirs[dir].rsum.at_quota = rret.rsum.at_quota;
            if (rret.fin) begin
              st.rec.body.dirs[dir].fin = 1'b1;
              st.rec.body.state = st.rec.body.dirs[!dir].fin ? FST_CLOSED : FST_HALF_CLOSED;
            end
            if (rret.kind == RRET_HANDBACK) begin
              st.rec.body.dirs[dir].rsum.ooo_active = 1'b0;
              st.rec.body.dirs[dir].rsum.sent_count = '0;
            end
          end
        end
      end
      default: begin
        st.res.ret_valid = 1'b1;
        st.res.ret.end_flow = !st.rec.body.valid;
        // A notice returns like a pure ACK, but its frame belongs to the record sent ahead of it.
        // A frame owed a free is freed here.
        st.res.ret.free_frame = (rret.odesc.free_frame && !notice_hit) || owed_hit;
        st.res.ret.store_cell = rret.odesc.store_cell;
        // One retire of the cell stands for no dispatch, because a port reuse sent two items
        st.res.ret.untracked = extra_hit;

        // The last retire of an ended flow sends its held events, unless gaps still wait for room
        if (i_slot_hit) begin
          st.slot.left = i_slot.left - 1'b1;
          if (st.slot.left == '0 && i_slot.gap_valid == '0) begin
            st = finish_slot(st, st.slot);
            st.slot_keep = 1'b0;
          end
        end
      end
    endcase

    if (st.rec.body.valid) begin
      st = tell_anomalies(st, id);
    end
    return st;
  endfunction

  always_comb begin
    tstate_t st;
    st = item_start(i_rec, i_item);
    o_rec_we = 1'b1;

    // Sums of the record as read. A new record was seen just now, so it is never due.
    if (BUILD) begin
      st.pre = i_pre;
    end else begin
      if (i_item.disp.load != LOAD_NEW) begin
        st.pre.due_closed = elapsed_over(i_item.now, i_rec.body.last_seen, i_cfg.closed_timeout);
        st.pre.due_idle   = elapsed_over(i_item.now, i_rec.body.last_seen, i_cfg.idle_timeout);
      end
      st.pre.gap_len = i_rec.body.dirs[i_item.rret.dir].isn + 32'd1 +
          i_item.rret.odesc.hdr.offset[31:0] - i_rec.body.dirs[i_item.rret.dir].rsum.gap_start;
      for (int d = 0; d < 2; d++) begin
        st.pre.ends[d] = final_gap_sums(i_item.is_rret || i_item.disp.load != LOAD_UNTRACKED ? i_rec.body.dirs[d] :
            i_item.disp.rec.body.dirs[d]);
      end
    end

    if (i_item.is_slot) begin
      o_rec_we = 1'b0;
      st = do_slot(st, i_item);
    end else if (i_item.is_rret) begin
      st = do_return(st, i_item, i_notice_hit, i_owed_hit, i_free_room, i_extra_hit);
    end else if (i_item.disp.desc.kind == KIND_EXC || i_item.disp.load == LOAD_UNTRACKED) begin
      o_rec_we = 1'b0;
      st = do_untracked(st, i_item, i_end_room);
      st.rec = i_item.disp.rec;
    end else begin
      st = do_command(st, i_item, i_end_room);
    end

    if (BUILD && st.res.rseg_valid) begin
      st.res.rseg = rseg_positions(st.res.rseg, i_rec_new);
    end
    st.res.ret.rec = st.rec;
    o_rec = st.rec;
    o_res = st.res;
    o_end_defer = st.end_defer;
    o_end_slot = st.end_slot;
    o_slot = st.slot;
    o_slot_keep = st.slot_keep;
    o_pre = st.pre;
  end

  /* verilator lint_on UNUSEDSIGNAL */

`ifndef SYNTHESIS
  a_counts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid |-> 32'(o_res.od_count) <= MAX_OD);
  a_return_no_segment :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid && i_item.is_rret |-> !o_res.rseg_valid);
  a_return_retire_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid && i_item.is_rret |-> o_res.ret_valid == (i_item.rret.kind == RRET_RETIRE));
  a_untracked_keeps_cell :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid && !i_item.is_rret && i_item.disp.load == LOAD_UNTRACKED |-> !o_rec_we);
`endif

endmodule
