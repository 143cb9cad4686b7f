// Copies of buffered segment bytes from their packet-store frames into data blocks. A job covers
// the new bytes of one segment and carries the blocks of its slices: it skips the bytes already
// buffered and cuts the rest at slice ends, one SB_WRITE_PS per piece. Writes are answered in issue
// order, and a job whose writes are all answered returns the retire that frees its frame and marks
// the slices whose copy failed.
module mly_reasm_copy
  import mly_pkg::*;
  import mly_reasm_pkg::*;
#(
    parameter  int unsigned DEPTH  = 8,
    parameter  int unsigned WRITES = 16,
    localparam int unsigned PTR_W  = $clog2(DEPTH),
    localparam int unsigned CNT_W  = $clog2(DEPTH + 1),
    localparam int unsigned WCNT_W = $clog2(WRITES + 1),
    localparam int unsigned WPTR_W = $clog2(WRITES)
) (
    input  logic                                           i_clk,
    input  logic                                           i_rst_n,
    input  logic                                           i_job_valid,
    input  copy_job_t                                      i_job,
    output logic      [       CNT_W-1:0]                   o_jobs,
    // Directions with a job whose retire has not been taken
    output logic      [       DEPTH-1:0]                   o_wait_valid,
    output logic      [       DEPTH-1:0][STATE_ADDR_W-1:0] o_wait_addr,
    output logic                                           o_rq_valid,
    input  logic                                           i_rq_ready,
    output sb_req_t                                        o_rq,
    input  logic                                           i_rs_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the status of a write answer is read
    input  sb_rsp_t                                        i_rs,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                           o_cand_valid,
    output ritem_t                                         o_cand,
    output logic      [STATE_ADDR_W-1:0]                   o_cand_addr,
    input  logic                                           i_cand_take
);

  typedef struct packed {
    logic [SLOT_BITS-1:0] slot;
    logic [PTR_W-1:0] job;
  } write_t;

  copy_job_t [DEPTH-1:0] job_r;
  logic [DEPTH-1:0] used_r;
  logic [DEPTH-1:0] issued_all_r;
  logic [DEPTH-1:0][WCNT_W-1:0] issued_r;
  logic [DEPTH-1:0][WCNT_W-1:0] answered_r;
  logic [DEPTH-1:0][SLICES-1:0] bad_r;
  logic [SLOT_BITS-1:0] slice;
  logic [PTR_W-1:0] head_r;
  logic [PTR_W-1:0] tail_r;
  logic [PTR_W-1:0] issue_r;
  logic [CNT_W-1:0] count_r;
  logic [CNT_W-1:0] to_issue_r;
  logic [REL_W-1:0] cursor_r;
  logic cursor_valid_r;

  write_t [WRITES-1:0] write_r;
  logic [WPTR_W-1:0] write_head_r;
  logic [WPTR_W-1:0] write_tail_r;
  logic [WCNT_W-1:0] write_count_r;

  // The retire fields of a job are read at its answer, and the top slot bits are not needed
  /* verilator lint_off UNUSEDSIGNAL */
  copy_job_t issue_job_r;
  logic [15:0] stream_low;
  /* verilator lint_on UNUSEDSIGNAL */
  logic issuing;
  logic in_range;
  logic [REL_W-1:0] skip_to;
  logic [REL_W-1:0] piece_end;
  logic [REL_W-1:0] slice_end;
  logic fire;
  logic job_issued;
  logic take_done;

  assign issuing = to_issue_r != '0;

  // Where the cursor stands: in_range a buffered range it jumps to the range's end, otherwise the
  // piece runs to the next range, the slice end or the end of the segment
  always_comb begin
    in_range = 1'b0;
    skip_to = '0;
    piece_end = issue_job_r.stop;
    stream_low = issue_job_r.base + 16'(cursor_r);
    slice_end = cursor_r + REL_W'(SLICE_BYTES) - REL_W'(stream_low[7:0]);
    for (int i = 0; i < MAX_RANGES; i++) begin
      if (issue_job_r.valid[i] && issue_job_r.start_rel[i] <= cursor_r &&
          cursor_r < issue_job_r.stop_rel[i]) begin
        in_range = 1'b1;
        skip_to  = issue_job_r.stop_rel[i];
      end
      if (issue_job_r.valid[i] && issue_job_r.start_rel[i] > cursor_r &&
          issue_job_r.start_rel[i] < piece_end) begin
        piece_end = issue_job_r.start_rel[i];
      end
    end
    if (slice_end < piece_end) begin
      piece_end = slice_end;
    end
  end

  assign slice = stream_low[8+:SLOT_BITS];

  always_comb begin
    o_rq = '0;
    o_rq.op = SB_WRITE_PS;
    o_rq.tag = {TAG_COPY, (SB_TAG_W - 2)'(0)};
    o_rq.block = issue_job_r.blocks[JOB_SLICE_W'(slice-issue_job_r.first_slice)];
    o_rq.offset = stream_low[7:0];
    o_rq.len = (BOFF_W + 1)'(piece_end - cursor_r);
    o_rq.store_cell = issue_job_r.store_cell;
    o_rq.byte_offset = issue_job_r.byte_base + FLEN_W'(cursor_r - issue_job_r.start);
  end

  assign o_rq_valid = i_rst_n && issuing && cursor_valid_r && !in_range &&
      cursor_r < issue_job_r.stop && 32'(write_count_r) < WRITES;
  assign fire = o_rq_valid && i_rq_ready;
  assign job_issued = issuing && cursor_valid_r &&
      ((fire && piece_end >= issue_job_r.stop) ||
       (!in_range && cursor_r >= issue_job_r.stop) || (in_range && skip_to >= issue_job_r.stop));


  // Jobs in order: issued one by one, answered in the same order
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      used_r <= '0;
      issued_all_r <= '0;
      head_r <= '0;
      tail_r <= '0;
      issue_r <= '0;
      count_r <= '0;
      to_issue_r <= '0;
      cursor_valid_r <= 1'b0;
    end else begin
      if (i_job_valid) begin
        used_r[tail_r] <= 1'b1;
        issued_all_r[tail_r] <= 1'b0;
        tail_r <= tail_r + 1'b1;
      end
      if (take_done) begin
        used_r[head_r] <= 1'b0;
        head_r <= head_r + 1'b1;
      end
      count_r <= count_r + CNT_W'(i_job_valid) - CNT_W'(take_done);
      to_issue_r <= to_issue_r + CNT_W'(i_job_valid) - CNT_W'(job_issued);
      if (job_issued) begin
        issued_all_r[issue_r] <= 1'b1;
        issue_r <= issue_r + 1'b1;
        cursor_valid_r <= 1'b0;
      end else if (issuing && !cursor_valid_r) begin
        cursor_r <= job_r[issue_r].start;
        cursor_valid_r <= 1'b1;
      end else if (issuing && in_range) begin
        cursor_r <= skip_to;
      end else if (fire) begin
        cursor_r <= piece_end;
      end
    end
  end

  // The job being issued is copied as its walk starts, so the requests do not wait for the
  // selection among the entries
  always_ff @(posedge i_clk) begin
    if (issuing && !cursor_valid_r) begin
      issue_job_r <= job_r[issue_r];
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_job_valid) begin
      job_r[tail_r] <= i_job;
      issued_r[tail_r] <= '0;
      answered_r[tail_r] <= '0;
      bad_r[tail_r] <= '0;
    end
    if (fire) begin
      issued_r[issue_r] <= issued_r[issue_r] + 1'b1;
    end
    if (i_rs_valid) begin
      answered_r[write_r[write_head_r].job] <= answered_r[write_r[write_head_r].job] + 1'b1;
      if (i_rs.status != SBS_OK) begin
        bad_r[write_r[write_head_r].job][write_r[write_head_r].slot] <= 1'b1;
      end
    end
  end

  assign o_jobs = count_r;

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      o_wait_valid[i] = used_r[i];
      o_wait_addr[i]  = {job_r[i].engine, job_r[i].ecell, job_r[i].cdir};
    end
  end

  // Writes waiting for their answers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_head_r  <= '0;
      write_tail_r  <= '0;
      write_count_r <= '0;
    end else begin
      if (fire) begin
        write_tail_r <= write_tail_r + 1'b1;
      end
      if (i_rs_valid) begin
        write_head_r <= write_head_r + 1'b1;
      end
      write_count_r <= write_count_r + WCNT_W'(fire) - WCNT_W'(i_rs_valid);
    end
  end

  always_ff @(posedge i_clk) begin
    if (fire) begin
      write_r[write_tail_r] <= '{slot: slice, job: issue_r};
    end
  end

  // The oldest job, once every write of it is answered
  always_comb begin
    o_cand = '0;
    o_cand.kind = KIND_COPIED;
    o_cand.internal = 1'b1;
    o_cand.engine = job_r[head_r].engine;
    o_cand.ecell = job_r[head_r].ecell;
    o_cand.flow_id = job_r[head_r].flow_id;
    o_cand.cdir = job_r[head_r].cdir;
    o_cand.rdir = job_r[head_r].cdir;
    o_cand.retire = 1'b1;
    o_cand.store_cell = job_r[head_r].store_cell;
    o_cand.bad = bad_r[head_r];
  end

  assign o_cand_addr = {job_r[head_r].engine, job_r[head_r].ecell, job_r[head_r].cdir};
  assign o_cand_valid = i_rst_n && used_r[head_r] && issued_all_r[head_r] &&
      answered_r[head_r] == issued_r[head_r];
  assign take_done = o_cand_valid && i_cand_take;

`ifndef SYNTHESIS
  // Assertions
  a_job_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_job_valid |-> 32'(count_r) < DEPTH)
  else $error("mly_reasm_copy: job pushed into a full queue");
  a_answer_issued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rs_valid |-> write_count_r != '0)
  else $error("mly_reasm_copy: write answer without a write");
  a_piece_in_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rq_valid |-> 32'(o_rq.offset) + 32'(o_rq.len) <= SLICE_BYTES && o_rq.len != '0)
  else $error("mly_reasm_copy: piece crosses its block");
`endif

endmodule
