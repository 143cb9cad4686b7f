// Valid/ready FIFO for large depths: storage in a 1R1W RAM wrapper, with a two-entry output stage so
// the head is always registered and a pop every cycle is sustained. With LATE_READY the RAM's write
// and read enables, which drive every tile, come from registers and the push alone, for a consumer
// whose ready arrives late in the cycle. An entry that arrives while the output stage is full then
// goes through the RAM even when the head leaves in the same cycle, which costs at most one empty
// cycle at the head.
module mly_fifo_ram #(
    parameter  int unsigned WIDTH      = 8,
    parameter  int unsigned DEPTH      = 512,
    parameter  bit          LATE_READY = 1'b0,
    localparam int unsigned PTR_W      = $clog2(DEPTH),
    localparam int unsigned CNT_W      = $clog2(DEPTH + 3)
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_valid,
    output logic             o_ready,
    input  logic [WIDTH-1:0] i_data,
    output logic             o_valid,
    input  logic             i_ready,
    output logic [WIDTH-1:0] o_data,
    output logic [CNT_W-1:0] o_count
);

  // RAM ring
  logic [PTR_W-1:0] wr_ptr_r;
  logic [PTR_W-1:0] rd_ptr_r;
  logic [CNT_W-1:0] ram_count_r;
  logic [WIDTH-1:0] ram_rdata;
  logic ram_push;
  logic ram_pop;
  logic ram_read;
  logic ram_rd_pending_r;

  // Output stage, two entries
  logic [1:0][WIDTH-1:0] out_data_r;
  logic [1:0] out_valid_r;
  logic [1:0] out_fill;
  logic out_pop;
  logic [CNT_W-1:0] total_r;

  assign out_pop = o_valid && i_ready;
  assign o_valid = i_rst_n && out_valid_r[0];
  assign o_data = out_data_r[0];
  assign o_ready = (32'(total_r) < DEPTH);
  assign o_count = total_r;

  // Room in the output stage after this cycle's pop, counting a read in flight
  assign out_fill = 2'(out_valid_r[0]) + 2'(out_valid_r[1]) + 2'(ram_rd_pending_r) - 2'(out_pop);

  // Data goes to the RAM whenever the RAM holds or is reading older data, or the output stage is
  // full (before this cycle's pop with LATE_READY). The RAM is left alone in reset, where the count
  // and pointers are not yet defined at the first edge.
  assign ram_push = i_rst_n && i_valid && o_ready &&
      ((ram_count_r != '0) || ram_rd_pending_r ||
       (LATE_READY ? out_valid_r[1] : (out_fill == 2'd2)));
  assign ram_pop = i_rst_n && (ram_count_r != '0) && (out_fill < 2'd2);

  // With LATE_READY the oldest entry is read in every cycle the RAM holds one, so the tiles' read
  // enables come from the count alone. The pop only moves the pointer and marks the data as wanted.
  assign ram_read = LATE_READY ? (i_rst_n && (ram_count_r != '0)) : ram_pop;

  mly_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .i_clk  (i_clk),
      .i_we   (ram_push),
      .i_waddr(wr_ptr_r),
      .i_wdata(i_data),
      .i_re   (ram_read),
      .i_raddr(rd_ptr_r),
      .o_rdata(ram_rdata)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      ram_count_r <= '0;
      ram_rd_pending_r <= 1'b0;
      total_r <= '0;
    end else begin
      if (ram_push) begin
        wr_ptr_r <= (32'(wr_ptr_r) == DEPTH - 1) ? '0 : wr_ptr_r + 1'b1;
      end
      if (ram_pop) begin
        rd_ptr_r <= (32'(rd_ptr_r) == DEPTH - 1) ? '0 : rd_ptr_r + 1'b1;
      end
      ram_count_r <= ram_count_r + CNT_W'(ram_push) - CNT_W'(ram_pop);
      ram_rd_pending_r <= ram_pop;
      total_r <= total_r + CNT_W'(i_valid && o_ready) - CNT_W'(out_pop);
    end
  end

  // Output stage: shift on pop, fill from the RAM read or straight from the input
  logic direct;
  logic [WIDTH-1:0] fill_data;
  logic fill;

  assign direct = i_valid && o_ready && !ram_push;
  assign fill = direct || ram_rd_pending_r;
  assign fill_data = ram_rd_pending_r ? ram_rdata : i_data;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= '0;
    end else begin
      case ({
        out_pop, fill
      })
        2'b10:   out_valid_r <= {1'b0, out_valid_r[1]};
        2'b01:   out_valid_r <= out_valid_r[0] ? 2'b11 : 2'b01;
        default: ;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    case ({
      out_pop, fill
    })
      2'b10:   out_data_r[0] <= out_data_r[1];
      2'b01: begin
        if (out_valid_r[0]) out_data_r[1] <= fill_data;
        else out_data_r[0] <= fill_data;
      end
      2'b11: begin
        if (out_valid_r[1]) begin
          out_data_r[0] <= out_data_r[1];
          out_data_r[1] <= fill_data;
        end else begin
          out_data_r[0] <= fill_data;
        end
      end
      default: ;
    endcase
  end

`ifndef SYNTHESIS
  a_order_direct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    direct |-> (ram_count_r == '0) && !ram_rd_pending_r && !(LATE_READY && out_valid_r[1]));
  a_out_stage_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(fill && out_valid_r[1] && !out_pop));
  a_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && !i_ready |=> o_valid && $stable(
      o_data
  ));
  a_total_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(total_r) <= DEPTH);
  a_ram_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(ram_count_r) <= DEPTH);

  // One entry at a time is followed from push to pop, as in the proof
  logic push;
  logic watch_r;
  logic [CNT_W-1:0] ahead_r;
  logic [WIDTH-1:0] watch_data_r;

  assign push = i_valid && o_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      watch_r <= 1'b0;
    end else if (watch_r) begin
      if (out_pop && ahead_r == '0) watch_r <= 1'b0;
    end else if (push) begin
      watch_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (watch_r) begin
      if (out_pop && ahead_r != '0) ahead_r <= ahead_r - 1'b1;
    end else if (push) begin
      ahead_r <= total_r - CNT_W'(out_pop);
      watch_data_r <= i_data;
    end
  end

  a_order_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    watch_r && out_pop && ahead_r == '0 |-> o_data == watch_data_r);
  // A read of the RAM on its way leaves the head empty for one cycle at most
  a_head_soon :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    total_r != '0 && !o_valid |=> o_valid || total_r == '0);
`endif

endmodule
