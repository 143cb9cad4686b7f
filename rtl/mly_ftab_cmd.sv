// Command queues of one table port: read addresses of the completion and I2, and write jobs of the
// completion, I2 and the write-back lane, in that order of priority
/* verilator lint_off PINCONNECTEMPTY */
// The address queue's count is left open
module mly_ftab_cmd
  import mly_pkg::*;
  import mly_ftab_pkg::*;
#(
    parameter int unsigned JOB_DEPTH = 4
) (
    input  logic    i_clk,
    input  logic    i_rst_n,
    // Read addresses
    input  logic    i_done_ar_valid,
    input  axi_a_t  i_done_ar,
    input  logic    i_i2_ar_valid,
    input  axi_a_t  i_i2_ar,
    output logic    o_ar_ready,
    output logic    o_ar_push,
    output axi_a_t  o_ar_push_data,
    // Write jobs
    input  logic    i_done_job_valid,
    input  wr_job_t i_done_job,
    input  logic    i_i2_job_valid,
    input  wr_job_t i_i2_job,
    input  logic    i_wb_job_valid,
    input  wr_job_t i_wb_job,
    output logic    o_job_ready,
    output logic    o_wb_job_ready,
    output logic    o_job_push,
    output wr_job_t o_job_push_data,
    output logic [$clog2(JOB_DEPTH+1)-1:0] o_job_count,
    // Port
    output logic    o_ar_valid,
    input  logic    i_ar_ready,
    output axi_a_t  o_ar,
    output logic    o_aw_valid,
    input  logic    i_aw_ready,
    output axi_a_t  o_aw,
    output logic    o_w_valid,
    input  logic    i_w_ready,
    output axi_w_t  o_w
);

  assign o_ar_push = i_done_ar_valid || i_i2_ar_valid;
  assign o_ar_push_data = i_done_ar_valid ? i_done_ar : i_i2_ar;
  assign o_wb_job_ready = o_job_ready && !i_done_job_valid && !i_i2_job_valid;
  assign o_job_push = i_done_job_valid || i_i2_job_valid || i_wb_job_valid;
  assign o_job_push_data = i_done_job_valid ? i_done_job : (i_i2_job_valid ? i_i2_job : i_wb_job);

  mly_fifo #(
      .WIDTH($bits(axi_a_t)),
      .DEPTH(4)
  ) u_ar (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(o_ar_push),
      .o_ready(o_ar_ready),
      .i_data (o_ar_push_data),
      .o_valid(o_ar_valid),
      .i_ready(i_ar_ready),
      .o_data (o_ar),
      .o_count()
  );

  mly_ftab_wr #(
      .DEPTH(JOB_DEPTH)
  ) u_wr (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_job_valid(o_job_push),
      .o_job_ready(o_job_ready),
      .i_job      (o_job_push_data),
      .o_job_count(o_job_count),
      .o_aw_valid (o_aw_valid),
      .i_aw_ready (i_aw_ready),
      .o_aw       (o_aw),
      .o_w_valid  (o_w_valid),
      .i_w_ready  (i_w_ready),
      .o_w        (o_w)
  );

`ifndef SYNTHESIS
  a_one_ar :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_done_ar_valid && i_i2_ar_valid));
  a_job_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_done_job_valid || i_i2_job_valid) |-> o_job_ready && !(i_done_job_valid && i_i2_job_valid));
`endif

endmodule
