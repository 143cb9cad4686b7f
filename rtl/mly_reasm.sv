// Out-of-order path shared by the four engines. Each item from an engine reads the state of its
// direction in the slot of the flow's in-flight entry, is decided over three stages and returns its
// records, summary, hand-back and retire on the owning engine's channel. A direction is closed at
// once: bytes before the segment that were never seen go out as a gap record, the segment's new
// bytes follow from the packet store, and the direction is handed back.
module mly_reasm
  import mly_pkg::*;
  import mly_reasm_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic     [NUM_ENGINES-1:0] i_rseg_valid,
    output logic     [NUM_ENGINES-1:0] o_rseg_ready,
    input  rseg_t    [NUM_ENGINES-1:0] i_rseg,
    output logic     [NUM_ENGINES-1:0] o_rret_valid,
    input  logic     [NUM_ENGINES-1:0] i_rret_ready,
    output rret_t    [NUM_ENGINES-1:0] o_rret,
    input  logic                       i_drain_valid,
    output logic                       o_drain_ready,
    input  logic     [     SLOT_W-1:0] i_drain_slot,
    output logic                       o_drain_done_valid,
    input  logic                       i_drain_done_ready,
    output logic     [     SLOT_W-1:0] o_drain_done_slot,
    output logic                       o_drain_done_lost,
    output cnt_inc_t                   o_cnt_inc
);

  localparam int unsigned STAGES = 3;
  localparam int unsigned RES_CNT_W = $clog2(RES_DEPTH + 1);
  localparam int unsigned FLIGHT_W = $clog2(STAGES + 1);

  // Pipeline registers. The last stages read only some fields of the item.
  /* verilator lint_off UNUSEDSIGNAL */
  logic s1_valid_r;
  logic s2_valid_r;
  logic s3_valid_r;
  ritem_t s1_item_r;
  ritem_t s2_item_r;
  ritem_t s3_item_r;
  logic [STATE_ADDR_W-1:0] s1_addr_r;
  logic [STATE_ADDR_W-1:0] s2_addr_r;
  logic [STATE_ADDR_W-1:0] s3_addr_r;
  /* verilator lint_on UNUSEDSIGNAL */

  // Decision values carried between stages
  logic s2_known_r;
  logic [31:0] s2_rcv_r;
  logic [15:0] s2_wrap_r;
  logic [31:0] s2_rel_r;
  logic [31:0] s2_base_r;
  logic [5:0] s2_processed_r;
  logic s3_known_r;
  logic [31:0] s3_rcv_r;
  logic [15:0] s3_wrap_r;
  logic [31:0] s3_rel_r;
  logic [5:0] s3_processed_r;
  logic s3_gap_r;
  logic [31:0] s3_new_bytes_r;
  logic s3_fin_take_r;
  logic [31:0] s3_start_seq_r;
  logic [OFFSET_W-1:0] s3_base_off_r;
  logic [OFFSET_W-1:0] s3_start_off_r;

  // Stage inputs
  logic s2_known_nxt;
  logic [31:0] s2_rcv_nxt;
  logic [15:0] s2_wrap_nxt;
  logic [31:0] s2_rel_nxt;
  logic [31:0] s2_base_nxt;
  logic [5:0] s2_processed_nxt;
  logic s3_gap_nxt;
  logic [31:0] s3_new_bytes_nxt;
  logic s3_fin_take_nxt;
  logic [31:0] s3_start_seq_nxt;
  logic [OFFSET_W-1:0] s3_base_off_nxt;
  logic [OFFSET_W-1:0] s3_start_off_nxt;

  // Slot state
  logic [STATES-1:0] state_valid_r;
  rstate_t state_rdata;
  logic state_we;
  rstate_t state_wdata;

  // Input side
  ritem_t [NUM_ENGINES-1:0] cand;
  logic [NUM_ENGINES-1:0][STATE_ADDR_W-1:0] cand_addr;
  logic [NUM_ENGINES-1:0] hazard;
  logic [NUM_ENGINES-1:0] credit_ok;
  logic [NUM_ENGINES-1:0] request;
  logic [NUM_ENGINES-1:0] grant;
  logic [ENGINE_W-1:0] grant_index;
  logic grant_valid;
  logic take;
  ritem_t take_item_sel;
  logic [STATE_ADDR_W-1:0] take_addr;
  logic [NUM_ENGINES-1:0][FLIGHT_W-1:0] in_flight_r;
  logic [NUM_ENGINES-1:0][RES_CNT_W-1:0] res_count;

  // Output side
  logic [NUM_ENGINES-1:0] fresh_seen_r;
  logic [NUM_ENGINES-1:0] res_push;
  rres_t result;
  cnt_inc_t cnt_nxt;
  logic drain_done_r;
  logic [SLOT_W-1:0] drain_slot_r;
  logic drain_take;

  // Candidates from the four engines
  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_cand
    assign cand[engine] = take_item(i_rseg[engine], ENGINE_W'(engine));
    assign cand_addr[engine] = {ENGINE_W'(engine), cand[engine].ecell, cand[engine].cdir};
    assign hazard[engine] = (s1_valid_r && s1_addr_r == cand_addr[engine]) ||
        (s2_valid_r && s2_addr_r == cand_addr[engine]) ||
        (s3_valid_r && s3_addr_r == cand_addr[engine]);
    assign credit_ok[engine] = 32'(res_count[engine]) + 32'(in_flight_r[engine]) < RES_DEPTH;
    assign request[engine] = i_rseg_valid[engine] && !hazard[engine] && credit_ok[engine];
  end

  mly_rr_arb #(
      .N(NUM_ENGINES)
  ) u_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (request),
      .i_advance(take),
      .o_grant  (grant),
      .o_index  (grant_index),
      .o_valid  (grant_valid)
  );

  assign o_rseg_ready = i_rst_n ? grant : '0;
  assign take = i_rst_n && grant_valid;
  assign take_item_sel = cand[grant_index];
  assign take_addr = cand_addr[grant_index];

  // Items of each engine between acceptance and their result queue
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_flight_r <= '0;
    end else begin
      for (int engine = 0; engine < NUM_ENGINES; engine++) begin
        in_flight_r[engine] <= in_flight_r[engine] +
            FLIGHT_W'(take && grant_index == ENGINE_W'(engine)) - FLIGHT_W'(res_push[engine]);
      end
    end
  end

  // State of every slot direction, read at acceptance and written in the last stage
  mly_ram_1r1w #(
      .WIDTH($bits(rstate_t)),
      .DEPTH(STATES)
  ) u_state (
      .i_clk  (i_clk),
      .i_we   (state_we),
      .i_waddr(s3_addr_r),
      .i_wdata(state_wdata),
      .i_re   (take),
      .i_raddr(take_addr),
      .o_rdata(state_rdata)
  );

  // Stage 1: state of the direction, then distances from rcv_nxt
  always_comb begin
    logic own;
    logic [31:0] rcv;
    logic [15:0] wrap;
    logic known;
    own = state_valid_r[s1_addr_r] && state_rdata.flow_id == s1_item_r.flow_id &&
        s1_item_r.op == ROP_SEGMENT;
    rcv = s1_item_r.pos.rcv_nxt;
    wrap = s1_item_r.pos.wrap;
    known = s1_item_r.data;
    // A pure ACK trusts only the state kept here, because its reverse position may be unset
    if (own && !s1_item_r.fresh) begin
      known = 1'b1;
      if (!s1_item_r.data || !seq_before(state_rdata.rcv_nxt, s1_item_r.pos.rcv_nxt)) begin
        rcv  = state_rdata.rcv_nxt;
        wrap = state_rdata.wrap;
      end
    end
    s2_known_nxt = known && s1_item_r.op == ROP_SEGMENT;
    s2_rcv_nxt = rcv;
    s2_wrap_nxt = wrap;
    s2_rel_nxt = s1_item_r.seq - rcv;
    s2_base_nxt = rcv - s1_item_r.pos.isn - 32'd1;
    s2_processed_nxt = (own && !s1_item_r.fresh) ? state_rdata.processed + 6'd1 : 6'd1;
  end

  // Stage 2: gap before the segment, new bytes, FIN
  always_comb begin
    logic [31:0] end_rel;
    logic segment;
    segment = s2_known_r && s2_item_r.data;
    end_rel = s2_rel_r + 32'(s2_item_r.len);
    s3_gap_nxt = segment && !s2_rel_r[31] && s2_rel_r != '0;
    if (!segment) begin
      s3_new_bytes_nxt = '0;
    end else if (s2_rel_r[31]) begin
      s3_new_bytes_nxt = end_rel[31] ? 32'd0 : end_rel;
    end else begin
      s3_new_bytes_nxt = 32'(s2_item_r.len);
    end
    s3_fin_take_nxt  = segment && s2_item_r.fin && !end_rel[31];
    s3_start_seq_nxt = s3_gap_nxt ? s2_item_r.seq : s2_rcv_r;
    s3_base_off_nxt  = {s2_wrap_r, s2_base_r};
    s3_start_off_nxt = {s2_wrap_r, s2_base_r} + (s3_gap_nxt ? OFFSET_W'(s2_rel_r) : '0);
  end

  // Stage 3: records, new state and the result for the engine
  // Only the wrap count of the end offset goes back to the engine
  /* verilator lint_off UNUSEDSIGNAL */
  always_comb begin
    logic [OFFSET_W-1:0] end_off;
    logic [31:0] rcv_new;
    logic [FLEN_W-1:0] trim;
    rec_flags_t flags;
    end_off = s3_start_off_r + OFFSET_W'(s3_new_bytes_r) + OFFSET_W'(s3_fin_take_r);
    rcv_new = s3_start_seq_r + s3_new_bytes_r + 32'(s3_fin_take_r);
    trim = s3_rel_r[31] ? FLEN_W'(32'd0 - s3_rel_r) : '0;
    flags = '0;
    flags.udp = s3_item_r.udp;

    result = '0;
    result.ecell = s3_item_r.ecell;
    result.dir = s3_item_r.cdir;

    result.gap_valid = s3_gap_r;
    result.gap.hdr.rtype = REC_GAP;
    result.gap.hdr.flow_id = s3_item_r.flow_id;
    result.gap.hdr.dir = s3_item_r.rdir;
    result.gap.hdr.offset = 64'(s3_base_off_r);
    result.gap.hdr.len = s3_rel_r;
    result.gap.hdr.ts = s3_item_r.ts;
    result.gap.hdr.flags = flags;
    result.gap.h2_low = s3_item_r.h2_low;
    result.gap.src = OSRC_NONE;

    // A FIN that brings no new byte goes out on an empty data record
    result.data_valid = s3_new_bytes_r != '0 || s3_fin_take_r;
    result.data.hdr.rtype = REC_DATA;
    result.data.hdr.flow_id = s3_item_r.flow_id;
    result.data.hdr.dir = s3_item_r.rdir;
    result.data.hdr.offset = 64'(s3_start_off_r);
    result.data.hdr.len = s3_new_bytes_r;
    result.data.hdr.ts = s3_item_r.ts;
    result.data.hdr.flags = flags;
    result.data.hdr.flags.fin = s3_fin_take_r;
    result.data.h2_low = s3_item_r.h2_low;
    if (s3_new_bytes_r != '0) begin
      result.data.src = OSRC_STORE;
      result.data.store_cell = s3_item_r.store_cell;
      result.data.byte_offset = s3_item_r.pl_offset + trim;
      result.data.free_frame = 1'b1;
    end

    result.status_valid = s3_known_r;
    result.handback_valid = s3_known_r && (fresh_seen_r[s3_item_r.engine] || s3_item_r.fresh);
    result.rcv_nxt = s3_item_r.data ? rcv_new : s3_rcv_r;
    result.wrap = s3_item_r.data ? end_off[OFFSET_W-1:32] : s3_wrap_r;
    result.processed = s3_processed_r;
    result.fin = s3_fin_take_r;
    result.anomalies[ANOM_GAP] = s3_gap_r;

    // Commands carry no frame, and a data record frees the segment's own frame
    result.free_frame = s3_item_r.op == ROP_SEGMENT && s3_new_bytes_r == '0;
    result.store_cell = s3_item_r.store_cell;

    state_we = s3_valid_r && s3_known_r;
    state_wdata = '{
        flow_id: s3_item_r.flow_id,
        rcv_nxt: result.rcv_nxt,
        wrap: result.wrap,
        processed: s3_processed_r
    };
  end
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_ret
    assign res_push[engine] = s3_valid_r && s3_item_r.engine == ENGINE_W'(engine);

    mly_reasm_ret u_ret (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_push      (res_push[engine]),
        .i_res       (result),
        .o_count     (res_count[engine]),
        .o_rret_valid(o_rret_valid[engine]),
        .i_rret_ready(i_rret_ready[engine]),
        .o_rret      (o_rret[engine])
    );
  end

  // Pipeline advance, never stalled because every accepted item has room in its result queue
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s2_valid_r <= 1'b0;
      s3_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= take;
      s2_valid_r <= s1_valid_r;
      s3_valid_r <= s2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_item_r <= take_item_sel;
    s1_addr_r <= take_addr;
    s2_item_r <= s1_item_r;
    s2_addr_r <= s1_addr_r;
    s2_known_r <= s2_known_nxt;
    s2_rcv_r <= s2_rcv_nxt;
    s2_wrap_r <= s2_wrap_nxt;
    s2_rel_r <= s2_rel_nxt;
    s2_base_r <= s2_base_nxt;
    s2_processed_r <= s2_processed_nxt;
    s3_item_r <= s2_item_r;
    s3_addr_r <= s2_addr_r;
    s3_known_r <= s2_known_r;
    s3_rcv_r <= s2_rcv_r;
    s3_wrap_r <= s2_wrap_r;
    s3_rel_r <= s2_rel_r;
    s3_processed_r <= s2_processed_r;
    s3_gap_r <= s3_gap_nxt;
    s3_new_bytes_r <= s3_new_bytes_nxt;
    s3_fin_take_r <= s3_fin_take_nxt;
    s3_start_seq_r <= s3_start_seq_nxt;
    s3_base_off_r <= s3_base_off_nxt;
    s3_start_off_r <= s3_start_off_nxt;
  end

  // Hand-backs wait until the engine has marked a fresh segment. An engine that never marks them
  // keeps its directions on this path, which is slower but exact, because a hand-back whose count
  // matched by chance would let in-order data overtake items still queued here.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fresh_seen_r <= '0;
    end else if (s3_valid_r && s3_item_r.fresh) begin
      fresh_seen_r[s3_item_r.engine] <= 1'b1;
    end
  end

  // Valid bits of the slot state, cleared when the in-flight entry drains
  assign drain_take = i_drain_valid && o_drain_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_valid_r <= '0;
    end else begin
      if (state_we) begin
        state_valid_r[s3_addr_r] <= 1'b1;
      end
      if (drain_take) begin
        state_valid_r[{i_drain_slot, 1'b0}] <= 1'b0;
        state_valid_r[{i_drain_slot, 1'b1}] <= 1'b0;
      end
    end
  end

  // Drain answer: nothing is kept in segment memory, so every drain is answered at once
  assign o_drain_ready = i_rst_n && !drain_done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drain_done_r <= 1'b0;
    end else if (drain_take) begin
      drain_done_r <= 1'b1;
    end else if (o_drain_done_valid && i_drain_done_ready) begin
      drain_done_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (drain_take) begin
      drain_slot_r <= i_drain_slot;
    end
  end

  assign o_drain_done_valid = i_rst_n && drain_done_r;
  assign o_drain_done_slot  = drain_slot_r;
  assign o_drain_done_lost  = 1'b0;

  // Counters
  always_comb begin
    cnt_nxt = '0;
    cnt_nxt[CNT_GAP_RECORDS] = s3_valid_r && s3_gap_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_cnt_inc <= '0;
    end else begin
      o_cnt_inc <= cnt_nxt;
    end
  end

  // Assertions
  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_rseg_ready))
  else $error("mly_reasm: more than one engine taken in a cycle");
  a_no_hazard :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take |-> !(s1_valid_r && s1_addr_r == take_addr) && !(s2_valid_r && s2_addr_r == take_addr) &&
    !(s3_valid_r && s3_addr_r == take_addr))
  else $error("mly_reasm: item taken while its direction is in the pipeline");
  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_flight_check
    a_flight_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      res_push[engine] |-> in_flight_r[engine] != '0)
    else $error("mly_reasm: result of engine %0d without an item in flight", engine);
  end
  a_drain_done_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_drain_done_valid && !i_drain_done_ready |=> o_drain_done_valid && $stable(
      o_drain_done_slot
  ))
  else $error("mly_reasm: drain answer changed while waiting");
  a_new_bytes_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s3_valid_r |-> s3_new_bytes_r <= 32'(s3_item_r.len))
  else $error("mly_reasm: more new bytes than the segment holds");
  a_free_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s3_valid_r && result.data.free_frame |-> !result.free_frame)
  else $error("mly_reasm: frame freed by both the record and the retire");

endmodule
