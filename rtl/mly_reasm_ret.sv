// Return channel of one engine: results of the out-of-order path, one return item per cycle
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

  typedef enum logic [2:0] {
    STEP_GAP,
    STEP_DATA,
    STEP_SUMMARY,
    STEP_HANDBACK,
    STEP_RETIRE
  } step_e;

  logic  head_valid;
  rres_t head;
  logic  fifo_ready;
  logic  pop;
  step_e step_r;
  step_e step;
  step_e next_step;
  logic  sent;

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

  // Skip the steps a result does not have
  always_comb begin
    step = step_r;
    if (step == STEP_GAP && !head.gap_valid) begin
      step = STEP_DATA;
    end
    if (step == STEP_DATA && !head.data_valid) begin
      step = STEP_SUMMARY;
    end
    if (step == STEP_SUMMARY && !head.status_valid) begin
      step = STEP_RETIRE;
    end
    if (step == STEP_HANDBACK && !head.handback_valid) begin
      step = STEP_RETIRE;
    end
    next_step = step_e'(step + 1'b1);
  end

  always_comb begin
    o_rret = '0;
    o_rret.ecell = head.ecell;
    o_rret.dir = head.dir;
    o_rret.rcv_nxt = head.rcv_nxt;
    o_rret.wrap = head.wrap;
    o_rret.processed = head.processed;
    o_rret.fin = head.fin;
    o_rret.anomalies = head.anomalies;
    case (step)
      STEP_GAP: begin
        o_rret.kind  = RRET_OUTPUT;
        o_rret.odesc = head.gap;
      end
      STEP_DATA: begin
        o_rret.kind  = RRET_OUTPUT;
        o_rret.odesc = head.data;
      end
      STEP_SUMMARY:  o_rret.kind = RRET_SUMMARY;
      STEP_HANDBACK: o_rret.kind = RRET_HANDBACK;
      default: begin
        o_rret.kind = RRET_RETIRE;
        o_rret.odesc.free_frame = head.free_frame;
        o_rret.odesc.store_cell = head.store_cell;
      end
    endcase
  end

  assign o_rret_valid = i_rst_n && head_valid;
  assign sent = o_rret_valid && i_rret_ready;
  assign pop = sent && step == STEP_RETIRE;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_r <= STEP_GAP;
    end else if (pop) begin
      step_r <= STEP_GAP;
    end else if (sent) begin
      step_r <= next_step;
    end
  end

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
  a_handback_after_summary :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    head_valid && head.handback_valid |-> head.status_valid)
  else $error("mly_reasm_ret: hand-back without a summary");
  a_step_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) step_r <= STEP_RETIRE)
  else $error("mly_reasm_ret: step out of range");

endmodule
