// Free engine cells of the context manager, one free list per engine, filled once after reset. An
// allocation takes a cell of the engine with the most free cells. That engine and the total are
// kept in registers, worked out from the counts of the next cycle for both outcomes of an
// allocation, so the lookup stages see no compare of counts.
module mly_ctxm_cells
  import mly_pkg::*;
#(
    parameter  int unsigned CELLS   = CELLS_PER_ENGINE,
    localparam int unsigned CELL_W  = $clog2(CELLS),
    localparam int unsigned ENTRIES = NUM_ENGINES * CELLS,
    localparam int unsigned IDX_W   = $clog2(ENTRIES)
) (
    input logic i_clk,
    input logic i_rst_n,

    output logic o_init_done,

    // Allocation from the least loaded engine
    input  logic                i_alloc,
    output logic [ENGINE_W-1:0] o_best_engine,
    output logic [   IDX_W-1:0] o_alloc_idx,
    output logic [  CELL_W+2:0] o_total_free,

    // Cells coming back; the first source wins a shared cycle
    input logic             i_free_a,
    input logic [IDX_W-1:0] i_free_a_idx,
    input logic             i_free_b,
    input logic [IDX_W-1:0] i_free_b_idx
);

  logic [NUM_ENGINES-1:0][CELL_W:0] cells_free;
  logic [NUM_ENGINES-1:0][CELL_W-1:0] cell_head;
  logic [NUM_ENGINES-1:0] cell_pop;
  logic [NUM_ENGINES-1:0] cell_push;
  logic [NUM_ENGINES-1:0][CELL_W-1:0] cell_push_data;
  logic [CELL_W-1:0] init_r;
  logic init_busy_r;
  logic [ENGINE_W-1:0] best_r;
  logic [CELL_W+2:0] total_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_r <= '0;
      init_busy_r <= 1'b1;
    end else if (init_busy_r) begin
      init_r <= init_r + 1'b1;
      if (32'(init_r) == CELLS - 1) begin
        init_busy_r <= 1'b0;
      end
    end
  end

  assign o_init_done = !init_busy_r;

  // Least loaded engine of the next cycle, without and with this cycle's allocation. Ties go to the
  // lowest engine.
  function automatic logic [ENGINE_W-1:0] most_free(input logic [NUM_ENGINES-1:0][CELL_W:0] counts);
    logic [ENGINE_W-1:0] best;
    best = '0;
    for (int e = 1; e < NUM_ENGINES; e++) begin
      if (counts[e] > counts[best]) begin
        best = ENGINE_W'(e);
      end
    end
    return best;
  endfunction

  logic [NUM_ENGINES-1:0][CELL_W:0] kept_count;
  logic [NUM_ENGINES-1:0][CELL_W:0] taken_count;
  logic [CELL_W+2:0] kept_total;

  always_comb begin
    kept_total = '0;
    for (int e = 0; e < NUM_ENGINES; e++) begin
      kept_count[e] = cells_free[e] + (CELL_W + 1)'(cell_push[e]);
      taken_count[e] = kept_count[e] - (CELL_W + 1)'(32'(best_r) == e);
      kept_total = kept_total + (CELL_W + 3)'(kept_count[e]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      best_r  <= '0;
      total_r <= '0;
    end else begin
      best_r  <= i_alloc ? most_free(taken_count) : most_free(kept_count);
      total_r <= kept_total - (CELL_W + 3)'(i_alloc);
    end
  end

  assign o_best_engine = best_r;
  assign o_total_free  = total_r;
  assign o_alloc_idx   = {best_r, cell_head[best_r]};

  always_comb begin
    for (int e = 0; e < NUM_ENGINES; e++) begin
      cell_pop[e] = i_alloc && (32'(o_best_engine) == e);
      cell_push[e] = 1'b0;
      cell_push_data[e] = init_r;
      if (init_busy_r) begin
        cell_push[e] = 1'b1;
      end else if (i_free_a && (32'(i_free_a_idx[IDX_W-1:CELL_W]) == e)) begin
        cell_push[e] = 1'b1;
        cell_push_data[e] = i_free_a_idx[CELL_W-1:0];
      end else if (i_free_b && !i_free_a && (32'(i_free_b_idx[IDX_W-1:CELL_W]) == e)) begin
        cell_push[e] = 1'b1;
        cell_push_data[e] = i_free_b_idx[CELL_W-1:0];
      end
    end
  end

  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_cells
    mly_fifo #(
        .WIDTH(CELL_W),
        .DEPTH(CELLS)
    ) u_cells (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(cell_push[e]),
        .o_ready(),
        .i_data (cell_push_data[e]),
        .o_valid(),
        .i_ready(cell_pop[e]),
        .o_data (cell_head[e]),
        .o_count(cells_free[e])
    );
  end

`ifndef SYNTHESIS
  // A cell is never handed out without being free, and never returned twice
  logic [NUM_ENGINES-1:0][CELLS-1:0] used_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      used_r <= '0;
    end else begin
      for (int e = 0; e < NUM_ENGINES; e++) begin
        if (cell_push[e] && !init_busy_r) begin
          used_r[e][cell_push_data[e]] <= 1'b0;
        end
        if (cell_pop[e]) begin
          used_r[e][cell_head[e]] <= 1'b1;
        end
      end
    end
  end

  a_alloc_has_cell :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_alloc |-> !init_busy_r && cells_free[o_best_engine] != '0);
  // The registers follow the counts
  logic [CELL_W+2:0] count_total;
  always_comb begin
    count_total = '0;
    for (int e = 0; e < NUM_ENGINES; e++) begin
      count_total = count_total + (CELL_W + 3)'(cells_free[e]);
    end
  end
  a_total :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_total_free == count_total);
  a_best :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_best_engine == most_free(cells_free));
  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_sva
    a_cell_not_doubled :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cell_pop[e] |-> !used_r[e][cell_head[e]]);
    a_cell_not_freed_twice :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cell_push[e] && !init_busy_r |-> used_r[e][cell_push_data[e]]);
  end
`endif

endmodule
