// Working buffers of the out-of-order path. A buffer holds the ranges, the index and the record
// fields of one buffering direction of a live flow, and is found by comparing its owner with the
// item's slot direction. The last stage takes, updates and frees buffers, a record load fills them,
// and the write-back reads and unbinds them at the drain. The other units read blocks of the index
// through their own lookup ports.
module mly_reasm_slots
  import mly_pkg::*;
  import mly_reasm_pkg::*;
#(
    parameter  int unsigned LIMIT       = 28,
    parameter  int unsigned BUFFERS     = LIMIT + 4,
    parameter  int unsigned COPY_WRITES = 16,
    localparam int unsigned BUF_W       = $clog2(BUFFERS),
    localparam int unsigned COUNT_W     = $clog2(SLICES + 1),
    localparam int unsigned SLOT_ADDR_W = STATE_ADDR_W - 1,
    localparam int unsigned INDEX_W     = LINES_PER_BLOCK * DATA_W
) (
    input  logic                                           i_clk,
    input  logic                                           i_rst_n,
    // Last stage
    input  logic                                           i_s4_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  ritem_t                                         i_s4_item,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      [STATE_ADDR_W-1:0]                   i_s4_addr,
    input  logic      [       BUF_W-1:0]                   i_s4_buf,
    input  logic      [       BUF_W-1:0]                   i_s4_other_buf,
    input  logic                                           i_s4_buffered,
    input  logic                                           i_s4_allocate,
    input  logic                                           i_s4_freed,
    input  logic                                           i_s4_commit,
    input  logic      [     RANGE_W-1:0]                   i_s4_old_count,
    input  hrange_t   [  MAX_RANGES-1:0]                   i_s4_ranges,
    input  logic      [     RANGE_W-1:0]                   i_s4_count,
    input  logic      [  MAX_RANGES-1:0]                   i_s4_released,
    input  logic      [     RTIME_W-1:0]                   i_s4_time,
    input  logic                                           i_state_we,
    input  logic      [             5:0]                   i_s4_processed,
    input  logic                                           i_s4_untracked,
    input  logic      [            31:0]                   i_window_base,
    input  logic      [      SLICES-1:0]                   i_done_slots,
    input  logic      [     COUNT_W-1:0]                   i_own_blocks_next,
    input  logic                                           i_record_move,
    input  logic                                           i_emit_add,
    output logic      [      SLICES-1:0]                   o_s4_index_valid,
    output logic      [     COUNT_W-1:0]                   o_s4_blocks,
    output logic                                           o_s4_src_ipv6,
    output logic      [           127:0]                   o_s4_src_addr,
    output logic                                           o_s4_record,
    output logic      [     BLOCK_W-1:0]                   o_s4_record_block,
    output logic      [     BLOCK_W-1:0]                   o_s4_index_block,
    output logic      [     BLOCK_W-1:0]                   o_s4_other_record_block,
    // Allocation answers
    input  logic                                           i_alloc_record_got,
    input  logic      [     BLOCK_W-1:0]                   i_alloc_record_block,
    input  logic                                           i_alloc_index_got,
    input  logic      [     BLOCK_W-1:0]                   i_alloc_index_block,
    input  logic      [      SLICES-1:0]                   i_alloc_granted,
    input  logic                                           i_alloc_idx_we,
    input  logic      [   BUF_IDX_W-1:0]                   i_alloc_idx_buffer,
    input  logic      [   SLOT_BITS-1:0]                   i_alloc_idx_slot,
    input  logic      [     BLOCK_W-1:0]                   i_alloc_idx_block,
    // Stage 1: the buffers of both directions of a slot
    input  logic      [STATE_ADDR_W-1:0]                   i_find_addr,
    output logic                                           o_find_hit,
    output logic      [       BUF_W-1:0]                   o_find_buf,
    output logic                                           o_find_other_hit,
    output logic      [       BUF_W-1:0]                   o_find_other_buf,
    output logic                                           o_find_loaded,
    output logic      [             5:0]                   o_find_processed,
    output logic                                           o_find_untracked,
    // Stage 2
    input  logic      [       BUF_W-1:0]                   i_s2_buf,
    input  logic      [       BUF_W-1:0]                   i_s2_other_buf,
    output hrange_t   [  MAX_RANGES-1:0]                   o_s2_ranges,
    output logic      [     RANGE_W-1:0]                   o_s2_count,
    output logic      [      SLICES-1:0]                   o_s2_index_valid,
    output logic      [     COUNT_W-1:0]                   o_s2_blocks,
    output logic      [     COUNT_W-1:0]                   o_s2_other_blocks,
    output logic      [     RTIME_W-1:0]                   o_s2_hole_since,
    // Free buffers for the last stage and the record load
    output logic      [       BUF_W-1:0]                   o_free_buf,
    output logic                                           o_free_buf_valid,
    output logic      [     BUFFERS-1:0]                   o_load_free,
    output logic      [             1:0]                   o_load_room,
    // Owners for acceptance
    output logic      [     BUFFERS-1:0]                   o_used,
    output logic      [     BUFFERS-1:0][STATE_ADDR_W-1:0] o_owner,
    output logic      [     BUFFERS-1:0]                   o_busy,
    // Record load fill
    input  logic                                           i_fill,
    input  logic      [ SLOT_ADDR_W-1:0]                   i_fill_slot,
    input  logic      [             1:0]                   i_fill_used,
    input  logic      [             1:0][       BUF_W-1:0] i_fill_buffer,
    input  rrec_t                                          i_fill_record,
    input  logic      [             1:0][     INDEX_W-1:0] i_fill_index,
    /* verilator lint_off UNUSEDSIGNAL */
    input  flow_key_t                                      i_fill_key,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      [     BLOCK_W-1:0]                   i_fill_block,
    // Write-back
    input  logic      [ SLOT_ADDR_W-1:0]                   i_wb_head_slot,
    output logic                                           o_wb_head_bound,
    input  logic      [ SLOT_ADDR_W-1:0]                   i_wb_slot,
    output logic      [             1:0]                   o_wb_bound,
    output logic                                           o_wb_busy,
    output rrec_t                                          o_wb_record,
    output logic      [             1:0][     INDEX_W-1:0] o_wb_index,
    output logic      [             1:0]                   o_wb_src_ipv6,
    output logic      [             1:0][           127:0] o_wb_src_addr,
    output logic                                           o_wb_record_held,
    output logic      [     BLOCK_W-1:0]                   o_wb_record_block,
    output logic                                           o_wb_record_ipv6,
    output logic      [           127:0]                   o_wb_record_addr,
    input  logic                                           i_unbind,
    input  logic      [ SLOT_ADDR_W-1:0]                   i_unbind_slot,
    // Copies and compares
    input  logic      [2**BUF_IDX_W-1:0]                   i_copy_issuing,
    input  logic                                           i_copy_issue,
    input  logic      [   BUF_IDX_W-1:0]                   i_copy_issue_buffer,
    input  logic                                           i_copy_answer,
    input  logic                                           i_copy_answer_err,
    input  logic      [   BUF_IDX_W-1:0]                   i_copy_answer_buffer,
    input  logic      [   SLOT_BITS-1:0]                   i_copy_answer_slot,
    input  logic      [   BUF_IDX_W-1:0]                   i_copy_lookup_buffer,
    input  logic      [   SLOT_BITS-1:0]                   i_copy_lookup_slot,
    output logic      [     BLOCK_W-1:0]                   o_copy_lookup_block,
    input  logic                                           i_cmp_wr_err,
    input  logic      [   BUF_IDX_W-1:0]                   i_cmp_wr_err_buffer,
    input  logic      [   SLOT_BITS-1:0]                   i_cmp_wr_err_slot,
    input  logic      [   BUF_IDX_W-1:0]                   i_cmp_lookup_buffer,
    input  logic      [   SLOT_BITS-1:0]                   i_cmp_lookup_slot,
    output logic      [     BLOCK_W-1:0]                   o_cmp_lookup_block,
    // Record upkeep
    input  logic      [2**BUF_IDX_W-1:0]                   i_meta_pending,
    input  logic      [   BUF_IDX_W-1:0]                   i_meta_lookup_buffer,
    output hrange_t   [  MAX_RANGES-1:0]                   o_meta_ranges,
    output logic      [     RANGE_W-1:0]                   o_meta_count,
    output logic      [     RTIME_W-1:0]                   o_meta_hole_since,
    output logic      [      SLICES-1:0][     BLOCK_W-1:0] o_meta_index,
    output logic                                           o_meta_src_ipv6,
    output logic      [           127:0]                   o_meta_src_addr,
    output logic                                           o_meta_record_ipv6,
    output logic      [           127:0]                   o_meta_record_addr,
    // Return queues
    input  logic      [ NUM_ENGINES-1:0]                   i_ret_done,
    input  logic      [ NUM_ENGINES-1:0]                   i_ret_done_blocks,
    input  logic      [ NUM_ENGINES-1:0][   BUF_IDX_W-1:0] i_ret_done_buffer,
    input  logic      [ NUM_ENGINES-1:0][   BUF_IDX_W-1:0] i_ret_lookup_buffer,
    input  logic      [ NUM_ENGINES-1:0][   SLOT_BITS-1:0] i_ret_lookup_slot,
    output logic      [ NUM_ENGINES-1:0][     BLOCK_W-1:0] o_ret_lookup_block,
    output logic      [ NUM_ENGINES-1:0]                   o_ret_lookup_bad,
    output logic      [ NUM_ENGINES-1:0]                   o_ret_lookup_busy
);

  localparam int unsigned EMIT_W = 4;
  localparam int unsigned WCNT_BITS = $clog2(COPY_WRITES + 1);

  logic [BUFFERS-1:0] buf_used_r;
  logic [BUFFERS-1:0][STATE_ADDR_W-1:0] buf_owner_r;
  logic [BUFFERS-1:0][RANGE_W-1:0] buf_count_r;
  hrange_t [BUFFERS-1:0][MAX_RANGES-1:0] buf_ranges_r;
  logic [BUFFERS-1:0][RTIME_W-1:0] buf_hole_since_r;
  logic [BUFFERS-1:0] buf_src_ipv6_r;
  logic [BUFFERS-1:0][127:0] buf_src_addr_r;
  logic [BUFFERS-1:0] buf_src_hi_r;
  logic [BUFFERS-1:0][5:0] buf_processed_r;
  logic [BUFFERS-1:0] buf_loaded_r;
  logic [BUFFERS-1:0] buf_untracked_r;
  logic [BUFFERS-1:0][31:0] buf_base_r;
  logic [BUFFERS-1:0][EMIT_W-1:0] buf_emit_r;
  logic [BUFFERS-1:0][COUNT_W-1:0] buf_blocks_r;
  logic [BUFFERS-1:0][WCNT_BITS-1:0] buf_copies_r;
  logic [BUFFERS-1:0][BLOCK_W-1:0] buf_index_block_r;
  logic [BUFFERS-1:0] buf_record_r;
  logic [BUFFERS-1:0][BLOCK_W-1:0] buf_record_block_r;
  logic [BUFFERS-1:0] buf_record_ipv6_r;
  logic [BUFFERS-1:0][127:0] buf_record_addr_r;
  logic [BUFFERS-1:0] buf_record_src_hi_r;

  // Index: the data block of each slice of a buffered direction
  logic [BUFFERS-1:0][SLICES-1:0] index_valid_r;
  logic [BUFFERS-1:0][SLICES-1:0] index_bad_r;
  logic [BUFFERS-1:0][SLICES-1:0][BLOCK_W-1:0] index_block_r;

  logic [BUF_W:0] used_count;
  logic [BUFFERS-1:0] free_base;
  logic [1:0][SLICES-1:0] load_valid;
  logic [1:0][SLICES-1:0] load_bad;
  logic [1:0][SLICES-1:0][BLOCK_W-1:0] load_blocks;
  hrange_t [1:0][MAX_RANGES-1:0] load_ranges;
  logic [1:0][BUF_W-1:0] wb_buffer;
  logic [BUF_W-1:0] wb_record_buffer;
  logic committed;

  assign committed = i_s4_valid && i_s4_item.pass2 && i_s4_commit;

  // Owners and busy directions
  assign o_used = buf_used_r;
  assign o_owner = buf_owner_r;

  for (genvar b = 0; b < BUFFERS; b++) begin : g_busy
    assign o_busy[b] = buf_emit_r[b] != '0 || i_copy_issuing[b] || i_meta_pending[b];
  end

  // Buffers of a slot direction and of the other direction of the slot
  always_comb begin
    o_find_hit = 1'b0;
    o_find_buf = '0;
    o_find_other_hit = 1'b0;
    o_find_other_buf = '0;
    for (int b = 0; b < BUFFERS; b++) begin
      if (buf_used_r[b] && buf_owner_r[b] == i_find_addr) begin
        o_find_buf = BUF_W'(b);
        o_find_hit = 1'b1;
      end
      if (buf_used_r[b] && buf_owner_r[b] == {i_find_addr[STATE_ADDR_W-1:1], !i_find_addr[0]}) begin
        o_find_other_buf = BUF_W'(b);
        o_find_other_hit = 1'b1;
      end
    end
  end

  assign o_find_loaded = buf_loaded_r[o_find_buf];
  assign o_find_processed = buf_processed_r[o_find_buf];
  assign o_find_untracked = buf_untracked_r[o_find_buf];

  // Stage 2 and last-stage views
  assign o_s2_ranges = buf_ranges_r[i_s2_buf];
  assign o_s2_count = buf_count_r[i_s2_buf];
  assign o_s2_index_valid = index_valid_r[i_s2_buf];
  assign o_s2_blocks = buf_blocks_r[i_s2_buf];
  assign o_s2_other_blocks = buf_blocks_r[i_s2_other_buf];
  assign o_s2_hole_since = buf_hole_since_r[i_s2_buf];

  assign o_s4_index_valid = index_valid_r[i_s4_buf];
  assign o_s4_blocks = buf_blocks_r[i_s4_buf];
  assign o_s4_src_ipv6 = buf_src_ipv6_r[i_s4_buf];
  assign o_s4_src_addr = buf_src_addr_r[i_s4_buf];
  assign o_s4_record = buf_record_r[i_s4_buf];
  assign o_s4_record_block = buf_record_block_r[i_s4_buf];
  assign o_s4_index_block = buf_index_block_r[i_s4_buf];
  assign o_s4_other_record_block = buf_record_block_r[i_s4_other_buf];

  // Free buffers. A freed buffer is taken again only once its records and copies are done, and the
  // one that the last stage takes or frees is not free yet. At most LIMIT are in use, and the
  // spares let a freed buffer finish its records and copies before it is taken again, so the
  // limit does not depend on their timing. A record load picks first.
  always_comb begin
    used_count = '0;
    for (int b = 0; b < BUFFERS; b++) begin
      used_count = used_count + (BUF_W + 1)'(buf_used_r[b]);
    end
    if (i_s4_valid && i_s4_allocate) begin
      used_count = used_count + 1'b1;
    end
    if (i_s4_valid && i_s4_freed) begin
      used_count = used_count - 1'b1;
    end
    o_load_room = (32'(used_count) < LIMIT) ? 2'(LIMIT - 32'(used_count) > 1 ? 2 : 1) : '0;
    free_base   = ~buf_used_r;
    for (int b = 0; b < BUFFERS; b++) begin
      if (buf_emit_r[b] != '0 || i_copy_issuing[b] || buf_copies_r[b] != '0 ||
          i_meta_pending[b]) begin
        free_base[b] = 1'b0;
      end
    end
    if (i_s4_valid && (i_s4_allocate || i_s4_freed)) begin
      free_base[i_s4_buf] = 1'b0;
    end
  end

  assign o_load_free = free_base;

  always_comb begin
    logic [BUFFERS-1:0] free_mask;
    free_mask = free_base;
    for (int d = 0; d < 2; d++) begin
      if (i_fill && i_fill_used[d]) begin
        free_mask[i_fill_buffer[d]] = 1'b0;
      end
    end
    o_free_buf = '0;
    o_free_buf_valid = 1'b0;
    for (int b = BUFFERS - 1; b >= 0; b--) begin
      if (free_mask[b]) begin
        o_free_buf = BUF_W'(b);
        o_free_buf_valid = 32'(used_count) + 32'(i_fill_used[0] && i_fill) +
            32'(i_fill_used[1] && i_fill) < LIMIT;
      end
    end
  end

  // Loaded record and index blocks as the buffers keep them
  always_comb begin
    logic [ATTR_W-1:0] attr;
    for (int d = 0; d < 2; d++) begin
      for (int e = 0; e < SLICES; e++) begin
        load_valid[d][e] = i_fill_index[d][32*e+IDX_VALID_BIT];
        load_bad[d][e] = i_fill_index[d][32*e+IDX_BAD_BIT];
        load_blocks[d][e] = i_fill_index[d][32*e+:BLOCK_W];
        attr[IDX_ATTR_W*e+:IDX_ATTR_W] = i_fill_index[d][32*e+IDX_ATTR_LSB+:IDX_ATTR_W];
      end
      for (int i = 0; i < MAX_RANGES; i++) begin
        load_ranges[d][i].start = i_fill_record.body.dirs[d].ranges[i].start;
        load_ranges[d][i].stop = i_fill_record.body.dirs[d].ranges[i].stop;
        load_ranges[d][i].fin = i_fill_record.body.dirs[d].fin_valid &&
            RANGE_W'(i) < RANGE_W'(i_fill_record.body.dirs[d].range_count) &&
            i_fill_record.body.dirs[d].fin_seq == i_fill_record.body.dirs[d].ranges[i].stop;
        load_ranges[d][i].conflict = attr[ATTR_CONFLICT+i];
        load_ranges[d][i].ts = attr[TS_W*i+:TS_W];
      end
    end
  end

  // Taken and freed by the last stage, filled by a record load, given back at a write-back
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      buf_used_r <= '0;
      buf_blocks_r <= '0;
      index_valid_r <= '0;
      index_bad_r <= '0;
      buf_record_r <= '0;
      buf_loaded_r <= '0;
    end else begin
      if (i_state_we && (i_s4_allocate || i_s4_buffered)) begin
        buf_loaded_r[i_s4_buf] <= 1'b0;
      end
      for (int d = 0; d < 2; d++) begin
        if (i_fill && i_fill_used[d]) begin
          buf_used_r[i_fill_buffer[d]] <= 1'b1;
          buf_blocks_r[i_fill_buffer[d]] <= COUNT_W'($countones(load_valid[d]));
          index_valid_r[i_fill_buffer[d]] <= load_valid[d];
          index_bad_r[i_fill_buffer[d]] <= load_bad[d];
          buf_record_r[i_fill_buffer[d]] <= d == 0 || !i_fill_used[0];
          buf_loaded_r[i_fill_buffer[d]] <= 1'b1;
        end
      end
      if (i_unbind) begin
        for (int b = 0; b < BUFFERS; b++) begin
          if (buf_owner_r[b][STATE_ADDR_W-1:1] == i_unbind_slot) begin
            buf_used_r[b]   <= 1'b0;
            buf_record_r[b] <= 1'b0;
          end
        end
      end
      if (i_s4_valid) begin
        if (i_s4_allocate) begin
          buf_used_r[i_s4_buf] <= 1'b1;
          buf_loaded_r[i_s4_buf] <= 1'b0;
          buf_blocks_r[i_s4_buf] <= '0;
          index_valid_r[i_s4_buf] <= '0;
          buf_record_r[i_s4_buf] <= 1'b0;
        end else if (i_s4_freed) begin
          buf_used_r[i_s4_buf]   <= 1'b0;
          buf_record_r[i_s4_buf] <= 1'b0;
        end
        if (committed && i_alloc_record_got) begin
          buf_record_r[i_s4_buf] <= 1'b1;
        end
        if (i_record_move) begin
          buf_record_r[i_s4_other_buf] <= 1'b1;
        end
        if (i_s4_buffered && (i_s4_commit || i_done_slots != '0)) begin
          buf_blocks_r[i_s4_buf] <= i_own_blocks_next;
          index_valid_r[i_s4_buf] <= (index_valid_r[i_s4_buf] & ~i_done_slots) |
              (committed ? i_alloc_granted : '0);
          if (committed) begin
            index_bad_r[i_s4_buf] <= index_bad_r[i_s4_buf] & ~i_alloc_granted;
          end
        end
      end
      if (i_copy_answer && i_copy_answer_err) begin
        index_bad_r[BUF_W'(i_copy_answer_buffer)][i_copy_answer_slot] <= 1'b1;
      end
      if (i_cmp_wr_err) begin
        index_bad_r[BUF_W'(i_cmp_wr_err_buffer)][i_cmp_wr_err_slot] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_s4_valid && (i_s4_allocate || i_s4_buffered)) begin
      buf_ranges_r[i_s4_buf] <= i_s4_ranges;
      buf_count_r[i_s4_buf]  <= i_s4_count;
      if (i_s4_allocate) begin
        buf_owner_r[i_s4_buf] <= i_s4_addr;
        buf_src_ipv6_r[i_s4_buf] <= i_s4_item.src_ipv6;
        buf_src_addr_r[i_s4_buf] <= i_s4_item.src_addr;
        buf_src_hi_r[i_s4_buf] <= i_s4_item.src_hi;
      end
      if ((i_s4_commit && i_s4_old_count == '0) ||
          (i_s4_item.kind == KIND_AGE && i_s4_released != '0)) begin
        buf_hole_since_r[i_s4_buf] <= i_s4_time;
      end
      // What the record needs of the slot state at a write-back
      if (i_state_we) begin
        buf_processed_r[i_s4_buf] <= i_s4_processed;
        buf_untracked_r[i_s4_buf] <= i_s4_untracked;
        buf_base_r[i_s4_buf] <= i_window_base;
      end
    end

    // A record load fills the buffers of the directions that buffer
    for (int d = 0; d < 2; d++) begin
      if (i_fill && i_fill_used[d]) begin
        buf_ranges_r[i_fill_buffer[d]] <= load_ranges[d];
        buf_count_r[i_fill_buffer[d]] <= RANGE_W'(i_fill_record.body.dirs[d].range_count);
        buf_owner_r[i_fill_buffer[d]] <= {i_fill_slot, 1'(d)};
        buf_src_ipv6_r[i_fill_buffer[d]] <= i_fill_key.ipv6;
        buf_src_hi_r[i_fill_buffer[d]] <= i_fill_record[REC_SRC_BIT+1+d];
        buf_src_addr_r[i_fill_buffer[d]] <= i_fill_record[REC_SRC_BIT+1+d] ?
            i_fill_key.addr_hi : i_fill_key.addr_lo;
        buf_hole_since_r[i_fill_buffer[d]] <= i_fill_record.body.dirs[d].hole_since;
        buf_processed_r[i_fill_buffer[d]] <= i_fill_record.body.dirs[d].processed;
        buf_untracked_r[i_fill_buffer[d]] <= i_fill_record[REC_UNTRACKED_BIT+d];
        buf_base_r[i_fill_buffer[d]] <= i_fill_record.body.dirs[d].window_base;
      end
    end
  end

  // Record and index blocks of a committed second pass, and a record that moves to the other
  // direction when its own empties
  always_ff @(posedge i_clk) begin
    if (committed) begin
      if (i_alloc_index_got) begin
        buf_index_block_r[i_s4_buf] <= i_alloc_index_block;
      end
      if (i_alloc_record_got) begin
        buf_record_block_r[i_s4_buf]  <= i_alloc_record_block;
        buf_record_ipv6_r[i_s4_buf]   <= i_s4_item.src_ipv6;
        buf_record_addr_r[i_s4_buf]   <= i_s4_item.src_addr;
        buf_record_src_hi_r[i_s4_buf] <= i_s4_item.src_hi;
      end
    end
    if (i_record_move) begin
      buf_record_block_r[i_s4_other_buf]  <= buf_record_block_r[i_s4_buf];
      buf_record_ipv6_r[i_s4_other_buf]   <= buf_record_ipv6_r[i_s4_buf];
      buf_record_addr_r[i_s4_other_buf]   <= buf_record_addr_r[i_s4_buf];
      buf_record_src_hi_r[i_s4_other_buf] <= buf_record_src_hi_r[i_s4_buf];
    end
    for (int d = 0; d < 2; d++) begin
      if (i_fill && i_fill_used[d]) begin
        buf_index_block_r[i_fill_buffer[d]] <= i_fill_record.body.dirs[d].index_block;
        buf_record_block_r[i_fill_buffer[d]] <= i_fill_block;
        buf_record_ipv6_r[i_fill_buffer[d]] <= i_fill_key.ipv6;
        buf_record_src_hi_r[i_fill_buffer[d]] <= i_fill_record[REC_SRC_BIT];
        buf_record_addr_r[i_fill_buffer[d]] <= i_fill_record[REC_SRC_BIT] ?
            i_fill_key.addr_hi : i_fill_key.addr_lo;
      end
    end
  end

  // Granted blocks go into the index as they are answered
  always_ff @(posedge i_clk) begin
    if (i_alloc_idx_we) begin
      index_block_r[BUF_W'(i_alloc_idx_buffer)][i_alloc_idx_slot] <= i_alloc_idx_block;
    end
    for (int d = 0; d < 2; d++) begin
      if (i_fill && i_fill_used[d]) begin
        index_block_r[i_fill_buffer[d]] <= load_blocks[d];
      end
    end
  end

  // Results that read blocks, and copies not answered yet, per buffer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      buf_emit_r   <= '0;
      buf_copies_r <= '0;
    end else begin
      for (int b = 0; b < BUFFERS; b++) begin
        logic add;
        logic [2:0] sub;
        add = i_emit_add && i_s4_buf == BUF_W'(b);
        sub = '0;
        for (int engine = 0; engine < NUM_ENGINES; engine++) begin
          sub = sub + 3'(i_ret_done[engine] && i_ret_done_blocks[engine] &&
                         i_ret_done_buffer[engine] == BUF_IDX_W'(b));
        end
        buf_emit_r[b] <= buf_emit_r[b] + EMIT_W'(add) - EMIT_W'(sub);
        buf_copies_r[b] <= buf_copies_r[b] +
            WCNT_BITS'(i_copy_issue && i_copy_issue_buffer == BUF_IDX_W'(b)) -
            WCNT_BITS'(i_copy_answer && i_copy_answer_buffer == BUF_IDX_W'(b));
      end
    end
  end

  // Lookups of the other units
  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_ret_lookup
    assign o_ret_lookup_block[engine] =
        index_block_r[BUF_W'(i_ret_lookup_buffer[engine])][i_ret_lookup_slot[engine]];
    assign o_ret_lookup_bad[engine] =
        index_bad_r[BUF_W'(i_ret_lookup_buffer[engine])][i_ret_lookup_slot[engine]];
    assign o_ret_lookup_busy[engine] = buf_copies_r[BUF_W'(i_ret_lookup_buffer[engine])] != '0;
  end

  assign o_copy_lookup_block = index_block_r[BUF_W'(i_copy_lookup_buffer)][i_copy_lookup_slot];
  assign o_cmp_lookup_block = index_block_r[BUF_W'(i_cmp_lookup_buffer)][i_cmp_lookup_slot];

  assign o_meta_ranges = buf_ranges_r[BUF_W'(i_meta_lookup_buffer)];
  assign o_meta_count = buf_count_r[BUF_W'(i_meta_lookup_buffer)];
  assign o_meta_hole_since = buf_hole_since_r[BUF_W'(i_meta_lookup_buffer)];
  assign o_meta_index = index_block_r[BUF_W'(i_meta_lookup_buffer)];
  assign o_meta_src_ipv6 = buf_src_ipv6_r[BUF_W'(i_meta_lookup_buffer)];
  assign o_meta_src_addr = buf_src_addr_r[BUF_W'(i_meta_lookup_buffer)];
  assign o_meta_record_ipv6 = buf_record_ipv6_r[BUF_W'(i_meta_lookup_buffer)];
  assign o_meta_record_addr = buf_record_addr_r[BUF_W'(i_meta_lookup_buffer)];

  // The slot that the write-back looks at: its buffers, whether any of them still has work out,
  // and its record and index blocks as they are written
  always_comb begin
    o_wb_head_bound = 1'b0;
    for (int b = 0; b < BUFFERS; b++) begin
      o_wb_head_bound = o_wb_head_bound ||
          (buf_used_r[b] && buf_owner_r[b][STATE_ADDR_W-1:1] == i_wb_head_slot);
    end
  end

  always_comb begin
    o_wb_bound = '0;
    wb_buffer  = '0;
    o_wb_busy  = 1'b0;
    for (int b = 0; b < BUFFERS; b++) begin
      if (buf_owner_r[b][STATE_ADDR_W-1:1] == i_wb_slot) begin
        if (buf_used_r[b]) begin
          o_wb_bound[buf_owner_r[b][0]] = 1'b1;
          wb_buffer[buf_owner_r[b][0]]  = BUF_W'(b);
        end
        if (buf_emit_r[b] != '0 || i_copy_issuing[b] || buf_copies_r[b] != '0 ||
            i_meta_pending[b]) begin
          o_wb_busy = 1'b1;
        end
      end
    end
  end

  always_comb begin
    logic [ BUF_W-1:0] b;
    logic [ATTR_W-1:0] attr;
    o_wb_record = '0;
    o_wb_index = '0;
    o_wb_record_held = 1'b0;
    wb_record_buffer = '0;
    for (int d = 0; d < 2; d++) begin
      b = wb_buffer[d];
      o_wb_src_ipv6[d] = buf_src_ipv6_r[b];
      o_wb_src_addr[d] = buf_src_addr_r[b];
      if (o_wb_bound[d] && buf_record_r[b]) begin
        o_wb_record_held = 1'b1;
        wb_record_buffer = b;
      end
      attr = '0;
      if (o_wb_bound[d]) begin
        for (int i = 0; i < MAX_RANGES; i++) begin
          if (RANGE_W'(i) < buf_count_r[b]) begin
            o_wb_record.body.dirs[d].ranges[i].start = buf_ranges_r[b][i].start;
            o_wb_record.body.dirs[d].ranges[i].stop = buf_ranges_r[b][i].stop;
            attr[TS_W*i+:TS_W] = buf_ranges_r[b][i].ts;
            attr[ATTR_CONFLICT+i] = buf_ranges_r[b][i].conflict;
            if (buf_ranges_r[b][i].fin) begin
              o_wb_record.body.dirs[d].fin_valid = 1'b1;
              o_wb_record.body.dirs[d].fin_seq   = buf_ranges_r[b][i].stop;
            end
          end
        end
        o_wb_record.body.dirs[d].range_count = 4'(buf_count_r[b]);
        o_wb_record.body.dirs[d].processed = buf_processed_r[b];
        o_wb_record.body.dirs[d].window_base = buf_base_r[b];
        o_wb_record.body.dirs[d].index_valid = 1'b1;
        o_wb_record.body.dirs[d].index_block = buf_index_block_r[b];
        o_wb_record.body.dirs[d].hole_since = buf_hole_since_r[b];
        o_wb_record[REC_SRC_BIT+1+d] = buf_src_hi_r[b];
        o_wb_record[REC_UNTRACKED_BIT+d] = buf_untracked_r[b];
        for (int e = 0; e < SLICES; e++) begin
          o_wb_index[d][32*e+IDX_VALID_BIT] = index_valid_r[b][e];
          o_wb_index[d][32*e+IDX_BAD_BIT] = index_valid_r[b][e] && index_bad_r[b][e];
          o_wb_index[d][32*e+IDX_ATTR_LSB+:IDX_ATTR_W] = attr[IDX_ATTR_W*e+:IDX_ATTR_W];
          o_wb_index[d][32*e+:BLOCK_W] = index_valid_r[b][e] ? index_block_r[b][e] : '0;
        end
      end
    end
    o_wb_record[REC_SRC_BIT] = buf_record_src_hi_r[wb_record_buffer];
  end

  assign o_wb_record_block = buf_record_block_r[wb_record_buffer];
  assign o_wb_record_ipv6  = buf_record_ipv6_r[wb_record_buffer];
  assign o_wb_record_addr  = buf_record_addr_r[wb_record_buffer];

`ifndef SYNTHESIS
  a_buffer_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_s4_valid && i_s4_allocate |-> !buf_used_r[i_s4_buf])
  else $error("mly_reasm_slots: buffer taken twice");
  a_fill_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_fill |-> (!i_fill_used[0] || !buf_used_r[i_fill_buffer[0]]) &&
        (!i_fill_used[1] || !buf_used_r[i_fill_buffer[1]]))
  else $error("mly_reasm_slots: record loaded into a buffer in use");
  a_buffers_fit :
  assert property (@(posedge i_clk) 32'(BUFFERS) <= 2 ** BUF_IDX_W)
  else $error("mly_reasm_slots: more buffers than a result can name");
`endif

endmodule
