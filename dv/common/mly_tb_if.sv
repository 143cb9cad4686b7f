// Testbench interfaces of the block's ports

interface mly_stream_if #(
    parameter int unsigned DATA_W = 512,
    parameter int unsigned USER_W = 1,
    parameter int unsigned DEST_W = 1
) (
    input logic clk,
    input logic rst_n
);
  logic tvalid;
  logic tready;
  logic [DATA_W-1:0] tdata;
  logic [DATA_W/8-1:0] tkeep;
  logic tlast;
  logic [USER_W-1:0] tuser;
  logic [DEST_W-1:0] tdest;
endinterface

interface mly_credit_if (
    input logic clk,
    input logic rst_n
);
  logic valid;
  logic [3:0] queue_index;
  logic [15:0] beats;
endinterface

interface mly_apb_if (
    input logic clk,
    input logic rst_n
);
  logic psel;
  logic penable;
  logic pwrite;
  logic [15:0] paddr;
  logic [31:0] pwdata;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
endinterface

interface mly_axi_if
  import mly_pkg::*;
(
    input logic clk,
    input logic rst_n
);
  logic awvalid;
  logic awready;
  logic [AXI_ID_W-1:0] awid;
  logic [33:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic wvalid;
  logic wready;
  logic [511:0] wdata;
  logic [63:0] wstrb;
  logic wlast;
  logic bvalid;
  logic bready;
  logic [AXI_ID_W-1:0] bid;
  logic [1:0] bresp;
  logic arvalid;
  logic arready;
  logic [AXI_ID_W-1:0] arid;
  logic [33:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic rvalid;
  logic rready;
  logic [AXI_ID_W-1:0] rid;
  logic [511:0] rdata;
  logic [1:0] rresp;
  logic rlast;
endinterface
