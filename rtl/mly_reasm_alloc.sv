// Block allocations of the out-of-order path. A segment that needs new blocks waits here while its
// flow is locked: the reassembly record and the index block come first when the flow or the
// direction has none yet, then the data blocks. The segment goes through the pipeline a second time
// with the outcome, and that pass writes the granted blocks into the index. When one allocation fails, no
// more are asked for and the blocks granted to the segment are freed again.
module mly_reasm_alloc
  import mly_pkg::*;
  import mly_reasm_pkg::*;
#(
    parameter  int unsigned DEPTH = 4,
    localparam int unsigned LOCKS = DEPTH + 1,
    localparam int unsigned CNT_W = $clog2(LOCKS + 1),
    localparam int unsigned ASKS  = 16,
    localparam int unsigned ASK_W = $clog2(ASKS + 1),
    localparam int unsigned PTR_W = $clog2(DEPTH)
) (
    input  logic                                          i_clk,
    input  logic                                          i_rst_n,
    input  logic                                          i_job_valid,
    input  ritem_t                                        i_job_item,
    input  logic    [ STATE_ADDR_W-1:0]                   i_job_addr,
    input  logic    [       SLICES-1:0]                   i_job_need,
    input  logic                                          i_job_record,
    input  logic                                          i_job_index,
    input  logic    [HELD_BLOCKS_W-1:0]                   i_job_held,
    output logic    [        CNT_W-1:0]                   o_jobs,
    output logic    [        LOCKS-1:0]                   o_lock_valid,
    output logic    [        LOCKS-1:0][STATE_ADDR_W-1:0] o_lock_addr,
    output logic                                          o_rq_valid,
    input  logic                                          i_rq_ready,
    output sb_req_t                                       o_rq,
    input  logic                                          i_rs_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the status and block of an allocation answer are read
    input  sb_rsp_t                                       i_rs,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                          o_cand_valid,
    output ritem_t                                        o_cand,
    output logic    [ STATE_ADDR_W-1:0]                   o_cand_addr,
    input  logic                                          i_cand_take,
    output logic    [       SLICES-1:0]                   o_granted,
    output logic    [       SLICES-1:0][     BLOCK_W-1:0] o_blocks,
    output logic                                          o_record_got,
    output logic    [      BLOCK_W-1:0]                   o_record_block,
    output logic                                          o_index_got,
    output logic    [      BLOCK_W-1:0]                   o_index_block,
    input  logic                                          i_finish
);

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_ASK,
    ST_WAIT,
    ST_FREE,
    ST_OFFER,
    ST_HOLD
  } state_e;

  typedef enum logic [1:0] {
    ASK_DATA,
    ASK_RECORD,
    ASK_INDEX
  } ask_e;

  typedef struct packed {
    ritem_t item;
    logic [STATE_ADDR_W-1:0] addr;
    logic [SLICES-1:0] need;
    logic record;
    logic index;
    logic [HELD_BLOCKS_W-1:0] held;
  } job_t;

  job_t [DEPTH-1:0] queue_r;
  logic [DEPTH-1:0] queue_valid_r;
  logic [PTR_W-1:0] head_r;
  logic [PTR_W-1:0] tail_r;
  logic [CNT_W-1:0] queued_r;
  logic pop;

  state_e state_r;
  // The need mask and the held count are read from the queue
  /* verilator lint_off UNUSEDSIGNAL */
  job_t job_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [SLICES-1:0] ask_r;
  logic ask_record_r;
  logic ask_index_r;
  ask_e ask_kind;
  logic ask_left;
  logic offered_r;
  ask_e [ASKS-1:0] kind_r;
  logic [$clog2(ASKS)-1:0] answer_index;
  logic record_got_r;
  logic [BLOCK_W-1:0] record_block_r;
  logic index_got_r;
  logic [BLOCK_W-1:0] index_block_r;
  logic [ASK_W-1:0] issued_r;
  logic [ASK_W-1:0] answered_r;
  logic [ASKS-1:0][SLOT_BITS-1:0] slot_r;
  logic [ASKS-1:0][BLOCK_W-1:0] block_r;
  logic [ASKS-1:0] ok_r;
  logic [ASKS-1:0] to_free_r;
  logic failed_r;
  logic [SLICES-1:0] granted_r;
  logic [SLICES-1:0][BLOCK_W-1:0] blocks_r;
  logic [SLOT_BITS-1:0] ask_slot;
  logic [$clog2(ASKS)-1:0] free_index;
  logic fire;

  // Waiting jobs
  assign pop = state_r == ST_IDLE && queued_r != '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue_valid_r <= '0;
      head_r <= '0;
      tail_r <= '0;
      queued_r <= '0;
    end else begin
      if (i_job_valid) begin
        queue_valid_r[tail_r] <= 1'b1;
        tail_r <= (32'(tail_r) == DEPTH - 1) ? '0 : tail_r + 1'b1;
      end
      if (pop) begin
        queue_valid_r[head_r] <= 1'b0;
        head_r <= (32'(head_r) == DEPTH - 1) ? '0 : head_r + 1'b1;
      end
      queued_r <= queued_r + CNT_W'(i_job_valid) - CNT_W'(pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_job_valid) begin
      queue_r[tail_r] <= '{
          item: i_job_item,
          addr: i_job_addr,
          need: i_job_need,
          record: i_job_record,
          index: i_job_index,
          held: i_job_held
      };
    end
  end

  assign o_jobs = queued_r + CNT_W'(state_r != ST_IDLE);

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      o_lock_valid[i] = queue_valid_r[i];
      o_lock_addr[i]  = queue_r[i].addr;
    end
    o_lock_valid[DEPTH] = state_r != ST_IDLE;
    o_lock_addr[DEPTH]  = job_r.addr;
  end

  // Lowest slot still to ask for, and the first granted block to give back
  always_comb begin
    ask_slot = '0;
    for (int s = SLICES - 1; s >= 0; s--) begin
      if (ask_r[s]) begin
        ask_slot = SLOT_BITS'(s);
      end
    end
    free_index = '0;
    for (int i = ASKS - 1; i >= 0; i--) begin
      if (to_free_r[i]) begin
        free_index = $bits(free_index)'(i);
      end
    end
  end

  // The record goes first, then the index block, then the data blocks
  always_comb begin
    if (ask_record_r) begin
      ask_kind = ASK_RECORD;
    end else if (ask_index_r) begin
      ask_kind = ASK_INDEX;
    end else begin
      ask_kind = ASK_DATA;
    end
    ask_left = ask_record_r || ask_index_r || ask_r != '0;
  end

  // Requests: allocations, then the frees of a failed set
  always_comb begin
    o_rq = '0;
    o_rq.src_ipv6 = job_r.item.src_ipv6;
    o_rq.src_addr = job_r.item.src_addr;
    if (state_r == ST_FREE) begin
      o_rq.op = SB_FREE;
      o_rq.block = block_r[free_index];
    end else begin
      o_rq.op = SB_ALLOC;
      o_rq.tag = {TAG_ALLOC, (SB_TAG_W - 2)'(0)};
      o_rq.held = job_r.held + HELD_BLOCKS_W'(issued_r);
      o_rq.chained = issued_r != '0;
      o_rq.record = ask_kind == ASK_RECORD;
      o_rq.owner = '{key: job_r.item.key, flow_id: job_r.item.flow_id};
    end
  end

  // Once a refusal is answered the set has failed, so nothing more is asked for. A request already
  // offered stays until it is taken.
  assign o_rq_valid = i_rst_n && ((state_r == ST_ASK && ask_left && (!failed_r || offered_r)) ||
                                  (state_r == ST_FREE && to_free_r != '0));
  assign fire = o_rq_valid && i_rq_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      offered_r <= 1'b0;
    end else begin
      offered_r <= o_rq_valid && !i_rq_ready;
    end
  end

  // Answers in request order
  assign answer_index = answered_r[$clog2(ASKS)-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
      ask_r <= '0;
      ask_record_r <= 1'b0;
      ask_index_r <= 1'b0;
      record_got_r <= 1'b0;
      index_got_r <= 1'b0;
      issued_r <= '0;
      answered_r <= '0;
      ok_r <= '0;
      to_free_r <= '0;
      failed_r <= 1'b0;
      granted_r <= '0;
    end else begin
      case (state_r)
        ST_IDLE: begin
          if (pop) begin
            state_r <= ST_ASK;
            ask_r <= queue_r[head_r].need;
            ask_record_r <= queue_r[head_r].record;
            ask_index_r <= queue_r[head_r].index;
            record_got_r <= 1'b0;
            index_got_r <= 1'b0;
            issued_r <= '0;
            answered_r <= '0;
            ok_r <= '0;
            failed_r <= 1'b0;
            granted_r <= '0;
          end
        end
        ST_ASK: begin
          if (fire) begin
            case (ask_kind)
              ASK_RECORD: ask_record_r <= 1'b0;
              ASK_INDEX: ask_index_r <= 1'b0;
              default: ask_r[ask_slot] <= 1'b0;
            endcase
            issued_r <= issued_r + 1'b1;
          end
          if (!ask_left || (failed_r && !o_rq_valid)) begin
            state_r <= ST_WAIT;
          end
        end
        ST_WAIT: begin
          if (answered_r == issued_r) begin
            state_r   <= failed_r && ok_r != '0 ? ST_FREE : ST_OFFER;
            to_free_r <= ok_r;
          end
        end
        ST_FREE: begin
          if (fire) begin
            to_free_r[free_index] <= 1'b0;
          end
          if (to_free_r == '0) begin
            state_r <= ST_OFFER;
          end
        end
        ST_OFFER: begin
          if (i_cand_take) begin
            state_r <= ST_HOLD;
          end
        end
        default: begin
          if (i_finish) begin
            state_r <= ST_IDLE;
          end
        end
      endcase
      if (i_rs_valid) begin
        answered_r <= answered_r + 1'b1;
        if (i_rs.status == SBS_OK) begin
          ok_r[answer_index] <= 1'b1;
          case (kind_r[answer_index])
            ASK_RECORD: record_got_r <= 1'b1;
            ASK_INDEX: index_got_r <= 1'b1;
            default: granted_r[slot_r[answer_index]] <= 1'b1;
          endcase
        end else begin
          failed_r <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (pop) begin
      job_r <= queue_r[head_r];
    end
    if (state_r == ST_ASK && fire) begin
      slot_r[issued_r[$clog2(ASKS)-1:0]] <= ask_slot;
      kind_r[issued_r[$clog2(ASKS)-1:0]] <= ask_kind;
    end
    if (i_rs_valid && i_rs.status == SBS_OK && kind_r[answer_index] == ASK_DATA) begin
      blocks_r[slot_r[answer_index]] <= i_rs.block;
    end
    if (i_rs_valid) begin
      block_r[answer_index] <= i_rs.block;
      if (kind_r[answer_index] == ASK_RECORD) begin
        record_block_r <= i_rs.block;
      end
      if (kind_r[answer_index] == ASK_INDEX) begin
        index_block_r <= i_rs.block;
      end
    end
  end

  // Second pass of the segment
  always_comb begin
    o_cand = job_r.item;
    o_cand.pass2 = 1'b1;
    o_cand.granted = !failed_r;
  end

  assign o_cand_valid = i_rst_n && state_r == ST_OFFER;
  assign o_cand_addr = job_r.addr;
  assign o_granted = granted_r;
  assign o_blocks = blocks_r;
  assign o_record_got = record_got_r;
  assign o_record_block = record_block_r;
  assign o_index_got = index_got_r;
  assign o_index_block = index_block_r;

`ifndef SYNTHESIS
  // Assertions
  a_job_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_job_valid |-> 32'(queued_r) < DEPTH)
  else $error("mly_reasm_alloc: job pushed into a full queue");
  a_answer_asked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rs_valid |-> answered_r < issued_r)
  else $error("mly_reasm_alloc: allocation answer without a request");
  a_ask_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fire && state_r == ST_ASK |->
    32'(issued_r) < ASKS)
  else $error("mly_reasm_alloc: more allocations than one segment can need");
  a_finish_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_finish |-> state_r == ST_HOLD)
  else $error("mly_reasm_alloc: second pass finished without a job");
`endif

endmodule
