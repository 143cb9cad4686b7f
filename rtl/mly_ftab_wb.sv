// Flow table write-back lane. Write-backs have their own queue, their own 256 tracking entries and
// their own completion, so a lookup and a write-back can be taken in the same cycle. A write-back
// whose bucket is idle is written at once, and one whose bucket is busy parks behind the bucket's
// youngest entry like any other request. Write responses that need nothing but an answer and a
// free are finished here, and the rare ones with an error, a bad place or a waiting lookup are
// handed to the main completion stage.
/* verilator lint_off PINCONNECTEMPTY */
// Unused FIFO counts and arbiter outputs are left open
module mly_ftab_wb
  import mly_pkg::*;
  import mly_ftab_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  bucket_t                       i_bucket_mask,
    input  logic                          i_init_busy,
    // Write-back channel
    input  logic                          i_wb_valid,
    output logic                          o_wb_ready,
    input  ftab_req_t                     i_wb,
    // Tracking entries
    /* verilator lint_off UNUSEDSIGNAL */
    // Each reader looks at some of the entry flags
    input  ft_state_t                     i_state,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      [   FT_ENTRIES-1:0] i_freeing,
    // The request lane: its allocation in this cycle, and the requests taken that wait for one
    input  logic                          i_req_alloc,
    input  logic      [TABLE_ENTRIES-1:0] i_req_alloc_onehot,
    input  bucket_t                       i_req_alloc_bucket,
    input  older_t                        i_older,
    input  logic                          i_req_left,
    input  logic      [              2:0] i_req_wait_valid,
    input  bucket_t   [              2:0] i_req_wait_bucket,
    // Write-backs taken that wait for an entry, oldest first
    output logic                          o_left,
    output logic      [              1:0] o_place_valid,
    output bucket_t   [              1:0] o_place_bucket,
    // Allocation, every cycle W1 holds a write-back
    output logic                          o_alloc,
    output ft_idx_t                       o_alloc_idx,
    output logic      [TABLE_ENTRIES-1:0] o_alloc_onehot,
    output logic                          o_alloc_park,
    output ft_idx_t                       o_alloc_tail,
    output ftab_req_t                     o_alloc_req,
    output ft_desc_t                      o_alloc_desc,
    output logic                          o_alloc_place_bad,
    output bucket_t                       o_bad_query,
    input  logic      [     TAB_WAYS-1:0] i_bad_query,
    // Record writes, per port
    output logic      [              1:0] o_job_valid,
    input  logic      [              1:0] i_job_ready,
    output wr_job_t   [              1:0] o_job,
    // Write responses of write-back entries
    input  logic      [              1:0] i_b_take,
    input  ft_idx_t   [              1:0] i_b_id,
    output logic      [              1:0] o_b_room,
    // Answers, and entries handed to the main completion
    output logic                          o_rsp_valid,
    input  logic                          i_rsp_ready,
    output ftab_rsp_t                     o_rsp,
    output logic                          o_handoff_valid,
    input  logic                          i_handoff_ready,
    output ft_idx_t                       o_handoff_idx,
    // Frees: the main completion's write-back frees come first
    input  logic                          i_main_free,
    input  ft_idx_t                       i_main_free_idx,
    output logic                          o_free,
    output ft_idx_t                       o_free_idx
);

  localparam int unsigned JOB_DEPTH = 4;
  localparam int unsigned JOB_CNT_W = $clog2(JOB_DEPTH + 1);
  localparam int unsigned FREE_CNT_W = TABLE_IDX_W + 2;
  localparam int unsigned B_DEPTH = 4;

  // Write-back queue
  logic queue_ready;
  logic head_valid;
  logic head_pop;
  ftab_req_t wb_in;
  ftab_req_t head;
  older_t head_older;

  always_comb begin
    wb_in = i_wb;
    wb_in.bucket = i_wb.bucket & i_bucket_mask;
  end

  mly_ftab_inq u_queue (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_valid       (i_wb_valid && o_wb_ready),
      .o_ready       (queue_ready),
      .i_req         (wb_in),
      .i_older       (i_older),
      .i_other_left  (i_req_left),
      .o_valid       (head_valid),
      .i_pop         (head_pop),
      .o_req         (head),
      .o_place_valid (o_place_valid),
      .o_older       (head_older),
      .o_place_bucket(o_place_bucket)
  );

  assign o_wb_ready = i_rst_n && queue_ready && !i_init_busy;

  // Free write-back entries
  logic free_avail;
  table_idx_t free_next;
  logic [FREE_CNT_W-1:0] free_count;
  logic free_push;
  table_idx_t free_push_idx;

  mly_ftab_free u_free (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .o_valid   (free_avail),
      .o_idx     (free_next),
      .o_onehot  (o_alloc_onehot),
      .i_take    (o_alloc),
      .i_free    (free_push),
      .i_free_idx(free_push_idx),
      .o_count   (free_count)
  );

  // W0: compare with every entry in flight and with both lanes' allocations in this cycle
  bucket_t w0_bucket;
  logic [FT_ENTRIES-1:0] w0_match;
  logic [1:0][JOB_CNT_W-1:0] job_count;
  logic [1:0] job_push;
  logic w0_room;
  logic w0_block;
  logic w0_go;

  assign w0_bucket = head.bucket;

  always_comb begin
    for (int e = 0; e < FT_ENTRIES; e++) begin
      w0_match[e] = i_state.busy[e] && (i_state.bucket[e] == w0_bucket);
    end
    if (i_req_alloc && i_req_alloc_bucket == w0_bucket) begin
      w0_match[TABLE_ENTRIES-1:0] = w0_match[TABLE_ENTRIES-1:0] | i_req_alloc_onehot;
    end
    if (o_alloc && o_alloc_req.bucket == w0_bucket) begin
      w0_match[FT_ENTRIES-1:TABLE_ENTRIES] = w0_match[FT_ENTRIES-1:TABLE_ENTRIES] | o_alloc_onehot;
    end
  end

  // W1 never waits, so W0 moves only with an entry and a job place certain. A request of the
  // bucket that came earlier and still waits for its entry goes first.
  assign w0_room = (free_count > FREE_CNT_W'(o_alloc)) &&
      (32'(job_count[head.way[1]]) + 32'(job_push[head.way[1]]) < JOB_DEPTH);

  // Waiting requests in arrival order: I1, then the two queue places
  always_comb begin
    int unsigned position;
    w0_block = 1'b0;
    position = 0;
    for (int k = 0; k < 3; k++) begin
      if (i_req_wait_valid[k]) begin
        if (i_req_wait_bucket[k] == w0_bucket && position < 32'(head_older)) begin
          w0_block = 1'b1;
        end
        position++;
      end
    end
  end

  assign w0_go = head_valid && w0_room && !w0_block;
  assign head_pop = w0_go;
  assign o_left = w0_go;

  // W1: park behind the bucket's youngest entry, or write now
  logic w1_valid_r;
  ftab_req_t w1_req_r;
  logic [FT_ENTRIES-1:0] w1_match_r;
  logic [FT_ENTRIES-1:0] w1_live;
  logic [FT_ENTRIES-1:0] w1_tail;
  ft_idx_t tail_idx;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w1_valid_r <= 1'b0;
    end else begin
      w1_valid_r <= w0_go;
    end
  end

  always_ff @(posedge i_clk) begin
    if (w0_go) begin
      w1_req_r   <= head;
      w1_match_r <= w0_match;
    end
  end

  assign w1_live = w1_match_r & i_state.busy & ~i_freeing;
  assign w1_tail = w1_live & ~i_state.dep_valid & ~i_state.next_valid;

  always_comb begin
    tail_idx = '0;
    for (int e = 0; e < FT_ENTRIES; e++) begin
      if (w1_tail[e]) begin
        tail_idx = tail_idx | ft_idx_t'(e);
      end
    end
  end

  assign o_alloc = w1_valid_r;
  assign o_alloc_idx = {1'b1, free_next};
  assign o_alloc_park = (w1_live != '0);
  assign o_alloc_tail = tail_idx;
  assign o_alloc_req = w1_req_r;
  assign o_alloc_place_bad = i_bad_query[w1_req_r.way];
  assign o_bad_query = w1_req_r.bucket;

  always_comb begin
    o_alloc_desc = '0;
    o_alloc_desc.op = FOP_WRITE;
    o_alloc_desc.tag = w1_req_r.tag;
    o_alloc_desc.bucket = w1_req_r.bucket;
    o_alloc_desc.home = w1_req_r.home_way;
    o_alloc_desc.way = w1_req_r.way;
  end

  // Record writes; the top word is written only at a bad place, which may hold an older record
  for (genvar q = 0; q < 2; q++) begin : g_job
    wr_job_t job;

    assign job = record_job(o_alloc_idx, w1_req_r.bucket, w1_req_r.way, w1_req_r.rec,
                            o_alloc_place_bad);

    assign job_push[q] = w1_valid_r && !o_alloc_park && (w1_req_r.way[1] == q[0]);

    mly_fifo #(
        .WIDTH($bits(wr_job_t)),
        .DEPTH(JOB_DEPTH)
    ) u_job (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(job_push[q]),
        .o_ready(),
        .i_data (job),
        .o_valid(o_job_valid[q]),
        .i_ready(i_job_ready[q]),
        .o_data (o_job[q]),
        .o_count(job_count[q])
    );
  end

  // Write responses, one queue per port
  logic [1:0] b_valid;
  table_idx_t [1:0] b_head;
  logic [1:0] b_grant;
  logic b_any;
  logic f1_load;

  for (genvar q = 0; q < 2; q++) begin : g_b
    mly_fifo #(
        .WIDTH(TABLE_IDX_W),
        .DEPTH(B_DEPTH)
    ) u_b (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(i_b_take[q]),
        .o_ready(o_b_room[q]),
        .i_data (i_b_id[q][TABLE_IDX_W-1:0]),
        .o_valid(b_valid[q]),
        .i_ready(f1_load && b_grant[q]),
        .o_data (b_head[q]),
        .o_count()
    );
  end

  mly_rr_arb #(
      .N(2)
  ) u_b_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (b_valid),
      .i_advance(f1_load && b_any),
      .o_grant  (b_grant),
      .o_index  (),
      .o_valid  (b_any)
  );

  // F1: answer and free, or hand over
  logic f1_valid_r;
  ft_idx_t f1_idx_r;
  logic f1_handoff;
  logic f1_fire;

  assign f1_load = !f1_valid_r || f1_fire;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      f1_valid_r <= 1'b0;
    end else if (f1_load) begin
      f1_valid_r <= b_any;
    end
  end

  ft_idx_t  f1_idx_next;
  /* verilator lint_off UNUSEDSIGNAL */
  // An answer to a write-back needs only the tag and bucket
  ft_desc_t f1_desc;
  /* verilator lint_on UNUSEDSIGNAL */

  assign f1_idx_next = (f1_load && b_any) ? {1'b1, b_grant[1] ? b_head[1] : b_head[0]} : f1_idx_r;

  always_ff @(posedge i_clk) begin
    f1_idx_r <= f1_idx_next;
  end

  mly_ftab_desc #(
      .REQ(1'b0)
  ) u_desc (
      .i_clk     (i_clk),
      .i_req_we  (1'b0),
      .i_req_idx ('0),
      .i_req_desc('0),
      .i_wb_we   (o_alloc),
      .i_wb_idx  (o_alloc_idx[TABLE_IDX_W-1:0]),
      .i_wb_desc (o_alloc_desc),
      .i_re      (1'b1),
      .i_raddr   (f1_idx_next),
      .o_desc    (f1_desc)
  );

  // A write sent to a bad place goes to the main completion, which clears the place
  assign f1_handoff = i_state.dep_valid[f1_idx_r] || i_state.wr_err[f1_idx_r] || i_state.place_bad[f1_idx_r];
  assign f1_fire = f1_valid_r && (f1_handoff ? i_handoff_ready : (i_rsp_ready && !i_main_free));

  always_comb begin
    o_rsp = '0;
    o_rsp.status = FST_DONE;
    o_rsp.op = FOP_WRITE;
    o_rsp.tag = f1_desc.tag;
    o_rsp.bucket = f1_desc.bucket;
  end

  assign o_rsp_valid = f1_valid_r && !f1_handoff && !i_main_free;
  assign o_handoff_valid = f1_valid_r && f1_handoff;
  assign o_handoff_idx = f1_idx_r;
  assign o_free = f1_fire && !f1_handoff;
  assign o_free_idx = f1_idx_r;

  assign free_push = i_main_free || o_free;
  assign free_push_idx = i_main_free ? i_main_free_idx[TABLE_IDX_W-1:0] : f1_idx_r[TABLE_IDX_W-1:0];

`ifndef SYNTHESIS
  a_alloc_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_alloc |-> free_avail);
  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_alloc |-> !i_state.busy[o_alloc_idx]);
  a_job_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (job_push & ~{32'(job_count[1]) < JOB_DEPTH, 32'(job_count[0]) < JOB_DEPTH}) == '0);
  a_park_tail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_alloc && o_alloc_park |-> $onehot(
      w1_tail
  ));
  a_b_write_back :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (!i_b_take[0] || i_b_id[0][TABLE_IDX_W]) && (!i_b_take[1] || i_b_id[1][TABLE_IDX_W]));
  a_free_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_free |-> i_state.busy[o_free_idx]);
  a_main_free_table :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_main_free |-> i_main_free_idx[TABLE_IDX_W]);
  a_rsp_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wb_valid |-> i_wb.op == FOP_WRITE);
`endif

endmodule
