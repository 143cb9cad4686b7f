// Flow table answers, memory-error events and counter increments
/* verilator lint_off PINCONNECTEMPTY */
// Unused FIFO counts and arbiter outputs are left open
module mly_ftab_out
  import mly_pkg::*;
  import mly_ftab_pkg::*;
(
    input  logic            i_clk,
    input  logic            i_rst_n,
    // Answers of the completion stage, the write-back lane and both read ports
    input  logic            i_done_valid,
    output logic            o_done_grant,
    input  ftab_rsp_t       i_done,
    input  logic            i_wb_valid,
    output logic            o_wb_ready,
    input  ftab_rsp_t       i_wb,
    input  logic      [1:0] i_rd_valid,
    output logic      [1:0] o_rd_grant,
    input  ftab_rsp_t [1:0] i_rd,
    // Channels
    output logic            o_rsp_valid,
    input  logic            i_rsp_ready,
    output ftab_rsp_t       o_rsp,
    output logic            o_wb_rsp_valid,
    input  logic            i_wb_rsp_ready,
    output ftab_rsp_t       o_wb_rsp,
    // Memory error of a finished phase, and a failed place that found the bad-place table full
    input  logic            i_merr_valid,
    input  flow_id_t        i_merr_flow,
    input  logic      [1:0] i_merr_port,
    input  logic            i_merr_write,
    input  logic            i_bad_overflow,
    output logic            o_evt_valid,
    input  logic            i_evt_ready,
    output event_t          o_evt,
    // Counts of the completion stage
    input  logic            i_cnt_insert,
    input  logic            i_cnt_rd_err,
    input  logic            i_cnt_wr_err,
    output cnt_inc_t        o_cnt_inc
);

  logic done_to_wb;
  logic wb_fifo_ready;
  logic wb_push;
  logic done_req;
  logic [1:0] rd_req;
  logic [1:0] rd_grant;
  logic rsp_fifo_ready;
  logic rsp_push;
  ftab_rsp_t rsp_push_data;

  // Write-back answers: the completion stage first, then the write-back lane
  assign done_to_wb = (i_done.op == FOP_WRITE);
  assign o_done_grant = done_to_wb ? wb_fifo_ready : rsp_fifo_ready;
  assign o_wb_ready = wb_fifo_ready && !(i_done_valid && done_to_wb);
  assign wb_push = (i_done_valid && done_to_wb && wb_fifo_ready) || (i_wb_valid && o_wb_ready);

  mly_fifo #(
      .WIDTH($bits(ftab_rsp_t)),
      .DEPTH(2)
  ) u_wb_rsp (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(wb_push),
      .o_ready(wb_fifo_ready),
      .i_data ((i_done_valid && done_to_wb) ? i_done : i_wb),
      .o_valid(o_wb_rsp_valid),
      .i_ready(i_wb_rsp_ready),
      .o_data (o_wb_rsp),
      .o_count()
  );

  // Responses: completion and both read ports share one queue. The completion stage goes first,
  // because its grant frees entries that I1 and W1 look at in the same cycle, and a grant that
  // waited for the read ports' key compares made that path too long. The read ports take turns.
  assign done_req = i_done_valid && !done_to_wb && rsp_fifo_ready;
  assign rd_req = i_rd_valid & {2{rsp_fifo_ready && !done_req}};
  assign o_rd_grant = rd_grant;
  assign rsp_push = done_req || (rd_req != '0);

  always_comb begin
    rsp_push_data = i_done;
    if (rd_grant[0]) begin
      rsp_push_data = i_rd[0];
    end else if (rd_grant[1]) begin
      rsp_push_data = i_rd[1];
    end
  end

  mly_rr_arb #(
      .N(2)
  ) u_rsp_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (rd_req),
      .i_advance(rd_req != '0),
      .o_grant  (rd_grant),
      .o_index  (),
      .o_valid  ()
  );

  mly_fifo #(
      .WIDTH($bits(ftab_rsp_t)),
      .DEPTH(2)
  ) u_rsp (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(rsp_push),
      .o_ready(rsp_fifo_ready),
      .i_data (rsp_push_data),
      .o_valid(o_rsp_valid),
      .i_ready(i_rsp_ready),
      .o_data (o_rsp),
      .o_count()
  );

  // Memory-error events; a full queue drops them with a count, so completion never waits
  event_t merr_evt;
  logic   evt_fifo_ready;
  logic   evt_drop;

  always_comb begin
    merr_evt = '0;
    merr_evt.body.etype = EVT_MEM_ERROR;
    merr_evt.body.flow_id = i_merr_flow;
    merr_evt.body.status[1:0] = i_merr_port;
    merr_evt.body.status[MERR_WRITE] = i_merr_write;
    merr_evt.body.status[MERR_FULL] = i_bad_overflow;
  end

  assign evt_drop = i_merr_valid && !evt_fifo_ready;

  mly_fifo #(
      .WIDTH($bits(event_t)),
      .DEPTH(4)
  ) u_evt (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_merr_valid && evt_fifo_ready),
      .o_ready(evt_fifo_ready),
      .i_data (merr_evt),
      .o_valid(o_evt_valid),
      .i_ready(i_evt_ready),
      .o_data (o_evt),
      .o_count()
  );

  // Counters
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_cnt_inc <= '0;
    end else begin
      o_cnt_inc <= '0;
      o_cnt_inc[CNT_TAB_INSERT] <= i_cnt_insert;
      o_cnt_inc[CNT_MEM_RD_ERR] <= i_cnt_rd_err;
      o_cnt_inc[CNT_MEM_WR_ERR] <= i_cnt_wr_err;
      o_cnt_inc[CNT_BAD_PLACE_FULL] <= i_bad_overflow;
      o_cnt_inc[CNT_EVT_DROP] <= evt_drop;
      o_cnt_inc[CNT_TAB_REPLACED] <= rsp_push && (rsp_push_data.op == FOP_REPLACE)
          && (rsp_push_data.status == FST_DONE);
    end
  end

`ifndef SYNTHESIS
  a_rsp_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rsp_valid && !i_rsp_ready |=> o_rsp_valid && $stable(
      o_rsp
  ));
  a_wb_rsp_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_done_valid && done_to_wb && o_done_grant && i_wb_valid && o_wb_ready));
`endif

endmodule
