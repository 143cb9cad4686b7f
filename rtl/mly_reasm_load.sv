// Record loads of the out-of-order path. An item whose flow has a reassembly record in segment
// memory that is not on chip waits here while its flow is locked. The record is read, then the index
// block of every direction that buffers, and the item goes through the pipeline again with the rows
// of its slot, which its last stage writes. A failed read leaves the direction empty, and the
// unreadable block goes back to the pool before the item is offered, with the record too when no
// direction is left. Loads are offered in order, one at a time in the pipeline.
module mly_reasm_load
  import mly_pkg::*;
  import mly_reasm_pkg::*;
#(
    parameter  int unsigned DEPTH = 4,
    localparam int unsigned CNT_W = $clog2(DEPTH + 1),
    localparam int unsigned JOB_W = $clog2(DEPTH)
) (
    input  logic                                                   i_clk,
    input  logic                                                   i_rst_n,
    input  logic                                                   i_job_valid,
    input  ritem_t                                                 i_job_item,
    input  logic    [STATE_ADDR_W-1:0]                             i_job_addr,
    output logic    [       CNT_W-1:0]                             o_jobs,
    output logic    [       DEPTH-1:0]                             o_lock_valid,
    output logic    [       DEPTH-1:0][          STATE_ADDR_W-1:0] o_lock_addr,
    output logic                                                   o_rq_valid,
    input  logic                                                   i_rq_ready,
    output sb_req_t                                                o_rq,
    input  logic                                                   i_rs_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the status, data and last flag of a read answer are used
    input  sb_rsp_t                                                i_rs,
    /* verilator lint_on UNUSEDSIGNAL */
    // Rows of the job at the head, until its item leaves the last stage
    output logic    [             1:0]                             o_fill_used,
    output rrec_t                                                  o_fill_record,
    output logic    [             1:0][LINES_PER_BLOCK*DATA_W-1:0] o_fill_index,
    output logic                                                   o_cand_valid,
    output ritem_t                                                 o_cand,
    input  logic                                                   i_cand_take,
    input  logic                                                   i_done
);

  localparam int unsigned LINES = LINES_PER_BLOCK;
  localparam int unsigned EXPECT = 2 * DEPTH + 2;
  localparam int unsigned EXP_W = $clog2(EXPECT + 1);

  typedef enum logic [2:0] {
    ST_RECORD,
    ST_RECORD_WAIT,
    ST_INDEX,
    ST_INDEX_WAIT,
    ST_FREE,
    ST_OFFER,
    ST_FLIGHT
  } state_e;

  // What each read answer belongs to: a job and the record or one direction's index block
  typedef struct packed {
    logic [JOB_W-1:0] job;
    logic index;
    logic dir;
  } expect_t;

  logic [DEPTH-1:0] used_r;
  state_e [DEPTH-1:0] state_r;
  ritem_t [DEPTH-1:0] item_r;
  logic [DEPTH-1:0][STATE_ADDR_W-1:0] addr_r;
  rrec_t [DEPTH-1:0] record_r;
  logic [DEPTH-1:0][1:0][LINES*DATA_W-1:0] index_r;
  logic [DEPTH-1:0][1:0] want_r;
  logic [DEPTH-1:0][1:0] asked_r;
  logic [DEPTH-1:0][1:0] lost_r;
  logic [DEPTH-1:0] record_lost_r;
  // Blocks to free after the reads: the record, then the index block of each direction
  logic [DEPTH-1:0][2:0] drop_r;
  logic [DEPTH-1:0][2:0] open_r;
  logic [JOB_W-1:0] head_r;
  logic [JOB_W-1:0] tail_r;
  logic [CNT_W-1:0] count_r;

  expect_t [EXPECT-1:0] expect_r;
  logic [$clog2(EXPECT)-1:0] exp_head_r;
  logic [$clog2(EXPECT)-1:0] exp_tail_r;
  logic [EXP_W-1:0] exp_count_r;
  logic [LINE_W-1:0] line_r;

  logic [JOB_W-1:0] ask_job;
  logic hold_r;
  logic [JOB_W-1:0] hold_job_r;
  logic hold_index_r;
  logic hold_dir_r;
  logic hold_free_r;
  logic ask_valid;
  logic ask_index;
  logic ask_dir;
  logic ask_free;
  logic [2:0] drop_pick;
  logic fire;
  logic answer;
  expect_t answer_to;

  assign o_jobs = count_r;

  always_comb begin
    for (int j = 0; j < DEPTH; j++) begin
      o_lock_valid[j] = used_r[j];
      o_lock_addr[j]  = addr_r[j];
    end
  end

  // Oldest job with a request still to make: its record read, its index reads, then its frees.
  // A request that waits keeps its choice.
  always_comb begin
    ask_valid = 1'b0;
    ask_job   = '0;
    ask_index = 1'b0;
    ask_dir   = 1'b0;
    ask_free  = 1'b0;
    for (int k = DEPTH - 1; k >= 0; k--) begin
      logic [JOB_W-1:0] j;
      j = (32'(head_r) + k >= DEPTH) ? JOB_W'(32'(head_r) + k - DEPTH) : JOB_W'(32'(head_r) + k);
      if (used_r[j] && state_r[j] == ST_RECORD) begin
        ask_valid = 1'b1;
        ask_job   = j;
        ask_index = 1'b0;
        ask_free  = 1'b0;
      end else if (used_r[j] && state_r[j] == ST_INDEX && (want_r[j] & ~asked_r[j]) != '0) begin
        ask_valid = 1'b1;
        ask_job   = j;
        ask_index = 1'b1;
        ask_dir   = !(want_r[j][0] && !asked_r[j][0]);
        ask_free  = 1'b0;
      end else if (used_r[j] && state_r[j] == ST_FREE && drop_r[j] != '0) begin
        ask_valid = 1'b1;
        ask_job   = j;
        ask_index = !drop_r[j][0];
        ask_dir   = !drop_r[j][0] && !drop_r[j][1];
        ask_free  = 1'b1;
      end
    end
    if (hold_r) begin
      ask_valid = 1'b1;
      ask_job   = hold_job_r;
      ask_index = hold_index_r;
      ask_dir   = hold_dir_r;
      ask_free  = hold_free_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_r <= 1'b0;
    end else begin
      hold_r <= o_rq_valid && !i_rq_ready;
    end
  end

  always_ff @(posedge i_clk) begin
    hold_job_r   <= ask_job;
    hold_index_r <= ask_index;
    hold_dir_r   <= ask_dir;
    hold_free_r  <= ask_free;
  end

  assign drop_pick = !ask_index ? 3'b001 : (ask_dir ? 3'b100 : 3'b010);

  // A free goes to the sender charged for the block, as the readable record names it. Nothing
  // names the sender of an unreadable record, so its free leaves the prefix counters alone.
  always_comb begin
    logic src_hi;
    src_hi = ask_index ? record_r[ask_job][REC_SRC_BIT+1+32'(ask_dir)] :
        record_r[ask_job][REC_SRC_BIT];
    o_rq = '0;
    o_rq.op = ask_free ? SB_FREE : SB_READ;
    o_rq.tag = {TAG_META, (SB_TAG_W - 2)'(0)};
    o_rq.block = ask_index ? record_r[ask_job].body.dirs[ask_dir].index_block :
        item_r[ask_job].rrec_block;
    if (ask_free) begin
      o_rq.src_ipv6 = item_r[ask_job].key.ipv6;
      o_rq.src_addr = src_hi ? item_r[ask_job].key.addr_hi : item_r[ask_job].key.addr_lo;
      o_rq.keep_charge = !ask_index && record_lost_r[ask_job];
    end else begin
      o_rq.line  = '0;
      o_rq.count = LINE_W'(LINES - 1);
    end
  end

  // A read is asked for only while its answers have a place in the list of expected answers
  assign o_rq_valid = i_rst_n && ask_valid && (ask_free || 32'(exp_count_r) < EXPECT);
  assign fire = o_rq_valid && i_rq_ready;
  assign answer = i_rs_valid;
  assign answer_to = expect_r[exp_head_r];

  // Directions of the head job that buffer data
  assign o_fill_used = want_r[head_r] & ~lost_r[head_r];
  assign o_fill_record = record_r[head_r];
  assign o_fill_index = index_r[head_r];

  // The item goes through the pipeline again, marked so that it finds its flow loaded
  assign o_cand_valid = used_r[head_r] && state_r[head_r] == ST_OFFER;

  always_comb begin
    o_cand = item_r[head_r];
    o_cand.loaded = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      used_r <= '0;
      open_r <= '0;
      head_r <= '0;
      tail_r <= '0;
      count_r <= '0;
      exp_head_r <= '0;
      exp_tail_r <= '0;
      exp_count_r <= '0;
      line_r <= '0;
    end else begin
      if (i_job_valid) begin
        used_r[tail_r] <= 1'b1;
        state_r[tail_r] <= ST_RECORD;
        want_r[tail_r] <= '0;
        asked_r[tail_r] <= '0;
        lost_r[tail_r] <= '0;
        record_lost_r[tail_r] <= 1'b0;
        drop_r[tail_r] <= '0;
        tail_r <= (32'(tail_r) == DEPTH - 1) ? '0 : tail_r + 1'b1;
      end

      if (fire) begin
        if (ask_free) begin
          drop_r[ask_job] <= drop_r[ask_job] & ~drop_pick;
        end else if (!ask_index) begin
          state_r[ask_job] <= ST_RECORD_WAIT;
        end else begin
          asked_r[ask_job][ask_dir] <= 1'b1;
        end
      end
      for (int j = 0; j < DEPTH; j++) begin
        if (i_job_valid && tail_r == JOB_W'(j)) begin
          open_r[j] <= '0;
        end else begin
          open_r[j] <= open_r[j] + 3'(fire && !ask_free && ask_job == JOB_W'(j)) -
              3'(answer && i_rs.last && answer_to.job == JOB_W'(j));
        end
      end

      // Answers in request order, LINES of them per read
      if (answer) begin
        line_r <= i_rs.last ? '0 : line_r + 1'b1;
        if (!answer_to.index) begin
          record_r[answer_to.job][32'(line_r)*DATA_W+:DATA_W] <= i_rs.data;
          if (i_rs.status != SBS_OK) begin
            lost_r[answer_to.job] <= 2'b11;
            record_lost_r[answer_to.job] <= 1'b1;
          end
        end else begin
          index_r[answer_to.job][answer_to.dir][32'(line_r)*DATA_W+:DATA_W] <= i_rs.data;
          if (i_rs.status != SBS_OK) begin
            lost_r[answer_to.job][answer_to.dir] <= 1'b1;
          end
        end
      end

      // A record read ends with the directions that buffer, whose index blocks are read next
      for (int j = 0; j < DEPTH; j++) begin
        if (used_r[j] && state_r[j] == ST_RECORD_WAIT && open_r[j] == '0) begin
          for (int d = 0; d < 2; d++) begin
            want_r[j][d] <= !lost_r[j][d] && record_r[j].body.dirs[d].index_valid &&
                record_r[j].body.dirs[d].range_count != '0;
          end
          state_r[j] <= ST_INDEX;
        end
        if (used_r[j] && state_r[j] == ST_INDEX && asked_r[j] == want_r[j]) begin
          state_r[j] <= ST_INDEX_WAIT;
        end
        // Frees of the unreadable blocks, and of the record once no direction is left
        if (used_r[j] && state_r[j] == ST_INDEX_WAIT && open_r[j] == '0) begin
          drop_r[j][0] <= record_lost_r[j] || (want_r[j] & ~lost_r[j]) == '0;
          for (int d = 0; d < 2; d++) begin
            drop_r[j][1+d] <= !record_lost_r[j] && want_r[j][d] && lost_r[j][d];
          end
          state_r[j] <= ST_FREE;
        end
        if (used_r[j] && state_r[j] == ST_FREE && drop_r[j] == '0) begin
          state_r[j] <= ST_OFFER;
        end
      end

      if (o_cand_valid && i_cand_take) begin
        state_r[head_r] <= ST_FLIGHT;
      end
      if (i_done) begin
        used_r[head_r] <= 1'b0;
        head_r <= (32'(head_r) == DEPTH - 1) ? '0 : head_r + 1'b1;
      end
      count_r <= count_r + CNT_W'(i_job_valid) - CNT_W'(i_done);

      if (fire && !ask_free) begin
        expect_r[exp_tail_r] <= '{job: ask_job, index: ask_index, dir: ask_dir};
        exp_tail_r <= (32'(exp_tail_r) == EXPECT - 1) ? '0 : exp_tail_r + 1'b1;
      end
      if (answer && i_rs.last) begin
        exp_head_r <= (32'(exp_head_r) == EXPECT - 1) ? '0 : exp_head_r + 1'b1;
      end
      exp_count_r <= exp_count_r + EXP_W'(fire && !ask_free) - EXP_W'(answer && i_rs.last);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_job_valid) begin
      item_r[tail_r] <= i_job_item;
      addr_r[tail_r] <= i_job_addr;
    end
  end

`ifndef SYNTHESIS
  // Assertions
  a_job_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_job_valid |-> 32'(count_r) < DEPTH)
  else $error("mly_reasm_load: job pushed into a full table");
  a_answer_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) answer |-> exp_count_r != '0)
  else $error("mly_reasm_load: read answer that was not asked for");
  a_rq_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rq_valid && !i_rq_ready |=> o_rq_valid && $stable(
      o_rq
  ))
  else $error("mly_reasm_load: request changed while waiting");
  a_free_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rq_valid && ask_free |-> state_r[ask_job] == ST_FREE && open_r[ask_job] == '0)
  else $error("mly_reasm_load: block freed while a read of its job is open");
  a_done_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_done |-> used_r[head_r] && state_r[head_r] == ST_FLIGHT)
  else $error("mly_reasm_load: load done without its item in the pipeline");
`endif

endmodule
