// The flow table serves the context manager from the two table ports, with one tracking entry
// per AXI ID so that up to 256 operations are in flight. Each request is checked against the
// buckets in flight, reads the bucket's hint bits and sends only the reads it needs. Read data is
// compared per way on return, and a completion pipeline answers or starts the next phase.
/* verilator lint_off PINCONNECTEMPTY */
// Unused FIFO counts and arbiter outputs are left open
module mly_ftab
  import mly_pkg::*;
  import mly_ftab_pkg::*;
#(
    parameter int unsigned LOG2_MAX = TAB_LOG2_MAX
) (
    input  logic            i_clk,
    input  logic            i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the table size is used here
    input  cfg_t            i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    // Requests and responses
    input  logic            i_req_valid,
    output logic            o_req_ready,
    input  ftab_req_t       i_req,
    output logic            o_rsp_valid,
    input  logic            i_rsp_ready,
    output ftab_rsp_t       o_rsp,
    // Write-backs and their answers
    input  logic            i_wb_valid,
    output logic            o_wb_ready,
    input  ftab_req_t       i_wb,
    output logic            o_wb_rsp_valid,
    input  logic            i_wb_rsp_ready,
    output ftab_rsp_t       o_wb_rsp,
    // Table ports, index is the port
    output logic      [1:0] o_aw_valid,
    input  logic      [1:0] i_aw_ready,
    output axi_a_t    [1:0] o_aw,
    output logic      [1:0] o_w_valid,
    input  logic      [1:0] i_w_ready,
    output axi_w_t    [1:0] o_w,
    input  logic      [1:0] i_b_valid,
    output logic      [1:0] o_b_ready,
    input  axi_b_t    [1:0] i_b,
    output logic      [1:0] o_ar_valid,
    input  logic      [1:0] i_ar_ready,
    output axi_a_t    [1:0] o_ar,
    input  logic      [1:0] i_r_valid,
    output logic      [1:0] o_r_ready,
    input  axi_r_t    [1:0] i_r,
    // Table initialization
    input  logic            i_init_start,
    output logic            o_init_busy,
    output logic            o_init_done,
    // Memory-error events, and a place that found the bad-place table full since initialization
    output logic            o_evt_valid,
    input  logic            i_evt_ready,
    output event_t          o_evt,
    output logic            o_bad_full,
    output cnt_inc_t        o_cnt_inc
);

  localparam int unsigned INIT_CNT_W = LOG2_MAX + 1;
  localparam int unsigned FRESH_W = TABLE_IDX_W + 1;
  localparam int unsigned EV_SRC = 6;
  localparam int unsigned FREE_CNT_W = TABLE_IDX_W + 2;
  localparam int unsigned WAKE_WAIT_MAX = 8;
  localparam int unsigned OUTSTANDING_W = FT_IDX_W + 2;

  // The layout of the top record byte is what lets writes and deletes keep the displaced bit
  if (REC_PAD_W < 1 || (FLOW_REC_BODY_W - 1 - GEN_W) > (REC_W - 8)) begin : g_layout_check
    $error("mly_ftab: top record byte must hold only pad, valid and generation bits");
  end

  // Tracking entries
  logic [FT_ENTRIES-1:0] busy_r;
  logic [FT_ENTRIES-1:0] init_r;
  logic [FT_ENTRIES-1:0] wr_class_r;
  logic [FT_ENTRIES-1:0] wb_wait_r;
  logic [FT_ENTRIES-1:0] dep_valid_r;
  logic [FT_ENTRIES-1:0] park_r;
  logic [FT_ENTRIES-1:0] next_valid_r;
  logic [FT_ENTRIES-1:0] hit_r;
  logic [FT_ENTRIES-1:0] rd_err_r;
  logic [FT_ENTRIES-1:0] wr_err_r;
  logic [FT_ENTRIES-1:0][1:0] err_port_r;
  logic [FT_ENTRIES-1:0] wphase_r;
  logic [FT_ENTRIES-1:0] disp_r;
  ftab_op_e [FT_ENTRIES-1:0] op_r;
  logic [FT_ENTRIES-1:0][TM_W-1:0] tag_r;
  bucket_t [FT_ENTRIES-1:0] bucket_r;
  way_t [FT_ENTRIES-1:0] home_r;
  way_t [FT_ENTRIES-1:0] way_r;
  ft_idx_t [FT_ENTRIES-1:0] dep_idx_r;
  ft_idx_t [FT_ENTRIES-1:0] next_idx_r;
  logic [FT_ENTRIES-1:0][GEN_W-1:0] gen_r;
  logic [FT_ENTRIES-1:0][1:0] hint_mask_r;
  logic [FT_ENTRIES-1:0][1:0] hint_value_r;
  logic [FT_ENTRIES-1:0][TAB_WAYS-1:0] rd_mask_r;
  logic [FT_ENTRIES-1:0][TAB_WAYS-1:0] bad_r;
  logic [1:0][FT_ENTRIES-1:0] rd_pend_r;
  logic [1:0][FT_ENTRIES-1:0] wr_pend_r;
  logic [1:0][FT_ENTRIES-1:0] rd_pair_r;
  logic [1:0][FT_ENTRIES-1:0] rd_sel_r;

  // Configured size
  logic [4:0] log2_eff;
  bucket_t bucket_mask;

  always_comb begin
    log2_eff = i_cfg.table_log2;
    if (log2_eff < 5'(TAB_LOG2_MIN)) begin
      log2_eff = 5'(TAB_LOG2_MIN);
    end else if (log2_eff > 5'(LOG2_MAX)) begin
      log2_eff = 5'(LOG2_MAX);
    end
    bucket_mask = bucket_t'((64'(1) << log2_eff) - 1);
  end

  // Arrival order over both lanes: each waiting operation counts the earlier ones of the other
  // lane that still wait for an entry. A write-back taken with a request counts as the earlier.
  logic [1:0] wb_place_valid;
  bucket_t [1:0] wb_place_bucket;
  logic [1:0] req_place_valid;
  bucket_t [1:0] req_place_bucket;
  older_t req_head_older;
  logic i1_waiting;
  logic req_left;
  logic wb_left;
  older_t req_older;
  older_t wb_older;

  assign req_older = older_t'($countones(
      wb_place_valid
  )) - older_t'(wb_left) + older_t'(i_wb_valid && o_wb_ready);
  assign wb_older = older_t'($countones(
      req_place_valid
  )) + older_t'(i1_waiting) - older_t'(req_left);

  // Request queue
  logic req_fifo_ready;
  logic req_head_valid;
  logic req_head_pop;
  ftab_req_t req_in;
  ftab_req_t req_head;

  always_comb begin
    req_in = i_req;
    req_in.bucket = i_req.bucket & bucket_mask;
  end

  mly_ftab_inq u_req (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_valid       (i_req_valid && o_req_ready),
      .o_ready       (req_fifo_ready),
      .i_req         (req_in),
      .i_older       (req_older),
      .i_other_left  (wb_left),
      .o_valid       (req_head_valid),
      .i_pop         (req_head_pop),
      .o_req         (req_head),
      .o_place_valid (req_place_valid),
      .o_older       (req_head_older),
      .o_place_bucket(req_place_bucket)
  );

  // Table initialization, one bucket per operation
  logic init_run_r;
  logic [INIT_CNT_W-1:0] init_next_r;
  logic [INIT_CNT_W-1:0] init_last_r;
  logic [INIT_CNT_W-1:0] init_out_r;
  logic init_done_r;
  logic init_take;
  logic init_alloc;
  logic init_retire;

  assign o_init_busy = init_run_r || (init_out_r != '0);
  assign o_init_done = init_done_r;
  assign o_req_ready = i_rst_n && req_fifo_ready && !o_init_busy;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_run_r  <= 1'b0;
      init_next_r <= '0;
      init_last_r <= '0;
      init_out_r  <= '0;
      init_done_r <= 1'b0;
    end else begin
      if (i_init_start && !o_init_busy) begin
        init_run_r  <= 1'b1;
        init_next_r <= '0;
        init_last_r <= INIT_CNT_W'((64'(1) << log2_eff) - 1);
        init_done_r <= 1'b0;
      end else if (init_take) begin
        init_next_r <= init_next_r + 1'b1;
        if (init_next_r == init_last_r) begin
          init_run_r <= 1'b0;
        end
      end
      init_out_r <= init_out_r + INIT_CNT_W'(init_alloc) - INIT_CNT_W'(init_retire);
      if (!init_run_r && init_out_r == INIT_CNT_W'(init_retire) && init_retire) begin
        init_done_r <= 1'b1;
      end
    end
  end

  // Stage I0, bucket compare against every entry in flight
  logic i0_valid;
  logic i0_resume;
  logic i0_new_ok;
  logic i0_wb_first;
  ft_op_t i0_op;
  logic [FT_ENTRIES-1:0] i0_match;
  logic i1_load;

  // Parked entries whose predecessor on the bucket has finished, one queue per completion path
  logic [1:0] wake_q_valid;
  logic [1:0] wake_q_ready;
  logic [1:0] wake_q_pop;
  ft_idx_t [1:0] wake_q_head;
  logic [1:0][FT_IDX_W:0] wake_q_count;
  logic wake_sel_r;
  logic wake_sel;
  logic wake_valid;
  logic wake_pop;
  ft_idx_t wake_head;

  // Stage I1, conflict decision and allocation
  logic i1_valid_r;
  logic i1_resume_r;
  ft_idx_t i1_idx_r;
  ft_op_t i1_op_r;
  logic [FT_ENTRIES-1:0] i1_match_r;
  logic [FT_ENTRIES-1:0] i1_freeing;
  logic [FT_ENTRIES-1:0] i1_live;
  logic [FT_ENTRIES-1:0] i1_attach;
  logic [FT_ENTRIES-1:0] i1_tail;
  logic i1_lookup;
  logic i1_defer;
  logic i1_park;
  logic i1_hint;
  logic i1_alloc;
  logic i1_go;
  ft_idx_t attach_idx;
  ft_idx_t tail_idx;
  ft_idx_t i1_idx;
  logic [TAB_WAYS-1:0] i1_bad;

  // Stage I2, hint bits and memory commands
  logic i2_valid_r;
  ft_op_t i2_op_r;
  ft_idx_t i2_idx_r;
  logic i2_defer_r;
  logic i2_park_r;
  logic i2_resume_r;
  logic i2_start;
  logic [TAB_WAYS-1:0] i2_bad_r;
  logic i2_load;
  logic i2_fire;
  logic [1:0] hint_bits;
  logic hint_rd_ready;
  logic hint_upd_ready;
  logic [TAB_WAYS-1:0] i2_mask;
  logic [1:0] i2_ar_need;
  axi_a_t [1:0] i2_ar;
  logic [1:0] i2_job_need;
  wr_job_t [1:0] i2_job;
  logic i2_key_we;

  // Free entries: fresh ones after reset, then returned ones
  logic [FRESH_W-1:0] fresh_r;
  logic fresh_avail;
  logic free_fifo_valid;
  table_idx_t free_fifo_head;
  logic free_avail;
  ft_idx_t alloc_idx;
  logic [TABLE_IDX_W:0] free_fifo_count;
  logic [FREE_CNT_W-1:0] free_count;

  // Completion outputs
  logic done_rsp_valid;
  ftab_rsp_t done_rsp;
  logic [1:0] done_ar_valid;
  axi_a_t [1:0] done_ar;
  logic done_job_valid;
  logic done_job_port;
  wr_job_t done_job;
  logic done_hint_valid;
  hint_upd_t done_hint;
  logic done_bad_valid;
  logic done_bad_set;
  ft_idx_t done_bad_idx;
  bucket_t done_bad_bucket;
  logic [TAB_WAYS-1:0] done_bad_ways;
  logic bad_overflow;
  logic done_merr_valid;
  flow_id_t done_merr_flow;
  logic [1:0] done_merr_port;
  logic done_merr_write;
  logic done_free;
  ft_idx_t done_free_idx;
  logic done_rd_set;
  ft_idx_t done_rd_idx;
  logic [1:0] done_rd_pend;
  logic [1:0] done_rd_pair;
  logic [1:0] done_rd_sel;
  logic [TAB_WAYS-1:0] done_rd_mask;
  logic done_wr_set;
  ft_idx_t done_wr_idx;
  logic [1:0] done_wr_pend;
  way_t done_wr_way;
  logic [GEN_W-1:0] done_wr_gen;
  logic done_wr_disp;
  logic [1:0] done_wr_hint_mask;
  logic [1:0] done_wr_hint_value;
  logic done_cnt_insert;
  logic done_cnt_rd_err;
  logic done_cnt_wr_err;

  // Write-back lane
  logic wb_alloc;
  ft_idx_t wb_alloc_idx;
  logic wb_alloc_park;
  ft_idx_t wb_alloc_tail;
  /* verilator lint_off UNUSEDSIGNAL */
  // A write-back's op and key are not kept
  ftab_req_t wb_alloc_req;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [TAB_WAYS-1:0] wb_alloc_bad;
  bucket_t wb_bad_query;
  logic [TAB_WAYS-1:0] wb_bad_ways;
  logic [1:0] wb_job_valid;
  logic [1:0] wb_job_ready;
  wr_job_t [1:0] wb_job;
  logic [1:0] wb_b_take;
  logic [1:0] wb_b_room;
  logic wb_rsp_valid;
  logic wb_rsp_ready;
  ftab_rsp_t wb_rsp;
  logic wb_handoff_valid;
  ft_idx_t wb_handoff_idx;
  logic wb_free;
  ft_idx_t wb_free_idx;
  logic done_free_wb;
  logic [FT_ENTRIES-1:0] freeing;

  // Port queues
  logic [1:0] ar_fifo_ready;
  logic [1:0] ar_push;
  axi_a_t [1:0] ar_push_data;
  logic [1:0] job_ready;
  logic [1:0] job_push;
  wr_job_t [1:0] job_push_data;

  // Read returns
  logic [1:0] rd_rsp_valid;
  logic [1:0] rd_rsp_grant;
  ftab_rsp_t [1:0] rd_rsp;
  logic [1:0] rd_fire;
  ft_idx_t [1:0] rd_idx;
  logic [1:0] rd_last;
  logic [1:0] rd_hit;
  logic [1:0] rd_err;
  logic [1:0] rd_sum_half;
  way_sum_t [1:0] rd_sum;

  // Completion events
  logic [EV_SRC-1:0] ev_push;
  ft_idx_t [EV_SRC-1:0] ev_push_idx;
  logic [EV_SRC-1:0] ev_ready;
  logic [EV_SRC-1:0] ev_valid;
  ft_idx_t [EV_SRC-1:0] ev_head;
  logic [EV_SRC-1:0] ev_grant;
  logic [$clog2(EV_SRC)-1:0] ev_sel;
  logic ev_any;
  logic ev_take;
  logic [1:0] b_take;

  // Responses
  logic [2:0] rsp_req;
  logic [2:0] rsp_grant;
  logic rsp_fifo_ready;
  logic rsp_push;
  ftab_rsp_t rsp_push_data;
  logic done_to_wb;
  logic done_grant;
  logic wb_fifo_ready;
  logic wb_push;

  // I0 source: a woken entry first, then initialization while it runs, then a new request. A new
  // operation enters I1 only when an entry is certain to be free for it, so that it never holds
  // I1 against the woken entries whose completion frees the entries it waits for.
  assign free_count = (fresh_avail ? FREE_CNT_W'(TABLE_ENTRIES - 32'(fresh_r)) : '0) +
      FREE_CNT_W'(free_fifo_count);
  assign i0_new_ok = free_count > FREE_CNT_W'(i1_go && i1_alloc);
  assign i0_resume = wake_valid;

  // A new request waits while a write-back that came no later than it waits on its bucket
  always_comb begin
    i0_wb_first = 1'b0;
    for (int k = 0; k < 2; k++) begin
      if (wb_place_valid[k] && wb_place_bucket[k] == req_head.bucket &&
          (k < int'(req_head_older))) begin
        i0_wb_first = 1'b1;
      end
    end
  end

  // Woken entries of the two queues take turns
  assign wake_sel   = wake_q_valid[1] && (!wake_q_valid[0] || !wake_sel_r);
  assign wake_valid = wake_q_valid != '0;
  assign wake_head  = wake_q_head[wake_sel];
  assign wake_q_pop = {wake_pop && wake_sel, wake_pop && !wake_sel};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wake_sel_r <= 1'b0;
    end else if (wake_pop) begin
      wake_sel_r <= wake_sel;
    end
  end

  always_comb begin
    i0_op = '0;
    if (i0_resume) begin
      i0_valid = 1'b1;
      i0_op.init = init_r[wake_head];
      i0_op.req.op = op_r[wake_head];
      i0_op.req.tag = tag_r[wake_head];
      i0_op.req.bucket = bucket_r[wake_head];
      i0_op.req.home_way = home_r[wake_head];
      i0_op.req.way = way_r[wake_head];
    end else if (init_run_r) begin
      i0_valid = i0_new_ok;
      i0_op.init = 1'b1;
      i0_op.req.bucket = bucket_t'(init_next_r);
    end else begin
      i0_valid  = req_head_valid && i0_new_ok && !i0_wb_first;
      i0_op.req = req_head;
    end
  end

  assign wake_pop = i0_resume && i1_load;
  assign init_take = !i0_resume && init_run_r && i0_new_ok && i1_load;
  assign req_head_pop = !i0_resume && !init_run_r && req_head_valid && i0_new_ok && !i0_wb_first &&
      i1_load;

  always_comb begin
    for (int e = 0; e < FT_ENTRIES; e++) begin
      i0_match[e] = busy_r[e] && (bucket_r[e] == i0_op.req.bucket);
    end
    // The entries taken in this cycle are not in the table yet
    if (i1_go && i1_alloc && i1_op_r.req.bucket == i0_op.req.bucket) begin
      i0_match[alloc_idx] = 1'b1;
    end
    if (wb_alloc && wb_alloc_req.bucket == i0_op.req.bucket) begin
      i0_match[wb_alloc_idx] = 1'b1;
    end
  end

  assign i1_load = !i1_valid_r || i1_go;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      i1_valid_r <= 1'b0;
    end else if (i1_load) begin
      i1_valid_r <= i0_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i1_load && i0_valid) begin
      i1_op_r <= i0_op;
      i1_match_r <= i0_match;
      i1_resume_r <= i0_resume;
      i1_idx_r <= wake_head;
    end
  end

  // I1: a lookup may wait on one write in flight, and every other request on a busy bucket parks
  // behind the last entry of that bucket. A woken entry goes on with the entry it holds.
  always_comb begin
    freeing = '0;
    if (done_free) begin
      freeing[done_free_idx] = 1'b1;
    end
    if (wb_free) begin
      freeing[wb_free_idx] = 1'b1;
    end
  end

  // An entry that is freed in this cycle can no longer wake a successor
  assign i1_freeing = freeing;
  assign i1_live = i1_match_r & busy_r & ~i1_freeing;
  assign i1_attach = i1_live & wr_class_r & wb_wait_r & ~dep_valid_r & ~next_valid_r;
  assign i1_tail = i1_live & ~dep_valid_r & ~next_valid_r;
  assign i1_lookup = !i1_op_r.init && (i1_op_r.req.op == FOP_LOOKUP);
  assign i1_defer = !i1_resume_r && i1_lookup && (i1_attach != '0) && (i1_live == i1_attach);
  assign i1_park = !i1_resume_r && !i1_defer && (i1_live != '0);
  assign i1_alloc = !i1_resume_r;
  assign i1_hint = !i1_op_r.init &&
      (i1_op_r.req.op == FOP_LOOKUP || i1_op_r.req.op == FOP_LOOKUP_INSERT);
  assign i1_go = i1_valid_r && (i1_resume_r || free_avail) &&
      (!i1_hint || i1_park || hint_rd_ready) && i2_load;
  assign i1_idx = i1_resume_r ? i1_idx_r : alloc_idx;

  always_comb begin
    attach_idx = '0;
    tail_idx   = '0;
    for (int e = 0; e < FT_ENTRIES; e++) begin
      if (i1_attach[e]) begin
        attach_idx = attach_idx | ft_idx_t'(e);
      end
      if (i1_tail[e]) begin
        tail_idx = tail_idx | ft_idx_t'(e);
      end
    end
  end

  assign fresh_avail = !fresh_r[TABLE_IDX_W];
  assign free_avail  = fresh_avail || free_fifo_valid;
  assign alloc_idx   = {1'b0, fresh_avail ? fresh_r[TABLE_IDX_W-1:0] : free_fifo_head};
  assign i1_waiting  = i1_valid_r && !i1_resume_r && !i1_op_r.init;
  assign req_left    = i1_waiting && i1_go;
  assign init_alloc  = i1_go && i1_alloc && i1_op_r.init;
  assign init_retire = done_free && init_r[done_free_idx];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fresh_r <= '0;
    end else if (i1_go && i1_alloc && fresh_avail) begin
      fresh_r <= fresh_r + 1'b1;
    end
  end

  assign done_free_wb = done_free && done_free_idx[TABLE_IDX_W];

  mly_fifo #(
      .WIDTH(TABLE_IDX_W),
      .DEPTH(TABLE_ENTRIES)
  ) u_free (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(done_free && !done_free_wb),
      .o_ready(),
      .i_data (done_free_idx[TABLE_IDX_W-1:0]),
      .o_valid(free_fifo_valid),
      .i_ready(i1_go && i1_alloc && !fresh_avail),
      .o_data (free_fifo_head),
      .o_count(free_fifo_count)
  );

  mly_ftab_hint #(
      .LOG2_MAX(LOG2_MAX)
  ) u_hint (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_rd_en    (i1_go && i1_hint && !i1_park),
      .i_rd_bucket(i1_op_r.req.bucket),
      .o_rd_ready (hint_rd_ready),
      .o_rd_bits  (hint_bits),
      .i_upd_valid(done_hint_valid),
      .o_upd_ready(hint_upd_ready),
      .i_upd      (done_hint)
  );

  // Bad places of the bucket; nothing else on the bucket is in flight unless this is a lookup
  // behind a write, whose outcome is copied into the lookup's entry when the write completes
  mly_ftab_bad u_bad (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_clear_all   (i_init_start && !o_init_busy),
      .i_query_bucket(i1_op_r.req.bucket),
      .o_query_bad   (i1_bad),
      .i_wb_bucket   (wb_bad_query),
      .o_wb_bad      (wb_bad_ways),
      .i_upd_valid   (done_bad_valid),
      .i_upd_set     (done_bad_set),
      .i_upd_bucket  (done_bad_bucket),
      .i_upd_ways    (done_bad_ways),
      .o_overflow    (bad_overflow),
      .o_full_seen   (o_bad_full)
  );

  // I2: read plan from the hint bits, then the commands
  assign i2_load = !i2_valid_r || i2_fire;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      i2_valid_r <= 1'b0;
    end else if (i2_load) begin
      i2_valid_r <= i1_go;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i1_go) begin
      i2_op_r <= i1_op_r;
      i2_idx_r <= i1_idx;
      i2_defer_r <= i1_defer;
      i2_park_r <= i1_park;
      i2_resume_r <= i1_resume_r;
      i2_bad_r <= i1_bad;
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // The request copy carries fields that other operations use
  always_comb begin
    ftab_req_t req;
    logic home_pair;
    req = i2_op_r.req;
    home_pair = req.home_way[1];
    i2_mask = '0;
    i2_job_need = '0;
    i2_job = '0;
    i2_key_we = 1'b0;
    if (i2_op_r.init) begin
      for (int q = 0; q < 2; q++) begin
        i2_job_need[q] = 1'b1;
        i2_job[q].id = i2_idx_r;
        i2_job[q].addr = bucket_addr(req.bucket);
        i2_job[q].last_beat = 2'd3;
        i2_job[q].zero = 1'b1;
      end
    end else begin
      case (req.op)
        FOP_LOOKUP, FOP_LOOKUP_INSERT: begin
          // Home way always, its partner and the other pair as their bits say
          i2_mask[2*home_pair+:2] = hint_bits[home_pair] ? 2'b11 :
              (req.home_way[0] ? 2'b10 : 2'b01);
          i2_mask[2*(!home_pair)+:2] = hint_bits[!home_pair] ? 2'b11 : 2'b00;
          i2_key_we = 1'b1;
        end
        FOP_DELETE, FOP_REPLACE: begin
          i2_mask[2*req.way[1]+:2] = 2'b11;
          i2_key_we = (req.op == FOP_REPLACE);
          // A replace of a bad way reads the whole bucket to answer it as full
          if (req.op == FOP_REPLACE && i2_bad_r[req.way]) begin
            i2_mask = '1;
          end
        end
        FOP_WALK: begin
          i2_mask = '1;
        end
        default: begin
          // Only a woken write-back comes here, and the completion stage sends it
        end
      endcase
    end

    // Parked: store the key only. Woken: the key store holds it already.
    i2_start = 1'b0;
    if (i2_park_r) begin
      i2_job_need = '0;
    end else if (i2_resume_r) begin
      i2_key_we = 1'b0;
      if (!i2_op_r.init && req.op == FOP_WRITE) begin
        i2_job_need = '0;
        i2_start = 1'b1;
      end
    end

    for (int q = 0; q < 2; q++) begin
      i2_ar_need[q] = (i2_mask[2*q+:2] != 2'b00) && !i2_defer_r && !i2_park_r;
      i2_ar[q] = read_cmd(i2_idx_r, req.bucket, i2_mask[2*q+:2]);
    end
  end
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    i2_fire = i2_valid_r && (!i2_start || ev_ready[4]);
    for (int q = 0; q < 2; q++) begin
      if (i2_ar_need[q] && (!ar_fifo_ready[q] || done_ar_valid[q])) begin
        i2_fire = 1'b0;
      end
      if (i2_job_need[q] && (!job_ready[q] || (done_job_valid && done_job_port == q[0]))) begin
        i2_fire = 1'b0;
      end
    end
  end

  // Port command queues, completion first
  for (genvar q = 0; q < 2; q++) begin : g_port
    assign ar_push[q] = done_ar_valid[q] || (i2_fire && i2_ar_need[q]);
    assign ar_push_data[q] = done_ar_valid[q] ? done_ar[q] : i2_ar[q];
    // Completion first, then I2, then new write-backs
    logic done_here;
    logic i2_here;

    assign done_here = done_job_valid && done_job_port == q[0];
    assign i2_here = i2_fire && i2_job_need[q];
    assign wb_job_ready[q] = job_ready[q] && !done_here && !i2_here;
    assign job_push[q] = done_here || i2_here || wb_job_valid[q];
    assign job_push_data[q] = done_here ? done_job : (i2_here ? i2_job[q] : wb_job[q]);

    mly_fifo #(
        .WIDTH($bits(axi_a_t)),
        .DEPTH(4)
    ) u_ar (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(ar_push[q]),
        .o_ready(ar_fifo_ready[q]),
        .i_data (ar_push_data[q]),
        .o_valid(o_ar_valid[q]),
        .i_ready(i_ar_ready[q]),
        .o_data (o_ar[q]),
        .o_count()
    );

    mly_ftab_wr u_wr (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_job_valid(job_push[q]),
        .o_job_ready(job_ready[q]),
        .i_job      (job_push_data[q]),
        .o_aw_valid (o_aw_valid[q]),
        .i_aw_ready (i_aw_ready[q]),
        .o_aw       (o_aw[q]),
        .o_w_valid  (o_w_valid[q]),
        .i_w_ready  (i_w_ready[q]),
        .o_w        (o_w[q])
    );

    mly_ftab_rd #(
        .PORT(q[0])
    ) u_rd (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_r_valid   (i_r_valid[q]),
        .o_r_ready   (o_r_ready[q]),
        .i_r         (i_r[q]),
        .i_op        (op_r),
        .i_init      (init_r),
        .i_tag       (tag_r),
        .i_bucket    (bucket_r),
        .i_way       (way_r),
        .i_rd_pair   (rd_pair_r[q]),
        .i_rd_sel    (rd_sel_r[q]),
        .i_bad       (bad_r),
        .i_key_we    (i2_fire && i2_key_we),
        .i_key_idx   (i2_idx_r),
        .i_key       (i2_op_r.req.key),
        .o_rsp_valid (rd_rsp_valid[q]),
        .i_rsp_ready (rd_rsp_grant[q]),
        .o_rsp       (rd_rsp[q]),
        .o_fire      (rd_fire[q]),
        .o_idx       (rd_idx[q]),
        .o_last      (rd_last[q]),
        .i_last_ready(ev_ready[q]),
        .o_hit       (rd_hit[q]),
        .o_err       (rd_err[q]),
        .o_sum_half  (rd_sum_half[q]),
        .o_sum       (rd_sum[q])
    );

    // Write responses of write-back entries go to the write-back lane
    assign o_b_ready[q] = i_rst_n && ev_ready[2+q] && wb_b_room[q];
    assign b_take[q] = i_b_valid[q] && o_b_ready[q];
    assign wb_b_take[q] = b_take[q] && i_b[q].id[TABLE_IDX_W];
  end

  // Phase ends; when both ports finish one entry together, port 0 reports it
  always_comb begin
    ev_push[0] = rd_last[0] &&
        !(rd_pend_r[1][rd_idx[0]] && !(rd_last[1] && rd_idx[1] == rd_idx[0]));
    ev_push[1] = rd_last[1] && !rd_pend_r[0][rd_idx[1]];
    ev_push[2] = b_take[0] && !wb_b_take[0] &&
        !(wr_pend_r[1][i_b[0].id] && !(b_take[1] && i_b[1].id == i_b[0].id));
    ev_push[3] = b_take[1] && !wb_b_take[1] && !wr_pend_r[0][i_b[1].id];
    ev_push_idx[0] = rd_idx[0];
    ev_push_idx[1] = rd_idx[1];
    ev_push_idx[2] = i_b[0].id;
    ev_push_idx[3] = i_b[1].id;
    ev_push[4] = i2_fire && i2_start;
    ev_push_idx[4] = i2_idx_r;
    ev_push[5] = wb_handoff_valid;
    ev_push_idx[5] = wb_handoff_idx;
  end

  // Woken writes wait in a queue of one place per entry, so I2 never waits on completion
  for (genvar s = 0; s < EV_SRC - 2; s++) begin : g_ev
    mly_fifo #(
        .WIDTH(FT_IDX_W),
        .DEPTH(4)
    ) u_ev (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(ev_push[s]),
        .o_ready(ev_ready[s]),
        .i_data (ev_push_idx[s]),
        .o_valid(ev_valid[s]),
        .i_ready(ev_take && ev_grant[s]),
        .o_data (ev_head[s]),
        .o_count()
    );
  end

  mly_fifo_ram #(
      .WIDTH(FT_IDX_W),
      .DEPTH(FT_ENTRIES)
  ) u_start (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(ev_push[4]),
      .o_ready(ev_ready[4]),
      .i_data (ev_push_idx[4]),
      .o_valid(ev_valid[4]),
      .i_ready(ev_take && ev_grant[4]),
      .o_data (ev_head[4]),
      .o_count()
  );

  // Write-backs handed over by the write-back lane, one place per write-back entry
  mly_fifo_ram #(
      .WIDTH(FT_IDX_W),
      .DEPTH(TABLE_ENTRIES)
  ) u_handoff (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(ev_push[5]),
      .o_ready(ev_ready[5]),
      .i_data (ev_push_idx[5]),
      .o_valid(ev_valid[5]),
      .i_ready(ev_take && ev_grant[5]),
      .o_data (ev_head[5]),
      .o_count()
  );

  // Parked entries whose predecessor has finished, one place per entry in each queue
  logic [1:0] wake_push;
  ft_idx_t [1:0] wake_push_idx;

  assign wake_push[0] = done_free && next_valid_r[done_free_idx];
  assign wake_push_idx[0] = next_idx_r[done_free_idx];
  assign wake_push[1] = wb_free && next_valid_r[wb_free_idx];
  assign wake_push_idx[1] = next_idx_r[wb_free_idx];

  for (genvar k = 0; k < 2; k++) begin : g_wake
    mly_fifo_ram #(
        .WIDTH(FT_IDX_W),
        .DEPTH(FT_ENTRIES)
    ) u_wake (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(wake_push[k]),
        .o_ready(wake_q_ready[k]),
        .i_data (wake_push_idx[k]),
        .o_valid(wake_q_valid[k]),
        .i_ready(wake_q_pop[k]),
        .o_data (wake_q_head[k]),
        .o_count(wake_q_count[k])
    );
  end

  mly_rr_arb #(
      .N(EV_SRC)
  ) u_ev_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (ev_valid),
      .i_advance(ev_take),
      .o_grant  (ev_grant),
      .o_index  (ev_sel),
      .o_valid  (ev_any)
  );

  mly_ftab_done u_done (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_ev_valid     (ev_any),
      .o_ev_ready     (ev_take),
      .i_ev_idx       (ev_head[ev_sel]),
      .i_op           (op_r),
      .i_init         (init_r),
      .i_tag          (tag_r),
      .i_bucket       (bucket_r),
      .i_home         (home_r),
      .i_way          (way_r),
      .i_hit          (hit_r),
      .i_rd_err       (rd_err_r),
      .i_wr_err       (wr_err_r),
      .i_err_port     (err_port_r),
      .i_wphase       (wphase_r),
      .i_rd_mask      (rd_mask_r),
      .i_dep_valid    (dep_valid_r),
      .i_dep_idx      (dep_idx_r),
      .i_gen          (gen_r),
      .i_disp         (disp_r),
      .i_hint_mask    (hint_mask_r),
      .i_hint_value   (hint_value_r),
      .i_bad          (bad_r),
      .i_sum_we       (rd_fire),
      .i_sum_idx      (rd_idx),
      .i_sum_half     (rd_sum_half),
      .i_sum          (rd_sum),
      .i_key_we       (i2_fire && i2_key_we),
      .i_key_idx      (i2_idx_r),
      .i_key          (i2_op_r.req.key),
      .i_wdata_we     (wb_alloc),
      .i_wdata_idx    (wb_alloc_idx),
      .i_wdata        (wb_alloc_req.rec),
      .o_rsp_valid    (done_rsp_valid),
      .i_rsp_grant    (done_grant),
      .o_rsp          (done_rsp),
      .o_ar_valid     (done_ar_valid),
      .i_ar_ready     (ar_fifo_ready),
      .o_ar           (done_ar),
      .o_job_valid    (done_job_valid),
      .o_job_port     (done_job_port),
      .i_job_ready    (job_ready),
      .o_job          (done_job),
      .o_hint_valid   (done_hint_valid),
      .i_hint_ready   (hint_upd_ready),
      .o_hint         (done_hint),
      .o_bad_valid    (done_bad_valid),
      .o_bad_set      (done_bad_set),
      .o_bad_idx      (done_bad_idx),
      .o_bad_bucket   (done_bad_bucket),
      .o_bad_ways     (done_bad_ways),
      .o_merr_valid   (done_merr_valid),
      .o_merr_flow    (done_merr_flow),
      .o_merr_port    (done_merr_port),
      .o_merr_write   (done_merr_write),
      .o_free         (done_free),
      .o_free_idx     (done_free_idx),
      .o_rd_set       (done_rd_set),
      .o_rd_idx       (done_rd_idx),
      .o_rd_pend      (done_rd_pend),
      .o_rd_pair      (done_rd_pair),
      .o_rd_sel       (done_rd_sel),
      .o_rd_mask      (done_rd_mask),
      .o_wr_set       (done_wr_set),
      .o_wr_idx       (done_wr_idx),
      .o_wr_pend      (done_wr_pend),
      .o_wr_way       (done_wr_way),
      .o_wr_gen       (done_wr_gen),
      .o_wr_disp      (done_wr_disp),
      .o_wr_hint_mask (done_wr_hint_mask),
      .o_wr_hint_value(done_wr_hint_value),
      .o_cnt_insert   (done_cnt_insert),
      .o_cnt_rd_err   (done_cnt_rd_err),
      .o_cnt_wr_err   (done_cnt_wr_err)
  );

  // Write-back lane
  mly_ftab_wb u_wb (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_bucket_mask     (bucket_mask),
      .i_init_busy       (o_init_busy),
      .i_wb_valid        (i_wb_valid),
      .o_wb_ready        (o_wb_ready),
      .i_wb              (i_wb),
      .i_busy            (busy_r),
      .i_bucket          (bucket_r),
      .i_dep_valid       (dep_valid_r),
      .i_next_valid      (next_valid_r),
      .i_freeing         (freeing),
      .i_tag             (tag_r),
      .i_way             (way_r),
      .i_wr_err          (wr_err_r),
      .i_bad             (bad_r),
      .i_req_alloc       (i1_go && i1_alloc),
      .i_req_alloc_idx   (alloc_idx),
      .i_req_alloc_bucket(i1_op_r.req.bucket),
      .i_older           (wb_older),
      .i_req_left        (req_left),
      .i_req_wait_valid  ({req_place_valid, i1_waiting}),
      .i_req_wait_bucket ({req_place_bucket, i1_op_r.req.bucket}),
      .o_left            (wb_left),
      .o_place_valid     (wb_place_valid),
      .o_place_bucket    (wb_place_bucket),
      .o_alloc           (wb_alloc),
      .o_alloc_idx       (wb_alloc_idx),
      .o_alloc_park      (wb_alloc_park),
      .o_alloc_tail      (wb_alloc_tail),
      .o_alloc_req       (wb_alloc_req),
      .o_alloc_bad       (wb_alloc_bad),
      .o_bad_query       (wb_bad_query),
      .i_bad_query       (wb_bad_ways),
      .o_job_valid       (wb_job_valid),
      .i_job_ready       (wb_job_ready),
      .o_job             (wb_job),
      .i_b_take          (wb_b_take),
      .i_b_id            ({i_b[1].id, i_b[0].id}),
      .o_b_room          (wb_b_room),
      .o_rsp_valid       (wb_rsp_valid),
      .i_rsp_ready       (wb_rsp_ready),
      .o_rsp             (wb_rsp),
      .o_handoff_valid   (wb_handoff_valid),
      .i_handoff_ready   (ev_ready[5]),
      .o_handoff_idx     (wb_handoff_idx),
      .i_main_free       (done_free_wb),
      .i_main_free_idx   (done_free_idx),
      .o_free            (wb_free),
      .o_free_idx        (wb_free_idx)
  );

  // Write-back answers: the completion stage first, then the write-back lane
  assign done_to_wb = (done_rsp.op == FOP_WRITE);
  assign done_grant = done_to_wb ? wb_fifo_ready : rsp_grant[0];
  assign wb_rsp_ready = wb_fifo_ready && !(done_rsp_valid && done_to_wb);
  assign wb_push = (done_rsp_valid && done_to_wb && wb_fifo_ready) ||
      (wb_rsp_valid && wb_rsp_ready);

  mly_fifo #(
      .WIDTH($bits(ftab_rsp_t)),
      .DEPTH(2)
  ) u_wb_rsp (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(wb_push),
      .o_ready(wb_fifo_ready),
      .i_data ((done_rsp_valid && done_to_wb) ? done_rsp : wb_rsp),
      .o_valid(o_wb_rsp_valid),
      .i_ready(i_wb_rsp_ready),
      .o_data (o_wb_rsp),
      .o_count()
  );

  // Responses: completion and both read ports share one queue
  assign rsp_req = {rd_rsp_valid, done_rsp_valid && !done_to_wb} & {3{rsp_fifo_ready}};
  assign rd_rsp_grant = rsp_grant[2:1];
  assign rsp_push = (rsp_req != '0);

  always_comb begin
    rsp_push_data = done_rsp;
    if (rsp_grant[1]) begin
      rsp_push_data = rd_rsp[0];
    end else if (rsp_grant[2]) begin
      rsp_push_data = rd_rsp[1];
    end
  end

  mly_rr_arb #(
      .N(3)
  ) u_rsp_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (rsp_req),
      .i_advance(rsp_push),
      .o_grant  (rsp_grant),
      .o_index  (),
      .o_valid  ()
  );

  mly_fifo #(
      .WIDTH($bits(ftab_rsp_t)),
      .DEPTH(2)
  ) u_rsp (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(rsp_push),
      .o_ready(rsp_fifo_ready),
      .i_data (rsp_push_data),
      .o_valid(o_rsp_valid),
      .i_ready(i_rsp_ready),
      .o_data (o_rsp),
      .o_count()
  );

  // Entry state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= '0;
      wr_class_r <= '0;
      wb_wait_r <= '0;
      dep_valid_r <= '0;
      park_r <= '0;
      next_valid_r <= '0;
      rd_pend_r <= '0;
      wr_pend_r <= '0;
    end else begin
      // Allocation
      if (i1_go && i1_alloc) begin
        busy_r[alloc_idx] <= 1'b1;
        wr_class_r[alloc_idx] <= 1'b0;
        wb_wait_r[alloc_idx] <= 1'b0;
        dep_valid_r[alloc_idx] <= 1'b0;
        park_r[alloc_idx] <= i1_park;
        next_valid_r[alloc_idx] <= 1'b0;
      end
      if (wb_alloc) begin
        busy_r[wb_alloc_idx] <= 1'b1;
        wr_class_r[wb_alloc_idx] <= 1'b1;
        wb_wait_r[wb_alloc_idx] <= !wb_alloc_park;
        dep_valid_r[wb_alloc_idx] <= 1'b0;
        park_r[wb_alloc_idx] <= wb_alloc_park;
        next_valid_r[wb_alloc_idx] <= 1'b0;
        if (wb_alloc_park) begin
          next_valid_r[wb_alloc_tail] <= 1'b1;
        end
      end
      if (i1_go && i1_alloc) begin
        if (i1_defer) begin
          dep_valid_r[attach_idx] <= 1'b1;
        end
        if (i1_park) begin
          next_valid_r[tail_idx] <= 1'b1;
        end
      end
      if (i1_go && i1_resume_r) begin
        park_r[i1_idx_r] <= 1'b0;
        if (!i1_op_r.init && i1_op_r.req.op == FOP_WRITE) begin
          wb_wait_r[i1_idx_r] <= 1'b1;
        end
      end

      // Commands sent
      if (i2_fire) begin
        for (int q = 0; q < 2; q++) begin
          rd_pend_r[q][i2_idx_r] <= i2_ar_need[q];
          wr_pend_r[q][i2_idx_r] <= i2_job_need[q];
        end
      end
      if (done_rd_set) begin
        for (int q = 0; q < 2; q++) begin
          if (done_rd_pend[q]) begin
            rd_pend_r[q][done_rd_idx] <= 1'b1;
          end
        end
      end
      if (done_wr_set) begin
        for (int q = 0; q < 2; q++) begin
          if (done_wr_pend[q]) begin
            wr_pend_r[q][done_wr_idx] <= 1'b1;
          end
        end
      end

      // New write-backs, pending from the cycle their job joins the port queue
      for (int q = 0; q < 2; q++) begin
        if (wb_job_valid[q] && wb_job_ready[q]) begin
          wr_pend_r[q][wb_job[q].id] <= 1'b1;
        end
      end

      // Returns
      for (int q = 0; q < 2; q++) begin
        if (rd_last[q]) begin
          rd_pend_r[q][rd_idx[q]] <= 1'b0;
        end
        if (b_take[q]) begin
          wr_pend_r[q][i_b[q].id] <= 1'b0;
          wb_wait_r[i_b[q].id] <= 1'b0;
        end
      end

      // Release
      if (done_free) begin
        busy_r[done_free_idx] <= 1'b0;
        wr_class_r[done_free_idx] <= 1'b0;
        wb_wait_r[done_free_idx] <= 1'b0;
        dep_valid_r[done_free_idx] <= 1'b0;
        next_valid_r[done_free_idx] <= 1'b0;
      end
      if (wb_free) begin
        busy_r[wb_free_idx] <= 1'b0;
        wr_class_r[wb_free_idx] <= 1'b0;
        wb_wait_r[wb_free_idx] <= 1'b0;
        dep_valid_r[wb_free_idx] <= 1'b0;
        next_valid_r[wb_free_idx] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (wb_alloc) begin
      init_r[wb_alloc_idx] <= 1'b0;
      op_r[wb_alloc_idx] <= FOP_WRITE;
      tag_r[wb_alloc_idx] <= wb_alloc_req.tag;
      bucket_r[wb_alloc_idx] <= wb_alloc_req.bucket;
      home_r[wb_alloc_idx] <= wb_alloc_req.home_way;
      way_r[wb_alloc_idx] <= wb_alloc_req.way;
      if (wb_alloc_park) begin
        next_idx_r[wb_alloc_tail] <= wb_alloc_idx;
      end
    end
    if (i1_go && i1_alloc) begin
      init_r[alloc_idx] <= i1_op_r.init;
      op_r[alloc_idx] <= i1_op_r.req.op;
      tag_r[alloc_idx] <= i1_op_r.req.tag;
      bucket_r[alloc_idx] <= i1_op_r.req.bucket;
      home_r[alloc_idx] <= i1_op_r.req.home_way;
      way_r[alloc_idx] <= i1_op_r.req.way;
      if (i1_defer) begin
        dep_idx_r[attach_idx] <= alloc_idx;
      end
      if (i1_park) begin
        next_idx_r[tail_idx] <= alloc_idx;
      end
    end

    // A parked entry reads the bad places again when it wakes, and a woken write is sent by the
    // completion stage, which sets its write phase
    if (i1_go) begin
      hit_r[i1_idx] <= 1'b0;
      rd_err_r[i1_idx] <= 1'b0;
      wr_err_r[i1_idx] <= 1'b0;
      err_port_r[i1_idx] <= '0;
      wphase_r[i1_idx] <= !i1_park &&
          (i1_op_r.init || (!i1_resume_r && i1_op_r.req.op == FOP_WRITE));
      bad_r[i1_idx] <= i1_bad;
    end
    if (wb_alloc) begin
      hit_r[wb_alloc_idx] <= 1'b0;
      rd_err_r[wb_alloc_idx] <= 1'b0;
      wr_err_r[wb_alloc_idx] <= 1'b0;
      err_port_r[wb_alloc_idx] <= '0;
      wphase_r[wb_alloc_idx] <= !wb_alloc_park;
      bad_r[wb_alloc_idx] <= wb_alloc_bad;
      rd_mask_r[wb_alloc_idx] <= '0;
    end
    if (done_bad_valid && dep_valid_r[done_bad_idx]) begin
      for (int w = 0; w < TAB_WAYS; w++) begin
        if (bad_overflow || done_bad_ways[w]) begin
          bad_r[dep_idx_r[done_bad_idx]][w] <= done_bad_set;
        end
      end
    end
    if (i2_fire) begin
      rd_mask_r[i2_idx_r] <= i2_mask;
      for (int q = 0; q < 2; q++) begin
        rd_pair_r[q][i2_idx_r] <= (i2_mask[2*q+:2] == 2'b11);
        rd_sel_r[q][i2_idx_r]  <= (i2_mask[2*q+:2] == 2'b10);
      end
    end
    if (done_rd_set) begin
      rd_mask_r[done_rd_idx] <= done_rd_mask;
      wphase_r[done_rd_idx]  <= 1'b0;
      for (int q = 0; q < 2; q++) begin
        rd_pair_r[q][done_rd_idx] <= done_rd_pair[q];
        rd_sel_r[q][done_rd_idx]  <= done_rd_sel[q];
      end
    end
    if (done_wr_set) begin
      wphase_r[done_wr_idx] <= 1'b1;
      way_r[done_wr_idx] <= done_wr_way;
      gen_r[done_wr_idx] <= done_wr_gen;
      disp_r[done_wr_idx] <= done_wr_disp;
      hint_mask_r[done_wr_idx] <= done_wr_hint_mask;
      hint_value_r[done_wr_idx] <= done_wr_hint_value;
    end
    for (int q = 0; q < 2; q++) begin
      if (rd_hit[q]) begin
        hit_r[rd_idx[q]] <= 1'b1;
      end
      if (rd_err[q]) begin
        rd_err_r[rd_idx[q]] <= 1'b1;
        err_port_r[rd_idx[q]][q] <= 1'b1;
      end
      if (b_take[q] && i_b[q].resp != AXI_OKAY) begin
        wr_err_r[i_b[q].id] <= 1'b1;
        err_port_r[i_b[q].id][q] <= 1'b1;
      end
    end
  end

  // Memory-error events; a full queue drops them with a count, so completion never waits
  event_t merr_evt;
  logic   evt_fifo_ready;
  logic   evt_drop;

  always_comb begin
    merr_evt = '0;
    merr_evt.body.etype = EVT_MEM_ERROR;
    merr_evt.body.flow_id = done_merr_flow;
    merr_evt.body.status[1:0] = done_merr_port;
    merr_evt.body.status[MERR_WRITE] = done_merr_write;
    merr_evt.body.status[MERR_FULL] = bad_overflow;
  end

  assign evt_drop = done_merr_valid && !evt_fifo_ready;

  mly_fifo #(
      .WIDTH($bits(event_t)),
      .DEPTH(4)
  ) u_evt (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(done_merr_valid && evt_fifo_ready),
      .o_ready(evt_fifo_ready),
      .i_data (merr_evt),
      .o_valid(o_evt_valid),
      .i_ready(i_evt_ready),
      .o_data (o_evt),
      .o_count()
  );

  // Counters
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_cnt_inc <= '0;
    end else begin
      o_cnt_inc <= '0;
      o_cnt_inc[CNT_TAB_INSERT] <= done_cnt_insert;
      o_cnt_inc[CNT_MEM_RD_ERR] <= done_cnt_rd_err;
      o_cnt_inc[CNT_MEM_WR_ERR] <= done_cnt_wr_err;
      o_cnt_inc[CNT_BAD_PLACE_FULL] <= bad_overflow;
      o_cnt_inc[CNT_EVT_DROP] <= evt_drop;
      o_cnt_inc[CNT_TAB_REPLACED] <= rsp_push && (rsp_push_data.op == FOP_REPLACE)
          && (rsp_push_data.status == FST_DONE);
    end
  end

`ifndef SYNTHESIS
  // Requests accepted and not yet retired
  logic [OUTSTANDING_W-1:0] outstanding_r;
  logic [FT_ENTRIES-1:0] other_writers;
  bucket_t [1:0] job_bucket;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      outstanding_r <= '0;
    end else begin
      outstanding_r <= outstanding_r + OUTSTANDING_W'(i_req_valid && o_req_ready) +
          OUTSTANDING_W'(i_wb_valid && o_wb_ready) -
          OUTSTANDING_W'(done_free && !init_r[done_free_idx]) - OUTSTANDING_W'(wb_free);
    end
  end

  always_comb begin
    for (int q = 0; q < 2; q++) begin
      job_bucket[q] = bucket_t'(job_push_data[q].addr >> PAIR_SHIFT);
    end
    for (int e = 0; e < FT_ENTRIES; e++) begin
      other_writers[e] = busy_r[e] && (wr_pend_r[0][e] || wr_pend_r[1][e]) && (
          (job_push[0] && bucket_r[e] == job_bucket[0] && ft_idx_t'(e) != job_push_data[0].id) ||
          (job_push[1] && bucket_r[e] == job_bucket[1] && ft_idx_t'(e) != job_push_data[1].id));
    end
  end

  a_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    outstanding_r <= OUTSTANDING_W'(FT_ENTRIES + 8));
  a_retire_accepted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    done_free && !init_r[done_free_idx] |-> outstanding_r != '0);
  a_one_writer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) other_writers == '0);
  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i1_go |-> !busy_r[alloc_idx]);
  a_release_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) done_free |-> busy_r[done_free_idx]);
  a_two_frees :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    done_free && wb_free |-> done_free_idx != wb_free_idx);
  a_req_no_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_req_valid |-> i_req.op != FOP_WRITE);
  a_lane_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wb_alloc && i1_valid_r && !i1_resume_r && !i1_op_r.init |->
      wb_alloc_req.bucket != i1_op_r.req.bucket);
  a_req_table :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i1_go && i1_alloc |-> !alloc_idx[TABLE_IDX_W]);

  for (genvar q = 0; q < 2; q++) begin : g_sva
    a_ar_id_once :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ar_push[q] |-> !rd_pend_r[q][ar_push_data[q].id]);
    a_aw_id_once :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      job_push[q] |-> !wr_pend_r[q][job_push_data[q].id]);
    a_r_id_known :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_r_valid[q] && o_r_ready[q] |-> rd_pend_r[q][i_r[q].id]);
    a_b_id_known :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) b_take[q] |-> wr_pend_r[q][i_b[q].id]);
    a_ar_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ar_valid[q] && !i_ar_ready[q] |=> o_ar_valid[q] && $stable(
        o_ar[q]
    ));
    a_one_ar_source :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(done_ar_valid[q] && i2_fire && i2_ar_need[q]));
  end

  // Parked entries: each is linked behind a busy entry of its bucket, waits in a wake queue or
  // sits in I1, so none is lost, and a woken one reaches I2 within a few free I2 cycles
  logic [1:0][3:0] wake_wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wake_wait_r <= '0;
    end else begin
      for (int k = 0; k < 2; k++) begin
        if (!wake_q_valid[k] || wake_q_pop[k]) begin
          wake_wait_r[k] <= '0;
        end else if (i2_load) begin
          wake_wait_r[k] <= wake_wait_r[k] + 1'b1;
        end
      end
    end
  end

  int unsigned parked;
  int unsigned waiting;
  logic one_tail;

  always_comb begin
    parked = $countones(park_r);
    waiting = $countones(next_valid_r) + 32'(wake_q_count[0]) + 32'(wake_q_count[1]) +
        32'(i1_valid_r && i1_resume_r);
    one_tail = $onehot(i1_tail);
  end

  a_park_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) parked == waiting);
  a_park_tail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i1_go && i1_park |-> one_tail && busy_r[tail_idx]);
  for (genvar k = 0; k < 2; k++) begin : g_sva_wake
    a_wake_parked :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wake_push[k] |-> park_r[wake_push_idx[k]] && wake_q_ready[k]);
    a_wake_wait :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) wake_wait_r[k] < 4'(WAKE_WAIT_MAX));
  end
  a_parked_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (!done_free || !park_r[done_free_idx]) && (!wb_free || !park_r[wb_free_idx]));
  a_resume_parked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i1_go && i1_resume_r |-> park_r[i1_idx_r] && busy_r[i1_idx_r]);
  a_new_has_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i1_valid_r && !i1_resume_r |-> free_avail);
  a_no_bucket_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i1_valid_r && !i1_go && i2_load |-> i1_hint && !i1_park && !hint_rd_ready);

  a_rsp_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rsp_valid && !i_rsp_ready |=> o_rsp_valid && $stable(
      o_rsp
  ));
  a_ev_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (ev_push & ~ev_ready) == '0);
`endif

endmodule
