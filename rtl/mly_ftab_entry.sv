// Flow table tracking entries of both tables. Each entry is taken by a lane, linked into its
// bucket's chain, marked with the commands it has in flight and the errors and hits its returns
// bring, and released by one of the two completions. Only state is kept here, every decision is
// made by the lanes and the completions.
module mly_ftab_entry
  import mly_pkg::*;
  import mly_ftab_pkg::*;
(
    input  logic                                       i_clk,
    input  logic                                       i_rst_n,
    // Request lane: allocation in I1, a woken entry going on, commands in I2
    input  logic                                       i_i1_go,
    input  logic                                       i_i1_alloc,
    input  ft_idx_t                                    i_alloc_idx,
    /* verilator lint_off UNUSEDSIGNAL */
    // The key and record of the request are kept in the entry RAMs
    input  ft_op_t                                     i_i1_op_r,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                       i_i1_defer,
    input  ft_idx_t                                    i_attach_idx,
    input  logic                                       i_i1_park,
    input  ft_idx_t                                    i_tail_idx,
    input  logic                                       i_i1_resume_r,
    input  ft_idx_t                                    i_i1_idx_r,
    input  ft_idx_t                                    i_i1_idx,
    input  logic      [  TAB_WAYS-1:0]                 i_i1_bad,
    input  logic                                       i_i2_fire,
    input  ft_idx_t                                    i_i2_idx_r,
    input  logic      [           1:0]                 i_i2_ar_need,
    input  logic      [           1:0]                 i_i2_job_need,
    input  logic      [  TAB_WAYS-1:0]                 i_i2_mask,
    // Write-back lane
    input  logic                                       i_wb_alloc,
    input  ft_idx_t                                    i_wb_alloc_idx,
    input  logic                                       i_wb_alloc_park,
    input  ft_idx_t                                    i_wb_alloc_tail,
    /* verilator lint_off UNUSEDSIGNAL */
    // A write-back's op, key and record are not kept here
    input  ftab_req_t                                  i_wb_alloc_req,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      [  TAB_WAYS-1:0]                 i_wb_alloc_bad,
    input  logic      [           1:0]                 i_wb_job_take,
    input  ft_idx_t   [           1:0]                 i_wb_job_id,
    input  logic                                       i_wb_free,
    input  ft_idx_t                                    i_wb_free_idx,
    // Main completion
    input  logic                                       i_done_free,
    input  ft_idx_t                                    i_done_free_idx,
    input  logic                                       i_done_rd_set,
    input  ft_idx_t                                    i_done_rd_idx,
    input  logic      [           1:0]                 i_done_rd_pend,
    input  logic      [           1:0]                 i_done_rd_pair,
    input  logic      [           1:0]                 i_done_rd_sel,
    input  logic      [  TAB_WAYS-1:0]                 i_done_rd_mask,
    input  logic                                       i_done_wr_set,
    input  ft_idx_t                                    i_done_wr_idx,
    input  logic      [           1:0]                 i_done_wr_pend,
    input  way_t                                       i_done_wr_way,
    input  logic                                       i_done_bad_valid,
    input  ft_idx_t                                    i_done_bad_idx,
    input  logic                                       i_done_bad_set,
    input  logic      [  TAB_WAYS-1:0]                 i_done_bad_ways,
    input  logic                                       i_bad_overflow,
    // Port returns
    input  logic      [           1:0]                 i_rd_last,
    input  ft_idx_t   [           1:0]                 i_rd_idx,
    input  logic      [           1:0]                 i_rd_hit,
    input  logic      [           1:0]                 i_rd_err,
    input  logic      [           1:0]                 i_b_take,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the ID and the response code are used
    input  axi_b_t    [           1:0]                 i_b,
    /* verilator lint_on UNUSEDSIGNAL */
    // Entry state
    output logic      [FT_ENTRIES-1:0]                 o_busy,
    output logic      [FT_ENTRIES-1:0]                 o_init,
    output logic      [FT_ENTRIES-1:0]                 o_wr_class,
    output logic      [FT_ENTRIES-1:0]                 o_wb_wait,
    output logic      [FT_ENTRIES-1:0]                 o_dep_valid,
    output logic      [FT_ENTRIES-1:0]                 o_park,
    output logic      [FT_ENTRIES-1:0]                 o_next_valid,
    output logic      [FT_ENTRIES-1:0]                 o_hit,
    output logic      [FT_ENTRIES-1:0]                 o_rd_err,
    output logic      [FT_ENTRIES-1:0]                 o_wr_err,
    output logic      [FT_ENTRIES-1:0][           1:0] o_err_port,
    output logic      [FT_ENTRIES-1:0]                 o_wphase,
    output ftab_op_e  [FT_ENTRIES-1:0]                 o_op,
    output logic      [FT_ENTRIES-1:0][      TM_W-1:0] o_tag,
    output bucket_t   [FT_ENTRIES-1:0]                 o_bucket,
    output way_t      [FT_ENTRIES-1:0]                 o_home,
    output way_t      [FT_ENTRIES-1:0]                 o_way,
    output ft_idx_t   [FT_ENTRIES-1:0]                 o_dep_idx,
    output ft_idx_t   [FT_ENTRIES-1:0]                 o_next_idx,
    output logic      [FT_ENTRIES-1:0][  TAB_WAYS-1:0] o_rd_mask,
    output logic      [FT_ENTRIES-1:0][  TAB_WAYS-1:0] o_bad,
    output logic      [           1:0][FT_ENTRIES-1:0] o_rd_pend,
    output logic      [           1:0][FT_ENTRIES-1:0] o_wr_pend,
    output logic      [           1:0][FT_ENTRIES-1:0] o_rd_pair,
    output logic      [           1:0][FT_ENTRIES-1:0] o_rd_sel
);

  // Taking, linking, commands, returns and release
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_busy <= '0;
      o_wr_class <= '0;
      o_wb_wait <= '0;
      o_dep_valid <= '0;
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
        o_park[i_alloc_idx] <= i_i1_park;
        o_next_valid[i_alloc_idx] <= 1'b0;
      end
      if (i_wb_alloc) begin
        o_busy[i_wb_alloc_idx] <= 1'b1;
        o_wr_class[i_wb_alloc_idx] <= 1'b1;
        o_wb_wait[i_wb_alloc_idx] <= !i_wb_alloc_park;
        o_dep_valid[i_wb_alloc_idx] <= 1'b0;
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
    if (i_wb_alloc) begin
      o_init[i_wb_alloc_idx] <= 1'b0;
      o_op[i_wb_alloc_idx] <= FOP_WRITE;
      o_tag[i_wb_alloc_idx] <= i_wb_alloc_req.tag;
      o_bucket[i_wb_alloc_idx] <= i_wb_alloc_req.bucket;
      o_home[i_wb_alloc_idx] <= i_wb_alloc_req.home_way;
      o_way[i_wb_alloc_idx] <= i_wb_alloc_req.way;
      if (i_wb_alloc_park) begin
        o_next_idx[i_wb_alloc_tail] <= i_wb_alloc_idx;
      end
    end
    if (i_i1_go && i_i1_alloc) begin
      o_init[i_alloc_idx] <= i_i1_op_r.init;
      o_op[i_alloc_idx] <= i_i1_op_r.req.op;
      o_tag[i_alloc_idx] <= i_i1_op_r.req.tag;
      o_bucket[i_alloc_idx] <= i_i1_op_r.req.bucket;
      o_home[i_alloc_idx] <= i_i1_op_r.req.home_way;
      o_way[i_alloc_idx] <= i_i1_op_r.req.way;
      if (i_i1_defer) begin
        o_dep_idx[i_attach_idx] <= i_alloc_idx;
      end
      if (i_i1_park) begin
        o_next_idx[i_tail_idx] <= i_alloc_idx;
      end
    end

    // A parked entry reads the bad places again when it wakes, and a woken write is sent by the
    // completion stage, which sets its write phase
    if (i_i1_go) begin
      o_hit[i_i1_idx] <= 1'b0;
      o_rd_err[i_i1_idx] <= 1'b0;
      o_wr_err[i_i1_idx] <= 1'b0;
      o_err_port[i_i1_idx] <= '0;
      o_wphase[i_i1_idx] <= !i_i1_park &&
          (i_i1_op_r.init || (!i_i1_resume_r && i_i1_op_r.req.op == FOP_WRITE));
      o_bad[i_i1_idx] <= i_i1_bad;
    end
    if (i_wb_alloc) begin
      o_hit[i_wb_alloc_idx] <= 1'b0;
      o_rd_err[i_wb_alloc_idx] <= 1'b0;
      o_wr_err[i_wb_alloc_idx] <= 1'b0;
      o_err_port[i_wb_alloc_idx] <= '0;
      o_wphase[i_wb_alloc_idx] <= !i_wb_alloc_park;
      o_bad[i_wb_alloc_idx] <= i_wb_alloc_bad;
      o_rd_mask[i_wb_alloc_idx] <= '0;
    end
    if (i_done_bad_valid && o_dep_valid[i_done_bad_idx]) begin
      for (int w = 0; w < TAB_WAYS; w++) begin
        if (i_bad_overflow || i_done_bad_ways[w]) begin
          o_bad[o_dep_idx[i_done_bad_idx]][w] <= i_done_bad_set;
        end
      end
    end
    if (i_i2_fire) begin
      o_rd_mask[i_i2_idx_r] <= i_i2_mask;
      for (int q = 0; q < 2; q++) begin
        o_rd_pair[q][i_i2_idx_r] <= (i_i2_mask[2*q+:2] == 2'b11);
        o_rd_sel[q][i_i2_idx_r]  <= (i_i2_mask[2*q+:2] == 2'b10);
      end
    end
    if (i_done_rd_set) begin
      o_rd_mask[i_done_rd_idx] <= i_done_rd_mask;
      o_wphase[i_done_rd_idx]  <= 1'b0;
      for (int q = 0; q < 2; q++) begin
        o_rd_pair[q][i_done_rd_idx] <= i_done_rd_pair[q];
        o_rd_sel[q][i_done_rd_idx]  <= i_done_rd_sel[q];
      end
    end
    if (i_done_wr_set) begin
      o_wphase[i_done_wr_idx] <= 1'b1;
      o_way[i_done_wr_idx] <= i_done_wr_way;
    end
    for (int q = 0; q < 2; q++) begin
      if (i_rd_hit[q]) begin
        o_hit[i_rd_idx[q]] <= 1'b1;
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
