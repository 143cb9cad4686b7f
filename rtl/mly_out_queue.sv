// Per-queue descriptor storage, fill flags, credits and the queue arbiter of mly_out.
// The 16 queues are regions of one queue memory with their own pointers, and a small FIFO per
// queue keeps the beat count of every stored record. The head count of each queue sits in a
// register in front of its FIFO, so the credit check starts from flops. A round-robin arbiter picks
// one queue with data and credit per cycle and reads its head record from the memory.
module mly_out_queue
  import mly_pkg::*;
  import mly_out_pkg::*;
#(
    parameter int unsigned QUEUE_DEPTH = 64,
    parameter int unsigned PRODUCER_WINDOW = 12,
    parameter int unsigned PACE_ROOM = 8,
    parameter int unsigned STOP_CYCLES = 64
) (
    input logic i_clk,
    input logic i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the fill mark and cell limits are used here
    input cfg_t i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // Charges at acceptance and releases at free
    input logic [NUM_PRODUCERS-1:0] i_acc_valid,
    input logic [NUM_PRODUCERS-1:0][QUEUE_W-1:0] i_acc_queue,
    input logic [NUM_PRODUCERS-1:0][REC_CELLS_W-1:0] i_acc_cells,
    input logic i_free_valid,
    input logic [QUEUE_W-1:0] i_free_queue,
    input logic [REC_CELLS_W-1:0] i_free_cells,
    output logic [NUM_QUEUES-1:0] o_queue_full,
    output logic [NUM_QUEUES-1:0] o_queue_pace,

    // Queue memory write
    output logic      [NUM_QUEUES-1:0] o_queue_space,
    input  logic                       i_wr_valid,
    input  logic      [   QUEUE_W-1:0] i_wr_queue,
    input  oq_entry_t                  i_wr_entry,

    // Credits
    input logic                  i_credit_valid,
    input logic [   QUEUE_W-1:0] i_credit_queue,
    input logic [          15:0] i_credit_beats,
    input logic                  i_refund_valid,
    input logic [   QUEUE_W-1:0] i_refund_queue,
    input logic [BEAT_CNT_W-1:0] i_refund_beats,

    // Head record read, data one cycle after the grant
    input  logic  i_grant_ok,
    output logic  o_grant,
    output logic  o_rd_valid,
    output orec_t o_rd
);

  localparam int unsigned SLOT_W = $clog2(QUEUE_DEPTH);
  localparam int unsigned ADDR_W = QUEUE_W + SLOT_W;
  localparam int unsigned COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned ACC_SUM_W = REC_CELLS_W + PRODUCER_W + 1;
  localparam int unsigned ROOM_W = QCELLS_W + 2;
  // An engine decides a record a few cycles before it offers it, so up to PRODUCER_WINDOW records
  // of each producer can arrive after the queue's full flag rose; the mark leaves room for them
  localparam int unsigned MARK_MAX = QUEUE_DEPTH - NUM_PRODUCERS * PRODUCER_WINDOW;
  localparam int unsigned STOP_W = $clog2(STOP_CYCLES + 1);

  logic [NUM_QUEUES-1:0][SLOT_W-1:0] wr_slot_r;
  logic [NUM_QUEUES-1:0][SLOT_W-1:0] rd_slot_r;
  logic [NUM_QUEUES-1:0] fifo_valid;
  logic [NUM_QUEUES-1:0] fifo_ready;
  logic [NUM_QUEUES-1:0][BEAT_CNT_W-1:0] fifo_beats;
  logic [NUM_QUEUES-1:0] head_valid_r;
  logic [NUM_QUEUES-1:0][BEAT_CNT_W-1:0] head_beats_r;
  logic [NUM_QUEUES-1:0] wr_here;
  logic [NUM_QUEUES-1:0] head_from_wr;
  logic [NUM_QUEUES-1:0][COUNT_W-1:0] queued_r;
  logic [NUM_QUEUES-1:0][PRODUCER_W:0] desc_pending_r;
  logic [NUM_QUEUES-1:0][QCELLS_W-1:0] cells_r;
  logic [NUM_QUEUES-1:0][ACC_SUM_W-1:0] cells_pending_r;
  logic [QCELLS_W-1:0] total_cells_r;
  logic [ACC_SUM_W-1:0] total_pending_r;
  logic [NUM_QUEUES-1:0][CREDIT_W-1:0] credit_r;
  logic [NUM_QUEUES-1:0] eligible;
  logic [NUM_QUEUES-1:0] mask_r;
  logic [NUM_QUEUES-1:0] arb_grant;
  logic arb_valid;
  logic [NUM_QUEUES-1:0] grant;
  logic [NUM_QUEUES-1:0] grant_r;
  logic [QUEUE_W-1:0] grant_queue;
  logic [SLOT_W-1:0] grant_slot;
  logic [QUEUE_W-1:0] rd_queue_r;
  logic rd_valid_r;
  logic [ADDR_W-1:0] wr_addr;
  logic [ADDR_W-1:0] rd_addr;
  logic [COUNT_W-1:0] mark;
  logic [COUNT_W-1:0] pace_mark;
  logic [NUM_QUEUES-1:0][STOP_W-1:0] stalled_r;

  // Queue memory
  assign wr_addr = {i_wr_queue, wr_slot_r[i_wr_queue]};
  assign rd_addr = {grant_queue, grant_slot};

  mly_ram_1r1w #(
      .WIDTH($bits(oq_entry_t)),
      .DEPTH(NUM_QUEUES * QUEUE_DEPTH)
  ) u_queue_ram (
      .i_clk  (i_clk),
      .i_we   (i_wr_valid),
      .i_waddr(wr_addr),
      .i_wdata(i_wr_entry),
      .i_re   (o_grant),
      .i_raddr(rd_addr),
      .o_rdata(o_rd.entry)
  );

  // Beat counts beside the memory. A record's count goes straight to the head register when the
  // queue's FIFO is empty and the head is free or leaving, so the head register and a FIFO one
  // shorter hold QUEUE_DEPTH records between them.
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_side
    assign wr_here[q] = i_wr_valid && i_wr_queue == QUEUE_W'(q);
    assign head_from_wr[q] = wr_here[q] && !fifo_valid[q] && (!head_valid_r[q] || grant[q]);

    /* verilator lint_off PINCONNECTEMPTY */
    // Occupancy not needed here
    mly_fifo #(
        .WIDTH(BEAT_CNT_W),
        .DEPTH(QUEUE_DEPTH - 1)
    ) u_beats (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(wr_here[q] && !head_from_wr[q]),
        .o_ready(fifo_ready[q]),
        .i_data (i_wr_entry.out_beats),
        .o_valid(fifo_valid[q]),
        .i_ready(grant[q]),
        .o_data (fifo_beats[q]),
        .o_count()
    );
    /* verilator lint_on PINCONNECTEMPTY */

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        head_valid_r[q] <= 1'b0;
      end else if (grant[q] || !head_valid_r[q]) begin
        head_valid_r[q] <= fifo_valid[q] || wr_here[q];
      end
    end

    always_ff @(posedge i_clk) begin
      if (grant[q] || !head_valid_r[q]) begin
        head_beats_r[q] <= fifo_valid[q] ? fifo_beats[q] : i_wr_entry.out_beats;
      end
    end
  end

  assign o_queue_space = fifo_ready;

  // Region pointers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_slot_r <= '0;
      rd_slot_r <= '0;
    end else begin
      // Each pointer counts from its own register, because the selected one drives the address
      // pins of every memory tile and is late
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (wr_here[q]) begin
          wr_slot_r[q] <= wr_slot_r[q] + 1'b1;
        end
        if (grant[q]) begin
          rd_slot_r[q] <= rd_slot_r[q] + 1'b1;
        end
      end
    end
  end

  // Credit check
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_elig
    assign eligible[q] = head_valid_r[q] && credit_r[q] >= CREDIT_W'(head_beats_r[q]);
  end

  // Round-robin arbiter. The lowest request at or above the mask wins, else the lowest request.
  // Both are found with prefix ORs of log depth, and the grant stays one-hot all the way to the
  // memory address and the per-queue updates, because an encoded index would fan out too far.
  always_comb begin
    logic [NUM_QUEUES-1:0] masked;
    logic [NUM_QUEUES-1:0] below_masked;
    logic [NUM_QUEUES-1:0] below_plain;
    masked = eligible & mask_r;
    below_masked = masked << 1;
    below_plain = eligible << 1;
    for (int step = 1; step < NUM_QUEUES; step *= 2) begin
      below_masked = below_masked | (below_masked << step);
      below_plain  = below_plain | (below_plain << step);
    end
    arb_grant = (masked != '0) ? (masked & ~below_masked) : (eligible & ~below_plain);
    arb_valid = (eligible != '0);
  end

  // Queues above the granted one keep priority next time
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mask_r <= '1;
    end else if (i_grant_ok && arb_valid) begin
      logic [NUM_QUEUES-1:0] above;
      above = arb_grant << 1;
      for (int step = 1; step < NUM_QUEUES; step *= 2) begin
        above = above | (above << step);
      end
      mask_r <= above;
    end
  end

  assign o_grant = arb_valid && i_grant_ok;
  assign grant   = o_grant ? arb_grant : '0;

  // Granted queue and slot, OR-ed from the one-hot grant
  always_comb begin
    grant_queue = '0;
    grant_slot  = '0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      grant_queue = grant_queue | (arb_grant[q] ? QUEUE_W'(q) : '0);
      grant_slot  = grant_slot | (arb_grant[q] ? rd_slot_r[q] : '0);
    end
  end

  // Both credit sums are formed ahead of the grant, which only selects between them
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credit_r <= '0;
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        logic [CREDIT_W-1:0] returned;
        returned = credit_r[q] +
            ((i_credit_valid && i_credit_queue == QUEUE_W'(q)) ? CREDIT_W'(i_credit_beats) : '0) +
            ((i_refund_valid && i_refund_queue == QUEUE_W'(q)) ? CREDIT_W'(i_refund_beats) : '0);
        credit_r[q] <= grant[q] ? returned - CREDIT_W'(head_beats_r[q]) : returned;
      end
    end
  end

  // Read side
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_valid_r <= 1'b0;
      rd_queue_r <= '0;
    end else begin
      rd_valid_r <= o_grant;
      if (o_grant) begin
        rd_queue_r <= grant_queue;
      end
    end
  end

  assign o_rd_valid = rd_valid_r;
  assign o_rd.dest = rd_queue_r;

  // Fill state, charged at acceptance. A read is taken off the count one cycle after its grant, so
  // the arbiter and the credit compare stay off the path into the flags. The flag may stay high one
  // cycle longer, which only errs on the full side. The charges come late from the inputs, so they
  // wait a cycle in pending registers before they are added to the counts of a queue and to the
  // total, and each flag compares them with the room that the counts and the pending charges leave
  // below the limit. The flags are the same as if the charges were added at once.
  assign mark = (32'(i_cfg.queue_mark) > MARK_MAX) ? COUNT_W'(MARK_MAX) : COUNT_W'(i_cfg.queue_mark);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queued_r <= '0;
      desc_pending_r <= '0;
      cells_r <= '0;
      cells_pending_r <= '0;
      total_cells_r <= '0;
      total_pending_r <= '0;
      o_queue_full <= '0;
      grant_r <= '0;
    end else begin
      logic [NUM_QUEUES-1:0][COUNT_W-1:0] queued_nxt;
      logic [NUM_QUEUES-1:0][QCELLS_W-1:0] cells_nxt;
      logic [QCELLS_W-1:0] total_nxt;
      logic [ACC_SUM_W-1:0] total_add;
      logic [QCELLS_W-1:0] total_free;
      logic signed [ROOM_W-1:0] total_room;
      logic signed [ROOM_W-1:0] total_charge;

      total_add = '0;
      for (int p = 0; p < NUM_PRODUCERS; p++) begin
        if (i_acc_valid[p]) begin
          total_add = total_add + ACC_SUM_W'(i_acc_cells[p]);
        end
      end
      total_free = i_free_valid ? QCELLS_W'(i_free_cells) : '0;
      total_nxt = total_cells_r + QCELLS_W'(total_pending_r) - total_free;
      total_room = ROOM_W'(QCELLS_W'(i_cfg.total_cell_limit)) - ROOM_W'(total_cells_r) -
          ROOM_W'(total_pending_r) + ROOM_W'(total_free);
      total_charge = ROOM_W'(total_add);

      for (int q = 0; q < NUM_QUEUES; q++) begin
        logic [ACC_SUM_W-1:0] cells_add;
        logic [PRODUCER_W:0] desc_add;
        logic [QCELLS_W-1:0] cells_free;
        logic signed [ROOM_W-1:0] cells_room;
        logic signed [ROOM_W-1:0] desc_room;
        logic signed [ROOM_W-1:0] desc_charge;
        logic signed [ROOM_W-1:0] cells_charge;
        cells_add = '0;
        desc_add  = '0;
        for (int p = 0; p < NUM_PRODUCERS; p++) begin
          if (i_acc_valid[p] && i_acc_queue[p] == QUEUE_W'(q)) begin
            cells_add = cells_add + ACC_SUM_W'(i_acc_cells[p]);
            desc_add  = desc_add + 1'b1;
          end
        end
        cells_free = (i_free_valid && i_free_queue == QUEUE_W'(q)) ? QCELLS_W'(i_free_cells) : '0;
        queued_nxt[q] = queued_r[q] + COUNT_W'(desc_pending_r[q]) - COUNT_W'(grant_r[q]);
        cells_nxt[q] = cells_r[q] + QCELLS_W'(cells_pending_r[q]) - cells_free;
        desc_room = ROOM_W'(mark) - ROOM_W'(queued_r[q]) - ROOM_W'(desc_pending_r[q]) +
            ROOM_W'(grant_r[q]);
        cells_room = ROOM_W'(QCELLS_W'(i_cfg.queue_cell_limit)) - ROOM_W'(cells_r[q]) -
            ROOM_W'(cells_pending_r[q]) + ROOM_W'(cells_free);
        desc_charge = ROOM_W'(desc_add);
        cells_charge = ROOM_W'(cells_add);
        o_queue_full[q] <= desc_charge >= desc_room || cells_charge >= cells_room ||
            total_charge >= total_room;
        desc_pending_r[q] <= desc_add;
        cells_pending_r[q] <= cells_add;
      end

      grant_r <= grant;
      queued_r <= queued_nxt;
      cells_r <= cells_nxt;
      total_cells_r <= total_nxt;
      total_pending_r <= total_add;
    end
  end

  // Pacing of released records. A queue asks the engines to hold back records from mly_reasm once
  // it holds PACE_ROOM records short of its mark, so a long release waits for the stream instead of
  // running into the mark. A queue whose head has found no credit for STOP_CYCLES cycles has a
  // consumer that stopped, and then releases go on and meet the full flag as any record does.
  assign pace_mark = (mark > COUNT_W'(PACE_ROOM)) ? mark - COUNT_W'(PACE_ROOM) : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stalled_r <= '0;
      o_queue_pace <= '0;
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (!head_valid_r[q] || eligible[q]) begin
          stalled_r[q] <= '0;
        end else if (stalled_r[q] != STOP_W'(STOP_CYCLES)) begin
          stalled_r[q] <= stalled_r[q] + 1'b1;
        end
        o_queue_pace[q] <= queued_r[q] != '0 && queued_r[q] >= pace_mark &&
            stalled_r[q] != STOP_W'(STOP_CYCLES);
      end
    end
  end

`ifndef SYNTHESIS
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_sva
    a_no_overflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_here[q] |-> fifo_ready[q]);
    a_head_first :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) fifo_valid[q] |-> head_valid_r[q]);
    a_credit_covers :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      grant[q] |-> credit_r[q] >= CREDIT_W'(head_beats_r[q]));
    a_credit_no_wrap :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_credit_valid && i_credit_queue == QUEUE_W'(q)
      |-> 32'(credit_r[q]) + 32'(i_credit_beats) < (32'd1 << CREDIT_W));
    a_queued_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(queued_r[q]) + 32'(desc_pending_r[q]) <= QUEUE_DEPTH);
    a_cells_no_underflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_free_valid && i_free_queue == QUEUE_W'(q)
      |-> 32'(cells_r[q]) + 32'(cells_pending_r[q]) >= 32'(i_free_cells));
  end

  a_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(arb_grant));
  a_grant_has_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (grant & ~head_valid_r) == '0);
  a_grant_when_eligible :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (eligible != '0) |-> (arb_grant != '0));
  a_total_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_free_valid |-> total_cells_r >= QCELLS_W'(i_free_cells));
`endif

endmodule
