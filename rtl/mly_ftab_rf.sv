// Flow table entry register file, read every cycle, with a write bypass
module mly_ftab_rf #(
    parameter  int unsigned WIDTH  = 8,
    parameter  int unsigned DEPTH  = 256,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_waddr,
    input  logic [ WIDTH-1:0] i_wdata,
    input  logic [ADDR_W-1:0] i_raddr,
    output logic [ WIDTH-1:0] o_rdata
);

  logic [WIDTH-1:0] ram_rdata;
  logic bypass_r;
  logic [WIDTH-1:0] bypass_data_r;

  mly_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .i_clk  (i_clk),
      .i_we   (i_we),
      .i_waddr(i_waddr),
      .i_wdata(i_wdata),
      .i_re   (1'b1),
      .i_raddr(i_raddr),
      .o_rdata(ram_rdata)
  );

  // A write in the read's own cycle is returned too, so the data read for index i in one cycle
  // equals a flop array indexed by i in the next
  always_ff @(posedge i_clk) begin
    bypass_r <= i_we && (i_waddr == i_raddr);
    bypass_data_r <= i_wdata;
  end

  assign o_rdata = bypass_r ? bypass_data_r : ram_rdata;

endmodule
