// Overlap compare of the out-of-order path. A data segment whose bytes overlap buffered ranges is
// parked here by its first pass. Its overlapping bytes, cut at slice ends, are compared with their
// blocks, and for a hole filler under last-wins they are then written over the buffered ones. The
// segment then goes through the pipeline again, and its last pass reads the outcome here and sends
// one conflict event when bytes differed.
module mly_reasm_cmp
  import mly_pkg::*;
  import mly_reasm_pkg::*;
#(
    parameter  int unsigned DEPTH  = 8,
    parameter  int unsigned READS  = 8,
    parameter  int unsigned WRITES = 8,
    localparam int unsigned IDX_W  = $clog2(DEPTH),
    localparam int unsigned CNT_W  = $clog2(2 * DEPTH + 1)
) (
    input  logic                                           i_clk,
    input  logic                                           i_rst_n,
    // Stage 2 looks up the outcome of a compare already made, and stage 3 decides whether the item
    // goes to the compare, from the overlaps and lines that stage 2 worked out
    input  logic      [STATE_ADDR_W-1:0]                   i_s2_addr,
    input  logic                                           i_s3_data,
    input  logic                                           i_s3_overlap,
    input  logic      [  MAX_RANGES-1:0][ CMP_LINES_W-1:0] i_s3_lines,
    output logic                                           o_s3_compare,
    output logic                                           o_s3_skip,
    output logic                                           o_s3_differ,
    // Stage 4: a segment parked, or the last pass of a segment after its compare
    input  logic                                           i_push,
    input  ritem_t                                         i_push_item,
    input  logic      [STATE_ADDR_W-1:0]                   i_push_addr,
    input  copy_job_t                                      i_push_job,
    input  logic      [    OFFSET_W-1:0]                   i_push_offset,
    input  logic                                           i_finish,
    input  logic                                           i_finish_kept,
    output logic                                           o_conflict,
    output logic      [       CNT_W-1:0]                   o_jobs,
    output logic      [       DEPTH-1:0]                   o_lock_valid,
    output logic      [       DEPTH-1:0][STATE_ADDR_W-1:0] o_lock_addr,
    // Segment buffer
    output logic                                           o_rq_valid,
    input  logic                                           i_rq_ready,
    output sb_req_t                                        o_rq,
    input  logic                                           i_cmp_valid,
    input  logic                                           i_wr_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the status and the differing bytes of an answer are read
    input  sb_rsp_t                                        i_rs,
    /* verilator lint_on UNUSEDSIGNAL */
    // Second pass
    output logic                                           o_cand_valid,
    output ritem_t                                         o_cand,
    output logic      [STATE_ADDR_W-1:0]                   o_cand_addr,
    input  logic                                           i_cand_take,
    // Conflict events
    output logic                                           o_evt_valid,
    input  logic                                           i_evt_ready,
    output event_t                                         o_evt
);

  localparam int unsigned WALKERS = 2;
  localparam int unsigned WALK_CMP = 0;
  localparam int unsigned WALK_WR = 1;
  localparam int unsigned PEND_W = 8;

  typedef enum logic [1:0] {
    E_FREE,
    E_BUSY,
    E_OFFER,
    E_HOLD
  } entry_e;

  typedef struct packed {
    logic [IDX_W-1:0] entry;
    logic [REL_W-1:0] rel;
  } read_t;

  typedef struct packed {
    logic [IDX_W-1:0] entry;
    logic [SLOT_BITS-1:0] slot;
  } write_t;

  // Where a walk stands: inside a range it asks for the bytes up to the range end, the slice end
  // or the end of the segment, and between ranges it jumps to the next range
  typedef struct packed {
    logic in_range;
    logic [REL_W-1:0] piece_end;
    logic [REL_W-1:0] next;
    logic [15:0] stream_low;
  } step_t;

  // The walk reads the geometry of the job only
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic step_t walk_step(copy_job_t job, logic [REL_W-1:0] cursor);
    step_t st;
    logic [REL_W-1:0] slice_end;
    st.in_range = 1'b0;
    st.piece_end = job.stop;
    st.next = job.stop;
    st.stream_low = job.base + 16'(cursor);
    slice_end = cursor + REL_W'(SLICE_BYTES) - REL_W'(st.stream_low[7:0]);
    for (int i = 0; i < MAX_RANGES; i++) begin
      if (job.valid[i] && job.start_rel[i] <= cursor && cursor < job.stop_rel[i]) begin
        st.in_range = 1'b1;
        if (job.stop_rel[i] < st.piece_end) begin
          st.piece_end = job.stop_rel[i];
        end
      end
      if (job.valid[i] && job.start_rel[i] > cursor && job.start_rel[i] < st.next) begin
        st.next = job.start_rel[i];
      end
    end
    if (slice_end < st.piece_end) begin
      st.piece_end = slice_end;
    end
    return st;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Entries
  entry_e [DEPTH-1:0] state_r;
  ritem_t [DEPTH-1:0] item_r;
  logic [DEPTH-1:0][STATE_ADDR_W-1:0] addr_r;
  copy_job_t [DEPTH-1:0] job_r;
  logic [DEPTH-1:0][OFFSET_W-1:0] offset_r;
  logic [DEPTH-1:0] walked_r;
  logic [DEPTH-1:0] written_r;
  logic [DEPTH-1:0][PEND_W-1:0] reads_r;
  logic [DEPTH-1:0][PEND_W-1:0] writes_r;
  logic [DEPTH-1:0] any_r;
  logic [DEPTH-1:0] err_r;
  logic [DEPTH-1:0][REL_W-1:0] first_r;
  logic [DEPTH-1:0][REL_W-1:0] last_r;
  logic [DEPTH-1:0][SLICES-1:0] bad_r;

  logic [IDX_W-1:0] free_idx;
  logic free_valid;
  logic [IDX_W-1:0] offer_idx;
  logic offer_valid;
  logic push_write;

  // Stages 2 and 3. The entry of a segment that comes back from its compare holds from the cycle
  // it is taken until its last pass leaves stage 4, so it is found a stage early.
  logic s3_hit_r;
  logic [IDX_W-1:0] s3_idx_r;
  logic s4_hit_r;
  logic [IDX_W-1:0] s4_idx_r;

  always_ff @(posedge i_clk) begin
    s3_hit_r <= 1'b0;
    s3_idx_r <= '0;
    for (int e = 0; e < DEPTH; e++) begin
      if (state_r[e] == E_HOLD && addr_r[e] == i_s2_addr) begin
        s3_hit_r <= 1'b1;
        s3_idx_r <= IDX_W'(e);
      end
    end
  end

  // Compare share of the segment port: a token every second cycle, at most 64, and a compare takes
  // one per line it reads when it is decided. A segment that finds too few is not compared and is
  // handled as if its bytes were equal.
  localparam int unsigned TOKENS = 64;
  localparam int unsigned TOKEN_W = $clog2(TOKENS + 1);

  if (TOKEN_W + 1 != CMP_LINES_W) begin : g_bad_lines
    $error("mly_reasm_cmp: line counts must be one bit wider than the tokens");
  end

  logic [TOKEN_W-1:0] tokens_r;
  logic tick_r;
  logic [TOKEN_W:0] s3_lines;
  logic s3_want;

  always_comb begin
    s3_lines = '0;
    for (int i = 0; i < MAX_RANGES; i++) begin
      s3_lines = s3_lines + i_s3_lines[i];
    end
  end

  assign s3_want = i_s3_data && i_s3_overlap && !s3_hit_r;
  assign o_s3_compare = s3_want && (TOKEN_W + 1)'(tokens_r) >= s3_lines;
  assign o_s3_skip = s3_want && !o_s3_compare;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tokens_r <= TOKEN_W'(TOKENS);
      tick_r   <= 1'b0;
    end else begin
      logic [TOKEN_W:0] next;
      tick_r <= !tick_r;
      next = (TOKEN_W + 1)'(tokens_r) + (TOKEN_W + 1)'(tick_r && 32'(tokens_r) < TOKENS);
      if (o_s3_compare) begin
        next = next - s3_lines;
      end
      tokens_r <= TOKEN_W'(next);
    end
  end
  assign o_s3_differ = s3_hit_r && any_r[s3_idx_r] && !err_r[s3_idx_r];

  always_ff @(posedge i_clk) begin
    s4_hit_r <= s3_hit_r;
    s4_idx_r <= s3_idx_r;
  end

  // Stage 4: the last pass sends the event unless its segment was dropped after all
  logic finish_hit;

  assign finish_hit = i_finish && s4_hit_r;
  assign o_conflict = finish_hit && i_finish_kept && any_r[s4_idx_r] && !err_r[s4_idx_r];

  // Entry choice
  always_comb begin
    free_idx = '0;
    free_valid = 1'b0;
    offer_idx = '0;
    offer_valid = 1'b0;
    for (int e = DEPTH - 1; e >= 0; e--) begin
      if (state_r[e] == E_FREE) begin
        free_idx   = IDX_W'(e);
        free_valid = 1'b1;
      end
      if (state_r[e] == E_OFFER) begin
        offer_idx   = IDX_W'(e);
        offer_valid = 1'b1;
      end
    end
  end

  // A hole filler under last-wins takes the new bytes from its blocks on the last pass, so they are
  // written there first
  assign push_write = i_push_item.last_wins && i_push_job.start == '0;

  // Walk order: compares in the order segments were parked, and writes in the same order
  logic [WALKERS-1:0] order_push;
  logic [WALKERS-1:0] order_valid;
  logic [WALKERS-1:0] order_pop;
  logic [WALKERS-1:0][IDX_W-1:0] order_head;

  assign order_push[WALK_CMP] = i_push;
  assign order_push[WALK_WR]  = i_push && push_write;

  for (genvar w = 0; w < WALKERS; w++) begin : g_order
    mly_fifo #(
        .WIDTH(IDX_W),
        .DEPTH(DEPTH)
    ) u_order (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(order_push[w]),
        .o_ready(),
        .i_data (free_idx),
        .o_valid(order_valid[w]),
        .i_ready(order_pop[w]),
        .o_data (order_head[w]),
        .o_count()
    );
  end

  // Walkers over the pieces of the head segment
  logic [WALKERS-1:0] cursor_valid_r;
  logic [WALKERS-1:0][REL_W-1:0] cursor_r;
  logic [WALKERS-1:0] ready_to_walk;
  logic [WALKERS-1:0] want;
  logic [WALKERS-1:0] walk_done;
  logic [WALKERS-1:0] fire;
  logic [WALKERS-1:0] room;
  step_t [WALKERS-1:0] step;
  copy_job_t [WALKERS-1:0] head_job_r;
  logic sel_r;
  logic hold_r;
  logic sel;

  logic read_push;
  logic read_room;
  read_t read_in;
  read_t read_head;
  logic write_push;
  logic write_room;
  write_t write_in;
  write_t write_head;

  assign room[WALK_CMP] = read_room;
  assign room[WALK_WR] = write_room;

  // Writes wait until every compare of their segment is answered, because a read does not hold
  // off a later write of its lines in mly_sbuf
  assign ready_to_walk[WALK_CMP] = order_valid[WALK_CMP];
  assign ready_to_walk[WALK_WR] = order_valid[WALK_WR] && walked_r[order_head[WALK_WR]] &&
      reads_r[order_head[WALK_WR]] == '0;

  for (genvar w = 0; w < WALKERS; w++) begin : g_walk
    assign step[w] = walk_step(head_job_r[w], cursor_r[w]);
    assign want[w] = ready_to_walk[w] && cursor_valid_r[w] && cursor_r[w] < head_job_r[w].stop &&
        step[w].in_range && room[w];
    assign walk_done[w] = ready_to_walk[w] && cursor_valid_r[w] &&
        (cursor_r[w] >= head_job_r[w].stop || (fire[w] && step[w].piece_end >= head_job_r[w].stop));
    assign order_pop[w] = walk_done[w];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        cursor_valid_r[w] <= 1'b0;
        cursor_r[w] <= '0;
      end else if (walk_done[w]) begin
        cursor_valid_r[w] <= 1'b0;
      end else if (ready_to_walk[w] && !cursor_valid_r[w]) begin
        cursor_valid_r[w] <= 1'b1;
        cursor_r[w] <= job_r[order_head[w]].start;
      end else if (fire[w]) begin
        cursor_r[w] <= step[w].piece_end;
      end else if (ready_to_walk[w] && !step[w].in_range) begin
        cursor_r[w] <= step[w].next;
      end
    end

    // The job of the head segment is copied as its walk starts, so the requests and the walk
    // do not wait for the selection among the entries
    always_ff @(posedge i_clk) begin
      if (ready_to_walk[w] && !cursor_valid_r[w]) begin
        head_job_r[w] <= job_r[order_head[w]];
      end
    end
  end

  // One request port: writes first, and a request offered stays until it is taken
  assign sel = hold_r ? sel_r : want[WALK_WR];
  assign o_rq_valid = i_rst_n && want[sel];
  assign fire[WALK_CMP] = o_rq_valid && i_rq_ready && !sel;
  assign fire[WALK_WR] = o_rq_valid && i_rq_ready && sel;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_r <= 1'b0;
      sel_r  <= 1'b0;
    end else begin
      hold_r <= o_rq_valid && !i_rq_ready;
      sel_r  <= sel;
    end
  end

  always_comb begin
    logic [SLOT_BITS-1:0] slice;
    slice = step[sel].stream_low[8+:SLOT_BITS];
    o_rq = '0;
    o_rq.op = sel ? SB_WRITE_PS : SB_COMPARE;
    o_rq.tag = {TAG_OVERLAP, (SB_TAG_W - 2)'(order_head[sel])};
    o_rq.block = head_job_r[sel].blocks[JOB_SLICE_W'(slice-head_job_r[sel].first_slice)];
    o_rq.offset = step[sel].stream_low[7:0];
    o_rq.len = (BOFF_W + 1)'(step[sel].piece_end - cursor_r[sel]);
    o_rq.store_cell = head_job_r[sel].store_cell;
    o_rq.byte_offset = head_job_r[sel].byte_base + FLEN_W'(cursor_r[sel] - head_job_r[sel].start);
  end

  // Pieces waiting for their answers, in issue order
  assign read_push = fire[WALK_CMP];
  assign read_in.entry = order_head[WALK_CMP];
  assign read_in.rel = cursor_r[WALK_CMP];
  assign write_push = fire[WALK_WR];
  assign write_in.entry = order_head[WALK_WR];
  assign write_in.slot = step[WALK_WR].stream_low[8+:SLOT_BITS];

  mly_fifo #(
      .WIDTH($bits(read_t)),
      .DEPTH(READS)
  ) u_reads (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(read_push),
      .o_ready(read_room),
      .i_data (read_in),
      .o_valid(),
      .i_ready(i_cmp_valid),
      .o_data (read_head),
      .o_count()
  );

  mly_fifo #(
      .WIDTH($bits(write_t)),
      .DEPTH(WRITES)
  ) u_writes (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(write_push),
      .o_ready(write_room),
      .i_data (write_in),
      .o_valid(),
      .i_ready(i_wr_valid),
      .o_data (write_head),
      .o_count()
  );


  // Entry state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int e = 0; e < DEPTH; e++) begin
        state_r[e] <= E_FREE;
      end
      walked_r <= '0;
      written_r <= '0;
      reads_r <= '0;
      writes_r <= '0;
      any_r <= '0;
      err_r <= '0;
    end else begin
      for (int e = 0; e < DEPTH; e++) begin
        logic [IDX_W-1:0] idx;
        idx = IDX_W'(e);
        reads_r[e] <= reads_r[e] + PEND_W'(fire[WALK_CMP] && order_head[WALK_CMP] == idx) -
            PEND_W'(i_cmp_valid && read_head.entry == idx);
        writes_r[e] <= writes_r[e] + PEND_W'(fire[WALK_WR] && order_head[WALK_WR] == idx) -
            PEND_W'(i_wr_valid && write_head.entry == idx);
        if (walk_done[WALK_CMP] && order_head[WALK_CMP] == idx) begin
          walked_r[e] <= 1'b1;
        end
        if (walk_done[WALK_WR] && order_head[WALK_WR] == idx) begin
          written_r[e] <= 1'b1;
        end
        case (state_r[e])
          E_FREE: begin
            if (i_push && free_idx == idx) begin
              state_r[e] <= E_BUSY;
              walked_r[e] <= 1'b0;
              written_r[e] <= !push_write;
              any_r[e] <= 1'b0;
              err_r[e] <= 1'b0;
              bad_r[e] <= '0;
            end
          end
          E_BUSY: begin
            if (walked_r[e] && written_r[e] && reads_r[e] == '0 && writes_r[e] == '0) begin
              state_r[e] <= E_OFFER;
            end
          end
          E_OFFER: begin
            if (i_cand_take && offer_idx == idx) begin
              state_r[e] <= E_HOLD;
            end
          end
          default: begin
            if (finish_hit && s4_idx_r == idx) begin
              state_r[e] <= E_FREE;
            end
          end
        endcase
      end

      // A failed write marks its slice when the segment passes the last stage again
      if (i_wr_valid && i_rs.status != SBS_OK) begin
        bad_r[write_head.entry][write_head.slot] <= 1'b1;
      end

      // Compare answers, piece by piece in stream order. A failed read spoils the whole segment.
      if (i_cmp_valid) begin
        if (i_rs.status != SBS_OK) begin
          err_r[read_head.entry] <= 1'b1;
        end else if (i_rs.differ) begin
          if (!any_r[read_head.entry]) begin
            first_r[read_head.entry] <= read_head.rel + REL_W'(i_rs.diff_first);
          end
          last_r[read_head.entry] <= read_head.rel + REL_W'(i_rs.diff_last);
          any_r[read_head.entry]  <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_push) begin
      item_r[free_idx]   <= i_push_item;
      addr_r[free_idx]   <= i_push_addr;
      job_r[free_idx]    <= i_push_job;
      offset_r[free_idx] <= i_push_offset;
    end
  end

  always_comb begin
    for (int e = 0; e < DEPTH; e++) begin
      o_lock_valid[e] = state_r[e] == E_BUSY || state_r[e] == E_OFFER;
      o_lock_addr[e]  = addr_r[e];
    end
  end

  assign o_cand_valid = i_rst_n && offer_valid;
  always_comb begin
    o_cand = item_r[offer_idx];
    o_cand.bad = bad_r[offer_idx];
  end
  assign o_cand_addr = addr_r[offer_idx];

  // Events, one per segment whose overlapping bytes differed
  event_t evt;
  logic [CNT_W-1:0] used;
  logic [$clog2(DEPTH+1)-1:0] evt_count;
  logic evt_room;

  always_comb begin
    evt = '0;
    evt.body.etype = EVT_CONFLICT;
    evt.body.dir = item_r[s4_idx_r].rdir;
    evt.body.flow_id = item_r[s4_idx_r].flow_id;
    evt.body.offset = 64'(offset_r[s4_idx_r] + OFFSET_W'(first_r[s4_idx_r]));
    evt.body.len = 32'(last_r[s4_idx_r] - first_r[s4_idx_r]) + 32'd1;
  end

  mly_fifo #(
      .WIDTH($bits(event_t)),
      .DEPTH(DEPTH)
  ) u_events (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(o_conflict),
      .o_ready(evt_room),
      .i_data (evt),
      .o_valid(o_evt_valid),
      .i_ready(i_evt_ready),
      .o_data (o_evt),
      .o_count(evt_count)
  );

  // An entry and its event count together, so the event queue never overflows
  always_comb begin
    used = CNT_W'(evt_count);
    for (int e = 0; e < DEPTH; e++) begin
      used = used + CNT_W'(state_r[e] != E_FREE);
    end
  end

  assign o_jobs = used;

