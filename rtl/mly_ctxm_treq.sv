// Requests of the context manager to the flow table, on two channels. Stage 4 decisions and drain
// requests share the request queue, and writes of evicted cache lines have a queue of their own. An
// evicted line waits in the hold register while that queue is full or out of credits, and a lookup
// of the flow can take the record back from there. A fill may evict only when every eviction still
// on its way from the cache finds a place in the queue or the hold register. The request head is held back while a write to
// its bucket waits in the write-back queue, so mly_ftab never reads a record older than one that has
// left the context manager.
module mly_ctxm_treq
  import mly_pkg::*;
  import mly_ctxm_pkg::*;
#(
    parameter  int unsigned DEPTH      = 16,
    parameter  int unsigned WB_DEPTH   = 8,
    parameter  int unsigned WR_CREDITS = 4,
    localparam int unsigned CNT_W      = $clog2(DEPTH + 1),
    localparam int unsigned WR_W       = $clog2(WR_CREDITS + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Stage 4 decision, always taken, and a stage 4 that may make one
    input logic      i_p4_push,
    input ftab_req_t i_p4_req,
    input logic      i_p4_busy,

    // Hold register
    input  logic            i_evict_valid,
    input  flow_rec_t       i_evict_rec,
    input  loc_t            i_evict_loc,
    input  logic      [1:0] i_evict_pending,
    output logic            o_evict_room,
    input  logic            i_hold_take,
    output logic            o_hold_valid,
    output flow_rec_t       o_hold_rec,
    output flow_id_t        o_hold_id,

    // A write answered, or its failure taken by the lookup stages
    input  logic            i_wr_done,
    output logic [WR_W-1:0] o_wr_out,

    // Drain, taken in a cycle when stage 4 is not busy
    input  logic      i_drain_push,
    input  ftab_req_t i_drain_req,
    output logic      o_drain_acc,

    // Request channel
    output logic                  o_req_valid,
    input  logic                  i_req_ready,
    output ftab_req_t             o_req,
    output logic      [CNT_W-1:0] o_count,

    // Write-back channel
    output logic      o_wb_valid,
    input  logic      i_wb_ready,
    output ftab_req_t o_wb
);

  localparam int unsigned WB_PTR_W = $clog2(WB_DEPTH);

  logic hold_r;
  flow_rec_t hold_rec_r;
  loc_t hold_loc_r;
  ftab_req_t hold_req;
  logic hold_push;
  logic evict_push;
  logic wr_room;
  ftab_req_t evict_req;
  logic wb_push;
  logic wb_ready;
  logic wb_pop;
  logic [WR_W-1:0] wr_out_r;
  logic req_push;
  logic req_ready;
  logic req_head_valid;
  logic req_blocked;
  logic [$clog2(WB_DEPTH+1)-1:0] wb_count;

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

  assign hold_req  = write_req(hold_rec_r, hold_loc_r);
  assign evict_req = write_req(i_evict_rec, i_evict_loc);

  // Request queue. A stage 4 request is registered before the queue, because it is known only late
  // in the cycle, and counts as queued from then on. A drain goes in only when neither stage 4 nor
  // that register holds anything that may ask the table, so the drain never waits on the decision.
  logic p4_push_r;
  ftab_req_t p4_req_r;
  logic [CNT_W-1:0] queued;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p4_push_r <= 1'b0;
    end else begin
      p4_push_r <= i_p4_push;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_p4_push) begin
      p4_req_r <= i_p4_req;
    end
  end

  assign o_drain_acc = i_drain_push && req_ready && !i_p4_busy && !p4_push_r;
  assign req_push = p4_push_r || o_drain_acc;
  assign o_count = queued + CNT_W'(p4_push_r);

  mly_fifo_ram #(
      .WIDTH($bits(ftab_req_t)),
      .DEPTH(DEPTH),
      .LATE_READY(1'b1)
  ) u_req (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(req_push),
      .o_ready(req_ready),
      .i_data (p4_push_r ? p4_req_r : i_drain_req),
      .o_valid(req_head_valid),
      .i_ready(i_req_ready && !req_blocked),
      .o_data (o_req),
      .o_count(queued)
  );

  // Write-back queue and its credits
  assign wr_room = wb_ready && (32'(wr_out_r) < WR_CREDITS);
  assign hold_push = hold_r && !i_hold_take && wr_room;
  assign evict_push = i_evict_valid && !hold_r && wr_room;
  assign wb_push = hold_push || evict_push;
  assign wb_pop = o_wb_valid && i_wb_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_out_r <= '0;
    end else begin
      wr_out_r <= wr_out_r + WR_W'(wb_push) - WR_W'(i_wr_done);
    end
  end

  assign o_wr_out = wr_out_r;

  mly_fifo #(
      .WIDTH($bits(ftab_req_t)),
      .DEPTH(WB_DEPTH)
  ) u_wb (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(wb_push),
      .o_ready(wb_ready),
      .i_data (hold_push ? hold_req : evict_req),
      .o_valid(o_wb_valid),
      .i_ready(i_wb_ready),
      .o_data (o_wb),
      .o_count(wb_count)
  );

  // Buckets of the queued write-backs, kept in step with the queue
  bucket_t [WB_DEPTH-1:0] wb_bucket_r;
  logic [WB_DEPTH-1:0] wb_used_r;
  logic [WB_PTR_W-1:0] wb_wr_r;
  logic [WB_PTR_W-1:0] wb_rd_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wb_used_r <= '0;
      wb_wr_r   <= '0;
      wb_rd_r   <= '0;
    end else begin
      if (wb_pop) begin
        wb_used_r[wb_rd_r] <= 1'b0;
        wb_rd_r <= (32'(wb_rd_r) == WB_DEPTH - 1) ? '0 : wb_rd_r + 1'b1;
      end
      if (wb_push) begin
        wb_used_r[wb_wr_r] <= 1'b1;
        wb_wr_r <= (32'(wb_wr_r) == WB_DEPTH - 1) ? '0 : wb_wr_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (wb_push) begin
      wb_bucket_r[wb_wr_r] <= hold_push ? hold_loc_r.flow_id.bucket : i_evict_loc.flow_id.bucket;
    end
  end

  // Every request reads its bucket, so the head waits for the writes queued to that bucket. Once
  // offered it stays offered. A write queued after that is of another record, because a flow whose
  // read waits has no copy on chip.
  logic offered_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      offered_r <= 1'b0;
    end else begin
      offered_r <= o_req_valid && !i_req_ready;
    end
  end

  always_comb begin
    req_blocked = 1'b0;
    for (int i = 0; i < WB_DEPTH; i++) begin
      if (wb_used_r[i] && (wb_bucket_r[i] == o_req.bucket) && !offered_r) begin
        req_blocked = 1'b1;
      end
    end
  end

  assign o_req_valid = req_head_valid && !req_blocked;

  // Room for one more eviction. Queue places, credits and the hold register only grow until an
  // eviction arrives, so counting the evictions on their way is enough. An eviction that finds the
  // register taken arrives in a cycle where the held record leaves, for the queue or to a lookup.
  logic [WR_W:0] credit_places;
  logic [$clog2(WB_DEPTH+1):0] queue_places;
  logic [2:0] needed;

  assign needed = 3'(i_evict_pending) + 3'd1 - 3'(!hold_r);
  assign queue_places = ($clog2(
      WB_DEPTH + 1
  ) + 1)'(WB_DEPTH) - ($clog2(
      WB_DEPTH + 1
  ) + 1)'(wb_count);
  assign credit_places = (WR_W + 1)'(WR_CREDITS) - (WR_W + 1)'(wr_out_r);
  assign o_evict_room = (32'(queue_places) >= 32'(needed)) && (32'(credit_places) >= 32'(needed));

  // Hold register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_r <= 1'b0;
    end else if (i_evict_valid && !evict_push) begin
      hold_r <= 1'b1;
    end else if (hold_push || i_hold_take) begin
      hold_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_evict_valid && !evict_push) begin
      hold_rec_r <= i_evict_rec;
      hold_loc_r <= i_evict_loc;
    end
  end

  assign o_hold_valid = hold_r;
  assign o_hold_rec   = hold_rec_r;
  assign o_hold_id    = hold_loc_r.flow_id;

`ifndef SYNTHESIS
  // Admission reserved room for every decision
  a_p4_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) p4_push_r |-> req_ready);
  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(o_count) <= DEPTH);
  a_p4_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_p4_push |-> i_p4_busy);
  a_hold_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_evict_valid && hold_r |-> hold_push || i_hold_take);
  a_wr_done_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_done |-> wr_out_r != '0);
  a_credit_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(wr_out_r) <= WR_CREDITS);
  a_take_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_hold_take |-> hold_r);
  // A record taken back by a lookup is never also queued for its write
  a_take_not_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_hold_take |-> !hold_push);
  a_wb_channel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wb_valid |-> o_wb.op == FOP_WRITE);
  a_req_channel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_req_valid |-> o_req.op != FOP_WRITE);
  // The shadow of queued buckets follows the queue
  a_wb_shadow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wb_valid |-> wb_used_r[wb_rd_r] && (wb_bucket_r[wb_rd_r] == o_wb.bucket));
  a_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_req_valid && !i_req_ready |=> o_req_valid && $stable(
      o_req
  ));
`endif

endmodule
