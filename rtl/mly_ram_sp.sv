// Single-port RAM wrapper, registered read, read data held until the next read
module mly_ram_sp #(
    parameter  int unsigned WIDTH  = 32,
    parameter  int unsigned DEPTH  = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

`ifdef MLY_ASAP7_MACROS
  // PDK one-port RAMs: depth, width and area in 1/1000 um2
  localparam int unsigned SHAPES = 5;
  localparam int unsigned SHAPE_DEPTH[SHAPES] = '{2048, 256, 256, 128, 64};
  localparam int unsigned SHAPE_WIDTH[SHAPES] = '{39, 256, 32, 64, 256};
  localparam longint unsigned SHAPE_AREA[SHAPES] = '{3353857, 2751883, 343985, 343985, 1517411};

  // Fewest tiles first, then least area
  function automatic int unsigned pick_shape();
    int unsigned best = 0;
    longint unsigned best_tiles = '1;
    longint unsigned best_area = '1;
    for (int unsigned s = 0; s < SHAPES; s++) begin
      int unsigned rows = (DEPTH + SHAPE_DEPTH[s] - 1) / SHAPE_DEPTH[s];
      int unsigned cols = (WIDTH + SHAPE_WIDTH[s] - 1) / SHAPE_WIDTH[s];
      longint unsigned tiles = longint'(rows) * longint'(cols);
      if (tiles < best_tiles || (tiles == best_tiles && tiles * SHAPE_AREA[s] < best_area)) begin
        best = s;
        best_tiles = tiles;
        best_area = tiles * SHAPE_AREA[s];
      end
    end
    return best;
  endfunction

  localparam int unsigned SHAPE = pick_shape();
  localparam int unsigned TILE_D = SHAPE_DEPTH[SHAPE];
  localparam int unsigned TILE_W = SHAPE_WIDTH[SHAPE];
  localparam int unsigned TILE_A = $clog2(TILE_D);
  localparam int unsigned ROWS = (DEPTH + TILE_D - 1) / TILE_D;
  localparam int unsigned COLS = (WIDTH + TILE_W - 1) / TILE_W;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  logic [ROWS-1:0][COLS*TILE_W-1:0] tile_rdata;
  logic [COLS*TILE_W-1:0] wdata_wide;
  logic [TILE_A-1:0] tile_addr;
  logic [ROW_W-1:0] row;
  logic [ROW_W-1:0] read_row_r;
  logic read_r;
  logic [WIDTH-1:0] rdata_mux;
  logic [WIDTH-1:0] rdata_hold_r;

  assign wdata_wide = (COLS * TILE_W)'(i_wdata);
  assign tile_addr  = TILE_A'(i_addr);
  assign row        = (ROWS > 1) ? ROW_W'(i_addr >> TILE_A) : '0;

  // Tiles
  for (genvar r = 0; r < ROWS; r++) begin : g_row
    logic select;

    assign select = i_en && (row == ROW_W'(r));

    for (genvar col = 0; col < COLS; col++) begin : g_col
      if (SHAPE == 0) begin : g_2048x39
        fakeram7_2048x39 u_macro (
            .clk    (i_clk),
            .ce_in  (select),
            .we_in  (i_we),
            .addr_in(tile_addr),
            .wd_in  (wdata_wide[col*TILE_W+:TILE_W]),
            .rd_out (tile_rdata[r][col*TILE_W+:TILE_W])
        );
      end else if (SHAPE == 1) begin : g_256x256
        fakeram7_256x256 u_macro (
            .clk    (i_clk),
            .ce_in  (select),
            .we_in  (i_we),
            .addr_in(tile_addr),
            .wd_in  (wdata_wide[col*TILE_W+:TILE_W]),
            .rd_out (tile_rdata[r][col*TILE_W+:TILE_W])
        );
      end else if (SHAPE == 2) begin : g_256x32
        fakeram7_256x32 u_macro (
            .clk    (i_clk),
            .ce_in  (select),
            .we_in  (i_we),
            .addr_in(tile_addr),
            .wd_in  (wdata_wide[col*TILE_W+:TILE_W]),
            .rd_out (tile_rdata[r][col*TILE_W+:TILE_W])
        );
      end else if (SHAPE == 3) begin : g_128x64
        fakeram7_128x64 u_macro (
            .clk    (i_clk),
            .ce_in  (select),
            .we_in  (i_we),
            .addr_in(tile_addr),
            .wd_in  (wdata_wide[col*TILE_W+:TILE_W]),
            .rd_out (tile_rdata[r][col*TILE_W+:TILE_W])
        );
      end else begin : g_64x256
        fakeram7_64x256 u_macro (
            .clk    (i_clk),
            .ce_in  (select),
            .we_in  (i_we),
            .addr_in(tile_addr),
            .wd_in  (wdata_wide[col*TILE_W+:TILE_W]),
            .rd_out (tile_rdata[r][col*TILE_W+:TILE_W])
        );
      end
    end
  end

  // Read mux. A macro may drive its output on a write, so the last read is held in flops.
  always_ff @(posedge i_clk) begin
    read_r <= i_en && !i_we;
    if (i_en && !i_we) begin
      read_row_r <= row;
    end
    if (read_r) begin
      rdata_hold_r <= rdata_mux;
    end
  end

  assign rdata_mux = WIDTH'(tile_rdata[read_row_r]);
  assign o_rdata   = read_r ? rdata_mux : rdata_hold_r;
`else
  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      if (i_we) begin
        mem[i_addr] <= i_wdata;
      end else begin
        o_rdata <= mem[i_addr];
      end
    end
  end
`endif

`ifndef SYNTHESIS
  // The wrapper sees no reset, so only an access with a known enable and address is judged
  always_ff @(posedge i_clk) begin
    if (i_en === 1'b1 && !$isunknown(i_addr)) begin
      assert (32'(i_addr) < DEPTH)
      else $error("mly_ram_sp: address out of range");
    end
  end
`endif

endmodule
