// Proof harness of mly_pstore, checked to a bounded depth
module fv_pstore
  import mly_pkg::*;
#(
    localparam int unsigned NUM_FREE = 2
) (
    input logic                    i_clk,
    input logic                    i_rst_n,
    input logic     [         1:0] i_wr_valid,
    input logic     [         1:0] i_wr_eop,
    input logic     [NUM_FREE-1:0] i_free_valid,
    input ps_free_t [NUM_FREE-1:0] i_free
);

  localparam int unsigned NUM_RD = 2;
  localparam int unsigned IDX_W = PS_CELL_W - 1;

  logic [1:0] wr_ready;
  ps_wr_t [1:0] wr;
  logic [1:0][PS_CELL_W-1:0] wr_cell;
  logic [NUM_FREE-1:0] free_ready;
  logic [1:0][PS_CELL_W-1:0] free_cells;

  mly_pstore #(
      .NUM_FREE(NUM_FREE),
      .NUM_RD  (NUM_RD)
  ) dut (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_wr_valid  (i_wr_valid),
      .o_wr_ready  (wr_ready),
      .i_wr        (wr),
      .o_wr_cell   (wr_cell),
      .i_rd_valid  ('0),
      .o_rd_ready  (),
      .i_rd        ('0),
      .o_rsp_valid (),
      .o_rsp       (),
      .i_free_valid(i_free_valid),
      .o_free_ready(free_ready),
      .i_free      (i_free),
      .o_free_cells(free_cells)
  );

  // The proof starts in reset
  logic first_r = 1'b1;

  always_ff @(posedge i_clk) first_r <= 1'b0;

  always_comb begin
    if (first_r) assume (!i_rst_n);
  end

  // Frames as the writers send them
  logic [1:0] in_frame_r;
  logic [1:0][IDX_W-1:0] frame_head_r;
  logic [1:0] write;

  always_comb begin
    for (int bank = 0; bank < 2; bank++) begin
      wr[bank] = '0;
      wr[bank].sop = !in_frame_r[bank];
      wr[bank].eop = i_wr_eop[bank];
      write[bank] = i_wr_valid[bank] && wr_ready[bank];
    end
  end

  // Heads of complete frames not yet freed, and cells the harness counts as allocated
  logic [2*PS_BANK_CELLS-1:0] head_r;
  logic [2*PS_BANK_CELLS-1:0] allocated_r;
  logic [1:0][PS_CELL_W:0] allocated_count_r;
  logic [1:0] walk_push;
  logic [1:0][IDX_W-1:0] walk_cell;

  assign walk_push[0] = dut.g_bank[0].walk_push;
  assign walk_push[1] = dut.g_bank[1].walk_push;
  assign walk_cell[0] = dut.g_bank[0].walk_cell;
  assign walk_cell[1] = dut.g_bank[1].walk_cell;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_frame_r <= '0;
      head_r <= '0;
      allocated_r <= '0;
      allocated_count_r <= '0;
    end else begin
      for (int bank = 0; bank < 2; bank++) begin
        if (write[bank]) begin
          in_frame_r[bank] <= !i_wr_eop[bank];
          if (!in_frame_r[bank]) frame_head_r[bank] <= wr_cell[bank][IDX_W-1:0];
          if (i_wr_eop[bank]) begin
            head_r[{
              1'(bank), in_frame_r[bank]?frame_head_r[bank] : wr_cell[bank][IDX_W-1:0]
            }] <= 1'b1;
          end
          allocated_r[wr_cell[bank]] <= 1'b1;
        end
        if (walk_push[bank]) allocated_r[{1'(bank), walk_cell[bank]}] <= 1'b0;
        allocated_count_r[bank] <= allocated_count_r[bank] + (PS_CELL_W + 1)'(write[bank]) -
            (PS_CELL_W + 1)'(walk_push[bank]);
      end
      for (int s = 0; s < NUM_FREE; s++) begin
        if (i_free_valid[s] && free_ready[s]) head_r[i_free[s]] <= 1'b0;
      end
    end
  end

  // Frees name heads of complete frames, once
  always_comb begin
    if (i_rst_n) begin
      for (int s = 0; s < NUM_FREE; s++) begin
        if (i_free_valid[s]) assume (head_r[i_free[s]]);
      end
      if (i_free_valid == 2'b11) assume (i_free[0] != i_free[1]);
    end
  end

  // The properties
  always_comb begin
    if (i_rst_n) begin
      for (int bank = 0; bank < 2; bank++) begin
        assert (!write[bank] || !allocated_r[wr_cell[bank]]);
        assert (!write[bank] || wr_cell[bank][IDX_W] == 1'(bank));
        assert (!walk_push[bank] || allocated_r[{1'(bank), walk_cell[bank]}]);
        assert ((PS_CELL_W + 1)'(free_cells[bank]) + allocated_count_r[bank] == PS_BANK_CELLS);
      end
    end
  end

endmodule
