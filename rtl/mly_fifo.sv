// Synchronous valid/ready FIFO with registered outputs
module mly_fifo #(
    parameter  int unsigned WIDTH = 8,
    parameter  int unsigned DEPTH = 4,
    localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned CNT_W = $clog2(DEPTH + 1)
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

  // Storage over 4,096 bits goes to a RAM wrapper, because synthesis maps no larger array to flops
  localparam int unsigned FLOP_BITS_MAX = 4096;

  if (WIDTH * DEPTH > FLOP_BITS_MAX) begin : g_ram
    logic [$clog2(DEPTH + 3)-1:0] count;

    mly_fifo_ram #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_fifo (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(i_valid),
        .o_ready(o_ready),
        .i_data (i_data),
        .o_valid(o_valid),
        .i_ready(i_ready),
        .o_data (o_data),
        .o_count(count)
    );

    assign o_count = CNT_W'(count);
  end else begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];
    logic [PTR_W-1:0] wr_ptr_r;
    logic [PTR_W-1:0] rd_ptr_r;
    logic [CNT_W-1:0] count_r;
    logic push;
    logic pop;

    assign o_ready = (count_r != CNT_W'(DEPTH));
    assign o_valid = i_rst_n && (count_r != '0);
    assign o_data = mem[rd_ptr_r];
    assign o_count = count_r;
    assign push = i_valid && o_ready;
    assign pop = o_valid && i_ready;

    // Storage
    always_ff @(posedge i_clk) begin
      if (push) begin
        mem[wr_ptr_r] <= i_data;
      end
    end

    // Pointers
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        wr_ptr_r <= '0;
        rd_ptr_r <= '0;
        count_r  <= '0;
      end else begin
        if (push) begin
          wr_ptr_r <= (32'(wr_ptr_r) == DEPTH - 1) ? '0 : wr_ptr_r + 1'b1;
        end
        if (pop) begin
          rd_ptr_r <= (32'(rd_ptr_r) == DEPTH - 1) ? '0 : rd_ptr_r + 1'b1;
        end
        count_r <= count_r + CNT_W'(push) - CNT_W'(pop);
      end
    end

`ifndef SYNTHESIS
    // A count register wider than needed can hold out-of-range values, so check them
    if ((2 ** CNT_W) - 1 > DEPTH) begin : g_count_range
      a_count_range :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= CNT_W'(DEPTH));
    end
    a_out_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && !i_ready |=> o_valid && $stable(
        o_data
    ));
    a_full_no_ready :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r == CNT_W'(DEPTH) |-> !o_ready);

    // One entry at a time is followed from push to pop, as in the proof
    logic watch_r;
    logic [CNT_W-1:0] ahead_r;
    logic [WIDTH-1:0] watch_data_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        watch_r <= 1'b0;
      end else if (watch_r) begin
        if (pop && ahead_r == '0) watch_r <= 1'b0;
      end else if (push) begin
        watch_r <= 1'b1;
      end
    end

    always_ff @(posedge i_clk) begin
      if (watch_r) begin
        if (pop && ahead_r != '0) ahead_r <= ahead_r - 1'b1;
      end else if (push) begin
        ahead_r <= count_r - CNT_W'(pop);
        watch_data_r <= i_data;
      end
    end

    a_order_kept :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      watch_r && pop && ahead_r == '0 |-> o_data == watch_data_r);
`endif
  end

endmodule