`ifndef SYNTHESIS
  // Assertions
  a_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_push |-> free_valid && 32'(used) < DEPTH)
  else $error("mly_reasm_cmp: segment parked with no free entry");
  a_event_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_conflict |-> evt_room)
  else $error("mly_reasm_cmp: conflict event without room");
  a_cmp_answer_asked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cmp_valid |-> reads_r[read_head.entry] != '0)
  else $error("mly_reasm_cmp: compare answer without a compare");
  a_wr_answer_asked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wr_valid |-> writes_r[write_head.entry] != '0)
  else $error("mly_reasm_cmp: write answer without a write");
  a_piece_in_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rq_valid |-> 32'(o_rq.offset) + 32'(o_rq.len) <= SLICE_BYTES && o_rq.len != '0)
  else $error("mly_reasm_cmp: piece crosses its block");
  a_rq_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rq_valid && !i_rq_ready |=> o_rq_valid && $stable(
      o_rq
  ))
  else $error("mly_reasm_cmp: request changed while waiting");
  logic push_parked;

  always_comb begin
    push_parked = 1'b0;
    for (int e = 0; e < DEPTH; e++) begin
      push_parked = push_parked || (state_r[e] != E_FREE && addr_r[e] == i_push_addr);
    end
  end

  a_one_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> !push_parked)
  else $error("mly_reasm_cmp: direction parked twice");
`endif

endmodule
