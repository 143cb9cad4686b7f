// Flow table write bursts for one port, address and data sent from one queue of jobs
/* verilator lint_off PINCONNECTEMPTY */
// Unused FIFO counts and arbiter outputs are left open
module mly_ftab_wr
  import mly_pkg::*;
  import mly_ftab_pkg::*;
#(
    parameter int unsigned DEPTH = 2
) (
    input  logic    i_clk,
    input  logic    i_rst_n,
    input  logic    i_job_valid,
    output logic    o_job_ready,
    input  wr_job_t i_job,
    output logic [$clog2(DEPTH+1)-1:0] o_job_count,
    output logic    o_aw_valid,
    input  logic    i_aw_ready,
    output axi_a_t  o_aw,
    output logic    o_w_valid,
    input  logic    i_w_ready,
    output axi_w_t  o_w
);

  logic head_valid;
  logic head_pop;
  wr_job_t head;
  logic aw_sent_r;
  logic w_sent_r;
  logic [1:0] beat_r;
  logic w_last;
  logic aw_done;
  logic w_done;

  mly_fifo #(
      .WIDTH($bits(wr_job_t)),
      .DEPTH(DEPTH)
  ) u_jobs (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_job_valid),
      .o_ready(o_job_ready),
      .i_data (i_job),
      .o_valid(head_valid),
      .i_ready(head_pop),
      .o_data (head),
      .o_count(o_job_count)
  );

  // Address
  assign o_aw_valid = head_valid && !aw_sent_r;
  assign o_aw.id = head.id;
  assign o_aw.addr = head.shape.addr;
  assign o_aw.len = AXI_LEN_W'(head.shape.last_beat);
  assign aw_done = aw_sent_r || i_aw_ready;

  // Data, in burst order, from the beat's position in the pair
  logic [1:0] position;

  assign position = head.shape.addr[WAY_SHIFT:BEAT_SHIFT] + beat_r;
  assign w_last = (beat_r == head.shape.last_beat);
  assign o_w_valid = head_valid && !w_sent_r;
  assign o_w.last = w_last;

  always_comb begin
    o_w.data = '0;
    o_w.strb = '0;
    if (head.zero) begin
      o_w.strb = '1;
    end else begin
      case (head.shape.src[position])
        WSRC_REC: begin
          o_w.data = head.data[position[0]];
          o_w.strb = head.strb[position[0]];
        end
        WSRC_TOP: begin
          o_w.data = {head.shape.top[position[1]], (DATA_W - TOP_W)'(0)};
          o_w.strb = TOP_STRB;
        end
        default: begin
        end
      endcase
    end
  end

  // A job leaves once its address and last beat are both accepted
  assign w_done = w_sent_r || (o_w_valid && i_w_ready && w_last);
  assign head_pop = head_valid && w_done && aw_done;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_sent_r <= 1'b0;
      w_sent_r <= 1'b0;
      beat_r <= '0;
    end else begin
      if (head_pop) begin
        w_sent_r <= 1'b0;
      end else if (o_w_valid && i_w_ready && w_last) begin
        w_sent_r <= 1'b1;
      end
      if (head_pop) begin
        aw_sent_r <= 1'b0;
      end else if (o_aw_valid && i_aw_ready) begin
        aw_sent_r <= 1'b1;
      end
      if (head_pop) begin
        beat_r <= '0;
      end else if (o_w_valid && i_w_ready && !w_last) begin
        beat_r <= beat_r + 2'd1;
      end
    end
  end

`ifndef SYNTHESIS
  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_aw_valid && !i_aw_ready |=> o_aw_valid && $stable(
      o_aw
  ));
  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_w_valid && !i_w_ready |=> o_w_valid && $stable(
      o_w
  ));
`endif

endmodule
