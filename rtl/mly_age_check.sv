// Checks the ways that a table walk returns and queues a command for each flow that may need one.
// A way whose flow the cache probe found takes the probe's decision, made on the cached copy. Any other
// table copy can be older than the flow's latest state in an engine, so the check only chooses
// candidates and the command decides on the latest state. A command takes the block's time as it
// leaves the queue.
module mly_age_check
  import mly_pkg::*;
#(
    parameter  int unsigned DEPTH = 32,
    localparam int unsigned CNT_W = $clog2(DEPTH + 3)
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    // Walk answers
    input  logic                    i_rsp_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the record's key, state, last_seen and out-of-order bits are read
    input  ftab_rsp_t               i_rsp,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                    i_flush,
    input  logic                    i_cached,
    input  logic                    i_cached_send,
    input  logic      [   TS_W-1:0] i_now_ts,
    input  logic      [RTIME_W-1:0] i_now_rtime,
    input  logic      [RTIME_W-1:0] i_min_timeout,
    // Commands; a flush command is first offered only with i_flush_room
    input  logic                    i_flush_room,
    output logic                    o_cmd_valid,
    input  logic                    i_cmd_ready,
    output icmd_t                   o_cmd,
    // Room left for answers, and nothing held
    output logic      [  CNT_W-1:0] o_free,
    output logic                    o_idle
);

  typedef struct packed {
    logic flush;
    flow_key_t key;
  } cand_t;

  localparam int unsigned CAND_W = $bits(cand_t);

  logic hit_r;
  cand_t cand_r;
  logic forced_r;
  logic flush_r;
  logic cached_r;
  logic cached_send_r;
  logic [RTIME_W-1:0] idle_r;
  logic send;
  logic fifo_ready;
  logic fifo_valid;
  cand_t fifo_out;
  logic [CNT_W-1:0] fifo_count;

  // Stage 1: the way and its idle time
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hit_r <= 1'b0;
    end else begin
      hit_r <= i_rsp_valid && (i_rsp.status == FST_HIT) && i_rsp.rec.body.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rsp_valid) begin
      cand_r.flush <= i_flush;
      cand_r.key <= i_rsp.rec.body.key;
      flush_r <= i_flush;
      cached_r <= i_cached;
      cached_send_r <= i_cached_send;
      forced_r <= (i_rsp.rec.body.state == FST_ENDING) ||
          i_rsp.rec.body.dirs[0].rsum.ooo_active || i_rsp.rec.body.dirs[1].rsum.ooo_active;
      idle_r <= i_now_rtime - i_rsp.rec.body.last_seen;
    end
  end

  // Stage 2: candidates into the queue. A last_seen after now wraps to a large idle time and is
  // sent on purpose, because a freshly inserted table copy holds zero there.
  assign send = hit_r && (flush_r || (cached_r ? cached_send_r :
      (forced_r || (idle_r > i_min_timeout))));

  mly_fifo_ram #(
      .WIDTH(CAND_W),
      .DEPTH(DEPTH)
  ) u_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(send),
      .o_ready(fifo_ready),
      .i_data (cand_r),
      .o_valid(fifo_valid),
      .i_ready(o_cmd_valid && i_cmd_ready),
      .o_data (fifo_out),
      .o_count(fifo_count)
  );

  assign o_free = CNT_W'(DEPTH) - fifo_count - CNT_W'(hit_r);
  assign o_idle = !hit_r && (fifo_count == '0);

  // Command, with the time held while it waits
  logic [TS_W-1:0] ts_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ts_r <= '0;
    end else if (!(o_cmd_valid && !i_cmd_ready)) begin
      ts_r <= i_now_ts;
    end
  end

  // Once offered, a command stays offered until it is taken
  logic offered_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      offered_r <= 1'b0;
    end else begin
      offered_r <= o_cmd_valid && !i_cmd_ready;
    end
  end

  assign o_cmd_valid = fifo_valid && (offered_r || !fifo_out.flush || i_flush_room);

  always_comb begin
    o_cmd = '0;
    o_cmd.op = fifo_out.flush ? CMD_FLUSH : CMD_AGE;
    o_cmd.src = CSRC_AGE;
    o_cmd.key = fifo_out.key;
    o_cmd.ts = ts_r;
  end

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) send |-> fifo_ready);
  a_free_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(fifo_count) + 32'(hit_r) <= DEPTH);
  a_cmd_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_cmd_valid && !i_cmd_ready |=> o_cmd_valid && $stable(
      o_cmd
  ));
`endif

endmodule
