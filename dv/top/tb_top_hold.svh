// Many flows holding holes, and overlapping retransmissions at line rate

localparam int HOLDER_BASE = 10000;
localparam int FRESH_BASE = 30000;
localparam int ATTACKER_BASE = 1000;
localparam int IFT_SETTLE_CYCLES = 5000;

// 100 Gb/s on one input is 34.7 bytes per cycle, counting FCS, preamble and inter-frame gap
localparam real WIRE_BYTES_PER_CYCLE = 100.0e9 / 8.0 / 360.0e6;
localparam int WIRE_OVERHEAD = 24;

// A frame of a connection through send_frame, which keeps the order of the flow and of its bucket
// across the two inputs as the model sees it
task automatic conn_keyed(int c, int side, int offset, int len, bit [7:0] flags = 8'h18,
                          byte unsigned flip = 8'h00);
  byte unsigned bytes[$];
  int port = conn_at(c, side, offset, len, flags, flip, bytes);
  foreach (bytes[i]) frame_buf[i] = bytes[i];
  send_frame(port, c, bytes.size(), 0);
endtask

task automatic conn_step_keyed(int c, step_e kind, int side = 0, int len = 0);
  byte unsigned bytes[$];
  int port = conn_frame(c, kind, side, len, bytes);
  foreach (bytes[i]) frame_buf[i] = bytes[i];
  send_frame(port, c, bytes.size(), 0);
endtask

// IFT_USED is read straight from the APB master, so that polling it does not count as progress
// for the watchdog
task automatic ift_used(output int unsigned used);
  bit [31:0] value;
  apb.read(mly_dpi_reg("IFT_USED"), value);
  if (value > 256) fail($sformatf("IFT_USED reads %0d, there are 256 in-flight entries", value));
  used = value;
endtask

// With nothing in flight every in-flight entry must come free
task automatic ift_settle(string when);
  int unsigned used = 0;
  for (int waited = 0; waited < IFT_SETTLE_CYCLES; waited += 32) begin
    ift_used(used);
    if (used == 0) return;
    repeat (32) @(negedge clk);
  end
  fail($sformatf("%s: IFT_USED stays at %0d with no traffic in flight", when, used));
endtask

// Every record and event the model expects so far has come out. The count runs over every stream
// seen, so it is taken every 64 cycles.
task automatic settle_expected(string when);
  wait_inputs_idle();
  for (int waited = 0; waited < int'(DRAIN_CYCLES) && pending_expected() > 0; waited += 64)
    repeat (64) @(negedge clk);
  if (pending_expected() > 0)
    fail($sformatf("%s: %0d expected records and events still missing", when, pending_expected()));
endtask

// A new flow: handshake, data both ways in order, and a FIN from each side
task automatic fresh_flow(int c);
  conn_new(c, 1'b0, c % 2, 32'h0a70_0000 | 32'(c), 16'(1024 + c % 60000), OOO_SERVER, 16'd80);
  conn_step_keyed(c, STEP_SYN);
  conn_step_keyed(c, STEP_SYNACK);
  conn_step_keyed(c, STEP_ACK, 0);
  conn_step_keyed(c, STEP_ACK, 1);
  for (int i = 0; i < 5; i++) conn_step_keyed(c, STEP_DATA, i % 2, $urandom_range(40, 1200));
  conn_step_keyed(c, STEP_FIN, 0);
  conn_step_keyed(c, STEP_FIN, 1);
endtask

// Holders are picked up from a first segment and then open a hole of 200 bytes, in bursts of
// +per_burst flows, while new flows come and go. A flow must not stay live for its hole, so once a
// burst has ended and its records are out, IFT_USED falls back to zero. The fillers come at the end.
task automatic test_hole_hold();
  int holders = 1000;
  int per_burst = 100;
  int fresh_per_burst = 10;
  int fresh = 0;
  int unsigned busiest = 0;
  int missed = 0;
  bit burst_done;
  void'($value$plusargs("holders=%d", holders));
  void'($value$plusargs("per_burst=%d", per_burst));
  void'($value$plusargs("fresh=%d", fresh_per_burst));
  mode_pickup = 1;
  table_log2  = 14;
  configure();

  // The age walk would load flows of its own into in-flight entries
  config_write("WALK_INTERVAL", 0);
  grant_credits(65535);
  ooo_setup();

  // Bursts of holders with new flows among them, IFT_USED sampled meanwhile
  for (int first = 0; first < holders; first += per_burst) begin
    int last = first + per_burst < holders ? first + per_burst : holders;
    burst_done = 1'b0;
    fork
      begin
        fork
          for (int h = first; h < last; h++) begin
            int c = HOLDER_BASE + h;
            conn_new(c, 1'b0, h % 2, 32'hac20_0000 + 32'(h) * 32'd257, 16'(2000 + h), OOO_SERVER,
                     16'd443);
            conn_keyed(c, 0, 0, 100);
            conn_keyed(c, 0, 300, 100);
          end
          for (int n = 0; n < fresh_per_burst; n++) fresh_flow(FRESH_BASE + fresh + n);
        join
        burst_done = 1'b1;
      end
      while (!burst_done) begin
        int unsigned used;
        ift_used(used);
        if (used > busiest) busiest = used;
        repeat (16) @(negedge clk);
      end
    join
    fresh += fresh_per_burst;
    settle_expected($sformatf("after holders %0d to %0d", first, last - 1));
    ift_settle($sformatf("after holders %0d to %0d", first, last - 1));
  end
  $display("hole_hold: %0d holders, %0d new flows, IFT_USED up to %0d during the bursts", holders,
           fresh, busiest);
  if (busiest == 0) fail("IFT_USED read zero all through the bursts");

  // The fillers release every held stream
  for (int h = 0; h < holders; h++) begin
    conn_keyed(HOLDER_BASE + h, 0, 100, 200);
    seg_acked(HOLDER_BASE + h, 0, 400);
  end
  settle_expected("after the fillers");
  ift_settle("after the fillers");

  drain();
  seen_index();
  for (int h = 0; h < holders; h++) begin
    string verdict = conn_verdict(HOLDER_BASE + h, 1);
    if (verdict != "") begin
      if (missed++ < 20)
        fail($sformatf("holder %0d (%s): %s", h, conn_name(HOLDER_BASE + h), verdict));
    end
  end
  for (int n = 0; n < fresh; n++) begin
    string verdict = conn_verdict(FRESH_BASE + n, 0);
    if (verdict != "") begin
      if (missed++ < 40)
        fail($sformatf("new flow %0d (%s): %s", n, conn_name(FRESH_BASE + n), verdict));
    end
  end
  if (missed > 0) fail($sformatf("%0d streams not delivered byte-exact", missed));
endtask

// Attackers keep a hole open below 1,024 buffered bytes and retransmit over them at line rate, one
// copy in four with other bytes, some reaching past their range. Legitimate flows meanwhile send
// segments shuffled in blocks of depth + 1. Every stream must come out as the model predicts and
// as it was sent, and no input may be held off longer than HOLD_LIMIT beats.
task automatic test_overlap_attack();
  int attackers = 200;
  int legit = 40;
  int depth = 8;
  int segments = 16;
  int size = 900;
  int span = 1024;
  int copies = 3;
  int held;
  int missed = 0;
  int conflicting = 0;
  int order[int][$];
  int top[int];
  mly_frame line[2][$];
  real due[2];
  longint unsigned start;
  longint unsigned offered_end;
  real scheduled = 0.0;
  void'($value$plusargs("attackers=%d", attackers));
  void'($value$plusargs("legit=%d", legit));
  void'($value$plusargs("copies=%d", copies));
  mode_pickup = 1;
  table_log2  = 14;
  pace_limit  = 0;
  u_tab0_mem.set_latency(MEM_LATENCY, MEM_LATENCY);
  u_tab1_mem.set_latency(MEM_LATENCY, MEM_LATENCY);
  u_seg_mem.set_latency(MEM_LATENCY, MEM_LATENCY);
  configure();
  grant_credits(65535);
  ooo_setup();

  // Conflict events come faster than the event stream can carry them at times, so the block may
  // drop some, and the ones that never came must add up to CNT_EVT_DROP
  events_may_drop = 1'b1;

  // Legitimate connections, then attackers picked up with a hole and a range above it
  for (int c = 1; c <= legit; c++) begin
    conn_new(c, 1'b0, c % 2, 32'h0a46_0000 | 32'(c), 16'(20000 + c), OOO_SERVER, 16'd80);
    conn_open(c);
  end
  for (int a = 0; a < attackers; a++) begin
    int c = ATTACKER_BASE + a;
    conn_new(c, 1'b0, a % 2, 32'hac10_0000 + 32'(a) * 32'd257, 16'(1024 + a), OOO_SERVER, 16'd80);
    conn_keyed(c, 0, 0, 100);
    conn_keyed(c, 0, 300, span);
    top[c] = 300 + span;
  end
  wait_inputs_idle();

  // The frames of the line-rate phase, each input in its own order
  for (int c = 1; c <= legit; c++)
    for (int b = 0; b < segments; b += depth + 1) begin
      int block[$];
      for (int i = b; i < b + depth + 1 && i < segments; i++) block.push_back(i);
      block.shuffle();
      foreach (block[i]) order[c].push_back(block[i]);
    end
  for (int step = 0; step < segments; step++)
    for (int c = 1; c <= legit; c++) begin
      byte unsigned bytes[$];
      mly_frame frame = new();
      int port = conn_at(c, 0, order[c][step] * size, size, 8'h18, 8'h00, bytes);
      frame.bytes = bytes;
      line[port].push_back(frame);
      for (int k = 0; k < copies; k++) begin
        int a = ATTACKER_BASE + $urandom_range(0, attackers - 1);
        int len = $urandom_range(64, 512);
        int offset;
        byte unsigned flip = 8'h00;
        mly_frame copy = new();
        if ($urandom_range(0, 3) == 0 && top[a] + len / 2 <= 300 + 2 * span) begin
          // Past the top of the range: the new bytes are the stream's own
          offset = top[a] - len / 2;
          top[a] = offset + len;
        end else begin
          offset = 300 + $urandom_range(0, span - len);
          if ($urandom_range(0, 3) == 0) begin
            flip = 8'h5a;
            conflicting++;
          end
        end
        port = conn_at(a, 0, offset, len, 8'h18, flip, bytes);
        copy.bytes = bytes;
        line[port].push_back(copy);
      end
    end

  // Both inputs at line rate
  serial_ports = 1'b0;
  mac[0].clear_stats();
  mac[1].clear_stats();
  start = cycle;
  foreach (due[p]) due[p] = real'(start);
  while (line[0].size() > 0 || line[1].size() > 0) begin
    @(negedge clk);
    for (int p = 0; p < 2; p++)
    if (line[p].size() > 0 && real'(cycle) >= due[p] && mac[p].pending.size() < 2) begin
      mly_frame frame = line[p].pop_front();
      due[p] += real'(frame.bytes.size() + WIRE_OVERHEAD) / WIRE_BYTES_PER_CYCLE;
      mac[p].push(frame);
    end
  end
  offered_end = cycle;
  wait_inputs_idle();
  scheduled = (due[0] > due[1] ? due[0] : due[1]) - real'(start);
  held = mac[0].longest_hold > mac[1].longest_hold ? mac[0].longest_hold : mac[1].longest_hold;
  $display(
      "overlap_attack: %0d frames in %0d cycles (%.0f at line rate), %0d conflicting copies, input held off %0d beats at most, segment port %.3f beats per cycle",
      mac[0].frames_sent + mac[1].frames_sent, offered_end - start, scheduled, conflicting, held,
      real'(u_seg_mem.rd_beats + u_seg_mem.wr_beats) / real'(cycle - start));
  if (held > int'(HOLD_LIMIT)) fail($sformatf("input held off %0d beats", held));
  if (real'(offered_end - start) > scheduled + real'(HOLD_LIMIT))
    fail($sformatf(
         "the line-rate frames took %0d cycles, %.0f at line rate", offered_end - start, scheduled
         ));

  // Ends of the legitimate streams, then every attacker's hole filled
  serial_ports = 1'b1;
  for (int c = 1; c <= legit; c++) begin
    seg_acked(c, 0, segments * size);
    conn_close(c);
  end
  for (int a = 0; a < attackers; a++) begin
    int c = ATTACKER_BASE + a;
    conn_keyed(c, 0, 100, 200);
    seg_acked(c, 0, top[c]);
  end

  drain();
  seen_index();
  for (int c = 1; c <= legit; c++) begin
    string verdict = conn_verdict(c, 0);
    if (verdict != "") begin
      missed++;
      fail($sformatf("legitimate connection %0d (%s): %s", c, conn_name(c), verdict));
    end
  end
  for (int a = 0; a < attackers; a++) begin
    string verdict = conn_verdict(ATTACKER_BASE + a, 1);
    if (verdict != "" && missed++ < 40)
      fail($sformatf("attacker %0d (%s): %s", a, conn_name(ATTACKER_BASE + a), verdict));
  end
endtask
