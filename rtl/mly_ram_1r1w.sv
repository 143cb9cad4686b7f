// Simple dual-port RAM wrapper, one write and one read port, registered read. With READ_LATENCY 3
// the macro inputs come from registers, each driving at most TILE_FANOUT tiles, and the read data
// is gathered from the tiles into a register. A write is seen by a read issued in a later cycle,
// and read data is held until the next read returns, whatever the latency.
module mly_ram_1r1w #(
    parameter  int unsigned WIDTH        = 32,
    parameter  int unsigned DEPTH        = 64,
    parameter  int unsigned READ_LATENCY = 1,
    // Only the macro tiles use the shape choice and the fanout
    /* verilator lint_off UNUSEDPARAM */
    parameter  bit          LEAST_AREA   = 1'b0,
    parameter  int unsigned TILE_FANOUT  = 16,
    /* verilator lint_on UNUSEDPARAM */
    localparam int unsigned ADDR_W       = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_waddr,
    input  logic [ WIDTH-1:0] i_wdata,
    input  logic              i_re,
    input  logic [ADDR_W-1:0] i_raddr,
    output logic [ WIDTH-1:0] o_rdata
);

  if (READ_LATENCY != 1 && READ_LATENCY != 3) begin : g_bad_latency
    $error("mly_ram_1r1w: READ_LATENCY must be 1 or 3");
  end

