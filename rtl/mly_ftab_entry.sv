// Flow table tracking entries of both tables, the flags that change while an entry is in flight.
// Each entry is taken by a lane, linked into its bucket's chain, marked with the commands it has
// in flight and the errors and hits its returns bring, and released by one of the two completions.
// Fields fixed at allocation sit in the entry register files, and only the bucket is kept here as
// well, because every entry compares it at once.
module mly_ftab_entry
  import mly_pkg::*;
  import mly_ftab_pkg::*;
(
    input  logic                                        i_clk,
    input  logic                                        i_rst_n,
    // Request lane: allocation in I1, a woken entry going on, commands in I2
    input  logic                                        i_i1_go,
    input  logic                                        i_i1_alloc,
    input  ft_idx_t                                     i_alloc_idx,
    /* verilator lint_off UNUSEDSIGNAL */
    // The key and record of the request are kept in the entry RAMs
    input  ft_op_t                                      i_i1_op_r,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                        i_i1_defer,
    input  ft_idx_t                                     i_attach_idx,
    input  logic                                        i_i1_park,
    input  ft_idx_t                                     i_tail_idx,
    input  logic                                        i_i1_resume_r,
    input  ft_idx_t                                     i_i1_idx_r,
    input  ft_idx_t                                     i_i1_idx,
    input  logic                                        i_i2_fire,
    input  ft_idx_t                                     i_i2_idx_r,
    input  logic       [           1:0]                 i_i2_ar_need,
    input  logic       [           1:0]                 i_i2_job_need,
    // Write-back lane
    input  logic                                        i_wb_alloc,
    input  ft_idx_t                                     i_wb_alloc_idx,
    input  logic                                        i_wb_alloc_park,
    input  ft_idx_t                                     i_wb_alloc_tail,
    input  bucket_t                                     i_wb_alloc_bucket,
    input  logic                                        i_wb_alloc_place_bad,
    input  logic       [           1:0]                 i_wb_job_take,
    input  ft_idx_t    [           1:0]                 i_wb_job_id,
    input  logic                                        i_wb_free,
    input  ft_idx_t                                     i_wb_free_idx,
    // Main completion
    input  logic                                        i_done_free,
    input  ft_idx_t                                     i_done_free_idx,
    input  logic                                        i_done_rd_set,
    input  ft_idx_t                                     i_done_rd_idx,
    input  logic       [           1:0]                 i_done_rd_pend,
    input  logic                                        i_done_rd_round2,
    input  logic                                        i_done_wr_set,
    input  ft_idx_t                                     i_done_wr_idx,
    input  logic       [           1:0]                 i_done_wr_pend,
    input  logic                                        i_done_wr_place_bad,
    input  logic                                        i_done_dep_resolve,
    input  table_idx_t                                  i_done_dep_idx,
    input  logic                                        i_done_dep_hit,
    input  logic                                        i_done_wait,
    input  ft_idx_t                                     i_done_wait_idx,
    // Port returns
    input  logic       [           1:0]                 i_rd_last,
    input  ft_idx_t    [           1:0]                 i_rd_idx,
    input  logic       [           1:0]                 i_rd_hit,
    input  logic       [           1:0]                 i_rd_rehit,
    input  logic       [           1:0]                 i_rd_err,
    input  logic       [           1:0]                 i_b_take,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the ID and the response code are used
    input  axi_b_t     [           1:0]                 i_b,
    /* verilator lint_on UNUSEDSIGNAL */
    // Entry state
    output logic       [FT_ENTRIES-1:0]                 o_busy,
    output logic       [FT_ENTRIES-1:0]                 o_wr_class,
    output logic       [FT_ENTRIES-1:0]                 o_wb_wait,
    output logic       [FT_ENTRIES-1:0]                 o_dep_valid,
    output logic       [FT_ENTRIES-1:0]                 o_lk_wait,
    output logic       [FT_ENTRIES-1:0]                 o_rdone,
    output logic       [FT_ENTRIES-1:0]                 o_park,
    output logic       [FT_ENTRIES-1:0]                 o_next_valid,
    output logic       [FT_ENTRIES-1:0]                 o_next_wb,
    output logic       [FT_ENTRIES-1:0]                 o_hit,
    output logic       [FT_ENTRIES-1:0]                 o_rehit,
    output logic       [FT_ENTRIES-1:0]                 o_rd_err,
    output logic       [FT_ENTRIES-1:0]                 o_wr_err,
    output logic       [FT_ENTRIES-1:0][           1:0] o_err_port,
    output logic       [FT_ENTRIES-1:0]                 o_wphase,
    output logic       [FT_ENTRIES-1:0]                 o_round2,
    output logic       [FT_ENTRIES-1:0]                 o_place_bad,
    output bucket_t    [FT_ENTRIES-1:0]                 o_bucket,
    output logic       [           1:0][FT_ENTRIES-1:0] o_rd_pend,
    output logic       [           1:0][FT_ENTRIES-1:0] o_wr_pend
);

  // Taking, linking, commands, returns and release
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_busy <= '0;
      o_wr_class <= '0;
      o_wb_wait <= '0;
      o_dep_valid <= '0;
      o_lk_wait <= '0;
      o_rdone <= '0;
      o_park <= '0;
      o_next_valid <= '0;
      o_rd_pend <= '0;
      o_wr_pend <= '0;
    end else begin
      // Allocation
      if (i_i1_go && i_i1_alloc) begin
        o_busy[i_alloc_idx] <= 1'b1;
        o_wr_class[i_alloc_idx] <= 1'b0;
        o_wb_wait[i_alloc_idx] <= 1'b0;
        o_dep_valid[i_alloc_idx] <= 1'b0;
        o_lk_wait[i_alloc_idx] <= i_i1_defer;
        o_rdone[i_alloc_idx] <= 1'b0;
        o_park[i_alloc_idx] <= i_i1_park;
        o_next_valid[i_alloc_idx] <= 1'b0;
      end
      if (i_wb_alloc) begin
        o_busy[i_wb_alloc_idx] <= 1'b1;
        o_wr_class[i_wb_alloc_idx] <= 1'b1;
        o_wb_wait[i_wb_alloc_idx] <= !i_wb_alloc_park;
        o_dep_valid[i_wb_alloc_idx] <= 1'b0;
        o_lk_wait[i_wb_alloc_idx] <= 1'b0;
        o_rdone[i_wb_alloc_idx] <= 1'b0;
        o_park[i_wb_alloc_idx] <= i_wb_alloc_park;
        o_next_valid[i_wb_alloc_idx] <= 1'b0;
        if (i_wb_alloc_park) begin
          o_next_valid[i_wb_alloc_tail] <= 1'b1;
        end
      end
      if (i_i1_go && i_i1_alloc) begin
        if (i_i1_defer) begin
          o_dep_valid[i_attach_idx] <= 1'b1;
        end
        if (i_i1_park) begin
          o_next_valid[i_tail_idx] <= 1'b1;
        end
      end
      if (i_i1_go && i_i1_resume_r) begin
        o_park[i_i1_idx_r] <= 1'b0;
        if (!i_i1_op_r.init && i_i1_op_r.req.op == FOP_WRITE) begin
          o_wb_wait[i_i1_idx_r] <= 1'b1;
        end
      end

      // A lookup beside a write-back: its reads wait, or the write-back has finished
      if (i_done_wait) begin
        o_rdone[i_done_wait_idx] <= 1'b1;
      end
      if (i_done_dep_resolve) begin
        o_lk_wait[{1'b0, i_done_dep_idx}] <= 1'b0;
      end

      // Commands sent
      if (i_i2_fire) begin
        for (int q = 0; q < 2; q++) begin
          o_rd_pend[q][i_i2_idx_r] <= i_i2_ar_need[q];
          o_wr_pend[q][i_i2_idx_r] <= i_i2_job_need[q];
        end
      end
      if (i_done_rd_set) begin
        for (int q = 0; q < 2; q++) begin
          if (i_done_rd_pend[q]) begin
            o_rd_pend[q][i_done_rd_idx] <= 1'b1;
          end
        end
      end
      if (i_done_wr_set) begin
        for (int q = 0; q < 2; q++) begin
          if (i_done_wr_pend[q]) begin
            o_wr_pend[q][i_done_wr_idx] <= 1'b1;
          end
        end
      end

      // New write-backs, pending from the cycle their job joins the port queue
      for (int q = 0; q < 2; q++) begin
        if (i_wb_job_take[q]) begin
          o_wr_pend[q][i_wb_job_id[q]] <= 1'b1;
        end
      end

      // Returns
      for (int q = 0; q < 2; q++) begin
        if (i_rd_last[q]) begin
          o_rd_pend[q][i_rd_idx[q]] <= 1'b0;
        end
        if (i_b_take[q]) begin
          o_wr_pend[q][i_b[q].id] <= 1'b0;
          o_wb_wait[i_b[q].id] <= 1'b0;
        end
      end

      // Release
      if (i_done_free) begin
        o_busy[i_done_free_idx] <= 1'b0;
        o_wr_class[i_done_free_idx] <= 1'b0;
        o_wb_wait[i_done_free_idx] <= 1'b0;
        o_dep_valid[i_done_free_idx] <= 1'b0;
        o_lk_wait[i_done_free_idx] <= 1'b0;
        o_next_valid[i_done_free_idx] <= 1'b0;
      end
      if (i_wb_free) begin
        o_busy[i_wb_free_idx] <= 1'b0;
        o_wr_class[i_wb_free_idx] <= 1'b0;
        o_wb_wait[i_wb_free_idx] <= 1'b0;
        o_dep_valid[i_wb_free_idx] <= 1'b0;
        o_next_valid[i_wb_free_idx] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    // Allocation and links
    if (i_wb_alloc) begin
      o_bucket[i_wb_alloc_idx] <= i_wb_alloc_bucket;
      if (i_wb_alloc_park) begin
        o_next_wb[i_wb_alloc_tail] <= 1'b1;
      end
    end
    if (i_i1_go && i_i1_alloc) begin
      o_bucket[i_alloc_idx] <= i_i1_op_r.req.bucket;
      if (i_i1_park) begin
        o_next_wb[i_tail_idx] <= 1'b0;
      end
    end

    // A woken write is sent by the completion stage, which sets its write phase
    if (i_i1_go) begin
      o_hit[i_i1_idx] <= 1'b0;
      o_rehit[i_i1_idx] <= 1'b0;
      o_rd_err[i_i1_idx] <= 1'b0;
      o_wr_err[i_i1_idx] <= 1'b0;
      o_err_port[i_i1_idx] <= '0;
      o_round2[i_i1_idx] <= 1'b0;
      o_wphase[i_i1_idx] <= !i_i1_park &&
          (i_i1_op_r.init || (!i_i1_resume_r && i_i1_op_r.req.op == FOP_WRITE));
    end
    if (i_wb_alloc) begin
      o_hit[i_wb_alloc_idx] <= 1'b0;
      o_rehit[i_wb_alloc_idx] <= 1'b0;
      o_rd_err[i_wb_alloc_idx] <= 1'b0;
      o_wr_err[i_wb_alloc_idx] <= 1'b0;
      o_err_port[i_wb_alloc_idx] <= '0;
      o_round2[i_wb_alloc_idx] <= 1'b0;
      o_wphase[i_wb_alloc_idx] <= !i_wb_alloc_park;
      o_place_bad[i_wb_alloc_idx] <= i_wb_alloc_place_bad;
    end

    if (i_done_rd_set) begin
      o_wphase[i_done_rd_idx] <= 1'b0;
      o_rehit[i_done_rd_idx]  <= 1'b0;
      if (i_done_rd_round2) begin
        o_round2[i_done_rd_idx] <= 1'b1;
      end
    end
    if (i_done_wr_set) begin
      o_wphase[i_done_wr_idx] <= 1'b1;
      o_place_bad[i_done_wr_idx] <= i_done_wr_place_bad;
    end

    if (i_done_dep_resolve && i_done_dep_hit) begin
      o_hit[{1'b0, i_done_dep_idx}] <= 1'b1;
    end

    // Returns
    for (int q = 0; q < 2; q++) begin
      if (i_rd_hit[q]) begin
        o_hit[i_rd_idx[q]] <= 1'b1;
      end
      if (i_rd_rehit[q]) begin
        o_rehit[i_rd_idx[q]] <= 1'b1;
      end
      if (i_rd_err[q]) begin
        o_rd_err[i_rd_idx[q]] <= 1'b1;
        o_err_port[i_rd_idx[q]][q] <= 1'b1;
      end
      if (i_b_take[q] && i_b[q].resp != AXI_OKAY) begin
        o_wr_err[i_b[q].id] <= 1'b1;
        o_err_port[i_b[q].id][q] <= 1'b1;
      end
    end
  end

endmodule
