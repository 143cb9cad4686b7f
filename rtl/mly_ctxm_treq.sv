// Requests of the context manager to the flow table. A stage 2 decision goes first, then the write of
// an evicted cache line, then a drain. An evicted line goes straight into the queue when it is free,
// and otherwise waits in the hold register, where a lookup of that flow can take the record back.
// Writes in flight are limited to the places for failed writes, because an answer that finds no
// place would stop mly_ftab.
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
    output logic      o_hold_next,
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
  logic evict_push;
  logic wr_room;
  ftab_req_t evict_req;
  logic push;
  ftab_req_t push_req;
  logic ready;
  logic [WR_W-1:0] wr_out_r;

  // Write of an evicted record
  function automatic ftab_req_t write_req(flow_rec_t rec, loc_t loc);
    ftab_req_t req;
    req = '0;
    req.op = FOP_WRITE;
    req.bucket = loc.flow_id.bucket;
    req.way = loc.flow_id.way;
    req.home_way = loc.home_way;
    req.key = rec.body.key;
    req.rec = rec;
    return req;
  endfunction

  assign hold_req = write_req(hold_rec_r, hold_loc_r);
  assign evict_req = write_req(i_evict_rec, i_evict_loc);

  // Merge
  assign wr_room = ready && (32'(wr_out_r) < WR_CREDITS) && !i_p2_push;
  assign hold_push = hold_r && !i_hold_take && wr_room;
  assign evict_push = i_evict_valid && !hold_r && wr_room;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_out_r <= '0;
    end else begin
      wr_out_r <= wr_out_r + WR_W'(hold_push || evict_push) - WR_W'(i_wr_done);
    end
  end
  assign o_drain_acc = i_drain_push && ready && !i_p2_push && !hold_push && !evict_push;
  assign push = i_p2_push || hold_push || evict_push || o_drain_acc;

  always_comb begin
    if (i_p2_push) begin
      push_req = i_p2_req;
    end else if (hold_push) begin
      push_req = hold_req;
    end else if (evict_push) begin
      push_req = evict_req;
    end else begin
      push_req = i_drain_req;
    end
  end

  // Hold register. A fill may evict only when the register will be free in the next cycle, which
  // lets evicting fills run back to back while the queue takes their writes.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_r <= 1'b0;
    end else if (i_evict_valid && !evict_push) begin
      hold_r <= 1'b1;
    end else if (hold_push || i_hold_take) begin
      hold_r <= 1'b0;
    end
  end

  assign o_hold_next = (i_evict_valid && !evict_push) || (hold_r && !hold_push && !i_hold_take);

  always_ff @(posedge i_clk) begin
    if (i_evict_valid && !evict_push) begin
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
  a_credit_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(wr_out_r) <= WR_CREDITS);
  a_take_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_hold_take |-> hold_r);
`endif

endmodule
