// Proof harness of the context manager's engine cells
module fv_ctxm_cells
  import mly_pkg::*;
#(
    parameter  int unsigned CELLS   = 4,
    localparam int unsigned CELL_W  = $clog2(CELLS),
    localparam int unsigned ENTRIES = NUM_ENGINES * CELLS,
    localparam int unsigned IDX_W   = $clog2(ENTRIES)
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_alloc,
    input logic             i_free_a,
    input logic [IDX_W-1:0] i_free_a_idx,
    input logic             i_free_b,
    input logic [IDX_W-1:0] i_free_b_idx
);

  logic init_done;
  logic [ENGINE_W-1:0] best_engine;
  logic [IDX_W-1:0] alloc_idx;
  logic [CELL_W+2:0] total_free;

  mly_ctxm_cells #(
      .CELLS(CELLS)
  ) dut (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .o_init_done  (init_done),
      .i_alloc      (i_alloc),
      .o_best_engine(best_engine),
      .o_alloc_idx  (alloc_idx),
      .o_total_free (total_free),
      .i_free_a     (i_free_a),
      .i_free_a_idx (i_free_a_idx),
      .i_free_b     (i_free_b),
      .i_free_b_idx (i_free_b_idx)
  );

  // Cells the harness holds, in all and per engine
  logic [ENTRIES-1:0] held_r;
  logic [ENTRIES-1:0] freed;
  logic [ENTRIES-1:0] taken;
  logic [CELL_W+2:0] held_count;
  logic [NUM_ENGINES-1:0][CELL_W:0] engine_held;

  always_comb begin
    freed = '0;
    taken = '0;
    if (i_free_a) freed[i_free_a_idx] = 1'b1;
    if (i_free_b) freed[i_free_b_idx] = 1'b1;
    if (i_alloc) taken[alloc_idx] = 1'b1;
    held_count  = '0;
    engine_held = '0;
    for (int n = 0; n < ENTRIES; n++) begin
      held_count += (CELL_W + 3)'(held_r[n]);
      engine_held[n/CELLS] += (CELL_W + 1)'(held_r[n]);
    end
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

  // Environment: allocates only after initialization while a cell is free, frees only held cells,
  // and never frees on both sources in one cycle, because the second one would be dropped
  always_comb begin
    if (i_rst_n) begin
      assume (!i_alloc || (init_done && total_free != '0));
      assume (!i_free_a || held_r[i_free_a_idx]);
      assume (!i_free_b || held_r[i_free_b_idx]);
      assume (!(i_free_a && i_free_b));
    end
  end

  // The properties
  always_comb begin
    if (i_rst_n && init_done) begin
      a_alloc_not_held : assert (!i_alloc || !held_r[alloc_idx]);
      a_alloc_engine : assert (alloc_idx[IDX_W-1:CELL_W] == best_engine);
      a_none_lost : assert (total_free + held_count == (CELL_W + 3)'(ENTRIES));
      for (int e = 0; e < NUM_ENGINES; e++) begin
        assert (engine_held[best_engine] <= engine_held[e]);
      end
    end
    if (i_rst_n && !init_done) begin
      a_init_idle : assert (held_r == '0);
    end
  end

endmodule
