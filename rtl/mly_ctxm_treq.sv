// Requests of the context manager to the flow table. A stage 2 decision goes first, then the write of
// the record in the hold register, then a drain. An evicted cache line waits in the hold register
// until the queue takes its write, and a lookup of that flow meanwhile takes the record back. Writes
// in flight are limited to the places for failed writes, because an answer that finds no place
// would stop mly_ftab.
module mly_ctxm_treq
  import mly_pkg::*;
  import mly_ctxm_pkg::*;
#(
    parameter  int unsigned DEPTH      = 8,
    parameter  int unsigned WR_CREDITS = 4,
    localparam int unsigned CNT_W      = $clog2(DEPTH + 1),
    localparam int unsigned WR_W       = $clog2(WR_CREDITS + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Stage 2 decision, always taken
    input logic      i_p2_push,
    input ftab_req_t i_p2_req,

    // Hold register
    input  logic      i_evict_valid,
    input  flow_rec_t i_evict_rec,
    input  loc_t      i_evict_loc,
    input  logic      i_hold_take,
    output logic      o_hold_valid,
    output flow_rec_t o_hold_rec,
    output flow_id_t  o_hold_id,

    // A write answered, or its failure taken by the lookup stages
    input logic i_wr_done,

    // Drain, taken in a free cycle
    input  logic      i_drain_push,
    input  ftab_req_t i_drain_req,
    output logic      o_drain_acc,

    // Flow table
    output logic                  o_req_valid,
    input  logic                  i_req_ready,
    output ftab_req_t             o_req,
    output logic      [CNT_W-1:0] o_count
);

  logic hold_r;
  flow_rec_t hold_rec_r;
  loc_t hold_loc_r;
  ftab_req_t hold_req;
  logic hold_push;
  logic push;
  ftab_req_t push_req;
  logic ready;
  logic [WR_W-1:0] wr_out_r;

  // Write of the held record
  always_comb begin
    hold_req = '0;
    hold_req.op = FOP_WRITE;
    hold_req.bucket = hold_loc_r.flow_id.bucket;
    hold_req.way = hold_loc_r.flow_id.way;
    hold_req.home_way = hold_loc_r.home_way;
    hold_req.key = hold_rec_r.body.key;
    hold_req.rec = hold_rec_r;
  end

  // Merge
  assign hold_push = hold_r && !i_p2_push && !i_hold_take && ready && (32'(wr_out_r) < WR_CREDITS);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_out_r <= '0;
    end else begin
      wr_out_r <= wr_out_r + WR_W'(hold_push) - WR_W'(i_wr_done);
    end
  end
  assign o_drain_acc = i_drain_push && ready && !i_p2_push && !hold_push;
  assign push = i_p2_push || hold_push || o_drain_acc;
  assign push_req = i_p2_push ? i_p2_req : (hold_push ? hold_req : i_drain_req);

  // Hold register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_r <= 1'b0;
    end else if (i_evict_valid) begin
      hold_r <= 1'b1;
    end else if (hold_push || i_hold_take) begin
      hold_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_evict_valid) begin
      hold_rec_r <= i_evict_rec;
      hold_loc_r <= i_evict_loc;
    end
  end

  assign o_hold_valid = hold_r;
  assign o_hold_rec   = hold_rec_r;
  assign o_hold_id    = hold_loc_r.flow_id;

  mly_fifo #(
      .WIDTH($bits(ftab_req_t)),
      .DEPTH(DEPTH)
  ) u_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(push),
      .o_ready(ready),
      .i_data (push_req),
      .o_valid(o_req_valid),
      .i_ready(i_req_ready),
      .o_data (o_req),
      .o_count(o_count)
  );

`ifndef SYNTHESIS
  // Admission reserved room for every decision
  a_p2_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_p2_push |-> ready);
  a_hold_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_evict_valid |-> !hold_r);
  a_wr_done_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_done |-> wr_out_r != '0);
  a_take_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_hold_take |-> hold_r);
`endif

endmodule
