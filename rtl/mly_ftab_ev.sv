// Flow table completion queue. Entries whose phase has ended (the read returns and write responses
// of both ports, woken write-backs and write-backs handed over by their lane) are taken in turn.
/* verilator lint_off PINCONNECTEMPTY */
// Unused FIFO counts are left open
module mly_ftab_ev
  import mly_pkg::*;
  import mly_ftab_pkg::*;
(
    input  logic            i_clk,
    input  logic            i_rst_n,
    // Last beats and write responses, with the commands each entry still has in flight
    input  logic      [1:0] i_rd_last,
    input  ft_idx_t   [1:0] i_rd_idx,
    output logic      [1:0] o_rd_ready,
    input  logic      [1:0] i_b_take,
    input  logic      [1:0] i_b_wb,
    input  ft_idx_t   [1:0] i_b_id,
    output logic      [1:0] o_b_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    // Each reader looks at some of the entry flags
    input  ft_state_t       i_state,
    /* verilator lint_on UNUSEDSIGNAL */
    // Woken write-backs with the bad bit of their place, and handed-over write-backs
    input  logic            i_start,
    input  ft_idx_t         i_start_idx,
    input  logic            i_start_place_bad,
    output logic            o_start_ready,
    input  logic            i_handoff,
    input  ft_idx_t         i_handoff_idx,
    output logic            o_handoff_ready,
    // Room for a write job on both ports, and whether the head may send one
    input  logic            i_job_room,
    output logic            o_cap,
    // Head
    output logic            o_valid,
    input  logic            i_take,
    output ft_idx_t         o_idx,
    output logic            o_place_bad
);

  localparam int unsigned SOURCES = 6;

  logic [SOURCES-1:0] push;
  ft_idx_t [SOURCES-1:0] push_idx;
  logic [SOURCES-1:0] ready;
  logic [SOURCES-1:0] valid;
  ft_idx_t [SOURCES-1:0] head;
  logic [SOURCES-1:0] grant;
  logic [$clog2(SOURCES)-1:0] sel;
  logic start_place_bad;
  logic [SOURCES-1:0] queued_valid;
  logic [SOURCES-1:0] cap;

  // Phase ends; when both ports finish one entry together, port 0 reports it
  always_comb begin
    push[0] = i_rd_last[0] &&
        !(i_state.rd_pend[1][i_rd_idx[0]] && !(i_rd_last[1] && i_rd_idx[1] == i_rd_idx[0]));
    push[1] = i_rd_last[1] && !i_state.rd_pend[0][i_rd_idx[1]];
    push[2] = i_b_take[0] && !i_b_wb[0] &&
        !(i_state.wr_pend[1][i_b_id[0]] && !(i_b_take[1] && i_b_id[1] == i_b_id[0]));
    push[3] = i_b_take[1] && !i_b_wb[1] && !i_state.wr_pend[0][i_b_id[1]];
    push[4] = i_start;
    push[5] = i_handoff;
    push_idx = {i_handoff_idx, i_start_idx, i_b_id, i_rd_idx};
  end

  // An event that finds its queue empty can go straight on, so that a last beat reaches stage 0
  // of the completion in the cycle after it
  logic [SOURCES-3:0] queued;
  ft_idx_t [SOURCES-3:0] queue_head;
  logic [SOURCES-1:0] pass;

  assign pass[SOURCES-1:SOURCES-2] = '0;

  for (genvar s = 0; s < SOURCES - 2; s++) begin : g_ev
    assign pass[s] = i_take && grant[s] && !queued[s];
    assign queued_valid[s] = queued[s] || push[s];
    assign head[s]  = queued[s] ? queue_head[s] : push_idx[s];

    mly_fifo #(
        .WIDTH(FT_IDX_W),
        .DEPTH(4)
    ) u_ev (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(push[s] && !pass[s]),
        .o_ready(ready[s]),
        .i_data (push_idx[s]),
        .o_valid(queued[s]),
        .i_ready(i_take && grant[s] && queued[s]),
        .o_data (queue_head[s]),
        .o_count()
    );
  end

  // Woken writes wait in a queue of one place per entry, so I2 never waits on completion
  mly_fifo_ram #(
      .WIDTH(FT_IDX_W + 1),
      .DEPTH(FT_ENTRIES)
  ) u_start (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(push[4]),
      .o_ready(ready[4]),
      .i_data ({i_start_place_bad, push_idx[4]}),
      .o_valid(queued_valid[4]),
      .i_ready(i_take && grant[4]),
      .o_data ({start_place_bad, head[4]}),
      .o_count()
  );

  // Write-backs handed over by the write-back lane, one place per write-back entry
  mly_fifo_ram #(
      .WIDTH(FT_IDX_W),
      .DEPTH(TABLE_ENTRIES)
  ) u_handoff (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(push[5]),
      .o_ready(ready[5]),
      .i_data (push_idx[5]),
      .o_valid(queued_valid[5]),
      .i_ready(i_take && grant[5]),
      .o_data (head[5]),
      .o_count()
  );

  // A request entry whose reads end may insert, delete or replace unless it hit, and a woken write
  // sends its record. They wait while the job queues lack room, so that write responses go ahead.
  always_comb begin
    cap = '0;
    for (int s = 0; s < 2; s++) begin
      cap[s] = i_state.writer[head[s][TABLE_IDX_W-1:0]] && !i_state.hit[head[s]];
    end
    cap[4] = 1'b1;
    valid  = queued_valid & ~(cap & {SOURCES{!i_job_room}});
  end

  mly_rr_arb #(
      .N(SOURCES)
  ) u_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (valid),
      .i_advance(i_take),
      .o_grant  (grant),
      .o_index  (sel),
      .o_valid  (o_valid)
  );

  assign o_idx = head[sel];
  assign o_cap = cap[sel];
  assign o_place_bad = grant[4] && start_place_bad;
  assign o_rd_ready = ready[1:0];
  assign o_b_ready = ready[3:2];
  assign o_start_ready = ready[4];
  assign o_handoff_ready = ready[5];

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (push & ~pass & ~ready) == '0);
`endif

endmodule
