// Free-block pool of the segment buffer. Free block numbers sit in an on-chip cache, in a stack in
// segment memory below it, and, for blocks never handed out since reset, in a counter, so the pool
// needs no set-up. A 64-number buffer moves numbers between cache and stack one burst at a time:
// it spills when the cache is nearly full and refills when it runs low while the stack holds some.
module mly_sbuf_pool
  import mly_pkg::*;
#(
    parameter int unsigned NUM_BLOCKS = (1 << BLOCK_W) - 1,
    parameter int unsigned CACHE_DEPTH = 128,
    parameter logic [AXI_ADDR_W-1:0] STACK_BASE = 34'h3_0000_0000,
    parameter int unsigned RETRY_WAIT = 1024
) (
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    // Allocation, taken in the cycle it is offered
    output logic                                    o_avail,
    output logic [        BLOCK_W-1:0]              o_block,
    input  logic                                    i_take,
    // Frees, in priority order
    input  logic [                1:0]              i_free_valid,
    output logic [                1:0]              o_free_ready,
    input  logic [                1:0][BLOCK_W-1:0] i_free_block,
    // Spill write of one burst
    output logic                                    o_spill_valid,
    input  logic                                    i_spill_ready,
    output logic [     AXI_ADDR_W-1:0]              o_spill_addr,
    output logic [LINES_PER_BLOCK-1:0][ DATA_W-1:0] o_spill_data,
    input  logic                                    i_spill_done,
    input  logic                                    i_spill_err,
    // Refill read of one burst
    output logic                                    o_refill_valid,
    input  logic                                    i_refill_ready,
    output logic [     AXI_ADDR_W-1:0]              o_refill_addr,
    input  logic                                    i_refill_beat,
    input  logic [         LINE_W-1:0]              i_refill_line,
    input  logic [         DATA_W-1:0]              i_refill_data,
    input  logic                                    i_refill_last,
    input  logic                                    i_refill_err,
    // Status
    output logic [        BLOCK_W-1:0]              o_free_blocks
);

  localparam int unsigned NUM_PER_LINE = DATA_W / 32;
  localparam int unsigned BURST = LINES_PER_BLOCK * NUM_PER_LINE;
  localparam int unsigned SPILL_AT = CACHE_DEPTH - CACHE_DEPTH / 8;
  localparam int unsigned REFILL_AT = CACHE_DEPTH / 4;
  localparam int unsigned PTR_W = $clog2(CACHE_DEPTH);
  localparam int unsigned CNT_W = $clog2(CACHE_DEPTH + 1);
  localparam int unsigned BUF_W = $clog2(BURST + 1);
  localparam int unsigned NUM_W = $clog2(NUM_BLOCKS + 2);
  localparam int unsigned WAIT_W = $clog2(RETRY_WAIT + 1);

  typedef enum logic [2:0] {
    BUF_IDLE,
    BUF_SPILL_FILL,
    BUF_SPILL_REQ,
    BUF_SPILL_WAIT,
    BUF_REFILL_REQ,
    BUF_REFILL_WAIT,
    BUF_DRAIN
  } buf_state_e;

  // A pool smaller than one burst never uses the stack, so its cache need only hold every block
  if (NUM_BLOCKS >= BURST && BURST > CACHE_DEPTH / 2) begin : g_cache_small
    $error("mly_sbuf_pool: cache too small for a burst");
  end
  if (NUM_BLOCKS < BURST && CACHE_DEPTH < NUM_BLOCKS) begin : g_cache_few
    $error("mly_sbuf_pool: cache too small for a pool without stack");
  end
  if ((1 << PTR_W) != CACHE_DEPTH) begin : g_cache_pow2
    $error("mly_sbuf_pool: cache depth must be a power of two");
  end

  logic [BLOCK_W-1:0] cache_r[CACHE_DEPTH];
  logic [PTR_W-1:0] head_r;
  logic [PTR_W-1:0] tail_r;
  logic [CNT_W-1:0] count_r;
  logic [NUM_W-1:0] fresh_r;
  logic [NUM_W-1:0] mem_count_r;
  logic [BLOCK_W-1:0] free_count_r;
  logic [BLOCK_W-1:0] buf_r[BURST];
  logic [BUF_W-1:0] buf_index_r;
  logic [BUF_W-1:0] buf_held;
  logic [BUF_W-1:0] buf_room;
  buf_state_e state_r;
  logic refill_err_r;
  logic [WAIT_W-1:0] wait_r;

  logic fresh_left;
  logic from_cache;
  logic pop_move;
  logic pop;
  logic push_drain;
  logic push_free;
  logic push;
  logic [BLOCK_W-1:0] push_block;
  logic room;
  logic [$clog2(BURST)-1:0] buf_drain_index;

  assign buf_drain_index = $clog2(BURST)'(buf_index_r - 1'b1);

  // Allocation
  assign fresh_left = 32'(fresh_r) <= NUM_BLOCKS;
  assign from_cache = count_r != '0;
  assign o_avail = i_rst_n && (from_cache || fresh_left);
  assign o_block = from_cache ? cache_r[head_r] : BLOCK_W'(fresh_r);

  // Numbers held by the buffer count against the cache, so a refill or a failed spill always has
  // room to land and no free can take it first.
  always_comb begin
    case (state_r)
      BUF_SPILL_FILL: buf_held = buf_index_r;
      BUF_SPILL_REQ, BUF_SPILL_WAIT, BUF_REFILL_WAIT: buf_held = BUF_W'(BURST);
      BUF_DRAIN: buf_held = buf_index_r;
      default: buf_held = '0;
    endcase
  end

  assign buf_room = (state_r == BUF_REFILL_REQ) ? BUF_W'(BURST) : buf_held;
  assign room = (32'(count_r) + 32'(buf_room)) < CACHE_DEPTH;

  // Cache ports: the drain of the buffer goes first, then the frees
  assign pop_move = (state_r == BUF_SPILL_FILL) && !i_take && from_cache;
  assign pop = (i_take && from_cache) || pop_move;
  assign push_drain = state_r == BUF_DRAIN;
  assign o_free_ready[0] = i_rst_n && !push_drain && room;
  assign o_free_ready[1] = i_rst_n && !push_drain && room && !i_free_valid[0];
  assign push_free = |(i_free_valid & o_free_ready);
  assign push = push_drain || push_free;
  assign push_block = push_drain ? buf_r[buf_drain_index] :
      (i_free_valid[0] ? i_free_block[0] : i_free_block[1]);

  always_ff @(posedge i_clk) begin
    if (push) begin
      cache_r[tail_r] <= push_block;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r <= '0;
      tail_r <= '0;
      count_r <= '0;
      fresh_r <= NUM_W'(1);
      free_count_r <= BLOCK_W'(NUM_BLOCKS);
    end else begin
      if (pop) head_r <= head_r + 1'b1;
      if (push) tail_r <= tail_r + 1'b1;
      count_r <= count_r + CNT_W'(push) - CNT_W'(pop);
      if (i_take && !from_cache) fresh_r <= fresh_r + 1'b1;
      free_count_r <= free_count_r + BLOCK_W'(push_free) - BLOCK_W'(i_take);
    end
  end

  assign o_free_blocks = free_count_r;

  // Buffer between cache and stack
  logic spill_start;
  logic refill_start;

  assign spill_start = (32'(count_r) >= SPILL_AT) && (32'(mem_count_r) + BURST <= NUM_BLOCKS);
  assign refill_start = (32'(count_r) < REFILL_AT) && (32'(mem_count_r) >= BURST) && (wait_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= BUF_IDLE;
      buf_index_r <= '0;
      mem_count_r <= '0;
      refill_err_r <= 1'b0;
      wait_r <= '0;
    end else begin
      if (wait_r != '0) wait_r <= wait_r - 1'b1;
      case (state_r)
        BUF_IDLE: begin
          buf_index_r <= '0;
          if (spill_start) begin
            state_r <= BUF_SPILL_FILL;
          end else if (refill_start) begin
            state_r <= BUF_REFILL_REQ;
          end
        end
        BUF_SPILL_FILL: begin
          if (pop_move) begin
            buf_index_r <= buf_index_r + 1'b1;
            if (32'(buf_index_r) == BURST - 1) state_r <= BUF_SPILL_REQ;
          end else if (32'(count_r) < REFILL_AT) begin
            // Allocations emptied the cache meanwhile: give the numbers back
            state_r <= (buf_index_r == '0) ? BUF_IDLE : BUF_DRAIN;
          end
        end
        BUF_SPILL_REQ: begin
          if (i_spill_ready) state_r <= BUF_SPILL_WAIT;
        end
        BUF_SPILL_WAIT: begin
          if (i_spill_done) begin
            buf_index_r <= i_spill_err ? BUF_W'(BURST) : '0;
            if (i_spill_err) begin
              state_r <= BUF_DRAIN;
            end else begin
              mem_count_r <= mem_count_r + NUM_W'(BURST);
              state_r <= BUF_IDLE;
            end
          end
        end
        BUF_REFILL_REQ: begin
          refill_err_r <= 1'b0;
          if (i_refill_ready) begin
            mem_count_r <= mem_count_r - NUM_W'(BURST);
            state_r <= BUF_REFILL_WAIT;
          end
        end
        BUF_REFILL_WAIT: begin
          if (i_refill_beat) begin
            if (i_refill_err) refill_err_r <= 1'b1;
            if (i_refill_last) begin
              buf_index_r <= BUF_W'(BURST);
              // A failed refill leaves the numbers in memory and tries again later
              if (i_refill_err || refill_err_r) begin
                mem_count_r <= mem_count_r + NUM_W'(BURST);
                wait_r <= WAIT_W'(RETRY_WAIT);
                state_r <= BUF_IDLE;
              end else begin
                state_r <= BUF_DRAIN;
              end
            end
          end
        end
        BUF_DRAIN: begin
          buf_index_r <= buf_index_r - 1'b1;
          if (buf_index_r == BUF_W'(1)) state_r <= BUF_IDLE;
        end
        default: state_r <= BUF_IDLE;
      endcase
    end
  end

  // Buffer contents
  always_ff @(posedge i_clk) begin
    if (pop_move) begin
      buf_r[buf_index_r[$clog2(BURST)-1:0]] <= cache_r[head_r];
    end
    if (state_r == BUF_REFILL_WAIT && i_refill_beat) begin
      for (int n = 0; n < NUM_PER_LINE; n++) begin
        buf_r[32'(i_refill_line)*NUM_PER_LINE+n] <= i_refill_data[32*n+:BLOCK_W];
      end
    end
  end

  // Stack requests
  assign o_spill_valid  = state_r == BUF_SPILL_REQ;
  assign o_spill_addr   = STACK_BASE + AXI_ADDR_W'(mem_count_r) * 4;
  assign o_refill_valid = state_r == BUF_REFILL_REQ;
  assign o_refill_addr  = STACK_BASE + (AXI_ADDR_W'(mem_count_r) - AXI_ADDR_W'(BURST)) * 4;

  always_comb begin
    o_spill_data = '0;
    for (int line = 0; line < LINES_PER_BLOCK; line++) begin
      for (int n = 0; n < NUM_PER_LINE; n++) begin
        o_spill_data[line][32*n+:32] = 32'(buf_r[line*NUM_PER_LINE+n]);
      end
    end
  end

`ifndef SYNTHESIS
  /* verilator lint_off CMPCONST */
  // Every block is counted in exactly one place
  logic [NUM_W-1:0] fresh_count;
  assign fresh_count = fresh_left ? NUM_W'(NUM_BLOCKS + 1) - fresh_r : '0;

  a_count_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(free_count_r) == 32'(count_r) + 32'(buf_held) + 32'(mem_count_r) + 32'(fresh_count));

  // Allocated blocks, for double allocation and double free. Checked by immediate assertions ahead
  // of blocking writes, because Verilator would otherwise copy all million entries at every edge, for
  // the sampled values of concurrent assertions and for nonblocking writes in a reset loop. Both read
  // the values from before the edge.
  localparam int unsigned SHADOW_W = $clog2(NUM_BLOCKS + 1);
  bit allocated[NUM_BLOCKS+1];

  /* verilator lint_off BLKSEQ */
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int n = 0; n <= NUM_BLOCKS; n++) allocated[n] = 1'b0;
    end else begin
      a_take_free_block :
      assert (!i_take ||
          (o_block != '0 && 32'(o_block) <= NUM_BLOCKS && !allocated[SHADOW_W'(o_block)]));
      a_free_allocated :
      assert (!push_free ||
          (push_block != '0 && 32'(push_block) <= NUM_BLOCKS && allocated[SHADOW_W'(push_block)]));
      a_drain_in_range :
      assert (!push_drain ||
          (push_block != '0 && 32'(push_block) <= NUM_BLOCKS && !allocated[SHADOW_W'(push_block)]));
      if (push_free) allocated[SHADOW_W'(push_block)] = 1'b0;
      if (i_take) allocated[SHADOW_W'(o_block)] = 1'b1;
    end
  end
  /* verilator lint_on BLKSEQ */

  a_take_avail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> o_avail);
  a_cache_bounds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(count_r) + 32'(buf_room) <= CACHE_DEPTH);
  a_spill_answered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_spill_done |-> state_r == BUF_SPILL_WAIT);

  // Free and allocated blocks add up to the pool, as in the proof at sixteen blocks
  logic [NUM_W-1:0] allocated_count;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      allocated_count <= '0;
    end else begin
      allocated_count <= allocated_count + NUM_W'(i_take) - NUM_W'(push_free);
    end
  end

  a_none_lost :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(free_count_r) + 32'(allocated_count) == NUM_BLOCKS);
  /* verilator lint_on CMPCONST */
`endif

endmodule
