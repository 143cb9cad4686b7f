// Flow table tracking entries of both tables, the flags that change while an entry is in flight.
// Each entry is taken by a lane, linked into its bucket's chain, marked with the commands it has
// in flight and the errors and hits its returns bring, and released by one of the two completions.
// Fields fixed at allocation sit in the entry register files, and only the bucket is kept here as
// well, because every entry compares it at once.
module mly_ftab_entry
  import mly_pkg::*;
  import mly_ftab_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    // Request lane: allocation in I1, a woken entry going on, commands in I2
    input  logic                           i_i1_go,
    input  logic                           i_i1_alloc,
    input  logic       [TABLE_ENTRIES-1:0] i_alloc_onehot,
    /* verilator lint_off UNUSEDSIGNAL */
    // The key and record of the request are kept in the entry RAMs
    input  ft_op_t                         i_i1_op_r,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                           i_i1_defer,
    input  ft_idx_t                        i_attach_idx,
    input  logic                           i_i1_park,
    input  ft_idx_t                        i_tail_idx,
    input  logic                           i_i1_resume_r,
    input  ft_idx_t                        i_i1_idx_r,
    input  ft_idx_t                        i_i1_idx,
    input  logic                           i_i2_fire,
    input  ft_idx_t                        i_i2_idx_r,
    input  logic       [              1:0] i_i2_ar_need,
    input  logic       [              1:0] i_i2_job_need,
    // Write-back lane
    input  logic                           i_wb_alloc,
    input  logic       [TABLE_ENTRIES-1:0] i_wb_alloc_onehot,
    input  logic                           i_wb_alloc_park,
    input  ft_idx_t                        i_wb_alloc_tail,
    input  bucket_t                        i_wb_alloc_bucket,
    input  logic                           i_wb_alloc_place_bad,
    input  logic       [              1:0] i_wb_job_take,
    input  ft_idx_t    [              1:0] i_wb_job_id,
    input  logic                           i_wb_free,
    input  ft_idx_t                        i_wb_free_idx,
    // Main completion
    input  logic                           i_done_free,
    input  ft_idx_t                        i_done_free_idx,
    input  logic                           i_done_rd_set,
    input  ft_idx_t                        i_done_rd_idx,
    input  logic       [              1:0] i_done_rd_pend,
    input  logic                           i_done_rd_round2,
    input  logic                           i_done_wr_set,
    input  ft_idx_t                        i_done_wr_idx,
    input  logic       [              1:0] i_done_wr_pend,
    input  logic                           i_done_wr_place_bad,
    input  logic                           i_done_dep_resolve,
    input  table_idx_t                     i_done_dep_idx,
    input  logic                           i_done_dep_hit,
    input  logic                           i_done_wait,
    input  ft_idx_t                        i_done_wait_idx,
    // Port returns
    input  logic       [              1:0] i_rd_last,
    input  ft_idx_t    [              1:0] i_rd_idx,
    input  logic       [              1:0] i_rd_hit,
    input  logic       [              1:0] i_rd_rehit,
    input  logic       [              1:0] i_rd_err,
    input  logic       [              1:0] i_b_take,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the ID and the response code are used
    input  axi_b_t     [              1:0] i_b,
    /* verilator lint_on UNUSEDSIGNAL */
    // Entry state,
    // Entry state
    output ft_state_t                      o_state
);

  logic [FT_ENTRIES-1:0] busy_r;
  logic [FT_ENTRIES-1:0] wr_class_r;
  logic [FT_ENTRIES-1:0] wb_wait_r;
  logic [FT_ENTRIES-1:0] dep_valid_r;
  logic [FT_ENTRIES-1:0] lk_wait_r;
  logic [FT_ENTRIES-1:0] rdone_r;
  logic [FT_ENTRIES-1:0] park_r;
  logic [FT_ENTRIES-1:0] next_valid_r;
  logic [FT_ENTRIES-1:0] next_wb_r;
  logic [FT_ENTRIES-1:0] hit_r;
  logic [FT_ENTRIES-1:0] rehit_r;
  logic [FT_ENTRIES-1:0] rd_err_r;
  logic [FT_ENTRIES-1:0] wr_err_r;
  logic [FT_ENTRIES-1:0][1:0] err_port_r;
  logic [FT_ENTRIES-1:0] wphase_r;
  logic [FT_ENTRIES-1:0] round2_r;
  logic [FT_ENTRIES-1:0] place_bad_r;
  logic [TABLE_ENTRIES-1:0] writer_r;
  bucket_t [FT_ENTRIES-1:0] bucket_r;
  logic [1:0][FT_ENTRIES-1:0] rd_pend_r;
  logic [1:0][FT_ENTRIES-1:0] wr_pend_r;

  // Taking, linking, commands, returns and release
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= '0;
      wr_class_r <= '0;
      wb_wait_r <= '0;
      dep_valid_r <= '0;
      lk_wait_r <= '0;
      rdone_r <= '0;
      park_r <= '0;
      next_valid_r <= '0;
      rd_pend_r <= '0;
      wr_pend_r <= '0;
    end else begin
      // Allocation
      if (i_i1_go && i_i1_alloc) begin
        for (int e = 0; e < TABLE_ENTRIES; e++) begin
          if (i_alloc_onehot[e]) begin
            busy_r[e] <= 1'b1;
            wr_class_r[e] <= 1'b0;
            wb_wait_r[e] <= 1'b0;
            dep_valid_r[e] <= 1'b0;
            lk_wait_r[e] <= i_i1_defer;
            rdone_r[e] <= 1'b0;
            park_r[e] <= i_i1_park;
            next_valid_r[e] <= 1'b0;
          end
        end
      end
      if (i_wb_alloc) begin
        for (int e = 0; e < TABLE_ENTRIES; e++) begin
          if (i_wb_alloc_onehot[e]) begin
            busy_r[TABLE_ENTRIES+e] <= 1'b1;
            wr_class_r[TABLE_ENTRIES+e] <= 1'b1;
            wb_wait_r[TABLE_ENTRIES+e] <= !i_wb_alloc_park;
            dep_valid_r[TABLE_ENTRIES+e] <= 1'b0;
            lk_wait_r[TABLE_ENTRIES+e] <= 1'b0;
            rdone_r[TABLE_ENTRIES+e] <= 1'b0;
            park_r[TABLE_ENTRIES+e] <= i_wb_alloc_park;
            next_valid_r[TABLE_ENTRIES+e] <= 1'b0;
          end
        end
        if (i_wb_alloc_park) begin
          next_valid_r[i_wb_alloc_tail] <= 1'b1;
        end
      end
      if (i_i1_go && i_i1_alloc) begin
        if (i_i1_defer) begin
          dep_valid_r[i_attach_idx] <= 1'b1;
        end
        if (i_i1_park) begin
          next_valid_r[i_tail_idx] <= 1'b1;
        end
      end
      if (i_i1_go && i_i1_resume_r) begin
        park_r[i_i1_idx_r] <= 1'b0;
        if (!i_i1_op_r.init && i_i1_op_r.req.op == FOP_WRITE) begin
          wb_wait_r[i_i1_idx_r] <= 1'b1;
        end
      end

      // A lookup beside a write-back: its reads wait, or the write-back has finished
      if (i_done_wait) begin
        rdone_r[i_done_wait_idx] <= 1'b1;
      end
      if (i_done_dep_resolve) begin
        lk_wait_r[{1'b0, i_done_dep_idx}] <= 1'b0;
      end

      // Commands sent
      if (i_i2_fire) begin
        for (int q = 0; q < 2; q++) begin
          rd_pend_r[q][i_i2_idx_r] <= i_i2_ar_need[q];
          wr_pend_r[q][i_i2_idx_r] <= i_i2_job_need[q];
        end
      end
      if (i_done_rd_set) begin
        for (int q = 0; q < 2; q++) begin
          if (i_done_rd_pend[q]) begin
            rd_pend_r[q][i_done_rd_idx] <= 1'b1;
          end
        end
      end
      if (i_done_wr_set) begin
        for (int q = 0; q < 2; q++) begin
          if (i_done_wr_pend[q]) begin
            wr_pend_r[q][i_done_wr_idx] <= 1'b1;
          end
        end
      end

      // New write-backs, pending from the cycle their job joins the port queue
      for (int q = 0; q < 2; q++) begin
        if (i_wb_job_take[q]) begin
          wr_pend_r[q][i_wb_job_id[q]] <= 1'b1;
        end
      end

      // Returns
      for (int q = 0; q < 2; q++) begin
        if (i_rd_last[q]) begin
          rd_pend_r[q][i_rd_idx[q]] <= 1'b0;
        end
        if (i_b_take[q]) begin
          wr_pend_r[q][i_b[q].id] <= 1'b0;
          wb_wait_r[i_b[q].id] <= 1'b0;
        end
      end

      // Release
      if (i_done_free) begin
        busy_r[i_done_free_idx] <= 1'b0;
        wr_class_r[i_done_free_idx] <= 1'b0;
        wb_wait_r[i_done_free_idx] <= 1'b0;
        dep_valid_r[i_done_free_idx] <= 1'b0;
        lk_wait_r[i_done_free_idx] <= 1'b0;
        next_valid_r[i_done_free_idx] <= 1'b0;
      end
      if (i_wb_free) begin
        busy_r[i_wb_free_idx] <= 1'b0;
        wr_class_r[i_wb_free_idx] <= 1'b0;
        wb_wait_r[i_wb_free_idx] <= 1'b0;
        dep_valid_r[i_wb_free_idx] <= 1'b0;
        next_valid_r[i_wb_free_idx] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    // Allocation and links
    if (i_wb_alloc) begin
      for (int e = 0; e < TABLE_ENTRIES; e++) begin
        if (i_wb_alloc_onehot[e]) begin
          bucket_r[TABLE_ENTRIES+e] <= i_wb_alloc_bucket;
        end
      end
      if (i_wb_alloc_park) begin
        next_wb_r[i_wb_alloc_tail] <= 1'b1;
      end
    end
    if (i_i1_go && i_i1_alloc) begin
      for (int e = 0; e < TABLE_ENTRIES; e++) begin
        if (i_alloc_onehot[e]) begin
          bucket_r[e] <= i_i1_op_r.req.bucket;
        end
      end
      if (i_i1_park) begin
        next_wb_r[i_tail_idx] <= 1'b0;
      end
    end

    // A woken write is sent by the completion stage, which sets its write phase
    if (i_i1_go) begin
      hit_r[i_i1_idx] <= 1'b0;
      rehit_r[i_i1_idx] <= 1'b0;
      rd_err_r[i_i1_idx] <= 1'b0;
      wr_err_r[i_i1_idx] <= 1'b0;
      err_port_r[i_i1_idx] <= '0;
      round2_r[i_i1_idx] <= 1'b0;
      writer_r[i_i1_idx[TABLE_IDX_W-1:0]] <= !i_i1_op_r.init &&
          (i_i1_op_r.req.op == FOP_LOOKUP_INSERT || i_i1_op_r.req.op == FOP_DELETE ||
           i_i1_op_r.req.op == FOP_REPLACE);
      wphase_r[i_i1_idx] <= !i_i1_park &&
          (i_i1_op_r.init || (!i_i1_resume_r && i_i1_op_r.req.op == FOP_WRITE));
    end
    if (i_wb_alloc) begin
      for (int e = 0; e < TABLE_ENTRIES; e++) begin
        if (i_wb_alloc_onehot[e]) begin
          hit_r[TABLE_ENTRIES+e] <= 1'b0;
          rehit_r[TABLE_ENTRIES+e] <= 1'b0;
          rd_err_r[TABLE_ENTRIES+e] <= 1'b0;
          wr_err_r[TABLE_ENTRIES+e] <= 1'b0;
          err_port_r[TABLE_ENTRIES+e] <= '0;
          round2_r[TABLE_ENTRIES+e] <= 1'b0;
          wphase_r[TABLE_ENTRIES+e] <= !i_wb_alloc_park;
          place_bad_r[TABLE_ENTRIES+e] <= i_wb_alloc_place_bad;
        end
      end
    end

    if (i_done_rd_set) begin
      wphase_r[i_done_rd_idx] <= 1'b0;
      rehit_r[i_done_rd_idx]  <= 1'b0;
      if (i_done_rd_round2) begin
        round2_r[i_done_rd_idx] <= 1'b1;
      end
    end
    if (i_done_wr_set) begin
      wphase_r[i_done_wr_idx] <= 1'b1;
      place_bad_r[i_done_wr_idx] <= i_done_wr_place_bad;
      err_port_r[i_done_wr_idx] <= '0;
    end

    if (i_done_dep_resolve && i_done_dep_hit) begin
      hit_r[{1'b0, i_done_dep_idx}] <= 1'b1;
    end

    // Returns
    for (int q = 0; q < 2; q++) begin
      if (i_rd_hit[q]) begin
        hit_r[i_rd_idx[q]] <= 1'b1;
      end
      if (i_rd_rehit[q]) begin
        rehit_r[i_rd_idx[q]] <= 1'b1;
      end
      if (i_rd_err[q]) begin
        rd_err_r[i_rd_idx[q]] <= 1'b1;
        err_port_r[i_rd_idx[q]][q] <= 1'b1;
      end
      if (i_b_take[q] && i_b[q].resp != AXI_OKAY) begin
        wr_err_r[i_b[q].id] <= 1'b1;
        err_port_r[i_b[q].id][q] <= 1'b1;
      end
    end
  end

  assign o_state = '{
          busy: busy_r,
          wr_class: wr_class_r,
          wb_wait: wb_wait_r,
          dep_valid: dep_valid_r,
          lk_wait: lk_wait_r,
          rdone: rdone_r,
          park: park_r,
          next_valid: next_valid_r,
          next_wb: next_wb_r,
          hit: hit_r,
          rehit: rehit_r,
          rd_err: rd_err_r,
          wr_err: wr_err_r,
          err_port: err_port_r,
          wphase: wphase_r,
          round2: round2_r,
          writer: writer_r,
          place_bad: place_bad_r,
          bucket: bucket_r,
          rd_pend: rd_pend_r,
          wr_pend: wr_pend_r
      };

endmodule
