// Segment buffer: directed cases for ordering, quotas, pool edges and eviction, then random traffic
module tb_sbuf;
  import mly_pkg::*;

  timeunit 1ns; timeprecision 100ps;

  localparam int unsigned NB = 600;
  localparam int unsigned CACHE = 128;
  localparam int unsigned RING = 64;
  localparam int unsigned GAP = 16;
  localparam int unsigned FLOWS = 12;
  localparam int unsigned LINES = (NB + 1) * LINES_PER_BLOCK;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  cfg_t cfg;
  logic rq_valid;
  logic rq_ready;
  sb_req_t rq;
  logic rs_valid;
  logic rs_ready;
  sb_rsp_t rs;
  logic out_valid;
  logic out_ready;
  ps_rd_req_t out_req;
  logic [BLOCK_W-1:0] out_block;
  logic out_free;
  logic out_rsp_valid;
  ps_rd_rsp_t out_rsp;
  logic out_rsp_err;
  logic evt_valid;
  logic evt_ready;
  event_t evt;
  logic ps_valid;
  logic ps_ready;
  ps_rd_req_t ps_req;
  logic ps_rsp_valid;
  ps_rd_rsp_t ps_rsp;
  logic evict_valid;
  logic evict_ready;
  icmd_t evict;
  logic aw_valid;
  logic aw_ready;
  axi_a_t aw;
  logic w_valid;
  logic w_ready;
  axi_w_t w;
  logic b_valid;
  logic b_ready;
  axi_b_t b;
  logic ar_valid;
  logic ar_ready;
  axi_a_t ar;
  logic r_valid;
  logic r_ready;
  axi_r_t r;
  logic [BLOCK_W-1:0] free_blocks;
  cnt_inc_t cnt_inc;
  logic [TS_W-1:0] now_ts;

  mly_sbuf #(
      .NUM_BLOCKS  (NB),
      .CACHE_DEPTH (CACHE),
      .RING_ENTRIES(RING),
      .EVICT_GAP   (GAP)
  ) dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_cfg          (cfg),
      .i_now_ts       (now_ts),
      .i_rq_valid     (rq_valid),
      .o_rq_ready     (rq_ready),
      .i_rq           (rq),
      .o_rs_valid     (rs_valid),
      .i_rs_ready     (rs_ready),
      .o_rs           (rs),
      .i_out_valid    (out_valid),
      .o_out_ready    (out_ready),
      .i_out          (out_req),
      .i_out_block    (out_block),
      .i_out_free     (out_free),
      .o_out_rsp_valid(out_rsp_valid),
      .o_out_rsp      (out_rsp),
      .o_out_rsp_err  (out_rsp_err),
      .o_ps_valid     (ps_valid),
      .i_ps_ready     (ps_ready),
      .o_ps           (ps_req),
      .i_ps_rsp_valid (ps_rsp_valid),
      .i_ps_rsp       (ps_rsp),
      .o_evict_valid  (evict_valid),
      .i_evict_ready  (evict_ready),
      .o_evict        (evict),
      .o_aw_valid     (aw_valid),
      .i_aw_ready     (aw_ready),
      .o_aw           (aw),
      .o_w_valid      (w_valid),
      .i_w_ready      (w_ready),
      .o_w            (w),
      .i_b_valid      (b_valid),
      .o_b_ready      (b_ready),
      .i_b            (b),
      .o_ar_valid     (ar_valid),
      .i_ar_ready     (ar_ready),
      .o_ar           (ar),
      .i_r_valid      (r_valid),
      .o_r_ready      (r_ready),
      .i_r            (r),
      .o_evt_valid    (evt_valid),
      .i_evt_ready    (evt_ready),
      .o_evt          (evt),
      .o_free_blocks  (free_blocks),
      .o_cnt_inc      (cnt_inc)
  );

  tb_sbuf_mem u_mem (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_aw_valid(aw_valid && rst_n),
      .o_aw_ready(aw_ready),
      .i_aw      (aw),
      .i_w_valid (w_valid && rst_n),
      .o_w_ready (w_ready),
      .i_w       (w),
      .o_b_valid (b_valid),
      .i_b_ready (b_ready),
      .o_b       (b),
      .i_ar_valid(ar_valid && rst_n),
      .o_ar_ready(ar_ready),
      .i_ar      (ar),
      .o_r_valid (r_valid),
      .i_r_ready (r_ready),
      .o_r       (r)
  );

  // Reduced pool of a small top-level build, run alone under +small_pool
  tb_sbuf_small u_small (.i_clk(clk));

  int unsigned errors = 0;
  int unsigned seed = 1;
  bit err_mode = 0;
  bit reset_mid = 0;
  int unsigned same_line_rounds = 4;
  longint unsigned cycle = 0;
  int unsigned rs_ready_percent = 90;
  int unsigned rs_ready_run = 90;

  always_ff @(posedge clk) cycle <= cycle + 1;

  // Block time, far from zero so that a command without it stands out
  localparam logic [TS_W-1:0] TS_BASE = 64'h0123_4567_0000_0000;
  assign now_ts = TS_BASE + TS_W'(cycle);

  function automatic void fail(string what);
    errors++;
    if (errors <= 20) $display("ERROR @%0d: %s", cycle, what);
  endfunction

  // Frame bytes of the packet store
  function automatic logic [7:0] frame_byte(int unsigned store, int unsigned index);
    return 8'((store * 37) ^ (index * 11) ^ (index >> 7) ^ 8'h5a);
  endfunction

  // Packet store: answers in order, one beat per cycle, a few cycles late, no back-pressure
  typedef struct {
    ps_rd_req_t req;
    longint unsigned due;
  } ps_job_t;
  ps_job_t ps_q[$];
  int unsigned ps_beat = 0;
  int unsigned ps_ready_percent = 70;

  always @(posedge clk) begin
    ps_rsp_valid <= 1'b0;
    if (!rst_n) begin
      ps_q.delete();
      ps_beat = 0;
      ps_ready <= 1'b0;
    end else begin
      if (ps_valid && ps_ready) ps_q.push_back('{req: ps_req, due: cycle + 2 + $urandom % 4});
      if (ps_q.size() != 0 && ps_q[0].due <= cycle) begin
        automatic logic [DATA_W-1:0] data;
        automatic int unsigned beat_index = int'(ps_q[0].req.first_beat) + ps_beat;
        for (int i = 0; i < BEAT_BYTES; i++) begin
          data[8*i+:8] = frame_byte(int'(ps_q[0].req.store_cell), beat_index * BEAT_BYTES + i);
        end
        ps_rsp_valid <= 1'b1;
        ps_rsp.data  <= data;
        ps_rsp.tag   <= ps_q[0].req.tag;
        ps_beat++;
        ps_rsp.last <= ps_beat == int'(ps_q[0].req.beats);
        if (ps_beat == int'(ps_q[0].req.beats)) begin
          ps_beat = 0;
          void'(ps_q.pop_front());
        end
      end
      ps_ready <= ($urandom % 100) < ps_ready_percent;
    end
  end

  // Expected contents of block lines
  logic [DATA_W-1:0] exp_data[LINES];
  logic [KEEP_W-1:0] exp_known[LINES];
  int unsigned err_gen[LINES];
  // Lines whose last write failed since their block was handed out
  bit bad_line[LINES];

  // Ownership as the testbench sees it
  bit owned[NB+1];
  bit handed[NB+1];
  int flow_of[NB+1];
  int unsigned reading[NB+1];
  int unsigned staged[NB+1];
  int unsigned at_port[NB+1];
  int unsigned flow_held[FLOWS];
  bit flow_busy[FLOWS];
  logic [127:0] flow_src[FLOWS];
  bit flow_v6[FLOWS];
  int unsigned owned_count = 0;
  int unsigned allocs_open = 0;

  // Requests
  sb_req_t rq_q[$];
  int unsigned next_tag = 0;

  typedef struct {
    bit alloc;
    int flow;
    logic [128:0] source;
    int unsigned held;
    bit record;
    // A free that gives no charge back
    bit keep;
  } qop_t;
  qop_t qops[$];
  int unsigned prefix_count[PREFIX_ENTRIES];
  int prefix_index_of[logic [128:0]];
  bit strict_no_block = 0;

  typedef struct {
    int unsigned tag;
    int unsigned block;
    int unsigned first;
    int unsigned count;
    int unsigned got;
    logic [DATA_W-1:0] data[4];
    logic [KEEP_W-1:0] known[4];
    int unsigned gen[4];
    bit free;
    bit may_err;
    bit must_err;
  } read_t;
  read_t rd_q [$];
  read_t out_q[$];

  typedef struct {
    int unsigned tag;
    int unsigned block;
    bit predictable;
    bit differ;
    int unsigned first;
    int unsigned last;
    int unsigned gen[4];
    int unsigned lines[4];
    int unsigned nlines;
    bit may_err;
    bit must_err;
  } cmp_t;
  cmp_t cmp_q[$];

  typedef struct {
    int unsigned tag;
    int unsigned block;
    int unsigned first;
    int unsigned last;
  } wr_t;
  wr_t wr_q[$];

  // Counts seen
  int unsigned seen_flow_quota = 0;
  int unsigned seen_prefix_quota = 0;
  int unsigned seen_no_block = 0;
  int unsigned seen_ok = 0;
  int unsigned seen_rd_err = 0;
  int unsigned seen_wr_err = 0;
  int unsigned seen_differ = 0;
  int unsigned checked_bytes = 0;
  int unsigned cnt_seen[NUM_COUNTERS];

  // Eviction list as the testbench sees it
  sb_owner_t ring_model[$];
  int unsigned evictions = 0;
  longint unsigned last_evict = 0;
  bit evict_strict = 1;

  function automatic logic [128:0] source_of(int flow);
    logic [127:0] mask;
    mask = flow_v6[flow] ? ~(128'(0)) << (128 - int'(cfg.prefix_v6)) :
        {96'b0, ~(32'(0)) << (32 - int'(cfg.prefix_v4))};
    return {flow_v6[flow], flow_src[flow] & mask};
  endfunction

  function automatic int unsigned new_tag();
    next_tag = (next_tag + 1) % (1 << SB_TAG_W);
    return next_tag;
  endfunction

  function automatic sb_owner_t owner_of(int flow);
    sb_owner_t o;
    o = '0;
    o.key.ipv6 = flow_v6[flow];
    o.key.addr_lo = flow_src[flow];
    o.key.port_lo = 16'(1000 + flow);
    o.key.proto = PROTO_TCP;
    o.flow_id.bucket = BUCKET_W'(flow * 3 + 1);
    o.flow_id.way = WAY_W'(flow);
    o.flow_id.gen = 8'(flow + 1);
    return o;
  endfunction

  // Request makers; each updates the expected state in request order
  task automatic alloc(int flow, bit record);
    sb_req_t q;
    q = '0;
    q.op = SB_ALLOC;
    q.tag = SB_TAG_W'(new_tag());
    q.held = 16'(flow_held[flow]);
    q.src_ipv6 = flow_v6[flow];
    q.src_addr = flow_src[flow];
    q.record = record;
    q.owner = owner_of(flow);
    flow_busy[flow] = 1;
    allocs_open++;
    qops.push_back('{alloc: 1, flow : flow, source: source_of(flow), held: flow_held[flow],
                   record: record, keep: 0});
    rq_q.push_back(q);
  endtask

  task automatic free_block(int unsigned block, bit handoff, bit keep = 0);
    sb_req_t q;
    int flow = flow_of[block];
    q = '0;
    q.op = SB_FREE;
    q.block = BLOCK_W'(block);
    q.src_ipv6 = flow_v6[flow];
    q.src_addr = flow_src[flow];
    q.handoff = handoff;
    q.keep_charge = keep;
    qops.push_back('{alloc: 0, flow : flow, source: source_of(flow), held: 0, record: 0,
                   keep: keep});
    owned[block] = 0;
    owned_count--;
    flow_held[flow]--;
    if (handoff) handed[block] = 1;
    rq_q.push_back(q);
  endtask

  task automatic write_lines(int unsigned block, int unsigned first, int unsigned count,
                             logic [KEEP_W-1:0] strb = '0);
    int unsigned tag = new_tag();
    for (int k = 0; k <= int'(count); k++) begin
      sb_req_t q;
      int unsigned line = block * LINES_PER_BLOCK + first + k;
      q = '0;
      q.op = SB_WRITE;
      q.tag = SB_TAG_W'(tag);
      q.block = BLOCK_W'(block);
      q.line = LINE_W'(first + k);
      q.count = LINE_W'(count);
      q.last = k == int'(count);
      for (int i = 0; i < DATA_W / 32; i++) q.data[32*i+:32] = $urandom;
      q.strb = (strb != '0) ? strb : ($urandom % 2) ? '1 : {$urandom, $urandom};
      for (int i = 0; i < KEEP_W; i++) begin
        if (q.strb[i]) begin
          exp_data[line][8*i+:8] = q.data[8*i+:8];
          exp_known[line][i] = 1'b1;
        end
      end
      rq_q.push_back(q);
    end
    wr_q.push_back('{tag: tag, block: block, first: first, last: first + count});
    staged[block]++;
  endtask

  task automatic write_ps(int unsigned block, int unsigned offset, int unsigned len,
                          int unsigned store, int unsigned frame_offset);
    sb_req_t q;
    int unsigned tag = new_tag();
    q = '0;
    q.op = SB_WRITE_PS;
    q.tag = SB_TAG_W'(tag);
    q.block = BLOCK_W'(block);
    q.offset = BOFF_W'(offset);
    q.len = (BOFF_W + 1)'(len);
    q.store_cell = PS_CELL_W'(store);
    q.byte_offset = FLEN_W'(frame_offset);
    for (int i = 0; i < int'(len); i++) begin
      int unsigned pos = offset + i;
      int unsigned line = block * LINES_PER_BLOCK + pos / 64;
      exp_data[line][8*(pos%64)+:8] = frame_byte(store, frame_offset + i);
      exp_known[line][pos%64] = 1'b1;
    end
    wr_q.push_back('{tag: tag, block: block, first: offset / 64, last: (offset + len - 1) / 64
                   });
    staged[block]++;
    rq_q.push_back(q);
  endtask

  // A read may fail only under error injection, behind a write that may still fail, or over a
  // line whose write failed
  function automatic bit may_fail(int unsigned block, int unsigned first, int unsigned last);
    if (u_mem.rd_err_permille != 0 || staged[block] != 0 || at_port[block] != 0) return 1;
    for (int unsigned k = first; k <= last; k++) begin
      if (bad_line[block*LINES_PER_BLOCK+k]) return 1;
    end
    return 0;
  endfunction

  function automatic read_t snapshot(int unsigned block, int unsigned first, int unsigned count);
    read_t e;
    e.block = block;
    e.first = first;
    e.count = count;
    e.got = 0;
    e.free = 0;
    e.may_err = may_fail(block, first, first + count);
    e.must_err = 0;
    for (int k = 0; k <= int'(count); k++) begin
      int unsigned line = block * LINES_PER_BLOCK + first + k;
      e.data[k]  = exp_data[line];
      e.known[k] = exp_known[line];
      e.gen[k]   = err_gen[line];
    end
    return e;
  endfunction

  task automatic read_lines(int unsigned block, int unsigned first, int unsigned count);
    sb_req_t q;
    read_t   e = snapshot(block, first, count);
    e.tag = new_tag();
    q = '0;
    q.op = SB_READ;
    q.tag = SB_TAG_W'(e.tag);
    q.block = BLOCK_W'(block);
    q.line = LINE_W'(first);
    q.count = LINE_W'(count);
    reading[block]++;
    rd_q.push_back(e);
    rq_q.push_back(q);
  endtask

  task automatic compare(int unsigned block, int unsigned offset, int unsigned len,
                         int unsigned store, int unsigned frame_offset);
    sb_req_t q;
    cmp_t c;
    c.tag = new_tag();
    c.block = block;
    c.predictable = 1;
    c.differ = 0;
    c.first = 0;
    c.last = 0;
    c.nlines = (offset + len - 1) / 64 - offset / 64 + 1;
    c.may_err = may_fail(block, offset / 64, (offset + len - 1) / 64);
    c.must_err = 0;
    for (int k = 0; k < int'(c.nlines); k++) begin
      c.lines[k] = block * LINES_PER_BLOCK + offset / 64 + k;
      c.gen[k]   = err_gen[c.lines[k]];
    end
    for (int i = 0; i < int'(len); i++) begin
      int unsigned pos = offset + i;
      int unsigned line = block * LINES_PER_BLOCK + pos / 64;
      if (!exp_known[line][pos%64]) c.predictable = 0;
      else if (exp_data[line][8*(pos%64)+:8] != frame_byte(store, frame_offset + i)) begin
        if (!c.differ) c.first = i;
        c.differ = 1;
        c.last   = i;
      end
    end
    q = '0;
    q.op = SB_COMPARE;
    q.tag = SB_TAG_W'(c.tag);
    q.block = BLOCK_W'(block);
    q.offset = BOFF_W'(offset);
    q.len = (BOFF_W + 1)'(len);
    q.store_cell = PS_CELL_W'(store);
    q.byte_offset = FLEN_W'(frame_offset);
    reading[block]++;
    cmp_q.push_back(c);
    rq_q.push_back(q);
  endtask

  // mly_out reads, in order
  ps_rd_req_t out_pending[$];
  logic [BLOCK_W-1:0] out_block_pending[$];
  bit out_free_pending[$];

  task automatic out_read(int unsigned block, int unsigned first, int unsigned beats, bit free);
    ps_rd_req_t q;
    read_t e = snapshot(block, first, beats - 1);
    e.free = free;
    q = '0;
    q.first_beat = 5'(first);
    q.beats = 6'(beats);
    q.tag = 8'(out_q.size() + out_pending.size());
    reading[block]++;
    out_q.push_back(e);
    out_pending.push_back(q);
    out_block_pending.push_back(BLOCK_W'(block));
    out_free_pending.push_back(free);
  endtask

  // Drivers
  always @(posedge clk) begin
    if (!rst_n) begin
      rq_valid  <= 1'b0;
      out_valid <= 1'b0;
    end else begin
      if (rq_valid && rq_ready) begin
        void'(rq_q.pop_front());
      end
      if (rq_q.size() != 0) begin
        rq_valid <= 1'b1;
        rq <= rq_q[0];
      end else begin
        rq_valid <= 1'b0;
      end
      if (out_valid && out_ready) begin
        void'(out_pending.pop_front());
        void'(out_block_pending.pop_front());
        void'(out_free_pending.pop_front());
      end
      if (out_pending.size() != 0) begin
        out_valid <= 1'b1;
        out_req   <= out_pending[0];
        out_block <= out_block_pending[0];
        out_free  <= out_free_pending[0];
      end else begin
        out_valid <= 1'b0;
      end
    end
    rs_ready <= ($urandom % 100) < rs_ready_percent;
    evict_ready <= ($urandom % 100) < 70;
  end

  // Writes as seen at the port: accepted, issued, answered, each ID in its own order
  localparam int unsigned PORT_IDS = 8;
  int unsigned aw_blocks[PORT_IDS][$];
  axi_a_t aw_seen[PORT_IDS][$];

  // Port events of one block, for the cases that follow a line
  int watch_block = -1;
  longint unsigned watch_aw_cycle[$];
  int unsigned watch_aw_id[$];
  longint unsigned watch_b_cycle[$];
  longint unsigned watch_ar_cycle[$];

  task automatic watch(int blk);
    watch_block = blk;
    watch_aw_cycle.delete();
    watch_aw_id.delete();
    watch_b_cycle.delete();
    watch_ar_cycle.delete();
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      if (aw_valid && aw_ready) begin
        automatic int unsigned blk = int'(aw.addr >> 8);
        automatic int unsigned id = int'(aw.id) % PORT_IDS;
        aw_blocks[id].push_back(blk);
        aw_seen[id].push_back(aw);
        if (aw.addr < 34'h2_0000_0000 && blk <= NB) begin
          if (staged[blk] == 0)
            fail($sformatf(
                 "write to block %0d that nobody staged (addr %h len %0d)", blk, aw.addr, aw.len));
          else staged[blk]--;
          at_port[blk]++;
        end
        if (aw.addr < 34'h2_0000_0000 && int'(blk) == watch_block) begin
          watch_aw_cycle.push_back(cycle);
          watch_aw_id.push_back(int'(aw.id));
        end
      end
      if (b_valid && b_ready) begin
        automatic int unsigned id = int'(b.id) % PORT_IDS;
        automatic int unsigned blk;
        automatic axi_a_t a;
        if (aw_seen[id].size() == 0) begin
          fail($sformatf("write answer on ID %0d without a write", b.id));
        end else begin
          blk = aw_blocks[id].pop_front();
          a   = aw_seen[id].pop_front();
          if (blk <= NB && at_port[blk] != 0) at_port[blk]--;
          // A failed write leaves its lines unknown from the moment memory answers
          if (b.resp != AXI_OKAY && a.addr < 34'h2_0000_0000 && blk <= NB) begin
            for (int k = 0; k <= int'(a.len); k++) begin
              automatic int unsigned line = int'(a.addr >> 6) + k;
              err_gen[line]++;
              exp_known[line] = '0;
              bad_line[line]  = 1;
            end
          end
          if (a.addr < 34'h2_0000_0000 && int'(blk) == watch_block) watch_b_cycle.push_back(cycle);
        end
      end
      // Finding 1 at the port: no read overlaps a write that memory has not answered
      if (ar_valid && ar_ready) begin
        automatic longint unsigned line = longint'(ar.addr) >> 6;
        if (u_mem.write_pending(line, int'(ar.len) + 1)) begin
          fail($sformatf("read of line 0x%0h issued over an unanswered write", line));
        end
        if (ar.addr < 34'h2_0000_0000 && int'(ar.addr >> 8) == watch_block) begin
          watch_ar_cycle.push_back(cycle);
        end
      end
    end else begin
      for (int id = 0; id < PORT_IDS; id++) begin
        aw_blocks[id].delete();
        aw_seen[id].delete();
      end
    end
  end

  // Memory-error events, taken with random stalls
  int unsigned evt_rd = 0;
  int unsigned evt_wr = 0;
  int unsigned evt_ready_pct = 75;

  initial void'($value$plusargs("evt_ready=%d", evt_ready_pct));

  always @(posedge clk) begin
    evt_ready <= ($urandom % 100) < evt_ready_pct;
    if (rst_n && evt_valid && evt_ready) begin
      event_t expected = '0;
      expected.body.etype  = EVT_MEM_ERROR;
      expected.body.status = {1'b0, evt.body.status[2], 2'd2};
      if (evt != expected) fail($sformatf("memory-error event %h", evt));
      if (evt.body.status[2]) evt_wr++;
      else evt_rd++;
    end
  end

  // Answers
  always @(posedge clk) begin
    if (rst_n && rs_valid && rs_ready) handle_rsp(rs);
    if (rst_n && out_rsp_valid) handle_out(out_rsp, out_rsp_err);
    if (rst_n && evict_valid && evict_ready) handle_evict(evict);
    if (rst_n) begin
      for (int c = 0; c < NUM_COUNTERS; c++) if (cnt_inc[c]) cnt_seen[c]++;
    end
  end

  task automatic apply_frees();
    while (qops.size() != 0 && !qops[0].alloc) begin
      qop_t f = qops.pop_front();
      if (f.keep) continue;
      if (!prefix_index_of.exists(f.source)) fail("free of a prefix never allocated");
      else if (prefix_count[prefix_index_of[f.source]] == 0) fail("prefix count below zero");
      else prefix_count[prefix_index_of[f.source]]--;
    end
  endtask

  task automatic handle_rsp(sb_rsp_t a);
    case (a.op)
      SB_ALLOC: begin
        qop_t op;
        int unsigned index = int'(a.prefix);
        sb_status_e expected;
        apply_frees();
        if (qops.size() == 0) begin
          fail("allocation answer without a request");
          return;
        end
        op = qops.pop_front();
        allocs_open--;
        if (prefix_index_of.exists(op.source) && prefix_index_of[op.source] != int'(index)) begin
          fail("one prefix answered with two counter indexes");
        end
        prefix_index_of[op.source] = index;
        flow_busy[op.flow] = 0;
        if (op.held >= int'(cfg.quota_flow)) expected = SBS_FLOW_QUOTA;
        else if (prefix_count[index] >= int'(cfg.quota_prefix)) expected = SBS_PREFIX_QUOTA;
        else if (a.status == SBS_NO_BLOCK && !strict_no_block) expected = SBS_NO_BLOCK;
        else if (owned_count + count_handed() >= NB && strict_no_block) expected = SBS_NO_BLOCK;
        else expected = SBS_OK;
        if (a.status != expected) begin
          fail($sformatf(
               "allocation of flow %0d: %s, expected %s", op.flow, a.status.name(), expected.name()
               ));
        end
        case (a.status)
          SBS_FLOW_QUOTA: seen_flow_quota++;
          SBS_PREFIX_QUOTA: seen_prefix_quota++;
          SBS_NO_BLOCK: seen_no_block++;
          default: ;
        endcase
        if (a.status == SBS_OK) begin
          int unsigned blk = int'(a.block);
          seen_ok++;
          if (blk == 0 || blk > NB) begin
            fail($sformatf("block %0d out of range", blk));
            return;
          end
          if (owned[blk] || handed[blk]) fail($sformatf("block %0d allocated twice", blk));
          if (staged[blk] != 0 || at_port[blk] != 0) begin
            fail($sformatf("block %0d reused before its last write was answered", blk));
          end
          if (reading[blk] != 0) fail($sformatf("block %0d reused while being read", blk));
          owned[blk] = 1;
          owned_count++;
          flow_of[blk] = op.flow;
          flow_held[op.flow]++;
          prefix_count[index]++;
          for (int k = 0; k < LINES_PER_BLOCK; k++) begin
            exp_known[blk*LINES_PER_BLOCK+k] = '0;
            bad_line[blk*LINES_PER_BLOCK+k]  = 0;
          end
          if (op.record) begin
            ring_model.push_back(owner_of(op.flow));
            if (ring_model.size() > RING && evict_strict) void'(ring_model.pop_front());
          end
        end
      end
      SB_READ: begin
        int unsigned k;
        if (rd_q.size() == 0) begin
          fail("read answer without a request");
          return;
        end
        if (int'(a.tag) != rd_q[0].tag) fail("read answers out of order");
        k = rd_q[0].got;
        if (int'(a.line) != rd_q[0].first + k) fail("read answer of the wrong line");
        if (a.status == SBS_ERR) seen_rd_err++;
        else check_line(a.data, rd_q[0], k, "read");
        check_err(a.status == SBS_ERR, rd_q[0], "read");
        rd_q[0].got++;
        if (a.last != (rd_q[0].got == rd_q[0].count + 1)) fail("read last wrong");
        if (a.last) begin
          reading[rd_q[0].block]--;
          void'(rd_q.pop_front());
        end
      end
      SB_WRITE, SB_WRITE_PS: begin
        int found = -1;
        foreach (wr_q[i]) if (wr_q[i].tag == int'(a.tag) && found < 0) found = i;
        if (found < 0) begin
          fail("write answer without a request");
          return;
        end
        if (a.status == SBS_ERR) seen_wr_err++;
        wr_q.delete(found);
      end
      SB_COMPARE: begin
        cmp_t c;
        bit   stale = 0;
        if (cmp_q.size() == 0 || cmp_q[0].tag != int'(a.tag)) begin
          fail("compare answer out of order");
          return;
        end
        c = cmp_q.pop_front();
        reading[c.block]--;
        if (a.status == SBS_ERR && !c.may_err && !c.must_err) begin
          fail($sformatf("compare of block %0d failed without cause", c.block));
        end
        if (a.status != SBS_ERR && c.must_err) begin
          fail($sformatf("compare of block %0d over a failed write answered", c.block));
        end
        for (int k = 0; k < int'(c.nlines); k++) if (err_gen[c.lines[k]] != c.gen[k]) stale = 1;
        if (a.differ) seen_differ++;
        if (a.status == SBS_OK && c.predictable && !stale) begin
          if (a.differ != c.differ ||
              (c.differ && (int'(a.diff_first) != c.first || int'(a.diff_last) != c.last))) begin
            fail($sformatf(
                 "compare: differ %0d first %0d last %0d, expected %0d %0d %0d",
                 a.differ,
                 a.diff_first,
                 a.diff_last,
                 c.differ,
                 c.first,
                 c.last
                 ));
          end
        end
      end
      default: fail("answer with an unknown op");
    endcase
  endtask

  function automatic int unsigned count_handed();
    int unsigned n = 0;
    for (int i = 1; i <= NB; i++) n += handed[i];
    return n;
  endfunction

  function automatic void check_line(logic [DATA_W-1:0] data, read_t e, int unsigned k, string who);
    int unsigned line = e.block * LINES_PER_BLOCK + e.first + k;
    if (err_gen[line] != e.gen[k]) return;
    for (int i = 0; i < KEEP_W; i++) begin
      if (e.known[k][i]) begin
        checked_bytes++;
        if (data[8*i+:8] != e.data[k][8*i+:8]) begin
          fail($sformatf(
               "%s of block %0d line %0d byte %0d: %02h, expected %02h",
               who,
               e.block,
               e.first + k,
               i,
               data[8*i+:8],
               e.data[k][8*i+:8]
               ));
          return;
        end
      end
    end
  endfunction

  function automatic void check_err(bit err, read_t e, string who);
    if (err && !e.may_err && !e.must_err) begin
      fail($sformatf("%s of block %0d failed without cause", who, e.block));
    end
    if (!err && e.must_err) begin
      fail($sformatf("%s of block %0d over a failed write returned data", who, e.block));
    end
  endfunction

  task automatic handle_out(ps_rd_rsp_t a, logic err);
    int unsigned k;
    if (out_q.size() == 0) begin
      fail("out answer without a request");
      return;
    end
    k = out_q[0].got;
    if (!err) check_line(a.data, out_q[0], k, "out read");
    check_err(err, out_q[0], "out read");
    out_q[0].got++;
    if (a.last != (out_q[0].got == out_q[0].count + 1)) fail("out read last wrong");
    if (a.last) begin
      reading[out_q[0].block]--;
      if (out_q[0].free) handed[out_q[0].block] = 0;
      void'(out_q.pop_front());
    end
  endtask

  int unsigned stale_evictions = 0;
  bit reset_done = 0;

  function automatic bit ring_has(flow_key_t key);
    foreach (ring_model[i]) if (ring_model[i].key == key) return 1;
    return 0;
  endfunction

  task automatic handle_evict(icmd_t c);
    evictions++;
    if (c.op != CMD_EVICT || c.src != CSRC_SBUF || !c.loc_valid) fail("eviction command fields");
    if (c.ts > now_ts || now_ts - c.ts > 1000) fail("eviction command without the block time");
    if (evictions > 1 && cycle - last_evict < GAP) fail("eviction commands closer than the gap");
    last_evict = cycle;
    // A list line whose write failed still holds what was written there before a reset, and
    // its owner may come back once; that command names a flow unknown here
    if (!evict_strict && err_mode && reset_done && !ring_has(c.key)) begin
      stale_evictions++;
      return;
    end
    while (ring_model.size() != 0 && ring_model[0].key != c.key && !evict_strict) begin
      void'(ring_model.pop_front());
    end
    if (ring_model.size() == 0 || ring_model[0].key != c.key) begin
      fail($sformatf("eviction of an unexpected flow (port %0d)", c.key.port_lo));
    end else begin
      if (c.bucket != ring_model[0].flow_id.bucket || c.way != ring_model[0].flow_id.way) begin
        fail("eviction command with the wrong place");
      end
      void'(ring_model.pop_front());
    end
  endtask

  // Helpers
  task automatic wait_idle(int unsigned limit = 20000);
    int unsigned n = 0;
    while ((rq_q.size() != 0 || rq_valid || rd_q.size() != 0 || wr_q.size() != 0 ||
            cmp_q.size() != 0 || out_q.size() != 0 || out_pending.size() != 0 ||
            !u_mem.idle() || allocs_open != 0) && n < limit) begin
      @(posedge clk);
      n++;
    end
    repeat (30) @(posedge clk);
    if (n >= limit) fail("traffic did not drain");
  endtask


  task automatic reset_model();
    rq_q.delete();
    qops.delete();
    rd_q.delete();
    wr_q.delete();
    cmp_q.delete();
    out_q.delete();
    out_pending.delete();
    out_block_pending.delete();
    out_free_pending.delete();
    ring_model.delete();
    prefix_index_of.delete();
    for (int i = 0; i < PREFIX_ENTRIES; i++) prefix_count[i] = 0;
    for (int i = 0; i <= NB; i++) begin
      owned[i]   = 0;
      handed[i]  = 0;
      reading[i] = 0;
      staged[i]  = 0;
      at_port[i] = 0;
    end
    for (int f = 0; f < FLOWS; f++) begin
      flow_held[f] = 0;
      flow_busy[f] = 0;
    end
    owned_count = 0;
    allocs_open = 0;
  endtask

  task automatic do_reset(int unsigned cycles);
    rst_n = 1'b0;
    reset_model();
    repeat (cycles) @(posedge clk);
    #0.1;
  endtask

  // In reset no request is taken
  always @(posedge clk) begin
    if (!rst_n && (rq_ready || out_ready)) fail("ready while in reset");
  end

  function automatic int pick_owned(bit unread);
    int candidates[$];
    for (int i = 1; i <= NB; i++) begin
      if (owned[i] && (!unread || reading[i] == 0)) candidates.push_back(i);
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom%candidates.size()];
  endfunction

  task automatic free_all();
    for (int i = 1; i <= NB; i++) begin
      if (owned[i]) begin
        while (reading[i] != 0) @(posedge clk);
        free_block(i, 0);
      end
    end
  endtask

  // Directed cases
  task automatic case_first_cycle();
    // An allocation offered in the first cycle after reset is answered with a block
    rst_n = 1'b0;
    reset_model();
    alloc(0, 0);
    @(posedge clk);
    #0.1;
    rq_valid = 1'b1;
    rq = rq_q[0];
    rst_n = 1'b1;
    #0.8;
    if (!rq_ready) fail("request in the first cycle after reset not taken");
    @(posedge clk);
    wait_idle();
    if (seen_ok == 0) fail("first-cycle allocation not answered with a block");
  endtask

  task automatic case_read_after_write();
    // Writes answered late, reads answered early, each read right behind its write
    u_mem.wr_lat_min = 60;
    u_mem.wr_lat_max = 200;
    u_mem.rd_lat_min = 1;
    u_mem.rd_lat_max = 5;
    for (int n = 0; n < 8; n++) alloc(n % FLOWS, 0);
    wait_idle();
    for (int round = 0; round < 20; round++) begin
      int blk = pick_owned(1);
      write_lines(blk, 0, 3);
      read_lines(blk, 0, 3);
      wait_reads(blk);
      write_ps(blk, $urandom % 200, 1 + $urandom % 56, $urandom % 1024, $urandom % 1500);
      read_lines(blk, 0, 3);
      wait_reads(blk);
      write_lines(blk, 1, 0);
      write_lines(blk, 1, 0);
      compare(blk, 64, 64, 5, 100);
      wait_reads(blk);
      write_ps(blk, 64, 64, 5, 100);
      compare(blk, 64, 64, 5, 100);
      wait_rq_empty();
      out_read(blk, 1, 1, 0);
      wait_idle();
    end
    // A hole closed at once: copy, release to mly_out with free, in back-to-back cycles
    for (int round = 0; round < 6; round++) begin
      int blk = pick_owned(1);
      int unsigned len = 1 + $urandom % 255;
      write_ps(blk, 0, len, 7 + round, 30);
      wait_rq_empty();
      free_block(blk, 1);
      out_read(blk, 0, (len + 63) / 64, 1);
      alloc(round % FLOWS, 0);
      wait_idle();
    end
    u_mem.wr_lat_min = 20;
    u_mem.wr_lat_max = 120;
    u_mem.rd_lat_min = 2;
    u_mem.rd_lat_max = 30;
    free_all();
    wait_idle();
  endtask

  // A copy that fails after its bytes were released: a read, a compare and the mly_out read of
  // its lines all fail, and the block comes back to its next owner without the mark
  task automatic case_failed_copy();
    u_mem.wr_lat_min = 60;
    u_mem.wr_lat_max = 200;
    for (int round = 0; round < 8; round++) begin
      int blk;
      int unsigned len = 1 + $urandom % 255;
      int unsigned offset = $urandom % (257 - len);
      alloc(round % FLOWS, 0);
      wait_idle();
      blk = pick_owned(1);
      u_mem.fail_writes = 1;
      write_ps(blk, offset, len, 3 + round, 40);
      read_lines(blk, offset / 64, (offset + len - 1) / 64 - offset / 64);
      rd_q[$].must_err = 1;
      compare(blk, offset, len, 3 + round, 40);
      cmp_q[$].must_err = 1;
      wait_reads(blk);
      wait_rq_empty();
      free_block(blk, 1);
      out_read(blk, offset / 64, (offset + len - 1) / 64 - offset / 64 + 1, 1);
      out_q[$].must_err = 1;
      wait_idle();
    end
    u_mem.wr_lat_min = 20;
    u_mem.wr_lat_max = 120;
    free_all();
    wait_idle();
  endtask

  // Writes of one line back to back under a slow answer go out at once on one ID and land in
  // request order. A read of the line waits for the last of them, and a failed first write marks
  // the line although the second one succeeds.
  task automatic case_same_line(int unsigned rounds);
    u_mem.wr_lat_min = 300;
    u_mem.wr_lat_max = 400;
    u_mem.rd_lat_min = 1;
    u_mem.rd_lat_max = 5;
    for (int round = 0; round < int'(rounds); round++) begin
      int blk;
      int unsigned line = $urandom % LINES_PER_BLOCK;
      int unsigned other = (line + 1 + $urandom % (LINES_PER_BLOCK - 1)) % LINES_PER_BLOCK;
      logic [KEEP_W-1:0] half = {$urandom, $urandom};
      alloc(round % FLOWS, 0);
      wait_idle();
      blk = pick_owned(1);

      // Back to back, with strobes that make the order show in the bytes
      watch(blk);
      write_lines(blk, line, 0, '1);
      write_lines(blk, line, 0, '1);
      write_ps(blk, line * 64 + $urandom % 32, 1 + $urandom % 32, 9 + round, 100);
      write_lines(blk, 0, LINES_PER_BLOCK - 1, half);
      write_lines(blk, line, 0, half ^ {$urandom, $urandom});
      write_lines(blk, line, 0, {$urandom, $urandom} | 1);
      wait_writes();
      if (watch_aw_cycle.size() != 6 || watch_b_cycle.size() != 6) begin
        fail($sformatf(
             "back-to-back writes: %0d issued, %0d answered, expected 6",
             watch_aw_cycle.size(),
             watch_b_cycle.size()
             ));
      end else begin
        if (watch_aw_cycle[5] >= watch_b_cycle[0]) begin
          fail($sformatf(
               "back-to-back writes of one line waited: last issued at %0d, first answered at %0d",
               watch_aw_cycle[5],
               watch_b_cycle[0]
               ));
        end
        foreach (watch_aw_id[i]) begin
          if (watch_aw_id[i] != watch_aw_id[0]) fail("writes of one line on different IDs");
        end
      end
      read_lines(blk, 0, LINES_PER_BLOCK - 1);
      wait_reads(blk);

      // A read behind two writes of its line
      watch(blk);
      write_lines(blk, line, 0);
      write_lines(blk, line, 0);
      read_lines(blk, line, 0);
      wait_reads(blk);
      if (watch_ar_cycle.size() != 1 || watch_b_cycle.size() != 2) begin
        fail($sformatf(
             "read behind two writes: %0d reads and %0d answers seen",
             watch_ar_cycle.size(),
             watch_b_cycle.size()
             ));
      end else if (watch_ar_cycle[0] <= watch_b_cycle[1]) begin
        fail($sformatf(
             "read issued at %0d before the second write's answer at %0d",
             watch_ar_cycle[0],
             watch_b_cycle[1]
             ));
      end

      // The first of two writes of one line fails: both go out, and the line stays marked
      watch(blk);
      u_mem.fail_writes = 1;
      write_lines(blk, line, 0, '1);
      write_lines(blk, line, 0, '1);
      wait_writes();
      if (watch_aw_cycle.size() != 2 || watch_b_cycle.size() != 2) begin
        fail("failed first write: writes missing at the port");
      end else if (watch_aw_cycle[1] >= watch_b_cycle[0] || watch_aw_id[1] != watch_aw_id[0]) begin
        fail("write behind a failing write of its line waited or took another ID");
      end
      read_lines(blk, line, 0);
      rd_q[$].must_err = 1;
      compare(blk, line * 64, 64, 5, 100);
      cmp_q[$].must_err = 1;
      read_lines(blk, other, 0);
      wait_reads(blk);
      wait_rq_empty();
      free_block(blk, 1);
      out_read(blk, line, 1, 1);
      out_q[$].must_err = 1;
      wait_idle();
    end
    u_mem.wr_lat_min = 20;
    u_mem.wr_lat_max = 120;
    u_mem.rd_lat_min = 2;
    u_mem.rd_lat_max = 30;
    free_all();
    wait_idle();
    watch(-1);
  endtask

  // Consecutive 1,400-byte segments of one stream copied into its blocks, with every write answered
  // 144 cycles late (400 ns at 360 MHz). Neighbouring segments share the line at their boundary.
  task automatic case_segment_rate();
    localparam int unsigned SEGMENTS = 40;
    localparam int unsigned SEGMENT_BYTES = 1400;
    localparam int unsigned ROUND_TRIP = 144;
    int blocks[$];
    int unsigned needed = (SEGMENTS * SEGMENT_BYTES + BLOCK_BYTES - 1) / BLOCK_BYTES;
    int unsigned pieces = 0;
    longint unsigned start;
    longint unsigned finish;
    for (int n = 0; n < int'(needed); n++) alloc(n % FLOWS, 0);
    wait_idle();
    for (int i = 1; i <= NB; i++) if (owned[i]) blocks.push_back(i);
    if (blocks.size() != needed) fail("segment rate: blocks left from an earlier case");
    u_mem.wr_lat_min = ROUND_TRIP;
    u_mem.wr_lat_max = ROUND_TRIP;
    u_mem.ready_percent = 100;
    ps_ready_percent = 100;
    rs_ready_percent = 100;
    @(posedge clk);
    start = cycle;
    for (int seg = 0; seg < int'(SEGMENTS); seg++) begin
      int unsigned pos = seg * SEGMENT_BYTES;
      int unsigned stop = pos + SEGMENT_BYTES;
      while (pos < stop) begin
        int unsigned slice = pos / BLOCK_BYTES;
        int unsigned piece_end = (stop < (slice + 1) * BLOCK_BYTES) ? stop : (slice + 1) * BLOCK_BYTES;
        write_ps(blocks[slice], pos % BLOCK_BYTES, piece_end - pos, seg,
                 54 + pos - seg * SEGMENT_BYTES);
        pieces++;
        pos = piece_end;
      end
    end
    wait_writes();
    finish = cycle;
    $display(
        "segment rate: %0d segments of %0d bytes in %0d pieces, %0d cycles, %0.1f cycles per segment",
        SEGMENTS, SEGMENT_BYTES, pieces, finish - start, real'(finish - start) / SEGMENTS);
    if (finish - start >= SEGMENTS * ROUND_TRIP) begin
      fail("segments that share a line taken at one per write round trip or slower");
    end
    u_mem.wr_lat_min = 20;
    u_mem.wr_lat_max = 120;
    u_mem.ready_percent = 80;
    ps_ready_percent = 70;
    rs_ready_percent = rs_ready_run;
    foreach (blocks[i]) begin
      read_lines(blocks[i], 0, LINES_PER_BLOCK - 1);
      while (rd_q.size() > 8) @(posedge clk);
    end
    wait_idle();
    free_all();
    wait_idle();
  endtask

  task automatic wait_writes();
    while (rq_q.size() != 0 || rq_valid || wr_q.size() != 0) @(posedge clk);
  endtask

  task automatic wait_reads(int unsigned blk);
    while (reading[blk] != 0) @(posedge clk);
  endtask

  task automatic wait_rq_empty();
    while (rq_q.size() != 0 || rq_valid) @(posedge clk);
  endtask

  task automatic case_quota();
    int unsigned refused_before;
    cfg.quota_flow   = 3;
    cfg.quota_prefix = 5;
    // Flow quota
    for (int n = 0; n < 5; n++) begin
      alloc(0, n == 0);
      wait_idle();
    end
    if (flow_held[0] != 3) fail($sformatf("flow quota let %0d blocks through", flow_held[0]));
    // Prefix quota: flows 1 to 6 share a /24, flow 7 has its own, flows 8 and 9 share a /48
    for (int f = 1; f <= 9; f++) begin
      alloc(f, 0);
      wait_idle();
    end
    for (int f = 1; f <= 9; f++) begin
      alloc(f, 0);
      wait_idle();
    end
    if (seen_prefix_quota == 0) fail("prefix quota never refused");
    if (flow_held[7] != 2) fail("flow of another prefix was refused");
    // A free gives the prefix one block back, and a free with keep_charge gives nothing back
    if (pick_flow_block(1) > 0) free_block(pick_flow_block(1), 0);
    alloc(2, 0);
    wait_idle();
    if (pick_flow_block(2) <= 0) fail("no block of flow 2 to free with keep_charge");
    else free_block(pick_flow_block(2), 0, 1);
    refused_before = seen_prefix_quota;
    alloc(1, 0);
    wait_idle();
    if (seen_prefix_quota != refused_before + 1) fail("a free with keep_charge gave its prefix a block back");
    free_all();
    wait_idle();
    cfg.quota_flow   = 16'hffff;
    cfg.quota_prefix = 16'hffff;
  endtask

  function automatic int pick_flow_block(int flow);
    for (int i = 1; i <= NB; i++) if (owned[i] && flow_of[i] == flow) return i;
    return -1;
  endfunction

  task automatic case_pool_edges();
    // Every block out, then back in bursts past the cache, then out again through refills
    strict_no_block = 1;
    for (int n = 0; n < NB; n++) begin
      alloc(n % FLOWS, 0);
      if (n % 16 == 15) wait_idle();
    end
    wait_idle();
    if (owned_count != NB) fail($sformatf("only %0d of %0d blocks handed out", owned_count, NB));
    if (free_blocks != 0) fail("free count not zero with every block out");
    alloc(0, 0);
    wait_idle();
    if (seen_no_block == 0) fail("allocation with no free block not refused");
    // Free-after-response: the only free block has a slow write behind it, and allocations
    // keep asking meanwhile
    strict_no_block  = 0;
    u_mem.wr_lat_min = 300;
    u_mem.wr_lat_max = 400;
    for (int round = 0; round < 4; round++) begin
      int blk = pick_owned(1);
      int unsigned refused = seen_no_block;
      write_lines(blk, 0, 3);
      free_block(blk, 0);
      for (int n = 0; n < 40 && owned_count < NB; n++) begin
        alloc(n % FLOWS, 0);
        wait_rq_empty();
        repeat (16) @(posedge clk);
      end
      wait_idle();
      if (owned_count != NB) fail("freed block never came back");
      if (seen_no_block - refused < 2) fail("free-after-response case did not wait");
    end
    u_mem.wr_lat_min = 20;
    u_mem.wr_lat_max = 120;
    strict_no_block  = 1;
    for (int n = 0; n < 300; n++) begin
      int blk = pick_owned(1);
      free_block(blk, 0);
    end
    wait_idle();
    if (u_mem.stack_writes == 0) fail("the cache never spilled");
    if (int'(free_blocks) != NB - owned_count) fail("free count wrong after the frees");
    strict_no_block = 0;
    for (int tries = 0; tries < 3000 && owned_count < NB; tries++) begin
      alloc(tries % FLOWS, 0);
      wait_idle(2000);
    end
    if (owned_count != NB) fail("blocks lost between the cache and the stack");
    if (u_mem.stack_reads == 0) fail("the cache never refilled");
    strict_no_block = 1;
    alloc(1, 0);
    wait_idle();
    strict_no_block = 0;
    free_all();
    wait_idle();
    if (int'(free_blocks) != NB) fail($sformatf("%0d blocks leaked", NB - int'(free_blocks)));
  endtask

  task automatic case_eviction();
    // No pressure, no commands; past the ring size the oldest owners are forgotten
    int unsigned evictions_before = evictions;
    cfg.low_water = '0;
    for (int n = 0; n < RING + 6; n++) begin
      alloc(n % FLOWS, 1);
      wait_idle();
    end
    repeat (500) @(posedge clk);
    if (evictions != evictions_before) fail("eviction without pressure");
    cfg.low_water = 20'(NB + 1);
    for (int n = 0; n < 20000 && ring_model.size() != 0; n++) @(posedge clk);
    if (ring_model.size() != 0) fail($sformatf("%0d owners never evicted", ring_model.size()));
    if (evictions - evictions_before != RING)
      fail($sformatf("%0d evictions, expected %0d", evictions - evictions_before, RING));
    cfg.low_water = '0;
    free_all();
    wait_idle();
  endtask

  // Random traffic
  task automatic random_traffic(int unsigned ops);
    for (int n = 0; n < int'(ops); n++) begin
      int unsigned choice = $urandom % 100;
      int blk;
      if (reset_mid && n == int'(ops) / 2) begin
        reset_done = 1;
        do_reset(3 + $urandom % 5);
        alloc(0, 0);
        rq_valid = 1'b1;
        rq = rq_q[0];
        rst_n = 1'b1;
      end
      if (choice < 20) begin
        int f = $urandom % FLOWS;
        if (!flow_busy[f]) alloc(f, $urandom % 4 == 0);
      end else if (choice < 35) begin
        blk = pick_owned(1);
        if (blk > 0) begin
          int unsigned first = $urandom % 4;
          write_lines(blk, first, $urandom % (4 - first));
        end
      end else if (choice < 50) begin
        blk = pick_owned(1);
        if (blk > 0) begin
          int unsigned offset = $urandom % 256;
          write_ps(blk, offset, 1 + $urandom % (256 - offset), $urandom % 1024, $urandom % 1800);
        end
      end else if (choice < 62) begin
        blk = pick_owned(0);
        if (blk > 0) begin
          int unsigned first = $urandom % 4;
          read_lines(blk, first, $urandom % (4 - first));
        end
      end else if (choice < 70) begin
        blk = pick_owned(0);
        if (blk > 0) begin
          int unsigned offset = $urandom % 256;
          compare(blk, offset, 1 + $urandom % (256 - offset), $urandom % 1024, $urandom % 1800);
        end
      end else if (choice < 76) begin
        blk = pick_owned(0);
        if (blk > 0) begin
          int unsigned first = $urandom % 4;
          wait_rq_empty();
          out_read(blk, first, 1 + $urandom % (4 - first), 0);
        end
      end else if (choice < 86) begin
        blk = pick_owned(1);
        if (blk > 0) free_block(blk, 0);
      end else if (choice < 92) begin
        blk = pick_owned(1);
        if (blk > 0) begin
          free_block(blk, 1);
          wait_rq_empty();
          out_read(blk, 0, 4, 1);
        end
      end else begin
        repeat ($urandom % 8) @(posedge clk);
      end
      while (rq_q.size() > 8) @(posedge clk);
      if ($urandom % 3 == 0) @(posedge clk);
    end
    wait_idle(50000);
  endtask

  initial begin
    void'($value$plusargs("seed=%d", seed));
    err_mode  = $test$plusargs("err");
    reset_mid = $test$plusargs("reset_mid");
    void'($value$plusargs("rs_ready=%d", rs_ready_percent));
    rs_ready_run = rs_ready_percent;
    void'($value$plusargs("same_line=%d", same_line_rounds));
    void'($urandom(seed));
    cfg = '0;
    cfg.quota_flow = 16'hffff;
    cfg.quota_prefix = 16'hffff;
    cfg.prefix_v4 = 6'd24;
    cfg.prefix_v6 = 7'd48;
    cfg.low_water = '0;
    cfg.h1_key = 128'h243f6a88_85a308d3_13198a2e_03707344;
    for (int f = 0; f < FLOWS; f++) begin
      flow_v6[f]  = (f == 8 || f == 9);
      flow_src[f] = {96'b0, 32'h0a010200 | 32'(f)};
      if (f == 7) flow_src[f] = {96'b0, 32'h0a010307};
      if (flow_v6[f]) flow_src[f] = {48'h2001_0db8_0001, 64'(f), 16'h0};
      if (f >= 10) flow_src[f] = {96'b0, 32'hc0a80000 | 32'(f << 8)};
    end
    for (int i = 0; i < LINES; i++) begin
      exp_known[i] = '0;
      err_gen[i]   = 0;
      bad_line[i]  = 0;
    end
    reset_model();
    rq_valid  = 1'b0;
    out_valid = 1'b0;
    repeat (4) @(posedge clk);

    if ($test$plusargs("small_pool")) begin
      wait (u_small.done);
      errors += u_small.errors;
      if (errors == 0) $display("TEST PASSED");
      else $display("TEST FAILED with %0d errors", errors);
      $finish;
    end

    case_first_cycle();
    $display("first-cycle allocation done, errors %0d", errors);
    case_read_after_write();
    $display("read after write done, errors %0d, early reads %0d", errors, u_mem.early_reads);
    case_failed_copy();
    $display("failed copy done, errors %0d", errors);
    case_same_line(same_line_rounds);
    $display("writes of one line done, errors %0d", errors);
    case_segment_rate();
    $display("segment rate done, errors %0d", errors);
    case_quota();
    $display("quotas done, errors %0d", errors);
    case_pool_edges();
    $display("pool edges done, errors %0d", errors);
    case_eviction();
    $display("eviction done, errors %0d", errors);

    if (err_mode) begin
      u_mem.rd_err_permille = 30;
      u_mem.wr_err_permille = 30;
    end
    cfg.low_water = 20'(NB - 40);
    // Under random traffic the list may also forget owners when it wraps, so commands need only
    // follow its order
    evict_strict  = 0;
    random_traffic(3000);
    evt_ready_pct = 100;
    cfg.low_water = '0;
    u_mem.rd_err_permille = 0;
    u_mem.wr_err_permille = 0;
    free_all();
    wait_idle();
    wait_idle();
    if (int'(free_blocks) != NB) fail($sformatf("%0d blocks leaked", NB - int'(free_blocks)));
    if (err_mode && (seen_rd_err == 0 || seen_wr_err == 0)) fail("no error was injected");
    if (u_mem.order_errors != 0)
      fail($sformatf("%0d write-order errors at the memory", u_mem.order_errors));
    if (!reset_mid) begin
      if (cnt_seen[CNT_SEG_RD_ERR] != u_mem.rd_errs) fail("read-error count differs");
      if (cnt_seen[CNT_SEG_WR_ERR] != u_mem.wr_errs) fail("write-error count differs");
      if (evt_rd > u_mem.rd_errs || evt_wr > u_mem.wr_errs ||
          evt_rd + evt_wr + cnt_seen[CNT_EVT_DROP] != u_mem.rd_errs + u_mem.wr_errs)
        fail($sformatf(
             "memory-error events: %0d reads and %0d writes with %0d dropped",
             evt_rd,
             evt_wr,
             cnt_seen[CNT_EVT_DROP]
             ));
      if (cnt_seen[CNT_SEG_FLOW_QUOTA] != seen_flow_quota) fail("flow-quota count differs");
      if (cnt_seen[CNT_SEG_PREFIX_QUOTA] != seen_prefix_quota) fail("prefix-quota count differs");
      if (cnt_seen[CNT_SEG_ALLOC_FAIL] != seen_no_block) fail("allocation-fail count differs");
    end
    $display("memory-error events: %0d reads, %0d writes, %0d dropped", evt_rd, evt_wr,
             cnt_seen[CNT_EVT_DROP]);
    $display("allocations %0d, refused flow %0d prefix %0d empty %0d, read errors %0d", seen_ok,
             seen_flow_quota, seen_prefix_quota, seen_no_block, seen_rd_err);
    $display("write errors %0d, differing compares %0d, bytes checked %0d, early reads %0d",
             seen_wr_err, seen_differ, checked_bytes, u_mem.early_reads);
    $display("stack writes %0d reads %0d, ring writes %0d reads %0d, evictions %0d",
             u_mem.stack_writes, u_mem.stack_reads, u_mem.ring_writes, u_mem.ring_reads, evictions);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

  initial begin
    #4000000;
    $display("TEST FAILED: timeout");
    $finish;
  end

endmodule
