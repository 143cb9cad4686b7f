// Range decision of the out-of-order path. Positions arrive rebased to rcv_nxt. A data item keeps
// the lowest run of its bytes that no buffered range holds: at rcv_nxt it is delivered at once and
// the ranges that become contiguous follow, above rcv_nxt it is inserted as a new range. An
// acknowledgment abandons every hole that starts before it, and an abandon item abandons them all.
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
    input  logic       [    FLEN_W-1:0]            i_piece_skip,
    input  logic       [     REL_W-1:0]            i_ack_rel,
    input  logic                                   i_can_insert,
    input  logic                                   i_gap_through,
    input  logic       [          31:0]            i_rcv_nxt,
    input  logic       [  OFFSET_W-1:0]            i_rcv_offset,
    input  hrange_t                                i_new,
    output rout_t      [      OUTS-1:0]            o_outs,
    output hrange_t    [MAX_RANGES-1:0]            o_ranges,
    output logic       [   RANGE_W-1:0]            o_count,
    output logic       [     REL_W-1:0]            o_advance,
    output logic                                   o_fin,
    output logic                                   o_inserted,
    output logic                                   o_range_drop,
    output logic                                   o_quota_drop,
    output logic       [MAX_RANGES-1:0]            o_released
);

  logic [MAX_RANGES-1:0] valid;
  logic [MAX_RANGES:0][REL_W-1:0] cand;
  logic [MAX_RANGES:0] cand_ok;
  logic [MAX_RANGES-1:0] above;
  logic [REL_W-1:0] first_free;
  logic [REL_W-1:0] piece_end;
  logic piece;
  logic lead;
  logic [MAX_RANGES-1:0] adjacent;
  logic [MAX_RANGES-1:0] abandon;
  logic [MAX_RANGES-1:0] releasing;
  logic [RANGE_W-1:0] released_count;
  logic [RANGE_W-1:0] insert_at;
  logic lead_fin;
  logic [REL_W-1:0] lead_end;
  logic [MAX_RANGES-1:0] fin_taken;
  logic [MAX_RANGES-1:0][REL_W-1:0] end_rel;

  for (genvar i = 0; i < MAX_RANGES; i++) begin : g_valid
    assign valid[i] = RANGE_W'(i) < i_count;
  end

  // Lowest byte of the piece that no range holds: the piece start or the stop of a range
  always_comb begin
    cand[0] = i_piece_start;
    for (int i = 0; i < MAX_RANGES; i++) begin
      cand[i+1] = i_stop_rel[i];
    end
    for (int k = 0; k <= MAX_RANGES; k++) begin
      logic held;
      held = 1'b0;
      for (int j = 0; j < MAX_RANGES; j++) begin
        held = held || (valid[j] && i_start_rel[j] <= cand[k] && cand[k] < i_stop_rel[j]);
      end
      cand_ok[k] = cand[k] >= i_piece_start && cand[k] < i_piece_stop && !held;
    end
    for (int k = 1; k <= MAX_RANGES; k++) begin
      cand_ok[k] = cand_ok[k] && valid[k-1];
    end
  end

  always_comb begin
    first_free = '0;
    piece = 1'b0;
    for (int k = MAX_RANGES; k >= 0; k--) begin
      if (cand_ok[k]) begin
        first_free = cand[k];
        piece = 1'b1;
      end
    end
  end

  // The piece ends at the piece stop or at the next range above it
  always_comb begin
    piece_end = i_piece_stop;
    for (int j = MAX_RANGES - 1; j >= 0; j--) begin
      above[j] = valid[j] && i_start_rel[j] > first_free;
      if (above[j] && i_start_rel[j] < piece_end) begin
        piece_end = i_start_rel[j];
      end
    end
  end

  // A FIN counts only when it follows the last byte of the segment, taken whole. A direction that
  // holds nothing and can take no buffer has its hole abandoned at once.
  assign lead = i_kind == KIND_DATA && (piece ? (first_free == '0 || (i_gap_through && i_count == '0)) :
                                        i_piece_fin && i_piece_start == '0 && i_piece_stop == '0);
  assign lead_end = (lead && piece) ? piece_end : '0;

  // Bytes that arrived at the sequence number of a FIN win over the FIN, so no range is ever left
  // behind rcv_nxt
  assign lead_fin = lead && i_piece_fin && lead_end == i_piece_stop &&
      !(valid[0] && i_start_rel[0] == lead_end);

  for (genvar i = 0; i < MAX_RANGES; i++) begin : g_fin
    if (i == MAX_RANGES - 1) begin : g_last
      assign fin_taken[i] = i_ranges[i].fin;
    end else begin : g_inner
      assign fin_taken[i] = i_ranges[i].fin && !(valid[i+1] && i_start_rel[i+1] == i_stop_rel[i]);
    end
    assign end_rel[i] = i_stop_rel[i] + REL_W'(fin_taken[i]);
  end

  // Releases: the ranges contiguous with the new rcv_nxt, or those behind abandoned holes
  for (genvar i = 0; i < MAX_RANGES; i++) begin : g_adjacent
    if (i == 0) begin : g_first
      assign adjacent[i] = valid[0] && i_start_rel[0] == lead_end + REL_W'(lead_fin);
      assign abandon[i] = valid[i] && (i_kind == KIND_ABANDON ||
                                       ((i_kind == KIND_ACK || i_kind == KIND_AGE) && i_ack_rel > '0));
    end else begin : g_next
      assign adjacent[i] = valid[i] && i_start_rel[i] == end_rel[i-1];
      assign abandon[i] = valid[i] && (i_kind == KIND_ABANDON ||
                                       ((i_kind == KIND_ACK || i_kind == KIND_AGE) &&
                                        i_ack_rel > i_stop_rel[i-1]));
    end
  end

  always_comb begin
    logic chain;
    chain = 1'b0;
    for (int i = 0; i < MAX_RANGES; i++) begin
      if (i == 0) begin
        chain = (lead && adjacent[0]) || abandon[0];
      end else begin
        chain = chain && (adjacent[i] || abandon[i]);
      end
      releasing[i] = chain;
    end
  end

  always_comb begin
    released_count = '0;
    for (int i = 0; i < MAX_RANGES; i++) begin
      released_count = released_count + RANGE_W'(releasing[i]);
    end
  end

  // Where a new range goes
  always_comb begin
    insert_at = '0;
    for (int j = 0; j < MAX_RANGES; j++) begin
      insert_at = insert_at + RANGE_W'(valid[j] && i_start_rel[j] < first_free);
    end
  end

  assign o_inserted = i_kind == KIND_DATA && piece && !lead && i_can_insert &&
      i_count < RANGE_W'(MAX_RANGES);
  assign o_range_drop = i_kind == KIND_DATA && piece && !lead && i_can_insert &&
      i_count == RANGE_W'(MAX_RANGES);
  assign o_quota_drop = i_kind == KIND_DATA && piece && !lead && !i_can_insert;
  assign o_released = releasing;

  // Records: the lead piece, then each released range after its gap
  always_comb begin
    logic [REL_W-1:0] prev_stop;
    o_outs = '0;
    o_outs[0].valid = lead;
    o_outs[0].gap = first_free;
    o_outs[0].offset = i_rcv_offset + OFFSET_W'(first_free);
    o_outs[0].len = lead_end - first_free;
    o_outs[0].fin = lead_fin;
    o_outs[0].store_cell = i_new.store_cell;
    o_outs[0].byte_offset = i_new.byte_offset + i_piece_skip + FLEN_W'(first_free - i_piece_start);
    o_outs[0].ts = i_new.ts;
    prev_stop = lead_end + REL_W'(lead_fin);
    for (int i = 0; i < MAX_RANGES; i++) begin
      o_outs[i+1].valid = releasing[i];
      o_outs[i+1].gap = i_start_rel[i] - prev_stop;
      o_outs[i+1].offset = i_rcv_offset + OFFSET_W'(i_start_rel[i]);
      o_outs[i+1].len = i_stop_rel[i] - i_start_rel[i];
      o_outs[i+1].fin = fin_taken[i];
      o_outs[i+1].store_cell = i_ranges[i].store_cell;
      o_outs[i+1].byte_offset = i_ranges[i].byte_offset;
      o_outs[i+1].ts = i_ranges[i].ts;
      prev_stop = end_rel[i];
    end
  end

  // New rcv_nxt, rebased, and the FIN taken with it
  always_comb begin
    o_advance = lead ? lead_end + REL_W'(lead_fin) : '0;
    o_fin = lead_fin;
    for (int i = 0; i < MAX_RANGES; i++) begin
      if (releasing[i]) begin
        o_advance = end_rel[i];
        o_fin = fin_taken[i];
      end
    end
  end

  // Remaining ranges, shifted down past the released ones or opened up for the new one
  always_comb begin
    hrange_t fresh;
    fresh = i_new;
    fresh.start = i_rcv_nxt + 32'(first_free);
    fresh.stop = i_rcv_nxt + 32'(piece_end);
    fresh.fin = i_piece_fin && piece_end == i_piece_stop;
    fresh.byte_offset = i_new.byte_offset + i_piece_skip + FLEN_W'(first_free - i_piece_start);
    o_ranges = i_ranges;
    o_count = i_count;
    if (o_inserted) begin
      o_count = i_count + 1'b1;
      for (int i = 0; i < MAX_RANGES; i++) begin
        if (RANGE_W'(i) == insert_at) begin
          o_ranges[i] = fresh;
        end else if (RANGE_W'(i) > insert_at && i > 0) begin
          o_ranges[i] = i_ranges[i-1];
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
