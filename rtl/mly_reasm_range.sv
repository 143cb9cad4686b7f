// Range decision of the out-of-order path. Positions arrive rebased to rcv_nxt. A data item whose
// bytes start at rcv_nxt is delivered at once together with every range it reaches: the frame fills
// the holes and the buffered bytes come from their blocks. A data item above rcv_nxt is merged with
// the ranges it overlaps or touches. An acknowledgment abandons every hole that starts before it,
// and an abandon item abandons them all. A range that took in a conflicting overlap stays marked,
// and every record released from it carries the mark.
module mly_reasm_range
  import mly_pkg::*;
  import mly_reasm_pkg::*;
(
    input  item_kind_e                             i_kind,
    input  hrange_t    [MAX_RANGES-1:0]            i_ranges,
    input  logic       [   RANGE_W-1:0]            i_count,
    input  logic       [MAX_RANGES-1:0][REL_W-1:0] i_start_rel,
    input  logic       [MAX_RANGES-1:0][REL_W-1:0] i_stop_rel,
    input  logic       [     REL_W-1:0]            i_piece_start,
    input  logic       [     REL_W-1:0]            i_piece_stop,
    input  logic                                   i_piece_fin,
    input  logic                                   i_payload,
    input  logic                                   i_differ,
    input  logic       [    FLEN_W-1:0]            i_piece_skip,
    input  logic       [     REL_W-1:0]            i_ack_rel,
    input  logic                                   i_can_insert,
    input  logic                                   i_gap_through,
    input  logic                                   i_window_drop,
    input  logic       [          31:0]            i_rcv_nxt,
    input  logic       [  OFFSET_W-1:0]            i_rcv_offset,
    input  logic       [ PS_CELL_W-1:0]            i_store_cell,
    input  logic       [    FLEN_W-1:0]            i_byte_offset,
    input  logic       [      TS_W-1:0]            i_ts,
    output rout_t      [      OUTS-1:0]            o_outs,
    output hrange_t    [MAX_RANGES-1:0]            o_ranges,
    output logic       [   RANGE_W-1:0]            o_count,
    output logic       [     REL_W-1:0]            o_advance,
    output logic                                   o_fin,
    output logic                                   o_insert,
    output logic                                   o_new_bytes,
    output logic                                   o_range_drop,
    output logic                                   o_quota_drop,
    output logic       [MAX_RANGES-1:0]            o_released,
    output logic                                   o_in_path,
    output logic                                   o_trimmed
);

  logic [MAX_RANGES-1:0] valid;
  logic [MAX_RANGES-1:0] touch;
  logic [MAX_RANGES-1:0] below;
  logic [MAX_RANGES-1:0] covering;
  logic [RANGE_W-1:0] touch_count;
  logic [RANGE_W-1:0] below_count;
  logic piece;
  logic lead;
  logic above;
  logic [REL_W-1:0] merged_lo;
  logic [REL_W-1:0] merged_hi;
  logic last_fin;
  logic [REL_W-1:0] last_stop;
  logic merged_fin;
  logic merged_conflict;
  logic [MAX_RANGES-1:0] fin_taken;
  logic [MAX_RANGES-1:0][REL_W-1:0] end_rel;
  logic [MAX_RANGES-1:0] adjacent;
  logic [MAX_RANGES-1:0] abandon;
  logic [MAX_RANGES-1:0] releasing;
  logic [RANGE_W-1:0] released_count;
  logic partial;
  logic [RANGE_W-1:0] partial_at;
  logic [REL_W-1:0] partial_from;
  logic [MAX_RANGES-1:0] free_last;

  for (genvar i = 0; i < MAX_RANGES; i++) begin : g_valid
    assign valid[i] = RANGE_W'(i) < i_count;
    assign touch[i] = valid[i] && i_start_rel[i] <= i_piece_stop && i_stop_rel[i] >= i_piece_start;
    assign below[i] = valid[i] && i_stop_rel[i] < i_piece_start;
    assign covering[i] = valid[i] && i_start_rel[i] <= i_piece_start &&
        i_stop_rel[i] >= i_piece_stop;
  end

  always_comb begin
    touch_count = '0;
    below_count = '0;
    for (int i = 0; i < MAX_RANGES; i++) begin
      touch_count = touch_count + RANGE_W'(touch[i]);
      below_count = below_count + RANGE_W'(below[i]);
    end
  end

  // The piece and the union of the ranges it reaches. Ranges are never adjacent, so the ones it
  // reaches are consecutive.
  assign piece = i_piece_start < i_piece_stop;
  assign lead = i_kind == KIND_DATA && ((piece && (i_piece_start == '0 || i_gap_through)) ||
                                        (i_piece_fin && i_piece_start == '0 && i_piece_stop == '0));
  assign above = i_kind == KIND_DATA && piece && !lead;

  always_comb begin
    merged_lo = i_piece_start;
    merged_hi = i_piece_stop;
    last_fin  = 1'b0;
    last_stop = '0;
    for (int i = MAX_RANGES - 1; i >= 0; i--) begin
      if (touch[i] && i_start_rel[i] < merged_lo) begin
        merged_lo = i_start_rel[i];
      end
    end
    for (int i = 0; i < MAX_RANGES; i++) begin
      if (touch[i]) begin
        last_fin  = i_ranges[i].fin;
        last_stop = i_stop_rel[i];
        if (i_stop_rel[i] > merged_hi) begin
          merged_hi = i_stop_rel[i];
        end
      end
    end
  end

  // A FIN stays only at the top of the union. Bytes that arrived at the sequence number of a FIN
  // win over it, so no range is ever left behind rcv_nxt.
  assign merged_fin = (i_piece_fin && i_piece_stop == merged_hi) ||
      (touch_count != '0 && last_fin && last_stop == merged_hi);

  // The union is marked when the piece differed from bytes it overlaps or when a range it reaches
  // was marked before
  always_comb begin
    merged_conflict = i_differ;
    for (int i = 0; i < MAX_RANGES; i++) begin
      merged_conflict = merged_conflict || (touch[i] && i_ranges[i].conflict);
    end
  end

  assign o_new_bytes = above && covering == '0;
  assign o_insert = above && !i_window_drop && i_can_insert &&
      !(touch_count == '0 && i_count == RANGE_W'(MAX_RANGES));
  assign o_range_drop = above && !i_window_drop && i_can_insert && touch_count == '0 &&
      i_count == RANGE_W'(MAX_RANGES);
  assign o_quota_drop = above && (i_window_drop || !i_can_insert);

  // Releases of an acknowledgment or abandon: ranges behind abandoned holes and those that follow
  // them without a hole
  for (genvar i = 0; i < MAX_RANGES; i++) begin : g_fin
    if (i == MAX_RANGES - 1) begin : g_last
      assign fin_taken[i] = i_ranges[i].fin;
    end else begin : g_inner
      assign fin_taken[i] = i_ranges[i].fin && !(valid[i+1] && i_start_rel[i+1] == i_stop_rel[i]);
    end
    assign end_rel[i] = i_stop_rel[i] + REL_W'(fin_taken[i]);
  end

  for (genvar i = 0; i < MAX_RANGES; i++) begin : g_adjacent
    if (i == 0) begin : g_first
      assign adjacent[i] = 1'b0;
      assign abandon[i] = valid[i] && (i_kind == KIND_ABANDON ||
                                       (i_kind == KIND_AGE && i_ack_rel > '0) ||
                                       (i_kind == KIND_ACK && i_ack_rel > '0 &&
                                        i_ack_rel >= i_start_rel[i]));
    end else begin : g_next
      assign adjacent[i] = valid[i] && i_start_rel[i] == end_rel[i-1];
      assign abandon[i] = valid[i] && (i_kind == KIND_ABANDON ||
                                       (i_kind == KIND_AGE && i_ack_rel > i_stop_rel[i-1]) ||
                                       (i_kind == KIND_ACK && i_ack_rel >= i_start_rel[i]));
    end
  end

  always_comb begin
    logic chain;
    chain = 1'b0;
    for (int i = 0; i < MAX_RANGES; i++) begin
      if (lead) begin
        releasing[i] = touch[i];
      end else begin
        chain = (i == 0) ? abandon[0] : (chain && (adjacent[i] || abandon[i]));
        releasing[i] = chain && i_kind != KIND_DATA;
      end
    end
  end

  always_comb begin
    released_count = '0;
    for (int i = 0; i < MAX_RANGES; i++) begin
      released_count = released_count + RANGE_W'(releasing[i]);
    end
  end

  assign o_released = releasing;

  // An acknowledgment inside the lowest hole left after the releases gives up the bytes below it
  // only, so the rest of the hole stays open for a late segment
  always_comb begin
    logic [REL_W-1:0] low;
    partial = 1'b0;
    partial_at = '0;
    partial_from = '0;
    low = '0;
    for (int i = 0; i < MAX_RANGES; i++) begin
      if (releasing[i]) begin
        low = end_rel[i];
      end
      if (valid[i] && !releasing[i] && (i == 0 || releasing[(i+MAX_RANGES-1)%MAX_RANGES]) &&
          i_kind == KIND_ACK && i_ack_rel > low && i_ack_rel < i_start_rel[i]) begin
        partial = 1'b1;
        partial_at = RANGE_W'(i);
        partial_from = low;
      end
    end
  end

  // Whether the item counts as out of order. An engine keeps sending a direction here until the
  // hand-back arrives, so a segment that finds no range and starts at or before rcv_nxt is in
  // order, and one whose bytes were all delivered is a trimmed retransmission.
  assign o_trimmed = i_kind == KIND_DATA && i_payload && i_piece_stop == '0;
  assign o_in_path = (i_kind == KIND_ACK && i_count != '0 && i_ack_rel != '0) ||
      (i_kind == KIND_DATA && !o_trimmed &&
       (i_count != '0 || (i_payload && i_piece_start != '0)));

  // The block of a range's last slice is done with unless the next range has bytes in that slice
  always_comb begin
    for (int i = 0; i < MAX_RANGES; i++) begin
      logic [7:0] last_slice;
      logic [7:0] next_slice;
      last_slice   = 8'((i_rcv_offset[15:0] + 16'(i_stop_rel[i]) - 16'd1) >> 8);
      next_slice   = 8'((i_rcv_offset[15:0] + 16'(i_start_rel[(i+1)%MAX_RANGES])) >> 8);
      free_last[i] = i == MAX_RANGES - 1 || !valid[(i+1)%MAX_RANGES] || last_slice != next_slice;
    end
  end

  // Runs: for a lead the frame before each range it reaches, the range, and the frame after the
  // last one; for an acknowledgment each released range after its gap
  always_comb begin
    logic [REL_W-1:0] prev;
    logic [REL_W-1:0] tail_start;
    logic any_touch;
    o_outs = '0;
    prev = '0;
    tail_start = i_piece_start;
    any_touch = 1'b0;
    for (int i = 0; i < MAX_RANGES; i++) begin
      o_outs[2*i].offset = i_rcv_offset + OFFSET_W'(prev);
      o_outs[2*i].len = i_start_rel[i] - prev;
      o_outs[2*i].store_cell = i_store_cell;
      o_outs[2*i].byte_offset = i_byte_offset + i_piece_skip + FLEN_W'(prev - i_piece_start);
      o_outs[2*i].ts = i_ts;
      o_outs[2*i].conflict = merged_conflict;
      o_outs[2*i].valid = lead && touch[i] && i_start_rel[i] > prev;

      o_outs[2*i+1].valid = releasing[i];
      o_outs[2*i+1].segment = 1'b1;
      o_outs[2*i+1].gap = lead ? '0 : i_start_rel[i] - prev;
      o_outs[2*i+1].offset = i_rcv_offset + OFFSET_W'(i_start_rel[i]);
      o_outs[2*i+1].len = i_stop_rel[i] - i_start_rel[i];
      o_outs[2*i+1].fin = lead ? 1'b0 : fin_taken[i];
      o_outs[2*i+1].conflict = lead ? merged_conflict : i_ranges[i].conflict;
      o_outs[2*i+1].free_last = free_last[i];
      o_outs[2*i+1].ts = i_ranges[i].ts;
      if (lead ? touch[i] : valid[i]) begin
        prev = lead ? i_stop_rel[i] : end_rel[i];
      end
      if (lead && touch[i]) begin
        tail_start = i_stop_rel[i];
        any_touch  = 1'b1;
      end
    end

    if (partial) begin
      o_outs[2*partial_at+1] = '0;
      o_outs[2*partial_at+1].valid = 1'b1;
      o_outs[2*partial_at+1].gap_only = 1'b1;
      o_outs[2*partial_at+1].gap = i_ack_rel - partial_from;
      o_outs[2*partial_at+1].offset = i_rcv_offset + OFFSET_W'(i_ack_rel);
      o_outs[2*partial_at+1].ts = i_ts;
    end

    // The FIN of a lead goes on its last record
    o_outs[OUTS-1].valid = lead && (!any_touch || i_piece_stop > tail_start);
    o_outs[OUTS-1].gap = i_gap_through ? i_piece_start : '0;
    o_outs[OUTS-1].offset = i_rcv_offset + OFFSET_W'(tail_start);
    o_outs[OUTS-1].len = (i_piece_stop > tail_start) ? i_piece_stop - tail_start : '0;
    o_outs[OUTS-1].fin = lead && merged_fin;
    o_outs[OUTS-1].conflict = merged_conflict;
    o_outs[OUTS-1].store_cell = i_store_cell;
    o_outs[OUTS-1].byte_offset = i_byte_offset + i_piece_skip + FLEN_W'(tail_start - i_piece_start);
    o_outs[OUTS-1].ts = i_ts;
    if (lead && !o_outs[OUTS-1].valid) begin
      for (int i = 0; i < MAX_RANGES; i++) begin
        if (touch[i] && RANGE_W'(i + 1) == touch_count) begin
          o_outs[2*i+1].fin = merged_fin;
        end
      end
    end
  end

  // New rcv_nxt, rebased, and the FIN taken with it
  always_comb begin
    o_advance = '0;
    o_fin = 1'b0;
    if (lead) begin
      o_advance = merged_hi + REL_W'(merged_fin);
      o_fin = merged_fin;
    end else begin
      for (int i = 0; i < MAX_RANGES; i++) begin
        if (releasing[i]) begin
          o_advance = end_rel[i];
          o_fin = fin_taken[i];
        end
      end
      if (partial) begin
        o_advance = i_ack_rel;
        o_fin = 1'b0;
      end
    end
  end

  // Remaining ranges: shifted down past the released ones, or with the piece merged in
  always_comb begin
    hrange_t merged;
    merged.start = i_rcv_nxt + 32'(merged_lo);
    merged.stop = i_rcv_nxt + 32'(merged_hi);
    merged.fin = merged_fin;
    merged.conflict = merged_conflict;
    merged.ts = i_ts;
    for (int i = 0; i < MAX_RANGES; i++) begin
      if (touch[i] && RANGE_W'(i) == below_count) begin
        merged.ts = i_ranges[i].ts;
      end
    end
    o_ranges = i_ranges;
    o_count  = i_count;
    if (o_insert) begin
      o_count = i_count + 1'b1 - touch_count;
      for (int i = 0; i < MAX_RANGES; i++) begin
        if (RANGE_W'(i) < below_count) begin
          o_ranges[i] = i_ranges[i];
        end else if (RANGE_W'(i) == below_count) begin
          o_ranges[i] = merged;
        end else begin
          o_ranges[i] = '0;
          for (int k = 0; k < MAX_RANGES; k++) begin
            if (32'(k) == 32'(i) - 1 + 32'(touch_count)) begin
              o_ranges[i] = i_ranges[k];
            end
          end
        end
        // A direction keeps one FIN, the last one sent, because its record holds only one
        if (RANGE_W'(i) != below_count && i_piece_fin) begin
          o_ranges[i].fin = 1'b0;
        end
      end
    end else if (released_count != '0) begin
      o_count = i_count - released_count;
      for (int i = 0; i < MAX_RANGES; i++) begin
        o_ranges[i] = '0;
        for (int k = 0; k < MAX_RANGES; k++) begin
          if (32'(k) == 32'(i) + 32'(released_count)) begin
            o_ranges[i] = i_ranges[k];
          end
        end
      end
    end
  end

endmodule
