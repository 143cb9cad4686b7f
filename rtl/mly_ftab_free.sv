// Free entries of one tracking table: fresh ones after reset, then returned ones in a queue. The
// next entry to hand out waits in a register, also decoded, so a lane takes its entry straight from
// flops and the queue's read multiplexer sits behind them.
module mly_ftab_free
  import mly_pkg::*;
  import mly_ftab_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    // Next free entry, taken when i_take
    output logic                           o_valid,
    output table_idx_t                     o_idx,
    output logic       [TABLE_ENTRIES-1:0] o_onehot,
    input  logic                           i_take,
    // Entry returned
    input  logic                           i_free,
    input  table_idx_t                     i_free_idx,
    // Free entries in all, the register included
    output logic       [  TABLE_IDX_W+1:0] o_count
);

  localparam int unsigned FRESH_W = TABLE_IDX_W + 1;
  localparam int unsigned CNT_W = TABLE_IDX_W + 2;

  logic [FRESH_W-1:0] fresh_r;
  logic fresh_avail;
  logic queue_valid;
  table_idx_t queue_head;
  logic [TABLE_IDX_W:0] queue_count;
  logic next_valid_r;
  table_idx_t next_r;
  table_idx_t load_idx;
  logic [TABLE_ENTRIES-1:0] onehot_r;
  logic load;

  assign fresh_avail = !fresh_r[TABLE_IDX_W];
  assign load = (!next_valid_r || i_take) && (fresh_avail || queue_valid);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fresh_r <= '0;
      next_valid_r <= 1'b0;
    end else begin
      if (load && fresh_avail) begin
        fresh_r <= fresh_r + 1'b1;
      end
      if (load) begin
        next_valid_r <= 1'b1;
      end else if (i_take) begin
        next_valid_r <= 1'b0;
      end
    end
  end

  assign load_idx = fresh_avail ? fresh_r[TABLE_IDX_W-1:0] : queue_head;

  // The decoded copy drives the entry flags, so it is kept apart from the number
  (* keep *)
  always_ff @(posedge i_clk) begin
    if (load) begin
      next_r   <= load_idx;
      onehot_r <= TABLE_ENTRIES'(1) << load_idx;
    end
  end

  mly_fifo #(
      .WIDTH(TABLE_IDX_W),
      .DEPTH(TABLE_ENTRIES)
  ) u_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_free),
      .o_ready(),
      .i_data (i_free_idx),
      .o_valid(queue_valid),
      .i_ready(load && !fresh_avail),
      .o_data (queue_head),
      .o_count(queue_count)
  );

  assign o_valid = next_valid_r;
  assign o_idx = next_r;
  assign o_onehot = onehot_r;
  assign o_count = (fresh_avail ? CNT_W'(TABLE_ENTRIES - 32'(fresh_r)) : '0) +
      CNT_W'(queue_count) + CNT_W'(next_valid_r);

`ifndef SYNTHESIS
  a_take_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> next_valid_r);
  a_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    next_valid_r |-> onehot_r == TABLE_ENTRIES'(1) << next_r);
  a_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_count <= CNT_W'(TABLE_ENTRIES));
`endif

endmodule
