// Packet store: frames from both inputs in 64-byte cells, one bank per direction. A frame's cells are
// linked in order as the parser writes them, a reader streams a run of beats of one frame by
// following the links one cell per cycle, and a free walks the links back onto the bank's free list.
module mly_pstore
  import mly_pkg::*;
#(
    parameter int unsigned NUM_FREE = 5,
    parameter int unsigned NUM_RD   = 1
) (
    input  logic                                     i_clk,
    input  logic                                     i_rst_n,
    // Parser writes, one bank each
    input  logic       [         1:0]                i_wr_valid,
    output logic       [         1:0]                o_wr_ready,
    input  ps_wr_t     [         1:0]                i_wr,
    output logic       [         1:0][PS_CELL_W-1:0] o_wr_cell,
    // Reads, taking turns per request; the answer goes to the reader whose valid is set
    input  logic       [  NUM_RD-1:0]                i_rd_valid,
    output logic       [  NUM_RD-1:0]                o_rd_ready,
    input  ps_rd_req_t [  NUM_RD-1:0]                i_rd,
    output logic       [  NUM_RD-1:0]                o_rsp_valid,
    output ps_rd_rsp_t                               o_rsp,
    // Frees
    input  logic       [NUM_FREE-1:0]                i_free_valid,
    output logic       [NUM_FREE-1:0]                o_free_ready,
    input  ps_free_t   [NUM_FREE-1:0]                i_free,
    // Free cells per bank
    output logic       [         1:0][PS_CELL_W-1:0] o_free_cells
);

  localparam int unsigned IDX_W = PS_CELL_W - 1;
  localparam int unsigned LINK_W = IDX_W;
  localparam int unsigned FREE_CNT_W = $clog2(PS_BANK_CELLS + 3);
  localparam int unsigned HEAD_DEPTH = 4;
  localparam int unsigned RD_IDX_W = (NUM_RD > 1) ? $clog2(NUM_RD) : 1;
  // The data RAM drives its 32 tiles from registered copies of its inputs
  localparam int unsigned DATA_LATENCY = 3;

  typedef logic [IDX_W-1:0] idx_t;

  // Read request register and state
  logic rd_active_r;
  logic rd_first_r;
  logic rd_bank_r;
  idx_t rd_head_r;
  logic [4:0] rd_skip_r;
  logic [5:0] rd_left_r;
  logic [7:0] rd_tag_r;
  logic rd_issue;
  logic rd_output;
  logic rd_done;
  idx_t rd_cell;
  logic [DATA_LATENCY-1:0] rsp_valid_r;
  logic [DATA_LATENCY-1:0] rsp_last_r;
  logic [DATA_LATENCY-1:0] rsp_bank_r;
  logic [DATA_LATENCY-1:0][7:0] rsp_tag_r;
  logic [RD_IDX_W-1:0] rd_reader_r;
  logic [DATA_LATENCY-1:0][RD_IDX_W-1:0] rsp_reader_r;

  // Per-bank read data
  logic [1:0][DATA_W-1:0] bank_rdata;
  logic [1:0][LINK_W-1:0] bank_rd_link;

  // Free requests, queued per source so that the ready never depends on the valid
  logic [NUM_FREE-1:0] src_valid;
  logic [NUM_FREE-1:0] src_pop;
  ps_free_t [NUM_FREE-1:0] src_head;
  logic [1:0][NUM_FREE-1:0] free_req;
  logic [1:0][NUM_FREE-1:0] free_grant;
  logic [1:0] head_ready;

  for (genvar s = 0; s < NUM_FREE; s++) begin : g_free_src
    mly_fifo #(
        .WIDTH(PS_CELL_W),
        .DEPTH(2)
    ) u_src (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(i_free_valid[s]),
        .o_ready(o_free_ready[s]),
        .i_data (i_free[s]),
        .o_valid(src_valid[s]),
        .i_ready(src_pop[s]),
        .o_data (src_head[s]),
        .o_count()
    );

    assign free_req[0][s] = src_valid[s] && !src_head[s][IDX_W];
    assign free_req[1][s] = src_valid[s] && src_head[s][IDX_W];
    assign src_pop[s] = (free_grant[0][s] && head_ready[0]) || (free_grant[1][s] && head_ready[1]);
  end

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    // Allocation: recycled cells first, then cells never used since reset
    logic alloc_fifo_valid;
    idx_t alloc_fifo_cell;
    logic alloc_fifo_pop;
    logic [FREE_CNT_W-1:0] alloc_fifo_count;
    logic [IDX_W:0] fresh_r;
    logic fresh_left;
    idx_t alloc_cell;
    logic write;
    idx_t prev_cell_r;
    logic in_frame_r;

    assign fresh_left = (32'(fresh_r) < PS_BANK_CELLS);
    assign alloc_cell = alloc_fifo_valid ? alloc_fifo_cell : fresh_r[IDX_W-1:0];
    assign o_wr_ready[bank] = i_rst_n && (alloc_fifo_valid || fresh_left);
    assign o_wr_cell[bank] = {1'(bank), alloc_cell};
    assign write = i_wr_valid[bank] && o_wr_ready[bank];
    assign alloc_fifo_pop = write && alloc_fifo_valid;
    assign o_free_cells[bank] = alloc_fifo_count + ((IDX_W + 1)'(PS_BANK_CELLS) - fresh_r);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        fresh_r <= '0;
        in_frame_r <= 1'b0;
      end else if (write) begin
        if (!alloc_fifo_valid) begin
          fresh_r <= fresh_r + 1'b1;
        end
        in_frame_r <= !i_wr[bank].eop;
      end
    end

    always_ff @(posedge i_clk) begin
      if (write) begin
        prev_cell_r <= alloc_cell;
      end
    end

    // Link of the previous beat of the frame, written when the next beat arrives
    logic link_we;

    assign link_we = write && !i_wr[bank].sop && in_frame_r;

    // Data, one cell per beat
    mly_ram_1r1w #(
        .WIDTH(DATA_W),
        .DEPTH(PS_BANK_CELLS),
        .READ_LATENCY(DATA_LATENCY)
    ) u_data (
        .i_clk  (i_clk),
        .i_we   (write),
        .i_waddr(alloc_cell),
        .i_wdata(i_wr[bank].data),
        .i_re   (rd_output && (rd_bank_r == 1'(bank))),
        .i_raddr(rd_cell),
        .o_rdata(bank_rdata[bank])
    );

    // Links for the reader
    mly_ram_1r1w #(
        .WIDTH(LINK_W),
        .DEPTH(PS_BANK_CELLS)
    ) u_rd_link (
        .i_clk  (i_clk),
        .i_we   (link_we),
        .i_waddr(prev_cell_r),
        .i_wdata(alloc_cell),
        .i_re   (rd_issue && (rd_bank_r == 1'(bank))),
        .i_raddr(rd_cell),
        .o_rdata(bank_rd_link[bank])
    );

    // Heads of frames to free
    logic head_valid;
    logic head_pop;
    idx_t head_cell;
    logic [NUM_FREE-1:0] grant;
    logic [$clog2(NUM_FREE)-1:0] grant_index;
    logic grant_valid;

    mly_rr_arb #(
        .N(NUM_FREE)
    ) u_free_arb (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_req    (free_req[bank]),
        .i_advance(head_ready[bank]),
        .o_grant  (grant),
        .o_index  (grant_index),
        .o_valid  (grant_valid)
    );

    assign free_grant[bank] = grant;

    mly_fifo #(
        .WIDTH(IDX_W),
        .DEPTH(HEAD_DEPTH)
    ) u_heads (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(grant_valid),
        .o_ready(head_ready[bank]),
        .i_data (src_head[grant_index][IDX_W-1:0]),
        .o_valid(head_valid),
        .i_ready(head_pop),
        .o_data (head_cell),
        .o_count()
    );

    // Free walk, one cell per cycle: the link and end mark of the cell freed last decide the next
    logic walk_busy_r;
    logic [LINK_W-1:0] walk_link;
    logic walk_eop;
    logic walk_more;
    logic walk_push;
    idx_t walk_cell;
    logic alloc_fifo_ready;

    assign walk_more = walk_busy_r && !walk_eop;
    assign head_pop  = !walk_more && head_valid && alloc_fifo_ready;
    assign walk_push = (walk_more && alloc_fifo_ready) || head_pop;
    assign walk_cell = walk_more ? walk_link : head_cell;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        walk_busy_r <= 1'b0;
      end else if (walk_push) begin
        walk_busy_r <= 1'b1;
      end else if (!walk_more) begin
        walk_busy_r <= 1'b0;
      end
    end

    // The link RAM keeps its output while no cell is pushed, so a stalled walk resumes where it was
    logic walk_re;

    assign walk_re = walk_push;

    mly_ram_1r1w #(
        .WIDTH(LINK_W),
        .DEPTH(PS_BANK_CELLS)
    ) u_free_link (
        .i_clk  (i_clk),
        .i_we   (link_we),
        .i_waddr(prev_cell_r),
        .i_wdata(alloc_cell),
        .i_re   (walk_re),
        .i_raddr(walk_cell),
        .o_rdata(walk_link)
    );

    // End-of-frame mark of every cell, written with its data
    mly_ram_1r1w #(
        .WIDTH(1),
        .DEPTH(PS_BANK_CELLS)
    ) u_free_eop (
        .i_clk  (i_clk),
        .i_we   (write),
        .i_waddr(alloc_cell),
        .i_wdata(i_wr[bank].eop),
        .i_re   (walk_re),
        .i_raddr(walk_cell),
        .o_rdata(walk_eop)
    );

    // Recycled cells
    mly_fifo_ram #(
        .WIDTH(IDX_W),
        .DEPTH(PS_BANK_CELLS)
    ) u_alloc (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(walk_push),
        .o_ready(alloc_fifo_ready),
        .i_data (walk_cell),
        .o_valid(alloc_fifo_valid),
        .i_ready(alloc_fifo_pop),
        .o_data (alloc_fifo_cell),
        .o_count(alloc_fifo_count)
    );

