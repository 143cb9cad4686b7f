// Segment-memory upkeep of the out-of-order path. Each job writes the reassembly record, the fields
// of one direction in it or the new entries of an index block, one line per request, and then frees
// the index block and the record that are no longer needed. A job carries what it writes, as the
// last stage left the slot.
module mly_reasm_meta
  import mly_pkg::*;
  import mly_reasm_pkg::*;
#(
    parameter  int unsigned DEPTH = 4,
    localparam int unsigned CNT_W = $clog2(DEPTH + 2),
    localparam int unsigned PTR_W = $clog2(DEPTH)
) (
    input  logic                                          i_clk,
    input  logic                                          i_rst_n,
    input  logic                                          i_job_valid,
    input  meta_job_t                                     i_job,
    output logic      [      CNT_W-1:0]                   o_jobs,
    // Directions with a job queued or being sent
    output logic      [        DEPTH:0]                   o_wait_valid,
    output logic      [        DEPTH:0][STATE_ADDR_W-1:0] o_wait_addr,
    // A job ends
    output logic                                          o_done,
    output logic      [SLOT_ADDR_W-1:0]                   o_done_slot,
    output logic                                          o_rq_valid,
    input  logic                                          i_rq_ready,
    output sb_req_t                                       o_rq
);

  localparam int unsigned LINES = LINES_PER_BLOCK;
  localparam int unsigned STEP_DIR = LINES;
  localparam int unsigned STEP_ENTRIES = LINES + 2;
  localparam int unsigned STEP_FREE_INDEX = STEP_ENTRIES + LINES;
  localparam int unsigned STEP_FREE_RECORD = STEP_FREE_INDEX + 1;
  localparam int unsigned STEPS = STEP_FREE_RECORD + 1;
  localparam int unsigned STEP_W = $clog2(STEPS);
  localparam int unsigned ENTRIES_PER_LINE = SLICES / LINES;
  localparam int unsigned DIR_BYTES = $bits(rdir_t) / 8;

  meta_job_t [DEPTH-1:0] queue_r;
  logic [DEPTH-1:0] queue_valid_r;
  logic [PTR_W-1:0] head_r;
  logic [PTR_W-1:0] tail_r;
  logic [CNT_W-1:0] queued_r;
  logic active_r;
  meta_job_t job_r;
  logic [STEPS-1:0] done_r;
  logic [STEPS-1:0] todo;
  logic [STEPS-1:0] left;
  logic [STEP_W-1:0] step;
  logic fire;
  logic finish;
  rrec_t record;
  logic [LINE_W-1:0] line;
  logic [LINE_W-1:0] dir_first;

  // Waiting jobs
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue_valid_r <= '0;
      head_r <= '0;
      tail_r <= '0;
      queued_r <= '0;
      active_r <= 1'b0;
      done_r <= '0;
    end else begin
      if (i_job_valid) begin
        queue_valid_r[tail_r] <= 1'b1;
        tail_r <= (32'(tail_r) == DEPTH - 1) ? '0 : tail_r + 1'b1;
      end
      if (!active_r && queued_r != '0) begin
        queue_valid_r[head_r] <= 1'b0;
        head_r <= (32'(head_r) == DEPTH - 1) ? '0 : head_r + 1'b1;
        active_r <= 1'b1;
        done_r <= '0;
      end else if (finish) begin
        active_r <= 1'b0;
      end else if (fire) begin
        done_r[step] <= 1'b1;
      end
      queued_r <= queued_r + CNT_W'(i_job_valid) - CNT_W'(!active_r && queued_r != '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_job_valid) begin
      queue_r[tail_r] <= i_job;
    end
    if (!active_r && queued_r != '0) begin
      job_r <= queue_r[head_r];
    end
  end

  assign o_jobs = queued_r + CNT_W'(active_r);
  assign o_done = finish;
  assign o_done_slot = job_r.slot;

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      o_wait_valid[i] = queue_valid_r[i];
      o_wait_addr[i]  = {queue_r[i].slot, queue_r[i].dir};
    end
    o_wait_valid[DEPTH] = active_r;
    o_wait_addr[DEPTH]  = {job_r.slot, job_r.dir};
  end

  // Steps of the job: record lines, the two lines that hold the direction, index lines, frees
  assign dir_first = job_r.dir ? LINE_W'(1) : LINE_W'(0);

  always_comb begin
    todo = '0;
    for (int l = 0; l < LINES; l++) begin
      todo[l] = job_r.write_record;
      todo[STEP_ENTRIES+l] = job_r.entries[l*ENTRIES_PER_LINE+:ENTRIES_PER_LINE] != '0;
    end
    todo[STEP_DIR] = job_r.write_dir;
    todo[STEP_DIR+1] = job_r.write_dir;
    todo[STEP_FREE_INDEX] = job_r.free_index;
    todo[STEP_FREE_RECORD] = job_r.free_record;
    left = todo & ~done_r;
    step = '0;
    for (int s = STEPS - 1; s >= 0; s--) begin
      if (left[s]) begin
        step = STEP_W'(s);
      end
    end
  end

  assign o_rq_valid = i_rst_n && active_r && left != '0;
  assign fire = o_rq_valid && i_rq_ready;
  assign finish = active_r && (left == '0 || (fire && (left & ~(STEPS'(1) << step)) == '0));

  // The record with this direction's fields only
  always_comb begin
    rdir_t fields;
    fields = '0;
    for (int i = 0; i < MAX_RANGES; i++) begin
      if (RANGE_W'(i) < job_r.count) begin
        fields.ranges[i] = '{start: job_r.ranges[i].start, stop: job_r.ranges[i].stop};
        if (job_r.ranges[i].fin) begin
          fields.fin_valid = 1'b1;
          fields.fin_seq   = job_r.ranges[i].stop;
        end
      end
    end
    fields.range_count = 4'(job_r.count);
    fields.processed   = job_r.processed;
    fields.window_base = job_r.window_base;
    fields.index_valid = 1'b1;
    fields.index_block = job_r.index_block;
    fields.hole_since  = job_r.hole_since;
    if (job_r.dir_clear) begin
      fields = '0;
    end
    record = '0;
    record.body.key = job_r.key;
    record.body.flow_id = job_r.flow_id;
    record.body.dirs[job_r.dir] = fields;
  end

  always_comb begin
    logic [KEEP_W-1:0] strb;
    logic [DATA_W-1:0] data;
    logic [SLOT_BITS-1:0] slice;
    slice = '0;
    line  = '0;
    strb  = '0;
    data  = '0;
    if (32'(step) < LINES) begin
      line = LINE_W'(step);
      strb = '1;
      data = record[32'(line)*DATA_W+:DATA_W];
    end else if (32'(step) < STEP_ENTRIES) begin
      line = dir_first + LINE_W'(32'(step) - STEP_DIR);
      data = record[32'(line)*DATA_W+:DATA_W];
      for (int b = 0; b < KEEP_W; b++) begin
        strb[b] = 32'(line) * KEEP_W + b >= 32'(job_r.dir) * DIR_BYTES &&
            32'(line) * KEEP_W + b < (32'(job_r.dir) + 1) * DIR_BYTES;
      end
    end else begin
      line = LINE_W'(32'(step) - STEP_ENTRIES);
      for (int e = 0; e < ENTRIES_PER_LINE; e++) begin
        slice = SLOT_BITS'(32'(line) * ENTRIES_PER_LINE + e);
        if (job_r.entries[slice]) begin
          data[32*e+:32] = {1'b1, 11'b0, job_r.blocks[JOB_SLICE_W'(slice-job_r.first_slice)]};
          strb[4*e+:4]   = '1;
        end
      end
    end

    o_rq = '0;
    o_rq.tag = {TAG_META, (SB_TAG_W - 2)'(0)};
    if (32'(step) == STEP_FREE_INDEX) begin
      o_rq.op = SB_FREE;
      o_rq.block = job_r.index_block;
      o_rq.src_ipv6 = job_r.src_ipv6;
      o_rq.src_addr = job_r.src_addr;
    end else if (32'(step) == STEP_FREE_RECORD) begin
      o_rq.op = SB_FREE;
      o_rq.block = job_r.record_block;
      o_rq.src_ipv6 = job_r.record_src_ipv6;
      o_rq.src_addr = job_r.record_src_addr;
    end else begin
      o_rq.op = SB_WRITE;
      o_rq.block = (32'(step) < STEP_ENTRIES) ? job_r.record_block : job_r.index_block;
      o_rq.line = line;
      o_rq.last = 1'b1;
      o_rq.data = data;
      o_rq.strb = strb;
    end
  end

`ifndef SYNTHESIS
  // Assertions
  a_job_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_job_valid |-> 32'(queued_r) < DEPTH)
  else $error("mly_reasm_meta: job pushed into a full queue");
  a_rq_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rq_valid && !i_rq_ready |=> o_rq_valid && $stable(
      o_rq
  ))
  else $error("mly_reasm_meta: request changed while waiting");
  a_record_fits :
  assert property (@(posedge i_clk) $bits(rrec_t) == LINES * DATA_W)
  else $error("mly_reasm_meta: the reassembly record is not one block");
`endif

endmodule
