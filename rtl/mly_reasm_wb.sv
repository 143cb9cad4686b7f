// Write-back of the reassembly state of a slot when its in-flight entry drains. A drain of a slot
// that buffers nothing is answered at once. Otherwise we wait until nothing of the slot is in
// flight, read its rows in a pipeline cycle, write its directions into the record and the index
// blocks, and answer once every write is answered. The slot keeps its rows until then, so a failed
// write reads them again and frees every block of the flow before the drain is answered as lost.
module mly_reasm_wb
  import mly_pkg::*;
  import mly_reasm_pkg::*;
#(
    parameter  int unsigned WAITS  = 4,
    localparam int unsigned WAIT_W = $clog2(WAITS),
    localparam int unsigned DRAINS = 4,
    localparam int unsigned LINES  = LINES_PER_BLOCK
) (
    input  logic                                        i_clk,
    input  logic                                        i_rst_n,
    input  logic                                        i_drain_valid,
    output logic                                        o_drain_ready,
    input  logic    [SLOT_ADDR_W-1:0]                   i_drain_slot,
    output logic                                        o_drain_done_valid,
    input  logic                                        i_drain_done_ready,
    output logic    [SLOT_ADDR_W-1:0]                   o_drain_done_slot,
    output logic                                        o_drain_done_lost,
    // Whether the slot of the head drain buffers
    output logic    [SLOT_ADDR_W-1:0]                   o_head_slot,
    input  logic                                        i_head_bound,
    // Slot being looked at: the slot of the head drain, or of a write-back
    output logic    [SLOT_ADDR_W-1:0]                   o_lookup_slot,
    input  logic    [            1:0]                   i_bound,
    input  logic                                        i_idle,
    // Reads of the slot rows, answered four cycles later
    output logic                                        o_read,
    output logic    [SLOT_ADDR_W-1:0]                   o_read_slot,
    input  logic                                        i_read_done,
    input  rrec_t                                       i_record,
    input  logic    [            1:0][LINES*DATA_W-1:0] i_index,
    input  logic    [            1:0]                   i_src_ipv6,
    input  logic    [            1:0][           127:0] i_src_addr,
    input  logic                                        i_record_held,
    input  logic    [    BLOCK_W-1:0]                   i_record_block,
    input  logic                                        i_record_src_ipv6,
    input  logic    [          127:0]                   i_record_src_addr,
    // Slots locked while written, and buffers given back
    output logic    [        WAITS:0]                   o_lock_valid,
    output logic    [        WAITS:0][ SLOT_ADDR_W-1:0] o_lock_slot,
    output logic                                        o_unbind,
    output logic    [SLOT_ADDR_W-1:0]                   o_unbind_slot,
    output logic                                        o_rq_valid,
    input  logic                                        i_rq_ready,
    output sb_req_t                                     o_rq,
    input  logic                                        i_rs_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the tag and status of a write answer are used
    input  sb_rsp_t                                     i_rs
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned STEPS = 3 * LINES;
  localparam int unsigned STEP_W = $clog2(STEPS);
  localparam int unsigned DIR_BYTES = 2 * $bits(rdir_t) / 8;
  localparam int unsigned SRC_BYTE = REC_SRC_BIT / 8;
  localparam int unsigned FREE_STEPS = 2 * SLICES + 3;
  localparam int unsigned FREE_W = $clog2(FREE_STEPS + 1);

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_READ,
    ST_WRITE,
    ST_FREE_READ,
    ST_FREE
  } state_e;

  // Drains waiting for their turn
  logic head_valid;
  logic [SLOT_ADDR_W-1:0] head_slot;
  logic head_pop;
  logic fifo_ready;

  // Drain answers
  logic done_push;
  logic done_lost;
  logic [SLOT_ADDR_W-1:0] done_slot;
  logic done_ready;

  // The write-back being sent
  state_e state_r;
  logic [SLOT_ADDR_W-1:0] slot_r;
  logic [1:0] bound_r;
  logic [STEPS-1:0] done_r;
  logic [STEPS-1:0] todo;
  logic [STEPS-1:0] left;
  logic [STEP_W-1:0] step;
  logic [WAIT_W-1:0] wait_index_r;
  logic read_sent_r;
  logic fire;

  // Write-backs waiting for their answers
  logic [WAITS-1:0] wait_valid_r;
  logic [WAITS-1:0][SLOT_ADDR_W-1:0] wait_slot_r;
  logic [WAITS-1:0][STEP_W:0] wait_open_r;
  logic [WAITS-1:0] wait_sent_r;
  logic [WAITS-1:0] wait_err_r;
  logic [WAIT_W-1:0] free_wait;
  logic free_wait_ok;
  logic [WAIT_W-1:0] finish_index;
  logic finish_ok;
  logic slot_busy;

  // Frees after a failed write-back
  logic [FREE_W-1:0] free_step_r;
  logic free_want;
  sb_req_t free_rq;
  logic [WAIT_W-1:0] free_of_r;

  mly_fifo #(
      .WIDTH(SLOT_ADDR_W),
      .DEPTH(DRAINS)
  ) u_drains (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_drain_valid && o_drain_ready),
      .o_ready(fifo_ready),
      .i_data (i_drain_slot),
      .o_valid(head_valid),
      .i_ready(head_pop),
      .o_data (head_slot),
      /* verilator lint_off PINCONNECTEMPTY */
      .o_count()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign o_drain_ready = i_rst_n && fifo_ready;

  // A write-back that ends needs the slot's buffers once more, so it takes the lookup first
  always_comb begin
    finish_ok = 1'b0;
    finish_index = '0;
    for (int w = WAITS - 1; w >= 0; w--) begin
      if (wait_valid_r[w] && wait_sent_r[w] && wait_open_r[w] == '0) begin
        finish_ok = 1'b1;
        finish_index = WAIT_W'(w);
      end
    end
    free_wait_ok = 1'b0;
    free_wait = '0;
    for (int w = WAITS - 1; w >= 0; w--) begin
      if (!wait_valid_r[w]) begin
        free_wait_ok = 1'b1;
        free_wait = WAIT_W'(w);
      end
    end
  end

  always_comb begin
    if (state_r == ST_FREE || state_r == ST_FREE_READ) begin
      o_lookup_slot = wait_slot_r[free_of_r];
    end else if (state_r == ST_WRITE || state_r == ST_READ) begin
      o_lookup_slot = slot_r;
    end else if (finish_ok) begin
      o_lookup_slot = wait_slot_r[finish_index];
    end else begin
      o_lookup_slot = head_slot;
    end
  end

  // A drain waits while an earlier write-back of its slot is out
  always_comb begin
    slot_busy = state_r != ST_IDLE && slot_r == head_slot;
    for (int w = 0; w < WAITS; w++) begin
      slot_busy = slot_busy || (wait_valid_r[w] && wait_slot_r[w] == head_slot);
    end
  end

  // Head drain: answered at once when the slot holds nothing, also while a write-back is being
  // sent, so drains without buffers go on at one per cycle. One with buffers starts once the slot
  // is idle.
  logic start;
  logic answer_now;
  logic finish_good;
  logic finish_bad;
  logic free_done;

  assign o_head_slot = head_slot;
  assign answer_now = state_r != ST_FREE && state_r != ST_FREE_READ && head_valid && !slot_busy && !i_head_bound &&
      done_ready && !o_unbind;
  assign start = state_r == ST_IDLE && !finish_ok && head_valid && !slot_busy && i_head_bound &&
      i_idle && free_wait_ok;
  assign head_pop = answer_now || start;
  assign finish_good = state_r == ST_IDLE && finish_ok && !wait_err_r[finish_index] && done_ready;
  assign finish_bad = state_r == ST_IDLE && finish_ok && wait_err_r[finish_index] && done_ready;

  // Lines of the write-back: the two directions in the record, the byte of sources, and the index
  // block of each direction that holds a buffer
  always_comb begin
    todo = '0;
    for (int l = 0; l < LINES; l++) begin
      todo[l] = (32'(l) * KEEP_W < DIR_BYTES) || (32'(l) == SRC_BYTE / KEEP_W);
      todo[LINES+l] = bound_r[0];
      todo[2*LINES+l] = bound_r[1];
    end
    left = todo & ~done_r;
    step = '0;
    for (int s = STEPS - 1; s >= 0; s--) begin
      if (left[s]) begin
        step = STEP_W'(s);
      end
    end
  end

  always_comb begin
    logic [LINE_W-1:0] line;
    logic [KEEP_W-1:0] strb;
    logic [DATA_W-1:0] data;
    logic index;
    logic dir;
    index = 32'(step) >= LINES;
    dir   = 32'(step) >= 2 * LINES;
    line  = LINE_W'(step);
    data  = index ? i_index[dir][32'(line)*DATA_W+:DATA_W] : i_record[32'(line)*DATA_W+:DATA_W];
    strb  = '1;
    if (!index) begin
      for (int b = 0; b < KEEP_W; b++) begin
        strb[b] = 32'(line) * KEEP_W + b < DIR_BYTES || 32'(line) * KEEP_W + b == SRC_BYTE;
      end
    end
    o_rq = '0;
    o_rq.op = SB_WRITE;
    o_rq.tag = {TAG_META, 1'b1, (SB_TAG_W - 3 - WAIT_W)'(0), wait_index_r};
    o_rq.block = index ? i_record.body.dirs[dir].index_block : i_record_block;
    o_rq.line = line;
    o_rq.count = '0;
    o_rq.last = 1'b1;
    o_rq.data = data;
    o_rq.strb = strb;
    if (state_r == ST_FREE) begin
      o_rq = free_rq;
    end
  end

  // Every block of the flow after a failed write-back: the data blocks of each direction, its
  // index block and the record
  always_comb begin
    logic dir;
    logic [SLOT_BITS-1:0] slice;
    logic [31:0] entry;
    dir = free_step_r >= FREE_W'(SLICES + 1);
    slice = SLOT_BITS'(dir ? free_step_r - FREE_W'(SLICES + 1) : free_step_r);
    entry = i_index[dir][32*32'(slice)+:32];
    free_rq = '0;
    free_rq.op = SB_FREE;
    free_rq.src_ipv6 = i_src_ipv6[dir];
    free_rq.src_addr = i_src_addr[dir];
    if (32'(free_step_r) == 2 * SLICES + 2) begin
      free_want = i_record_held;
      free_rq.block = i_record_block;
      free_rq.src_ipv6 = i_record_src_ipv6;
      free_rq.src_addr = i_record_src_addr;
    end else if (32'(free_step_r) == SLICES || 32'(free_step_r) == 2 * SLICES + 1) begin
      free_want = i_bound[dir];
      free_rq.block = i_record.body.dirs[dir].index_block;
    end else begin
      free_want = i_bound[dir] && entry[IDX_VALID_BIT];
      free_rq.block = entry[BLOCK_W-1:0];
    end
  end

  assign o_rq_valid = i_rst_n && ((state_r == ST_WRITE && left != '0) ||
                                  (state_r == ST_FREE && free_want));
  assign fire = o_rq_valid && i_rq_ready;

  // One read of the rows for the writes, and one more for the frees after a failure
  assign o_read = i_rst_n && (state_r == ST_READ || state_r == ST_FREE_READ) && !read_sent_r;
  assign o_read_slot = (state_r == ST_READ) ? slot_r : wait_slot_r[free_of_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
      wait_valid_r <= '0;
      wait_open_r <= '0;
      done_r <= '0;
      free_step_r <= '0;
      read_sent_r <= 1'b0;
    end else begin
      if (o_read) begin
        read_sent_r <= 1'b1;
      end
      // Answers of the writes
      for (int w = 0; w < WAITS; w++) begin
        if (i_rs_valid && i_rs.op == SB_WRITE && i_rs.tag[SB_TAG_W-1-:3] == {TAG_META, 1'b1} &&
            i_rs.tag[WAIT_W-1:0] == WAIT_W'(w)) begin
          wait_err_r[w] <= wait_err_r[w] || i_rs.status != SBS_OK;
        end
        wait_open_r[w] <= wait_open_r[w] +
            (STEP_W + 1)'(fire && state_r == ST_WRITE && wait_index_r == WAIT_W'(w)) -
            (STEP_W + 1)'(i_rs_valid && i_rs.op == SB_WRITE &&
                          i_rs.tag[SB_TAG_W-1-:3] == {TAG_META, 1'b1} &&
                          i_rs.tag[WAIT_W-1:0] == WAIT_W'(w));
      end

      case (state_r)
        ST_IDLE: begin
          if (start) begin
            state_r <= ST_READ;
            read_sent_r <= 1'b0;
            slot_r <= head_slot;
            bound_r <= i_bound;
            // The lookup names the head slot in this cycle
            done_r <= '0;
            wait_index_r <= free_wait;
            wait_valid_r[free_wait] <= 1'b1;
            wait_slot_r[free_wait] <= head_slot;
            wait_open_r[free_wait] <= '0;
            wait_sent_r[free_wait] <= 1'b0;
            wait_err_r[free_wait] <= 1'b0;
          end else if (finish_good) begin
            wait_valid_r[finish_index] <= 1'b0;
          end else if (finish_bad) begin
            state_r <= ST_FREE_READ;
            read_sent_r <= 1'b0;
            free_of_r <= finish_index;
            free_step_r <= '0;
          end
        end
        ST_READ: begin
          if (i_read_done) begin
            state_r <= ST_WRITE;
          end
        end
        ST_FREE_READ: begin
          if (i_read_done) begin
            state_r <= ST_FREE;
          end
        end
        ST_WRITE: begin
          if (fire) begin
            done_r[step] <= 1'b1;
            if ((left & ~(STEPS'(1) << step)) == '0) begin
              state_r <= ST_IDLE;
              wait_sent_r[wait_index_r] <= 1'b1;
            end
          end
        end
        ST_FREE: begin
          if (!free_want || fire) begin
            free_step_r <= free_step_r + 1'b1;
            if (32'(free_step_r) == FREE_STEPS - 1) begin
              // The answer goes into the queue that the finish checked for room
              state_r <= ST_IDLE;
              wait_err_r[free_of_r] <= 1'b0;
              wait_valid_r[free_of_r] <= 1'b0;
            end
          end
        end
        default: begin
        end
      endcase
    end
  end

  // Unbind the buffers and answer the drain
  assign free_done = state_r == ST_FREE && (!free_want || fire) &&
      32'(free_step_r) == FREE_STEPS - 1;
  assign o_unbind = finish_good || free_done;
  assign o_unbind_slot = free_done ? wait_slot_r[free_of_r] : wait_slot_r[finish_index];
  assign done_push = answer_now || o_unbind;
  assign done_lost = free_done;
  assign done_slot = answer_now ? head_slot : o_unbind_slot;

  mly_fifo #(
      .WIDTH(SLOT_ADDR_W + 1),
      .DEPTH(2)
  ) u_done (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(done_push),
      .o_ready(done_ready),
      .i_data ({done_lost, done_slot}),
      .o_valid(o_drain_done_valid),
      .i_ready(i_drain_done_ready),
      .o_data ({o_drain_done_lost, o_drain_done_slot}),
      /* verilator lint_off PINCONNECTEMPTY */
      .o_count()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  always_comb begin
    for (int w = 0; w < WAITS; w++) begin
      o_lock_valid[w] = wait_valid_r[w];
      o_lock_slot[w]  = wait_slot_r[w];
    end
    o_lock_valid[WAITS] = state_r != ST_IDLE;
    o_lock_slot[WAITS]  = slot_r;
  end

`ifndef SYNTHESIS
  // Assertions
  a_rq_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rq_valid && !i_rq_ready |=> o_rq_valid && $stable(
      o_rq
  ))
  else $error("mly_reasm_wb: request changed while waiting");
  a_done_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) done_push |-> done_ready)
  else $error("mly_reasm_wb: drain answer without room");
  a_done_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_drain_done_valid && !i_drain_done_ready |=> o_drain_done_valid && $stable(
      o_drain_done_slot
  ))
  else $error("mly_reasm_wb: drain answer changed while waiting");
`endif

endmodule
