// Age walk and flush against a table model, a cache model, a walk responder, an independent command
// model, a model of flush commands on their way through the engines and a model of the event queue
module tb_age;
  import mly_pkg::*;

  timeunit 1ns; timeprecision 100ps;

  localparam int unsigned MAX_WALKS = 8;
  localparam int unsigned CMD_DEPTH = 32;
  localparam int unsigned MAX_BUCKETS = 64;
  localparam int unsigned QUIET = 8;
  localparam int unsigned FLUSH_GAP = 32;
  localparam int unsigned CELLS = 8;
  // Event queue of mly_host at its default size
  localparam int unsigned EVT_DEPTH = 32;
  localparam int unsigned EVT_RESERVED = 8;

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
  logic table_busy;
  logic cache_valid;
  logic cache_ready;
  logic [CACHE_SET_W-1:0] cache_set;
  way_t cache_way;
  logic cache_rsp_valid;
  logic cache_rsp_live;
  flow_id_t cache_rsp_id;
  flow_rec_t cache_rsp_rec;
  logic [NUM_ENGINES-1:0] fence_disp_valid;
  logic [NUM_ENGINES-1:0] fence_disp_mark;
  logic [NUM_ENGINES-1:0][ECELL_W-1:0] fence_disp_cell;
  logic [NUM_ENGINES-1:0] fence_ret_valid;
  logic [NUM_ENGINES-1:0][ECELL_W-1:0] fence_ret_cell;
  logic [5:0] evt_room;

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
      .i_table_busy      (table_busy),
      .o_cache_valid     (cache_valid),
      .i_cache_ready     (cache_ready),
      .o_cache_set       (cache_set),
      .o_cache_way       (cache_way),
      .i_cache_rsp_valid (cache_rsp_valid),
      .i_cache_rsp_live  (cache_rsp_live),
      .i_cache_rsp_id    (cache_rsp_id),
      .i_cache_rsp_rec   (cache_rsp_rec),
      .i_fence_disp_valid(fence_disp_valid),
      .i_fence_disp_mark (fence_disp_mark),
      .i_fence_disp_cell (fence_disp_cell),
      .i_fence_ret_valid (fence_ret_valid),
      .i_fence_ret_cell  (fence_ret_cell),
      .i_fence_lost      (1'b0),
      .i_evt_room        (evt_room),
      .o_cmd_valid       (cmd_valid),
      .i_cmd_ready       (cmd_ready),
      .o_cmd             (cmd)
  );

  // Table model
  typedef struct {
    bit valid;
    bit [7:0] gen;
    flow_state_e state;
    flow_key_t key;
    bit [31:0] last_seen;
    bit [1:0] ooo;
  } way_t_tb;

  way_t_tb table_r[MAX_BUCKETS][TAB_WAYS];

  // Cache model: a line holds a copy of a flow of its set's bucket, possibly of an older generation
  typedef struct {
    bit live;
    int bucket;
    int way;
    way_t_tb copy;
  } line_t_tb;

  line_t_tb cache_r[MAX_BUCKETS][TAB_WAYS];

  // What the probe of a bucket decided for each of its ways
  typedef struct {
    bit cached[TAB_WAYS];
    bit [7:0] gen[TAB_WAYS];
    bit send[TAB_WAYS];
  } probe_t_tb;

  probe_t_tb probe_now;
  probe_t_tb req_probe;
  bit probe_stalled = 0;
  int probe_bucket = -1;
  int probe_lines = 0;
  bit cache_answer = 0;
  line_t_tb cache_answer_line;

  // Walks answered by the responder
  class walk_item_t;
    int bucket;
    bit flush;
    bit err;
    longint ready_cycle;
    logic [TM_W-1:0] tag;
    probe_t_tb probe;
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
  bit prev_cache_valid = 0;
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

  // Flush commands between the merge and their retire, and the cells they hold
  typedef struct {
    longint at;
    int engine;
    int ecell;
    bit ends;
  } trip_t_tb;

  trip_t_tb to_dispatch[$];
  trip_t_tb to_retire[$];
  bit cell_held[NUM_ENGINES][CELLS];
  int flush_trips = 0;

  // Event queue: flow ends of flush commands enter as their cell retires, and leave as three beats
  // on a port that is ready in every cycle with +evt_ready
  bit evt_ready_all = 0;
  bit quick = 0;
  int evt_count = 0;
  int evt_beat = 0;
  bit evt_pop = 0;
  int flush_events = 0;
  int flush_event_drops = 0;
  longint first_pass_start = -1;
  longint first_pass_end = -1;
  int first_pass_cmds = 0;

  // Flush pacing
  bit busy_phase = 0;
  longint busy_since = 0;
  longint last_flush_read = -1;
  int quick_flush_reads = 0;
  int probes_seen = 0;
  int cached_ways = 0;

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
    table_r[b][w].gen++;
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

  // A cache line: empty, a copy of a table way with its own state and time, or a copy of the way's
  // previous generation
  function automatic void random_line(int b, int l);
    int w;
    int pick;
    bit [31:0] now;
    now = now_rtime();
    w = $urandom % TAB_WAYS;
    pick = $urandom % 8;
    cache_r[b][l].live = (pick != 0) && table_r[b][w].valid;
    cache_r[b][l].bucket = b;
    cache_r[b][l].way = w;
    cache_r[b][l].copy = table_r[b][w];
    if (pick == 1) cache_r[b][l].copy.gen--;
    cache_r[b][l].copy.state = flow_state_e'($urandom % 4);
    if ($urandom % 8 == 0) cache_r[b][l].copy.state = FST_ENDING;
    cache_r[b][l].copy.ooo = ($urandom % 8 == 0) ? 2'($urandom) : 2'b00;
    if (pick < 4) cache_r[b][l].copy.last_seen = now - 32'($urandom % (min_timeout + 1));
    else if (pick < 6) cache_r[b][l].copy.last_seen = now - min_timeout + 32'($urandom % 5) - 2;
    else cache_r[b][l].copy.last_seen = now - min_timeout - 32'($urandom % 1000);
    // Two lines never hold one flow
    for (int o = 0; o < TAB_WAYS; o++) begin
      if (o != l && cache_r[b][o].live && cache_r[b][l].live && cache_r[b][o].way == w)
        cache_r[b][l].live = 0;
    end
  endfunction

  function automatic bit timed_out(way_t_tb way);
    return way.state == FST_ENDING || way.ooo != 0 || (now_rtime() - way.last_seen) > min_timeout;
  endfunction

  // Expected command of one way: the cached copy decides for a flow the probe found, the table copy
  // for any other
  function automatic void expect_way(way_t_tb way, int w, bit flush, probe_t_tb probe);
    icmd_t c;
    bit send;
    if (!flush && probe.cached[w] && probe.gen[w] == way.gen) begin
      send = probe.send[w];
      cached_ways++;
    end else begin
      send = flush || timed_out(way);
    end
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
      r.rec.body.gen = way.gen;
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
  // A probe that became visible in this cycle: the walk's pacing counts from here
  function automatic void new_probe();
    if (in_pass) fail("cache probe during a flush pass");
    if (!cfg.dp_enable && disabled_at >= 0 && cycle > disabled_at + 2)
      fail("periodic probe while the datapath is disabled");
    if (last_age_start >= 0 && cycle - last_age_start < longint'(interval))
      fail($sformatf("age probes %0d cycles apart, interval %0d", cycle - last_age_start, interval));
    if (pacing && !probe_stalled && last_age_start >= 0 &&
        cycle - last_age_start != longint'(interval))
      fail($sformatf(
           "age probes %0d cycles apart without stalls, interval %0d",
           cycle - last_age_start,
           interval
           ));
    last_age_start = cycle;
    probe_stalled = 0;
  endfunction

  // A walk request that became visible in this cycle. A probed read belongs to the periodic walk,
  // also when it leaves after a flush request, because its probe started before.
  function automatic void new_request(int b);
    if (walk_tag[TM_W-1]) begin
      if (in_pass) fail($sformatf("periodic read of bucket %0d during a flush pass", b));
      if (b != tb_age_bucket)
        fail($sformatf("age read of bucket %0d, expected %0d", b, tb_age_bucket));
      if (probe_bucket != b || probe_lines != TAB_WAYS)
        fail($sformatf("age read of bucket %0d after %0d lines of set %0d", b, probe_lines,
                       probe_bucket));
      probe_lines = 0;
      probes_seen++;
      req_probe = probe_now;
      tb_age_bucket = (tb_age_bucket + 1) % buckets();
      age_starts++;
      return;
    end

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
    if (!in_pass || pass_next >= buckets()) begin
      fail($sformatf("unprobed read of bucket %0d outside a flush pass", b));
      return;
    end
    if (b != pass_next) fail($sformatf("flush read of bucket %0d, expected %0d", b, pass_next));
    if (walk_tag != 0) fail("flush read with a probe tag");
    foreach (req_probe.cached[w]) req_probe.cached[w] = 0;

    // Under table traffic a flush keeps to one read per FLUSH_GAP cycles
    if (last_flush_read >= 0 && cycle - last_flush_read < longint'(FLUSH_GAP)) begin
      if (busy_phase && cycle - busy_since > 2 * FLUSH_GAP && last_flush_read > busy_since + 2)
        fail($sformatf("flush reads %0d cycles apart under table traffic", cycle - last_flush_read));
      quick_flush_reads++;
    end
    last_flush_read = cycle;
    pass_next++;
    flush_walks++;
  endfunction

  function automatic void clear_state();
    walks.delete();
    expect_cmd.delete();
    to_dispatch.delete();
    to_retire.delete();
    foreach (cell_held[e, c]) cell_held[e][c] = 0;
    evt_count = 0;
    evt_beat = 0;
    probe_lines = 0;
    probe_bucket = -1;
    cache_answer = 0;
    last_flush_read = -1;
    tb_time = '0;
    tb_age_bucket = 0;
    last_age_start = -1;
    tb_pending = 0;
    tb_pending_host = 0;
    in_pass = 0;
    in_flight = 0;
    prev_walk_valid = 0;
    prev_walk_taken = 0;
    prev_cache_valid = 0;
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
    evt_ready_all = $test$plusargs("evt_ready");
    quick = $test$plusargs("quick");
    void'($urandom(seed));

    cfg = '0;
    cfg.dp_enable = 1'b1;
    cfg.table_log2 = 5'(table_log2);
    cfg.time_shift = 6'd3;
    cfg.walk_interval = 16'(interval);
    set_timeouts();
    tb_time = 64'd80000;
    for (int b = 0; b < MAX_BUCKETS; b++) for (int w = 0; w < TAB_WAYS; w++) random_way(b, w);
    for (int b = 0; b < MAX_BUCKETS; b++) for (int l = 0; l < TAB_WAYS; l++) random_line(b, l);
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
    table_busy = 0;
    cache_ready = 0;
    cache_rsp_valid = 0;
    cache_rsp_live = 0;
    cache_rsp_id = '0;
    cache_rsp_rec = '0;
    fence_disp_valid = '0;
    fence_disp_mark = '0;
    fence_disp_cell = '0;
    fence_ret_valid = '0;
    fence_ret_cell = '0;
    evt_room = 6'(EVT_DEPTH - EVT_RESERVED);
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
        cache_rsp_valid = 0;
        fence_disp_valid = '0;
        fence_ret_valid = '0;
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
        // Records and cache lines change now and then
        if ($urandom % 20 == 0) random_way($urandom % buckets(), $urandom % TAB_WAYS);
        if ($urandom % 20 == 0) random_line($urandom % buckets(), $urandom % TAB_WAYS);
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

      walk_ready = (pacing || quick) ? 1'b1 : 1'($urandom % 5 != 0);

      // Table traffic of mly_ctxm in long phases, busy nearly every cycle or quiet
      if (cycle % 3000 == 0) begin
        busy_phase = 1'($urandom % 2);
        busy_since = cycle;
      end
      table_busy = busy_phase && ($urandom % 4 != 0);

      // Cache: a line read is answered in the next cycle, and no read is taken while a new frame
      // time settles, so that the model and the probe decide on the same time
      cache_rsp_valid = cache_answer;
      if (cache_answer) begin
        cache_rsp_live = cache_answer_line.live;
        cache_rsp_id = '0;
        cache_rsp_id.bucket = bucket_t'(cache_answer_line.bucket);
        cache_rsp_id.way = way_t'(cache_answer_line.way);
        cache_rsp_id.gen = cache_answer_line.copy.gen;
        cache_rsp_rec = '0;
        cache_rsp_rec.body.valid = 1'b1;
        cache_rsp_rec.body.gen = cache_answer_line.copy.gen;
        cache_rsp_rec.body.state = cache_answer_line.copy.state;
        cache_rsp_rec.body.key = cache_answer_line.copy.key;
        cache_rsp_rec.body.last_seen = cache_answer_line.copy.last_seen;
        cache_rsp_rec.body.dirs[0].rsum.ooo_active = cache_answer_line.copy.ooo[0];
        cache_rsp_rec.body.dirs[1].rsum.ooo_active = cache_answer_line.copy.ooo[1];
      end else begin
        cache_rsp_live = 1'($urandom);
        cache_rsp_id = flow_id_t'($urandom);
      end
      cache_answer = 0;
      cache_ready = (cycle - last_time_change > QUIET) && (pacing || $urandom % 3 != 0);

      // Event port: a beat leaves when the queue held an event at the start of the cycle
      evt_pop = 0;
      if (evt_count != 0 && (evt_ready_all || $urandom % 4 != 0)) begin
        evt_beat++;
        if (evt_beat == 3) begin
          evt_beat = 0;
          evt_pop  = 1;
        end
      end

      // Flush commands reach their engine cell, and later retire from it; other cells retire too
      fence_disp_valid = '0;
      fence_ret_valid = '0;
      for (int e = 0; e < NUM_ENGINES; e++) begin
        fence_ret_cell[e] = ECELL_W'($urandom % CELLS);
        if ($urandom % 4 == 0 && !cell_held[e][fence_ret_cell[e]]) fence_ret_valid[e] = 1;
      end
      if (to_dispatch.size() != 0 && to_dispatch[0].at <= cycle) begin
        int e;
        int c;
        e = $urandom % NUM_ENGINES;
        c = $urandom % CELLS;
        if (!cell_held[e][c] && !(fence_ret_valid[e] && fence_ret_cell[e] == ECELL_W'(c))) begin
          trip_t_tb t;
          void'(to_dispatch.pop_front());
          t.at = cycle + 1 + longint'($urandom % 60);
          t.engine = e;
          t.ecell = c;
          // Now and then a tracked command finds nothing left to end
          t.ends = ($urandom % 16 != 0);
          fence_disp_valid[e] = 1;
          fence_disp_cell[e] = ECELL_W'(c);
          // A command for a flow that is gone is dispatched untracked and has nothing to wait for
          fence_disp_mark[e] = ($urandom % 8 != 0);
          if (fence_disp_mark[e]) begin
            to_retire.push_back(t);
            cell_held[e][c] = 1;
          end
        end
      end
      // The flow-end event of a retiring command enters the event queue in the cycle of the retire,
      // the latest the engines allow, unless the queue is past the point where mly_host drops
      foreach (to_retire[i]) begin
        int e;
        e = to_retire[i].engine;
        if (to_retire[i].at <= cycle && !fence_disp_valid[e]) begin
          fence_ret_valid[e] = 1;
          fence_ret_cell[e] = ECELL_W'(to_retire[i].ecell);
          cell_held[e][to_retire[i].ecell] = 0;
          if (to_retire[i].ends && rst_n) begin
            flush_events++;
            if (evt_count + int'(EVT_RESERVED) < int'(EVT_DEPTH)) evt_count++;
            else begin
              flush_event_drops++;
              fail($sformatf("flow-end event of a flush dropped with %0d events queued", evt_count));
            end
          end
          to_retire.delete(i);
          break;
        end
      end
      cmd_ready = (pacing || quick) ? 1'b1 : (stall ? 1'($urandom % 8 == 0) : 1'($urandom % 3 != 0));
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
            int w;
            way = walks[pick].ways.pop_front();
            w = walks[pick].wnum.pop_front();
            rsp = make_rsp(walks[pick].bucket, FST_HIT, w, way);
            expect_way(way, w, walks[pick].flush, walks[pick].probe);
          end else begin
            rsp = make_rsp(walks[pick].bucket, FST_DONE, 0, table_r[0][0]);
          end
          rsp.tag = walks[pick].tag;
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
      if (cache_valid && cache_ready) begin
        int b;
        int l;
        b = int'(cache_set);
        l = int'(cache_way);
        if (l == 0) begin
          if (probe_lines != 0) fail("a probe started before the last one was read");
          probe_bucket = b;
          foreach (probe_now.cached[w]) probe_now.cached[w] = 0;
        end
        if (b != probe_bucket || l != probe_lines)
          fail($sformatf("cache read of line %0d.%0d, expected %0d.%0d", b, l, probe_bucket,
                         probe_lines));
        if (b >= buckets()) fail($sformatf("cache read of set %0d outside the table", b));
        else begin
          cache_answer = 1;
          cache_answer_line = cache_r[b][l];
          if (cache_r[b][l].live && cache_r[b][l].bucket == b) begin
            probe_now.cached[cache_r[b][l].way] = 1;
            probe_now.gen[cache_r[b][l].way] = cache_r[b][l].copy.gen;
            probe_now.send[cache_r[b][l].way] = timed_out(cache_r[b][l].copy);
          end
        end
        probe_lines++;
      end
      if (walk_valid && (!prev_walk_valid || prev_walk_taken)) new_request(int'(walk_bucket));
      if (cache_valid && !prev_cache_valid) new_probe();
      if (cache_valid && !cache_ready) probe_stalled = 1;
      walk_taken = walk_valid && walk_ready;
      if (walk_taken) begin
        walk_item_t item;
        item = new();
        item.bucket = int'(walk_bucket);
        item.flush = in_pass;
        item.tag = walk_tag;
        item.probe = req_probe;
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
          if (cmd.op == CMD_FLUSH) begin
            trip_t_tb t;
            t.at = cycle + 1 + longint'($urandom % 80);
            to_dispatch.push_back(t);
            flush_trips++;
            flush_cmds++;
          end else age_cmds++;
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
        if (to_dispatch.size() != 0 || to_retire.size() != 0)
          fail($sformatf("flush done with %0d commands before their engine and %0d in one",
                         to_dispatch.size(), to_retire.size()));
      end
      if (in_pass && pass_next == buckets() && !pass_host && !flush_busy && !tb_pending) begin
        if (expect_cmd.size() != 0 || in_flight != 0)
          fail("flush busy dropped before its commands");
        if (to_dispatch.size() != 0 || to_retire.size() != 0)
          fail("flush busy dropped before its commands left their engines");
        in_pass = 0;
        passes_done++;
      end
      if (rst_n && cycle > 1 && (tb_pending || in_pass) && !flush_busy && !flush_start && !host_taken)
        fail("flush busy low during a flush");
      if (rst_n && !tb_pending && !in_pass && flush_busy && !host_flush_valid && cycle > 1)
        fail("flush busy without a flush");
      // STATUS is sampled in a read's setup phase, which can be the cycle a host flush is offered
      if (rst_n && host_flush_valid && !flush_busy) fail("flush busy low while a host flush is offered");
      if (first_after_reset && do_flush && !host_flush_ready)
        fail("host flush not taken in the first cycle after reset");
      first_after_reset = 0;
      if (done_taken) begin
        in_pass = 0;
        passes_done++;
      end
      if (!in_pass && tb_pending && first_pass_start < 0) first_pass_start = cycle;
      if (first_pass_start >= 0 && first_pass_end < 0 && cmd_taken && cmd.op == CMD_FLUSH)
        first_pass_cmds++;
      if (first_pass_start >= 0 && first_pass_end < 0 && done_valid) first_pass_end = cycle;
      cmd_wait = (cmd_valid && !cmd_ready) ? cmd_wait + 1 : 0;
      prev_walk_valid = walk_valid;
      prev_walk_taken = walk_taken;
      prev_cache_valid = cache_valid;

      @(posedge clk);
      #0.1;
      if (evt_pop) evt_count--;
      evt_room = (evt_count >= int'(EVT_DEPTH - EVT_RESERVED)) ? '0 :
          6'(int'(EVT_DEPTH - EVT_RESERVED) - evt_count);
    end

    // Drain what is left
    rsp_valid  = 0;
    cache_rsp_valid = 0;
    cache_ready = 0;
    fence_disp_valid = '0;
    fence_ret_valid = '0;
    time_valid = '0;
    cmd_ready  = 1;
    repeat (400) @(posedge clk);
    $display(
        "age reads %0d, flush reads %0d, age commands %0d, ways left alone %0d, flush commands %0d, passes %0d, read errors %0d",
        age_starts, flush_walks, age_cmds, skipped, flush_cmds, passes_done, rd_errs);
    $display("probes %0d, ways decided on the cached copy %0d, flush reads closer than %0d cycles %0d",
             probes_seen, cached_ways, FLUSH_GAP, quick_flush_reads);
    if (age_starts == 0 || age_cmds == 0 || skipped == 0)
      fail("the walk did nothing or sent everything");
    if (cached_ways == 0) fail("no way was decided on its cached copy");
    if (do_flush && (passes_done == 0 || flush_cmds == 0)) fail("no flush pass completed");
    $display("flush flow ends %0d, dropped %0d", flush_events, flush_event_drops);
    if (first_pass_end > 0)
      $display("first flush pass: %0d commands in %0d cycles, %.3f per cycle", first_pass_cmds,
               first_pass_end - first_pass_start,
               real'(first_pass_cmds) / real'(first_pass_end - first_pass_start));
    if (errors != 0) $fatal(1, "TEST FAILED with %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    repeat (2_000_000) @(posedge clk);
    $fatal(1, "watchdog: test did not finish");
  end

endmodule
