// Proof harness of the range decision of the out-of-order path
module fv_reasm_range
  import mly_pkg::*;
  import mly_reasm_pkg::*;
#(
    // Highest position of a range or a piece; acknowledgments may also lie past the window
    parameter int unsigned SPAN = WINDOW,
    // rcv_nxt and its stream offset either zero or 128 below their wrap
    parameter bit TWO_BASES = 1'b0
) (

    input logic                                   i_clk,
    input item_kind_e                             i_kind,
    input hrange_t    [MAX_RANGES-1:0]            i_ranges,
    input logic       [   RANGE_W-1:0]            i_count,
    input logic       [MAX_RANGES-1:0][REL_W-1:0] i_start_rel,
    input logic       [MAX_RANGES-1:0][REL_W-1:0] i_stop_rel,
    input logic       [     REL_W-1:0]            i_piece_start,
    input logic       [     REL_W-1:0]            i_piece_stop,
    input logic                                   i_piece_fin,
    input logic                                   i_payload,
    input logic                                   i_differ,
    input logic       [    FLEN_W-1:0]            i_piece_skip,
    input logic       [     REL_W-1:0]            i_ack_rel,
    input logic                                   i_can_insert,
    input logic                                   i_gap_through,
    input logic                                   i_window_drop,
    input logic       [          31:0]            i_rcv_nxt,
    input logic       [  OFFSET_W-1:0]            i_rcv_offset,
    input logic       [ PS_CELL_W-1:0]            i_store_cell,
    input logic       [    FLEN_W-1:0]            i_byte_offset,
    input logic       [      TS_W-1:0]            i_ts,
    input logic       [       REL_W:0]            i_probe
);

  rout_t [OUTS-1:0] outs;
  hrange_t [MAX_RANGES-1:0] ranges;
  logic [RANGE_W-1:0] count;
  logic [REL_W-1:0] advance;
  logic range_drop;
  logic quota_drop;

  mly_reasm_range dut (
      .i_kind       (i_kind),
      .i_ranges     (i_ranges),
      .i_count      (i_count),
      .i_start_rel  (i_start_rel),
      .i_stop_rel   (i_stop_rel),
      .i_piece_start(i_piece_start),
      .i_piece_stop (i_piece_stop),
      .i_piece_fin  (i_piece_fin),
      .i_payload    (i_payload),
      .i_differ     (i_differ),
      .i_piece_skip (i_piece_skip),
      .i_ack_rel    (i_ack_rel),
      .i_can_insert (i_can_insert),
      .i_gap_through(i_gap_through),
      .i_window_drop(i_window_drop),
      .i_rcv_nxt    (i_rcv_nxt),
      .i_rcv_offset (i_rcv_offset),
      .i_store_cell (i_store_cell),
      .i_byte_offset(i_byte_offset),
      .i_ts         (i_ts),
      .o_outs       (outs),
      .o_ranges     (ranges),
      .o_count      (count),
      .o_advance    (advance),
      .o_fin        (),
      .o_insert     (),
      .o_new_bytes  (),
      .o_range_drop (range_drop),
      .o_quota_drop (quota_drop),
      .o_released   (),
      .o_in_path    (),
      .o_trimmed    ()
  );

  // Legal inputs
  logic [REL_W-1:0] top_stop;
  logic top_fin;
  logic [3:0] fins;
  logic ranges_legal;

  always_comb begin
    ranges_legal = 32'(i_count) <= MAX_RANGES;
    top_stop = '0;
    top_fin = 1'b0;
    fins = '0;
    for (int k = 0; k < MAX_RANGES; k++) begin
      ranges_legal = ranges_legal && i_ranges[k].start == i_rcv_nxt + 32'(i_start_rel[k]) &&
          i_ranges[k].stop == i_rcv_nxt + 32'(i_stop_rel[k]);
      if (k < 32'(i_count)) begin
        ranges_legal = ranges_legal && i_start_rel[k] != '0 && i_start_rel[k] < i_stop_rel[k] &&
            32'(i_stop_rel[k]) <= SPAN;
        if (k + 1 < 32'(i_count)) begin
          ranges_legal = ranges_legal && i_stop_rel[k] < i_start_rel[k+1];
        end
        fins = fins + 4'(i_ranges[k].fin);
        top_stop = i_stop_rel[k];
        top_fin = i_ranges[k].fin;
      end
    end
    ranges_legal = ranges_legal && fins <= 4'd1;
  end

  logic data;

  assign data = i_kind == KIND_DATA;

  // Every live flow has a slot with room for both directions, so the block ties the room for a new
  // buffer high and never lets a segment through a hole for lack of room.
  always_comb begin
    assume (32'(i_kind) <= 32'(KIND_COPIED));
    assume (ranges_legal);
    assume (i_piece_start <= i_piece_stop);
    assume (32'(i_piece_stop) <= SPAN);
    assume (32'(i_piece_stop - i_piece_start) <= MAX_FRAME);
    assume (i_payload || i_piece_start == i_piece_stop);
    assume (i_piece_start == '0 || i_piece_skip == '0);
    assume (!i_window_drop || i_piece_start != '0);
    assume (32'(i_ack_rel) <= SPAN || 32'(i_ack_rel) == WINDOW + 1);
    assume (i_kind != KIND_AGE || i_ack_rel <= 1);
    assume (i_can_insert && !i_gap_through);
    if (TWO_BASES) begin
      assume (i_rcv_nxt == '0 || i_rcv_nxt == 32'hffff_ff80);
      assume (i_rcv_offset == '0 || i_rcv_offset == 48'hffff_ffff_ff80);
    end
  end

  // Positions relative to rcv_nxt
  logic [OFFSET_W-1:0] probe;
  logic [OFFSET_W-1:0] moved;
  logic [OUTS-1:0][OFFSET_W-1:0] record_first;
  logic [OUTS-1:0][OFFSET_W-1:0] record_data;
  logic [OUTS-1:0][OFFSET_W-1:0] record_end;
  logic [MAX_RANGES-1:0][31:0] new_start;
  logic [MAX_RANGES-1:0][31:0] new_stop;

  assign probe = OFFSET_W'(i_probe);
  assign moved = OFFSET_W'(advance);

  always_comb begin
    for (int k = 0; k < OUTS; k++) begin
      record_data[k]  = outs[k].offset - i_rcv_offset;
      record_first[k] = record_data[k] - OFFSET_W'(outs[k].gap);
      record_end[k]   = record_data[k] + OFFSET_W'(outs[k].len) + OFFSET_W'(outs[k].fin);
    end
    for (int k = 0; k < MAX_RANGES; k++) begin
      new_start[k] = ranges[k].start - i_rcv_nxt - 32'(advance);
      new_stop[k]  = ranges[k].stop - i_rcv_nxt - 32'(advance);
    end
  end

  // Records in order: each starts where the last ended, from rcv_nxt up to the advance
  logic chain_joined;
  logic [OFFSET_W-1:0] chain_end;
  logic any_record;
  logic records_shaped;

  always_comb begin
    chain_joined = 1'b1;
    chain_end = '0;
    any_record = 1'b0;
    records_shaped = 1'b1;
    for (int k = 0; k < OUTS; k++) begin
      if (outs[k].valid) begin
        chain_joined = chain_joined && record_first[k] == chain_end;
        chain_end = record_end[k];
        any_record = 1'b1;
        records_shaped = records_shaped && (outs[k].gap != '0 || outs[k].len != '0 || outs[k].fin) &&
            (!outs[k].gap_only || (outs[k].len == '0 && !outs[k].fin && outs[k].gap != '0));
      end
    end
  end

  // What the probed position is before and after the decision
  logic old_data;
  logic old_fin;
  logic piece_data;
  logic piece_fin;
  logic kept;
  logic new_data;
  logic new_fin;
  logic [4:0] covers;
  logic in_gap;
  logic in_data;
  logic in_fin;
  logic from_blocks;
  logic from_frame;

  assign kept = data && !range_drop && !quota_drop && !i_window_drop;

  always_comb begin
    old_data = 1'b0;
    old_fin  = 1'b0;
    for (int k = 0; k < MAX_RANGES; k++) begin
      if (k < 32'(i_count)) begin
        old_data = old_data || (probe >= OFFSET_W'(i_start_rel[k]) &&
            probe < OFFSET_W'(i_stop_rel[k]));
        old_fin = old_fin || (i_ranges[k].fin && probe == OFFSET_W'(i_stop_rel[k]));
      end
    end
    piece_data = data && probe >= OFFSET_W'(i_piece_start) && probe < OFFSET_W'(i_piece_stop);
    piece_fin = data && i_piece_fin && probe == OFFSET_W'(i_piece_stop);

    new_data = 1'b0;
    new_fin = 1'b0;
    for (int k = 0; k < MAX_RANGES; k++) begin
      if (k < 32'(count) && probe >= moved) begin
        new_data = new_data || (probe - moved >= OFFSET_W'(new_start[k]) &&
            probe - moved < OFFSET_W'(new_stop[k]));
        new_fin = new_fin || (ranges[k].fin && probe - moved == OFFSET_W'(new_stop[k]));
      end
    end

    covers = '0;
    in_gap = 1'b0;
    in_data = 1'b0;
    in_fin = 1'b0;
    from_blocks = 1'b0;
    from_frame = 1'b0;
    for (int k = 0; k < OUTS; k++) begin
      if (outs[k].valid) begin
        covers = covers + 5'(probe >= record_first[k] && probe < record_end[k]);
        in_gap = in_gap || (probe >= record_first[k] && probe < record_data[k]);
        if (probe >= record_data[k] && probe < record_data[k] + OFFSET_W'(outs[k].len)) begin
          in_data = 1'b1;
          from_blocks = from_blocks || outs[k].segment;
          from_frame = from_frame || !outs[k].segment;
        end
        in_fin = in_fin || (outs[k].fin && probe == record_data[k] + OFFSET_W'(outs[k].len));
      end
    end
  end

  // New ranges sorted, disjoint, apart and above the new rcv_nxt, with one FIN at most. A data
  // piece whose FIN lies just below a range takes the FIN and leaves that range at the new rcv_nxt,
  // while an acknowledgment releases such a range too. The rules do not settle which is right, so
  // the first case is let through.
  logic fin_taken;
  logic [3:0] new_fins;
  logic ranges_kept_legal;

  always_comb begin
    fin_taken = 1'b0;
    for (int k = 0; k < OUTS; k++) fin_taken = fin_taken || (outs[k].valid && outs[k].fin);
    ranges_kept_legal = 32'(count) <= MAX_RANGES;
    new_fins = '0;
    for (int k = 0; k < MAX_RANGES; k++) begin
      if (k < 32'(count)) begin
        new_fins = new_fins + 4'(ranges[k].fin);
        ranges_kept_legal = ranges_kept_legal && (new_start[k] != '0 || (k == 0 && fin_taken)) &&
            new_start[k] < new_stop[k] && new_stop[k] <= WINDOW;
        if (k + 1 < 32'(count)) begin
          ranges_kept_legal = ranges_kept_legal && new_stop[k] < new_start[k+1];
        end
      end
    end
    ranges_kept_legal = ranges_kept_legal && new_fins <= 4'd1;
  end

  // Advance by the rules of the holes. An acknowledgment gives up every hole whose end it
  // reaches and releases the range behind, and inside the lowest hole left only the bytes below
  // it. An age check gives up the lowest hole, an abandon every hole. A data piece at rcv_nxt
  // takes every range it reaches, a FIN counting one more. A range that starts just after a
  // released FIN is contiguous and leaves too.
  logic [REL_W:0] ack_advance;
  logic [REL_W:0] reach;
  logic [REL_W:0] lowest_end;
  logic [REL_W:0] top_end;
  logic ack_below;

  always_comb begin
    ack_advance = '0;
    ack_below   = 1'b0;
    for (int k = 0; k < MAX_RANGES; k++) begin
      if (k < 32'(i_count)) begin
        if (i_start_rel[k] <= i_ack_rel || (REL_W + 1)'(i_start_rel[k]) == ack_advance) begin
          ack_advance = (REL_W + 1)'(i_stop_rel[k]) + (REL_W + 1)'(i_ranges[k].fin);
        end else begin
          ack_below = 1'b1;
        end
      end
    end
    if (ack_below && (REL_W + 1)'(i_ack_rel) > ack_advance) ack_advance = (REL_W + 1)'(i_ack_rel);

    reach = (REL_W + 1)'(i_piece_stop);
    for (int k = 0; k < MAX_RANGES; k++) begin
      if (k < 32'(i_count) && (REL_W + 1)'(i_start_rel[k]) <= reach &&
          (REL_W + 1)'(i_stop_rel[k]) > reach) begin
        reach = (REL_W + 1)'(i_stop_rel[k]);
      end
    end

    lowest_end = (REL_W + 1)'(i_stop_rel[0]) + (REL_W + 1)'(i_ranges[0].fin);
    for (int k = 1; k < MAX_RANGES; k++) begin
      if (k < 32'(i_count) && (REL_W + 1)'(i_start_rel[k]) == lowest_end) begin
        lowest_end = (REL_W + 1)'(i_stop_rel[k]) + (REL_W + 1)'(i_ranges[k].fin);
      end
    end
    top_end = (REL_W + 1)'(top_stop) + (REL_W + 1)'(top_fin);
  end

  logic quiet;

  assign quiet = i_kind == KIND_RETIRE_ONLY || i_kind == KIND_COPIED;

  // Proof form
  always_comb begin
    a_records_joined : assert (!any_record || chain_joined);
    a_records_reach : assert (!any_record || chain_end == moved);
    a_records_none : assert (any_record || advance == '0);
    a_records_shaped : assert (records_shaped);

    a_cover_once : assert (probe >= moved || covers == 5'd1);
    a_cover_above : assert (probe < moved || covers == '0);
    a_buffered_kept : assert (!old_data || (probe < moved ? in_data && from_blocks : new_data));
    a_piece_kept : assert (!(piece_data && kept) || (probe < moved ? in_data : new_data));
    a_nothing_new : assert (probe < moved || !new_data || old_data || (piece_data && kept));
    a_no_fin_made : assert (probe < moved || !new_fin || old_fin || (piece_fin && kept));
    a_data_known : assert (!in_data || old_data || (piece_data && kept));
    a_fin_known : assert (!in_fin || old_fin || (piece_fin && kept));
    a_gap_hole : assert (!in_gap || (!old_data && !(piece_data && kept)));
    a_source : assert (!from_blocks || old_data);
    a_source_frame : assert (!from_frame || (piece_data && !old_data));

    a_ranges_legal : assert (ranges_kept_legal);

    a_ack_advance : assert (i_kind != KIND_ACK || (REL_W + 1)'(advance) == ack_advance);
    a_age_advance :
    assert (i_kind != KIND_AGE || (REL_W + 1)'(advance) == ((i_ack_rel != '0 && i_count != '0) ?
        lowest_end : '0));
    a_abandon_advance :
    assert (i_kind != KIND_ABANDON || ((REL_W + 1)'(advance) == top_end && count == '0));
    a_filler_advance :
    assert (!(data && i_piece_start == '0 && i_piece_stop != '0) ||
        (REL_W + 1)'(advance) == reach || (REL_W + 1)'(advance) == reach + 1'b1);
    a_above_still : assert (!(data && i_piece_start != '0) || advance == '0);
    a_quiet : assert (!quiet || (advance == '0 && !any_record && count == i_count));
  end

`ifndef SYNTHESIS
  // Simulation form
  a_sva_records_joined :
  assert property (@(posedge i_clk) any_record |-> chain_joined && chain_end == moved);
  a_sva_records_none :
  assert property (@(posedge i_clk) !any_record |-> advance == '0);
  a_sva_records_shaped :
  assert property (@(posedge i_clk) records_shaped);
  a_sva_cover_once :
  assert property (@(posedge i_clk) probe < moved |-> covers == 5'd1);
  a_sva_cover_above :
  assert property (@(posedge i_clk) probe >= moved |-> covers == '0);
  a_sva_buffered_delivered :
  assert property (@(posedge i_clk) old_data && probe < moved |-> in_data && from_blocks);
  a_sva_buffered_kept :
  assert property (@(posedge i_clk) old_data && probe >= moved |-> new_data);
  a_sva_piece_kept :
  assert property (@(posedge i_clk) piece_data && kept |-> (probe < moved ? in_data : new_data));
  a_sva_nothing_new :
  assert property (@(posedge i_clk) new_data |-> old_data || (piece_data && kept));
  a_sva_no_fin_made :
  assert property (@(posedge i_clk) new_fin |-> old_fin || (piece_fin && kept));
  a_sva_data_known :
  assert property (@(posedge i_clk) in_data |-> old_data || (piece_data && kept));
  a_sva_fin_known :
  assert property (@(posedge i_clk) in_fin |-> old_fin || (piece_fin && kept));
  a_sva_gap_hole :
  assert property (@(posedge i_clk) in_gap |-> !old_data && !(piece_data && kept));
  a_sva_source :
  assert property (@(posedge i_clk) from_blocks |-> old_data);
  a_sva_source_frame :
  assert property (@(posedge i_clk) from_frame |-> piece_data && !old_data);
  a_sva_ranges_legal :
  assert property (@(posedge i_clk) ranges_kept_legal);
  a_sva_ack_advance :
  assert property (@(posedge i_clk) i_kind == KIND_ACK |-> (REL_W + 1)'(advance) == ack_advance);
  a_sva_age_advance :
  assert property (@(posedge i_clk) i_kind == KIND_AGE |-> (REL_W + 1)'(advance) ==
      ((i_ack_rel != '0 && i_count != '0) ? lowest_end : '0));
  a_sva_abandon_advance :
  assert property (@(posedge i_clk) i_kind == KIND_ABANDON |->
      (REL_W + 1)'(advance) == top_end && count == '0);
  a_sva_filler_advance :
  assert property (@(posedge i_clk) data && i_piece_start == '0 && i_piece_stop != '0 |->
      (REL_W + 1)'(advance) == reach || (REL_W + 1)'(advance) == reach + 1'b1);
  a_sva_above_still :
  assert property (@(posedge i_clk) data && i_piece_start != '0 |-> advance == '0);
  a_sva_quiet :
  assert property (@(posedge i_clk) quiet |-> advance == '0 && !any_record && count == i_count);
`endif

endmodule
