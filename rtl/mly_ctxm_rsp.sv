// Answers of the flow table and the release queues of the context manager. Record, insert, miss,
// read-error and victim answers become release jobs, and so does a replace whose write failed.
// Full-bucket answers and failed write-backs (which come on their own answer channel) become
// operations that go down the lookup stages. Jobs from the table, from stage 4 and from drains wait
// in three queues served round-robin. Every answer is taken in the cycle it is offered, so answers
// that wait for engine room never hold up the answers to deletes queued behind them in mly_ftab.
module mly_ctxm_rsp
  import mly_pkg::*;
  import mly_ctxm_pkg::*;
#(
    parameter  int unsigned DEPTH    = 4,
    parameter  int unsigned OP_DEPTH = 4,
    parameter  int unsigned ENTRIES  = IFT_ENTRIES,
    localparam int unsigned CNT_W   = $clog2(DEPTH + 1),
    localparam int unsigned WERR_CNT_W = $clog2(OP_DEPTH + 1),
    // An entry has at most one lookup, insert or replace outstanding, and a replace answers twice
    localparam int unsigned TAB_JOBS = 2 * ENTRIES
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic      i_rsp_valid,
    output logic      o_rsp_ready,
    input  ftab_rsp_t i_rsp,

    // Answers of write-backs; a success returns its credit
    input  logic      i_wb_rsp_valid,
    output logic      o_wb_rsp_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    // A write-back answer carries no victim order
    input  ftab_rsp_t i_wb_rsp,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic      o_wb_done,

    // Operations for the lookup stages, a failed write-back ahead of a full bucket
    output logic     o_op_valid,
    output logic     o_op_werr,
    output full_op_t o_full_op,
    output werr_op_t o_werr_op,
    input  logic     i_op_pop,

    // Record of a failed write, taken when its operation decides
    input  logic                       i_werr_pop,
    output flow_rec_t                  o_werr_rec,
    output logic      [WERR_CNT_W-1:0] o_werr_count,

    // Jobs from stage 4 and from drains
    input  logic             i_p4_push,
    input  job_t             i_p4_job,
    output logic [CNT_W-1:0] o_p4_count,
    input  logic             i_drain_push,
    input  job_t             i_drain_job,
    output logic             o_drain_ready,

    // To the releaser
    output logic o_job_valid,
    input  logic i_job_ready,
    output job_t o_job,

    output logic o_rd_err,
    output logic o_wr_err
);

  logic takes_job;
  logic takes_op;
  logic is_werr;
  logic werr_push;
  logic op_push;
  logic werr_ready;
  logic full_ready;
  logic full_valid;
  full_op_t full_in;
  logic werr_op_ready;
  logic werr_op_valid;
  werr_op_t werr_op_in;
  job_t rsp_job;
  logic [2:0] push;
  job_t [2:0] job_in;
  logic [2:0] ready;
  logic [2:0] valid;
  job_t [2:0] head;
  logic [2:0] grant;
  logic [1:0] index;
  logic any;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the stage 4 queue's fill count is needed, for admission
  logic [2:0][CNT_W-1:0] count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Decode
  always_comb begin
    rsp_job = '0;
    rsp_job.idx = IFT_W'(i_rsp.tag);
    rsp_job.fill = 1'b1;
    rsp_job.rec = i_rsp.rec;
    rsp_job.flow_id.bucket = i_rsp.bucket;
    rsp_job.flow_id.way = i_rsp.way;
    rsp_job.flow_id.gen = i_rsp.rec.body.gen;
    takes_job = 1'b1;
    takes_op = 1'b0;
    case (i_rsp.status)
      FST_HIT: rsp_job.mode = REL_RECORD;
      FST_INSERTED: rsp_job.mode = REL_NEW;
      FST_MISS: rsp_job.mode = REL_UNTRACKED;
      FST_RD_ERR: begin
        // A delete that could not read its place has nothing parked behind it, and mly_ftab
        // marked the place so that it reads as empty
        rsp_job.mode = REL_DROP;
        takes_job = (i_rsp.op == FOP_LOOKUP) || (i_rsp.op == FOP_LOOKUP_INSERT)
            || (i_rsp.op == FOP_REPLACE);
      end
      FST_DONE: begin
        rsp_job.mode = REL_VICTIM;
        rsp_job.fill = 1'b0;
        takes_job = (i_rsp.op == FOP_REPLACE);
      end
      FST_WR_ERR: begin
        // A replace whose write failed answers instead of FST_INSERTED, and its flow starts from
        // the new record with the place marked bad until a write-back succeeds. The flow of a
        // failed insert was answered already and goes on the same way. A failed delete belongs to
        // a flow that ended already. Only a failed write-back can end a flow.
        rsp_job.mode = REL_NEW;
        takes_job = (i_rsp.op == FOP_REPLACE);
      end
      default: begin
        rsp_job.mode = REL_UNTRACKED;
        takes_job = 1'b0;
        takes_op = 1'b1;
      end
    endcase
  end

  // Both queues have a place for every answer that can be outstanding, so ready never depends on
  // the answer itself and is taken from registers only
  assign o_rsp_ready = full_ready && ready[0];
  assign op_push = i_rsp_valid && takes_op && o_rsp_ready;
  assign o_rd_err = i_rsp_valid && o_rsp_ready && (i_rsp.status == FST_RD_ERR);
  assign o_wr_err = (i_rsp_valid && o_rsp_ready && (i_rsp.status == FST_WR_ERR))
      || (i_wb_rsp_valid && o_wb_rsp_ready && is_werr);

  // Write-back answers
  assign is_werr = (i_wb_rsp.status == FST_WR_ERR);
  assign werr_push = i_wb_rsp_valid && is_werr && o_wb_rsp_ready;
  assign o_wb_rsp_ready = werr_op_ready && werr_ready;
  assign o_wb_done = i_wb_rsp_valid && o_wb_rsp_ready && !is_werr;

  // Operations
  always_comb begin
    full_in.idx = IFT_W'(i_rsp.tag);
    full_in.bucket = i_rsp.bucket;
    full_in.victim_order = i_rsp.victim_order;
    full_in.way_valid = i_rsp.way_valid;
    werr_op_in.idx = IFT_W'(i_wb_rsp.tag);
    werr_op_in.bucket = i_wb_rsp.bucket;
    werr_op_in.way = i_wb_rsp.way;
  end

  // Every full-bucket answer is taken at once, because mly_ftab may hold its requests until it is,
  // and a decided answer may need room in the request queue. An entry has at most one insert or
  // replace outstanding, so a queue of one place per entry never fills.
  mly_fifo_ram #(
      .WIDTH($bits(full_op_t)),
      .DEPTH(ENTRIES)
  ) u_full (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(op_push),
      .o_ready(full_ready),
      .i_data (full_in),
      .o_valid(full_valid),
      .i_ready(i_op_pop && !werr_op_valid),
      .o_data (o_full_op),
      .o_count()
  );

  mly_fifo #(
      .WIDTH($bits(werr_op_t)),
      .DEPTH(OP_DEPTH)
  ) u_werr_op (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(werr_push),
      .o_ready(werr_op_ready),
      .i_data (werr_op_in),
      .o_valid(werr_op_valid),
      .i_ready(i_op_pop && werr_op_valid),
      .o_data (o_werr_op),
      .o_count(o_werr_count)
  );

  assign o_op_valid = werr_op_valid || full_valid;
  assign o_op_werr  = werr_op_valid;

  // The record of a failed write travels beside its operation
  mly_fifo #(
      .WIDTH($bits(flow_rec_t)),
      .DEPTH(OP_DEPTH)
  ) u_werr (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(werr_push),
      .o_ready(werr_ready),
      .i_data (i_wb_rsp.rec),
      .o_valid(),
      .i_ready(i_werr_pop),
      .o_data (o_werr_rec),
      .o_count()
  );

  // Job queues. The table's queue has a place for every answer that can be outstanding. A stage 4
  // job is registered before its queue, because it is known only late in the cycle, and it counts
  // as queued from then on.
  logic p4_push_r;
  job_t p4_job_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p4_push_r <= 1'b0;
    end else begin
      p4_push_r <= i_p4_push;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_p4_push) begin
      p4_job_r <= i_p4_job;
    end
  end

  assign push   = {i_drain_push, p4_push_r, i_rsp_valid && takes_job && o_rsp_ready};
  assign job_in = {i_drain_job, p4_job_r, rsp_job};

  mly_fifo_ram #(
      .WIDTH($bits(job_t)),
      .DEPTH(TAB_JOBS)
  ) u_tab_job (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(push[0]),
      .o_ready(ready[0]),
      .i_data (job_in[0]),
      .o_valid(valid[0]),
      .i_ready(grant[0] && i_job_ready),
      .o_data (head[0]),
      .o_count()
  );
  assign count[0] = '0;

  for (genvar j = 1; j < 3; j++) begin : g_job
    mly_fifo #(
        .WIDTH($bits(job_t)),
        .DEPTH(DEPTH)
    ) u_job (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(push[j]),
        .o_ready(ready[j]),
        .i_data (job_in[j]),
        .o_valid(valid[j]),
        .i_ready(grant[j] && i_job_ready),
        .o_data (head[j]),
        .o_count(count[j])
    );
  end

  mly_rr_arb #(
      .N(3)
  ) u_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (valid),
      .i_advance(i_job_ready && any),
      .o_grant  (grant),
      .o_index  (index),
      .o_valid  (any)
  );

  assign o_job_valid = any;
  assign o_job = head[index];
  assign o_p4_count = count[1] + CNT_W'(p4_push_r);
  assign o_drain_ready = ready[2];

`ifndef SYNTHESIS
  // A failed write-back is always taken, because mly_ftab may hold every request behind it
  a_werr_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wb_rsp_valid |-> o_wb_rsp_ready);
  a_answer_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rsp_valid |-> o_rsp_ready);
  a_wb_answer_op :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wb_rsp_valid |-> (i_wb_rsp.op == FOP_WRITE)
      && ((i_wb_rsp.status == FST_DONE) || (i_wb_rsp.status == FST_WR_ERR)));
  a_no_write_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rsp_valid |-> i_rsp.op != FOP_WRITE);
  a_p4_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) p4_push_r |-> ready[1]);
  a_p4_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(o_p4_count) <= DEPTH);
  a_drain_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_drain_push |-> ready[2]);
`endif

endmodule
