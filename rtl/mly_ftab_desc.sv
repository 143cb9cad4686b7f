// Flow table entry descriptors, one read port over the tables that the reader serves
module mly_ftab_desc
  import mly_pkg::*;
  import mly_ftab_pkg::*;
#(
    parameter bit REQ = 1'b1,
    parameter bit WB  = 1'b1
) (
    input  logic       i_clk,
    /* verilator lint_off UNUSEDSIGNAL */
    // A reader of one table leaves the other table's write open
    input  logic       i_req_we,
    input  table_idx_t i_req_idx,
    input  ft_desc_t   i_req_desc,
    input  logic       i_wb_we,
    input  table_idx_t i_wb_idx,
    input  ft_desc_t   i_wb_desc,
    // Entry to read, its fields valid in the next cycle, or the last read kept
    input  logic       i_re,
    input  ft_idx_t    i_raddr,
    /* verilator lint_on UNUSEDSIGNAL */
    output ft_desc_t   o_desc
);

  ft_desc_t req_rdata;
  ft_desc_t wb_rdata;
  logic table_r;

  if (REQ) begin : g_req
    mly_ftab_rf #(
        .WIDTH($bits(ft_desc_t)),
        .DEPTH(TABLE_ENTRIES)
    ) u_req (
        .i_clk  (i_clk),
        .i_we   (i_req_we),
        .i_waddr(i_req_idx),
        .i_wdata(i_req_desc),
        .i_re   (i_re),
        .i_raddr(i_raddr[TABLE_IDX_W-1:0]),
        .o_rdata(req_rdata)
    );
  end else begin : g_no_req
    assign req_rdata = '0;
  end

  if (WB) begin : g_wb
    mly_ftab_rf #(
        .WIDTH($bits(ft_desc_t)),
        .DEPTH(TABLE_ENTRIES)
    ) u_wb (
        .i_clk  (i_clk),
        .i_we   (i_wb_we),
        .i_waddr(i_wb_idx),
        .i_wdata(i_wb_desc),
        .i_re   (i_re),
        .i_raddr(i_raddr[TABLE_IDX_W-1:0]),
        .o_rdata(wb_rdata)
    );
  end else begin : g_no_wb
    assign wb_rdata = '0;
  end

  always_ff @(posedge i_clk) begin
    if (i_re) begin
      table_r <= i_raddr[TABLE_IDX_W];
    end
  end

  assign o_desc = (WB && (table_r || !REQ)) ? wb_rdata : req_rdata;

endmodule
