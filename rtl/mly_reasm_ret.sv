// Return channel of one engine: each result leaves as its records, summary, hand-back and retire,
// one return item per cycle. A run from segment memory leaves as one record per slice, and the
// record that ends the use of a block hands the block to mly_out.
module mly_reasm_ret
  import mly_pkg::*;
  import mly_reasm_pkg::*;
#(
    localparam int unsigned CNT_W = $clog2(RES_DEPTH + 1)
) (
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic                i_push,
    input  rres_t               i_res,
    output logic    [CNT_W-1:0] o_count,
    output logic                o_rret_valid,
    input  logic                i_rret_ready,
    output rret_t               o_rret,
    // Block frees toward mly_sbuf
    output logic                o_free_valid,
    input  logic                i_free_ready,
    output sb_req_t             o_free
);

  // Steps of a result: a gap and a run for each output, then the status items and the retire
  localparam int unsigned STEP_SUMMARY = 2 * OUTS;
  localparam int unsigned STEP_HANDBACK = STEP_SUMMARY + 1;
  localparam int unsigned STEP_HELD = STEP_SUMMARY + 2;
  localparam int unsigned STEP_RETIRE = STEP_SUMMARY + 3;
  localparam int unsigned STEPS = STEP_RETIRE + 1;
  localparam int unsigned STEP_W = $clog2(STEPS);

  logic head_valid;
  rres_t head;
  logic fifo_ready;
  logic pop;
  logic sent;
  logic step_done;
  logic [STEPS-1:0] todo;
  logic [STEPS-1:0] left;
  logic [STEPS-1:0] done_r;
  logic [STEP_W-1:0] step;
  logic [STEPS-1:0] step_mask;
  // The valid bit of the selected output is already in the step mask
  /* verilator lint_off UNUSEDSIGNAL */
  rout_t out;
  /* verilator lint_on UNUSEDSIGNAL */
  logic seg_step;
  logic [REL_W-1:0] sent_r;
  logic [OFFSET_W-1:0] piece_offset;
  logic [REL_W-1:0] piece_room;
  logic [REL_W-1:0] piece_len;
  logic piece_last;
  logic piece_free;
  logic [SLOT_BITS-1:0] piece_slice;
  logic [BLOCK_W-1:0] piece_block;
  logic piece_bad;
  logic free_valid_r;
  logic [BLOCK_W-1:0] free_block_r;
  logic free_handoff_r;
  logic free_src_ipv6_r;
  logic [127:0] free_src_addr_r;
  logic stall;

  mly_fifo #(
      .WIDTH($bits(rres_t)),
      .DEPTH(RES_DEPTH)
  ) u_results (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_push),
      .o_ready(fifo_ready),
      .i_data (i_res),
      .o_valid(head_valid),
      .i_ready(pop),
      .o_data (head),
      .o_count(o_count)
  );

  always_comb begin
    todo = '0;
    for (int k = 0; k < OUTS; k++) begin
      todo[2*k]   = head.outs[k].valid && head.outs[k].gap != '0;
      todo[2*k+1] = head.outs[k].valid && !head.outs[k].gap_only;
    end
    todo[STEP_SUMMARY]  = head.status_valid;
    todo[STEP_HANDBACK] = head.handback_valid;
    todo[STEP_HELD]     = head.held_retire;
    todo[STEP_RETIRE]   = head.retire;
    left                = todo & ~done_r;
    step                = '0;
    for (int s = STEPS - 1; s >= 0; s--) begin
      if (left[s]) begin
        step = STEP_W'(s);
      end
    end
    step_mask = STEPS'(1) << step;
    out = head.outs[step[STEP_W-1:1]];
  end

  // Piece of a segment run inside one slice
  assign seg_step = 32'(step) < STEP_SUMMARY && step[0] && out.segment;
  assign piece_offset = out.offset + OFFSET_W'(sent_r);
  assign piece_room = REL_W'(SLICE_BYTES) - REL_W'(piece_offset[7:0]);
  assign piece_len = (out.len - sent_r < piece_room) ? out.len - sent_r : piece_room;
  assign piece_last = sent_r + piece_len == out.len;
  assign piece_free = piece_len == piece_room || (piece_last && out.free_last);
  assign piece_slice = piece_offset[8+:SLOT_BITS];
  assign piece_block = head.index[piece_slice];
  assign piece_bad = head.bad[piece_slice];

  // A piece that frees its block waits for the free register
  assign stall = seg_step && piece_free && free_valid_r;

  always_comb begin
    o_rret = '0;
    // The engine judges all records of the result at its first one
    o_rret.release_start = 32'(step) < STEP_SUMMARY && sent_r == '0 &&
        (done_r & STEPS'((1 << STEP_SUMMARY) - 1)) == '0;
    o_rret.ecell = head.ecell;
    o_rret.dir = head.dir;
    o_rret.rcv_nxt = head.rcv_nxt;
    o_rret.wrap = head.wrap;
    o_rret.processed = head.processed;
    o_rret.rsum.range_count = 4'(head.range_count);
    o_rret.rsum.hole_end = head.hole_end;
    o_rret.rsum.blocks = head.blocks;
    o_rret.rsum.at_quota = head.at_quota;
    o_rret.fin = head.fin;
    o_rret.rrec_valid = head.rrec_valid;
    o_rret.rrec_block = head.rrec_block;
    o_rret.anomalies = head.anomalies;
    o_rret.odesc.hdr.flow_id = head.flow_id;
    o_rret.odesc.hdr.dir = head.rdir;
    o_rret.odesc.hdr.flags.udp = head.udp;
    o_rret.odesc.h2_low = head.h2_low;
    if (32'(step) < STEP_SUMMARY && !step[0]) begin
      o_rret.kind = RRET_OUTPUT;
      o_rret.odesc.hdr.rtype = REC_GAP;
      o_rret.odesc.hdr.offset = 64'(out.offset - OFFSET_W'(out.gap));
      o_rret.odesc.hdr.len = 32'(out.gap);
      o_rret.odesc.hdr.ts = head.ts;
      o_rret.odesc.src = OSRC_NONE;
    end else if (seg_step) begin
      // Bytes whose copy failed are never delivered: their piece leaves as a gap
      o_rret.kind = RRET_OUTPUT;
      o_rret.odesc.hdr.rtype = piece_bad ? REC_GAP : REC_DATA;
      o_rret.odesc.hdr.offset = 64'(piece_offset);
      o_rret.odesc.hdr.len = 32'(piece_len);
      o_rret.odesc.hdr.ts = piece_bad ? head.ts : out.ts;
      o_rret.odesc.hdr.flags.fin = piece_last && out.fin;
      o_rret.odesc.hdr.flags.conflict = out.conflict;
      if (!piece_bad) begin
        o_rret.odesc.src = OSRC_SEGMENT;
        o_rret.odesc.block = piece_block;
        o_rret.odesc.byte_offset = FLEN_W'(piece_offset[7:0]);
        o_rret.odesc.free_frame = piece_free;
      end
    end else if (32'(step) < STEP_SUMMARY) begin
      o_rret.kind = RRET_OUTPUT;
      o_rret.odesc.hdr.rtype = REC_DATA;
      o_rret.odesc.hdr.offset = 64'(out.offset);
      o_rret.odesc.hdr.len = 32'(out.len);
      o_rret.odesc.hdr.ts = out.ts;
      o_rret.odesc.hdr.flags.fin = out.fin;
      o_rret.odesc.hdr.flags.conflict = out.conflict;
      if (out.len != '0) begin
        o_rret.odesc.src = OSRC_STORE;
        o_rret.odesc.store_cell = out.store_cell;
        o_rret.odesc.byte_offset = out.byte_offset;
        o_rret.odesc.free_frame = out.free_last;
      end
    end else if (32'(step) == STEP_SUMMARY) begin
      o_rret.kind = RRET_SUMMARY;
      o_rret.ooo_segment = head.ooo_segment;
    end else if (32'(step) == STEP_HANDBACK) begin
      o_rret.kind = RRET_HANDBACK;
    end else if (32'(step) == STEP_HELD) begin
      // The retire that kept the flow live while its direction held data
      o_rret.kind = RRET_RETIRE;
      o_rret.odesc.free_frame = 1'b1;
      o_rret.odesc.store_cell = head.held_cell;
    end else begin
      o_rret.kind = RRET_RETIRE;
      o_rret.odesc.free_frame = head.free_frame;
      o_rret.odesc.store_cell = head.store_cell;
    end

    // Last record of an ended flow
    if (32'(step) < STEP_SUMMARY && head.end_last && step_done &&
        (left & ~step_mask & STEPS'((1 << STEP_SUMMARY) - 1)) == '0) begin
      o_rret.odesc.hdr.flags.flow_end = 1'b1;
      o_rret.odesc.hdr.flags.rst = head.end_rst;
    end
  end

  assign o_rret_valid = i_rst_n && head_valid && !stall;
  assign sent = o_rret_valid && i_rret_ready;
  assign step_done = !seg_step || piece_last;
  assign pop = sent && step_done && (left & ~step_mask) == '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r <= '0;
      sent_r <= '0;
    end else if (pop) begin
      done_r <= '0;
      sent_r <= '0;
    end else if (sent && step_done) begin
      done_r <= done_r | step_mask;
      sent_r <= '0;
    end else if (sent) begin
      sent_r <= sent_r + piece_len;
    end
  end

  // Free of a block whose last piece left. A block handed to mly_out returns to the pool after
  // mly_out's read; one whose bytes became a gap was never read and goes back at once.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_valid_r <= 1'b0;
    end else if (sent && seg_step && piece_free) begin
      free_valid_r <= 1'b1;
    end else if (i_free_ready) begin
      free_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (sent && seg_step && piece_free) begin
      free_block_r <= piece_block;
      free_handoff_r <= !piece_bad;
      free_src_ipv6_r <= head.src_ipv6;
      free_src_addr_r <= head.src_addr;
    end
  end

  always_comb begin
    o_free.op = SB_FREE;
    o_free.tag = '0;
    o_free.block = free_block_r;
    o_free.record = 1'b0;
    o_free.held = '0;
    o_free.src_ipv6 = free_src_ipv6_r;
    o_free.src_addr = free_src_addr_r;
    o_free.owner = '0;
    o_free.chained = 1'b0;
    o_free.handoff = free_handoff_r;
    o_free.keep_charge = 1'b0;
    o_free.line = '0;
    o_free.count = '0;
    o_free.last = 1'b0;
    o_free.data = '0;
    o_free.strb = '0;
    o_free.offset = '0;
    o_free.len = '0;
    o_free.store_cell = '0;
    o_free.byte_offset = '0;
  end

  assign o_free_valid = free_valid_r;

`ifndef SYNTHESIS
  // Assertions
  a_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> fifo_ready)
  else $error("mly_reasm_ret: result pushed into a full queue");
  a_rret_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rret_valid && !i_rret_ready |=> o_rret_valid && $stable(
      o_rret
  ))
  else $error("mly_reasm_ret: return item changed while waiting");
  a_nonempty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head_valid |-> left != '0)
  else $error("mly_reasm_ret: result with nothing to send");
  a_handback_after_summary :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    head_valid && head.handback_valid |-> head.status_valid)
  else $error("mly_reasm_ret: hand-back without a summary");
  a_piece_len :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    head_valid && seg_step |-> piece_len != '0)
  else $error("mly_reasm_ret: empty piece of a segment run");
`endif

endmodule