`ifndef SYNTHESIS
    // A freed cell was allocated before and is not already free
    logic [PS_BANK_CELLS-1:0] cell_free_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        cell_free_r <= '0;
      end else begin
        if (walk_push) cell_free_r[walk_cell] <= 1'b1;
        if (write) cell_free_r[alloc_cell] <= 1'b0;
      end
    end

    a_no_double_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      walk_push |-> !cell_free_r[walk_cell] && (32'(walk_cell) < 32'(fresh_r)));
    a_alloc_was_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      write && alloc_fifo_valid |-> cell_free_r[alloc_cell]);
    a_first_beat_sop :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      write |-> (i_wr[bank].sop == !in_frame_r));
`endif
  end

  // Reader: skip to the first beat, then one beat per cycle
  ps_rd_req_t [NUM_RD-1:0] rd_head;
  logic [NUM_RD-1:0] rd_head_valid;
  logic [NUM_RD-1:0] rd_grant;
  logic [RD_IDX_W-1:0] rd_index;
  ps_rd_req_t rd_req;
  logic rd_req_valid;
  logic rd_start;

  for (genvar reader = 0; reader < NUM_RD; reader++) begin : g_reader
    mly_fifo #(
        .WIDTH($bits(ps_rd_req_t)),
        .DEPTH(2)
    ) u_rd_req (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(i_rd_valid[reader]),
        .o_ready(o_rd_ready[reader]),
        .i_data (i_rd[reader]),
        .o_valid(rd_head_valid[reader]),
        .i_ready(rd_start && rd_grant[reader]),
        .o_data (rd_head[reader]),
        .o_count()
    );
  end

  if (NUM_RD > 1) begin : g_rd_arb
    mly_rr_arb #(
        .N(NUM_RD)
    ) u_rd_arb (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_req    (rd_head_valid),
        .i_advance(rd_start),
        .o_grant  (rd_grant),
        .o_index  (rd_index),
        .o_valid  (rd_req_valid)
    );
  end else begin : g_rd_one
    assign rd_grant = rd_head_valid;
    assign rd_index = '0;
    assign rd_req_valid = rd_head_valid[0];
  end

  assign rd_req = rd_head[rd_index];

  assign rd_start = rd_req_valid && (!rd_active_r || rd_done);
  assign rd_issue = rd_active_r;
  assign rd_output = rd_active_r && (rd_skip_r == '0);
  assign rd_done = rd_output && (rd_left_r == 6'd1);
  assign rd_cell = rd_first_r ? rd_head_r : bank_rd_link[rd_bank_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_active_r <= 1'b0;
      rd_first_r  <= 1'b0;
    end else if (rd_start) begin
      rd_active_r <= 1'b1;
      rd_first_r  <= 1'b1;
    end else begin
      if (rd_done) rd_active_r <= 1'b0;
      if (rd_issue) rd_first_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_start) begin
      rd_bank_r <= rd_req.store_cell[IDX_W];
      rd_head_r <= rd_req.store_cell[IDX_W-1:0];
      rd_skip_r <= rd_req.first_beat;
      rd_left_r <= rd_req.beats;
      rd_tag_r <= rd_req.tag;
      rd_reader_r <= rd_index;
    end else if (rd_issue) begin
      if (rd_skip_r != '0) begin
        rd_skip_r <= rd_skip_r - 1'b1;
      end else begin
        rd_left_r <= rd_left_r - 1'b1;
      end
    end
  end

  // Response when the data read returns
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_valid_r <= '0;
    end else begin
      rsp_valid_r <= {rsp_valid_r[DATA_LATENCY-2:0], rd_output};
    end
  end

  always_ff @(posedge i_clk) begin
    rsp_last_r <= {rsp_last_r[DATA_LATENCY-2:0], rd_done};
    rsp_bank_r <= {rsp_bank_r[DATA_LATENCY-2:0], rd_bank_r};
    rsp_tag_r <= {rsp_tag_r[DATA_LATENCY-2:0], rd_tag_r};
    rsp_reader_r <= {rsp_reader_r[DATA_LATENCY-2:0], rd_reader_r};
  end

  always_comb begin
    o_rsp_valid = '0;
    o_rsp_valid[rsp_reader_r[DATA_LATENCY-1]] = rsp_valid_r[DATA_LATENCY-1];
  end

  assign o_rsp.data = bank_rdata[rsp_bank_r[DATA_LATENCY-1]];
  assign o_rsp.last = rsp_last_r[DATA_LATENCY-1];
  assign o_rsp.tag  = rsp_tag_r[DATA_LATENCY-1];

`ifndef SYNTHESIS
  a_rd_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_start |-> rd_req.beats != '0);
  a_free_ready_one_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (free_grant[0] & free_grant[1]) == '0);

  // Free and allocated cells add up to the bank, so no cell is lost or counted twice
  for (genvar bank = 0; bank < 2; bank++) begin : g_cell_count
    logic [IDX_W:0] allocated_count;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        allocated_count <= '0;
      end else begin
        allocated_count <= allocated_count + (IDX_W + 1)'(g_bank[bank].write) -
            (IDX_W + 1)'(g_bank[bank].walk_push);
      end
    end

    a_cells_kept :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(o_free_cells[bank]) + 32'(allocated_count) == PS_BANK_CELLS);
  end
`endif

endmodule
