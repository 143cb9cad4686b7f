// Stage 4 of the out-of-order pipeline. It builds the result for the owning engine from the range
// decision and the slot rows, the new slot state, and the jobs for the copy, compare and record
// units. Slices whose last buffered byte leaves are counted here, so the flow's block count in the
// summary already leaves them out.
module mly_reasm_result
  import mly_pkg::*;
  import mly_reasm_pkg::*;
(
    input  logic                                      i_clk,
    input  logic                                      i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the flow quota is read
    input  cfg_t                                      i_cfg,
    input  ritem_t                                    i_item,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                      i_valid,
    input  logic      [STATE_ADDR_W-1:0]              i_addr,
    // Range decision
    input  logic                                      i_untracked,
    input  logic                                      i_load,
    input  logic                                      i_fill,
    input  logic                                      i_known,
    input  logic      [            31:0]              i_rcv,
    input  logic      [    OFFSET_W-1:0]              i_off,
    input  logic      [             5:0]              i_processed,
    input  logic                                      i_buffered,
    input  logic      [     RANGE_W-1:0]              i_old_count,
    input  logic      [  MAX_RANGES-1:0][  REL_W-1:0] i_start_rel,
    input  logic      [  MAX_RANGES-1:0][  REL_W-1:0] i_stop_rel,
    input  logic      [       REL_W-1:0]              i_piece_start,
    input  logic      [       REL_W-1:0]              i_piece_stop,
    input  logic      [      FLEN_W-1:0]              i_piece_skip,
    input  rout_t     [        OUTS-1:0]              i_outs,
    input  hrange_t   [  MAX_RANGES-1:0]              i_ranges,
    input  logic      [     RANGE_W-1:0]              i_count,
    input  logic      [       REL_W-1:0]              i_advance,
    input  logic                                      i_fin,
    input  logic                                      i_commit,
    input  logic                                      i_job,
    input  logic                                      i_refused,
    input  logic                                      i_new_bytes,
    input  logic                                      i_frame_used,
    input  logic      [      SLICES-1:0]              i_need,
    input  logic      [     COUNT_W-1:0]              i_need_count,
    input  logic      [     COUNT_W-1:0]              i_other_blocks,
    input  logic                                      i_other_used,
    input  logic                                      i_quota_drop,
    input  logic      [  MAX_RANGES-1:0]              i_released,
    input  logic                                      i_in_path,
    input  logic                                      i_cmp,
    // Slot rows
    input  logic      [      SLICES-1:0]              i_index_valid,
    input  logic      [     COUNT_W-1:0]              i_blocks,
    input  logic                                      i_src_ipv6,
    input  logic      [           127:0]              i_src_addr,
    input  logic      [     BLOCK_W-1:0]              i_record_block,
    input  logic                                      i_record_ipv6,
    input  logic      [           127:0]              i_record_addr,
    input  logic      [     BLOCK_W-1:0]              i_index_block,
    input  logic      [      SLICES-1:0][BLOCK_W-1:0] i_index,
    input  logic      [      SLICES-1:0][BLOCK_W-1:0] i_index_next,
    input  logic      [      SLICES-1:0]              i_bad,
    input  logic      [     RTIME_W-1:0]              i_hole_since,
    // Allocations of the second pass
    input  logic      [      SLICES-1:0]              i_alloc_granted,
    input  logic                                      i_alloc_record_got,
    input  logic      [     BLOCK_W-1:0]              i_alloc_record_block,
    input  logic                                      i_alloc_index_got,
    input  logic      [     BLOCK_W-1:0]              i_alloc_index_block,
    input  logic                                      i_conflict,
    // Result and slot state
    output rres_t                                     o_result,
    output logic                                      o_result_empty,
    output logic                                      o_state_we,
    output rstate_t                                   o_state_wdata,
    output logic      [      SLICES-1:0]              o_done_slots,
    output logic                                      o_buffer_freed,
    output logic      [     COUNT_W-1:0]              o_own_blocks_next,
    output logic      [            31:0]              o_window_base,
    // Jobs
    output logic                                      o_copy_push,
    output copy_job_t                                 o_copy_job,
    output logic                                      o_meta_push,
    output meta_job_t                                 o_meta_job
);

  logic [NUM_ENGINES-1:0] fresh_seen_r;
  logic [COUNT_W-1:0] done_count;
  logic emptied;
  logic [HELD_BLOCKS_W-1:0] flow_blocks;
  logic [SLOT_BITS-1:0] first_slice;
  logic [OFFSET_W-1:0] off_new;
  rres_t result;

  // Slices whose last buffered byte leaves
  always_comb begin
    logic [SLICES-1:0] released_slots;
    logic [SLICES-1:0] kept_slots;
    released_slots = '0;
    kept_slots = '0;
    for (int i = 0; i < MAX_RANGES; i++) begin
      if (i_released[i]) begin
        released_slots = released_slots |
            slot_mask(i_off[15:0] + 16'(i_start_rel[i]), 16'(i_stop_rel[i] - i_start_rel[i]));
      end
      if (RANGE_W'(i) < i_count) begin
        kept_slots = kept_slots | slot_mask(i_off[15:0] + 16'(i_ranges[i].start - i_rcv),
                                            16'(i_ranges[i].stop - i_ranges[i].start));
      end
    end
    o_done_slots = released_slots & ~kept_slots & i_index_valid;
    done_count   = '0;
    for (int s = 0; s < SLICES; s++) begin
      done_count = done_count + COUNT_W'(o_done_slots[s]);
    end
  end

  // Result for the engine
  always_comb begin
    logic changed;
    off_new = i_off + OFFSET_W'(i_advance);
    changed = i_advance != '0 || i_commit;
    // A direction stops buffering when its ranges are gone
    emptied = i_buffered && i_old_count != '0 && i_count == '0;
    o_buffer_freed = emptied || (i_refused && i_old_count == '0 && i_buffered);
    o_own_blocks_next = (i_buffered ? i_blocks : '0) + (i_commit ? i_need_count : '0) - done_count;
    flow_blocks = HELD_BLOCKS_W'(o_own_blocks_next) + HELD_BLOCKS_W'(i_other_blocks) +
        HELD_BLOCKS_W'(i_count != '0) + HELD_BLOCKS_W'(i_other_used);
    if (flow_blocks != '0) begin
      flow_blocks = flow_blocks + 1'b1;
    end

    result = '0;
    result.ecell = i_item.ecell;
    result.dir = i_item.cdir;
    result.rdir = i_item.cdir;
    result.flow_id = i_item.flow_id;
    result.h2_low = i_item.h2_low;
    result.udp = i_item.udp;
    result.ts = i_item.ts;
    result.outs = i_outs;
    // An end item abandons direction 0 first, so its first part sends the flow's last record only
    // when direction 1 holds nothing
    result.end_last = i_item.end_item && (i_item.cdir || !i_other_used);
    result.end_rst = i_item.end_rst;
    result.status_valid = i_known && !i_job && (i_item.counted || changed);
    result.handback_valid = result.status_valid && i_count == '0 && !i_untracked &&
        (fresh_seen_r[i_item.engine] || i_item.fresh);
    result.rcv_nxt = i_rcv + 32'(i_advance);
    result.wrap = off_new[OFFSET_W-1:32];
    result.processed = i_processed;
    result.ooo_segment = result.status_valid && i_item.counted && (i_in_path || i_item.ack_path);
    result.range_count = i_count;
    result.hole_end = i_ranges[0].start[HOLE_END_W-1:0];
    result.fin = i_fin;
    for (int k = 0; k < OUTS; k++) begin
      result.anomalies[ANOM_GAP] = result.anomalies[ANOM_GAP] ||
          (i_outs[k].valid && i_outs[k].gap != '0);
    end
    result.anomalies[ANOM_QUOTA] = i_quota_drop;
    result.anomalies[ANOM_CONFLICT] = i_conflict;
    result.index = i_index;
    result.bad = i_bad;
    result.src_ipv6 = i_src_ipv6;
    result.src_addr = i_src_addr;
    result.blocks = 12'(flow_blocks);
    result.at_quota = i_cfg.quota_flow != '0 && flow_blocks >= i_cfg.quota_flow;
    // The flow keeps its record while either direction buffers
    result.rrec_valid = (i_buffered && !o_buffer_freed) || i_other_used;
    if (i_item.pass2 && i_commit && i_alloc_record_got) begin
      result.rrec_block = i_alloc_record_block;
    end else begin
      result.rrec_block = i_record_block;
    end
    if (!result.rrec_valid) begin
      result.rrec_block = '0;
    end
    // A load that leaves no direction has freed the record, so the flow record must stop naming it
    // even when this item would send no summary. The acknowledgment part of a data segment leaves
    // that to its data part, because its summary would carry the position the engine sent with it,
    // and the engine may have moved that direction on in order since.
    if (i_fill && !i_job && !result.rrec_valid &&
        !(i_item.kind == KIND_ACK && !i_item.counted)) begin
      result.status_valid = 1'b1;
    end
    // A segment copied into blocks retires once its copies are answered
    if (i_item.kind == KIND_COPIED) begin
      result.retire = 1'b1;
      result.free_frame = 1'b1;
    end else begin
      result.retire = i_item.retire && !i_job && !i_cmp && !i_load &&
          !(i_commit && (i_new_bytes || i_item.last_wins));
      result.free_frame = i_item.counted && !i_frame_used && !i_cmp && !i_load;
    end
    result.store_cell = i_item.store_cell;
    o_result_empty = !result.status_valid && !result.retire;
    for (int k = 0; k < OUTS; k++) begin
      o_result_empty = o_result_empty && !i_outs[k].valid;
    end

    o_state_we = i_valid && i_known && !i_job;
    o_state_wdata = '{
        flow_id: result.flow_id,
        rcv_nxt: result.rcv_nxt,
        offset: off_new,
        processed: i_processed,
        untracked: i_untracked
    };
  end

  assign o_result = result;

  // Hand-backs wait until the engine has marked a fresh segment. An engine that never marks them
  // keeps its directions on this path, which is slower but exact, because a hand-back whose count
  // matched by chance would let in-order data overtake items still queued here.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fresh_seen_r <= '0;
    end else if (i_valid && i_item.fresh) begin
      fresh_seen_r[i_item.engine] <= 1'b1;
    end
  end

  // Copies of the new bytes of every merged segment
  assign o_copy_push = i_valid && i_commit && (i_new_bytes || i_item.last_wins);

  assign first_slice = SLOT_BITS'((i_off[15:0] + 16'(i_piece_start)) >> 8);

  always_comb begin
    o_copy_job = '0;
    o_copy_job.base = i_off[15:0];
    o_copy_job.start = i_piece_start;
    o_copy_job.stop = i_piece_stop;
    // A copy skips the buffered bytes unless it writes over them under last-wins. Parked for the
    // compare, the same job names the ranges the segment overlaps.
    for (int i = 0; i < MAX_RANGES; i++) begin
      o_copy_job.valid[i] = RANGE_W'(i) < i_old_count && !(i_commit && i_item.last_wins);
    end
    o_copy_job.start_rel = i_start_rel;
    o_copy_job.stop_rel = i_stop_rel;
    o_copy_job.store_cell = i_item.store_cell;
    o_copy_job.byte_base = i_item.pl_offset + i_piece_skip;
    o_copy_job.engine = i_item.engine;
    o_copy_job.ecell = i_item.ecell;
    o_copy_job.cdir = i_item.cdir;
    o_copy_job.flow_id = i_item.flow_id;
    o_copy_job.first_slice = first_slice;
    o_copy_job.blocks = job_blocks(i_index_next, first_slice);
  end

  // Segment-memory upkeep: a new record is written whole, a direction that starts or stops
  // buffering beside an existing record writes its fields, granted data blocks enter the index
  // block, and the index block and the record are freed once nothing needs them
  assign o_window_base = result.rcv_nxt - 32'(i_off[7:0] + 8'(i_advance));

  always_comb begin
    logic committed;
    committed = i_item.pass2 && i_commit;
    o_meta_job = '0;
    o_meta_job.slot = i_addr[STATE_ADDR_W-1:1];
    o_meta_job.dir = i_addr[0];
    o_meta_job.key = i_item.key;
    o_meta_job.flow_id = result.flow_id;
    o_meta_job.processed = i_processed;
    o_meta_job.window_base = o_window_base;
    o_meta_job.index_block = committed && i_alloc_index_got ? i_alloc_index_block : i_index_block;
    o_meta_job.ranges = i_ranges;
    o_meta_job.count = i_count;
    o_meta_job.hole_since = i_hole_since;
    o_meta_job.src_ipv6 = i_src_ipv6;
    o_meta_job.src_addr = i_src_addr;
    o_meta_job.record_src_ipv6 = i_record_ipv6;
    o_meta_job.record_src_addr = i_record_addr;
    o_meta_job.first_slice = first_slice;
    o_meta_job.blocks = job_blocks(i_index_next, first_slice);
    o_meta_job.record_block = i_record_block;
    if (committed) begin
      o_meta_job.write_record = i_alloc_record_got;
      o_meta_job.write_dir = i_alloc_index_got && !i_alloc_record_got;
      o_meta_job.entries = i_alloc_granted;
      if (i_alloc_record_got) begin
        o_meta_job.record_block = i_alloc_record_block;
      end
    end else if (emptied) begin
      o_meta_job.free_index  = 1'b1;
      o_meta_job.free_record = !i_other_used;
      o_meta_job.write_dir   = i_other_used;
      o_meta_job.dir_clear   = 1'b1;
    end
    o_meta_push = i_valid && (committed || emptied);
  end

