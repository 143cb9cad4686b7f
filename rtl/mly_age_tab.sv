// Puts the age walk's bucket reads on the flow table's request port beside mly_ctxm and steers the
// walk answers back by their op
module mly_age_tab
  import mly_pkg::*;
(
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    // Context manager side
    input  logic                 i_ctxm_req_valid,
    output logic                 o_ctxm_req_ready,
    input  ftab_req_t            i_ctxm_req,
    output logic                 o_ctxm_rsp_valid,
    input  logic                 i_ctxm_rsp_ready,
    output ftab_rsp_t            o_ctxm_rsp,
    // Age walk side
    input  logic                 i_walk_valid,
    output logic                 o_walk_ready,
    input  bucket_t              i_walk_bucket,
    input  logic      [TM_W-1:0] i_walk_tag,
    output logic                 o_walk_rsp_valid,
    input  logic                 i_walk_rsp_ready,
    output ftab_rsp_t            o_walk_rsp,
    output logic                 o_ctxm_busy,
    output logic                 o_ctxm_rd_err,
    // Flow table
    output logic                 o_req_valid,
    input  logic                 i_req_ready,
    output ftab_req_t            o_req,
    input  logic                 i_rsp_valid,
    output logic                 o_rsp_ready,
    input  ftab_rsp_t            i_rsp
);

  logic lock_r;
  logic pick_walk;
  logic is_walk;
  ftab_req_t walk_req;

  // The context manager goes first. A walk once offered stays until it is taken, so the request
  // never changes under a waiting valid.
  assign pick_walk = lock_r || (!i_ctxm_req_valid && i_walk_valid);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lock_r <= 1'b0;
    end else begin
      lock_r <= pick_walk && i_walk_valid && !i_req_ready;
    end
  end

  always_comb begin
    walk_req = '0;
    walk_req.op = FOP_WALK;
    walk_req.tag = i_walk_tag;
    walk_req.bucket = i_walk_bucket;
  end

  assign o_req_valid = pick_walk ? i_walk_valid : i_ctxm_req_valid;
  assign o_req = pick_walk ? walk_req : i_ctxm_req;
  assign o_ctxm_req_ready = !pick_walk && i_req_ready;
  assign o_walk_ready = pick_walk && i_req_ready;

  // Answers
  assign is_walk = (i_rsp.op == FOP_WALK);
  assign o_walk_rsp_valid = i_rsp_valid && is_walk;
  assign o_ctxm_rsp_valid = i_rsp_valid && !is_walk;
  assign o_walk_rsp = i_rsp;
  assign o_ctxm_rsp = i_rsp;
  assign o_rsp_ready = is_walk ? i_walk_rsp_ready : i_ctxm_rsp_ready;
  assign o_ctxm_busy = i_ctxm_req_valid;
  assign o_ctxm_rd_err = o_ctxm_rsp_valid && i_ctxm_rsp_ready && (i_rsp.status == FST_RD_ERR);

`ifndef SYNTHESIS
  a_req_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_req_valid && !i_req_ready |=> o_req_valid && $stable(
      o_req
  ));
  a_no_walk_from_ctxm :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_ctxm_req_valid |-> i_ctxm_req.op != FOP_WALK);
  a_one_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_ctxm_req_ready && o_walk_ready));
`endif

endmodule
