// Queue-overflow events of mly_out. The engines report every record they skip for a full queue, and
// the skipped payload bytes add up per queue. When a queue's fill flag has been low for SETTLE
// cycles and bytes were skipped, one event carries the queue and the byte count to the host. The
// wait lets skips decided on the flag just before it fell join the same event.
module mly_out_ovf
  import mly_pkg::*;
  import mly_out_pkg::*;
#(
    parameter int unsigned SETTLE = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [NUM_QUEUES-1:0] i_queue_full,

    // Skips reported by the engines
    input logic [NUM_PRODUCERS-1:0] i_skip_valid,
    input logic [NUM_PRODUCERS-1:0][QUEUE_W-1:0] i_skip_queue,
    input logic [NUM_PRODUCERS-1:0][SKIP_BYTES_W-1:0] i_skip_bytes,

    output logic   o_evt_valid,
    input  logic   i_evt_ready,
    output event_t o_evt
);

  localparam int unsigned SETTLE_W = $clog2(SETTLE + 1);
  localparam int unsigned SUM_W = SKIP_BYTES_W + PRODUCER_W;
  localparam logic [31:0] BYTES_MAX = '1;

  logic [NUM_PRODUCERS-1:0] skip_valid_r;
  logic [NUM_PRODUCERS-1:0][QUEUE_W-1:0] skip_queue_r;
  logic [NUM_PRODUCERS-1:0][SKIP_BYTES_W-1:0] skip_bytes_r;
  logic [NUM_QUEUES-1:0][31:0] skipped_r;
  logic [NUM_QUEUES-1:0][SETTLE_W-1:0] quiet_r;
  logic [NUM_QUEUES-1:0] due;
  logic [NUM_QUEUES-1:0] arb_grant;
  logic [QUEUE_W-1:0] arb_index;
  logic arb_valid;
  logic evt_valid_r;
  logic [QUEUE_W-1:0] evt_queue_r;
  logic [31:0] evt_bytes_r;
  logic take;

  // Skip reports, registered once
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      skip_valid_r <= '0;
    end else begin
      skip_valid_r <= i_skip_valid;
    end
    skip_queue_r <= i_skip_queue;
    skip_bytes_r <= i_skip_bytes;
  end

  // Quiet time since the flag fell, saturating at SETTLE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      quiet_r <= '0;
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (i_queue_full[q]) begin
          quiet_r[q] <= '0;
        end else if (32'(quiet_r[q]) < SETTLE) begin
          quiet_r[q] <= quiet_r[q] + 1'b1;
        end
      end
    end
  end

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_due
    assign due[q] = (skipped_r[q] != '0) && (32'(quiet_r[q]) == SETTLE);
  end

  mly_rr_arb #(
      .N(NUM_QUEUES)
  ) u_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (due),
      .i_advance(take),
      .o_grant  (arb_grant),
      .o_index  (arb_index),
      .o_valid  (arb_valid)
  );

  assign take = arb_valid && (!evt_valid_r || i_evt_ready);

  // Byte counts per queue. A queue taken for an event restarts from the skips of this cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      skipped_r <= '0;
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        logic [SUM_W-1:0] added;
        logic [32:0] total;
        added = '0;
        for (int p = 0; p < NUM_PRODUCERS; p++) begin
          if (skip_valid_r[p] && skip_queue_r[p] == QUEUE_W'(q)) begin
            added = added + SUM_W'(skip_bytes_r[p]);
          end
        end
        total = ((take && arb_grant[q]) ? 33'd0 : 33'(skipped_r[q])) + 33'(added);
        skipped_r[q] <= total[32] ? BYTES_MAX : total[31:0];
      end
    end
  end

  // Event register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      evt_valid_r <= 1'b0;
    end else if (take) begin
      evt_valid_r <= 1'b1;
    end else if (i_evt_ready) begin
      evt_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      evt_queue_r <= arb_index;
      evt_bytes_r <= skipped_r[arb_index];
    end
  end

  always_comb begin
    o_evt = '0;
    o_evt.body.etype = EVT_QUEUE_OVERFLOW;
    o_evt.body.offset = 64'(evt_queue_r);
    o_evt.body.len = evt_bytes_r;
  end

  assign o_evt_valid = evt_valid_r;

`ifndef SYNTHESIS
  a_evt_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_evt_valid && !i_evt_ready |=> o_evt_valid && $stable(
      o_evt
  ));
  a_evt_has_bytes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_evt_valid |-> evt_bytes_r != '0);
`endif

endmodule
