// Stages 2 and 3 of the out-of-order path. Stage 2 rebases the buffered ranges, the segment and
// the acknowledgment to rcv_nxt, settles drops at the window and at the quota and counts the lines
// an overlap compare would read. Stage 3 makes the range decision, works out the blocks the segment
// still needs and registers everything the last stage and the units behind it use. For an item
// that goes to the compare, the last stage sees the outcome of a retire alone instead.
module mly_reasm_decide
  import mly_pkg::*;
  import mly_reasm_pkg::*;
#(
    parameter int unsigned BUF_W = 5
) (
    input logic i_clk,
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic i_s3_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input ritem_t i_s2_item,
    input ritem_t i_s3_item,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic i_s2_known,
    input logic [31:0] i_s2_rcv,
    input logic [OFFSET_W-1:0] i_s2_off,
    input logic [5:0] i_s2_processed,
    input logic i_s2_untracked,
    input logic [31:0] i_s2_rel,
    input logic [31:0] i_s2_ack_rel,
    input logic i_s2_buffered,
    input logic [BUF_W-1:0] i_s2_buf,
    input logic i_s2_other,
    input logic [BUF_W-1:0] i_s2_other_buf,
    input logic i_s2_load,
    input hrange_t [MAX_RANGES-1:0] i_s2_ranges,
    input logic [RANGE_W-1:0] i_s2_count,
    input logic [SLICES-1:0] i_s2_index_valid,
    input logic [COUNT_W-1:0] i_s2_blocks,
    input logic [COUNT_W-1:0] i_s2_other_blocks,
    input logic [RTIME_W-1:0] i_s2_hole_since,
    input logic [BUF_W-1:0] i_free_buf,
    input logic i_free_buf_valid,
    input logic i_s3_compare,
    input logic i_s3_differ,
    output logic o_s3_data,
    output logic o_s3_overlap,
    output logic [MAX_RANGES-1:0][CMP_LINES_W-1:0] o_s3_lines,
    output logic o_s4_untracked,
    output logic o_s4_load,
    output logic [RTIME_W-1:0] o_s4_time,
    output logic o_s4_known,
    output logic [31:0] o_s4_rcv,
    output logic [OFFSET_W-1:0] o_s4_off,
    output logic [5:0] o_s4_processed,
    output logic o_s4_buffered,
    output logic [BUF_W-1:0] o_s4_buf,
    output logic [RANGE_W-1:0] o_s4_old_count,
    output logic [MAX_RANGES-1:0][REL_W-1:0] o_s4_start_rel,
    output logic [MAX_RANGES-1:0][REL_W-1:0] o_s4_stop_rel,
    output logic [REL_W-1:0] o_s4_piece_start,
    output logic [REL_W-1:0] o_s4_piece_stop,
    output logic [FLEN_W-1:0] o_s4_piece_skip,
    output rout_t [OUTS-1:0] o_s4_outs,
    output hrange_t [MAX_RANGES-1:0] o_s4_ranges,
    output logic [RANGE_W-1:0] o_s4_count,
    output logic [REL_W-1:0] o_s4_advance,
    output logic o_s4_fin,
    output logic o_s4_commit,
    output logic o_s4_job,
    output logic o_s4_refused,
    output logic o_s4_new_bytes,
    output logic o_s4_frame_used,
    output logic [SLICES-1:0] o_s4_need,
    output logic [COUNT_W-1:0] o_s4_need_count,
    output logic [HELD_BLOCKS_W-1:0] o_s4_held_base,
    output logic [COUNT_W-1:0] o_s4_other_blocks,
    output logic o_s4_other_used,
    output logic [BUF_W-1:0] o_s4_other_buf,
    output logic o_s4_job_record,
    output logic o_s4_job_index,
    output logic o_s4_range_drop,
    output logic o_s4_quota_drop,
    output logic o_s4_quota_settle,
    output logic [MAX_RANGES-1:0] o_s4_released,
    output logic o_s4_in_path,
    output logic o_s4_trimmed,
    output logic o_s4_allocate,
    output logic o_s4_cmp
);

  // Stage 3 registers
  logic [RANGE_W-1:0] s3_count_r;
  logic [MAX_RANGES-1:0][REL_W-1:0] s3_start_rel_r;
  logic [MAX_RANGES-1:0][REL_W-1:0] s3_stop_rel_r;
  logic [REL_W-1:0] s3_piece_start_r;
  logic [REL_W-1:0] s3_piece_stop_r;
  logic s3_untracked_r;
  logic s3_load_r;
  logic s3_known_r;
  logic [31:0] s3_rcv_r;
  logic [OFFSET_W-1:0] s3_off_r;
  logic [5:0] s3_processed_r;
  logic s3_buffered_r;
  logic [BUF_W-1:0] s3_buf_r;
  hrange_t [MAX_RANGES-1:0] s3_ranges_r;
  logic s3_piece_fin_r;
  logic [FLEN_W-1:0] s3_piece_skip_r;
  logic [REL_W-1:0] s3_ack_rel_r;
  logic s3_window_drop_r;
  logic s3_quota_settle_r;
  logic [SLICES-1:0] s3_index_r;
  logic [COUNT_W-1:0] s3_own_blocks_r;
  logic [COUNT_W-1:0] s3_other_blocks_r;
  logic s3_other_used_r;
  logic [BUF_W-1:0] s3_other_buf_r;
  logic [RTIME_W-1:0] s3_time_r;

  // Stage 4 outcome of the range decision, and the same for an item that went to the compare
  typedef struct packed {
    logic frame_used;
    hrange_t [MAX_RANGES-1:0] ranges;
    logic [RANGE_W-1:0] count;
    logic [REL_W-1:0] advance;
    logic fin;
    logic commit;
    logic job;
    logic refused;
    logic new_bytes;
    logic [SLICES-1:0] need;
    logic [COUNT_W-1:0] need_count;
    logic range_drop;
    logic quota_drop;
    logic [MAX_RANGES-1:0] released;
    logic in_path;
    logic trimmed;
    logic allocate;
  } decided_t;

  localparam int unsigned DECIDED_W = $bits(decided_t);
  localparam int unsigned COPY_LOADS = 16;
  localparam int unsigned DECIDED_COPIES = (DECIDED_W + COPY_LOADS - 1) / COPY_LOADS;
  localparam int unsigned OUTS_COPIES = (OUTS + COPY_LOADS - 1) / COPY_LOADS;

  decided_t decided_r;
  decided_t retired;
  decided_t decided;
  rout_t [OUTS-1:0] outs_r;
  logic [OUTS-1:0] outs_kept;
  hrange_t [MAX_RANGES-1:0] ranges_kept_r;

  // Stage 3 decision
  item_kind_e range_kind;
  rout_t [OUTS-1:0] range_outs;
  rout_t [OUTS-1:0] outs_marked;
  hrange_t [MAX_RANGES-1:0] range_new;
  hrange_t [MAX_RANGES-1:0] ranges_fin;
  hrange_t [MAX_RANGES-1:0] ranges_kept;
  logic [RANGE_W-1:0] range_count;
  logic [REL_W-1:0] range_advance;
  logic range_fin;
  logic range_insert;
  logic range_new_bytes;
  logic range_drop;
  logic quota_drop;
  logic [MAX_RANGES-1:0] range_released;
  logic range_in_path;
  logic range_trimmed;
  logic can_insert;
  logic gap_through;
  logic [SLICES-1:0] piece_slots;
  logic [SLICES-1:0] need;
  logic [COUNT_W-1:0] need_count;
  logic commit;
  logic frame_used;
  logic [RTIME_W-1:0] item_time;
  logic [RTIME_W-1:0] age_wait;

  assign item_time = RTIME_W'(i_s2_item.ts >> i_cfg.time_shift);
  assign age_wait  = item_time - i_s2_hole_since;

  // Stage 2: the buffered ranges and the segment, rebased to rcv_nxt. Positions are clamped to the
  // window, so only their low bits are kept.
  logic [RANGE_W-1:0] s2_count;
  logic [MAX_RANGES-1:0][REL_W-1:0] s2_start_rel;
  logic [MAX_RANGES-1:0][REL_W-1:0] s2_stop_rel;
  logic [REL_W-1:0] s2_piece_start;
  logic [REL_W-1:0] s2_piece_stop;

  always_comb begin
    logic [31:0] seg_end;
    s2_count = i_s2_buffered ? i_s2_count : '0;
    for (int i = 0; i < MAX_RANGES; i++) begin
      s2_start_rel[i] = REL_W'(i_s2_ranges[i].start - i_s2_rcv);
      s2_stop_rel[i]  = REL_W'(i_s2_ranges[i].stop - i_s2_rcv);
    end
    seg_end = i_s2_rel + 32'(i_s2_item.len);
    if (i_s2_rel[31]) begin
      s2_piece_start = '0;
    end else if (i_s2_rel > WINDOW) begin
      s2_piece_start = REL_W'(WINDOW);
    end else begin
      s2_piece_start = REL_W'(i_s2_rel);
    end
    if (seg_end[31]) begin
      s2_piece_stop = '0;
    end else if (seg_end > WINDOW) begin
      s2_piece_stop = REL_W'(WINDOW);
    end else begin
      s2_piece_stop = REL_W'(seg_end);
    end
  end

  // Overlaps with the buffered bytes and the lines a compare of them reads, worked out a stage
  // early. The compare is then decided early in stage 3, and the range decision does not wait
  // for it.
  always_ff @(posedge i_clk) begin
    logic overlap;
    overlap = 1'b0;
    for (int i = 0; i < MAX_RANGES; i++) begin
      logic [REL_W-1:0] low;
      logic [REL_W-1:0] high;
      logic [16:0] first;
      logic [16:0] last;
      low   = (s2_start_rel[i] > s2_piece_start) ? s2_start_rel[i] : s2_piece_start;
      high  = (s2_stop_rel[i] < s2_piece_stop) ? s2_stop_rel[i] : s2_piece_stop;
      first = (17'(i_s2_off[15:0]) + 17'(low)) >> 6;
      last  = (17'(i_s2_off[15:0]) + 17'(high) - 17'd1) >> 6;
      o_s3_lines[i] <= '0;
      if (RANGE_W'(i) < s2_count && low < high) begin
        o_s3_lines[i] <= CMP_LINES_W'(last - first + 17'd1);
      end
      overlap = overlap || (RANGE_W'(i) < s2_count && s2_start_rel[i] < s2_piece_stop &&
                            s2_stop_rel[i] > s2_piece_start);
    end
    o_s3_overlap <= overlap;
  end

  /* verilator lint_off UNUSEDSIGNAL */
  always_ff @(posedge i_clk) begin
    logic [31:0] seg_end;
    logic [31:0] limit;
    logic negative;
    logic [31:0] hole_rel;
    logic [HELD_BLOCKS_W-1:0] held;
    s3_known_r <= i_s2_known;
    s3_load_r <= i_s2_load;
    s3_time_r <= item_time;
    s3_rcv_r <= i_s2_rcv;
    s3_off_r <= i_s2_off;
    s3_processed_r <= i_s2_processed;
    s3_untracked_r <= i_s2_untracked;
    s3_buffered_r <= i_s2_buffered;
    s3_buf_r <= i_s2_buf;
    s3_ranges_r <= i_s2_ranges;
    s3_count_r <= s2_count;
    s3_index_r <= i_s2_buffered ? i_s2_index_valid : '0;
    s3_own_blocks_r <= i_s2_buffered ? i_s2_blocks : '0;
    s3_other_blocks_r <= i_s2_other ? i_s2_other_blocks : '0;
    s3_other_used_r <= i_s2_other;
    s3_other_buf_r <= i_s2_other_buf;
    s3_start_rel_r <= s2_start_rel;
    s3_stop_rel_r <= s2_stop_rel;
    seg_end = i_s2_rel + 32'(i_s2_item.len);
    negative = i_s2_rel[31];
    // Slices are aligned on stream offsets, so the window ends 64 slices above the slice of rcv_nxt
    limit = WINDOW - 32'(i_s2_off[7:0]);
    s3_piece_start_r <= s2_piece_start;
    s3_piece_stop_r <= s2_piece_stop;
    s3_piece_fin_r <= i_s2_item.fin && !seg_end[31] && seg_end <= WINDOW;
    s3_piece_skip_r <= negative ? FLEN_W'(32'd0 - i_s2_rel) : '0;
    s3_window_drop_r <= i_s2_item.kind == KIND_DATA && !negative && i_s2_rel != '0 &&
        !seg_end[31] && seg_end > limit;

    // Drop data from the lowest range on while the flow is at its quota, ahead of any compare or
    // allocation, as the engine does once it has the summary. That summary lags this state by the
    // return latency, so we settle here the segments the engine sent on meanwhile.
    hole_rel = i_s2_item.seq - i_s2_ranges[0].start;
    held = HELD_BLOCKS_W'(i_s2_buffered ? i_s2_blocks : '0) +
        HELD_BLOCKS_W'(i_s2_other ? i_s2_other_blocks : '0) +
        HELD_BLOCKS_W'(i_s2_buffered) + HELD_BLOCKS_W'(i_s2_other) +
        HELD_BLOCKS_W'(i_s2_buffered || i_s2_other);
    s3_quota_settle_r <= i_s2_item.kind == KIND_DATA && i_s2_item.len != '0 &&
        !i_s2_item.pass2 && i_s2_buffered && i_s2_count != '0 && !hole_rel[31] &&
        i_cfg.quota_flow != '0 && held >= i_cfg.quota_flow;
    // An age check past the hole timeout abandons the lowest hole, as an acknowledgment of its first
    // byte would
    if (i_s2_item.kind == KIND_AGE) begin
      s3_ack_rel_r <= REL_W'(i_s2_buffered && !age_wait[31] && age_wait > i_cfg.hole_timeout);
    end else if (i_s2_ack_rel[31]) begin
      s3_ack_rel_r <= '0;
    end else if (i_s2_ack_rel > WINDOW) begin
      s3_ack_rel_r <= REL_W'(WINDOW + 1);
    end else begin
      s3_ack_rel_r <= REL_W'(i_s2_ack_rel);
    end
  end
  /* verilator lint_on UNUSEDSIGNAL */

  // Stage 3: the range decision, with room for a new buffer
  always_comb begin
    can_insert  = s3_buffered_r || i_free_buf_valid;
    gap_through = !s3_buffered_r && !can_insert;
  end

  // The decision is made as if the item did not go to the compare. An item that does goes on
  // as a retire alone, which changes nothing, and stage 4 puts that outcome in place.
  assign range_kind = s3_known_r && !s3_quota_settle_r ? i_s3_item.kind : KIND_RETIRE_ONLY;

  mly_reasm_range u_range (
      .i_kind       (range_kind),
      .i_ranges     (s3_ranges_r),
      .i_count      (s3_count_r),
      .i_start_rel  (s3_start_rel_r),
      .i_stop_rel   (s3_stop_rel_r),
      .i_piece_start(s3_piece_start_r),
      .i_piece_stop (s3_piece_stop_r),
      .i_piece_fin  (s3_piece_fin_r),
      .i_payload    (i_s3_item.len != '0),
      .i_differ     (i_s3_differ),
      .i_piece_skip (s3_piece_skip_r),
      .i_ack_rel    (s3_ack_rel_r),
      .i_can_insert (can_insert),
      .i_gap_through(gap_through),
      .i_window_drop(s3_window_drop_r),
      .i_rcv_nxt    (s3_rcv_r),
      .i_rcv_offset (s3_off_r),
      .i_store_cell (i_s3_item.store_cell),
      .i_byte_offset(i_s3_item.pl_offset),
      .i_ts         (i_s3_item.ts),
      .o_outs       (range_outs),
      .o_ranges     (range_new),
      .o_count      (range_count),
      .o_advance    (range_advance),
      .o_fin        (range_fin),
      .o_insert     (range_insert),
      .o_new_bytes  (range_new_bytes),
      .o_range_drop (range_drop),
      .o_quota_drop (quota_drop),
      .o_released   (range_released),
      .o_in_path    (range_in_path),
      .o_trimmed    (range_trimmed)
  );

  // Blocks the segment still needs, and whether it can be merged now
  always_comb begin
    piece_slots =
        slot_mask(s3_off_r[15:0] + 16'(s3_piece_start_r), 16'(s3_piece_stop_r - s3_piece_start_r));
    need = (range_insert && range_new_bytes) ? (piece_slots & ~s3_index_r) : '0;
    need_count = '0;
    for (int s = 0; s < SLICES; s++) begin
      need_count = need_count + COUNT_W'(need[s]);
    end
    commit = range_insert && (i_s3_item.pass2 ? i_s3_item.granted : need == '0);
  end

  // A FIN alone above rcv_nxt stays with the range that ends at it
  always_comb begin
    logic lone_fin;
    lone_fin = s3_known_r && i_s3_item.kind == KIND_DATA && s3_piece_fin_r &&
        s3_piece_start_r == s3_piece_stop_r && s3_piece_start_r != '0;
    ranges_fin = range_new;
    ranges_kept = s3_ranges_r;
    for (int i = 0; i < MAX_RANGES; i++) begin
      if (lone_fin && RANGE_W'(i) < s3_count_r && s3_stop_rel_r[i] == s3_piece_start_r) begin
        ranges_fin[i].fin  = 1'b1;
        ranges_kept[i].fin = 1'b1;
      end
    end
  end

  // Only the last frame record of a segment frees its frame
  always_comb begin
    logic found;
    outs_marked = range_outs;
    found = 1'b0;
    frame_used = 1'b0;
    for (int k = OUTS - 1; k >= 0; k--) begin
      if (range_outs[k].valid && !range_outs[k].segment && range_outs[k].len != '0) begin
        frame_used = 1'b1;
        if (!found) begin
          outs_marked[k].free_last = 1'b1;
          found = 1'b1;
        end
      end
    end
    // A FIN alone at rcv_nxt delivers no byte, so it makes no record
    if (range_outs[OUTS-1].len == '0 && range_outs[OUTS-1].gap == '0) begin
      outs_marked[OUTS-1].valid = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    o_s4_known <= s3_known_r && !i_s3_compare;
    o_s4_load <= s3_load_r;
    o_s4_cmp <= i_s3_compare;
    o_s4_time <= s3_time_r;
    o_s4_rcv <= s3_rcv_r;
    o_s4_off <= s3_off_r;
    o_s4_processed <= s3_processed_r;
    o_s4_untracked <= s3_untracked_r;
    o_s4_buffered <= s3_buffered_r;
    o_s4_buf <= s3_buffered_r ? s3_buf_r : i_free_buf;
    o_s4_old_count <= s3_count_r;
    o_s4_start_rel <= s3_start_rel_r;
    o_s4_stop_rel <= s3_stop_rel_r;
    o_s4_piece_start <= s3_piece_start_r;
    o_s4_piece_stop <= s3_piece_stop_r;
    o_s4_piece_skip <= s3_piece_skip_r;
    outs_r <= outs_marked;
    ranges_kept_r <= ranges_kept;
    decided_r.frame_used <= frame_used;
    decided_r.ranges <= (range_insert && !commit) ? s3_ranges_r : ranges_fin;
    decided_r.count <= (range_insert && !commit) ? s3_count_r : range_count;
    decided_r.advance <= range_advance;
    decided_r.fin <= range_fin;
    decided_r.commit <= commit;
    decided_r.job <= range_insert && !i_s3_item.pass2 && need != '0;
    decided_r.refused <= range_insert && i_s3_item.pass2 && !i_s3_item.granted;
    decided_r.new_bytes <= range_new_bytes;
    decided_r.need <= need;
    decided_r.need_count <= need_count;
    // Blocks the flow holds. A flow that buffers in either direction holds its record there.
    o_s4_held_base <= HELD_BLOCKS_W'(s3_own_blocks_r) + HELD_BLOCKS_W'(s3_other_blocks_r) +
        HELD_BLOCKS_W'(s3_buffered_r) + HELD_BLOCKS_W'(s3_other_used_r) +
        HELD_BLOCKS_W'(s3_buffered_r || s3_other_used_r);
    o_s4_job_record <= !s3_buffered_r && !s3_other_used_r;
    o_s4_job_index <= !s3_buffered_r;
    o_s4_other_blocks <= s3_other_blocks_r;
    o_s4_other_used <= s3_other_used_r;
    o_s4_other_buf <= s3_other_buf_r;
    decided_r.range_drop <= range_drop;
    decided_r.quota_drop <= quota_drop ||
        (range_insert && i_s3_item.pass2 && !i_s3_item.granted) ||
        (s3_known_r && s3_quota_settle_r);
    o_s4_quota_settle <= s3_known_r && s3_quota_settle_r;
    decided_r.released <= range_released;
    decided_r.in_path <= range_in_path;
    decided_r.trimmed <= range_trimmed;
    decided_r.allocate <= range_insert && !i_s3_item.pass2 && need != '0 && !s3_buffered_r;
  end

  // Stage 4: an item that went to the compare keeps its ranges and count and does nothing else.
  // The choice is made by registered copies of the compare decision, one per 16 outputs, because
  // a single one would drive about 700.
  always_comb begin
    retired = '0;
    retired.ranges = ranges_kept_r;
    retired.count = o_s4_old_count;
    retired.quota_drop = o_s4_quota_settle;
  end

  for (genvar c = 0; c < DECIDED_COPIES; c++) begin : g_decided
    localparam int unsigned LSB = c * COPY_LOADS;
    localparam int unsigned BITS = (LSB + COPY_LOADS <= DECIDED_W) ? COPY_LOADS : DECIDED_W - LSB;

    logic cmp_r;

    (* keep *)
    always_ff @(posedge i_clk) begin
      cmp_r <= i_s3_compare;
    end

    assign decided[LSB+:BITS] = cmp_r ? retired[LSB+:BITS] : decided_r[LSB+:BITS];
  end

  for (genvar c = 0; c < OUTS_COPIES; c++) begin : g_outs
    localparam int unsigned FIRST = c * COPY_LOADS;
    localparam int unsigned LAST = (FIRST + COPY_LOADS < OUTS) ? FIRST + COPY_LOADS : OUTS;

    logic cmp_r;

    (* keep *)
    always_ff @(posedge i_clk) begin
      cmp_r <= i_s3_compare;
    end

    assign outs_kept[LAST-1:FIRST] = {(LAST - FIRST) {!cmp_r}};
  end

  always_comb begin
    o_s4_outs = outs_r;
    for (int k = 0; k < OUTS; k++) begin
      o_s4_outs[k].valid = outs_r[k].valid && outs_kept[k];
    end
  end

  assign o_s4_frame_used = decided.frame_used;
  assign o_s4_ranges = decided.ranges;
  assign o_s4_count = decided.count;
  assign o_s4_advance = decided.advance;
  assign o_s4_fin = decided.fin;
  assign o_s4_commit = decided.commit;
  assign o_s4_job = decided.job;
  assign o_s4_refused = decided.refused;
  assign o_s4_new_bytes = decided.new_bytes;
  assign o_s4_need = decided.need;
  assign o_s4_need_count = decided.need_count;
  assign o_s4_range_drop = decided.range_drop;
  assign o_s4_quota_drop = decided.quota_drop;
  assign o_s4_released = decided.released;
  assign o_s4_in_path = decided.in_path;
  assign o_s4_trimmed = decided.trimmed;
  assign o_s4_allocate = decided.allocate;

  assign o_s3_data = i_s3_valid && s3_known_r && i_s3_item.kind == KIND_DATA && !s3_window_drop_r &&
      !s3_quota_settle_r;

endmodule
