// Segment buffer at the reduced sizes of a small top-level build: 4,095 blocks and a 4,096-line
// eviction list. It runs only with +small_pool and otherwise sits idle after reset.
module tb_sbuf_small
  import mly_pkg::*;
(
    input logic i_clk
);

  localparam int unsigned NB = 4095;
  localparam int unsigned RING = 4096;
  localparam logic [AXI_ADDR_W-1:0] STACK_BASE = 34'h3_0000_0000;

  logic rst_n = 1'b0;
  cfg_t cfg;
  logic rq_valid;
  logic rq_ready;
  sb_req_t rq;
  logic rs_valid;
  sb_rsp_t rs;
  logic out_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  ps_rd_rsp_t out_rsp;
  logic out_rsp_valid;
  logic out_rsp_err;
  logic ps_valid;
  ps_rd_req_t ps_req;
  logic evt_valid;
  event_t evt;
  /* verilator lint_on UNUSEDSIGNAL */
  logic evict_valid;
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
  longint unsigned cycle = 0;

  always_ff @(posedge i_clk) cycle <= cycle + 1;

  mly_sbuf #(
      .NUM_BLOCKS  (NB),
      .RING_ENTRIES(RING)
  ) dut (
      .i_clk          (i_clk),
      .i_rst_n        (rst_n),
      .i_cfg          (cfg),
      .i_now_ts       (TS_W'(cycle)),
      .i_rq_valid     (rq_valid),
      .o_rq_ready     (rq_ready),
      .i_rq           (rq),
      .o_rs_valid     (rs_valid),
      .i_rs_ready     (1'b1),
      .o_rs           (rs),
      .i_out_valid    (1'b0),
      .o_out_ready    (out_ready),
      .i_out          ('0),
      .i_out_block    ('0),
      .i_out_free     (1'b0),
      .o_out_rsp_valid(out_rsp_valid),
      .o_out_rsp      (out_rsp),
      .o_out_rsp_err  (out_rsp_err),
      .o_ps_valid     (ps_valid),
      .i_ps_ready     (1'b0),
      .o_ps           (ps_req),
      .i_ps_rsp_valid (1'b0),
      .i_ps_rsp       ('0),
      .o_evict_valid  (evict_valid),
      .i_evict_ready  (1'b1),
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
      .i_evt_ready    (1'b1),
      .o_evt          (evt),
      .o_free_blocks  (free_blocks),
      .o_cnt_inc      (cnt_inc)
  );

  tb_sbuf_mem u_mem (
      .i_clk     (i_clk),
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

  int unsigned errors = 0;
  bit done = 0;

  function automatic void fail(string what);
    errors++;
    if (errors <= 20) $display("ERROR small pool @%0d: %s", cycle, what);
  endfunction

  // Requests, one per cycle when taken
  sb_req_t rq_q[$];

  always @(posedge i_clk) begin
    if (!rst_n) begin
      rq_valid <= 1'b0;
    end else begin
      if (rq_valid && rq_ready) void'(rq_q.pop_front());
      if (rq_q.size() != 0) begin
        rq_valid <= 1'b1;
        rq <= rq_q[0];
      end else begin
        rq_valid <= 1'b0;
      end
    end
  end

  // Senders spread over sixteen /24 prefixes
  function automatic logic [127:0] source_of(int unsigned index);
    return {96'b0, 32'h0a000000 | 32'((index % 16) << 8) | 32'(index % 251)};
  endfunction

  function automatic sb_owner_t owner_of(int unsigned index);
    sb_owner_t o;
    o = '0;
    o.key.addr_lo = source_of(index);
    o.key.port_lo = 16'(index);
    o.key.port_hi = 16'(index >> 16);
    o.key.proto = PROTO_TCP;
    o.flow_id.bucket = BUCKET_W'(index);
    o.flow_id.way = WAY_W'(index);
    return o;
  endfunction

  typedef struct {
    int unsigned index;
    bit record;
    bit chained;
  } ask_t;
  ask_t asks[$];
  int unsigned next_index = 0;
  int unsigned writes_open = 0;

  task automatic alloc(bit record, bit chained);
    sb_req_t q;
    q = '0;
    q.op = SB_ALLOC;
    q.tag = SB_TAG_W'(next_index);
    q.src_addr = source_of(next_index);
    q.record = record;
    q.chained = chained;
    q.owner = owner_of(next_index);
    asks.push_back('{index: next_index, record: record, chained: chained});
    next_index++;
    rq_q.push_back(q);
  endtask

  // Blocks as the testbench sees them
  bit owned[NB+1];
  logic [127:0] block_source[NB+1];
  int unsigned owned_count = 0;
  int unsigned refused = 0;
  int unsigned refused_counted = 0;
  bit set_refused = 0;
  sb_owner_t ring_model[$];
  int unsigned evictions = 0;
  int unsigned cnt_seen[NUM_COUNTERS];

  task automatic write_line(int unsigned blk);
    sb_req_t q;
    q = '0;
    q.op = SB_WRITE;
    q.block = BLOCK_W'(blk);
    q.line = LINE_W'(blk % LINES_PER_BLOCK);
    q.last = 1'b1;
    q.data = {16{$urandom}};
    q.strb = '1;
    writes_open++;
    rq_q.push_back(q);
  endtask

  task automatic free_block(int unsigned blk);
    sb_req_t q;
    q = '0;
    q.op = SB_FREE;
    q.block = BLOCK_W'(blk);
    q.src_addr = block_source[blk];
    owned[blk] = 1'b0;
    owned_count--;
    rq_q.push_back(q);
  endtask

  always @(posedge i_clk) begin
    if (rst_n && rs_valid) begin
      case (rs.op)
        SB_ALLOC: begin
          automatic ask_t a;
          if (asks.size() == 0) begin
            fail("allocation answer without a request");
          end else begin
            a = asks.pop_front();
            if (rs.status == SBS_OK) begin
              automatic int unsigned blk = int'(rs.block);
              if (blk == 0 || blk > NB || owned[blk]) begin
                fail($sformatf("block %0d out of range or taken twice", blk));
              end else begin
                owned[blk] = 1'b1;
                block_source[blk] = source_of(a.index);
                owned_count++;
              end
              if (a.record) begin
                ring_model.push_back(owner_of(a.index));
                if (ring_model.size() > RING) void'(ring_model.pop_front());
              end
            end else if (rs.status == SBS_NO_BLOCK) begin
              refused++;
              if (!(a.chained && set_refused)) refused_counted++;
            end else begin
              fail($sformatf("allocation answered %s", rs.status.name()));
            end
            set_refused = rs.status != SBS_OK || (a.chained && set_refused);
          end
        end
        SB_WRITE: begin
          if (writes_open == 0) fail("write answer without a request");
          else writes_open--;
          if (rs.status != SBS_OK) fail("write answered with an error");
        end
        default: fail("answer of an unexpected kind");
      endcase
    end
    if (rst_n && evict_valid) begin
      evictions++;
      if (ring_model.size() == 0) begin
        fail("eviction command with an empty list");
      end else begin
        if (evict.key != ring_model[0].key || evict.bucket != ring_model[0].flow_id.bucket ||
            evict.way != ring_model[0].flow_id.way || evict.op != CMD_EVICT ||
            evict.src != CSRC_SBUF) begin
          fail($sformatf(
               "eviction of port %0d, expected %0d", evict.key.port_lo, ring_model[0].key.port_lo));
        end
        void'(ring_model.pop_front());
      end
    end
    if (rst_n) begin
      for (int c = 0; c < NUM_COUNTERS; c++) if (cnt_inc[c]) cnt_seen[c]++;
    end
  end

  // The free stack stays below the numbers the pool can hold
  int unsigned stack_top = 0;

  always @(posedge i_clk) begin
    if (rst_n && aw_valid && aw_ready && aw.addr >= STACK_BASE) begin
      automatic int unsigned top = int'(aw.addr - STACK_BASE) + (int'(aw.len) + 1) * BEAT_BYTES;
      if (top > stack_top) stack_top = top;
      if (top > 4 * NB) fail($sformatf("stack write at %h beyond the pool", aw.addr));
    end
  end

  task automatic wait_answers(int unsigned limit = 200000);
    int unsigned n = 0;
    while ((rq_q.size() != 0 || rq_valid || asks.size() != 0 || writes_open != 0 ||
            !u_mem.idle()) && n < limit) begin
      @(posedge i_clk);
      n++;
    end
    repeat (40) @(posedge i_clk);
    if (n >= limit) fail("requests not answered");
  endtask

  task automatic free_all();
    int unsigned order[$];
    for (int i = 1; i <= NB; i++) if (owned[i]) order.push_back(i);
    order.shuffle();
    foreach (order[i]) begin
      free_block(order[i]);
      while (rq_q.size() > 16) @(posedge i_clk);
    end
    wait_answers();
    for (int n = 0; n < 20000 && int'(free_blocks) != NB; n++) @(posedge i_clk);
    if (int'(free_blocks) != NB) fail($sformatf("%0d of %0d blocks free", free_blocks, NB));
  endtask

  // Allocations until every block is out, taking back refusals while the cache waits for a refill
  task automatic alloc_all(int unsigned record_every);
    for (int tries = 0; tries < 40 && owned_count < NB; tries++) begin
      int unsigned want = NB - owned_count;
      for (int n = 0; n < int'(want); n++) begin
        alloc(next_index % record_every == 0, 1'b0);
        while (rq_q.size() > 16) @(posedge i_clk);
      end
      wait_answers();
    end
    if (owned_count != NB) fail($sformatf("only %0d of %0d blocks handed out", owned_count, NB));
  endtask

  task automatic run();
    int unsigned expected_fail;
    cfg = '0;
    cfg.quota_flow = 16'hffff;
    cfg.quota_prefix = 16'hffff;
    cfg.prefix_v4 = 6'd24;
    cfg.prefix_v6 = 7'd48;
    cfg.h1_key = 128'h243f6a88_85a308d3_13198a2e_03707344;
    for (int i = 0; i <= NB; i++) owned[i] = 1'b0;
    repeat (4) @(posedge i_clk);
    rst_n = 1'b1;

    // Every block from the fresh counter, then sets of three refused with one count each
    alloc_all(8);
    if (free_blocks != '0) fail("free count not zero with every block out");
    for (int set = 0; set < 10; set++) begin
      alloc(1'b0, 1'b0);
      alloc(1'b0, 1'b1);
      alloc(1'b1, 1'b1);
    end
    for (int n = 0; n < 5; n++) alloc(1'b0, 1'b0);
    wait_answers();
    if (refused != 35 || refused_counted != 15) begin
      fail($sformatf(
           "%0d refusals, %0d of them counted, expected 35 and 15", refused, refused_counted));
    end
    $display("small pool: %0d blocks out, %0d refused, %0d counted", owned_count, refused,
             cnt_seen[CNT_SEG_ALLOC_FAIL]);

    // Back through the cache into the stack, some blocks behind a write
    for (int i = 1; i <= NB; i += 16) write_line(i);
    free_all();
    if (u_mem.stack_writes == 0) fail("the cache never spilled");

    // Out again through refills, every allocation a record, so the list wraps
    alloc_all(1);
    if (u_mem.stack_reads == 0) fail("the cache never refilled");
    for (int n = 0; n < 5; n++) alloc(1'b0, 1'b0);
    wait_answers();
    $display("small pool: stack %0d bytes, %0d spills, %0d refills, %0d list entries kept",
             stack_top, u_mem.stack_writes, u_mem.stack_reads, ring_model.size());

    // Eviction from the oldest entry the wrapped list keeps
    if (ring_model.size() != RING) fail($sformatf("%0d list entries kept", ring_model.size()));
    cfg.low_water = 20'd1;
    for (int n = 0; n < 20000 && evictions < 12; n++) @(posedge i_clk);
    cfg.low_water = '0;
    if (evictions < 12) fail($sformatf("%0d eviction commands under pressure", evictions));

    free_all();

    // Allocations back to back while most free numbers sit in the stack. The cache runs dry
    // before a refill lands, so some are refused although blocks are free.
    begin
      int unsigned refused_before = refused;
      for (int n = 0; n < 1024; n++) alloc(1'b0, 1'b0);
      wait_answers();
      $display("small pool: %0d of 1024 back-to-back allocations refused, %0d blocks free after",
               refused - refused_before, free_blocks);
    end
    free_all();
    expected_fail = refused_counted;
    if (cnt_seen[CNT_SEG_ALLOC_FAIL] != expected_fail) begin
      fail($sformatf(
           "CNT_SEG_ALLOC_FAIL counted %0d, expected %0d",
           cnt_seen[CNT_SEG_ALLOC_FAIL],
           expected_fail
           ));
    end
    if (cnt_seen[CNT_SEG_FLOW_QUOTA] != 0 || cnt_seen[CNT_SEG_PREFIX_QUOTA] != 0 ||
        cnt_seen[CNT_SEG_RD_ERR] != 0 || cnt_seen[CNT_SEG_WR_ERR] != 0) begin
      fail("a quota or error counter moved");
    end
    if (u_mem.order_errors != 0) fail("write-order errors at the memory");
    $display("small pool: %0d allocation failures counted, %0d evictions, errors %0d",
             cnt_seen[CNT_SEG_ALLOC_FAIL], evictions, errors);
    done = 1'b1;
  endtask

  initial begin
    cfg = '0;
    if ($test$plusargs("small_pool")) begin
      run();
    end else begin
      repeat (4) @(posedge i_clk);
      rst_n = 1'b1;
    end
  end

endmodule
