// Slots of the out-of-order path, one per in-flight entry. The rows of a slot sit in RAMs: the
// ranges and counts of each direction and the flow's record fields, read in the stage after
// acceptance, and the index and blocks of each direction, read in stage 3. The last stage writes
// every row of its item. A record load passes its rows with its item, which writes them like any
// update, and a write-back reads the rows in a pipeline cycle left empty for it.
module mly_reasm_slots
  import mly_pkg::*;
  import mly_reasm_pkg::*;
#(
    localparam int unsigned INDEX_W = LINES_PER_BLOCK * DATA_W
) (
    input  logic                                      i_clk,
    input  logic                                      i_rst_n,
    // Acceptance names the rows for the read stage
    input  logic                                      i_take,
    input  logic      [ SLOT_ADDR_W-1:0]              i_take_slot,
    // Stage 1
    input  logic      [STATE_ADDR_W-1:0]              i_s1_addr,
    input  logic                                      i_s1_fill,
    output logic                                      o_find_hit,
    output logic                                      o_find_other_hit,
    output logic                                      o_find_loaded,
    output logic      [             5:0]              o_find_processed,
    output logic                                      o_find_untracked,
    // Stage 2
    output hrange_t   [  MAX_RANGES-1:0]              o_s2_ranges,
    output logic      [     RANGE_W-1:0]              o_s2_count,
    output logic      [      SLICES-1:0]              o_s2_index_valid,
    output logic      [     COUNT_W-1:0]              o_s2_blocks,
    output logic      [     COUNT_W-1:0]              o_s2_other_blocks,
    output logic      [     RTIME_W-1:0]              o_s2_hole_since,
    // Stage 2 names the index rows that stage 3 reads, stage 3 the rows that stage 4 writes
    input  logic                                      i_s2_valid,
    input  logic      [ SLOT_ADDR_W-1:0]              i_s2_slot,
    input  logic      [ SLOT_ADDR_W-1:0]              i_s3_slot,
    // Stage 4: the item and what it decided
    input  logic                                      i_s4_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  ritem_t                                    i_s4_item,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      [STATE_ADDR_W-1:0]              i_s4_addr,
    input  logic                                      i_s4_buffered,
    input  logic                                      i_s4_allocate,
    input  logic                                      i_s4_freed,
    input  logic                                      i_s4_commit,
    input  logic      [     RANGE_W-1:0]              i_s4_old_count,
    input  hrange_t   [  MAX_RANGES-1:0]              i_s4_ranges,
    input  logic      [     RANGE_W-1:0]              i_s4_count,
    input  logic      [  MAX_RANGES-1:0]              i_s4_released,
    input  logic      [     RTIME_W-1:0]              i_s4_time,
    input  logic                                      i_state_we,
    input  logic      [             5:0]              i_s4_processed,
    input  logic                                      i_s4_untracked,
    input  logic      [            31:0]              i_window_base,
    input  logic      [      SLICES-1:0]              i_done_slots,
    input  logic      [     COUNT_W-1:0]              i_own_blocks_next,
    output logic      [      SLICES-1:0]              o_s4_index_valid,
    output logic      [     COUNT_W-1:0]              o_s4_blocks,
    output logic                                      o_s4_src_ipv6,
    output logic      [           127:0]              o_s4_src_addr,
    output logic      [     BLOCK_W-1:0]              o_s4_record_block,
    output logic                                      o_s4_record_ipv6,
    output logic      [           127:0]              o_s4_record_addr,
    output logic      [     BLOCK_W-1:0]              o_s4_index_block,
    output logic      [      SLICES-1:0][BLOCK_W-1:0] o_s4_index,
    output logic      [      SLICES-1:0][BLOCK_W-1:0] o_s4_index_next,
    output logic      [      SLICES-1:0]              o_s4_bad,
    output logic      [     RTIME_W-1:0]              o_s4_hole_since,
    // Allocation answers of a second pass
    input  logic                                      i_alloc_record_got,
    input  logic      [     BLOCK_W-1:0]              i_alloc_record_block,
    input  logic                                      i_alloc_index_got,
    input  logic      [     BLOCK_W-1:0]              i_alloc_index_block,
    input  logic      [      SLICES-1:0]              i_alloc_granted,
    input  logic      [      SLICES-1:0][BLOCK_W-1:0] i_alloc_blocks,
    // Record load of the item in the pipeline
    input  logic      [             1:0]              i_fill_used,
    input  rrec_t                                     i_fill_record,
    input  logic      [             1:0][INDEX_W-1:0] i_fill_index,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the addresses and the IP version of the key are read
    input  flow_key_t                                 i_fill_key,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      [     BLOCK_W-1:0]              i_fill_block,
    // Directions that buffer
    output logic      [      STATES-1:0]              o_used,
    // Write-back reads
    input  logic                                      i_wb_read,
    input  logic      [ SLOT_ADDR_W-1:0]              i_wb_slot,
    output logic                                      o_wb_read_done,
    output rrec_t                                     o_wb_record,
    output logic      [             1:0][INDEX_W-1:0] o_wb_index,
    output logic      [             1:0]              o_wb_src_ipv6,
    output logic      [             1:0][      127:0] o_wb_src_addr,
    output logic      [     BLOCK_W-1:0]              o_wb_record_block,
    output logic                                      o_wb_record_ipv6,
    output logic      [           127:0]              o_wb_record_addr,
    input  logic                                      i_unbind,
    input  logic      [ SLOT_ADDR_W-1:0]              i_unbind_slot
);

  // Fields of the decision row that the last stage needs as they were read
  typedef struct packed {
    logic loaded;
    logic [RTIME_W-1:0] hole_since;
    logic [5:0] processed;
    logic untracked;
    logic [SLICES-1:0] index_valid;
    logic [COUNT_W-1:0] blocks;
  } carry_t;

  logic [STATES-1:0] used_r;
  logic [SLOT_ADDR_W-1:0] read_slot;
  logic read_en;
  slot_dir_t [1:0] dir_rdata;
  slot_flow_t flow_rdata;
  slot_index_t [1:0] index_rdata;
  logic [1:0] dir_we;
  slot_dir_t [1:0] dir_wdata;
  logic [1:0] index_we;
  slot_index_t [1:0] index_wdata;
  logic flow_we;
  slot_flow_t flow_wdata;
  logic index_re;
  logic [SLOT_ADDR_W-1:0] index_slot;

  // Rows a record load brings
  slot_dir_t [1:0] fill_dir;
  slot_index_t [1:0] fill_index;
  slot_flow_t fill_flow;

  // Rows of stage 1, with a load's rows in place of the RAM's
  slot_dir_t [1:0] s1_dir;
  slot_flow_t s1_flow;
  logic s1_own;
  carry_t [4:2] carry_r;
  slot_flow_t [4:2] flow_r;
  logic [4:2] fill_r;

  // Write-back reads, from the read stage to stage 4 like an item
  logic [4:0] wb_pass_r;
  logic [SLOT_ADDR_W-1:0] wb_slot_r;
  slot_dir_t [1:0] wb_dir_r;
  slot_flow_t wb_flow_r;
  slot_index_t [1:0] wb_index_r;

  // Reads, named a cycle ahead: the decision and flow rows at acceptance for the read stage, the
  // index rows in stage 2 for stage 3
  assign read_en = i_take || i_wb_read;
  assign read_slot = i_wb_read ? i_wb_slot : i_take_slot;
  assign index_re = i_s2_valid || wb_pass_r[2];
  assign index_slot = wb_pass_r[2] ? wb_slot_r : i_s2_slot;

  for (genvar d = 0; d < 2; d++) begin : g_rams
    mly_reasm_rows #(
        .WIDTH($bits(slot_dir_t)),
        .DEPTH(IFT_ENTRIES)
    ) u_dir (
        .i_clk       (i_clk),
        .i_read_next (read_en),
        .i_raddr_next(read_slot),
        .i_waddr_next(i_s3_slot),
        .i_we        (dir_we[d]),
        .i_wdata     (dir_wdata[d]),
        .o_rdata     (dir_rdata[d])
    );

    mly_reasm_rows #(
        .WIDTH($bits(slot_index_t)),
        .DEPTH(IFT_ENTRIES)
    ) u_index (
        .i_clk       (i_clk),
        .i_read_next (index_re),
        .i_raddr_next(index_slot),
        .i_waddr_next(i_s3_slot),
        .i_we        (index_we[d]),
        .i_wdata     (index_wdata[d]),
        .o_rdata     (index_rdata[d])
    );
  end

  mly_reasm_rows #(
      .WIDTH($bits(slot_flow_t)),
      .DEPTH(IFT_ENTRIES)
  ) u_flow (
      .i_clk       (i_clk),
      .i_read_next (read_en),
      .i_raddr_next(read_slot),
      .i_waddr_next(i_s3_slot),
      .i_we        (flow_we),
      .i_wdata     (flow_wdata),
      .o_rdata     (flow_rdata)
  );

  // Rows of a loaded record and its index blocks
  always_comb begin
    logic [ATTR_W-1:0] attr;
    for (int d = 0; d < 2; d++) begin
      fill_dir[d]   = '0;
      fill_index[d] = '0;
      for (int e = 0; e < SLICES; e++) begin
        fill_dir[d].index_valid[e] = i_fill_index[d][32*e+IDX_VALID_BIT];
        fill_index[d].bad[e] = i_fill_index[d][32*e+IDX_BAD_BIT];
        fill_index[d].index[e] = i_fill_index[d][32*e+:BLOCK_W];
        attr[IDX_ATTR_W*e+:IDX_ATTR_W] = i_fill_index[d][32*e+IDX_ATTR_LSB+:IDX_ATTR_W];
      end
      for (int i = 0; i < MAX_RANGES; i++) begin
        fill_dir[d].ranges[i].start = i_fill_record.body.dirs[d].ranges[i].start;
        fill_dir[d].ranges[i].stop = i_fill_record.body.dirs[d].ranges[i].stop;
        fill_dir[d].ranges[i].fin = i_fill_record.body.dirs[d].fin_valid &&
            RANGE_W'(i) < RANGE_W'(i_fill_record.body.dirs[d].range_count) &&
            i_fill_record.body.dirs[d].fin_seq == i_fill_record.body.dirs[d].ranges[i].stop;
        fill_dir[d].ranges[i].conflict = attr[ATTR_CONFLICT+i];
        fill_dir[d].ranges[i].ts = attr[TS_W*i+:TS_W];
      end
      fill_dir[d].loaded = 1'b1;
      fill_dir[d].count = RANGE_W'(i_fill_record.body.dirs[d].range_count);
      fill_dir[d].hole_since = i_fill_record.body.dirs[d].hole_since;
      fill_dir[d].processed = i_fill_record.body.dirs[d].processed;
      fill_dir[d].untracked = i_fill_record[REC_UNTRACKED_BIT+d];
      fill_dir[d].blocks = COUNT_W'($countones(fill_dir[d].index_valid));
      fill_index[d].index_block = i_fill_record.body.dirs[d].index_block;
      fill_index[d].window_base = i_fill_record.body.dirs[d].window_base;
      fill_index[d].src_ipv6 = i_fill_key.ipv6;
      fill_index[d].src_hi = i_fill_record[REC_SRC_BIT+1+d];
      fill_index[d].src_addr = i_fill_record[REC_SRC_BIT+1+d] ? i_fill_key.addr_hi :
          i_fill_key.addr_lo;
    end
    fill_flow.record_block  = i_fill_block;
    fill_flow.record_ipv6   = i_fill_key.ipv6;
    fill_flow.record_src_hi = i_fill_record[REC_SRC_BIT];
    fill_flow.record_addr   = i_fill_record[REC_SRC_BIT] ? i_fill_key.addr_hi : i_fill_key.addr_lo;
  end

  // Stage 1: the directions of the slot
  assign s1_own = i_s1_addr[0];

  always_comb begin
    for (int d = 0; d < 2; d++) begin
      s1_dir[d] = (i_s1_fill && i_fill_used[d]) ? fill_dir[d] : dir_rdata[d];
    end
    s1_flow = i_s1_fill ? fill_flow : flow_rdata;
    o_find_hit = i_s1_fill ? i_fill_used[s1_own] : used_r[i_s1_addr];
    o_find_other_hit = i_s1_fill ? i_fill_used[!s1_own] :
        used_r[{i_s1_addr[STATE_ADDR_W-1:1], !s1_own}];
  end

  assign o_find_loaded = s1_dir[s1_own].loaded;
  assign o_find_processed = s1_dir[s1_own].processed;
  assign o_find_untracked = s1_dir[s1_own].untracked;

  always_ff @(posedge i_clk) begin
    o_s2_ranges <= s1_dir[s1_own].ranges;
    o_s2_count <= s1_dir[s1_own].count;
    o_s2_index_valid <= s1_dir[s1_own].index_valid;
    o_s2_blocks <= s1_dir[s1_own].blocks;
    o_s2_other_blocks <= s1_dir[!s1_own].blocks;
    o_s2_hole_since <= s1_dir[s1_own].hole_since;
    carry_r[2] <= '{
        loaded: s1_dir[s1_own].loaded,
        hole_since: s1_dir[s1_own].hole_since,
        processed: s1_dir[s1_own].processed,
        untracked: s1_dir[s1_own].untracked,
        index_valid: s1_dir[s1_own].index_valid,
        blocks: s1_dir[s1_own].blocks
    };
    flow_r[2] <= s1_flow;
    fill_r[2] <= i_s1_fill;
    for (int stage = 3; stage <= 4; stage++) begin
      carry_r[stage] <= carry_r[stage-1];
      flow_r[stage]  <= flow_r[stage-1];
      fill_r[stage]  <= fill_r[stage-1];
    end
  end

  // Stage 4: the rows as read, then as the item leaves them
  logic s4_own;
  slot_index_t s4_index_old;
  slot_dir_t s4_dir_new;
  slot_index_t s4_index_new;
  slot_flow_t s4_flow_new;
  logic committed;

  assign s4_own = i_s4_addr[0];
  assign committed = i_s4_valid && i_s4_item.pass2 && i_s4_commit;
  assign s4_index_old = (fill_r[4] && i_fill_used[s4_own]) ? fill_index[s4_own] :
      index_rdata[s4_own];

  assign o_s4_index_valid = carry_r[4].index_valid;
  assign o_s4_blocks = carry_r[4].blocks;
  assign o_s4_src_ipv6 = s4_index_old.src_ipv6;
  assign o_s4_src_addr = s4_index_old.src_addr;
  assign o_s4_record_block = flow_r[4].record_block;
  assign o_s4_record_ipv6 = flow_r[4].record_ipv6;
  assign o_s4_record_addr = flow_r[4].record_addr;
  assign o_s4_index_block = s4_index_old.index_block;
  assign o_s4_index = s4_index_old.index;
  assign o_s4_index_next = s4_index_new.index;
  assign o_s4_bad = s4_index_old.bad;
  assign o_s4_hole_since = s4_dir_new.hole_since;

  always_comb begin
    logic buffering;
    buffering = i_s4_allocate || i_s4_buffered;

    s4_dir_new = '0;
    s4_dir_new.loaded = carry_r[4].loaded;
    s4_dir_new.hole_since = carry_r[4].hole_since;
    s4_dir_new.processed = carry_r[4].processed;
    s4_dir_new.untracked = carry_r[4].untracked;
    s4_dir_new.index_valid = carry_r[4].index_valid;
    s4_dir_new.blocks = carry_r[4].blocks;
    s4_dir_new.ranges = i_s4_ranges;
    s4_dir_new.count = i_s4_count;
    s4_index_new = s4_index_old;
    if (i_s4_allocate) begin
      s4_dir_new.loaded = 1'b0;
      s4_dir_new.blocks = '0;
      s4_dir_new.index_valid = '0;
      s4_index_new.src_ipv6 = i_s4_item.src_ipv6;
      s4_index_new.src_addr = i_s4_item.src_addr;
      s4_index_new.src_hi = i_s4_item.src_hi;
    end
    if ((i_s4_commit && i_s4_old_count == '0) ||
        (i_s4_item.kind == KIND_AGE && i_s4_released != '0)) begin
      s4_dir_new.hole_since = i_s4_time;
    end
    // What the record needs of the slot state at a write-back
    if (i_state_we && buffering) begin
      s4_dir_new.loaded = 1'b0;
      s4_dir_new.processed = i_s4_processed;
      s4_dir_new.untracked = i_s4_untracked;
      s4_index_new.window_base = i_window_base;
    end
    if (i_s4_buffered && (i_s4_commit || i_done_slots != '0)) begin
      s4_dir_new.blocks = i_own_blocks_next;
      s4_dir_new.index_valid = (carry_r[4].index_valid & ~i_done_slots) |
          (committed ? i_alloc_granted : '0);
    end
    if (committed) begin
      if (i_alloc_index_got) begin
        s4_index_new.index_block = i_alloc_index_block;
      end
      for (int s = 0; s < SLICES; s++) begin
        if (i_alloc_granted[s]) begin
          s4_index_new.index[s] = i_alloc_blocks[s];
        end
      end
      s4_index_new.bad = s4_index_new.bad & ~i_alloc_granted;
    end
    s4_index_new.bad = s4_index_new.bad | i_s4_item.bad;

    s4_flow_new = flow_r[4];
    if (committed && i_alloc_record_got) begin
      s4_flow_new.record_block  = i_alloc_record_block;
      s4_flow_new.record_ipv6   = i_s4_item.src_ipv6;
      s4_flow_new.record_addr   = i_s4_item.src_addr;
      s4_flow_new.record_src_hi = i_s4_item.src_hi;
    end

    // Writes: the item's own direction, the other one when a load brought it, and the flow
    for (int d = 0; d < 2; d++) begin
      if (1'(d) == s4_own) begin
        dir_we[d] = i_s4_valid && (buffering || (fill_r[4] && i_fill_used[d]));
        dir_wdata[d] = buffering ? s4_dir_new : fill_dir[d];
        index_we[d] = i_s4_valid && (buffering || (fill_r[4] && i_fill_used[d]) ||
                                     i_s4_item.bad != '0);
        index_wdata[d] = s4_index_new;
      end else begin
        dir_we[d] = i_s4_valid && fill_r[4] && i_fill_used[d];
        dir_wdata[d] = fill_dir[d];
        index_we[d] = dir_we[d];
        index_wdata[d] = fill_index[d];
      end
    end
    flow_we = i_s4_valid && (fill_r[4] || (committed && i_alloc_record_got));
    flow_wdata = s4_flow_new;
  end

  // Directions that buffer: taken by the last stage or a load, freed by the last stage or at the
  // end of a write-back
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      used_r <= '0;
    end else begin
      if (i_s4_valid && fill_r[4]) begin
        for (int d = 0; d < 2; d++) begin
          if (i_fill_used[d]) begin
            used_r[{i_s4_addr[STATE_ADDR_W-1:1], 1'(d)}] <= 1'b1;
          end
        end
      end
      if (i_s4_valid && i_s4_allocate) begin
        used_r[i_s4_addr] <= 1'b1;
      end else if (i_s4_valid && i_s4_freed) begin
        used_r[i_s4_addr] <= 1'b0;
      end
      if (i_unbind) begin
        used_r[{i_unbind_slot, 1'b0}] <= 1'b0;
        used_r[{i_unbind_slot, 1'b1}] <= 1'b0;
      end
    end
  end

  assign o_used = used_r;

  // Write-back reads: the decision rows and the flow row in the read stage, the index rows in
  // stage 3, where an item would read them
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wb_pass_r <= '0;
    end else begin
      wb_pass_r <= {wb_pass_r[3:0], i_wb_read};
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_wb_read) begin
      wb_slot_r <= i_wb_slot;
    end
    if (wb_pass_r[1]) begin
      wb_dir_r  <= dir_rdata;
      wb_flow_r <= flow_rdata;
    end
    if (wb_pass_r[4]) begin
      wb_index_r <= index_rdata;
    end
  end

  assign o_wb_read_done = wb_pass_r[4];

  // The record and index blocks as written back
  always_comb begin
    logic [ATTR_W-1:0] attr;
    o_wb_record = '0;
    o_wb_index  = '0;
    for (int d = 0; d < 2; d++) begin
      attr = '0;
      o_wb_src_ipv6[d] = wb_index_r[d].src_ipv6;
      o_wb_src_addr[d] = wb_index_r[d].src_addr;
      if (used_r[{wb_slot_r, 1'(d)}]) begin
        for (int i = 0; i < MAX_RANGES; i++) begin
          if (RANGE_W'(i) < wb_dir_r[d].count) begin
            o_wb_record.body.dirs[d].ranges[i].start = wb_dir_r[d].ranges[i].start;
            o_wb_record.body.dirs[d].ranges[i].stop = wb_dir_r[d].ranges[i].stop;
            attr[TS_W*i+:TS_W] = wb_dir_r[d].ranges[i].ts;
            attr[ATTR_CONFLICT+i] = wb_dir_r[d].ranges[i].conflict;
            if (wb_dir_r[d].ranges[i].fin) begin
              o_wb_record.body.dirs[d].fin_valid = 1'b1;
              o_wb_record.body.dirs[d].fin_seq   = wb_dir_r[d].ranges[i].stop;
            end
          end
        end
        o_wb_record.body.dirs[d].range_count = 4'(wb_dir_r[d].count);
        o_wb_record.body.dirs[d].processed = wb_dir_r[d].processed;
        o_wb_record.body.dirs[d].window_base = wb_index_r[d].window_base;
        o_wb_record.body.dirs[d].index_valid = 1'b1;
        o_wb_record.body.dirs[d].index_block = wb_index_r[d].index_block;
        o_wb_record.body.dirs[d].hole_since = wb_dir_r[d].hole_since;
        o_wb_record[REC_SRC_BIT+1+d] = wb_index_r[d].src_hi;
        o_wb_record[REC_UNTRACKED_BIT+d] = wb_dir_r[d].untracked;
        for (int e = 0; e < SLICES; e++) begin
          o_wb_index[d][32*e+IDX_VALID_BIT] = wb_dir_r[d].index_valid[e];
          o_wb_index[d][32*e+IDX_BAD_BIT] = wb_dir_r[d].index_valid[e] && wb_index_r[d].bad[e];
          o_wb_index[d][32*e+IDX_ATTR_LSB+:IDX_ATTR_W] = attr[IDX_ATTR_W*e+:IDX_ATTR_W];
          o_wb_index[d][32*e+:BLOCK_W] = wb_dir_r[d].index_valid[e] ? wb_index_r[d].index[e] : '0;
        end
      end
    end
    o_wb_record[REC_SRC_BIT] = wb_flow_r.record_src_hi;
  end

  assign o_wb_record_block = wb_flow_r.record_block;
  assign o_wb_record_ipv6  = wb_flow_r.record_ipv6;
  assign o_wb_record_addr  = wb_flow_r.record_addr;

`ifndef SYNTHESIS
  a_allocate_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_s4_valid && i_s4_allocate |-> !used_r[i_s4_addr])
  else $error("mly_reasm_slots: direction taken twice");
  a_wb_read_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wb_read |-> !i_take)
  else $error("mly_reasm_slots: write-back read in a cycle with an item");
  a_fill_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_s4_valid && fill_r[4] |->
        !used_r[{i_s4_addr[STATE_ADDR_W-1:1], 1'b0}] && !used_r[{i_s4_addr[STATE_ADDR_W-1:1], 1'b1}])
  else $error("mly_reasm_slots: record loaded into a slot that buffers");
`endif

endmodule
