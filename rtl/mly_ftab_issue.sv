// Flow table request lane. Requests and initialization buckets pass I0, which takes woken entries
// first and compares the bucket with every entry in flight, I1, which parks, attaches or takes a
// request entry, and I2, which plans the reads from the hint bits. A new lookup reads its hint bits
// when it is taken, so they arrive as it reaches I2, and a woken lookup reads them in I1 and waits
// there for them. A new request enters I1 only with an entry certain, and never before an earlier
// write-back of its bucket.
/* verilator lint_off PINCONNECTEMPTY */
// Unused FIFO counts and arbiter outputs are left open
module mly_ftab_issue
  import mly_pkg::*;
  import mly_ftab_pkg::*;
#(
    parameter int unsigned LOG2_MAX = TAB_LOG2_MAX
) (
    input logic i_clk,
    input logic i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the table size is used here
    input cfg_t i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    // Requests and table initialization
    input logic i_req_valid,
    output logic o_req_ready,
    input ftab_req_t i_req,
    input logic i_init_start,
    output logic o_init_busy,
    output logic o_init_done,
    // Write-back lane and tracking entries
    input logic i_wb_taken,
    input logic i_wb_left,
    input logic [1:0] i_wb_place_valid,
    input bucket_t [1:0] i_wb_place_bucket,
    /* verilator lint_off UNUSEDSIGNAL */
    // Each reader looks at some of the entry flags
    input ft_state_t i_state,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [FT_ENTRIES-1:0] i_freeing,
    input logic i_wb_alloc,
    input table_idx_t i_wb_alloc_idx,
    input logic [TABLE_ENTRIES-1:0] i_wb_alloc_onehot,
    input ft_desc_t i_wb_alloc_desc,
    input logic i_wb_alloc_park,
    input ft_idx_t i_wb_alloc_tail,
    input logic i_done_free,
    input ft_idx_t i_done_free_idx,
    input logic i_done_free_wb,
    input logic i_done_free_init,
    input logic i_wb_free,
    input ft_idx_t i_wb_free_idx,
    input logic i_done_hint_valid,
    input hint_upd_t i_done_hint,
    input logic [TAB_WAYS-1:0] i_i1_bad,
    input logic [1:0] i_ar_fifo_ready,
    input logic [1:0] i_done_ar_held,
    input logic [1:0] i_job_ready,
    input logic [1:0] i_done_job_held,
    input logic i_start_ready,
    // Decisions and commands
    output bucket_t o_bucket_mask,
    output logic [TABLE_ENTRIES-1:0] o_alloc_onehot,
    output ft_idx_t o_attach_idx,
    output logic o_i1_alloc,
    output logic o_i1_defer,
    output logic o_i1_go,
    output ft_idx_t o_i1_idx,
    output ft_idx_t o_i1_resume_idx,
    output ft_op_t o_i1_op,
    output logic o_i1_park,
    output logic o_i1_resume,
    output ft_idx_t o_tail_idx,
    output logic o_i1_waiting,
    output logic o_req_left,
    output older_t o_wb_older,
    output logic [1:0] o_req_place_valid,
    output bucket_t [1:0] o_req_place_bucket,
    output axi_a_t [1:0] o_i2_ar,
    output logic [1:0] o_i2_ar_need,
    output logic o_i2_fire,
    output ft_idx_t o_i2_idx,
    output wr_job_t [1:0] o_i2_job,
    output logic [1:0] o_i2_job_need,
    output logic [TAB_WAYS-1:0] o_i2_mask,
    output logic o_i2_start,
    output logic o_i2_place_bad,
    output logic o_hint_upd_ready,
    // Keys of new entries, and a lookup that reads beside a write-back, written in I1
    output logic o_key_we,
    output table_idx_t o_key_idx,
    output ft_idx_t o_done_key_idx,
    output flow_key_t o_key,
    output logic [RTIME_W-1:0] o_seen,
    output logic o_dep_we,
    output table_idx_t o_dep_idx,
    output ft_dep_t o_dep,
    // Descriptor of a new request entry
    output logic o_desc_we,
    output table_idx_t o_desc_idx,
    output ft_desc_t o_desc
);

  localparam int unsigned INIT_CNT_W = LOG2_MAX + 1;
  localparam int unsigned FREE_CNT_W = TABLE_IDX_W + 2;
  localparam int unsigned WAKE_WAIT_MAX = 12;

  // Configured size
  logic [4:0] log2_eff;

  always_comb begin
    log2_eff = i_cfg.table_log2;
    if (log2_eff < 5'(TAB_LOG2_MIN)) begin
      log2_eff = 5'(TAB_LOG2_MIN);
    end else if (log2_eff > 5'(LOG2_MAX)) begin
      log2_eff = 5'(LOG2_MAX);
    end
    o_bucket_mask = bucket_t'((64'(1) << log2_eff) - 1);
  end

  // Arrival order over both lanes: each waiting operation counts the earlier ones of the other
  // lane that still wait for an entry. A write-back taken with a request counts as the earlier.
  older_t req_head_older;
  older_t req_older;

  assign req_older = older_t'($countones(
      i_wb_place_valid
  )) - older_t'(i_wb_left) + older_t'(i_wb_taken);
  assign o_wb_older = older_t'($countones(
      o_req_place_valid
  )) + older_t'(o_i1_waiting) - older_t'(o_req_left);

  // Hint reads: a new lookup's when it is taken, a woken lookup's from I1
  logic hint_early;
  logic hint_early_ready;
  logic hint_late_ready;
  logic i1_late;

  // Request queue
  logic req_fifo_ready;
  logic req_head_valid;
  logic req_head_pop;
  ftab_req_t req_in;
  ftab_req_t req_head;

  always_comb begin
    req_in = i_req;
    req_in.bucket = i_req.bucket & o_bucket_mask;
  end

  // Requests may enter a full queue as the head leaves it
  mly_ftab_inq #(
      .REGISTERED_READY(1'b0)
  ) u_req (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_valid       (i_req_valid && o_req_ready),
      .o_ready       (req_fifo_ready),
      .i_req         (req_in),
      .i_older       (req_older),
      .i_other_left  (i_wb_left),
      .o_valid       (req_head_valid),
      .i_pop         (req_head_pop),
      .o_req         (req_head),
      .o_place_valid (o_req_place_valid),
      .o_older       (req_head_older),
      .o_place_bucket(o_req_place_bucket)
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
  assign o_req_ready = i_rst_n && req_fifo_ready && !o_init_busy && hint_early_ready;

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
  ft_op_t i1_new_r;
  logic [FT_ENTRIES-1:0] i1_match_r;
  logic [FT_ENTRIES-1:0] i1_freeing;
  logic [FT_ENTRIES-1:0] i1_live;
  logic [FT_ENTRIES-1:0] i1_attach;
  logic [FT_ENTRIES-1:0] i1_tail;
  logic i1_lookup;
  logic i1_hint;

  // Stage I2, hint bits and memory commands
  logic i2_valid_r;
  ft_op_t i2_op_r;
  logic i2_defer_r;
  table_idx_t i2_attach_r;
  logic i2_park_r;
  logic i2_resume_r;
  logic [TAB_WAYS-1:0] i2_bad_r;
  logic i2_load;
  logic i2_early_r;
  logic i2_late_r;
  logic [1:0] hint_bits;


  // Free entries
  ft_idx_t alloc_idx;
  logic free_avail;
  table_idx_t free_next;
  logic [FREE_CNT_W-1:0] free_count;

  // I0 source: a woken entry first, then initialization while it runs, then a new request. A new
  // operation enters I1 only when an entry is certain to be free for it, so that it never holds
  // I1 against the woken entries whose completion frees the entries it waits for.
  assign i0_new_ok = free_count > FREE_CNT_W'(o_i1_go && o_i1_alloc);
  assign i0_resume = wake_valid;

  // A new request waits while a write-back that came no later than it waits on its bucket
  always_comb begin
    i0_wb_first = 1'b0;
    for (int k = 0; k < 2; k++) begin
      if (i_wb_place_valid[k] && i_wb_place_bucket[k] == req_head.bucket &&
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

  // A woken entry brings only its index, and I1 reads its fields
  always_comb begin
    i0_op = '0;
    if (i0_resume) begin
      i0_valid = 1'b1;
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
      i0_match[e] = i_state.busy[e] && (i_state.bucket[e] == i0_op.req.bucket);
    end
    // The entries taken in this cycle are not in the table yet
    if (o_i1_go && o_i1_alloc && o_i1_op.req.bucket == i0_op.req.bucket) begin
      i0_match[TABLE_ENTRIES-1:0] = i0_match[TABLE_ENTRIES-1:0] | o_alloc_onehot;
    end
    if (i_wb_alloc && i_wb_alloc_desc.bucket == i0_op.req.bucket) begin
      i0_match[FT_ENTRIES-1:TABLE_ENTRIES] = i0_match[FT_ENTRIES-1:TABLE_ENTRIES] |
          i_wb_alloc_onehot;
    end
  end

  assign i1_load = !i1_valid_r || o_i1_go;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      i1_valid_r <= 1'b0;
    end else if (i1_load) begin
      i1_valid_r <= i0_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i1_load && i0_valid) begin
      i1_new_r <= i0_op;
      i1_match_r <= i0_match;
      o_i1_resume <= i0_resume;
      o_i1_resume_idx <= wake_head;
    end
  end

  // Fields of a woken entry
  ft_idx_t  i1_resume_next;
  ft_desc_t i1_desc;

  assign i1_resume_next = (i1_load && i0_valid) ? wake_head : o_i1_resume_idx;

  mly_ftab_desc u_i1_desc (
      .i_clk     (i_clk),
      .i_req_we  (o_desc_we),
      .i_req_idx (o_desc_idx),
      .i_req_desc(o_desc),
      .i_wb_we   (i_wb_alloc),
      .i_wb_idx  (i_wb_alloc_idx),
      .i_wb_desc (i_wb_alloc_desc),
      .i_re      (1'b1),
      .i_raddr   (i1_resume_next),
      .o_desc    (i1_desc)
  );

  assign o_i1_op = o_i1_resume ? op_of(i1_desc) : i1_new_r;

  // I1: a lookup may wait on one write in flight, and every other request on a busy bucket parks
  // behind the last entry of that bucket. A woken entry goes on with the entry it holds.
  // An entry that is freed in this cycle can no longer wake a successor
  assign i1_freeing = i_freeing;
  assign i1_live = i1_match_r & i_state.busy & ~i1_freeing;
  assign i1_attach = i1_live & i_state.wr_class & i_state.wb_wait & ~i_state.dep_valid & ~i_state.next_valid;
  assign i1_tail = i1_live & ~i_state.dep_valid & ~i_state.next_valid;
  assign i1_lookup = !o_i1_op.init && (o_i1_op.req.op == FOP_LOOKUP);
  assign o_i1_defer = !o_i1_resume && i1_lookup && (i1_attach != '0) && (i1_live == i1_attach);
  assign o_i1_park = !o_i1_resume && !o_i1_defer && (i1_live != '0);
  assign o_i1_alloc = !o_i1_resume;
  assign i1_hint = !o_i1_op.init &&
      (o_i1_op.req.op == FOP_LOOKUP || o_i1_op.req.op == FOP_LOOKUP_INSERT);
  assign i1_late = o_i1_resume && i1_hint;
  assign o_i1_go = i1_valid_r && (o_i1_resume || free_avail) &&
      (!i1_late || hint_late_ready) && i2_load;
  assign o_i1_idx = o_i1_resume ? o_i1_resume_idx : alloc_idx;

  always_comb begin
    o_attach_idx = '0;
    o_tail_idx   = '0;
    for (int e = 0; e < FT_ENTRIES; e++) begin
      if (i1_attach[e]) begin
        o_attach_idx = o_attach_idx | ft_idx_t'(e);
      end
      if (i1_tail[e]) begin
        o_tail_idx = o_tail_idx | ft_idx_t'(e);
      end
    end
  end

  assign alloc_idx = {1'b0, free_next};
  assign o_i1_waiting = i1_valid_r && !o_i1_resume && !o_i1_op.init;
  assign o_req_left = o_i1_waiting && o_i1_go;
  assign init_alloc = o_i1_go && o_i1_alloc && o_i1_op.init;
  assign init_retire = i_done_free && i_done_free_init;
  assign o_desc_we = o_i1_go && o_i1_alloc;
  assign o_desc_idx = alloc_idx[TABLE_IDX_W-1:0];
  assign o_desc = desc_of(o_i1_op);

  // Keys go to the read ports under the new entry, and to the completion under the write-back
  // that a lookup reads beside, which compares it with the write data
  assign o_key_we = o_i1_go && !o_i1_resume && !o_i1_op.init && (o_i1_op.req.op == FOP_LOOKUP ||
      o_i1_op.req.op == FOP_LOOKUP_INSERT || o_i1_op.req.op == FOP_REPLACE);
  assign o_key_idx = alloc_idx[TABLE_IDX_W-1:0];
  assign o_done_key_idx = o_i1_defer ? o_attach_idx : alloc_idx;
  assign o_key = o_i1_op.req.key;
  assign o_seen = o_i1_op.req.rec.body.last_seen;
  assign o_dep_we = o_i1_go && o_i1_defer;
  assign o_dep_idx = o_attach_idx[TABLE_IDX_W-1:0];
  assign o_dep = '{idx: alloc_idx[TABLE_IDX_W-1:0], tag: o_i1_op.req.tag};

  mly_ftab_free u_free (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .o_valid   (free_avail),
      .o_idx     (free_next),
      .o_onehot  (o_alloc_onehot),
      .i_take    (o_i1_go && o_i1_alloc),
      .i_free    (i_done_free && !i_done_free_wb),
      .i_free_idx(i_done_free_idx[TABLE_IDX_W-1:0]),
      .o_count   (free_count)
  );

  // Hint bits: a new lookup reads when it is taken, a woken lookup from I1
  assign hint_early = i_req_valid && o_req_ready &&
      (i_req.op == FOP_LOOKUP || i_req.op == FOP_LOOKUP_INSERT);

  mly_ftab_bits #(
      .LOG2_MAX(LOG2_MAX)
  ) u_bits (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_early       (hint_early),
      .i_early_bucket(req_in.bucket),
      .o_early_ready (hint_early_ready),
      .i_late        (i1_valid_r && i1_late),
      .i_late_bucket (o_i1_op.req.bucket),
      .o_late_ready  (hint_late_ready),
      .i_go          (o_i1_go),
      .i_i2_early    (i2_valid_r && i2_early_r),
      .i_i2_late     (i2_late_r),
      .i_i2_bucket   (i2_op_r.req.bucket),
      .i_i2_fire     (o_i2_fire),
      .o_bits        (hint_bits),
      .i_upd_valid   (i_done_hint_valid),
      .o_upd_ready   (o_hint_upd_ready),
      .i_upd         (i_done_hint)
  );

  // I2: read plan from the hint bits, then the commands
  assign i2_load = !i2_valid_r || o_i2_fire;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      i2_valid_r <= 1'b0;
    end else if (i2_load) begin
      i2_valid_r <= o_i1_go;
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_i1_go) begin
      i2_early_r <= !o_i1_resume && i1_hint;
      i2_late_r <= i1_late;
      i2_op_r <= o_i1_op;
      o_i2_idx <= o_i1_idx;
      i2_attach_r <= o_attach_idx[TABLE_IDX_W-1:0];
      i2_defer_r <= o_i1_defer;
      i2_park_r <= o_i1_park;
      i2_resume_r <= o_i1_resume;
      i2_bad_r <= i_i1_bad;
    end
  end

  // Way of each write-back entry, read for the write-back that I2's lookup reads beside
  way_t wb_way;

  mly_ftab_rf #(
      .WIDTH(WAY_W),
      .DEPTH(TABLE_ENTRIES)
  ) u_wb_way (
      .i_clk  (i_clk),
      .i_we   (i_wb_alloc),
      .i_waddr(i_wb_alloc_idx),
      .i_wdata(i_wb_alloc_desc.way),
      .i_re   (1'b1),
      .i_raddr(o_i1_go ? o_attach_idx[TABLE_IDX_W-1:0] : i2_attach_r),
      .o_rdata(wb_way)
  );

  /* verilator lint_off UNUSEDSIGNAL */
  // The request copy carries fields that other operations use
  always_comb begin
    ftab_req_t req;
    logic home_pair;
    req = i2_op_r.req;
    home_pair = req.home_way[1];
    o_i2_mask = '0;
    o_i2_job_need = '0;
    o_i2_job = '0;
    if (i2_op_r.init) begin
      for (int q = 0; q < 2; q++) begin
        o_i2_job_need[q] = 1'b1;
        o_i2_job[q].id = o_i2_idx;
        o_i2_job[q].shape.addr = bucket_addr(req.bucket);
        o_i2_job[q].shape.last_beat = 2'd3;
        o_i2_job[q].zero = 1'b1;
      end
    end else begin
      case (req.op)
        FOP_LOOKUP, FOP_LOOKUP_INSERT: begin
          // Home way always, its partner and the other pair as their bits say
          o_i2_mask[2*home_pair+:2] = hint_bits[home_pair] ? 2'b11 :
              (req.home_way[0] ? 2'b10 : 2'b01);
          o_i2_mask[2*(!home_pair)+:2] = hint_bits[!home_pair] ? 2'b11 : 2'b00;
          // The way that the write-back beside it writes is taken from the write data
          if (i2_defer_r) begin
            o_i2_mask[wb_way] = 1'b0;
          end
        end
        FOP_DELETE, FOP_REPLACE: begin
          o_i2_mask[2*req.way[1]+:2] = 2'b11;
          // A replace of a bad way reads the whole bucket to answer it as full
          if (req.op == FOP_REPLACE && i2_bad_r[req.way]) begin
            o_i2_mask = '1;
          end
        end
        FOP_WALK: begin
          o_i2_mask = '1;
        end
        default: begin
          // Only a woken write-back comes here, and the completion stage sends it
        end
      endcase
    end

    // A lookup beside a write-back with no way left to read goes straight to completion
    o_i2_start = i2_defer_r && (o_i2_mask == '0);
    if (i2_park_r) begin
      o_i2_job_need = '0;
    end else if (i2_resume_r) begin
      if (!i2_op_r.init && req.op == FOP_WRITE) begin
        o_i2_job_need = '0;
        o_i2_start = 1'b1;
      end
    end

    for (int q = 0; q < 2; q++) begin
      o_i2_ar_need[q] = (o_i2_mask[2*q+:2] != 2'b00) && !i2_park_r;
      o_i2_ar[q] = read_cmd(o_i2_idx, req.bucket, o_i2_mask[2*q+:2]);
    end
  end
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    o_i2_fire = i2_valid_r && (!o_i2_start || i_start_ready);
    for (int q = 0; q < 2; q++) begin
      if (o_i2_ar_need[q] && (!i_ar_fifo_ready[q] || i_done_ar_held[q])) begin
        o_i2_fire = 1'b0;
      end
      if (o_i2_job_need[q] && (!i_job_ready[q] || i_done_job_held[q])) begin
        o_i2_fire = 1'b0;
      end
    end
  end

  // Parked entries whose predecessor has finished, one place per entry in each queue. The link is
  // read in the cycle of the free, so the successor joins its queue one cycle later.
  logic [1:0] wake_push;
  ft_idx_t [1:0] wake_push_idx;
  logic [1:0] wake_link_wb_r;
  ft_idx_t [1:0] free_idx;
  table_idx_t [1:0] link_req;
  table_idx_t [1:0] link_wb;

  assign free_idx = {i_wb_free_idx, i_done_free_idx};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wake_push <= '0;
    end else begin
      wake_push <= {
        i_wb_free && i_state.next_valid[i_wb_free_idx],
        i_done_free && i_state.next_valid[i_done_free_idx]
      };
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < 2; k++) begin
      wake_link_wb_r[k] <= i_state.next_wb[free_idx[k]];
    end
  end

  // Links written by each lane, read at each completion's free
  for (genvar k = 0; k < 2; k++) begin : g_link
    mly_ftab_rf #(
        .WIDTH(TABLE_IDX_W),
        .DEPTH(FT_ENTRIES)
    ) u_link_req (
        .i_clk  (i_clk),
        .i_we   (o_i1_go && o_i1_park),
        .i_waddr(o_tail_idx),
        .i_wdata(alloc_idx[TABLE_IDX_W-1:0]),
        .i_re   (1'b1),
        .i_raddr(free_idx[k]),
        .o_rdata(link_req[k])
    );

    mly_ftab_rf #(
        .WIDTH(TABLE_IDX_W),
        .DEPTH(FT_ENTRIES)
    ) u_link_wb (
        .i_clk  (i_clk),
        .i_we   (i_wb_alloc && i_wb_alloc_park),
        .i_waddr(i_wb_alloc_tail),
        .i_wdata(i_wb_alloc_idx),
        .i_re   (1'b1),
        .i_raddr(free_idx[k]),
        .o_rdata(link_wb[k])
    );

    assign wake_push_idx[k] = wake_link_wb_r[k] ? {1'b1, link_wb[k]} : {1'b0, link_req[k]};
  end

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


`ifndef SYNTHESIS
  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_i1_go && o_i1_alloc |-> !i_state.busy[alloc_idx]);
  a_link_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (!(o_i1_go && o_i1_park) || !i_state.next_valid[o_tail_idx]) &&
    (!(i_wb_alloc && i_wb_alloc_park) || !i_state.next_valid[i_wb_alloc_tail]) &&
    (!(o_i1_go && o_i1_park && i_wb_alloc && i_wb_alloc_park) || o_tail_idx != i_wb_alloc_tail));
  a_lane_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wb_alloc && i1_valid_r && !o_i1_resume && !o_i1_op.init |->
      i_wb_alloc_desc.bucket != o_i1_op.req.bucket);
  a_req_table :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_i1_go && o_i1_alloc |-> !alloc_idx[TABLE_IDX_W]);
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
    parked = $countones(i_state.park);
    waiting = $countones(i_state.next_valid) + $countones(wake_push) + 32'(wake_q_count[0]) +
        32'(wake_q_count[1]) + 32'(i1_valid_r && o_i1_resume);
    one_tail = $onehot(i1_tail);
  end

  a_park_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) parked == waiting);
  a_park_tail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_i1_go && o_i1_park |-> one_tail && i_state.busy[o_tail_idx]);
  for (genvar k = 0; k < 2; k++) begin : g_sva_wake
    a_wake_parked :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wake_push[k] |-> i_state.park[wake_push_idx[k]] && wake_q_ready[k]);
    a_wake_wait :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) wake_wait_r[k] < 4'(WAKE_WAIT_MAX));
  end
  a_parked_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (!i_done_free || !i_state.park[i_done_free_idx]) && (!i_wb_free || !i_state.park[i_wb_free_idx]));
  a_resume_parked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_i1_go && o_i1_resume |-> i_state.park[o_i1_resume_idx] && i_state.busy[o_i1_resume_idx]);
  a_new_has_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i1_valid_r && !o_i1_resume |-> free_avail);
  a_no_bucket_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i1_valid_r && !o_i1_go && i2_load |-> i1_late);


  for (genvar q = 0; q < 2; q++) begin : g_sva
    a_one_ar_source :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_done_ar_held[q] && o_i2_fire && o_i2_ar_need[q]));
  end

`endif

  assign o_i2_place_bad = i2_bad_r[i2_op_r.req.way];

endmodule
