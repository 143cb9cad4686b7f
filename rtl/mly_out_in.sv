// Producer inputs of mly_out: queue selection and the merge into the queue memory.
// Every producer has a two-entry input FIFO that accepts regardless of the target queue, so a
// descriptor is taken at once and the queue is charged at acceptance. The merge writes one
// descriptor per cycle into the queue memory, oldest first, so records keep their acceptance order
// across producers (a flow that moves to another engine stays in order).
module mly_out_in
  import mly_pkg::*;
  import mly_out_pkg::*;
#(
    parameter int unsigned IN_DEPTH = 2
) (
    input logic i_clk,
    input logic i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the queue count is used here
    input cfg_t i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // Producers
    input  logic   [NUM_PRODUCERS-1:0] i_od_valid,
    output logic   [NUM_PRODUCERS-1:0] o_od_ready,
    input  odesc_t [NUM_PRODUCERS-1:0] i_od,

    // Charges at acceptance
    output logic [NUM_PRODUCERS-1:0] o_acc_valid,
    output logic [NUM_PRODUCERS-1:0][QUEUE_W-1:0] o_acc_queue,
    output logic [NUM_PRODUCERS-1:0][REC_CELLS_W-1:0] o_acc_cells,

    // Queue memory write
    input  logic      [NUM_QUEUES-1:0] i_queue_space,
    output logic                       o_wr_valid,
    output logic      [   QUEUE_W-1:0] o_wr_queue,
    output oq_entry_t                  o_wr_entry
);

  localparam int unsigned STAMP_W = 5;
  localparam int unsigned QC_W = $clog2(NUM_QUEUES + 1);
  localparam int unsigned BOUND_W = 17;

  typedef struct packed {
    oq_entry_t entry;
    logic [QUEUE_W-1:0] dest;
    logic [STAMP_W-1:0] stamp;
  } in_entry_t;

  typedef logic [NUM_QUEUES-1:1][BOUND_W-1:0] bounds_t;

  logic [STAMP_W-1:0] now_r;
  logic [QC_W-1:0] queue_count;
  bounds_t bounds;
  in_entry_t [NUM_PRODUCERS-1:0] in_entry;
  logic [NUM_PRODUCERS-1:0] fifo_ready;
  logic [NUM_PRODUCERS-1:0] head_valid;
  in_entry_t [NUM_PRODUCERS-1:0] head;
  logic [NUM_PRODUCERS-1:0] head_ok;
  logic [NUM_PRODUCERS-1:0][STAMP_W-1:0] head_age;
  logic [NUM_PRODUCERS-1:0] pick;
  logic [NUM_PRODUCERS-1:0] pop;

  // Cycle stamp
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      now_r <= '0;
    end else begin
      now_r <= now_r + 1'b1;
    end
  end

  // Queue count above the queue number is taken as all queues
  assign queue_count = (i_cfg.queue_count > QC_W'(NUM_QUEUES)) ? QC_W'(NUM_QUEUES) :
      i_cfg.queue_count;

  // Queue bounds. The queue (h2_low * N) >> 16 equals the number of k from 1 to N - 1 with
  // h2_low >= ceil(k * 65536 / N), so we compare against bounds from a constant table instead of
  // multiplying on the input path. Bounds of unused queues are out of reach. Each bound has its
  // own table of 17 entries, because synthesis would take one table of all bounds for a memory.
  typedef logic [NUM_QUEUES:0][BOUND_W-1:0] column_t;

  function automatic column_t column_of(int unsigned k);
    column_t column;
    for (int unsigned count = 0; count <= NUM_QUEUES; count++) begin
      column[count] = (k < count) ? BOUND_W'((k * 65536 + count - 1) / count) : BOUND_W'(65536);
    end
    return column;
  endfunction

  for (genvar k = 1; k < NUM_QUEUES; k++) begin : g_bounds
    localparam column_t COLUMN = column_of(k);

    assign bounds[k] = COLUMN[queue_count];
  end

  // Queue selection and acceptance
  for (genvar p = 0; p < NUM_PRODUCERS; p++) begin : g_prod
    logic [NUM_QUEUES:1] above;
    logic [ QUEUE_W-1:0] dest;

    // The compares form a thermometer code, so its last one names the queue
    for (genvar k = 1; k < NUM_QUEUES; k++) begin : g_bound
      assign above[k] = {1'b0, i_od[p].h2_low} >= bounds[k];
    end
    assign above[NUM_QUEUES] = 1'b0;

    always_comb begin
      dest = '0;
      for (int k = 1; k < NUM_QUEUES; k++) begin
        dest = dest | ((above[k] && !above[k+1]) ? QUEUE_W'(k) : '0);
      end
    end

    assign in_entry[p].entry = make_entry(i_od[p]);
    assign in_entry[p].dest = dest;
    assign in_entry[p].stamp = now_r;

    // Nothing is accepted while in reset
    assign o_od_ready[p] = fifo_ready[p] && i_rst_n;
    assign o_acc_valid[p] = i_od_valid[p] && o_od_ready[p];
    assign o_acc_queue[p] = in_entry[p].dest;
    assign o_acc_cells[p] = in_entry[p].entry.cells;

    /* verilator lint_off PINCONNECTEMPTY */

    // Occupancy not needed here

    mly_fifo #(
        .WIDTH($bits(in_entry_t)),
        .DEPTH(IN_DEPTH)
    ) u_in_fifo (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(i_od_valid[p]),
        .o_ready(fifo_ready[p]),
        .i_data (in_entry[p]),
        .o_valid(head_valid[p]),
        .i_ready(pop[p]),
        .o_data (head[p]),
        .o_count()
    );
    /* verilator lint_on PINCONNECTEMPTY */

    assign head_ok[p]  = head_valid[p] && i_queue_space[head[p].dest];
    assign head_age[p] = now_r - head[p].stamp;
  end

  // Oldest head first, lower producer on a tie
  always_comb begin
    for (int p = 0; p < NUM_PRODUCERS; p++) begin
      pick[p] = head_ok[p];
      for (int other = 0; other < NUM_PRODUCERS; other++) begin
        if (other != p && head_ok[other]) begin
          if (head_age[other] > head_age[p] || (head_age[other] == head_age[p] && other < p)) begin
            pick[p] = 1'b0;
          end
        end
      end
    end
  end

  assign pop = pick;

  // Queue memory write
  always_comb begin
    o_wr_valid = 1'b0;
    o_wr_queue = '0;
    o_wr_entry = '0;
    for (int p = 0; p < NUM_PRODUCERS; p++) begin
      if (pick[p]) begin
        o_wr_valid = 1'b1;
        o_wr_queue = head[p].dest;
        o_wr_entry = head[p].entry;
      end
    end
  end

`ifndef SYNTHESIS
  localparam int unsigned MERGE_BOUND = NUM_PRODUCERS * IN_DEPTH + 2;

  logic [NUM_PRODUCERS-1:0][7:0] wait_r;

  // Cycles each producer has been held off
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_r <= '0;
    end else begin
      for (int p = 0; p < NUM_PRODUCERS; p++) begin
        wait_r[p] <= (i_od_valid[p] && !o_od_ready[p]) ? wait_r[p] + 1'b1 : '0;
      end
    end
  end

  for (genvar p = 0; p < NUM_PRODUCERS; p++) begin : g_sva
    a_od_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_od_valid[p] && !o_od_ready[p] |=> i_od_valid[p] && $stable(
        i_od[p]
    ));
    // A producer that keeps to o_queue_full is never stopped by a full queue region
    a_no_region_stall :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      head_valid[p] |-> i_queue_space[head[p].dest]);
    a_accept_bounded :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) wait_r[p] < 8'(MERGE_BOUND));
    a_payload_fits :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_od_valid[p] && i_od[p].src != OSRC_NONE && i_od[p].hdr.rtype != REC_GAP
      |-> i_od[p].hdr.len <= MAX_FRAME && i_od[p].byte_offset < FLEN_W'(MAX_FRAME));
  end

  a_one_pick :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(pick));
  a_queue_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wr_valid && queue_count != '0 |-> 32'(o_wr_queue) < 32'(queue_count));
`endif

endmodule