`ifdef MLY_ASAP7_MACROS
  // PDK register files: depth, width and area in 1/1000 um2
  localparam int unsigned SHAPES = 3;
  localparam int unsigned SHAPE_DEPTH[SHAPES] = '{32, 64, 128};
  localparam int unsigned SHAPE_WIDTH[SHAPES] = '{46, 64, 64};
  localparam longint unsigned SHAPE_AREA[SHAPES] = '{82413, 229324, 275188};

  // Fewest tiles first, then least area, or least area alone
  function automatic int unsigned pick_shape();
    int unsigned best = 0;
    longint unsigned best_tiles = '1;
    longint unsigned best_area = '1;
    for (int unsigned s = 0; s < SHAPES; s++) begin
      int unsigned rows = (DEPTH + SHAPE_DEPTH[s] - 1) / SHAPE_DEPTH[s];
      int unsigned cols = (WIDTH + SHAPE_WIDTH[s] - 1) / SHAPE_WIDTH[s];
      longint unsigned tiles = longint'(rows) * longint'(cols);
      longint unsigned area = tiles * SHAPE_AREA[s];
      if (LEAST_AREA ? (area < best_area) :
          (tiles < best_tiles || (tiles == best_tiles && area < best_area))) begin
        best = s;
        best_tiles = tiles;
        best_area = area;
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

  logic [ROWS-1:0][COLS-1:0] tile_we;
  logic [ROWS-1:0][COLS-1:0][TILE_A-1:0] tile_waddr;
  logic [ROWS-1:0][COLS*TILE_W-1:0] tile_wdata;
  logic [ROWS-1:0][COLS-1:0] tile_re;
  logic [ROWS-1:0][COLS-1:0][TILE_A-1:0] tile_raddr;
  logic [ROWS-1:0][COLS*TILE_W-1:0] tile_rdata;
  logic [COLS*TILE_W-1:0] wdata_wide;
  logic [ROW_W-1:0] write_row;
  logic [ROW_W-1:0] read_row;
  logic [ROWS-1:0] write_hit;
  logic [ROWS-1:0] read_hit;

  assign wdata_wide = (COLS * TILE_W)'(i_wdata);
  assign write_row  = (ROWS > 1) ? ROW_W'(i_waddr >> TILE_A) : '0;
  assign read_row   = (ROWS > 1) ? ROW_W'(i_raddr >> TILE_A) : '0;

  for (genvar row = 0; row < ROWS; row++) begin : g_hit
    assign write_hit[row] = i_we && (write_row == ROW_W'(row));
    assign read_hit[row]  = i_re && (read_row == ROW_W'(row));
  end

  if (READ_LATENCY == 1) begin : g_direct
    logic [ROW_W-1:0] read_row_r;

    for (genvar row = 0; row < ROWS; row++) begin : g_wires
      for (genvar col = 0; col < COLS; col++) begin : g_wire
        assign tile_we[row][col]    = write_hit[row];
        assign tile_waddr[row][col] = TILE_A'(i_waddr);
        assign tile_re[row][col]    = read_hit[row];
        assign tile_raddr[row][col] = TILE_A'(i_raddr);
      end
      assign tile_wdata[row] = wdata_wide;
    end

    // Read mux, selected by the row of the last read
    always_ff @(posedge i_clk) begin
      if (i_re) begin
        read_row_r <= read_row;
      end
    end

    assign o_rdata = WIDTH'(tile_rdata[read_row_r]);
  end else begin : g_distributed
    // A row is cut into blocks of at most TILE_FANOUT tiles, and each block gets its own copy of
    // the enables and addresses. Each copy of the write data serves TILE_FANOUT rows.
    localparam int unsigned BLOCK_COLS = (COLS < TILE_FANOUT) ? COLS : TILE_FANOUT;
    localparam int unsigned DATA_COPIES = (ROWS + TILE_FANOUT - 1) / TILE_FANOUT;

    logic [DATA_COPIES-1:0][COLS*TILE_W-1:0] wdata_r;
    logic [ROWS-1:0][COLS-1:0] select_r;
    logic [COLS*TILE_W-1:0] gathered;
    logic read_r;
    logic [COLS-1:0] load_r;
    logic [COLS*TILE_W-1:0] rdata_r;

    // Copies are kept apart so that synthesis does not merge them back into one driver
    for (genvar copy = 0; copy < DATA_COPIES; copy++) begin : g_wdata
      (* keep *)
      always_ff @(posedge i_clk) begin
        wdata_r[copy] <= wdata_wide;
      end
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_copies
      assign tile_wdata[row] = wdata_r[row/TILE_FANOUT];

      for (genvar col = 0; col < COLS; col += BLOCK_COLS) begin : g_block
        localparam int unsigned LAST = (col + BLOCK_COLS < COLS) ? col + BLOCK_COLS : COLS;

        logic write_en_r;
        logic [TILE_A-1:0] waddr_r;
        logic read_en_r;
        logic [TILE_A-1:0] raddr_r;

        (* keep *)
        always_ff @(posedge i_clk) begin
          write_en_r <= write_hit[row];
          waddr_r <= TILE_A'(i_waddr);
          read_en_r <= read_hit[row];
          raddr_r <= TILE_A'(i_raddr);
        end

        for (genvar tile = col; tile < LAST; tile++) begin : g_tile
          assign tile_we[row][tile]    = write_en_r;
          assign tile_waddr[row][tile] = waddr_r;
          assign tile_re[row][tile]    = read_en_r;
          assign tile_raddr[row][tile] = raddr_r;

          (* keep *)
          always_ff @(posedge i_clk) begin
            select_r[row][tile] <= read_en_r;
          end
        end
      end
    end

    // Gather the tile that was read. Tiles that were not read keep older data, so every tile is
    // masked by its own select, and the rows are ORed in a balanced tree (node n has children 2n
    // and 2n + 1, the rows are the leaves).
    localparam int unsigned LEAVES = 1 << ROW_W;

    logic [ROWS-1:0][COLS*TILE_W-1:0] masked;
    logic [2*LEAVES-1:0][COLS*TILE_W-1:0] tree;

    for (genvar row = 0; row < ROWS; row++) begin : g_mask
      for (genvar col = 0; col < COLS; col++) begin : g_col
        assign masked[row][col*TILE_W+:TILE_W] =
            tile_rdata[row][col*TILE_W+:TILE_W] & {TILE_W{select_r[row][col]}};
      end
    end

    assign tree[0] = '0;

    for (genvar node = 1; node < LEAVES; node++) begin : g_node
      assign tree[node] = tree[2*node] | tree[2*node+1];
    end

    for (genvar leaf = 0; leaf < LEAVES; leaf++) begin : g_leaf
      if (leaf < ROWS) begin : g_row
        assign tree[LEAVES+leaf] = masked[leaf];
      end else begin : g_empty
        assign tree[LEAVES+leaf] = '0;
      end
    end

    assign gathered = tree[1];

    always_ff @(posedge i_clk) begin
      read_r <= i_re;
    end

    for (genvar col = 0; col < COLS; col++) begin : g_load
      (* keep *)
      always_ff @(posedge i_clk) begin
        load_r[col] <= read_r;
      end

      always_ff @(posedge i_clk) begin
        if (load_r[col]) begin
          rdata_r[col*TILE_W+:TILE_W] <= gathered[col*TILE_W+:TILE_W];
        end
      end
    end

    assign o_rdata = WIDTH'(rdata_r);
  end

  // Tiles
  for (genvar row = 0; row < ROWS; row++) begin : g_row
    for (genvar col = 0; col < COLS; col++) begin : g_col
      if (SHAPE == 0) begin : g_32x46
        fakeregfile_32x46 u_macro (
            .wclk     (i_clk),
            .wen_in   (tile_we[row][col]),
            .waddr_in (tile_waddr[row][col]),
            .wdata_in (tile_wdata[row][col*TILE_W+:TILE_W]),
            .wmask_in ('1),
            .rclk     (i_clk),
            .ren_in   (tile_re[row][col]),
            .raddr_in (tile_raddr[row][col]),
            .rdata_out(tile_rdata[row][col*TILE_W+:TILE_W])
        );
      end else if (SHAPE == 1) begin : g_64x64
        fakeregfile_64x64 u_macro (
            .wclk     (i_clk),
            .wen_in   (tile_we[row][col]),
            .waddr_in (tile_waddr[row][col]),
            .wdata_in (tile_wdata[row][col*TILE_W+:TILE_W]),
            .wmask_in ('1),
            .rclk     (i_clk),
            .ren_in   (tile_re[row][col]),
            .raddr_in (tile_raddr[row][col]),
            .rdata_out(tile_rdata[row][col*TILE_W+:TILE_W])
        );
      end else begin : g_128x64
        fakeregfile_128x64 u_macro (
            .wclk     (i_clk),
            .wen_in   (tile_we[row][col]),
            .waddr_in (tile_waddr[row][col]),
            .wdata_in (tile_wdata[row][col*TILE_W+:TILE_W]),
            .wmask_in ('1),
            .rclk     (i_clk),
            .ren_in   (tile_re[row][col]),
            .raddr_in (tile_raddr[row][col]),
            .rdata_out(tile_rdata[row][col*TILE_W+:TILE_W])
        );
      end
    end
  end
`else
  logic [WIDTH-1:0] mem[DEPTH];

  if (READ_LATENCY == 1) begin : g_direct
    // A read of the address written in the same cycle returns the old data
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
  end else begin : g_distributed
    // Same cycles as the macro tiles behind their distribution registers
    logic we_r;
    logic [ADDR_W-1:0] waddr_r;
    logic [WIDTH-1:0] wdata_r;
    logic re_r;
    logic [ADDR_W-1:0] raddr_r;
    logic load_r;
    logic [WIDTH-1:0] tile_rdata;

    always_ff @(posedge i_clk) begin
      we_r <= i_we;
      waddr_r <= i_waddr;
      wdata_r <= i_wdata;
      re_r <= i_re;
      raddr_r <= i_raddr;
      load_r <= re_r;
    end

    always_ff @(posedge i_clk) begin
      if (we_r) begin
        mem[waddr_r] <= wdata_r;
      end
    end

    always_ff @(posedge i_clk) begin
      if (re_r) begin
        tile_rdata <= mem[raddr_r];
      end
      if (load_r) begin
        o_rdata <= tile_rdata;
      end
    end
  end
`endif

`ifndef SYNTHESIS
  // The wrapper sees no reset, so only an access with a known enable and address is judged
  always_ff @(posedge i_clk) begin
    if (i_we === 1'b1 && !$isunknown(i_waddr)) begin
      assert (32'(i_waddr) < DEPTH)
      else $error("mly_ram_1r1w: write address out of range");
    end
    if (i_re === 1'b1 && !$isunknown(i_raddr)) begin
      assert (32'(i_raddr) < DEPTH)
      else $error("mly_ram_1r1w: read address out of range");
    end
  end
`endif

endmodule
