// Descriptors whose signature met another flow's entry, waiting to look up again in arrival order
module mly_ctxm_retry
  import mly_pkg::*;
#(
    parameter  int unsigned DEPTH   = 4,
    parameter  int unsigned ENTRIES = IFT_ENTRIES,
    localparam int unsigned START_W = $clog2(ENTRIES) + 1,
    localparam int unsigned PTR_W   = $clog2(DEPTH),
    localparam int unsigned CNT_W   = $clog2(DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // New waiting descriptor and the first entry its next search may take
    input logic                 i_push,
    input kdesc_t               i_push_desc,
    input logic   [START_W-1:0] i_push_start,

    // The head looks up again and stays until that lookup decides
    output logic                 o_head_valid,
    output kdesc_t               o_head_desc,
    output logic   [START_W-1:0] o_head_start,
    input  logic                 i_pop,
    input  logic                 i_restart,
    input  logic   [START_W-1:0] i_restart_start,

    // Is an older descriptor of this key waiting
    input  flow_key_t             i_cmp_key,
    output logic                  o_cmp_hit,
    output logic      [CNT_W-1:0] o_count
);

  logic [DEPTH-1:0] valid_r;
  flow_key_t [DEPTH-1:0] key_r;
  logic [DEPTH-1:0][START_W-1:0] start_r;
  logic [PTR_W-1:0] head_r;
  logic [PTR_W-1:0] tail_r;
  logic [CNT_W-1:0] count_r;

  assign o_head_valid = valid_r[head_r];
  assign o_head_start = start_r[head_r];
  assign o_count = count_r;

  // Descriptors in arrival order; the keys stay in flops for the compare
  logic desc_valid;

  mly_fifo #(
      .WIDTH($bits(kdesc_t)),
      .DEPTH(DEPTH)
  ) u_desc (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_push),
      .o_ready(),
      .i_data (i_push_desc),
      .o_valid(desc_valid),
      .i_ready(i_pop),
      .o_data (o_head_desc),
      .o_count()
  );

  always_comb begin
    o_cmp_hit = 1'b0;
    for (int i = 0; i < DEPTH; i++) begin
      if (valid_r[i] && (key_r[i] == i_cmp_key)) begin
        o_cmp_hit = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      head_r  <= '0;
      tail_r  <= '0;
      count_r <= '0;
    end else begin
      if (i_push) begin
        valid_r[tail_r] <= 1'b1;
        tail_r <= (32'(tail_r) == DEPTH - 1) ? '0 : tail_r + 1'b1;
      end
      if (i_pop) begin
        valid_r[head_r] <= 1'b0;
        head_r <= (32'(head_r) == DEPTH - 1) ? '0 : head_r + 1'b1;
      end
      count_r <= count_r + CNT_W'(i_push) - CNT_W'(i_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_push) begin
      key_r[tail_r]   <= i_push_desc.key;
      start_r[tail_r] <= i_push_start;
    end
    if (i_restart) begin
      start_r[head_r] <= i_restart_start;
    end
  end

`ifndef SYNTHESIS
  a_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> !valid_r[tail_r]);
  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop || i_restart |-> o_head_valid);
  a_desc_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_head_valid == desc_valid);
  a_one_outcome :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_pop && i_restart));
`endif

endmodule
