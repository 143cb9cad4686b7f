// Proof harness of mly_fifo and mly_fifo_ram, the latter also with LATE_READY
module fv_fifo #(
    parameter bit RAM = 1'b0,
    parameter bit QUEUE = 1'b0,
    parameter int unsigned DEPTH = 4,
    parameter int unsigned WIDTH = 4,
    localparam int unsigned CNT_W = (RAM || QUEUE) ? $clog2(DEPTH + 3) : $clog2(DEPTH + 1)
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_valid,
    input logic [WIDTH-1:0] i_data,
    input logic             i_ready,
    input logic             i_watch
);

  logic ready;
  logic valid;
  logic [WIDTH-1:0] data;
  logic [CNT_W-1:0] count;

  if (QUEUE) begin : g_queue
    mly_fifo_ram #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH),
        .LATE_READY(1'b1)
    ) dut (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(i_valid),
        .o_ready(ready),
        .i_data (i_data),
        .o_valid(valid),
        .i_ready(i_ready),
        .o_data (data),
        .o_count(count)
    );
  end else if (RAM) begin : g_ram
    mly_fifo_ram #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) dut (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(i_valid),
        .o_ready(ready),
        .i_data (i_data),
        .o_valid(valid),
        .i_ready(i_ready),
        .o_data (data),
        .o_count(count)
    );
  end else begin : g_flops
    mly_fifo #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) dut (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(i_valid),
        .o_ready(ready),
        .i_data (i_data),
        .o_valid(valid),
        .i_ready(i_ready),
        .o_data (data),
        .o_count(count)
    );
  end

  logic push;
  logic pop;

  assign push = i_valid && ready;
  assign pop  = valid && i_ready;

  // Entries inside, and the watched one with the entries ahead of it. The solver picks the
  // watched entry with i_watch, so every entry is covered.
  logic [CNT_W-1:0] held_r;
  logic watch_r;
  logic [CNT_W-1:0] ahead_r;
  logic [WIDTH-1:0] watch_data_r;
  logic [1:0] bubble_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r   <= '0;
      watch_r  <= 1'b0;
      ahead_r  <= '0;
      bubble_r <= '0;
    end else begin
      held_r <= held_r + CNT_W'(push) - CNT_W'(pop);
      if (watch_r) begin
        if (pop) begin
          if (ahead_r == '0) watch_r <= 1'b0;
          else ahead_r <= ahead_r - 1'b1;
        end
      end else if (push && i_watch) begin
        watch_r <= 1'b1;
        ahead_r <= held_r - CNT_W'(pop);
      end
      bubble_r <= (held_r != '0 && !valid) ? bubble_r + 1'b1 : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!watch_r && push && i_watch) watch_data_r <= i_data;
  end

  // The proof starts in reset
  logic first_r = 1'b1;

  always_ff @(posedge i_clk) first_r <= 1'b0;

  always_comb begin
    if (first_r) assume (!i_rst_n);
  end

  // The properties. The RAM FIFOs may show an empty head for one cycle while a read of their RAM is
  // on the way, never longer.
  always_comb begin
    if (i_rst_n) begin
      a_count : assert (count == held_r);
      a_ready : assert (ready == (32'(held_r) < DEPTH));
      a_valid_held : assert (!valid || held_r != '0);
      a_valid_soon : assert (bubble_r <= ((RAM || QUEUE) ? 2'd1 : 2'd0));
      a_watched_order : assert (!(watch_r && pop && ahead_r == '0) || data == watch_data_r);
      a_watched_inside : assert (!watch_r || ahead_r < held_r);
    end
  end

endmodule
