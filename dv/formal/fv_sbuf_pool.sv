// Proof harness of the free-block pool at sixteen blocks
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
  localparam int unsigned DEPTH = 16;

  logic avail;
  logic [BLOCK_W-1:0] block;
  logic [1:0] free_ready;
  logic [BLOCK_W-1:0] free_blocks;
  logic spill_valid;
  logic refill_valid;

  mly_sbuf_pool #(
      .NUM_BLOCKS (BLOCKS),
      .CACHE_DEPTH(DEPTH)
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
  logic [5:0] held_count;

  always_comb begin
    freed = '0;
    taken = '0;
    for (int s = 0; s < 2; s++) begin
      if (i_free_valid[s] && free_ready[s]) freed[i_free_block[s]] = 1'b1;
    end
    if (i_take) taken[block] = 1'b1;
    held_count = '0;
    for (int n = 1; n <= BLOCKS; n++) held_count += 6'(held_r[n]);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= '0;
    end else begin
      held_r <= (held_r & ~freed) | taken;
    end
  end

  // The proof starts in reset
  logic first_r = 1'b1;

  always_ff @(posedge i_clk) first_r <= 1'b0;

  always_comb begin
    if (first_r) assume (!i_rst_n);
  end

  // Environment: takes only what is offered, frees only held blocks, one block per free input.
  // A pool smaller than one burst never spills or refills, so the stack ports stay idle.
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

  // Pool contents: the live part of the cache ring and the blocks the fresh counter has left
  logic [DEPTH-1:0] live;
  logic [DEPTH-1:0][3:0] offset;
  logic [BLOCKS:1] fresh;
  logic [5:0] fresh_count;

  always_comb begin
    for (int slot = 0; slot < DEPTH; slot++) begin
      offset[slot] = 4'(slot) - dut.head_r;
      live[slot]   = 5'(offset[slot]) < dut.count_r;
    end
    fresh_count = '0;
    for (int n = 1; n <= BLOCKS; n++) begin
      fresh[n] = 32'(dut.fresh_r) <= n;
      fresh_count += 6'(fresh[n]);
    end
  end

  // The properties
  always_comb begin
    if (i_rst_n) begin
      a_take_in_range : assert (!i_take || (block >= 1 && block <= BLOCKS));
      a_take_not_held : assert (!i_take || !held_r[block]);
      a_none_lost : assert (6'(free_blocks) + held_count == BLOCKS);
      a_free_available : assert (held_count == BLOCKS || avail);
      a_no_stack_traffic : assert (!spill_valid && !refill_valid);
    end
  end

  // Strengthening for the induction: every block sits in the cache, the fresh range or the
  // harness's hands, and in one of them only
  always_comb begin
    if (i_rst_n) begin
      a_idle : assert (dut.state_r == 3'd0 && dut.mem_count_r == '0 && dut.buf_index_r == '0);
      a_ring : assert (dut.count_r <= DEPTH && 4'(dut.tail_r - dut.head_r) == 4'(dut.count_r));
      a_fresh_range : assert (dut.fresh_r >= 1 && dut.fresh_r <= BLOCKS + 1);
      a_free_count : assert (6'(free_blocks) == 6'(dut.count_r) + fresh_count);
      for (int n = 1; n <= BLOCKS; n++) begin
        assert (!(fresh[n] && held_r[n]));
      end
      for (int slot = 0; slot < DEPTH; slot++) begin
        if (live[slot]) begin
          assert (dut.cache_r[slot] >= 1 && dut.cache_r[slot] <= BLOCKS);
          assert (32'(dut.cache_r[slot]) < 32'(dut.fresh_r));
          assert (!held_r[dut.cache_r[slot]]);
          for (int other = slot + 1; other < DEPTH; other++) begin
            if (live[other]) begin
              assert (dut.cache_r[slot] != dut.cache_r[other]);
            end
          end
        end
      end
    end
  end

endmodule
