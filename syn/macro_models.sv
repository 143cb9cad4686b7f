// Simulation models of the ASAP7 RAM macros that the RAM wrappers use under MLY_ASAP7_MACROS.
// Read data changes only on a read, and a read of the address written in the same cycle returns
// the old data. The PDK's own models corrupt data on a write, so they are not used.
`ifdef MLY_ASAP7_MACROS
// verilator lint_off DECLFILENAME

module mly_macro_1p #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 32
) (
    input  logic                     clk,
    input  logic                     ce_in,
    input  logic                     we_in,
    input  logic [$clog2(DEPTH)-1:0] addr_in,
    input  logic [        WIDTH-1:0] wd_in,
    output logic [        WIDTH-1:0] rd_out
);

  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end
    if (ce_in && !we_in) begin
      rd_out <= mem[addr_in];
    end
  end

endmodule

module mly_macro_1r1w #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 32
) (
    input  logic                     wclk,
    input  logic                     wen_in,
    input  logic [$clog2(DEPTH)-1:0] waddr_in,
    input  logic [        WIDTH-1:0] wdata_in,
    input  logic [        WIDTH-1:0] wmask_in,
    input  logic                     rclk,
    input  logic                     ren_in,
    input  logic [$clog2(DEPTH)-1:0] raddr_in,
    output logic [        WIDTH-1:0] rdata_out
);

  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end
  end

endmodule

// One-port RAMs
`define MLY_MACRO_1P(NAME, WORDS, BITS) \
module NAME ( \
    input  logic                     clk, \
    input  logic                     ce_in, \
    input  logic                     we_in, \
    input  logic [$clog2(WORDS)-1:0] addr_in, \
    input  logic [         BITS-1:0] wd_in, \
    output logic [         BITS-1:0] rd_out \
); \
  mly_macro_1p #(.DEPTH(WORDS), .WIDTH(BITS)) u_model (.*); \
endmodule

`MLY_MACRO_1P(fakeram7_2048x39, 2048, 39)
`MLY_MACRO_1P(fakeram7_256x256, 256, 256)
`MLY_MACRO_1P(fakeram7_256x32, 256, 32)
`MLY_MACRO_1P(fakeram7_128x64, 128, 64)
`MLY_MACRO_1P(fakeram7_64x256, 64, 256)

// Register files, one write and one read port
`define MLY_MACRO_1R1W(NAME, WORDS, BITS) \
module NAME ( \
    input  logic                     wclk, \
    input  logic                     wen_in, \
    input  logic [$clog2(WORDS)-1:0] waddr_in, \
    input  logic [         BITS-1:0] wdata_in, \
    input  logic [         BITS-1:0] wmask_in, \
    input  logic                     rclk, \
    input  logic                     ren_in, \
    input  logic [$clog2(WORDS)-1:0] raddr_in, \
    output logic [         BITS-1:0] rdata_out \
); \
  mly_macro_1r1w #(.DEPTH(WORDS), .WIDTH(BITS)) u_model (.*); \
endmodule

`MLY_MACRO_1R1W(fakeregfile_32x46, 32, 46)
`MLY_MACRO_1R1W(fakeregfile_64x64, 64, 64)
`MLY_MACRO_1R1W(fakeregfile_128x64, 128, 64)

`endif
