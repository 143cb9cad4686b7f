// Output unit: sends the engines' data and gap records to the host queues on one AXI4-Stream.
// Descriptors are accepted at once into per-producer input FIFOs, charged to their queue and
// stored in that queue's region of the queue memory. A round-robin arbiter picks a queue whose
// head record fits its credit, the record's payload is read from the packet store or segment
// memory ahead of the stream, and the beats are shifted to start at the record's first byte.
module mly_out
  import mly_pkg::*;
  import mly_out_pkg::*;
#(
    parameter int unsigned QUEUE_DEPTH = 64,
    parameter int unsigned PRODUCER_WINDOW = 12,
    parameter int unsigned STORE_BUF_DEPTH = 48,
    parameter int unsigned SEGMENT_BUF_DEPTH = 32,
    parameter int unsigned REC_DEPTH = 12
) (
    input logic i_clk,
    input logic i_rst_n,
    input cfg_t i_cfg,

    // Producers
    input  logic   [NUM_PRODUCERS-1:0] i_od_valid,
    output logic   [NUM_PRODUCERS-1:0] o_od_ready,
    input  odesc_t [NUM_PRODUCERS-1:0] i_od,
    output logic   [   NUM_QUEUES-1:0] o_queue_full,
    output logic   [   NUM_QUEUES-1:0] o_queue_pace,

    // Packet-store reads and frees
    output logic       o_ps_req_valid,
    input  logic       i_ps_req_ready,
    output ps_rd_req_t o_ps_req,
    input  logic       i_ps_rsp_valid,
    input  ps_rd_rsp_t i_ps_rsp,
    output logic       o_ps_free_valid,
    input  logic       i_ps_free_ready,
    output ps_free_t   o_ps_free,

    // Segment-memory reads through mly_sbuf
    output logic                     o_sb_req_valid,
    input  logic                     i_sb_req_ready,
    output ps_rd_req_t               o_sb_req,
    output logic       [BLOCK_W-1:0] o_sb_req_block,
    output logic                     o_sb_req_free,
    input  logic                     i_sb_rsp_valid,
    input  ps_rd_rsp_t               i_sb_rsp,
    input  logic                     i_sb_rsp_err,

    // Output stream
    output logic                   o_tvalid,
    input  logic                   i_tready,
    output logic     [ DATA_W-1:0] o_tdata,
    output logic     [ KEEP_W-1:0] o_tkeep,
    output logic                   o_tlast,
    output out_hdr_t               o_tuser,
    output logic     [QUEUE_W-1:0] o_tdest,

    // Credits from the host
    input logic               i_credit_valid,
    input logic [QUEUE_W-1:0] i_credit_queue,
    input logic [       15:0] i_credit_beats,

    // Records the engines skipped for a full queue, and the overflow events
    input  logic   [NUM_PRODUCERS-1:0]                   i_skip_valid,
    input  logic   [NUM_PRODUCERS-1:0][     QUEUE_W-1:0] i_skip_queue,
    input  logic   [NUM_PRODUCERS-1:0][SKIP_BYTES_W-1:0] i_skip_bytes,
    output logic                                         o_evt_valid,
    input  logic                                         i_evt_ready,
    output event_t                                       o_evt,

    output cnt_inc_t o_cnt_inc
);

  localparam int unsigned STORE_ROOM_W = $clog2(STORE_BUF_DEPTH + 1);
  localparam int unsigned SEGMENT_ROOM_W = $clog2(SEGMENT_BUF_DEPTH + 1);

  logic [NUM_PRODUCERS-1:0] acc_valid;
  logic [NUM_PRODUCERS-1:0][QUEUE_W-1:0] acc_queue;
  logic [NUM_PRODUCERS-1:0][REC_CELLS_W-1:0] acc_cells;
  logic [NUM_QUEUES-1:0] queue_space;
  logic wr_valid;
  logic [QUEUE_W-1:0] wr_queue;
  oq_entry_t wr_entry;
  logic grant_ok;
  logic grant;
  logic rd_valid;
  orec_t rd;
  logic [STORE_ROOM_W-1:0] ps_room;
  logic [SEGMENT_ROOM_W-1:0] sb_room;
  logic rec_valid;
  logic rec_pop;
  orec_t rec;
  logic ps_beat_valid;
  logic [DATA_W-1:0] ps_beat;
  logic ps_pop;
  logic sb_beat_valid;
  logic [DATA_W-1:0] sb_beat;
  logic sb_pop;
  logic free_done;
  logic [QUEUE_W-1:0] free_queue;
  logic [REC_CELLS_W-1:0] free_cells;
  logic sb_done_ready;
  logic sb_done_valid;
  logic sb_done_err;
  logic sb_done_pop;
  logic refund_valid;
  logic [QUEUE_W-1:0] refund_queue;
  logic [BEAT_CNT_W-1:0] refund_beats;
  cfg_t cfg_r;

  // The configuration changes only while the unit is idle, so we take it through a register to
  // keep the queue count off the path from the port into the full flags. It is loaded during reset
  // as well.
  always_ff @(posedge i_clk) begin
    cfg_r <= i_cfg;
  end

  // Producers and merge
  mly_out_in u_in (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_cfg        (cfg_r),
      .i_od_valid   (i_od_valid),
      .o_od_ready   (o_od_ready),
      .i_od         (i_od),
      .o_acc_valid  (acc_valid),
      .o_acc_queue  (acc_queue),
      .o_acc_cells  (acc_cells),
      .i_queue_space(queue_space),
      .o_wr_valid   (wr_valid),
      .o_wr_queue   (wr_queue),
      .o_wr_entry   (wr_entry)
  );

  // Queues, credits and arbitration
  mly_out_queue #(
      .QUEUE_DEPTH(QUEUE_DEPTH),
      .PRODUCER_WINDOW(PRODUCER_WINDOW)
  ) u_queue (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_cfg         (cfg_r),
      .i_acc_valid   (acc_valid),
      .i_acc_queue   (acc_queue),
      .i_acc_cells   (acc_cells),
      .i_free_valid  (free_done),
      .i_free_queue  (free_queue),
      .i_free_cells  (free_cells),
      .o_queue_full  (o_queue_full),
      .o_queue_pace  (o_queue_pace),
      .o_queue_space (queue_space),
      .i_wr_valid    (wr_valid),
      .i_wr_queue    (wr_queue),
      .i_wr_entry    (wr_entry),
      .i_credit_valid(i_credit_valid && i_rst_n),
      .i_credit_queue(i_credit_queue),
      .i_credit_beats(i_credit_beats),
      .i_refund_valid(refund_valid),
      .i_refund_queue(refund_queue),
      .i_refund_beats(refund_beats),
      .i_grant_ok    (grant_ok),
      .o_grant       (grant),
      .o_rd_valid    (rd_valid),
      .o_rd          (rd)
  );

  // Overflow events
  mly_out_ovf u_ovf (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_queue_full(o_queue_full),
      .i_skip_valid(i_skip_valid),
      .i_skip_queue(i_skip_queue),
      .i_skip_bytes(i_skip_bytes),
      .o_evt_valid (o_evt_valid),
      .i_evt_ready (i_evt_ready),
      .o_evt       (o_evt)
  );

  // Read issue
  mly_out_fetch #(
      .STORE_BUF_DEPTH  (STORE_BUF_DEPTH),
      .SEGMENT_BUF_DEPTH(SEGMENT_BUF_DEPTH),
      .REC_DEPTH        (REC_DEPTH)
  ) u_fetch (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_grant       (grant),
      .i_rd_valid    (rd_valid),
      .i_rd          (rd),
      .o_grant_ok    (grant_ok),
      .o_ps_req_valid(o_ps_req_valid),
      .i_ps_req_ready(i_ps_req_ready),
      .o_ps_req      (o_ps_req),
      .i_ps_room     (ps_room),
      .o_sb_req_valid(o_sb_req_valid),
      .i_sb_req_ready(i_sb_req_ready),
      .o_sb_req      (o_sb_req),
      .o_sb_req_block(o_sb_req_block),
      .o_sb_req_free (o_sb_req_free),
      .i_sb_room     (sb_room),
      .o_rec_valid   (rec_valid),
      .i_rec_pop     (rec_pop),
      .o_rec         (rec)
  );

  // Response buffers
  mly_out_rdbuf #(
      .DEPTH(STORE_BUF_DEPTH)
  ) u_ps_buf (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_reserve      (o_ps_req_valid && i_ps_req_ready),
      .i_reserve_beats(o_ps_req.beats),
      .i_reserve_tag  (o_ps_req.tag),
      .o_room         (ps_room),
      .i_rsp_valid    (i_ps_rsp_valid && i_rst_n),
      .i_rsp          (i_ps_rsp),
      .o_valid        (ps_beat_valid),
      .o_data         (ps_beat),
      .i_pop          (ps_pop)
  );

  mly_out_rdbuf #(
      .DEPTH(SEGMENT_BUF_DEPTH)
  ) u_sb_buf (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_reserve      (o_sb_req_valid && i_sb_req_ready),
      .i_reserve_beats(o_sb_req.beats),
      .i_reserve_tag  (o_sb_req.tag),
      .o_room         (sb_room),
      .i_rsp_valid    (i_sb_rsp_valid && i_rst_n),
      .i_rsp          (i_sb_rsp),
      .o_valid        (sb_beat_valid),
      .o_data         (sb_beat),
      .i_pop          (sb_pop)
  );

  // Error flag of every answered segment read. A segment record is one read, so an entry here
  // means all its beats are in the buffer.
  logic sb_err_acc_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sb_err_acc_r <= 1'b0;
    end else if (i_sb_rsp_valid) begin
      sb_err_acc_r <= !i_sb_rsp.last && (sb_err_acc_r || i_sb_rsp_err);
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  // Occupancy not needed here
  mly_fifo #(
      .WIDTH(1),
      .DEPTH(SEGMENT_BUF_DEPTH)
  ) u_sb_done (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_sb_rsp_valid && i_sb_rsp.last && i_rst_n),
      .o_ready(sb_done_ready),
      .i_data (sb_err_acc_r || i_sb_rsp_err),
      .o_valid(sb_done_valid),
      .i_ready(sb_done_pop),
      .o_data (sb_done_err),
      .o_count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Beat assembly, stream and frees
  mly_out_align u_align (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_rec_valid    (rec_valid),
      .o_rec_pop      (rec_pop),
      .i_rec          (rec),
      .i_ps_valid     (ps_beat_valid),
      .i_ps_data      (ps_beat),
      .o_ps_pop       (ps_pop),
      .i_sb_valid     (sb_beat_valid),
      .i_sb_data      (sb_beat),
      .o_sb_pop       (sb_pop),
      .i_sb_done_valid(sb_done_valid),
      .i_sb_done_err  (sb_done_err),
      .o_sb_done_pop  (sb_done_pop),
      .o_refund_valid (refund_valid),
      .o_refund_queue (refund_queue),
      .o_refund_beats (refund_beats),
      .o_tvalid       (o_tvalid),
      .i_tready       (i_tready),
      .o_tdata        (o_tdata),
      .o_tkeep        (o_tkeep),
      .o_tlast        (o_tlast),
      .o_tuser        (o_tuser),
      .o_tdest        (o_tdest),
      .o_ps_free_valid(o_ps_free_valid),
      .i_ps_free_ready(i_ps_free_ready),
      .o_ps_free      (o_ps_free),
      .o_free_done    (free_done),
      .o_free_queue   (free_queue),
      .o_free_cells   (free_cells)
  );

  // Gap records sent
  always_comb begin
    o_cnt_inc = '0;
    o_cnt_inc[CNT_GAP_RECORDS] = o_tvalid && i_tready && o_tlast && o_tuser.rtype == REC_GAP;
  end

