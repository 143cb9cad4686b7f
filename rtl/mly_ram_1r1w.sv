// Simple dual-port RAM wrapper, one write and one read port, registered read
module mly_ram_1r1w #(
    parameter  int unsigned WIDTH  = 32,
    parameter  int unsigned DEPTH  = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_waddr,
    input  logic [ WIDTH-1:0] i_wdata,
    input  logic              i_re,
    input  logic [ADDR_W-1:0] i_raddr,
    output logic [ WIDTH-1:0] o_rdata
);

`ifdef MLY_ASAP7_MACROS
  // PDK register files: depth, width and area in 1/1000 um2
  localparam int unsigned SHAPES = 3;
  localparam int unsigned SHAPE_DEPTH[SHAPES] = '{32, 64, 128};
  localparam int unsigned SHAPE_WIDTH[SHAPES] = '{46, 64, 64};
  localparam longint unsigned SHAPE_AREA[SHAPES] = '{82413, 229324, 275188};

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
  logic [TILE_A-1:0] tile_waddr;
  logic [TILE_A-1:0] tile_raddr;
  logic [ROW_W-1:0] write_row;
  logic [ROW_W-1:0] read_row;
  logic [ROW_W-1:0] read_row_r;

  assign wdata_wide = (COLS * TILE_W)'(i_wdata);
  assign tile_waddr = TILE_A'(i_waddr);
  assign tile_raddr = TILE_A'(i_raddr);
  assign write_row  = (ROWS > 1) ? ROW_W'(i_waddr >> TILE_A) : '0;
  assign read_row   = (ROWS > 1) ? ROW_W'(i_raddr >> TILE_A) : '0;

  // Tiles
  for (genvar row = 0; row < ROWS; row++) begin : g_row
    logic write_en;
    logic read_en;

    assign write_en = i_we && (write_row == ROW_W'(row));
    assign read_en  = i_re && (read_row == ROW_W'(row));

    for (genvar col = 0; col < COLS; col++) begin : g_col
      if (SHAPE == 0) begin : g_32x46
        fakeregfile_32x46 u_macro (
            .wclk     (i_clk),
            .wen_in   (write_en),
            .waddr_in (tile_waddr),
            .wdata_in (wdata_wide[col*TILE_W+:TILE_W]),
            .wmask_in ('1),
            .rclk     (i_clk),
            .ren_in   (read_en),
            .raddr_in (tile_raddr),
            .rdata_out(tile_rdata[row][col*TILE_W+:TILE_W])
        );
      end else if (SHAPE == 1) begin : g_64x64
        fakeregfile_64x64 u_macro (
            .wclk     (i_clk),
            .wen_in   (write_en),
            .waddr_in (tile_waddr),
            .wdata_in (wdata_wide[col*TILE_W+:TILE_W]),
            .wmask_in ('1),
            .rclk     (i_clk),
            .ren_in   (read_en),
            .raddr_in (tile_raddr),
            .rdata_out(tile_rdata[row][col*TILE_W+:TILE_W])
        );
      end else begin : g_128x64
        fakeregfile_128x64 u_macro (
            .wclk     (i_clk),
            .wen_in   (write_en),
            .waddr_in (tile_waddr),
            .wdata_in (wdata_wide[col*TILE_W+:TILE_W]),
            .wmask_in ('1),
            .rclk     (i_clk),
            .ren_in   (read_en),
            .raddr_in (tile_raddr),
            .rdata_out(tile_rdata[row][col*TILE_W+:TILE_W])
        );
      end
    end
  end

  // Read mux, selected by the row of the last read
  always_ff @(posedge i_clk) begin
    if (i_re) begin
      read_row_r <= read_row;
    end
  end

  assign o_rdata = WIDTH'(tile_rdata[read_row_r]);
`else
  // A read of the address written in the same cycle returns the old data
  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge i_clk) begin
    if (i_we) begin
      mem[i_waddr] <= i_wdata;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_re) begin
      o_rdata <= mem[i_raddr];
    end
  end
`endif

`ifndef SYNTHESIS
  always_ff @(posedge i_clk) begin
    if (i_we) begin
      assert (32'(i_waddr) < DEPTH)
      else $error("mly_ram_1r1w: write address out of range");
    end
    if (i_re) begin
      assert (32'(i_raddr) < DEPTH)
      else $error("mly_ram_1r1w: read address out of range");
    end
  end
`endif

endmodule
