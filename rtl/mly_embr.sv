// Half-open table. Every TCP descriptor reads its set, updates it and writes it back, one per cycle,
// in a read-modify-write pipeline around a RAM with a read latency of three cycles. A set written by
// one of the five descriptors ahead is taken from the write registers instead of the RAM. Free
// cycles, and one forced cycle in every SWEEP_FORCE, walk the sets and reclaim expired entries, so
// the occupancy count stays exact.
module mly_embr
  import mly_pkg::*;
  import mly_embr_pkg::*;
#(
    // Smaller tables are for reduced-size layout only
    parameter int unsigned SET_W = HO_SET_W,
    parameter int unsigned SWEEP_FORCE = 64,
    parameter int unsigned FIFO_DEPTH = 10
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the half-open fields and the time shift are used here
    input  cfg_t                    i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                    i_kdesc_valid,
    output logic                    o_kdesc_ready,
    input  kdesc_t                  i_kdesc,
    output logic                    o_kdesc_valid,
    input  logic                    i_kdesc_ready,
    output kdesc_t                  o_kdesc,
    output logic     [HO_OCC_W-1:0] o_occupancy,
    output cnt_inc_t                o_cnt_inc
);

  localparam int unsigned FIFO_CNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned GAP_W = $clog2(SWEEP_FORCE);
  localparam int unsigned PENDING_W = HO_OCC_W + 1;

  // The RAM's inputs are registered and spread over its 1,536 tiles, and the read data is gathered
  // into a register, so a read returns three cycles after it is issued. WAITS stages carry a read
  // until its data arrives, and HISTORY write registers hold the sets written since it was issued.
  localparam int unsigned RAM_LATENCY = 3;
  localparam int unsigned WAITS = RAM_LATENCY - 1;
  localparam int unsigned HISTORY = RAM_LATENCY;

  typedef struct packed {
    logic desc;
    logic lookup;
    logic sweep;
    logic pickup;
    logic [SET_W-1:0] set;
    logic [31:0] now;
    logic [31:0] ack_minus1;
  } op_t;

  typedef struct packed {
    logic valid;
    logic dirty;
    logic [SET_W-1:0] set;
    ho_set_t data;
  } wset_t;

  // Control
  logic init_r;
  logic [SET_W-1:0] init_set_r;
  logic [SET_W-1:0] sweep_set_r;
  logic [GAP_W-1:0] sweep_gap_r;
  logic force_sweep;
  logic take;
  logic sweep_go;
  logic take_lookup;
  logic [FIFO_CNT_W-1:0] fifo_count;
  logic fifo_ready;
  logic [3:0] in_flight;
  logic [31:0] now_r;

  // Timeouts
  logic [HO_OCC_W-1:0] occupancy_r;
  logic [4:0] step_shift_r;
  logic [31:0] timeout_syn_r;
  logic [31:0] timeout_synack_r;
  logic [31:0] scaled_timeout;

  // Pipeline
  op_t in_op;
  logic [31:0] in_now;
  op_t p1_op_r;
  kdesc_t p1_desc_r;
  op_t wait_op_r[WAITS];
  kdesc_t wait_desc_r[WAITS];
  op_t p2_op_r;
  kdesc_t p2_desc_r;
  logic [31:0] p2_limit_syn_r;
  logic [31:0] p2_limit_synack_r;
  op_t p3_op_r;
  kdesc_t p3_desc_r;
  logic [31:0] p3_limit_syn_r;
  logic [31:0] p3_limit_synack_r;
  ho_set_t p3_set_r;
  logic [HO_WAYS-1:0] p3_match_r;
  logic [HO_WAYS-1:0] p3_expired_r;
  wset_t w1_r;
  logic [HISTORY-1:0] old_valid_r;
  logic [SET_W-1:0] old_set_r[HISTORY];
  ho_set_t old_data_r[HISTORY];
  logic out_valid_r;
  kdesc_t out_desc_r;

  // RAM
  logic ram_we;
  logic [SET_W-1:0] ram_waddr;
  ho_set_t ram_wdata;
  ho_set_t ram_rdata;

  // Stage 2 and 3 views
  ho_set_t p2_view;
  logic [HO_WAYS-1:0] p2_match;
  logic [HO_WAYS-1:0] p2_expired;
  logic p3_forward;
  ho_set_t p3_view;
  logic [HO_WAYS-1:0] p3_match;
  logic [HO_WAYS-1:0] p3_expired;
  logic [HO_WAYS-1:0] w1_match;
  logic [HO_WAYS-1:0] w1_expired;

  // Update results
  ho_set_t new_set;
  logic new_dirty;
  ho_note_t note;
  logic evict_syn;
  logic evict_synack;
  logic promoted;
  logic [2:0] expired_count;
  logic [2:0] added;
  logic [2:0] removed;
  kdesc_t result;
  logic [PENDING_W-1:0] pending_expired_r;
  logic [2:0] added_r;
  logic [2:0] removed_r;
  logic [2:0] expired_r;
  cnt_inc_t cnt_r;

  // Expiry of one entry against the op's now minus the timeout, in serial-number order
  function automatic logic is_expired(logic valid, logic synack, logic [31:0] stamp,
                                      logic [31:0] limit_syn, logic [31:0] limit_synack);
    logic [31:0] diff;
    diff = (synack ? limit_synack : limit_syn) - stamp;
    return valid && (diff != '0) && !diff[31];
  endfunction

  // Input admission
  assign force_sweep = (sweep_gap_r == GAP_W'(SWEEP_FORCE - 1));
  assign o_kdesc_ready = i_rst_n && !init_r && !force_sweep
      && (32'(fifo_count) + 32'(in_flight) < FIFO_DEPTH);
  assign take = i_kdesc_valid && o_kdesc_ready;
  assign take_lookup = take && (i_kdesc.kind == KIND_PKT) && (i_kdesc.pkt.proto == PROTO_TCP);
  assign sweep_go = i_rst_n && !init_r && !take_lookup;
  always_comb begin
    in_flight = 4'(p1_op_r.desc) + 4'(p2_op_r.desc) + 4'(p3_op_r.desc) + 4'(out_valid_r);
    for (int stage = 0; stage < WAITS; stage++) begin
      in_flight += 4'(wait_op_r[stage].desc);
    end
  end

  assign in_now = 32'(i_kdesc.pkt.ts >> i_cfg.time_shift);

  always_comb begin
    in_op = '0;
    if (take) begin
      in_op.desc = 1'b1;
      in_op.lookup = take_lookup;
      in_op.pickup = i_kdesc.pkt.mode.pickup_en;
      in_op.set = i_kdesc.h2[SET_W+1:2];
      in_op.now = in_now;
      in_op.ack_minus1 = i_kdesc.pkt.ack - 32'd1;
    end
    // A sweep step can share the cycle with a descriptor that does not look up
    if (sweep_go) begin
      in_op.sweep = 1'b1;
      in_op.set   = sweep_set_r;
      in_op.now   = now_r;
    end
  end

  // Initialization, sweep position and time
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_r <= 1'b1;
      init_set_r <= '0;
      sweep_set_r <= '0;
      sweep_gap_r <= '0;
      now_r <= '0;
    end else begin
      if (init_r) begin
        init_set_r <= init_set_r + 1'b1;
        if (init_set_r == '1) init_r <= 1'b0;
      end
      if (sweep_go) begin
        sweep_set_r <= sweep_set_r + 1'b1;
        sweep_gap_r <= '0;
      end else if (!init_r) begin
        sweep_gap_r <= sweep_gap_r + 1'b1;
      end
      if (take && i_kdesc.kind != KIND_CMD) begin
        now_r <= in_now;
      end
    end
  end

  // Effective timeouts from the occupancy
  localparam logic [31:0] TIMEOUT_MAX = 32'h7fff_ffff;

  function automatic logic [31:0] saturate(logic [31:0] timeout);
    return timeout[31] ? TIMEOUT_MAX : timeout;
  endfunction

  always_comb begin
    scaled_timeout = i_cfg.ho_timeout >> step_shift_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_shift_r <= '0;
      timeout_syn_r <= '0;
      timeout_synack_r <= '0;
    end else begin
      step_shift_r <= '0;
      for (int step = 0; step < 4; step++) begin
        if (32'(occupancy_r) >= 32'(i_cfg.ho_steps[step].threshold)) begin
          step_shift_r <= i_cfg.ho_steps[step].shift;
        end
      end
      // Expiry compares in serial-number order, so timeouts saturate at half the time range
      timeout_syn_r <= saturate(scaled_timeout);
      timeout_synack_r <= saturate(
          (scaled_timeout < i_cfg.ho_synack_floor) ? i_cfg.ho_synack_floor : scaled_timeout
      );
    end
  end

  // Stage 1: read the set
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p1_op_r <= '0;
    end else begin
      p1_op_r <= in_op;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      p1_desc_r <= i_kdesc;
    end
  end

  mly_ram_1r1w #(
      .WIDTH(HO_SET_BITS),
      .DEPTH(1 << SET_W),
      .READ_LATENCY(RAM_LATENCY)
  ) u_ram (
      .i_clk  (i_clk),
      .i_we   (ram_we),
      .i_waddr(ram_waddr),
      .i_wdata(ram_wdata),
      .i_re   (p1_op_r.lookup || p1_op_r.sweep),
      .i_raddr(p1_op_r.set),
      .o_rdata(ram_rdata)
  );

  // Waiting for the read data
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int stage = 0; stage < WAITS; stage++) begin
        wait_op_r[stage] <= '0;
      end
    end else begin
      wait_op_r[0] <= p1_op_r;
      for (int stage = 1; stage < WAITS; stage++) begin
        wait_op_r[stage] <= wait_op_r[stage-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    wait_desc_r[0] <= p1_desc_r;
    for (int stage = 1; stage < WAITS; stage++) begin
      wait_desc_r[stage] <= wait_desc_r[stage-1];
    end
  end

  // Stage 2: sets written by the descriptors before the last are taken from the write registers,
  // youngest first
  always_comb begin
    p2_view = ram_rdata;
    for (int entry = HISTORY - 1; entry >= 0; entry--) begin
      if (old_valid_r[entry] && old_set_r[entry] == p2_op_r.set) begin
        p2_view = old_data_r[entry];
      end
    end
    if (w1_r.valid && w1_r.set == p2_op_r.set) begin
      p2_view = w1_r.data;
    end
    for (int w = 0; w < HO_WAYS; w++) begin
      p2_expired[w] = is_expired(
        p2_view.way[w].valid,
        p2_view.way[w].synack,
        p2_view.way[w].stamp,
        p2_limit_syn_r,
        p2_limit_synack_r
      );
      p2_match[w] = p2_view.way[w].valid && !p2_expired[w]
          && (p2_view.way[w].sig == {p2_desc_r.h1, p2_desc_r.h2});
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p2_op_r <= '0;
      p3_op_r <= '0;
    end else begin
      p2_op_r <= wait_op_r[WAITS-1];
      p3_op_r <= p2_op_r;
    end
  end

  always_ff @(posedge i_clk) begin
    p2_desc_r <= wait_desc_r[WAITS-1];
    p2_limit_syn_r <= wait_op_r[WAITS-1].now - timeout_syn_r;
    p2_limit_synack_r <= wait_op_r[WAITS-1].now - timeout_synack_r;
    p3_desc_r <= p2_desc_r;
    p3_limit_syn_r <= p2_limit_syn_r;
    p3_limit_synack_r <= p2_limit_synack_r;
    p3_set_r <= p2_view;
    p3_match_r <= p2_match;
    p3_expired_r <= p2_expired;
  end

  // Stage 3: the set written in the previous cycle is taken from the first write register
  assign p3_forward = w1_r.valid && (w1_r.set == p3_op_r.set);

  always_comb begin
    for (int w = 0; w < HO_WAYS; w++) begin
      w1_expired[w] = is_expired(
        w1_r.data.way[w].valid,
        w1_r.data.way[w].synack,
        w1_r.data.way[w].stamp,
        p3_limit_syn_r,
        p3_limit_synack_r
      );
      w1_match[w] = w1_r.data.way[w].valid && !w1_expired[w]
          && (w1_r.data.way[w].sig == {p3_desc_r.h1, p3_desc_r.h2});
    end
  end

  assign p3_view = p3_forward ? w1_r.data : p3_set_r;
  assign p3_match = p3_forward ? w1_match : p3_match_r;
  assign p3_expired = p3_forward ? w1_expired : p3_expired_r;

  mly_embr_set u_set (
      .i_set         (p3_view),
      .i_match       (p3_match),
      .i_expired     (p3_expired),
      .i_lookup      (p3_op_r.lookup),
      .i_dir         (p3_desc_r.dir),
      .i_flags       (p3_desc_r.pkt.flags),
      .i_seq         (p3_desc_r.pkt.seq),
      .i_ack_minus1  (p3_op_r.ack_minus1),
      .i_opts        (p3_desc_r.pkt.opts),
      .i_sig         ({p3_desc_r.h1, p3_desc_r.h2}),
      .i_now         (p3_op_r.now),
      .o_set         (new_set),
      .o_dirty       (new_dirty),
      .o_note        (note),
      .o_evict_syn   (evict_syn),
      .o_evict_synack(evict_synack),
      .o_promoted    (promoted),
      .o_expired     (expired_count),
      .o_added       (added),
      .o_removed     (removed)
  );

  // Annotated descriptor
  always_comb begin
    logic syn;
    logic rst;
    syn = p3_desc_r.pkt.flags.syn;
    rst = p3_desc_r.pkt.flags.rst;
    result = p3_desc_r;
    if (p3_op_r.lookup) begin
      result.ho = note;
      result.no_lookup = syn;
      result.may_insert = !syn && ((note.state == HO_DONE) || (p3_op_r.pickup && !rst));
    end else if (p3_desc_r.kind == KIND_PKT && p3_desc_r.pkt.proto == PROTO_UDP) begin
      result.may_insert = 1'b1;
    end
  end

  // Write registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w1_r.valid  <= 1'b0;
      w1_r.dirty  <= 1'b0;
      old_valid_r <= '0;
      out_valid_r <= 1'b0;
    end else begin
      w1_r.valid  <= p3_op_r.lookup || p3_op_r.sweep;
      w1_r.dirty  <= (p3_op_r.lookup || p3_op_r.sweep) && new_dirty;
      old_valid_r <= {old_valid_r[HISTORY-2:0], w1_r.valid};
      out_valid_r <= p3_op_r.desc;
    end
  end

  always_ff @(posedge i_clk) begin
    w1_r.set <= p3_op_r.set;
    w1_r.data <= new_set;
    old_set_r[0] <= w1_r.set;
    old_data_r[0] <= w1_r.data;
    for (int entry = 1; entry < HISTORY; entry++) begin
      old_set_r[entry]  <= old_set_r[entry-1];
      old_data_r[entry] <= old_data_r[entry-1];
    end
    out_desc_r <= result;
  end

  // The init walk owns the write port until every set is empty
  always_comb begin
    ram_we = w1_r.valid && w1_r.dirty;
    ram_waddr = w1_r.set;
    ram_wdata = w1_r.data;
    if (init_r) begin
      ram_we = 1'b1;
      ram_waddr = init_set_r;
      ram_wdata = '0;
      for (int w = 0; w < HO_WAYS; w++) begin
        ram_wdata.rank[w] = HO_RANK_W'(w);
      end
    end
  end

  // Occupancy and counters, one cycle behind the write registers to keep the adders off the update path
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      added_r <= '0;
      removed_r <= '0;
      expired_r <= '0;
      occupancy_r <= '0;
      pending_expired_r <= '0;
      cnt_r <= '0;
    end else begin
      cnt_r <= '0;
      added_r <= '0;
      removed_r <= '0;
      expired_r <= '0;
      if (p3_op_r.lookup || p3_op_r.sweep) begin
        added_r <= added;
        removed_r <= removed;
        expired_r <= expired_count;
        cnt_r[CNT_HO_EVICT_SYN] <= evict_syn;
        cnt_r[CNT_HO_EVICT_SYNACK] <= evict_synack;
        cnt_r[CNT_HO_PROMOTED] <= promoted;
      end
      occupancy_r <= occupancy_r + HO_OCC_W'(added_r) - HO_OCC_W'(removed_r);

      // Expiries of one set can come four at once, so they are counted out one per cycle
      cnt_r[CNT_HO_EXPIRED] <= (pending_expired_r != '0);
      pending_expired_r <= pending_expired_r + PENDING_W'(expired_r)
          - PENDING_W'(pending_expired_r != '0);
    end
  end

  assign o_occupancy = occupancy_r;
  assign o_cnt_inc   = cnt_r;

  // Output queue, sized by the admission count so it never overflows
  mly_fifo #(
      .WIDTH($bits(kdesc_t)),
      .DEPTH(FIFO_DEPTH)
  ) u_out (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(out_valid_r),
      .o_ready(fifo_ready),
      .i_data (out_desc_r),
      .o_valid(o_kdesc_valid),
      .i_ready(i_kdesc_ready),
      .o_data (o_kdesc),
      .o_count(fifo_count)
  );

`ifndef SYNTHESIS
  a_in_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_kdesc_valid && !o_kdesc_ready |=> i_kdesc_valid && $stable(
      i_kdesc
  ));
  a_fifo_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_valid_r |-> fifo_ready);
  a_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_kdesc_valid && !i_kdesc_ready |=> o_kdesc_valid && $stable(
      o_kdesc
  ));
  a_occupancy_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(occupancy_r) <= HO_ENTRIES);
  a_no_ready_in_init :
  assert property (@(posedge i_clk) init_r || !i_rst_n |-> !o_kdesc_ready);
  a_one_op :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(p1_op_r.sweep && p1_op_r.lookup));
  a_sweep_forced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !init_r && force_sweep |-> sweep_go);
  for (genvar w = 0; w < HO_WAYS; w++) begin : g_rank
    for (genvar v = w + 1; v < HO_WAYS; v++) begin : g_pair
      a_rank_permutation :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        w1_r.valid |-> w1_r.data.rank[w] != w1_r.data.rank[v]);
    end
  end
`endif

endmodule
