// Flow table entry register file with a write bypass. A cycle without a read keeps the last data
// read, and a write to the entry it holds is passed on as well.
module mly_ftab_rf #(
    parameter  int unsigned WIDTH  = 8,
    parameter  int unsigned DEPTH  = 256,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_waddr,
    input  logic [ WIDTH-1:0] i_wdata,
    input  logic              i_re,
    input  logic [ADDR_W-1:0] i_raddr,
    output logic [ WIDTH-1:0] o_rdata
);

  logic [WIDTH-1:0] ram_rdata;
  logic [ADDR_W-1:0] raddr_r;
  logic read_hit;
  logic hold_hit;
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
      .i_re   (i_re),
      .i_raddr(i_raddr),
      .o_rdata(ram_rdata)
  );

  // The data read for index i in one cycle equals a flop array indexed by i in the next. Both
  // compares are made ahead of the read enable, which a reader may decide late in its cycle.
  assign read_hit = i_we && (i_waddr == i_raddr);
  assign hold_hit = i_we && (i_waddr == raddr_r);

  always_ff @(posedge i_clk) begin
    if (i_re) begin
      raddr_r <= i_raddr;
    end
    bypass_r <= i_re ? read_hit : (bypass_r || hold_hit);
    if (i_re || hold_hit) begin
      bypass_data_r <= i_wdata;
    end
  end

  assign o_rdata = bypass_r ? bypass_data_r : ram_rdata;

endmodule
