// Tells when every flush command sent so far has left its engine. A command is counted from the merge
// until mly_ctxm dispatches it. A tracked dispatch then marks its engine cell until that cell retires
// a tracked descriptor that leaves the flow ended or ending. An engine retires only after the events
// queued ahead of the retire were taken, so the flow-end event of the command is out by then. An
// untracked flush command has no flow to end and reports nothing. The commands counted or marked are
// also the ones that may still bring a flow-end event, and that sum paces the flush.
module mly_age_fence
  import mly_pkg::*;
#(
    parameter  int unsigned MAX_COUNT = 1023,
    localparam int unsigned PENDING_W = $clog2(MAX_COUNT + NUM_ENGINES * CELLS_PER_ENGINE + 1)
) (
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    // A flush command entered the merge
    input  logic                                i_sent,
    // Flush commands dispatched to the engines
    input  logic [NUM_ENGINES-1:0]              i_disp_valid,
    input  logic [NUM_ENGINES-1:0]              i_disp_mark,
    input  logic [NUM_ENGINES-1:0][ECELL_W-1:0] i_disp_cell,
    // Tracked retires of ended or ending flows
    input  logic [NUM_ENGINES-1:0]              i_ret_valid,
    input  logic [NUM_ENGINES-1:0][ECELL_W-1:0] i_ret_cell,
    // A lookup of mly_ctxm failed on a read error
    input  logic                                i_lost,
    output logic                                o_clear,
    // Commands that may still bring a flow-end event
    output logic [  PENDING_W-1:0]              o_pending
);

  localparam int unsigned COUNT_W = $clog2(MAX_COUNT + 1);
  localparam int unsigned DISP_W = $clog2(NUM_ENGINES + 1);
  localparam int unsigned MARK_W = $clog2(NUM_ENGINES * CELLS_PER_ENGINE + 1);

  logic [COUNT_W-1:0] count_r;
  logic [NUM_ENGINES-1:0][CELLS_PER_ENGINE-1:0] wait_r;
  logic [DISP_W-1:0] dispatched;
  logic [COUNT_W-1:0] count_up;
  logic [COUNT_W-1:0] count_nxt;
  logic [NUM_ENGINES-1:0] mark_set;
  logic [NUM_ENGINES-1:0] mark_clear;
  logic [MARK_W-1:0] marks_r;
  logic [MARK_W-1:0] marks_nxt;
  logic [PENDING_W-1:0] pending_r;
  logic clear_r;

  always_comb begin
    dispatched = '0;
    for (int e = 0; e < NUM_ENGINES; e++) begin
      dispatched += DISP_W'(i_disp_valid[e]);
    end
  end

  // Commands before dispatch. A read error drops the parked descriptors of its flow without telling
  // which, so the count restarts from zero and later dispatches stop at zero.
  assign count_up = count_r + COUNT_W'(i_sent);

  always_comb begin
    if (i_lost || (count_up < COUNT_W'(dispatched))) begin
      count_nxt = '0;
    end else begin
      count_nxt = count_up - COUNT_W'(dispatched);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else begin
      count_r <= count_nxt;
    end
  end

  // Cells waiting for their retire. A dispatch wins over a retire of the same cell, because that
  // retire belongs to an earlier descriptor.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_r <= '0;
    end else begin
      for (int e = 0; e < NUM_ENGINES; e++) begin
        if (i_ret_valid[e]) begin
          wait_r[e][i_ret_cell[e]] <= 1'b0;
        end
        if (i_disp_valid[e] && i_disp_mark[e]) begin
          wait_r[e][i_disp_cell[e]] <= 1'b1;
        end
      end
    end
  end

  // Marked cells, counted by the marks that appear and disappear
  always_comb begin
    marks_nxt = marks_r;
    for (int e = 0; e < NUM_ENGINES; e++) begin
      mark_set[e] = i_disp_valid[e] && i_disp_mark[e] && !wait_r[e][i_disp_cell[e]];
      mark_clear[e] = i_ret_valid[e] && wait_r[e][i_ret_cell[e]] &&
          !(i_disp_valid[e] && i_disp_mark[e] && (i_disp_cell[e] == i_ret_cell[e]));
      marks_nxt = marks_nxt + MARK_W'(mark_set[e]) - MARK_W'(mark_clear[e]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      marks_r   <= '0;
      pending_r <= '0;
    end else begin
      marks_r   <= marks_nxt;
      pending_r <= PENDING_W'(count_nxt) + PENDING_W'(marks_nxt);
    end
  end

  assign o_pending = pending_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_r <= 1'b1;
    end else begin
      clear_r <= (count_r == '0) && (wait_r == '0);
    end
  end

  assign o_clear = clear_r;

`ifndef SYNTHESIS
  a_count_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r != COUNT_W'(MAX_COUNT));
  a_marks_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(marks_r) == $countones(wait_r));
`endif

endmodule
