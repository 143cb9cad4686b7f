// Reads of the completion stage. Stage 0 holds the entry taken from the completion queue, and
// registered copies of its number address the way summaries, key, write state and write data
// RAMs and the entry files, one copy each, so that no read address waits for the queue's
// arbitration. The RAMs are read every cycle. Stage 1 sees the fields of its entry in the cycle it
// moves in and keeps them while it waits.
module mly_ftab_fetch
  import mly_pkg::*;
  import mly_ftab_pkg::*;
(
    input  logic                     i_clk,
    // Entry taken into stage 0, and stage 0 moving on to stage 1
    input  logic                     i_load,
    input  ft_idx_t                  i_idx,
    input  logic                     i_move,
    output ft_idx_t                  o_idx,
    // Writes
    input  ft_wr_t                   i_wr,
    input  logic                     i_state_we,
    input  ft_idx_t                  i_state_idx,
    input  wr_state_t                i_state,
    // Fields of the entry in stage 1
    output way_sum_t  [TAB_WAYS-1:0] o_sum,
    output flow_key_t                o_key,
    output logic      [ RTIME_W-1:0] o_seen,
    output wr_state_t                o_wr_state,
    output flow_rec_t                o_wdata,
    output ft_desc_t                 o_desc,
    output logic      [TAB_WAYS-1:0] o_bad,
    output logic                     o_marked,
    output logic      [TAB_WAYS-1:0] o_mask,
    output ft_dep_t                  o_dep
);

  localparam int unsigned KEY_COPY = TAB_WAYS;
  localparam int unsigned STATE_COPY = TAB_WAYS + 1;
  localparam int unsigned WDATA_COPY = TAB_WAYS + 2;
  localparam int unsigned FILE_COPY = TAB_WAYS + 3;
  localparam int unsigned COPIES = TAB_WAYS + 4;

  typedef struct packed {
    way_sum_t [TAB_WAYS-1:0] sums;
    flow_key_t key;
    logic [RTIME_W-1:0] seen;
    wr_state_t wr_state;
    flow_rec_t wdata;
    ft_desc_t desc;
    logic marked;
    logic [TAB_WAYS-1:0] bad;
    logic [TAB_WAYS-1:0] mask;
    ft_dep_t dep;
  } fields_t;

  ft_idx_t [COPIES-1:0] idx_r;
  logic fresh_r;
  fields_t live;
  fields_t held_r;
  fields_t now;

  // Copies are kept apart so that synthesis does not merge them back into one driver
  for (genvar copy = 0; copy < COPIES; copy++) begin : g_copy
    (* keep *)
    always_ff @(posedge i_clk) begin
      if (i_load) begin
        idx_r[copy] <= i_idx;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    fresh_r <= i_move;
    if (i_move) begin
      o_idx <= idx_r[FILE_COPY];
    end
    held_r <= now;
  end

  // RAMs
  for (genvar w = 0; w < TAB_WAYS; w++) begin : g_sum
    mly_ram_1r1w #(
        .WIDTH($bits(way_sum_t)),
        .DEPTH(FT_ENTRIES)
    ) u_sum (
        .i_clk  (i_clk),
        .i_we   (i_wr.sum_we[w/2] && (i_wr.sum_half[w/2] == w[0])),
        .i_waddr(i_wr.sum_idx[w/2]),
        .i_wdata(i_wr.sum_data[w/2]),
        .i_re   (1'b1),
        .i_raddr(idx_r[w]),
        .o_rdata(live.sums[w])
    );
  end

  // A key write comes late in I1, and its address would drive every tile of the key RAM. It
  // waits a cycle in registers, and the file's bypass passes it on to a read in that cycle, so
  // reads see the same keys as without the wait.
  logic key_we_r;
  ft_idx_t key_idx_r;
  logic [RTIME_W+KEY_W-1:0] key_data_r;

  always_ff @(posedge i_clk) begin
    key_we_r   <= i_wr.key_we;
    key_idx_r  <= i_wr.key_idx;
    key_data_r <= {i_wr.seen, i_wr.key};
  end

  // The inserting packet's time goes with the key, so that an insert record never ranks as the
  // oldest flow of its bucket while its engine's copy is still in the cache
  mly_ftab_rf #(
      .WIDTH(RTIME_W + KEY_W),
      .DEPTH(FT_ENTRIES)
  ) u_key (
      .i_clk  (i_clk),
      .i_we   (key_we_r),
      .i_waddr(key_idx_r),
      .i_wdata(key_data_r),
      .i_re   (1'b1),
      .i_raddr(idx_r[KEY_COPY]),
      .o_rdata({live.seen, live.key})
  );

  mly_ram_1r1w #(
      .WIDTH($bits(wr_state_t)),
      .DEPTH(FT_ENTRIES)
  ) u_wr_state (
      .i_clk  (i_clk),
      .i_we   (i_state_we),
      .i_waddr(i_state_idx),
      .i_wdata(i_state),
      .i_re   (1'b1),
      .i_raddr(idx_r[STATE_COPY]),
      .o_rdata(live.wr_state)
  );

  mly_ram_1r1w #(
      .WIDTH(REC_W),
      .DEPTH(FT_ENTRIES)
  ) u_wdata (
      .i_clk  (i_clk),
      .i_we   (i_wr.wdata_we),
      .i_waddr(i_wr.wdata_idx),
      .i_wdata(i_wr.wdata),
      .i_re   (1'b1),
      .i_raddr(idx_r[WDATA_COPY]),
      .o_rdata(live.wdata)
  );

  // Entry files
  mly_ftab_desc u_desc (
      .i_clk     (i_clk),
      .i_req_we  (i_wr.req_desc_we),
      .i_req_idx (i_wr.req_desc_idx),
      .i_req_desc(i_wr.req_desc),
      .i_wb_we   (i_wr.wb_desc_we),
      .i_wb_idx  (i_wr.wb_desc_idx),
      .i_wb_desc (i_wr.wb_desc),
      .i_re      (1'b1),
      .i_raddr   (idx_r[FILE_COPY]),
      .o_desc    (live.desc)
  );

  mly_ftab_rf #(
      .WIDTH(TAB_WAYS + 1),
      .DEPTH(TABLE_ENTRIES)
  ) u_bad (
      .i_clk  (i_clk),
      .i_we   (i_wr.bad_we),
      .i_waddr(i_wr.bad_idx),
      .i_wdata({i_wr.marked, i_wr.bad}),
      .i_re   (1'b1),
      .i_raddr(idx_r[FILE_COPY][TABLE_IDX_W-1:0]),
      .o_rdata({live.marked, live.bad})
  );

  mly_ftab_rf #(
      .WIDTH(TAB_WAYS),
      .DEPTH(TABLE_ENTRIES)
  ) u_mask (
      .i_clk  (i_clk),
      .i_we   (i_wr.mask_we),
      .i_waddr(i_wr.mask_idx),
      .i_wdata(i_wr.mask),
      .i_re   (1'b1),
      .i_raddr(idx_r[FILE_COPY][TABLE_IDX_W-1:0]),
      .o_rdata(live.mask)
  );

  mly_ftab_rf #(
      .WIDTH($bits(ft_dep_t)),
      .DEPTH(TABLE_ENTRIES)
  ) u_dep (
      .i_clk  (i_clk),
      .i_we   (i_wr.dep_we),
      .i_waddr(i_wr.dep_idx),
      .i_wdata(i_wr.dep),
      .i_re   (1'b1),
      .i_raddr(idx_r[FILE_COPY][TABLE_IDX_W-1:0]),
      .o_rdata(live.dep)
  );

  // Fields of stage 1: read at the edge it moved in, then kept. No file or RAM is written for an
  // entry while it is in stage 1.
  assign now = fresh_r ? live : held_r;
  assign o_sum = now.sums;
  assign o_key = now.key;
  assign o_seen = now.seen;
  assign o_wr_state = now.wr_state;
  assign o_wdata = now.wdata;
  assign o_desc = now.desc;
  assign o_bad = now.bad;
  assign o_marked = now.marked;
  assign o_mask = now.mask;
  assign o_dep = now.dep;

endmodule
