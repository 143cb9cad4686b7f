// What the out-of-order path holds of the block's in-flight entries and packet-store cells. A flow
// counts while one of its items waits for a record load, a compare or an allocation, and a frame
// counts while its item waits or is parked. The engines drop data segments for this path while
// either count has reached its share.
module mly_reasm_share
  import mly_pkg::*;
  import mly_reasm_pkg::*;
(
    input  logic        i_clk,
    input  logic        i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the share fields are read
    input  cfg_t        i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    // Last stage: an item that starts or ends a wait
    input  logic        i_wait_start,
    input  logic        i_wait_end,
    input  logic [ 5:0] i_wait_cells,
    // Park memory: an item parked, and one taken out
    input  logic        i_park_push,
    input  logic [ 5:0] i_park_push_cells,
    input  logic        i_park_pop,
    input  logic [ 5:0] i_park_pop_cells,
    output logic        o_share_full,
    output logic [ 8:0] o_held_entries,
    output logic [10:0] o_held_cells
);

  // Cells are counted wider than the register field. The packet store bounds them in the block,
  // but a testbench may name more frame cells than the store has.
  localparam int unsigned CELLS_W = 14;

  logic [        8:0] entries_r;
  logic [CELLS_W-1:0] cells_r;
  logic [        8:0] entries_next;
  logic [CELLS_W-1:0] cells_next;

  always_comb begin
    entries_next = entries_r + 9'(i_wait_start) - 9'(i_wait_end);
    cells_next   = cells_r;
    if (i_wait_start) begin
      cells_next = cells_next + CELLS_W'(i_wait_cells);
    end
    if (i_wait_end) begin
      cells_next = cells_next - CELLS_W'(i_wait_cells);
    end
    if (i_park_push) begin
      cells_next = cells_next + CELLS_W'(i_park_push_cells);
    end
    if (i_park_pop) begin
      cells_next = cells_next - CELLS_W'(i_park_pop_cells);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      entries_r <= '0;
      cells_r <= '0;
      o_share_full <= 1'b0;
    end else begin
      entries_r <= entries_next;
      cells_r <= cells_next;
      o_share_full <= entries_next >= i_cfg.ooo_share_entries ||
          cells_next >= CELLS_W'(i_cfg.ooo_share_cells);
    end
  end

  assign o_held_entries = entries_r;
  assign o_held_cells   = (cells_r > CELLS_W'(11'h7ff)) ? 11'h7ff : 11'(cells_r);

`ifndef SYNTHESIS
  a_wait_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_wait_start && i_wait_end))
  else $error("mly_reasm_share: item starts and ends a wait in one pass");
  a_entries_floor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wait_end |-> entries_r != '0)
  else $error("mly_reasm_share: wait ended with no flow counted");
  a_cells_floor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(cells_r) + 32'(i_wait_start ? i_wait_cells : '0) + 32'(i_park_push ? i_park_push_cells : '0)
        >= 32'(i_wait_end ? i_wait_cells : '0) + 32'(i_park_pop ? i_park_pop_cells : '0))
  else $error("mly_reasm_share: more cells given back than were held");
  a_cells_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(cells_r) < 2 ** (CELLS_W - 1))
  else $error("mly_reasm_share: cell count out of range");
`endif

endmodule
