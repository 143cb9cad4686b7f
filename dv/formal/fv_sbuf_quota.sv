// Proof harness of the quota pipeline, following one prefix counter
module fv_sbuf_quota
  import mly_pkg::*;
(
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic                   i_valid,
    input sb_req_t                i_req,
    input logic                   i_avail,
    input logic    [ BLOCK_W-1:0] i_block,
    input logic                   i_rsp_ready,
    input logic    [         4:0] i_owner_count,
    input logic    [         4:0] i_free_count,
    input logic    [        15:0] i_quota_flow,
    input logic    [        15:0] i_quota_prefix,
    input logic    [PREFIX_W-1:0] i_prefix
);

  localparam int unsigned LAST = 11;

  cfg_t cfg;
  logic ready;
  logic take;

  always_comb begin
    cfg = '0;
    cfg.quota_flow = i_quota_flow;
    cfg.quota_prefix = i_quota_prefix;
  end

  mly_sbuf_quota dut (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_cfg        (cfg),
      .i_valid      (i_valid),
      .o_ready      (ready),
      .i_req        (i_req),
      .i_avail      (i_avail),
      .i_block      (i_block),
      .o_take       (take),
      .o_rsp_valid  (),
      .i_rsp_ready  (i_rsp_ready),
      .o_rsp        (),
      .o_owner_valid(),
      .i_owner_count(i_owner_count),
      .o_owner      (),
      .o_free_valid (),
      .i_free_count (i_free_count),
      .o_free_block (),
      .o_cnt_inc    ()
  );

  // The proof starts in reset
  logic first_r = 1'b1;

  always_ff @(posedge i_clk) first_r <= 1'b0;

  always_comb begin
    if (first_r) assume (!i_rst_n);
  end

  // Quotas and the followed prefix keep their first values
  logic [15:0] quota_flow_r;
  logic [15:0] quota_prefix_r;
  logic [PREFIX_W-1:0] prefix_r;

  always_ff @(posedge i_clk) begin
    quota_flow_r <= i_quota_flow;
    quota_prefix_r <= i_quota_prefix;
    prefix_r <= i_prefix;
  end

  always_comb begin
    if (!first_r) begin
      assume (i_quota_flow == quota_flow_r);
      assume (i_quota_prefix == quota_prefix_r);
      assume (i_prefix == prefix_r);
    end
  end

  // Requests are allocations and frees. A free names a block of its own sender, so it finds its
  // prefix holding blocks when it reaches the last stage. A free with keep_charge may name any
  // sender and counts nothing.
  logic last_valid;
  logic last_alloc;
  logic last_ours;
  logic last_charged;

  assign last_valid = dut.valid_r[LAST];
  assign last_alloc = dut.op.alloc;
  assign last_ours = last_valid && dut.op.prefix == i_prefix;
  assign last_charged = last_alloc || !dut.op.keep_charge;

  logic [15:0] held_r;

  always_comb begin
    if (i_valid) assume (i_req.op == SB_ALLOC || i_req.op == SB_FREE);
    if (i_rst_n && last_ours && !last_alloc && last_charged) assume (held_r != '0);
  end

  // Blocks the followed prefix holds, counted from grants and frees
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= '0;
    end else if (last_ours) begin
      if (!last_alloc && last_charged) held_r <= held_r - 1'b1;
      else if (take) held_r <= held_r + 1'b1;
    end
  end

  // The properties
  always_comb begin
    if (i_rst_n) begin
      a_count_held : assert (!last_ours || dut.count == held_r);
      a_flow_quota : assert (!take || dut.op.held < i_quota_flow);
      a_prefix_quota : assert (!(take && last_ours) || held_r < i_quota_prefix);
      a_take_alloc : assert (!take || (last_valid && last_alloc && i_avail));
      a_prefix_bound : assert (held_r <= i_quota_prefix || held_r == '0);
    end
  end

  // Strengthening for the induction: the counter RAM, the word read for the last stage and the
  // forwarded write agree with the count
  logic [15:0] stored;

  assign stored = dut.used_r[i_prefix] ? dut.u_counts.mem[i_prefix] : '0;

  always_comb begin
    if (i_rst_n) begin
      a_stored : assert (stored == held_r);
      a_forwarded :
      assert (!(dut.wr_en_r && dut.wr_index_r == i_prefix) || dut.wr_value_r == held_r);
      a_read :
      assert (!last_ours || (dut.wr_en_r && dut.wr_index_r == i_prefix) ||
                       (dut.used_rd_r ? dut.ram_rdata : '0) == held_r);
    end
  end

endmodule
