// Write side of the segment port. Every write enters the write table when it is accepted, so the
// read side can hold any read that meets it, and leaves when memory answers. Writes are issued in
// table order with one AXI ID, which keeps their answers and their effect in memory in that order,
// so a write of a line with an unanswered write goes out without waiting. Frees wait here until
// every write accepted before them has been answered.
module mly_sbuf_wr
  import mly_pkg::*;
#(
    parameter int unsigned ENTRIES = 16,
    parameter int unsigned DATA_DEPTH = 8,
    parameter int unsigned FREE_DEPTH = 16,
    localparam int unsigned REGION_W = AXI_ADDR_W - $clog2(BLOCK_BYTES),
    localparam int unsigned FREE_CNT_W = $clog2(FREE_DEPTH + 1)
) (
    input  logic                                        i_clk,
    input  logic                                        i_rst_n,
    // SB_WRITE and SB_WRITE_PS of mly_reasm
    input  logic                                        i_rq_valid,
    output logic                                        o_rq_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the write fields of the request are used here, and addresses are whole lines
    input  sb_req_t                                     i_rq,
    output logic                                        o_rsp_valid,
    input  logic                                        i_rsp_ready,
    output sb_rsp_t                                     o_rsp,
    // Free-stack spill
    input  logic                                        i_spill_valid,
    output logic                                        o_spill_ready,
    input  logic    [     AXI_ADDR_W-1:0]               i_spill_addr,
    input  logic    [LINES_PER_BLOCK-1:0][  DATA_W-1:0] i_spill_data,
    output logic                                        o_spill_done,
    output logic                                        o_spill_err,
    // Eviction list line
    input  logic                                        i_ring_valid,
    output logic                                        o_ring_ready,
    input  logic    [     AXI_ADDR_W-1:0]               i_ring_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic    [         DATA_W-1:0]               i_ring_data,
    // Frees waiting for earlier writes
    input  logic                                        i_free_valid,
    input  logic    [        BLOCK_W-1:0]               i_free_block,
    output logic    [     FREE_CNT_W-1:0]               o_free_count,
    output logic                                        o_rel_valid,
    input  logic                                        i_rel_ready,
    output logic    [        BLOCK_W-1:0]               o_rel_block,
    // Table seen by the read side
    output logic    [        ENTRIES-1:0]               o_tab_valid,
    output logic    [        ENTRIES-1:0][REGION_W-1:0] o_tab_region,
    output logic    [        ENTRIES-1:0][  LINE_W-1:0] o_tab_first,
    output logic    [        ENTRIES-1:0][  LINE_W-1:0] o_tab_last,
    // Packet-store copies
    output logic                                        o_job_valid,
    input  logic                                        i_job_ready,
    input  logic                                        i_line_valid,
    output logic                                        o_line_pop,
    input  logic    [         DATA_W-1:0]               i_line_data,
    input  logic    [         KEEP_W-1:0]               i_line_strb,
    // Segment port
    output logic                                        o_aw_valid,
    input  logic                                        i_aw_ready,
    output axi_a_t                                      o_aw,
    output logic                                        o_w_valid,
    input  logic                                        i_w_ready,
    output axi_w_t                                      o_w,
    input  logic                                        i_b_valid,
    output logic                                        o_b_ready,
    input  axi_b_t                                      i_b,
    output logic                                        o_wr_err,
    // Failed writes of mly_reasm
    output logic                                        o_fail_valid,
    output logic    [        BLOCK_W-1:0]               o_fail_block,
    output logic    [         LINE_W-1:0]               o_fail_first,
    output logic    [         LINE_W-1:0]               o_fail_last
);

  localparam int unsigned PTR_W = $clog2(ENTRIES);
  localparam int unsigned SEQ_W = 16;

  typedef enum logic [1:0] {
    SRC_RQ,
    SRC_PS,
    SRC_STACK,
    SRC_RING
  } src_e;

  typedef struct packed {
    logic [REGION_W-1:0] region;
    logic [LINE_W-1:0] first;
    logic [LINE_W-1:0] last;
    src_e src;
    sb_op_e op;
    logic [SB_TAG_W-1:0] tag;
  } entry_t;

  entry_t entry_r[ENTRIES];
  logic [ENTRIES-1:0] valid_r;
  logic [ENTRIES-1:0] issued_r;
  logic [PTR_W-1:0] head_r;
  logic [PTR_W-1:0] issue_r;
  logic [PTR_W-1:0] tail_r;
  logic [PTR_W:0] count_r;
  logic [PTR_W:0] unissued_r;
  logic [SEQ_W-1:0] accepted_r;
  logic [SEQ_W-1:0] answered_r;

  // Acceptance, one table entry per cycle: spill, then eviction list, then mly_reasm
  logic full;
  logic spill_push;
  logic ring_push;
  logic rq_room;
  logic rq_write;
  logic rq_first;
  logic in_burst_r;
  logic data_ready;
  logic job_ready;
  logic rq_accept;
  logic rq_push;
  logic line_pop;
  logic push;
  entry_t push_entry;
  logic ring_pending_r;
  logic [DATA_W-1:0] ring_data_r;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [BOFF_W:0] ps_end;
  /* verilator lint_on UNUSEDSIGNAL */

  assign full = count_r == (PTR_W + 1)'(ENTRIES);
  assign spill_push = i_spill_valid && !full;
  assign o_spill_ready = spill_push;
  assign ring_push = i_ring_valid && !full && !spill_push && !ring_pending_r;
  assign o_ring_ready = ring_push;
  assign rq_room = !full && !spill_push && !ring_push;
  assign rq_write = i_rq.op == SB_WRITE;
  assign rq_first = rq_write && !in_burst_r;
  assign o_rq_ready = i_rst_n &&
      (rq_write ? (data_ready && (in_burst_r || rq_room)) : (rq_room && job_ready));
  assign rq_accept = i_rq_valid && o_rq_ready;
  assign rq_push = rq_accept && (rq_first || !rq_write);
  assign push = spill_push || ring_push || rq_push;
  assign ps_end = {1'b0, i_rq.offset} + i_rq.len - 1'b1;

  always_comb begin
    push_entry = '0;
    if (spill_push) begin
      push_entry.region = i_spill_addr[AXI_ADDR_W-1-:REGION_W];
      push_entry.last = LINE_W'(LINES_PER_BLOCK - 1);
      push_entry.src = SRC_STACK;
    end else if (ring_push) begin
      push_entry.region = i_ring_addr[AXI_ADDR_W-1-:REGION_W];
      push_entry.first = i_ring_addr[$clog2(BLOCK_BYTES)-1-:LINE_W];
      push_entry.last = i_ring_addr[$clog2(BLOCK_BYTES)-1-:LINE_W];
      push_entry.src = SRC_RING;
    end else begin
      push_entry.region = REGION_W'(i_rq.block);
      push_entry.op = i_rq.op;
      push_entry.tag = i_rq.tag;
      if (rq_write) begin
        push_entry.first = i_rq.line;
        push_entry.last  = i_rq.line + i_rq.count;
        push_entry.src   = SRC_RQ;
      end else begin
        push_entry.first = i_rq.offset[BOFF_W-1-:LINE_W];
        push_entry.last  = ps_end[BOFF_W-1-:LINE_W];
        push_entry.src   = SRC_PS;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_burst_r <= 1'b0;
    end else if (rq_accept && rq_write) begin
      in_burst_r <= !i_rq.last;
    end
  end

  always_ff @(posedge i_clk) begin
    if (push) begin
      entry_r[tail_r] <= push_entry;
    end
    if (ring_push) begin
      ring_data_r <= i_ring_data;
    end
  end

  // Data of SB_WRITE beats
  logic data_valid;
  logic data_pop;
  logic [DATA_W-1:0] data_head;
  logic [KEEP_W-1:0] strb_head;

  mly_fifo #(
      .WIDTH(DATA_W + KEEP_W),
      .DEPTH(DATA_DEPTH)
  ) u_data (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(rq_accept && rq_write),
      .o_ready(data_ready),
      .i_data ({i_rq.data, i_rq.strb}),
      .o_valid(data_valid),
      .i_ready(data_pop),
      .o_data ({data_head, strb_head}),
      .o_count()
  );

  // Packet-store copies
  assign o_job_valid = rq_accept && !rq_write;
  assign job_ready   = i_job_ready;
  assign o_line_pop  = line_pop;

  // Issue in table order
  /* verilator lint_off UNUSEDSIGNAL */
  // Tags and ops matter only when the answer comes back
  entry_t next;
  /* verilator lint_on UNUSEDSIGNAL */
  logic pending;
  logic aw_valid_r;
  axi_a_t aw_r;
  logic w_active_r;
  src_e w_src_r;
  logic [LINE_W-1:0] w_line_r;
  logic [LINE_W-1:0] w_last_r;
  logic w_fire;
  logic w_end;
  logic issue;

  assign next = entry_r[issue_r];
  assign pending = unissued_r != '0;

  assign w_end = w_fire && w_line_r == w_last_r;
  assign issue = pending && (!aw_valid_r || i_aw_ready) && (!w_active_r || w_end);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_valid_r <= 1'b0;
      w_active_r <= 1'b0;
      ring_pending_r <= 1'b0;
    end else begin
      if (issue) aw_valid_r <= 1'b1;
      else if (i_aw_ready) aw_valid_r <= 1'b0;
      if (issue) w_active_r <= 1'b1;
      else if (w_end) w_active_r <= 1'b0;
      if (ring_push) ring_pending_r <= 1'b1;
      else if (w_fire && w_src_r == SRC_RING) ring_pending_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      aw_r.id   <= '0;
      aw_r.addr <= {next.region, next.first, 6'b0};
      aw_r.len  <= AXI_LEN_W'(next.last - next.first);
      w_src_r   <= next.src;
      w_line_r  <= next.first;
      w_last_r  <= next.last;
    end else if (w_fire) begin
      w_line_r <= w_line_r + 1'b1;
    end
  end

  assign o_aw_valid = aw_valid_r;
  assign o_aw = aw_r;

  always_comb begin
    o_w_valid = 1'b0;
    o_w.data  = '0;
    o_w.strb  = '1;
    o_w.last  = w_line_r == w_last_r;
    case (w_src_r)
      SRC_RQ: begin
        o_w_valid = w_active_r && data_valid;
        o_w.data  = data_head;
        o_w.strb  = strb_head;
      end
      SRC_PS: begin
        o_w_valid = w_active_r && i_line_valid;
        o_w.data  = i_line_data;
        o_w.strb  = i_line_strb;
      end
      SRC_STACK: begin
        o_w_valid = w_active_r;
        o_w.data  = i_spill_data[w_line_r];
      end
      default: begin
        o_w_valid = w_active_r;
        o_w.data  = ring_data_r;
      end
    endcase
  end

  assign w_fire   = o_w_valid && i_w_ready;
  assign data_pop = w_fire && w_src_r == SRC_RQ;
  assign line_pop = w_fire && w_src_r == SRC_PS;

  // Answers arrive in issue order
  /* verilator lint_off UNUSEDSIGNAL */
  // Region bits above a block number belong to the stack and ring areas
  entry_t oldest;
  /* verilator lint_on UNUSEDSIGNAL */
  logic   b_fire;
  logic   b_err;
  logic   rsp_ready;
  logic   to_rq;

  assign oldest = entry_r[head_r];
  assign to_rq = oldest.src == SRC_RQ || oldest.src == SRC_PS;
  assign o_b_ready = i_rst_n && valid_r[head_r] && issued_r[head_r] && (!to_rq || rsp_ready);
  assign b_fire = i_b_valid && o_b_ready;
  assign b_err = i_b.resp != AXI_OKAY;
  assign o_spill_done = b_fire && oldest.src == SRC_STACK;
  assign o_spill_err = b_err;
  assign o_wr_err = b_fire && b_err;
  assign o_fail_valid = b_fire && b_err && to_rq;
  assign o_fail_block = BLOCK_W'(oldest.region);
  assign o_fail_first = oldest.first;
  assign o_fail_last = oldest.last;

  sb_rsp_t rsp;

  always_comb begin
    rsp = '0;
    rsp.op = oldest.op;
    rsp.tag = oldest.tag;
    rsp.status = b_err ? SBS_ERR : SBS_OK;
    rsp.block = BLOCK_W'(oldest.region);
    rsp.last = 1'b1;
  end

  /* verilator lint_off PINCONNECTEMPTY */
  mly_fifo #(
      .WIDTH($bits(sb_rsp_t)),
      .DEPTH(2)
  ) u_rsp (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(b_fire && to_rq),
      .o_ready(rsp_ready),
      .i_data (rsp),
      .o_valid(o_rsp_valid),
      .i_ready(i_rsp_ready),
      .o_data (o_rsp),
      .o_count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Table pointers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      issued_r <= '0;
      head_r <= '0;
      issue_r <= '0;
      tail_r <= '0;
      count_r <= '0;
      unissued_r <= '0;
      accepted_r <= '0;
      answered_r <= '0;
    end else begin
      if (push) begin
        valid_r[tail_r] <= 1'b1;
        issued_r[tail_r] <= 1'b0;
        tail_r <= tail_r + 1'b1;
        accepted_r <= accepted_r + 1'b1;
      end
      if (issue) begin
        issued_r[issue_r] <= 1'b1;
        issue_r <= issue_r + 1'b1;
      end
      if (b_fire) begin
        valid_r[head_r] <= 1'b0;
        head_r <= head_r + 1'b1;
        answered_r <= answered_r + 1'b1;
      end
      count_r <= count_r + (PTR_W + 1)'(push) - (PTR_W + 1)'(b_fire);
      unissued_r <= unissued_r + (PTR_W + 1)'(push) - (PTR_W + 1)'(issue);
    end
  end

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      o_tab_region[e] = entry_r[e].region;
      o_tab_first[e]  = entry_r[e].first;
      o_tab_last[e]   = entry_r[e].last;
    end
  end

  assign o_tab_valid = valid_r;

  // Frees, each behind the writes accepted before it
  logic free_valid;
  logic [BLOCK_W-1:0] free_block;
  logic [SEQ_W-1:0] free_after;
  logic [SEQ_W-1:0] since;

  mly_fifo #(
      .WIDTH(BLOCK_W + SEQ_W),
      .DEPTH(FREE_DEPTH)
  ) u_free (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_free_valid),
      .o_ready(),
      .i_data ({i_free_block, accepted_r}),
      .o_valid(free_valid),
      .i_ready(o_rel_valid && i_rel_ready),
      .o_data ({free_block, free_after}),
      .o_count(o_free_count)
  );

  assign since = answered_r - free_after;
  assign o_rel_valid = free_valid && !since[SEQ_W-1];
  assign o_rel_block = free_block;

`ifndef SYNTHESIS
  a_b_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_b_valid |-> i_b.id == '0);
  a_b_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_b_valid |-> valid_r[head_r] && issued_r[head_r]);
  a_free_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_free_valid |-> 32'(o_free_count) < FREE_DEPTH);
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
  // Writes of one line in memory at once share the write ID, so AXI keeps them in order
  a_one_write_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_aw_valid |-> o_aw.id == '0);
  a_burst_whole :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rq_accept && rq_write && in_burst_r |-> !rq_push);
`endif

endmodule
