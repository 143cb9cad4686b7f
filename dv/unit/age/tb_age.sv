// Age walk and flush against a table model, a walk responder and an independent command model
module tb_age;
  import mly_pkg::*;

  timeunit 1ns; timeprecision 100ps;

  localparam int unsigned MAX_WALKS = 8;
  localparam int unsigned CMD_DEPTH = 32;
  localparam int unsigned MAX_BUCKETS = 64;
  localparam int unsigned QUIET = 8;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  cfg_t cfg;
  logic [1:0] time_valid;
  logic [1:0][TS_W-1:0] time_in;
  logic [TS_W-1:0] now_ts;
  logic flush_start;
  logic flush_busy;
  logic host_flush_valid;
  logic host_flush_ready;
  logic [7:0] host_flush_tag;
  logic done_valid;
  logic done_ready;
  logic [7:0] done_tag;
  logic walk_valid;
  logic walk_ready;
  bucket_t walk_bucket;
  logic [TM_W-1:0] walk_tag;
  logic rsp_valid;
  logic rsp_ready;
  ftab_rsp_t rsp;
  logic cmd_valid;
  logic cmd_ready;
  icmd_t cmd;

  mly_age #(
      .MAX_WALKS(MAX_WALKS),
      .CMD_DEPTH(CMD_DEPTH)
  ) dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_cfg             (cfg),
      .i_time_valid      (time_valid),
      .i_time            (time_in),
      .o_now_ts          (now_ts),
      .i_flush_start     (flush_start),
      .o_flush_busy      (flush_busy),
      .i_host_flush_valid(host_flush_valid),
      .o_host_flush_ready(host_flush_ready),
      .i_host_flush_tag  (host_flush_tag),
      .o_host_done_valid (done_valid),
      .i_host_done_ready (done_ready),
      .o_host_done_tag   (done_tag),
      .o_walk_valid      (walk_valid),
      .i_walk_ready      (walk_ready),
      .o_walk_bucket     (walk_bucket),
      .o_walk_tag        (walk_tag),
      .i_walk_rsp_valid  (rsp_valid),
      .o_walk_rsp_ready  (rsp_ready),
      .i_walk_rsp        (rsp),
      .o_cmd_valid       (cmd_valid),
      .i_cmd_ready       (cmd_ready),
      .o_cmd             (cmd)
  );

  // Table model
  typedef struct {
    bit valid;
    flow_state_e state;
    flow_key_t key;
    bit [31:0] last_seen;
    bit [1:0] ooo;
  } way_t_tb;

  way_t_tb table_r[MAX_BUCKETS][TAB_WAYS];

  // Walks answered by the responder
  class walk_item_t;
    int bucket;
    bit flush;
    bit err;
    longint ready_cycle;
    way_t_tb ways[$];
    int wnum[$];
  endclass

  walk_item_t walks[$];
  icmd_t expect_cmd[$];

  // Test settings
  int unsigned seed = 1;
  int unsigned cycles = 40000;
  int unsigned interval = 8;
  int unsigned table_log2 = 4;
  bit pacing = 0;
  bit do_flush = 0;
  bit reset_mid = 0;
  bit stall = 0;
  string smallest = "idle";
  int unsigned min_timeout;

  // Scoreboard state
  int unsigned errors = 0;
  longint cycle = 0;
  logic [TS_W-1:0] tb_time = '0;
  longint last_time_change = -100;
  int tb_age_bucket = 0;
  longint last_age_start = -1;
  int age_starts = 0;
  int flush_walks = 0;
  int cmds_seen = 0;
  int age_cmds = 0;
  int flush_cmds = 0;
  int passes_done = 0;
  int rd_errs = 0;
  int skipped = 0;
  logic [TS_W-1:0] time_hist[16];
  int cmd_wait = 0;
  bit prev_walk_valid = 0;
  bit prev_walk_taken = 0;
  bit tb_pending = 0;
  bit tb_pending_host = 0;
  logic [7:0] tb_pending_tag;
  bit in_pass = 0;
  bit pass_host = 0;
  logic [7:0] pass_tag;
  int pass_next = 0;
  int in_flight = 0;
  longint disabled_at = -1;
  bit [7:0] tag_next = 8'd1;
  bit first_after_reset = 1;

  function automatic int buckets();
    return 1 << table_log2;
  endfunction

  function automatic flow_key_t random_key();
    flow_key_t key;
    key = flow_key_t'({
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom
    });
    return key;
  endfunction

  function automatic bit [31:0] now_rtime();
    return 32'(tb_time >> cfg.time_shift);
  endfunction

  // A record around the timeout boundary, in the future, or with time zero
  function automatic void random_way(int b, int w);
    int pick;
    bit [31:0] now;
    now = now_rtime();
    pick = $urandom % 10;
    table_r[b][w].valid = ($urandom % 4 != 0);
    table_r[b][w].key = random_key();
    table_r[b][w].state = flow_state_e'($urandom % 5);
    if ($urandom % 6 != 0 && table_r[b][w].state == FST_ENDING) table_r[b][w].state = FST_OPEN;
    table_r[b][w].ooo = ($urandom % 8 == 0) ? 2'($urandom) : 2'b00;
    if (pick < 4) table_r[b][w].last_seen = now - min_timeout + 32'($urandom % 5) - 2;
    else if (pick < 6) table_r[b][w].last_seen = now - 32'($urandom % (min_timeout + 1));
    else if (pick < 8) table_r[b][w].last_seen = now - min_timeout - 32'($urandom % 1000);
    else if (pick < 9) table_r[b][w].last_seen = now + 32'($urandom % 100);
    else table_r[b][w].last_seen = '0;
  endfunction

  // Expected command of one way, from the timeout rule
  function automatic void expect_way(way_t_tb way, bit flush);
    icmd_t c;
    bit send;
    send = flush || way.state == FST_ENDING || way.ooo != 0 ||
        (now_rtime() - way.last_seen) > min_timeout;
    if (!send) begin
      skipped++;
      return;
    end
    c = '0;
    c.op = flush ? CMD_FLUSH : CMD_AGE;
    c.src = CSRC_AGE;
    c.key = way.key;
    expect_cmd.push_back(c);
  endfunction

  function automatic ftab_rsp_t make_rsp(int b, ftab_status_e status, int w, way_t_tb way);
    ftab_rsp_t r;
    r = '0;
    r.status = status;
    r.op = FOP_WALK;
    r.bucket = bucket_t'(b);
    if (status == FST_HIT) begin
      r.way = way_t'(w);
      r.rec.body.valid = 1'b1;
      r.rec.body.state = way.state;
      r.rec.body.key = way.key;
      r.rec.body.last_seen = way.last_seen;
      r.rec.body.dirs[0].rsum.ooo_active = way.ooo[0];
      r.rec.body.dirs[1].rsum.ooo_active = way.ooo[1];
      r.rec.body.dirs[0].pkts = $urandom;
      r.rec.body.first_seen = $urandom;
    end
    return r;
  endfunction

  function automatic void fail(string text);
    errors++;
    $display("ERROR: [%0d] %s", cycle, text);
  endfunction

  // A walk request that became visible in this cycle
  function automatic void new_request(int b);
    // A pass that only served the register bit ends where the next one starts
    if (in_pass && pass_next == buckets() && !pass_host && tb_pending) begin
      if (expect_cmd.size() != 0) fail("next flush pass before the commands of the last one");
      in_pass = 0;
      passes_done++;
    end
    if (!in_pass && tb_pending) begin
      in_pass = 1;
      pass_next = 0;
      pass_host = tb_pending_host;
      pass_tag = tb_pending_tag;
      tb_pending = 0;
      tb_pending_host = 0;
    end
    if (in_pass && pass_next < buckets()) begin
      if (b != pass_next) fail($sformatf("flush read of bucket %0d, expected %0d", b, pass_next));
      pass_next++;
      flush_walks++;
      return;
    end
    if (in_pass) fail($sformatf("read of bucket %0d after the flush pass", b));
    if (!cfg.dp_enable && disabled_at >= 0 && cycle > disabled_at + 2)
      fail("periodic read while the datapath is disabled");
    if (b != tb_age_bucket)
      fail($sformatf("age read of bucket %0d, expected %0d", b, tb_age_bucket));
    if (last_age_start >= 0 && cycle - last_age_start < longint'(interval))
      fail($sformatf("age reads %0d cycles apart, interval %0d", cycle - last_age_start, interval));
    if (pacing && last_age_start >= 0 && cycle - last_age_start != longint'(interval))
      fail($sformatf(
           "age reads %0d cycles apart without stalls, interval %0d",
           cycle - last_age_start,
           interval
           ));
    last_age_start = cycle;
    tb_age_bucket  = (tb_age_bucket + 1) % buckets();
    age_starts++;
  endfunction

  function automatic void clear_state();
    walks.delete();
    expect_cmd.delete();
    tb_time = '0;
    tb_age_bucket = 0;
    last_age_start = -1;
    tb_pending = 0;
    tb_pending_host = 0;
    in_pass = 0;
    in_flight = 0;
    prev_walk_valid = 0;
    prev_walk_taken = 0;
  endfunction

  task automatic set_timeouts();
    cfg.idle_timeout   = 32'd5000;
    cfg.closed_timeout = 32'd7000;
    cfg.hole_timeout   = 32'd9000;
    case (smallest)
      "closed": cfg.closed_timeout = 32'd1200;
      "hole":   cfg.hole_timeout = 32'd800;
      "huge": begin
        cfg.idle_timeout   = 32'h9000_0000;
        cfg.closed_timeout = 32'hA000_0000;
        cfg.hole_timeout   = 32'h8000_0000;
      end
      default:  cfg.idle_timeout = 32'd1500;
    endcase
    min_timeout = cfg.idle_timeout;
    if (cfg.closed_timeout < min_timeout) min_timeout = cfg.closed_timeout;
    if (cfg.hole_timeout < min_timeout) min_timeout = cfg.hole_timeout;
  endtask

  initial begin
    bit walk_taken;
    bit cmd_taken;
    bit done_taken;
    bit host_taken;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("cycles=%d", cycles));
    void'($value$plusargs("interval=%d", interval));
    void'($value$plusargs("table_log2=%d", table_log2));
    void'($value$plusargs("smallest=%s", smallest));
    pacing = $test$plusargs("pacing");
    do_flush = $test$plusargs("flush");
    reset_mid = $test$plusargs("reset_mid");
    stall = $test$plusargs("stall");
    void'($urandom(seed));

    cfg = '0;
    cfg.dp_enable = 1'b1;
    cfg.table_log2 = 5'(table_log2);
    cfg.time_shift = 6'd3;
    cfg.walk_interval = 16'(interval);
    set_timeouts();
    tb_time = 64'd80000;
    for (int b = 0; b < MAX_BUCKETS; b++) for (int w = 0; w < TAB_WAYS; w++) random_way(b, w);
    tb_time = '0;
    time_valid = '0;
    time_in = '0;
    flush_start = 0;
    host_flush_valid = 0;
    host_flush_tag = '0;
    done_ready = 0;
    walk_ready = 0;
    rsp_valid = 0;
    rsp = '0;
    cmd_ready = 0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1;
    #0.1;

    // First cycle after reset: a frame time and a host flush are taken at once
    time_valid = 2'b01;
    time_in[0] = 64'd80000;
    host_flush_valid = do_flush;
    host_flush_tag = 8'd200;

    for (cycle = 0; cycle < cycles; cycle++) begin
      // Reset in the middle of traffic
      if (reset_mid && (cycle == cycles / 3 || cycle == (2 * cycles) / 3)) begin
        rst_n = 0;
        time_valid = '0;
        flush_start = 0;
        host_flush_valid = 0;
        rsp_valid = 0;
        clear_state();
        @(posedge clk);
        #0.5;
        repeat (2) begin
          if (host_flush_ready || rsp_ready || walk_valid || cmd_valid || done_valid)
            fail("a port is active in reset");
          @(posedge clk);
        end
        #0.5;
        rst_n = 1;
        #0.1;
        // The first cycle after reset carries a time and a flush
        time_valid = 2'b10;
        time_in[1] = 64'd90000 + 64'(cycle);
        host_flush_valid = do_flush;
        host_flush_tag = tag_next;
        tag_next++;
        first_after_reset = 1;
      end else if (cycle != 0) begin
        time_valid = '0;
        flush_start = 0;
        host_flush_valid = 0;
        host_flush_tag = 8'($urandom);
        // Frame times come in short bursts, some of them older than the latest
        if ($urandom % 200 == 0) begin
          for (int p = 0; p < 2; p++) begin
            time_valid[p] = 1'($urandom % 2);
            time_in[p] = tb_time + 64'($urandom % 20000);
            if (tb_time > 64'd2000) time_in[p] -= 64'd2000;
          end
        end
        // Records change now and then
        if ($urandom % 20 == 0) random_way($urandom % buckets(), $urandom % TAB_WAYS);
        // Flush requests only where the pass they join is certain
        if (do_flush && !reset_mid && cycle < cycles - 8000 && $urandom % 1500 == 0 &&
            ((!in_pass && !tb_pending) || (in_pass && pass_next > 0 && pass_next < buckets()))) begin
          if ($urandom % 2 == 0) flush_start = 1;
          else if (host_flush_ready && !tb_pending_host) begin
            host_flush_valid = 1;
            host_flush_tag   = tag_next;
            tag_next++;
          end
        end
        // Disable and enable the datapath once
        if (do_flush && !reset_mid && cycle == cycles / 2 && !in_pass && !tb_pending) begin
          cfg.dp_enable = 0;
          disabled_at   = cycle;
        end
        if (!cfg.dp_enable && cycle == cycles / 2 + 500) begin
          cfg.dp_enable  = 1;
          tb_age_bucket  = 0;
          last_age_start = -1;
        end
      end
      for (int p = 0; p < 2; p++)
      if (time_valid[p] && time_in[p] > tb_time) begin
        tb_time = time_in[p];
        last_time_change = cycle;
      end
      if (host_flush_valid && !host_flush_ready) host_flush_valid = 0;

      walk_ready = pacing ? 1'b1 : 1'($urandom % 5 != 0);
      cmd_ready  = pacing ? 1'b1 : (stall ? 1'($urandom % 8 == 0) : 1'($urandom % 3 != 0));
      done_ready = 1'($urandom % 3 == 0);

      // Responder: one answer per cycle, none while a new frame time settles
      rsp_valid  = 0;
      if (rst_n && walks.size() != 0 && cycle - last_time_change > QUIET) begin
        int ready[$];
        ready.delete();
        foreach (walks[i]) if (walks[i].ready_cycle <= cycle) ready.push_back(i);
        if (ready.size() != 0) begin
          int pick;
          pick = ready[$urandom%ready.size()];
          if (walks[pick].err) begin
            rsp = make_rsp(walks[pick].bucket, FST_RD_ERR, 0, table_r[0][0]);
            rd_errs++;
          end else if (walks[pick].ways.size() != 0) begin
            way_t_tb way;
            way = walks[pick].ways.pop_front();
            rsp = make_rsp(walks[pick].bucket, FST_HIT, walks[pick].wnum.pop_front(), way);
            expect_way(way, walks[pick].flush);
          end else begin
            rsp = make_rsp(walks[pick].bucket, FST_DONE, 0, table_r[0][0]);
          end
          rsp_valid = 1;
          if (rsp.status != FST_HIT) begin
            walks.delete(pick);
            in_flight--;
          end
        end
      end
      #0.5;

      // Checks before the rising edge
      if (!rsp_ready) fail("walk answer not taken");
      if (walk_valid && (!prev_walk_valid || prev_walk_taken)) new_request(int'(walk_bucket));
      walk_taken = walk_valid && walk_ready;
      if (walk_taken) begin
        walk_item_t item;
        item = new();
        item.bucket = int'(walk_bucket);
        item.flush = in_pass;
        item.err = !pacing && ($urandom % 25 == 0);
        item.ready_cycle = cycle + 3 + longint'($urandom % (pacing ? 16 : 40));
        for (int w = 0; w < TAB_WAYS; w++) begin
          if (table_r[item.bucket][w].valid) begin
            if ($urandom % 2 == 0) begin
              item.ways.push_back(table_r[item.bucket][w]);
              item.wnum.push_back(w);
            end else begin
              item.ways.push_front(table_r[item.bucket][w]);
              item.wnum.push_front(w);
            end
          end
        end
        walks.push_back(item);
        in_flight++;
        if (in_flight > int'(MAX_WALKS)) fail("more than eight reads in flight");
      end
      time_hist[cycle&15] = tb_time;
      cmd_taken = cmd_valid && cmd_ready;
      if (cmd_taken) begin
        cmds_seen++;
        if (expect_cmd.size() == 0) fail($sformatf("unexpected command %p", cmd));
        else begin
          icmd_t e;
          e = expect_cmd.pop_front();
          e.ts = cmd.ts;
          if (cmd !== e) fail($sformatf("command\n seen     %p\n expected %p", cmd, e));
          // The time is the block's time a few cycles ago, or older while the command waited
          if (cmd.ts > tb_time || (cmd_wait == 0 && cmd.ts < time_hist[(cycle-6)&15]))
            fail($sformatf("command time %0d, block time %0d", cmd.ts, tb_time));
          if (cmd.op == CMD_FLUSH) flush_cmds++;
          else age_cmds++;
        end
      end
      if (cycle > 2 && now_ts != tb_time && cycle - last_time_change > 4)
        fail($sformatf("block time %0d, expected %0d", now_ts, tb_time));
      host_taken = host_flush_valid && host_flush_ready;
      if (flush_start || host_taken) begin
        tb_pending = 1;
        if (host_taken) begin
          tb_pending_host = 1;
          tb_pending_tag  = host_flush_tag;
        end
      end
      done_taken = done_valid && done_ready;
      if (done_valid) begin
        if (!in_pass || !pass_host || pass_next != buckets()) fail("flush done without its pass");
        if (done_tag != pass_tag)
          fail($sformatf("flush done tag %0d, expected %0d", done_tag, pass_tag));
        if (expect_cmd.size() != 0 || in_flight != 0) fail("flush done before its commands");
      end
      if (in_pass && pass_next == buckets() && !pass_host && !flush_busy && !tb_pending) begin
        if (expect_cmd.size() != 0 || in_flight != 0)
          fail("flush busy dropped before its commands");
        in_pass = 0;
        passes_done++;
      end
      if (rst_n && cycle > 1 && (tb_pending || in_pass) && !flush_busy && !flush_start && !host_taken)
        fail("flush busy low during a flush");
      if (rst_n && !tb_pending && !in_pass && flush_busy && cycle > 1)
        fail("flush busy without a flush");
      if (first_after_reset && do_flush && !host_flush_ready)
        fail("host flush not taken in the first cycle after reset");
      first_after_reset = 0;
      if (done_taken) begin
        in_pass = 0;
        passes_done++;
      end
      cmd_wait = (cmd_valid && !cmd_ready) ? cmd_wait + 1 : 0;
      prev_walk_valid = walk_valid;
      prev_walk_taken = walk_taken;

      @(posedge clk);
      #0.1;
    end

    // Drain what is left
    rsp_valid  = 0;
    time_valid = '0;
    cmd_ready  = 1;
    repeat (400) @(posedge clk);
    $display(
        "age reads %0d, flush reads %0d, age commands %0d, ways left alone %0d, flush commands %0d, passes %0d, read errors %0d",
        age_starts, flush_walks, age_cmds, skipped, flush_cmds, passes_done, rd_errs);
    if (age_starts == 0 || age_cmds == 0 || skipped == 0)
      fail("the walk did nothing or sent everything");
    if (do_flush && (passes_done == 0 || flush_cmds == 0)) fail("no flush pass completed");
    if (errors != 0) $fatal(1, "TEST FAILED with %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    repeat (2_000_000) @(posedge clk);
    $fatal(1, "watchdog: test did not finish");
  end

endmodule
