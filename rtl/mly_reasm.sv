// Out-of-order path shared by the four engines. Each item reads the state of its direction in the
// slot of the flow's in-flight entry and the buffer of ranges that direction holds, is decided over
// four stages and returns its records, summary, hand-back and retire on the owning engine's channel.
// Buffered bytes stay in their packet-store frames. A direction that holds ranges keeps the retire
// of the item that opened its buffer until the buffer empties, so the flow stays live meanwhile.
module mly_reasm
  import mly_pkg::*;
  import mly_reasm_pkg::*;
#(
    parameter  int unsigned BUFFERS = 16,
    localparam int unsigned BUF_W   = $clog2(BUFFERS),
    localparam int unsigned HELD_W  = 12,
    localparam int unsigned TIME_W  = 24
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the hole timeout and the time shift are used here
    input  cfg_t                       i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic     [     HELD_W-1:0] i_hold_cells,
    input  logic     [     TIME_W-1:0] i_hold_cycles,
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

  localparam int unsigned STAGES = 4;
  localparam int unsigned REQUESTERS = NUM_ENGINES + 1;
  localparam int unsigned REQ_W = $clog2(REQUESTERS);
  localparam int unsigned RES_CNT_W = $clog2(RES_DEPTH + 1);
  localparam int unsigned FLIGHT_W = $clog2(STAGES + 1);
  localparam int unsigned PENDING_W = 8;

  // Pipeline registers. The later stages read only some fields of the item.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [STAGES:1] valid_r;
  ritem_t [STAGES:1] item_r;
  logic [STAGES:1][STATE_ADDR_W-1:0] addr_r;
  /* verilator lint_on UNUSEDSIGNAL */

  // Stage 2 inputs
  logic s2_known_r;
  logic [31:0] s2_rcv_r;
  logic [OFFSET_W-1:0] s2_off_r;
  logic [5:0] s2_processed_r;
  logic [31:0] s2_rel_r;
  logic [31:0] s2_ack_rel_r;
  logic s2_buffered_r;
  logic [BUF_W-1:0] s2_buf_r;

  // Stage 3 inputs
  logic s3_known_r;
  logic [31:0] s3_rcv_r;
  logic [OFFSET_W-1:0] s3_off_r;
  logic [5:0] s3_processed_r;
  logic s3_buffered_r;
  logic [BUF_W-1:0] s3_buf_r;
  hrange_t [MAX_RANGES-1:0] s3_ranges_r;
  logic [RANGE_W-1:0] s3_count_r;
  logic [MAX_RANGES-1:0][REL_W-1:0] s3_start_rel_r;
  logic [MAX_RANGES-1:0][REL_W-1:0] s3_stop_rel_r;
  logic [REL_W-1:0] s3_piece_start_r;
  logic [REL_W-1:0] s3_piece_stop_r;
  logic s3_piece_fin_r;
  logic [FLEN_W-1:0] s3_piece_skip_r;
  logic [REL_W-1:0] s3_ack_rel_r;
  logic s3_window_drop_r;
  logic [RTIME_W-1:0] item_time;
  logic [RTIME_W-1:0] age_wait;
  logic [RTIME_W-1:0] s3_time_r;
  logic [RTIME_W-1:0] s4_time_r;

  // Stage 4 inputs
  logic s4_known_r;
  logic [31:0] s4_rcv_r;
  logic [OFFSET_W-1:0] s4_off_r;
  logic [5:0] s4_processed_r;
  logic s4_buffered_r;
  logic [BUF_W-1:0] s4_buf_r;
  logic [RANGE_W-1:0] s4_old_count_r;
  rout_t [OUTS-1:0] s4_outs_r;
  hrange_t [MAX_RANGES-1:0] s4_ranges_r;
  logic [RANGE_W-1:0] s4_count_r;
  logic [REL_W-1:0] s4_advance_r;
  logic s4_fin_r;
  logic s4_inserted_r;
  logic s4_range_drop_r;
  logic s4_quota_drop_r;
  logic [MAX_RANGES-1:0] s4_released_r;
  logic s4_allocate_r;

  // Slot state and buffers
  logic [STATES-1:0] state_valid_r;
  rstate_t state_rdata;
  logic state_we;
  rstate_t state_wdata;
  logic [BUFFERS-1:0] buf_used_r;
  logic [BUFFERS-1:0][STATE_ADDR_W-1:0] buf_owner_r;
  logic [BUFFERS-1:0][RANGE_W-1:0] buf_count_r;
  hrange_t [BUFFERS-1:0][MAX_RANGES-1:0] buf_ranges_r;
  logic [BUFFERS-1:0][TIME_W-1:0] buf_since_r;
  logic [BUFFERS-1:0][RTIME_W-1:0] buf_hole_since_r;
  flow_id_t [BUFFERS-1:0] buf_flow_id_r;
  logic [BUFFERS-1:0][15:0] buf_h2_low_r;
  logic [BUFFERS-1:0] buf_udp_r;
  logic [1:0][HELD_W-1:0] held_cells_r;
  logic [1:0][HELD_W-1:0] held_cells_next;
  logic [TIME_W-1:0] now_r;

  // Input side
  ritem_t [REQUESTERS-1:0] cand;
  logic [REQUESTERS-1:0][STATE_ADDR_W-1:0] cand_addr;
  logic [REQUESTERS-1:0] cand_valid;
  logic [REQUESTERS-1:0] hazard;
  logic [REQUESTERS-1:0] credit_ok;
  logic [REQUESTERS-1:0] request;
  logic [REQUESTERS-1:0] grant;
  logic [REQ_W-1:0] grant_index;
  logic grant_valid;
  logic take;
  logic [NUM_ENGINES-1:0] first_part;
  logic [NUM_ENGINES-1:0] other_busy;
  logic [NUM_ENGINES-1:0][STATE_ADDR_W-1:0] other_addr;
  logic [NUM_ENGINES-1:0] part_done_r;
  logic [NUM_ENGINES-1:0][FLIGHT_W-1:0] in_flight_r;
  logic [NUM_ENGINES-1:0][RES_CNT_W-1:0] res_count;
  logic abandon_valid_r;
  logic [STATE_ADDR_W-1:0] abandon_addr_r;
  logic [BUF_W-1:0] scan_r;

  // Stage 3 decision
  rout_t [OUTS-1:0] range_outs;
  hrange_t [MAX_RANGES-1:0] range_new;
  logic [RANGE_W-1:0] range_count;
  logic [REL_W-1:0] range_advance;
  logic range_fin;
  logic range_inserted;
  logic range_drop;
  logic quota_drop;
  logic [MAX_RANGES-1:0] range_released;
  logic can_insert;
  logic gap_through;
  logic [BUF_W-1:0] free_buf;
  logic free_buf_valid;
  hrange_t new_range;

  // Output side
  logic [NUM_ENGINES-1:0] fresh_seen_r;
  logic [NUM_ENGINES-1:0] res_done;
  logic [NUM_ENGINES-1:0] res_push;
  rres_t result;
  logic result_empty;
  logic buffer_freed;
  cnt_inc_t cnt_nxt;
  logic [PENDING_W-1:0] gaps_pending_r;
  logic [$clog2(OUTS+1)-1:0] gaps_now;
  logic drain_done_r;
  logic [SLOT_W-1:0] drain_slot_r;
  logic drain_take;

  // Candidates: the four engines and one abandon of a buffer held too long
  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_cand
    // The first part of a two-part item goes before the part that carries the retire, which may
    // be the flow's last reference
    assign other_addr[engine] = {ENGINE_W'(engine), i_rseg[engine].ecell, !i_rseg[engine].rdir};
    always_comb begin
      other_busy[engine] = (valid_r[1] && addr_r[1] == other_addr[engine]) ||
          (valid_r[2] && addr_r[2] == other_addr[engine]) ||
          (valid_r[3] && addr_r[3] == other_addr[engine]) ||
          (valid_r[4] && addr_r[4] == other_addr[engine]);
      for (int b = 0; b < BUFFERS; b++) begin
        other_busy[engine] = other_busy[engine] || (buf_used_r[b] && buf_owner_r[b] == other_addr[engine]);
      end
    end
    assign first_part[engine] = !part_done_r[engine] && two_parts(
        i_rseg[engine], other_busy[engine]
    );
    assign cand[engine] = take_item(i_rseg[engine], ENGINE_W'(engine), first_part[engine]);
    assign cand_valid[engine] = i_rseg_valid[engine];
    assign credit_ok[engine] = 32'(res_count[engine]) + 32'(in_flight_r[engine]) < RES_DEPTH;
  end

  always_comb begin
    cand[NUM_ENGINES] = '0;
    cand[NUM_ENGINES].kind = KIND_ABANDON;
    cand[NUM_ENGINES].internal = 1'b1;
    cand[NUM_ENGINES].engine = abandon_addr_r[STATE_ADDR_W-1-:ENGINE_W];
    cand[NUM_ENGINES].ecell = abandon_addr_r[ECELL_W:1];
    cand[NUM_ENGINES].cdir = abandon_addr_r[0];
    cand[NUM_ENGINES].rdir = abandon_addr_r[0];
    cand_valid[NUM_ENGINES] = abandon_valid_r;
    credit_ok[NUM_ENGINES] = 32'(res_count[cand[NUM_ENGINES].engine]) +
        32'(in_flight_r[cand[NUM_ENGINES].engine]) < RES_DEPTH;
  end

  for (genvar source = 0; source < REQUESTERS; source++) begin : g_request
    assign cand_addr[source] = {cand[source].engine, cand[source].ecell, cand[source].cdir};
    assign hazard[source] = (valid_r[1] && addr_r[1] == cand_addr[source]) ||
        (valid_r[2] && addr_r[2] == cand_addr[source]) ||
        (valid_r[3] && addr_r[3] == cand_addr[source]) ||
        (valid_r[4] && addr_r[4] == cand_addr[source]);
    assign request[source] = cand_valid[source] && !hazard[source] && credit_ok[source];
  end

  mly_rr_arb #(
      .N(REQUESTERS)
  ) u_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (request),
      .i_advance(take),
      .o_grant  (grant),
      .o_index  (grant_index),
      .o_valid  (grant_valid)
  );

  assign take = i_rst_n && grant_valid;

  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_ready
    assign o_rseg_ready[engine] = i_rst_n && grant[engine] && !first_part[engine];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        part_done_r[engine] <= 1'b0;
      end else if (take && grant[engine]) begin
        part_done_r[engine] <= first_part[engine];
      end
    end
  end

  // Items of each engine between acceptance and the last stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_flight_r <= '0;
    end else begin
      for (int engine = 0; engine < NUM_ENGINES; engine++) begin
        in_flight_r[engine] <= in_flight_r[engine] +
            FLIGHT_W'(take && cand[grant_index].engine == ENGINE_W'(engine)) -
            FLIGHT_W'(res_done[engine]);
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
      .i_waddr(addr_r[4]),
      .i_wdata(state_wdata),
      .i_re   (take),
      .i_raddr(cand_addr[grant_index]),
      .o_rdata(state_rdata)
  );

  // Stage 1: which position to trust, and the buffer of the direction
  always_ff @(posedge i_clk) begin
    logic own;
    logic [31:0] rcv;
    logic [OFFSET_W-1:0] off;
    logic known;
    logic [BUF_W-1:0] index;
    logic hit;
    own = state_valid_r[addr_r[1]] &&
        (state_rdata.flow_id == item_r[1].flow_id || item_r[1].internal);
    rcv = item_r[1].pos.rcv_nxt;
    off = {item_r[1].pos.wrap, item_r[1].pos.rcv_nxt - item_r[1].pos.isn - 32'd1};
    known = item_r[1].kind == KIND_DATA;
    // Only a data segment brings a position of its own; the other kinds trust the state kept here
    if (own && !item_r[1].fresh) begin
      known = 1'b1;
      if (item_r[1].kind != KIND_DATA || !seq_before(
              state_rdata.rcv_nxt, item_r[1].pos.rcv_nxt
          )) begin
        rcv = state_rdata.rcv_nxt;
        off = state_rdata.offset;
      end
    end
    index = '0;
    hit   = 1'b0;
    for (int b = 0; b < BUFFERS; b++) begin
      if (buf_used_r[b] && buf_owner_r[b] == addr_r[1]) begin
        index = BUF_W'(b);
        hit   = 1'b1;
      end
    end
    s2_known_r <= known && item_r[1].kind != KIND_RETIRE_ONLY;
    s2_rcv_r   <= rcv;
    s2_off_r   <= off;
    if (own && !item_r[1].fresh) begin
      s2_processed_r <= state_rdata.processed + 6'(item_r[1].counted);
    end else begin
      s2_processed_r <= 6'd1;
    end
    s2_rel_r <= item_r[1].seq - rcv;
    s2_ack_rel_r <= item_r[1].ack - rcv;
    s2_buffered_r <= hit && own && !item_r[1].fresh;
    s2_buf_r <= index;
  end

  assign item_time = RTIME_W'(item_r[2].ts >> i_cfg.time_shift);
  assign age_wait  = item_time - buf_hole_since_r[s2_buf_r];

  // Stage 2: the buffered ranges and the segment, rebased to rcv_nxt. Positions are clamped to the
  // window, so only their low bits are kept.
  /* verilator lint_off UNUSEDSIGNAL */
  always_ff @(posedge i_clk) begin
    logic [31:0] seg_end;
    logic [31:0] start_rel;
    logic [31:0] stop_rel;
    logic negative;
    s3_known_r <= s2_known_r;
    s3_time_r <= item_time;
    s3_rcv_r <= s2_rcv_r;
    s3_off_r <= s2_off_r;
    s3_processed_r <= s2_processed_r;
    s3_buffered_r <= s2_buffered_r;
    s3_buf_r <= s2_buf_r;
    s3_ranges_r <= buf_ranges_r[s2_buf_r];
    s3_count_r <= s2_buffered_r ? buf_count_r[s2_buf_r] : '0;
    for (int i = 0; i < MAX_RANGES; i++) begin
      s3_start_rel_r[i] <= REL_W'(buf_ranges_r[s2_buf_r][i].start - s2_rcv_r);
      s3_stop_rel_r[i]  <= REL_W'(buf_ranges_r[s2_buf_r][i].stop - s2_rcv_r);
    end
    seg_end  = s2_rel_r + 32'(item_r[2].len);
    negative = s2_rel_r[31];
    if (negative) begin
      start_rel = '0;
    end else if (s2_rel_r > WINDOW) begin
      start_rel = WINDOW;
    end else begin
      start_rel = s2_rel_r;
    end
    if (seg_end[31]) begin
      stop_rel = '0;
    end else if (seg_end > WINDOW) begin
      stop_rel = WINDOW;
    end else begin
      stop_rel = seg_end;
    end
    s3_piece_start_r <= REL_W'(start_rel);
    s3_piece_stop_r  <= REL_W'(stop_rel);
    s3_piece_fin_r   <= item_r[2].fin && !seg_end[31] && seg_end <= WINDOW;
    s3_piece_skip_r  <= negative ? FLEN_W'(32'd0 - s2_rel_r) : '0;
    s3_window_drop_r <= item_r[2].kind == KIND_DATA && !seg_end[31] && seg_end > WINDOW;
    // An age check past the hole timeout abandons the lowest hole, as an acknowledgment of its first
    // byte would
    if (item_r[2].kind == KIND_AGE) begin
      s3_ack_rel_r <= REL_W'(s2_buffered_r && !age_wait[31] && age_wait > i_cfg.hole_timeout);
    end else if (s2_ack_rel_r[31]) begin
      s3_ack_rel_r <= '0;
    end else if (s2_ack_rel_r > WINDOW) begin
      s3_ack_rel_r <= REL_W'(WINDOW + 1);
    end else begin
      s3_ack_rel_r <= REL_W'(s2_ack_rel_r);
    end
  end
  /* verilator lint_on UNUSEDSIGNAL */

  // Stage 3: the range decision, with room for a new range checked against the last stage
  always_comb begin
    logic [BUFFERS-1:0] free_mask;
    logic [ HELD_W-1:0] held;
    // The item in the last stage is counted as done, so the decision follows the item order
    free_mask = ~buf_used_r;
    if (valid_r[4] && s4_allocate_r) begin
      free_mask[s4_buf_r] = 1'b0;
    end
    if (valid_r[4] && buffer_freed) begin
      free_mask[s4_buf_r] = 1'b1;
    end
    free_buf = '0;
    free_buf_valid = 1'b0;
    for (int b = BUFFERS - 1; b >= 0; b--) begin
      if (free_mask[b]) begin
        free_buf = BUF_W'(b);
        free_buf_valid = 1'b1;
      end
    end
    held = held_cells_next[item_r[3].bank] + HELD_W'(item_r[3].cells);
    can_insert = held <= i_hold_cells && (s3_buffered_r || free_buf_valid);
    gap_through = !s3_buffered_r && !can_insert;

    new_range = '0;
    new_range.bank = item_r[3].bank;
    new_range.cells = item_r[3].cells;
    new_range.store_cell = item_r[3].store_cell;
    new_range.byte_offset = item_r[3].pl_offset;
    new_range.ts = item_r[3].ts;
  end

  mly_reasm_range u_range (
      .i_kind       (s3_known_r ? item_r[3].kind : KIND_RETIRE_ONLY),
      .i_ranges     (s3_ranges_r),
      .i_count      (s3_count_r),
      .i_start_rel  (s3_start_rel_r),
      .i_stop_rel   (s3_stop_rel_r),
      .i_piece_start(s3_piece_start_r),
      .i_piece_stop (s3_piece_stop_r),
      .i_piece_fin  (s3_piece_fin_r),
      .i_piece_skip (s3_piece_skip_r),
      .i_ack_rel    (s3_ack_rel_r),
      .i_can_insert (can_insert),
      .i_gap_through(gap_through),
      .i_rcv_nxt    (s3_rcv_r),
      .i_rcv_offset (s3_off_r),
      .i_new        (new_range),
      .o_outs       (range_outs),
      .o_ranges     (range_new),
      .o_count      (range_count),
      .o_advance    (range_advance),
      .o_fin        (range_fin),
      .o_inserted   (range_inserted),
      .o_range_drop (range_drop),
      .o_quota_drop (quota_drop),
      .o_released   (range_released)
  );

  always_ff @(posedge i_clk) begin
    s4_known_r <= s3_known_r;
    s4_time_r <= s3_time_r;
    s4_rcv_r <= s3_rcv_r;
    s4_off_r <= s3_off_r;
    s4_processed_r <= s3_processed_r;
    s4_buffered_r <= s3_buffered_r;
    s4_buf_r <= s3_buffered_r ? s3_buf_r : free_buf;
    s4_old_count_r <= s3_count_r;
    s4_outs_r <= range_outs;
    s4_ranges_r <= range_new;
    s4_count_r <= range_count;
    s4_advance_r <= range_advance;
    s4_fin_r <= range_fin;
    s4_inserted_r <= range_inserted;
    s4_range_drop_r <= range_drop;
    s4_quota_drop_r <= quota_drop || s3_window_drop_r;
    s4_released_r <= range_released;
    s4_allocate_r <= range_inserted && !s3_buffered_r;
  end

  // Stage 4: result for the engine and the new state
  always_comb begin
    logic [OFFSET_W-1:0] off_new;
    logic frame_used;
    logic changed;
    off_new = s4_off_r + OFFSET_W'(s4_advance_r);
    frame_used = (s4_outs_r[0].valid && s4_outs_r[0].len != '0) || s4_inserted_r;
    changed = s4_advance_r != '0 || s4_inserted_r;
    buffer_freed = s4_buffered_r && s4_old_count_r != '0 && s4_count_r == '0;

    result = '0;
    result.ecell = item_r[4].ecell;
    result.dir = item_r[4].cdir;
    result.rdir = item_r[4].cdir;
    result.flow_id = item_r[4].flow_id;
    result.h2_low = item_r[4].h2_low;
    result.udp = item_r[4].udp;
    // The internal abandon item knows its flow only from the buffer
    if (item_r[4].internal) begin
      result.flow_id = buf_flow_id_r[s4_buf_r];
      result.h2_low = buf_h2_low_r[s4_buf_r];
      result.udp = buf_udp_r[s4_buf_r];
    end
    result.ts = item_r[4].ts;
    result.outs = s4_outs_r;
    result.status_valid = s4_known_r && (item_r[4].counted || changed);
    result.handback_valid = result.status_valid && s4_count_r == '0 &&
        (fresh_seen_r[item_r[4].engine] || item_r[4].fresh);
    result.rcv_nxt = s4_rcv_r + 32'(s4_advance_r);
    result.wrap = off_new[OFFSET_W-1:32];
    result.processed = s4_processed_r;
    result.range_count = s4_count_r;
    result.hole_end = s4_ranges_r[0].start;
    result.fin = s4_fin_r;
    for (int k = 0; k < OUTS; k++) begin
      result.anomalies[ANOM_GAP] = result.anomalies[ANOM_GAP] ||
          (s4_outs_r[k].valid && s4_outs_r[k].gap != '0);
    end
    result.anomalies[ANOM_QUOTA] = s4_range_drop_r || s4_quota_drop_r;
    result.range_retire = s4_released_r;
    result.retire = item_r[4].retire && !s4_inserted_r;
    result.free_frame = item_r[4].counted && !frame_used;
    result.store_cell = item_r[4].store_cell;
    result_empty = !result.status_valid && !result.retire &&
        !result.outs[0].valid && s4_released_r == '0;

    state_we = valid_r[4] && s4_known_r;
    state_wdata = '{
        flow_id: result.flow_id,
        rcv_nxt: result.rcv_nxt,
        offset: off_new,
        processed: s4_processed_r
    };
  end

  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_ret
    assign res_done[engine] = valid_r[4] && item_r[4].engine == ENGINE_W'(engine);
    assign res_push[engine] = res_done[engine] && !result_empty;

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

  // Pipeline advance, never stalled because every item has room in its result queue
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-1:1], take};
    end
  end

  always_ff @(posedge i_clk) begin
    item_r[1] <= cand[grant_index];
    addr_r[1] <= cand_addr[grant_index];
    for (int stage = 2; stage <= STAGES; stage++) begin
      item_r[stage] <= item_r[stage-1];
      addr_r[stage] <= addr_r[stage-1];
    end
  end

  // Hand-backs wait until the engine has marked a fresh segment. An engine that never marks them
  // keeps its directions on this path, which is slower but exact, because a hand-back whose count
  // matched by chance would let in-order data overtake items still queued here.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fresh_seen_r <= '0;
    end else if (valid_r[4] && item_r[4].fresh) begin
      fresh_seen_r[item_r[4].engine] <= 1'b1;
    end
  end

  // Buffers and the frame cells they hold
  always_comb begin
    held_cells_next = held_cells_r;
    if (valid_r[4]) begin
      if (s4_inserted_r) begin
        held_cells_next[item_r[4].bank] = held_cells_next[item_r[4].bank] +
            HELD_W'(item_r[4].cells);
      end
      for (int i = 0; i < MAX_RANGES; i++) begin
        if (s4_released_r[i]) begin
          held_cells_next[buf_ranges_r[s4_buf_r][i].bank] =
              held_cells_next[buf_ranges_r[s4_buf_r][i].bank] -
              HELD_W'(buf_ranges_r[s4_buf_r][i].cells);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      buf_used_r   <= '0;
      held_cells_r <= '0;
    end else if (valid_r[4]) begin
      held_cells_r <= held_cells_next;
      if (s4_allocate_r) begin
        buf_used_r[s4_buf_r] <= 1'b1;
      end else if (buffer_freed) begin
        buf_used_r[s4_buf_r] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid_r[4] && (s4_allocate_r || s4_buffered_r)) begin
      buf_ranges_r[s4_buf_r] <= s4_ranges_r;
      buf_count_r[s4_buf_r]  <= s4_count_r;
      if (s4_allocate_r) begin
        buf_owner_r[s4_buf_r] <= addr_r[4];
        buf_flow_id_r[s4_buf_r] <= item_r[4].flow_id;
        buf_h2_low_r[s4_buf_r] <= item_r[4].h2_low;
        buf_udp_r[s4_buf_r] <= item_r[4].udp;
      end
      if (s4_allocate_r || s4_released_r != '0) begin
        buf_since_r[s4_buf_r] <= now_r;
      end
      if (s4_allocate_r || (item_r[4].kind == KIND_AGE && s4_released_r != '0)) begin
        buf_hole_since_r[s4_buf_r] <= s4_time_r;
      end
    end
  end

  // Hold limit: one buffer is looked at per cycle, and one held too long is abandoned whole
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      now_r <= '0;
      scan_r <= '0;
      abandon_valid_r <= 1'b0;
      abandon_addr_r <= '0;
    end else begin
      now_r <= now_r + 1'b1;
      if (abandon_valid_r) begin
        if (take && grant[NUM_ENGINES]) begin
          abandon_valid_r <= 1'b0;
        end
      end else begin
        scan_r <= scan_r + 1'b1;
        if (buf_used_r[scan_r] && now_r - buf_since_r[scan_r] > i_hold_cycles) begin
          abandon_valid_r <= 1'b1;
          abandon_addr_r  <= buf_owner_r[scan_r];
        end
      end
    end
  end

  // Valid bits of the slot state, cleared when the in-flight entry drains
  assign drain_take = i_drain_valid && o_drain_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_valid_r <= '0;
    end else begin
      if (state_we) begin
        state_valid_r[addr_r[4]] <= 1'b1;
      end
      if (drain_take) begin
        state_valid_r[{i_drain_slot, 1'b0}] <= 1'b0;
        state_valid_r[{i_drain_slot, 1'b1}] <= 1'b0;
      end
    end
  end

  // Drain answer. A slot that holds ranges keeps a retire, so it never drains, and every drain is
  // answered at once.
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

  // Counters. Gap records of one item are counted one per cycle.
  always_comb begin
    gaps_now = '0;
    for (int k = 0; k < OUTS; k++) begin
      gaps_now = gaps_now +
          $bits(gaps_now)'(valid_r[4] && s4_outs_r[k].valid && s4_outs_r[k].gap != '0);
    end
    cnt_nxt = '0;
    cnt_nxt[CNT_GAP_RECORDS] = gaps_pending_r != '0;
    cnt_nxt[CNT_RANGE_DROP] = valid_r[4] && s4_range_drop_r;
    cnt_nxt[CNT_QUOTA_DROP] = valid_r[4] && s4_quota_drop_r;
    cnt_nxt[CNT_HOLE_EXPIRED] = valid_r[4] && item_r[4].kind == KIND_AGE && s4_released_r != '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_cnt_inc <= '0;
      gaps_pending_r <= '0;
    end else begin
      o_cnt_inc <= cnt_nxt;
      gaps_pending_r <= gaps_pending_r + PENDING_W'(gaps_now) - PENDING_W'(gaps_pending_r != '0);
    end
  end

`ifndef SYNTHESIS
  // Assertions
  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_rseg_ready))
  else $error("mly_reasm: more than one engine taken in a cycle");
  a_no_hazard :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |-> !hazard[grant_index])
  else $error("mly_reasm: item taken while its direction is in the pipeline");
  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_flight_check
    a_flight_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      res_done[engine] |-> in_flight_r[engine] != '0)
    else $error("mly_reasm: result of engine %0d without an item in flight", engine);
  end
  a_drain_done_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_drain_done_valid && !i_drain_done_ready |=> o_drain_done_valid && $stable(
      o_drain_done_slot
  ))
  else $error("mly_reasm: drain answer changed while waiting");
  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    valid_r[4] |-> s4_count_r <= RANGE_W'(MAX_RANGES))
  else $error("mly_reasm: more than eight ranges");
  a_buffer_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    valid_r[4] && s4_allocate_r |-> !buf_used_r[s4_buf_r])
  else $error("mly_reasm: buffer taken twice");
  a_held_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    valid_r[4] && s4_inserted_r |-> held_cells_next[item_r[4].bank] <= i_hold_cells)
  else $error("mly_reasm: more frame cells held than allowed");
  a_gaps_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) gaps_pending_r != '1)
  else $error("mly_reasm: gap count backlog overflow");
`endif

endmodule
