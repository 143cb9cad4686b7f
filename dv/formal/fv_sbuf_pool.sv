// Free-block pool at sixteen blocks: no block handed out twice, none lost, a free block always
// available. Frees name blocks the harness saw allocated; spill and refill cannot start at this size.
module fv_sbuf_pool
  import mly_pkg::*;
(
    input logic                    i_clk,
    input logic                    i_rst_n,
    input logic                    i_take,
    input logic [1:0]              i_free_valid,
    input logic [1:0][BLOCK_W-1:0] i_free_block,
    input logic                    i_spill_ready,
    input logic                    i_refill_ready
);

  localparam int unsigned BLOCKS = 16;

  logic avail;
  logic [BLOCK_W-1:0] block;
  logic [1:0] free_ready;
  logic [BLOCK_W-1:0] free_blocks;
  logic spill_valid;
  logic refill_valid;

  mly_sbuf_pool #(
      .NUM_BLOCKS (BLOCKS),
      .CACHE_DEPTH(16)
  ) dut (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .o_avail       (avail),
      .o_block       (block),
      .i_take        (i_take),
      .i_free_valid  (i_free_valid),
      .o_free_ready  (free_ready),
      .i_free_block  (i_free_block),
      .o_spill_valid (spill_valid),
      .i_spill_ready (i_spill_ready),
      .o_spill_addr  (),
      .o_spill_data  (),
      .i_spill_done  (1'b0),
      .i_spill_err   (1'b0),
      .o_refill_valid(refill_valid),
      .i_refill_ready(i_refill_ready),
      .o_refill_addr (),
      .i_refill_beat (1'b0),
      .i_refill_line ('0),
      .i_refill_data ('0),
      .i_refill_last (1'b0),
      .i_refill_err  (1'b0),
      .o_free_blocks (free_blocks)
  );

  // Blocks the harness holds
  logic [BLOCKS:1] held_r;
  logic [BLOCKS:1] freed;
  logic [BLOCKS:1] taken;
  logic past_r;
  int unsigned held_count;

  always_comb begin
    freed = '0;
    taken = '0;
    for (int s = 0; s < 2; s++) begin
      if (i_free_valid[s] && free_ready[s]) freed[i_free_block[s]] = 1'b1;
    end
    if (i_take) taken[block] = 1'b1;
    held_count = 0;
    for (int n = 1; n <= BLOCKS; n++) held_count += int'(held_r[n]);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= '0;
      past_r <= 1'b0;
    end else begin
      held_r <= (held_r & ~freed) | taken;
      past_r <= 1'b1;
    end
  end

  // The proof starts in reset
  logic first_r = 1'b1;

  always_ff @(posedge i_clk) first_r <= 1'b0;

  always_comb begin
    if (first_r) assume (!i_rst_n);
  end

  // Environment: takes only what is offered, frees only held blocks, one block per free input
  always_comb begin
    if (i_rst_n) begin
      assume (!i_take || avail);
      for (int s = 0; s < 2; s++) begin
        if (i_free_valid[s]) begin
          assume (i_free_block[s] >= 1 && i_free_block[s] <= BLOCKS);
          assume (held_r[i_free_block[s]]);
        end
      end
      if (i_free_valid == 2'b11) assume (i_free_block[0] != i_free_block[1]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rst_n && past_r) begin
      a_in_range : assert (!i_take || (block >= 1 && block <= BLOCKS));
      a_not_twice : assert (!i_take || !held_r[block]);
      a_none_lost : assert (32'(free_blocks) + held_count == BLOCKS);
      a_free_available : assert (held_count == BLOCKS || avail);
      a_no_stack_traffic : assert (!spill_valid && !refill_valid);
    end
  end

endmodule
