// Packet-store bytes into segment-block lines. Jobs run one at a time: the frame beats that hold
// the bytes are read from the packet store, each pair of neighbouring beats is rotated into one
// block line, and the lines wait with their byte strobes in a FIFO, one for the write issue and one
// for the compare. A job starts only when its FIFO has room for all its lines, because the store
// answers without back-pressure.
module mly_sbuf_ps
  import mly_pkg::*;
#(
    parameter int unsigned JOB_DEPTH  = 4,
    parameter int unsigned LINE_DEPTH = 8
) (
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    // Jobs
    input  logic                                   i_job_valid,
    output logic                                   o_job_ready,
    input  logic       [   BOFF_W-1:0]             i_job_offset,
    input  logic       [     BOFF_W:0]             i_job_len,
    input  logic       [PS_CELL_W-1:0]             i_job_cell,
    input  logic       [   FLEN_W-1:0]             i_job_byte_offset,
    input  logic                                   i_job_compare,
    // Packet store
    output logic                                   o_ps_valid,
    input  logic                                   i_ps_ready,
    output ps_rd_req_t                             o_ps,
    input  logic                                   i_ps_rsp_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // One job at a time, so the tag and end mark are not needed
    input  ps_rd_rsp_t                             i_ps_rsp,
    /* verilator lint_on UNUSEDSIGNAL */
    // Lines for the write issue and for the compare
    output logic       [          1:0]             o_line_valid,
    input  logic       [          1:0]             i_line_pop,
    output logic       [          1:0][DATA_W-1:0] o_line_data,
    output logic       [          1:0][KEEP_W-1:0] o_line_strb
);

  localparam int unsigned SHIFT_W = $clog2(BEAT_BYTES);
  localparam int unsigned HELD_W = $clog2(LINE_DEPTH + 1);

  typedef struct packed {
    logic [BOFF_W-1:0] offset;
    logic [BOFF_W:0] len;
    logic [PS_CELL_W-1:0] store_cell;
    logic [FLEN_W-1:0] byte_offset;
    logic compare;
  } job_t;

  job_t job_in;
  job_t job;
  logic job_valid;
  logic job_pop;

  assign job_in = '{
          offset: i_job_offset,
          len: i_job_len,
          store_cell: i_job_cell,
          byte_offset: i_job_byte_offset,
          compare: i_job_compare
      };

  mly_fifo #(
      .WIDTH($bits(job_t)),
      .DEPTH(JOB_DEPTH)
  ) u_jobs (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_job_valid),
      .o_ready(o_job_ready),
      .i_data (job_in),
      .o_valid(job_valid),
      .i_ready(job_pop),
      .o_data (job),
      .o_count()
  );

  // Geometry of the head job
  logic [BOFF_W:0] job_end;
  logic [LINE_W:0] job_lines;
  logic [LINE_W+1:0] job_beats;
  logic [SHIFT_W-1:0] frame_skew;
  logic [SHIFT_W-1:0] block_skew;

  assign job_end = {1'b0, job.offset} + job.len;
  assign job_lines = (LINE_W + 1)'((job_end - 1'b1) >> SHIFT_W) - (LINE_W + 1)'(job.offset >> SHIFT_W) + 1'b1;
  assign frame_skew = job.byte_offset[SHIFT_W-1:0];
  assign block_skew = job.offset[SHIFT_W-1:0];
  assign job_beats = (LINE_W + 2)'(((BOFF_W + 2)'(frame_skew) + (BOFF_W + 2)'(job.len) + (BOFF_W + 2)'(63)) >> SHIFT_W);

  // Job state
  logic busy_r;
  logic req_r;
  logic [LINE_W+1:0] beats_left_r;
  logic [LINE_W:0] lines_left_r;
  logic [LINE_W-1:0] line_r;
  logic [SHIFT_W-1:0] rot_r;
  logic [BOFF_W:0] end_r;
  logic [BOFF_W-1:0] start_r;
  logic have_prev_r;
  logic [DATA_W-1:0] prev_r;
  logic [1:0][HELD_W-1:0] held_r;
  logic compare_r;
  logic start;
  logic beat_in;
  logic flush;
  logic emit;
  logic [1:0] line_pop;

  assign start = job_valid && !busy_r && (32'(held_r[job.compare]) + 32'(job_lines) <= LINE_DEPTH);
  assign beat_in = busy_r && i_ps_rsp_valid;
  assign flush = busy_r && !req_r && beats_left_r == '0 && lines_left_r != '0 && !i_ps_rsp_valid;
  assign emit = ((beat_in && have_prev_r) || flush) && lines_left_r != '0;
  assign job_pop = busy_r && lines_left_r == '0 && beats_left_r == '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
      req_r <= 1'b0;
      held_r <= '0;
      compare_r <= 1'b0;
    end else begin
      if (start) begin
        busy_r <= 1'b1;
        req_r  <= 1'b1;
      end else if (job_pop) begin
        busy_r <= 1'b0;
      end
      if (req_r && i_ps_ready) req_r <= 1'b0;
      if (start) compare_r <= job.compare;
      for (int kind = 0; kind < 2; kind++) begin
        held_r[kind] <= held_r[kind] + HELD_W'(emit && compare_r == 1'(kind)) - HELD_W'(line_pop[kind]);
      end
    end
  end

  // Beats before the first block byte are skipped. When the block starts further into its line
  // than the frame does, the first line takes its leading bytes from a zero beat.
  always_ff @(posedge i_clk) begin
    if (start) begin
      beats_left_r <= job_beats;
      lines_left_r <= job_lines;
      line_r <= job.offset[BOFF_W-1:SHIFT_W];
      rot_r <= frame_skew - block_skew;
      end_r <= job_end;
      start_r <= job.offset;
      have_prev_r <= frame_skew < block_skew;
      prev_r <= '0;
    end else begin
      if (beat_in) begin
        beats_left_r <= beats_left_r - 1'b1;
        prev_r <= i_ps_rsp.data;
        have_prev_r <= 1'b1;
      end
      if (emit) begin
        lines_left_r <= lines_left_r - 1'b1;
        line_r <= line_r + 1'b1;
      end
    end
  end

  assign o_ps_valid = req_r;
  assign o_ps.store_cell = job.store_cell;
  assign o_ps.first_beat = 5'(job.byte_offset >> SHIFT_W);
  assign o_ps.beats = 6'(job_beats);
  assign o_ps.tag = '0;

  // Rotation, one stage after the pair is taken
  logic pair_valid_r;
  logic pair_compare_r;
  logic [2*DATA_W-1:0] pair_r;
  logic [SHIFT_W-1:0] pair_rot_r;
  logic [KEEP_W-1:0] pair_strb_r;
  logic [KEEP_W-1:0] strb;
  logic [BOFF_W:0] line_start;
  logic [DATA_W-1:0] rotated;

  assign line_start = {1'b0, line_r, SHIFT_W'(0)};

  always_comb begin
    for (int b = 0; b < KEEP_W; b++) begin
      strb[b] = (line_start + (BOFF_W + 1)'(b) >= {1'b0, start_r}) &&
          (line_start + (BOFF_W + 1)'(b) < end_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pair_valid_r <= 1'b0;
    end else begin
      pair_valid_r <= emit;
    end
  end

  always_ff @(posedge i_clk) begin
    if (emit) begin
      pair_r <= {(beat_in ? i_ps_rsp.data : DATA_W'(0)), prev_r};
      pair_rot_r <= rot_r;
      pair_compare_r <= compare_r;
      pair_strb_r <= strb;
    end
  end

  assign rotated = DATA_W'(pair_r >> {pair_rot_r, 3'b000});

  for (genvar kind = 0; kind < 2; kind++) begin : g_lines
    /* verilator lint_off PINCONNECTEMPTY */
    mly_fifo #(
        .WIDTH(DATA_W + KEEP_W),
        .DEPTH(LINE_DEPTH)
    ) u_lines (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(pair_valid_r && pair_compare_r == 1'(kind)),
        .o_ready(),
        .i_data ({rotated, pair_strb_r}),
        .o_valid(o_line_valid[kind]),
        .i_ready(i_line_pop[kind]),
        .o_data ({o_line_data[kind], o_line_strb[kind]}),
        .o_count()
    );
    /* verilator lint_on PINCONNECTEMPTY */

    assign line_pop[kind] = o_line_valid[kind] && i_line_pop[kind];
  end

`ifndef SYNTHESIS
  a_job_in_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_job_valid |-> i_job_len != '0 && 32'(i_job_offset) + 32'(i_job_len) <= BLOCK_BYTES);
  a_rsp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_ps_rsp_valid |-> busy_r && !req_r && beats_left_r != '0);
  a_lines_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(held_r[0]) <= LINE_DEPTH && 32'(held_r[1]) <= LINE_DEPTH);
  a_ps_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ps_valid && !i_ps_ready |=> o_ps_valid && $stable(
      o_ps
  ));
`endif

endmodule
