// Lines of segment memory whose last write from mly_reasm failed. A read of such a line is answered
// with an error until its block goes back to the pool, because mly_reasm may already have released
// the bytes of a copy to mly_out before the copy's answer came back. When the table is full, every
// block counts as bad until all blocks are free again.
module mly_sbuf_bad
  import mly_pkg::*;
#(
    parameter int unsigned ENTRIES = 16,
    parameter int unsigned NUM_BLOCKS = (1 << BLOCK_W) - 1
) (
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    // Failed writes, in answer order
    input  logic                                    i_fail_valid,
    input  logic [BLOCK_W-1:0]                      i_fail_block,
    input  logic [ LINE_W-1:0]                      i_fail_first,
    input  logic [ LINE_W-1:0]                      i_fail_last,
    // Blocks returned to the pool
    input  logic [        1:0]                      i_rel_valid,
    input  logic [        1:0][        BLOCK_W-1:0] i_rel_block,
    input  logic [BLOCK_W-1:0]                      i_free_blocks,
    // Table seen by the read side
    output logic [ENTRIES-1:0]                      o_valid,
    output logic [ENTRIES-1:0][        BLOCK_W-1:0] o_block,
    output logic [ENTRIES-1:0][LINES_PER_BLOCK-1:0] o_lines,
    output logic                                    o_all
);

  logic [ENTRIES-1:0] valid_r;
  logic [ENTRIES-1:0][BLOCK_W-1:0] block_r;
  logic [ENTRIES-1:0][LINES_PER_BLOCK-1:0] lines_r;
  logic all_r;
  logic [LINES_PER_BLOCK-1:0] fail_lines;
  logic [ENTRIES-1:0] same;
  logic [ENTRIES-1:0] released;
  logic [ENTRIES-1:0] empty;
  logic [ENTRIES-1:0] take;

  always_comb begin
    for (int line = 0; line < LINES_PER_BLOCK; line++) begin
      fail_lines[line] = LINE_W'(line) >= i_fail_first && LINE_W'(line) <= i_fail_last;
    end
  end

  // Entry of the failed block, or the lowest free one
  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      same[e] = valid_r[e] && block_r[e] == i_fail_block;
      released[e] = valid_r[e] &&
          ((i_rel_valid[0] && i_rel_block[0] == block_r[e]) ||
           (i_rel_valid[1] && i_rel_block[1] == block_r[e]));
    end
  end

  assign empty = ~valid_r;
  assign take  = (same != '0) ? same : (empty & (~empty + 1'b1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      all_r   <= 1'b0;
    end else begin
      for (int e = 0; e < ENTRIES; e++) begin
        if (released[e]) begin
          valid_r[e] <= 1'b0;
        end else if (i_fail_valid && take[e]) begin
          valid_r[e] <= 1'b1;
        end
      end
      if (i_fail_valid && take == '0) begin
        all_r <= 1'b1;
      end else if (32'(i_free_blocks) == NUM_BLOCKS) begin
        all_r <= 1'b0;
      end
    end
  end

  // A block is released only after its writes are answered, so a release and a failure of one
  // block never meet in a cycle
  always_ff @(posedge i_clk) begin
    for (int e = 0; e < ENTRIES; e++) begin
      if (i_fail_valid && take[e]) begin
        block_r[e] <= i_fail_block;
        lines_r[e] <= same[e] ? (lines_r[e] | fail_lines) : fail_lines;
      end
    end
  end

  assign o_valid = valid_r;
  assign o_block = block_r;
  assign o_lines = lines_r;
  assign o_all   = all_r;

`ifndef SYNTHESIS
  a_one_entry_per_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(same));
  a_no_release_of_failing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fail_valid |-> (same & released) == '0);
  a_fail_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_fail_valid |-> i_fail_first <= i_fail_last);
`endif

endmodule