`ifndef SYNTHESIS
  // Reference beat counts, taken at the grant from what the producer side worked out
  logic [BEAT_CNT_W-1:0] expect_q[$];
  logic [BEAT_CNT_W-1:0] beat_count_r;
  logic [BEAT_CNT_W-1:0] expect_head;
  logic [PS_CELLS-1:0] frame_live_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      expect_q.delete();
      beat_count_r <= '0;
    end else begin
      if (o_tvalid && i_tready) begin
        beat_count_r <= o_tlast ? '0 : beat_count_r + 1'b1;
        if (o_tlast && expect_q.size() != 0) begin
          void'(expect_q.pop_front());
        end
      end
      if (rd_valid && rd.entry.src != OSRC_FREE) begin
        expect_q.push_back(rd.entry.out_beats);
      end
    end
  end

  always_comb begin
    expect_head = (expect_q.size() != 0) ? expect_q[0] : '0;
  end

  // Frames held by accepted records and not yet freed
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_live_r <= '0;
    end else begin
      for (int p = 0; p < NUM_PRODUCERS; p++) begin
        if (acc_valid[p] && i_od[p].free_frame && i_od[p].src != OSRC_SEGMENT &&
            i_od[p].src != OSRC_FREE) begin
          frame_live_r[i_od[p].store_cell] <= 1'b1;
        end
      end
      if (o_ps_free_valid && i_ps_free_ready) begin
        frame_live_r[o_ps_free] <= 1'b0;
      end
    end
  end

  a_axis_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_tvalid && !i_tready |=> o_tvalid && $stable(
      o_tdata
  ) && $stable(
      o_tkeep
  ) && $stable(
      o_tlast
  ) && $stable(
      o_tuser
  ) && $stable(
      o_tdest
  ));

  // A segment record whose read failed leaves as a one-beat gap
  a_tlast_at_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_tvalid |-> expect_q.size() != 0 && o_tlast == ((o_tuser.rtype == REC_GAP) ?
      beat_count_r == '0 : beat_count_r + 1'b1 == expect_head));
  a_record_constant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_tvalid && i_tready && !o_tlast |=> !o_tvalid || ($stable(
      o_tuser
  ) && $stable(
      o_tdest
  )));
  a_free_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ps_free_valid |-> frame_live_r[o_ps_free]);
  a_free_frame_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (acc_valid[0] && i_od[0].free_frame && i_od[0].src inside {OSRC_NONE, OSRC_STORE} |->
        !frame_live_r[i_od[0].store_cell]) and
    (acc_valid[1] && i_od[1].free_frame && i_od[1].src inside {OSRC_NONE, OSRC_STORE} |->
        !frame_live_r[i_od[1].store_cell]) and
    (acc_valid[2] && i_od[2].free_frame && i_od[2].src inside {OSRC_NONE, OSRC_STORE} |->
        !frame_live_r[i_od[2].store_cell]) and
    (acc_valid[3] && i_od[3].free_frame && i_od[3].src inside {OSRC_NONE, OSRC_STORE} |->
        !frame_live_r[i_od[3].store_cell]));
  for (genvar p = 0; p < NUM_PRODUCERS; p++) begin : g_segment_sva
    a_segment_free_reads :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      acc_valid[p] && i_od[p].src == OSRC_SEGMENT && i_od[p].free_frame |->
      i_od[p].hdr.rtype != REC_GAP && i_od[p].hdr.len != '0);
  end

  a_sb_done_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_sb_rsp_valid && i_sb_rsp.last |-> sb_done_ready);
  a_no_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> o_od_ready == '0);
`endif

endmodule
