// Reference counts of the in-flight entries, kept as three counters per entry in register files: the
// lookup stages' grants (joins and live allocations), the releaser's grants (tracked descriptors and
// victims) and the retires. Each counter has one writer, which adds one a cycle after its read, and a
// retire takes effect one cycle after it arrives, so its count is read from all three in time.
module mly_ctxm_refs
  import mly_pkg::*;
#(
    parameter  int unsigned ENTRIES = IFT_ENTRIES,
    parameter  int unsigned REF_W   = 10,
    localparam int unsigned IDX_W   = $clog2(ENTRIES)
) (
    input logic i_clk,
    input logic i_rst_n,

    output logic o_init_done,

    // Grants of the lookup stages and of the releaser
    input logic             i_lk_valid,
    input logic [IDX_W-1:0] i_lk_idx,
    input logic             i_rel_valid,
    input logic [IDX_W-1:0] i_rel_idx,

    // Retire as it arrives, and as it takes effect in the next cycle
    input  logic             i_ret_valid,
    input  logic [IDX_W-1:0] i_ret_idx,
    output logic             o_ret_valid,
    output logic [IDX_W-1:0] o_ret_idx,
    output logic [REF_W-1:0] o_ret_count
);

  logic [IDX_W-1:0] init_idx_r;
  logic init_busy_r;
  logic ret_r;
  logic [IDX_W-1:0] ret_idx_r;
  logic ret_prev_r;
  logic [IDX_W-1:0] ret_prev_idx_r;
  logic [REF_W-1:0] ret_rd;
  logic [REF_W-1:0] ret_done;
  logic [1:0][REF_W-1:0] grant_count;

  // Counters are cleared once after reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_idx_r  <= '0;
      init_busy_r <= 1'b1;
    end else if (init_busy_r) begin
      init_idx_r <= init_idx_r + 1'b1;
      if (32'(init_idx_r) == ENTRIES - 1) begin
        init_busy_r <= 1'b0;
      end
    end
  end

  assign o_init_done = !init_busy_r;

  // Grant counters. Each adds one in the cycle after its grant, from a read made in the grant's
  // cycle. The retire's own copy is read as the retire arrives, so grants of the two cycles before
  // it takes effect are added on top.
  for (genvar g = 0; g < 2; g++) begin : g_grant
    logic op_valid;
    logic [IDX_W-1:0] op_idx;
    logic [1:0] op_r;
    logic [1:0][IDX_W-1:0] op_idx_r;
    logic [REF_W-1:0] own_rd;
    logic [REF_W-1:0] ret_copy_rd;
    logic [REF_W-1:0] updated;
    logic we;
    logic [IDX_W-1:0] waddr;
    logic [REF_W-1:0] wdata;

    assign op_valid = (g == 0) ? i_lk_valid : i_rel_valid;
    assign op_idx   = (g == 0) ? i_lk_idx : i_rel_idx;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        op_r <= '0;
      end else begin
        op_r <= {op_r[0], op_valid};
      end
    end

    always_ff @(posedge i_clk) begin
      op_idx_r <= {op_idx_r[0], op_idx};
    end

    assign updated = own_rd + REF_W'(1) + REF_W'(op_r[1] && (op_idx_r[1] == op_idx_r[0]));
    assign we = init_busy_r || op_r[0];
    assign waddr = init_busy_r ? init_idx_r : op_idx_r[0];
    assign wdata = init_busy_r ? '0 : updated;

    mly_ram_1r1w #(
        .WIDTH(REF_W),
        .DEPTH(ENTRIES)
    ) u_own (
        .i_clk  (i_clk),
        .i_we   (we),
        .i_waddr(waddr),
        .i_wdata(wdata),
        .i_re   (op_valid),
        .i_raddr(op_idx),
        .o_rdata(own_rd)
    );

    mly_ram_1r1w #(
        .WIDTH(REF_W),
        .DEPTH(ENTRIES)
    ) u_ret_copy (
        .i_clk  (i_clk),
        .i_we   (we),
        .i_waddr(waddr),
        .i_wdata(wdata),
        .i_re   (i_ret_valid),
        .i_raddr(i_ret_idx),
        .o_rdata(ret_copy_rd)
    );

    assign grant_count[g] = ret_copy_rd + REF_W'(op_r[0] && (op_idx_r[0] == ret_idx_r))
        + REF_W'(op_r[1] && (op_idx_r[1] == ret_idx_r));
  end

  // Retire counter, written as the retire takes effect
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ret_r <= 1'b0;
      ret_prev_r <= 1'b0;
    end else begin
      ret_r <= i_ret_valid;
      ret_prev_r <= ret_r;
    end
  end

  always_ff @(posedge i_clk) begin
    ret_idx_r <= i_ret_idx;
    ret_prev_idx_r <= ret_idx_r;
  end

  assign ret_done = ret_rd + REF_W'(ret_prev_r && (ret_prev_idx_r == ret_idx_r));

  mly_ram_1r1w #(
      .WIDTH(REF_W),
      .DEPTH(ENTRIES)
  ) u_ret (
      .i_clk  (i_clk),
      .i_we   (init_busy_r || ret_r),
      .i_waddr(init_busy_r ? init_idx_r : ret_idx_r),
      .i_wdata(init_busy_r ? '0 : ret_done + REF_W'(1)),
      .i_re   (i_ret_valid),
      .i_raddr(i_ret_idx),
      .o_rdata(ret_rd)
  );

  assign o_ret_valid = ret_r;
  assign o_ret_idx   = ret_idx_r;
  assign o_ret_count = grant_count[0] + grant_count[1] - ret_done;

`ifndef SYNTHESIS
  a_no_use_in_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    init_busy_r |-> !i_lk_valid && !i_rel_valid && !i_ret_valid);
`endif

endmodule
