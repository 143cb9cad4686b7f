// The flow table serves the context manager from the two table ports, with one tracking entry
// per AXI ID, so that 256 requests and 256 write-backs can be in flight. Each request is checked
// against the buckets in flight, reads the bucket's hint bits and sends only the reads it needs.
// Read data is compared per way on return, and a completion pipeline answers or starts the next
// phase.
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

  localparam int unsigned OUTSTANDING_W = FT_IDX_W + 2;
  localparam int unsigned JOB_DEPTH = 2;

  // The top word must be exactly the directory, displaced bit, valid and a generation byte of its
  // own, so that write-backs can write the generation and leave the rest
  if ($bits(flow_rec_t) != REC_W || (FLOW_REC_BODY_W - 1 - GEN_W) != (REC_W - TOP_W) ||
      TOP_W % 8 != 0 || GEN_W != 8) begin : g_layout_check
    $error("mly_ftab: the record's top word must hold only directory, displaced, valid and gen");
  end

  // Tracking entries
  ft_state_t state;

  // Request lane
  bucket_t bucket_mask;
  logic [TABLE_ENTRIES-1:0] alloc_onehot;
  ft_idx_t attach_idx;
  logic i1_alloc;
  logic i1_defer;
  logic i1_go;
  ft_idx_t i1_idx;
  ft_idx_t i1_idx_r;
  ft_op_t i1_op_r;
  logic i1_park;
  logic i1_resume_r;
  ft_idx_t tail_idx;
  logic i1_waiting;
  logic req_left;
  older_t wb_older;
  logic [1:0] req_place_valid;
  bucket_t [1:0] req_place_bucket;
  axi_a_t [1:0] i2_ar;
  logic [1:0] i2_ar_need;
  logic i2_fire;
  ft_idx_t i2_idx_r;
  wr_job_t [1:0] i2_job;
  logic [1:0] i2_job_need;
  logic [TAB_WAYS-1:0] i2_mask;
  logic i2_start;
  logic hint_upd_ready;
  logic key_we;
  table_idx_t key_idx;
  ft_idx_t done_key_idx;
  flow_key_t key;
  logic [RTIME_W-1:0] seen;
  logic [1:0] wb_place_valid;
  bucket_t [1:0] wb_place_bucket;
  logic wb_left;
  logic [TAB_WAYS-1:0] i1_bad;
  logic i1_marked;
  logic i2_place_bad;
  logic desc_we;
  table_idx_t desc_idx;
  ft_desc_t desc;
  logic bad_we;
  table_idx_t bad_idx;
  logic dep_we;
  table_idx_t dep_idx;
  ft_dep_t dep;

  // Completion
  ft_wr_t done_wr;
  logic done_rsp_valid;
  ftab_rsp_t done_rsp;
  logic [1:0] done_ar_valid;
  logic [1:0] done_ar_held;
  logic [1:0] done_job_held;
  axi_a_t [1:0] done_ar;
  logic [1:0] done_job_valid;
  wr_job_t [1:0] done_job;
  logic [1:0] done_reserved;
  logic [1:0][$clog2(JOB_DEPTH+1)-1:0] job_count;
  logic job_room;
  logic ev_cap;
  logic done_hint_valid;
  hint_upd_t done_hint;
  logic done_bad_valid;
  bucket_t done_bad_bucket;
  bad_upd_t done_bad;
  logic done_dep_resolve;
  table_idx_t done_dep_idx;
  logic done_dep_hit;
  logic done_wait;
  ft_idx_t done_wait_idx;
  logic bad_overflow;
  logic done_merr_valid;
  flow_id_t done_merr_flow;
  logic [1:0] done_merr_port;
  logic done_merr_write;
  logic done_free;
  ft_idx_t done_free_idx;
  logic done_free_init;
  logic done_rd_set;
  ft_idx_t done_rd_idx;
  logic [1:0] done_rd_pend;
  logic done_rd_round2;
  logic done_wr_set;
  ft_idx_t done_wr_idx;
  logic [1:0] done_wr_pend;
  logic done_wr_place_bad;
  logic done_cnt_insert;
  logic done_cnt_rd_err;
  logic done_cnt_wr_err;

  // Write-back lane
  logic wb_alloc;
  ft_idx_t wb_alloc_idx;
  logic [TABLE_ENTRIES-1:0] wb_alloc_onehot;
  logic wb_alloc_park;
  ft_idx_t wb_alloc_tail;
  /* verilator lint_off UNUSEDSIGNAL */
  // A write-back's op and key are not kept
  ftab_req_t wb_alloc_req;
  /* verilator lint_on UNUSEDSIGNAL */
  ft_desc_t wb_alloc_desc;
  logic wb_alloc_place_bad;
  bucket_t wb_bad_query;
  logic [TAB_WAYS-1:0] wb_bad_ways;
  logic [1:0] wb_job_valid;
  logic [1:0] wb_job_ready;
  wr_job_t [1:0] wb_job;
  logic [1:0] wb_job_take;
  ft_idx_t [1:0] wb_job_id;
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
  logic [1:0] rd_rehit;
  logic [1:0] rd_err;
  logic [1:0] rd_sum_half;
  way_sum_t [1:0] rd_sum;

  // Completion events
  logic [1:0] ev_rd_ready;
  logic [1:0] ev_b_ready;
  logic ev_start_ready;
  logic ev_handoff_ready;
  ft_idx_t ev_idx;
  logic ev_place_bad;
  logic ev_any;
  logic ev_take;
  logic [1:0] b_take;

  // Responses
  logic done_grant;

  mly_ftab_issue #(
      .LOG2_MAX(LOG2_MAX)
  ) u_issue (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_state(state),
      .i_cfg(i_cfg),
      .i_req_valid(i_req_valid),
      .o_req_ready(o_req_ready),
      .i_req(i_req),
      .i_init_start(i_init_start),
      .o_init_busy(o_init_busy),
      .o_init_done(o_init_done),
      .i_wb_taken(i_wb_valid && o_wb_ready),
      .i_wb_left(wb_left),
      .i_wb_place_valid(wb_place_valid),
      .i_wb_place_bucket(wb_place_bucket),
      .i_freeing(freeing),
      .i_wb_alloc(wb_alloc),
      .i_wb_alloc_idx(wb_alloc_idx[TABLE_IDX_W-1:0]),
      .i_wb_alloc_onehot(wb_alloc_onehot),
      .i_wb_alloc_desc(wb_alloc_desc),
      .i_wb_alloc_park(wb_alloc_park),
      .i_wb_alloc_tail(wb_alloc_tail),
      .i_done_free(done_free),
      .i_done_free_idx(done_free_idx),
      .i_done_free_wb(done_free_wb),
      .i_done_free_init(done_free_init),
      .i_wb_free(wb_free),
      .i_wb_free_idx(wb_free_idx),
      .i_done_hint_valid(done_hint_valid),
      .i_done_hint(done_hint),
      .i_i1_bad(i1_bad),
      .i_ar_fifo_ready(ar_fifo_ready),
      .i_done_ar_held(done_ar_held),
      .i_job_ready(job_ready),
      .i_done_job_held(done_job_held),
      .i_start_ready(ev_start_ready),
      .o_bucket_mask(bucket_mask),
      .o_alloc_onehot(alloc_onehot),
      .o_attach_idx(attach_idx),
      .o_i1_alloc(i1_alloc),
      .o_i1_defer(i1_defer),
      .o_i1_go(i1_go),
      .o_i1_idx(i1_idx),
      .o_i1_resume_idx(i1_idx_r),
      .o_i1_op(i1_op_r),
      .o_i1_park(i1_park),
      .o_i1_resume(i1_resume_r),
      .o_tail_idx(tail_idx),
      .o_i1_waiting(i1_waiting),
      .o_req_left(req_left),
      .o_wb_older(wb_older),
      .o_req_place_valid(req_place_valid),
      .o_req_place_bucket(req_place_bucket),
      .o_i2_ar(i2_ar),
      .o_i2_ar_need(i2_ar_need),
      .o_i2_fire(i2_fire),
      .o_i2_idx(i2_idx_r),
      .o_i2_job(i2_job),
      .o_i2_job_need(i2_job_need),
      .o_i2_mask(i2_mask),
      .o_i2_start(i2_start),
      .o_i2_place_bad(i2_place_bad),
      .o_hint_upd_ready(hint_upd_ready),
      .o_key_we(key_we),
      .o_key_idx(key_idx),
      .o_done_key_idx(done_key_idx),
      .o_key(key),
      .o_seen(seen),
      .o_dep_we(dep_we),
      .o_dep_idx(dep_idx),
      .o_dep(dep),
      .o_desc_we(desc_we),
      .o_desc_idx(desc_idx),
      .o_desc(desc)
  );

  // Entry register file writes
  assign bad_we = i1_go && !i1_idx[TABLE_IDX_W];
  assign bad_idx = i1_idx[TABLE_IDX_W-1:0];

  // Entries freed in this cycle by either completion
  assign done_free_wb = done_free && done_free_idx[TABLE_IDX_W];

  always_comb begin
    freeing = '0;
    if (done_free) begin
      freeing[done_free_idx] = 1'b1;
    end
    if (wb_free) begin
      freeing[wb_free_idx] = 1'b1;
    end
  end

  // Bad places of the bucket; nothing else on the bucket is in flight unless this is a lookup
  // behind a write, whose outcome is copied into the lookup's entry when the write completes
  mly_ftab_bad u_bad (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_clear_all   (i_init_start && !o_init_busy),
      .i_query_bucket(i1_op_r.req.bucket),
      .o_query_bad   (i1_bad),
      .o_query_marked(i1_marked),
      .i_wb_bucket   (wb_bad_query),
      .o_wb_bad      (wb_bad_ways),
      .i_upd_valid   (done_bad_valid),
      .i_upd_bucket  (done_bad_bucket),
      .i_upd         (done_bad),
      .o_overflow    (bad_overflow),
      .o_full_seen   (o_bad_full)
  );
  // Table ports: command queues and read returns
  for (genvar q = 0; q < 2; q++) begin : g_port
    mly_ftab_cmd #(
        .JOB_DEPTH(JOB_DEPTH)
    ) u_cmd (
        .i_clk           (i_clk),
        .i_rst_n         (i_rst_n),
        .i_done_ar_valid (done_ar_valid[q]),
        .i_done_ar       (done_ar[q]),
        .i_i2_ar_valid   (i2_fire && i2_ar_need[q]),
        .i_i2_ar         (i2_ar[q]),
        .o_ar_ready      (ar_fifo_ready[q]),
        .o_ar_push       (ar_push[q]),
        .o_ar_push_data  (ar_push_data[q]),
        .i_done_job_valid(done_job_valid[q]),
        .i_done_job      (done_job[q]),
        .i_i2_job_valid  (i2_fire && i2_job_need[q]),
        .i_i2_job        (i2_job[q]),
        .i_wb_job_valid  (wb_job_valid[q]),
        .i_wb_job        (wb_job[q]),
        .o_job_ready     (job_ready[q]),
        .o_wb_job_ready  (wb_job_ready[q]),
        .o_job_push      (job_push[q]),
        .o_job_push_data (job_push_data[q]),
        .o_job_count     (job_count[q]),
        .o_ar_valid      (o_ar_valid[q]),
        .i_ar_ready      (i_ar_ready[q]),
        .o_ar            (o_ar[q]),
        .o_aw_valid      (o_aw_valid[q]),
        .i_aw_ready      (i_aw_ready[q]),
        .o_aw            (o_aw[q]),
        .o_w_valid       (o_w_valid[q]),
        .i_w_ready       (i_w_ready[q]),
        .o_w             (o_w[q])
    );

    assign wb_job_take[q] = wb_job_valid[q] && wb_job_ready[q];
    assign wb_job_id[q]   = wb_job[q].id;

    mly_ftab_rd #(
        .PORT(q[0])
    ) u_rd (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_r_valid   (i_r_valid[q]),
        .o_r_ready   (o_r_ready[q]),
        .i_r         (i_r[q]),
        .i_ar_we     (ar_push[q]),
        .i_ar        (ar_push_data[q]),
        .i_desc_we   (desc_we),
        .i_desc_idx  (desc_idx),
        .i_desc      (desc),
        .i_bad_we    (bad_we),
        .i_bad_idx   (bad_idx),
        .i_bad       (i1_bad),
        .i_lk_wait   (state.lk_wait[TABLE_ENTRIES-1:0]),
        .i_key_we    (key_we),
        .i_key_idx   (key_idx),
        .i_key       (key),
        .o_rsp_valid (rd_rsp_valid[q]),
        .i_rsp_ready (rd_rsp_grant[q]),
        .o_rsp       (rd_rsp[q]),
        .o_fire      (rd_fire[q]),
        .o_idx       (rd_idx[q]),
        .o_last      (rd_last[q]),
        .i_last_ready(ev_rd_ready[q]),
        .o_hit       (rd_hit[q]),
        .o_rehit     (rd_rehit[q]),
        .o_err       (rd_err[q]),
        .o_sum_half  (rd_sum_half[q]),
        .o_sum       (rd_sum[q])
    );

    // Write responses of write-back entries go to the write-back lane
    assign o_b_ready[q] = i_rst_n && ev_b_ready[q] && wb_b_room[q];
    assign b_take[q] = i_b_valid[q] && o_b_ready[q];
    assign wb_b_take[q] = b_take[q] && i_b[q].id[TABLE_IDX_W];
  end

  // Completion queue
  mly_ftab_ev u_ev (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_state          (state),
      .i_rd_last        (rd_last),
      .i_rd_idx         (rd_idx),
      .o_rd_ready       (ev_rd_ready),
      .i_b_take         (b_take),
      .i_b_wb           (wb_b_take),
      .i_b_id           ({i_b[1].id, i_b[0].id}),
      .o_b_ready        (ev_b_ready),
      .i_start          (i2_fire && i2_start),
      .i_start_idx      (i2_idx_r),
      .i_start_place_bad(i2_place_bad),
      .o_start_ready    (ev_start_ready),
      .i_handoff        (wb_handoff_valid),
      .i_handoff_idx    (wb_handoff_idx),
      .o_handoff_ready  (ev_handoff_ready),
      .i_job_room       (job_room),
      .o_cap            (ev_cap),
      .o_valid          (ev_any),
      .i_take           (ev_take),
      .o_idx            (ev_idx),
      .o_place_bad      (ev_place_bad)
  );

  // Room for one more job on each port beyond those that completion stages may still send
  always_comb begin
    job_room = 1'b1;
    for (int q = 0; q < 2; q++) begin
      if (32'(job_count[q]) + 32'(done_reserved) >= JOB_DEPTH) begin
        job_room = 1'b0;
      end
    end
  end

  // Writes of the files and RAMs that the completion reads
  assign done_wr = '{
          req_desc_we: desc_we,
          req_desc_idx: desc_idx,
          req_desc: desc,
          wb_desc_we: wb_alloc,
          wb_desc_idx: wb_alloc_idx[TABLE_IDX_W-1:0],
          wb_desc: wb_alloc_desc,
          bad_we: bad_we,
          bad_idx: bad_idx,
          bad: i1_bad,
          marked: i1_marked,
          mask_we: i2_fire && !i2_idx_r[TABLE_IDX_W],
          mask_idx: i2_idx_r[TABLE_IDX_W-1:0],
          mask: i2_mask,
          dep_we: dep_we,
          dep_idx: dep_idx,
          dep: dep,
          sum_we: rd_fire,
          sum_idx: rd_idx,
          sum_half: rd_sum_half,
          sum_data: rd_sum,
          key_we: key_we,
          key_idx: done_key_idx,
          key: key,
          seen: seen,
          wdata_we: wb_alloc,
          wdata_idx: wb_alloc_idx,
          wdata: wb_alloc_req.rec
      };

  mly_ftab_done u_done (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_state       (state),
      .i_ev_valid    (ev_any),
      .o_ev_ready    (ev_take),
      .i_ev_idx      (ev_idx),
      .i_ev_place_bad(ev_place_bad),
      .i_ev_cap      (ev_cap),
      .o_reserved    (done_reserved),
      .i_wr          (done_wr),
      .o_rsp_valid   (done_rsp_valid),
      .i_rsp_grant   (done_grant),
      .o_rsp         (done_rsp),
      .o_ar_valid    (done_ar_valid),
      .o_ar_held     (done_ar_held),
      .i_ar_ready    (ar_fifo_ready),
      .o_ar          (done_ar),
      .o_job_valid   (done_job_valid),
      .o_job_held    (done_job_held),
      .i_job_ready   (job_ready),
      .o_job         (done_job),
      .o_hint_valid  (done_hint_valid),
      .i_hint_ready  (hint_upd_ready),
      .o_hint        (done_hint),
      .o_bad_valid   (done_bad_valid),
      .o_bad_bucket  (done_bad_bucket),
      .o_bad         (done_bad),
      .o_dep_resolve (done_dep_resolve),
      .o_dep_idx     (done_dep_idx),
      .o_dep_hit     (done_dep_hit),
      .o_wait        (done_wait),
      .o_wait_idx    (done_wait_idx),
      .o_merr_valid  (done_merr_valid),
      .o_merr_flow   (done_merr_flow),
      .o_merr_port   (done_merr_port),
      .o_merr_write  (done_merr_write),
      .o_free        (done_free),
      .o_free_idx    (done_free_idx),
      .o_free_init   (done_free_init),
      .o_rd_set      (done_rd_set),
      .o_rd_idx      (done_rd_idx),
      .o_rd_pend     (done_rd_pend),
      .o_rd_round2   (done_rd_round2),
      .o_wr_set      (done_wr_set),
      .o_wr_idx      (done_wr_idx),
      .o_wr_pend     (done_wr_pend),
      .o_wr_place_bad(done_wr_place_bad),
      .o_cnt_insert  (done_cnt_insert),
      .o_cnt_rd_err  (done_cnt_rd_err),
      .o_cnt_wr_err  (done_cnt_wr_err)
  );

  // Write-back lane
  mly_ftab_wb u_wb (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_state           (state),
      .i_bucket_mask     (bucket_mask),
      .i_init_busy       (o_init_busy),
      .i_wb_valid        (i_wb_valid),
      .o_wb_ready        (o_wb_ready),
      .i_wb              (i_wb),
      .i_freeing         (freeing),
      .i_req_alloc       (i1_go && i1_alloc),
      .i_req_alloc_onehot(alloc_onehot),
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
      .o_alloc_onehot    (wb_alloc_onehot),
      .o_alloc_park      (wb_alloc_park),
      .o_alloc_tail      (wb_alloc_tail),
      .o_alloc_req       (wb_alloc_req),
      .o_alloc_desc      (wb_alloc_desc),
      .o_alloc_place_bad (wb_alloc_place_bad),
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
      .i_handoff_ready   (ev_handoff_ready),
      .o_handoff_idx     (wb_handoff_idx),
      .i_main_free       (done_free_wb),
      .i_main_free_idx   (done_free_idx),
      .o_free            (wb_free),
      .o_free_idx        (wb_free_idx)
  );

  // Answers, events and counters
  mly_ftab_out u_out (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_done_valid  (done_rsp_valid),
      .o_done_grant  (done_grant),
      .i_done        (done_rsp),
      .i_wb_valid    (wb_rsp_valid),
      .o_wb_ready    (wb_rsp_ready),
      .i_wb          (wb_rsp),
      .i_rd_valid    (rd_rsp_valid),
      .o_rd_grant    (rd_rsp_grant),
      .i_rd          (rd_rsp),
      .o_rsp_valid   (o_rsp_valid),
      .i_rsp_ready   (i_rsp_ready),
      .o_rsp         (o_rsp),
      .o_wb_rsp_valid(o_wb_rsp_valid),
      .i_wb_rsp_ready(i_wb_rsp_ready),
      .o_wb_rsp      (o_wb_rsp),
      .i_merr_valid  (done_merr_valid),
      .i_merr_flow   (done_merr_flow),
      .i_merr_port   (done_merr_port),
      .i_merr_write  (done_merr_write),
      .i_bad_overflow(bad_overflow),
      .o_evt_valid   (o_evt_valid),
      .i_evt_ready   (i_evt_ready),
      .o_evt         (o_evt),
      .i_cnt_insert  (done_cnt_insert),
      .i_cnt_rd_err  (done_cnt_rd_err),
      .i_cnt_wr_err  (done_cnt_wr_err),
      .o_cnt_inc     (o_cnt_inc)
  );

  // Tracking entries
  mly_ftab_entry u_entry (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .o_state(state),
      .i_i1_go(i1_go),
      .i_i1_alloc(i1_alloc),
      .i_alloc_onehot(alloc_onehot),
      .i_i1_op_r(i1_op_r),
      .i_i1_defer(i1_defer),
      .i_attach_idx(attach_idx),
      .i_i1_park(i1_park),
      .i_tail_idx(tail_idx),
      .i_i1_resume_r(i1_resume_r),
      .i_i1_idx_r(i1_idx_r),
      .i_i1_idx(i1_idx),
      .i_i2_fire(i2_fire),
      .i_i2_idx_r(i2_idx_r),
      .i_i2_ar_need(i2_ar_need),
      .i_i2_job_need(i2_job_need),
      .i_wb_alloc(wb_alloc),
      .i_wb_alloc_onehot(wb_alloc_onehot),
      .i_wb_alloc_park(wb_alloc_park),
      .i_wb_alloc_tail(wb_alloc_tail),
      .i_wb_alloc_bucket(wb_alloc_req.bucket),
      .i_wb_alloc_place_bad(wb_alloc_place_bad),
      .i_wb_job_take(wb_job_take),
      .i_wb_job_id(wb_job_id),
      .i_wb_free(wb_free),
      .i_wb_free_idx(wb_free_idx),
      .i_done_free(done_free),
      .i_done_free_idx(done_free_idx),
      .i_done_rd_set(done_rd_set),
      .i_done_rd_idx(done_rd_idx),
      .i_done_rd_pend(done_rd_pend),
      .i_done_rd_round2(done_rd_round2),
      .i_done_wr_set(done_wr_set),
      .i_done_wr_idx(done_wr_idx),
      .i_done_wr_pend(done_wr_pend),
      .i_done_wr_place_bad(done_wr_place_bad),
      .i_done_dep_resolve(done_dep_resolve),
      .i_done_dep_idx(done_dep_idx),
      .i_done_dep_hit(done_dep_hit),
      .i_done_wait(done_wait),
      .i_done_wait_idx(done_wait_idx),
      .i_rd_last(rd_last),
      .i_rd_idx(rd_idx),
      .i_rd_hit(rd_hit),
      .i_rd_rehit(rd_rehit),
      .i_rd_err(rd_err),
      .i_b_take(b_take),
      .i_b(i_b)
  );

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
          OUTSTANDING_W'(done_free && !done_free_init) - OUTSTANDING_W'(wb_free);
    end
  end

  always_comb begin
    for (int q = 0; q < 2; q++) begin
      job_bucket[q] = bucket_t'(job_push_data[q].shape.addr >> PAIR_SHIFT);
    end
    for (int e = 0; e < FT_ENTRIES; e++) begin
      other_writers[e] = state.busy[e] && (state.wr_pend[0][e] || state.wr_pend[1][e]) && (
          (job_push[0] && state.bucket[e] == job_bucket[0] && ft_idx_t'(e) != job_push_data[0].id) ||
          (job_push[1] && state.bucket[e] == job_bucket[1] && ft_idx_t'(e) != job_push_data[1].id));
    end
  end

  a_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    outstanding_r <= OUTSTANDING_W'(FT_ENTRIES + 8));
  a_retire_accepted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    done_free && !done_free_init |-> outstanding_r != '0);
  a_one_writer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) other_writers == '0);
  a_release_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) done_free |-> state.busy[done_free_idx]);
  a_two_frees :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    done_free && wb_free |-> done_free_idx != wb_free_idx);
  a_req_no_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_req_valid |-> i_req.op != FOP_WRITE);

  for (genvar q = 0; q < 2; q++) begin : g_sva
    a_ar_id_once :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ar_push[q] |-> !state.rd_pend[q][ar_push_data[q].id]);
    a_aw_id_once :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      job_push[q] |-> !state.wr_pend[q][job_push_data[q].id]);
    a_r_id_known :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_r_valid[q] && o_r_ready[q] |-> state.rd_pend[q][i_r[q].id]);
    a_b_id_known :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) b_take[q] |-> state.wr_pend[q][i_b[q].id]);
    a_ar_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ar_valid[q] && !i_ar_ready[q] |=> o_ar_valid[q] && $stable(
        o_ar[q]
    ));
  end

`endif

endmodule
