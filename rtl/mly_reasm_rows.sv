// Slot rows in RAM pieces of at most 16 tiles. Each piece takes its read and write addresses from
// registered copies of its own, so the addresses are given one cycle ahead of the read or write
// they name, and read data follows one cycle after the read.
module mly_reasm_rows #(
    parameter  int unsigned WIDTH  = 64,
    parameter  int unsigned DEPTH  = 256,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_read_next,
    input  logic [ADDR_W-1:0] i_raddr_next,
    input  logic [ADDR_W-1:0] i_waddr_next,
    input  logic              i_we,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

  // Eight columns of 64 bits over the two rows of 128 words of a 256-word RAM are 16 tiles
  localparam int unsigned PIECE_W = 512;
  localparam int unsigned PIECES = (WIDTH + PIECE_W - 1) / PIECE_W;

  for (genvar piece = 0; piece < PIECES; piece++) begin : g_piece
    localparam int unsigned LSB = piece * PIECE_W;
    localparam int unsigned PIECE_BITS = (LSB + PIECE_W <= WIDTH) ? PIECE_W : WIDTH - LSB;

    logic read_r;
    logic [ADDR_W-1:0] raddr_r;
    logic [ADDR_W-1:0] waddr_r;

    // Copies are kept apart so that synthesis does not merge them back into one driver
    (* keep *)
    always_ff @(posedge i_clk) begin
      read_r  <= i_read_next;
      raddr_r <= i_raddr_next;
      waddr_r <= i_waddr_next;
    end

    mly_ram_1r1w #(
        .WIDTH(PIECE_BITS),
        .DEPTH(DEPTH)
    ) u_ram (
        .i_clk  (i_clk),
        .i_we   (i_we),
        .i_waddr(waddr_r),
        .i_wdata(i_wdata[LSB+:PIECE_BITS]),
        .i_re   (read_r),
        .i_raddr(raddr_r),
        .o_rdata(o_rdata[LSB+:PIECE_BITS])
    );
  end

endmodule