`ifndef SYNTHESIS
  // Assertions
  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid |-> i_count <= RANGE_W'(MAX_RANGES))
  else $error("mly_reasm: more than eight ranges");
  a_second_pass_same :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid && i_item.pass2 && i_commit |-> i_need == i_alloc_granted)
  else $error("mly_reasm: second pass needs other blocks than were granted");
  // The flow record keeps only the low bits of hole_end and rebuilds it from rcv_nxt
  a_hole_end_near :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid && result.status_valid && i_count != '0 |->
      i_ranges[0].start - result.rcv_nxt < WINDOW + SLICE_BYTES)
  else $error("mly_reasm: lowest range starts outside the window above rcv_nxt");

  // The records of one result cover the stream from the item's rcv_nxt once: every gap ends where
  // its record starts, each record starts where the one before ended, and the last one ends at
  // the new rcv_nxt, a taken FIN counting as one offset
  logic [OFFSET_W-1:0] cover_end;
  logic cover_any;
  logic cover_joined;

  always_comb begin
    cover_end = i_off;
    cover_any = 1'b0;
    cover_joined = 1'b1;
    for (int k = 0; k < OUTS; k++) begin
      if (i_outs[k].valid) begin
        cover_joined = cover_joined && i_outs[k].offset - OFFSET_W'(i_outs[k].gap) == cover_end;
        cover_end = i_outs[k].offset + OFFSET_W'(i_outs[k].len) + OFFSET_W'(i_outs[k].fin);
        cover_any = 1'b1;
      end
    end
  end

  a_records_joined :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid && i_known && cover_any |-> cover_joined)
  else $error("mly_reasm: records of one item leave a hole or overlap");
  a_records_reach :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid && i_known && cover_any |-> cover_end == i_off + OFFSET_W'(i_advance))
  else $error("mly_reasm: records of one item do not end at the new rcv_nxt");
`endif

endmodule
