// Flow-table channels of the context manager: request and write-back queues out, answers and
// release jobs back
module mly_ctxm_tab
  import mly_pkg::*;
  import mly_ctxm_pkg::*;
#(
    parameter  int unsigned ENTRIES    = IFT_ENTRIES,
    parameter  int unsigned FQ_DEPTH   = 16,
    parameter  int unsigned WB_DEPTH   = 8,
    parameter  int unsigned JOB_DEPTH  = 4,
    parameter  int unsigned WB_CREDITS = 192,
    localparam int unsigned FQ_CNT_W   = $clog2(FQ_DEPTH + 1),
    localparam int unsigned JOB_CNT_W  = $clog2(JOB_DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Lookup stages
    input  logic                      i_p4_req_push,
    input  ftab_req_t                 i_p4_req,
    input  logic                      i_p4_busy,
    output logic      [ FQ_CNT_W-1:0] o_req_count,
    input  logic                      i_p4_job_push,
    input  job_t                      i_p4_job,
    output logic      [JOB_CNT_W-1:0] o_p4_job_count,
    output logic                      o_op_valid,
    output logic                      o_op_werr,
    output full_op_t                  o_full_op,
    output werr_op_t                  o_werr_op,
    input  logic                      i_op_pop,
    input  logic                      i_werr_pop,
    output flow_rec_t                 o_werr_rec,

    // Cache evictions and the hold register
    input  logic            i_evict_valid,
    input  flow_rec_t       i_evict_rec,
    input  loc_t            i_evict_loc,
    input  logic      [1:0] i_evict_pending,
    output logic            o_evict_room,
    input  logic            i_hold_take,
    output logic            o_hold_valid,
    output flow_rec_t       o_hold_rec,
    output flow_id_t        o_hold_id,

    // Drains
    input  logic      i_drain_req_push,
    input  ftab_req_t i_drain_req,
    output logic      o_drain_req_acc,
    input  logic      i_drain_job_push,
    input  job_t      i_drain_job,
    output logic      o_drain_job_ready,

    // Release jobs
    output logic o_job_valid,
    input  logic i_job_ready,
    output job_t o_job,

    // Flow table
    output logic      o_req_valid,
    input  logic      i_req_ready,
    output ftab_req_t o_req,
    input  logic      i_rsp_valid,
    output logic      o_rsp_ready,
    input  ftab_rsp_t i_rsp,
    output logic      o_wb_valid,
    input  logic      i_wb_ready,
    output ftab_req_t o_wb,
    input  logic      i_wb_rsp_valid,
    output logic      o_wb_rsp_ready,
    input  ftab_rsp_t i_wb_rsp
);

  // A write frees its credit when answered, or when its failure leaves the lookup stages
  logic wr_done;
  logic wb_done;
  logic [$clog2(WB_CREDITS+1)-1:0] wr_out;
  logic [$clog2(WB_CREDITS+1)-1:0] werr_count;

  assign wr_done = i_werr_pop || wb_done;

  mly_ctxm_treq #(
      .DEPTH     (FQ_DEPTH),
      .WB_DEPTH  (WB_DEPTH),
      .WR_CREDITS(WB_CREDITS)
  ) u_treq (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_p4_push      (i_p4_req_push),
      .i_p4_req       (i_p4_req),
      .i_p4_busy      (i_p4_busy),
      .i_evict_valid  (i_evict_valid),
      .i_evict_rec    (i_evict_rec),
      .i_evict_loc    (i_evict_loc),
      .i_evict_pending(i_evict_pending),
      .o_evict_room   (o_evict_room),
      .i_hold_take    (i_hold_take),
      .o_hold_valid   (o_hold_valid),
      .o_hold_rec     (o_hold_rec),
      .o_hold_id      (o_hold_id),
      .i_wr_done      (wr_done),
      .o_wr_out       (wr_out),
      .i_drain_push   (i_drain_req_push),
      .i_drain_req    (i_drain_req),
      .o_drain_acc    (o_drain_req_acc),
      .o_req_valid    (o_req_valid),
      .i_req_ready    (i_req_ready),
      .o_req          (o_req),
      .o_count        (o_req_count),
      .o_wb_valid     (o_wb_valid),
      .i_wb_ready     (i_wb_ready),
      .o_wb           (o_wb)
  );

  mly_ctxm_rsp #(
      .DEPTH   (JOB_DEPTH),
      .OP_DEPTH(WB_CREDITS),
      .ENTRIES (ENTRIES)
  ) u_rsp (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_rsp_valid   (i_rsp_valid),
      .o_rsp_ready   (o_rsp_ready),
      .i_rsp         (i_rsp),
      .i_wb_rsp_valid(i_wb_rsp_valid),
      .o_wb_rsp_ready(o_wb_rsp_ready),
      .i_wb_rsp      (i_wb_rsp),
      .o_wb_done     (wb_done),
      .o_op_valid    (o_op_valid),
      .o_op_werr     (o_op_werr),
      .o_full_op     (o_full_op),
      .o_werr_op     (o_werr_op),
      .i_op_pop      (i_op_pop),
      .i_werr_pop    (i_werr_pop),
      .o_werr_rec    (o_werr_rec),
      .o_werr_count  (werr_count),
      .i_p4_push     (i_p4_job_push),
      .i_p4_job      (i_p4_job),
      .o_p4_count    (o_p4_job_count),
      .i_drain_push  (i_drain_job_push),
      .i_drain_job   (i_drain_job),
      .o_drain_ready (o_drain_job_ready),
      .o_job_valid   (o_job_valid),
      .i_job_ready   (i_job_ready),
      .o_job         (o_job),
      .o_rd_err      (),
      .o_wr_err      ()
  );

`ifndef SYNTHESIS
  // Every failed write-back still holds its credit, so the queue of failures never overflows
  a_werr_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(werr_count) <= 32'(wr_out));
`endif

endmodule
