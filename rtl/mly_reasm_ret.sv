// Return channel of one engine: each result leaves as its records, summary, hand-back and retires,
// one return item per cycle
module mly_reasm_ret
  import mly_pkg::*;
  import mly_reasm_pkg::*;
#(
    localparam int unsigned CNT_W = $clog2(RES_DEPTH + 1)
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_push,
    input  rres_t             i_res,
    output logic  [CNT_W-1:0] o_count,
    output logic              o_rret_valid,
    input  logic              i_rret_ready,
    output rret_t             o_rret
);

  // Steps of a result: a gap and a record for each output, then the status items and retires
  localparam int unsigned STEP_SUMMARY = 2 * OUTS;
  localparam int unsigned STEP_HANDBACK = STEP_SUMMARY + 1;
  localparam int unsigned STEP_RANGE = STEP_SUMMARY + 2;
  localparam int unsigned STEP_RETIRE = STEP_RANGE + MAX_RANGES;
  localparam int unsigned STEPS = STEP_RETIRE + 1;
  localparam int unsigned STEP_W = $clog2(STEPS);

  logic head_valid;
  rres_t head;
  logic fifo_ready;
  logic pop;
  logic sent;
  logic [STEPS-1:0] todo;
  logic [STEPS-1:0] left;
  logic [STEPS-1:0] done_r;
  logic [STEP_W-1:0] step;
  logic [STEPS-1:0] step_mask;
  // The valid bit of the selected output is already in the step mask
  /* verilator lint_off UNUSEDSIGNAL */
  rout_t out;
  /* verilator lint_on UNUSEDSIGNAL */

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
      todo[2*k+1] = head.outs[k].valid;
    end
    todo[STEP_SUMMARY]  = head.status_valid;
    todo[STEP_HANDBACK] = head.handback_valid;
    for (int i = 0; i < MAX_RANGES; i++) begin
      todo[STEP_RANGE+i] = head.range_retire[i];
    end
    todo[STEP_RETIRE] = head.retire;
    left = todo & ~done_r;
    step = '0;
    for (int s = STEPS - 1; s >= 0; s--) begin
      if (left[s]) begin
        step = STEP_W'(s);
      end
    end
    step_mask = STEPS'(1) << step;
    out = head.outs[step[STEP_W-1:1]];
  end

  always_comb begin
    o_rret = '0;
    o_rret.ecell = head.ecell;
    o_rret.dir = head.dir;
    o_rret.rcv_nxt = head.rcv_nxt;
    o_rret.wrap = head.wrap;
    o_rret.processed = head.processed;
    o_rret.rsum.range_count = 4'(head.range_count);
    o_rret.rsum.hole_end = head.hole_end;
    o_rret.fin = head.fin;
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
    end else if (32'(step) < STEP_SUMMARY) begin
      o_rret.kind = RRET_OUTPUT;
      o_rret.odesc.hdr.rtype = REC_DATA;
      o_rret.odesc.hdr.offset = 64'(out.offset);
      o_rret.odesc.hdr.len = 32'(out.len);
      o_rret.odesc.hdr.ts = out.ts;
      o_rret.odesc.hdr.flags.fin = out.fin;
      if (out.len != '0) begin
        o_rret.odesc.src = OSRC_STORE;
        o_rret.odesc.store_cell = out.store_cell;
        o_rret.odesc.byte_offset = out.byte_offset;
        o_rret.odesc.free_frame = 1'b1;
      end
    end else if (32'(step) == STEP_SUMMARY) begin
      o_rret.kind = RRET_SUMMARY;
    end else if (32'(step) == STEP_HANDBACK) begin
      o_rret.kind = RRET_HANDBACK;
    end else if (32'(step) < STEP_RETIRE) begin
      // The retire of the item that brought a released range follows its record, so the engine
      // can free the frame of a record it skipped
      o_rret.kind = RRET_RETIRE;
      o_rret.odesc.store_cell = head.outs[32'(step)-STEP_RANGE+1].store_cell;
    end else begin
      o_rret.kind = RRET_RETIRE;
      o_rret.odesc.free_frame = head.free_frame;
      o_rret.odesc.store_cell = head.store_cell;
    end
  end

  assign o_rret_valid = i_rst_n && head_valid;
  assign sent = o_rret_valid && i_rret_ready;
  assign pop = sent && (left & ~step_mask) == '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r <= '0;
    end else if (pop) begin
      done_r <= '0;
    end else if (sent) begin
      done_r <= done_r | step_mask;
    end
  end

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
`endif

endmodule
