// Overlap compare of the segment buffer. A compare reads the block lines that a piece of a frame
// would cover and lines up the frame bytes exactly as a copy would, then compares the two line by
// line under the piece's byte strobes. The answer gives the first and last differing byte of the
// piece, or an error when a block line could not be read.
module mly_sbuf_cmp
  import mly_pkg::*;
#(
    parameter int unsigned JOB_DEPTH = 4
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    // SB_COMPARE of mly_reasm
    input  logic                  i_valid,
    output logic                  o_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the fields of a compare are used
    input  sb_req_t               i_rq,
    /* verilator lint_on UNUSEDSIGNAL */
    // Frame bytes, lined up
    output logic                  o_job_valid,
    input  logic                  i_job_ready,
    input  logic                  i_line_valid,
    output logic                  o_line_pop,
    input  logic    [ DATA_W-1:0] i_line_data,
    input  logic    [ KEEP_W-1:0] i_line_strb,
    // Block lines
    output logic                  o_rd_valid,
    input  logic                  i_rd_ready,
    output logic    [BLOCK_W-1:0] o_rd_block,
    output logic    [ LINE_W-1:0] o_rd_first,
    output logic    [ LINE_W-1:0] o_rd_last,
    input  logic                  i_seg_valid,
    output logic                  o_seg_pop,
    input  logic    [ DATA_W-1:0] i_seg_data,
    input  logic                  i_seg_err,
    // Answers
    output logic                  o_rsp_valid,
    input  logic                  i_rsp_ready,
    output sb_rsp_t               o_rsp
);

  localparam int unsigned SHIFT_W = $clog2(BEAT_BYTES);

  typedef struct packed {
    logic [SB_TAG_W-1:0] tag;
    logic [BLOCK_W-1:0]  block;
    logic [BOFF_W-1:0]   offset;
    logic [LINE_W-1:0]   first;
    logic [LINE_W-1:0]   last;
  } job_t;

  // Entry: the copy path, the block read and the job queue take the request together
  job_t job_in;
  job_t job;
  logic job_valid;
  logic job_ready;
  logic accept;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [BOFF_W:0] piece_end;
  /* verilator lint_on UNUSEDSIGNAL */
  logic step;
  logic job_done;
  logic [LINE_W-1:0] line_r;
  logic [KEEP_W-1:0] diff;
  logic rsp_room;
  logic [1:0] rsp_count;

  assign piece_end = {1'b0, i_rq.offset} + i_rq.len - 1'b1;
  assign job_in = '{
          tag: i_rq.tag,
          block: i_rq.block,
          offset: i_rq.offset,
          first: i_rq.offset[BOFF_W-1-:LINE_W],
          last: piece_end[BOFF_W-1-:LINE_W]
      };
  assign o_ready = i_rst_n && i_job_ready && i_rd_ready && job_ready;
  assign accept = i_valid && o_ready;
  assign o_job_valid = accept;
  assign o_rd_valid = accept;
  assign o_rd_block = job_in.block;
  assign o_rd_first = job_in.first;
  assign o_rd_last = job_in.last;

  mly_fifo #(
      .WIDTH($bits(job_t)),
      .DEPTH(JOB_DEPTH)
  ) u_jobs (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(accept),
      .o_ready(job_ready),
      .i_data (job_in),
      .o_valid(job_valid),
      .i_ready(job_done),
      .o_data (job),
      .o_count()
  );

  // Line pairs

  assign step = job_valid && i_line_valid && i_seg_valid && rsp_room;
  assign o_line_pop = step;
  assign o_seg_pop = step;
  assign job_done = step && job.first + line_r == job.last;

  always_comb begin
    for (int b = 0; b < KEEP_W; b++) begin
      diff[b] = i_line_strb[b] && (i_line_data[8*b+:8] != i_seg_data[8*b+:8]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      line_r <= '0;
    end else if (job_done) begin
      line_r <= '0;
    end else if (step) begin
      line_r <= line_r + 1'b1;
    end
  end

  // Differences, one stage behind the lines
  logic stage_valid_r;
  logic stage_first_r;
  logic stage_done_r;
  logic stage_err_r;
  logic [KEEP_W-1:0] stage_diff_r;
  logic [LINE_W-1:0] stage_line_r;
  /* verilator lint_off UNUSEDSIGNAL */
  job_t stage_job_r;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_valid_r <= 1'b0;
    end else begin
      stage_valid_r <= step;
    end
  end

  always_ff @(posedge i_clk) begin
    if (step) begin
      stage_first_r <= line_r == '0;
      stage_done_r  <= job_done;
      stage_err_r   <= i_seg_err;
      stage_diff_r  <= diff;
      stage_line_r  <= job.first + line_r;
      stage_job_r   <= job;
    end
  end

  logic [SHIFT_W-1:0] low;
  logic [SHIFT_W-1:0] high;

  always_comb begin
    low  = '0;
    high = '0;
    for (int b = KEEP_W - 1; b >= 0; b--) begin
      if (stage_diff_r[b]) low = SHIFT_W'(b);
    end
    for (int b = 0; b < KEEP_W; b++) begin
      if (stage_diff_r[b]) high = SHIFT_W'(b);
    end
  end

  logic any_r;
  logic err_r;
  logic [BOFF_W-1:0] first_r;
  logic [BOFF_W-1:0] last_r;
  logic any;
  logic err;
  logic [BOFF_W-1:0] first;
  logic [BOFF_W-1:0] last;
  logic line_any;

  assign line_any = stage_diff_r != '0;
  assign any = (!stage_first_r && any_r) || line_any;
  assign err = (!stage_first_r && err_r) || stage_err_r;
  assign first = (!stage_first_r && any_r) ? first_r :
      BOFF_W'({stage_line_r, low} - stage_job_r.offset);
  assign last = line_any ? BOFF_W'({stage_line_r, high} - stage_job_r.offset) : last_r;

  always_ff @(posedge i_clk) begin
    if (stage_valid_r) begin
      any_r   <= any;
      err_r   <= err;
      first_r <= first;
      last_r  <= last;
    end
  end

  // Answers; a job is stepped only while its answer has a place
  sb_rsp_t rsp;

  always_comb begin
    rsp = '0;
    rsp.op = SB_COMPARE;
    rsp.tag = stage_job_r.tag;
    rsp.status = err ? SBS_ERR : SBS_OK;
    rsp.block = stage_job_r.block;
    rsp.last = 1'b1;
    rsp.differ = any && !err;
    rsp.diff_first = first;
    rsp.diff_last = last;
  end

  mly_fifo #(
      .WIDTH($bits(sb_rsp_t)),
      .DEPTH(2)
  ) u_rsp (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(stage_valid_r && stage_done_r),
      .o_ready(),
      .i_data (rsp),
      .o_valid(o_rsp_valid),
      .i_ready(i_rsp_ready),
      .o_data (o_rsp),
      .o_count(rsp_count)
  );

  assign rsp_room = rsp_count == '0 && !(stage_valid_r && stage_done_r);

`ifndef SYNTHESIS
  a_piece_in_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid |-> i_rq.len != '0 && 32'(i_rq.offset) + 32'(i_rq.len) <= BLOCK_BYTES);
  a_rsp_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rsp_valid && !i_rsp_ready |=> o_rsp_valid && $stable(
      o_rsp
  ));
`endif

endmodule
