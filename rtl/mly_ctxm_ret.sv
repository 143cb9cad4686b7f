// Engine side of the context manager. Each engine has a dispatch queue fed by stage 7 and by the
// releaser, with stage 7 first in a shared cycle. Retires wait in a small queue per engine and are
// taken one per cycle round-robin, and the frames that retires and dropped descriptors free go out
// through one queue to mly_pstore.
module mly_ctxm_ret
  import mly_pkg::*;
#(
    parameter  int unsigned CELLS      = CELLS_PER_ENGINE,
    parameter  int unsigned DISP_DEPTH = 8,
    localparam int unsigned IDX_W      = $clog2(NUM_ENGINES * CELLS),
    localparam int unsigned CELL_W     = $clog2(CELLS),
    localparam int unsigned DCNT_W     = $clog2(DISP_DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Stage 7 and the releaser
    input  logic                                    i_p7_valid,
    input  logic      [   ENGINE_W-1:0]             i_p7_engine,
    input  dispatch_t                               i_p7_disp,
    input  logic                                    i_rel_valid,
    input  logic      [   ENGINE_W-1:0]             i_rel_engine,
    input  dispatch_t                               i_rel_disp,
    output logic                                    o_rel_ok,
    output logic      [NUM_ENGINES-1:0][DCNT_W-1:0] o_disp_count,

    // Engines
    output logic      [NUM_ENGINES-1:0] o_disp_valid,
    input  logic      [NUM_ENGINES-1:0] i_disp_ready,
    output dispatch_t [NUM_ENGINES-1:0] o_disp,
    input  logic      [NUM_ENGINES-1:0] i_ret_valid,
    output logic      [NUM_ENGINES-1:0] o_ret_ready,
    input  retire_t   [NUM_ENGINES-1:0] i_ret,

    // Tracked retire, taken only while the drain can take its last one
    input  logic                  i_drain_ready,
    output logic                  o_ret_valid,
    output logic      [IDX_W-1:0] o_ret_idx,
    output logic                  o_ret_end_flow,
    output flow_rec_t             o_ret_rec,

    // Frames
    input  logic     i_rel_free_valid,
    input  ps_free_t i_rel_free,
    output logic     o_rel_free_ok,
    output logic     o_ps_free_valid,
    input  logic     i_ps_free_ready,
    output ps_free_t o_ps_free
);

  logic [NUM_ENGINES-1:0] disp_push;
  logic [NUM_ENGINES-1:0] disp_fifo_ready;
  dispatch_t [NUM_ENGINES-1:0] disp_in;

  // Dispatch queues
  always_comb begin
    for (int e = 0; e < NUM_ENGINES; e++) begin
      disp_push[e] = 1'b0;
      disp_in[e]   = i_rel_disp;
      if (i_p7_valid && (32'(i_p7_engine) == e)) begin
        disp_push[e] = 1'b1;
        disp_in[e]   = i_p7_disp;
      end else if (i_rel_valid && (32'(i_rel_engine) == e) && disp_fifo_ready[e]) begin
        disp_push[e] = 1'b1;
      end
    end
  end

  assign o_rel_ok = i_rel_valid && disp_fifo_ready[i_rel_engine]
      && !(i_p7_valid && (i_p7_engine == i_rel_engine));

  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_disp
    mly_fifo_ram #(
        .WIDTH($bits(dispatch_t)),
        .DEPTH(DISP_DEPTH),
        .LATE_READY(1'b1)
    ) u_disp (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(disp_push[e]),
        .o_ready(disp_fifo_ready[e]),
        .i_data (disp_in[e]),
        .o_valid(o_disp_valid[e]),
        .i_ready(i_disp_ready[e]),
        .o_data (o_disp[e]),
        .o_count(o_disp_count[e])
    );
  end

  // Retires. Each port goes into a queue of two, so the ports see only flops and a retire can
  // arrive every cycle.
  logic [NUM_ENGINES-1:0] ret_grant;
  logic [NUM_ENGINES-1:0] ret_queued;
  retire_t [NUM_ENGINES-1:0] ret_head;
  logic [ENGINE_W-1:0] ret_engine;
  logic ret_any;
  logic ret_accept;
  logic free_fifo_ready;
  logic ret_free_push;

  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_ret
    mly_fifo #(
        .WIDTH($bits(retire_t)),
        .DEPTH(2)
    ) u_ret (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(i_ret_valid[e]),
        .o_ready(o_ret_ready[e]),
        .i_data (i_ret[e]),
        .o_valid(ret_queued[e]),
        .i_ready(ret_grant[e] && ret_accept),
        .o_data (ret_head[e]),
        .o_count()
    );
  end

  mly_rr_arb #(
      .N(NUM_ENGINES)
  ) u_ret_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (ret_queued),
      .i_advance(ret_accept),
      .o_grant  (ret_grant),
      .o_index  (ret_engine),
      .o_valid  (ret_any)
  );

  retire_t ret;

  assign ret = ret_head[ret_engine];
  assign o_ret_end_flow = ret.end_flow;
  assign o_ret_rec = ret.rec;
  assign ret_accept = ret_any && i_drain_ready && free_fifo_ready;
  assign o_ret_valid = ret_accept && !ret.untracked;
  assign o_ret_idx = {ret_engine, ret.ecell[CELL_W-1:0]};
  assign ret_free_push = ret_accept && ret.free_frame;

  // Frames to free
  logic free_push;
  ps_free_t free_in;

  assign o_rel_free_ok = !ret_free_push && free_fifo_ready;
  assign free_push = ret_free_push || (i_rel_free_valid && o_rel_free_ok);
  assign free_in = ret_free_push ? ret.store_cell : i_rel_free;

  mly_fifo #(
      .WIDTH($bits(ps_free_t)),
      .DEPTH(4)
  ) u_free (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(free_push),
      .o_ready(free_fifo_ready),
      .i_data (free_in),
      .o_valid(o_ps_free_valid),
      .i_ready(i_ps_free_ready),
      .o_data (o_ps_free),
      .o_count()
  );

`ifndef SYNTHESIS
  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_disp_sva
    a_disp_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) disp_push[e] |-> disp_fifo_ready[e]);
    a_disp_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_disp_valid[e] && !i_disp_ready[e] |=> o_disp_valid[e] && $stable(
        o_disp[e]
    ));
  end
`endif

endmodule
