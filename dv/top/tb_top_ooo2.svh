// Acknowledgments inside holes, the release rule and the out-of-order share

import "DPI-C" function int mly_dpi_buffer_lost(
  input byte unsigned bytes[],
  input int len,
  input int dirs
);
import "DPI-C" function int mly_dpi_release_inside(
  input int unsigned flow_id,
  input int dir,
  input longint unsigned offset
);
import "DPI-C" function int mly_dpi_release_groups();

localparam int unsigned BLOCK_BYTES = 256;

// Data and gap records at the output, by stream
typedef struct packed {
  logic [2:0]  rtype;
  logic [63:0] offset;
  logic [31:0] len;
} logged_t;

bit log_on = 1'b0;
bit log_inside = 1'b0;
logged_t logged[string][$];
logged_t model_logged[string][$];

always @(posedge clk) begin
  if (!rst_n) log_inside = 1'b0;
  else if (log_on && out_if.tvalid && out_if.tready) begin
    out_hdr_t hdr;
    hdr = out_hdr_t'(out_if.tuser);
    if (!log_inside && (hdr.rtype == REC_DATA || hdr.rtype == REC_GAP)) begin
      logged_t r;
      r.rtype = hdr.rtype;
      r.offset = hdr.offset;
      r.len = hdr.len;
      logged[$sformatf("%08h.%0d", hdr.flow_id, hdr.dir)].push_back(r);
    end
    log_inside = !out_if.tlast;
  end
end

// Writes on the segment port, matched with their addresses. A line written with a flow's ID and
// ports where a reassembly record keeps them names that flow's record block. Writes to a watched
// block are counted until their responses come.
longint unsigned seg_aw_lines[$];
int seg_aw_beats[$];
logic [511:0] seg_w_data[$];
longint unsigned seg_b_lines[int][$];
longint unsigned rrec_block_of[int unsigned];
bit rrec_watch_on = 1'b0;
longint unsigned watched_block = 0;
int watched_open = 0;

function automatic void seg_line_written(longint unsigned line, logic [511:0] data);
  int unsigned id = data[287:256];
  if (!rrec_watch_on || line % 4 != 2 || id == 0) return;
  foreach (conns[c]) begin
    bit [15:0] low = conns[c].port[0] < conns[c].port[1] ? conns[c].port[0] : conns[c].port[1];
    bit [15:0] high = conns[c].port[0] < conns[c].port[1] ? conns[c].port[1] : conns[c].port[0];
    if (conns[c].addr[0] != conns[c].addr[1]) begin
      low  = conns[c].addr[0] < conns[c].addr[1] ? conns[c].port[0] : conns[c].port[1];
      high = conns[c].addr[0] < conns[c].addr[1] ? conns[c].port[1] : conns[c].port[0];
    end
    if (data[339:324] == low && data[323:308] == high) begin
      rrec_block_of[id] = line / 4;
      return;
    end
  end
endfunction

always @(posedge clk) begin
  if (!rst_n) begin
    seg_aw_lines.delete();
    seg_aw_beats.delete();
    seg_w_data.delete();
    seg_b_lines.delete();
    watched_open = 0;
  end else begin
    if (seg_if.awvalid && seg_if.awready) begin
      seg_aw_lines.push_back(64'(seg_if.awaddr) / 64);
      seg_aw_beats.push_back(int'(seg_if.awlen) + 1);
      seg_b_lines[int'(seg_if.awid)].push_back(64'(seg_if.awaddr) / 64);
      if (watched_block != 0 && 64'(seg_if.awaddr) / 64'(BLOCK_BYTES) == watched_block) watched_open++;
    end
    if (seg_if.wvalid && seg_if.wready) seg_w_data.push_back(seg_if.wdata);
    while (seg_aw_lines.size() > 0 && seg_w_data.size() >= seg_aw_beats[0]) begin
      for (int i = 0; i < seg_aw_beats[0]; i++)
        seg_line_written(seg_aw_lines[0] + longint'(i), seg_w_data.pop_front());
      void'(seg_aw_lines.pop_front());
      void'(seg_aw_beats.pop_front());
    end
    if (seg_if.bvalid && seg_if.bready && seg_b_lines.exists(int'(seg_if.bid)) &&
        seg_b_lines[int'(seg_if.bid)].size() > 0) begin
      longint unsigned line;
      line = seg_b_lines[int'(seg_if.bid)].pop_front();
      if (watched_block != 0 && line / 4 == watched_block && watched_open > 0) watched_open--;
    end
  end
end

// A frame of the connection's client in frame_buf, for the model's look-ups by key
function automatic int conn_probe(int c);
  byte unsigned frame[$];
  byte unsigned none[$];
  build_frame(frame, conns[c].udp, conns[c].addr[0], conns[c].addr[1], conns[c].port[0],
              conns[c].port[1], conns[c].isn[0], 0, 8'h10, 0, none);
  foreach (frame[i]) frame_buf[i] = frame[i];
  return frame.size();
endfunction

// Flow ID the model gave a connection, 0 when it has none
function automatic int unsigned conn_flow_id(int c);
  int len = conn_probe(c);
  return mly_dpi_flow_of(frame_buf, len);
endfunction

function automatic bit [KEY_W-1:0] conn_key(int c);
  bit [KEY_W-1:0] key;
  int unsigned h1;
  int unsigned h2;
  int len = conn_probe(c);
  void'(mly_dpi_frame_key(frame_buf, len, key, h1, h2));
  return key;
endfunction

function automatic string conn_stream(int c, int side);
  return $sformatf("%08h.%0d", conn_flow_id(c), side);
endfunction

// Input hold-off since the last clear_stats
function automatic int input_hold();
  return mac[0].longest_hold > mac[1].longest_hold ? mac[0].longest_hold : mac[1].longest_hold;
endfunction

function automatic void check_hold(string when);
  int held = input_hold();
  $display("%s: input held off %0d beats at most %s", test_name, held, when);
  if (held > int'(HOLD_LIMIT)) fail($sformatf("input held off %0d beats %s", held, when));
endfunction

task automatic push_status(int port, ref byte unsigned bytes[$], input bit [1:0] status);
  mly_frame frame = new();
  frame.bytes  = bytes;
  frame.status = status;
  wait_inputs_idle();
  repeat (FRAME_SPACING) @(negedge clk);
  mac[port].push(frame);
  while (frame.last_cycle == 0) @(negedge clk);
endtask

// Frames of several connections at line rate on both inputs, each input in its own order
mly_frame line_frames[2][$];
bit credit_running = 1'b0;
bit held_sampling = 1'b0;

task automatic push_line_rate();
  real due[2];
  bit serial = serial_ports;
  serial_ports = 1'b0;
  foreach (due[p]) due[p] = real'(cycle);
  while (line_frames[0].size() > 0 || line_frames[1].size() > 0) begin
    @(negedge clk);
    for (int p = 0; p < 2; p++)
    if (line_frames[p].size() > 0 && real'(cycle) >= due[p] && mac[p].pending.size() < 2) begin
      mly_frame frame = line_frames[p].pop_front();
      due[p] += real'(frame.bytes.size() + WIRE_OVERHEAD) / WIRE_BYTES_PER_CYCLE;
      mac[p].push(frame);
    end
  end
  wait_inputs_idle();
  serial_ports = serial;
endtask

function automatic void line_frame(int c, int side, int offset, int len);
  byte unsigned bytes[$];
  mly_frame frame = new();
  int port = conn_at(c, side, offset, len, 8'h18, 8'h00, bytes);
  frame.bytes = bytes;
  line_frames[port].push_back(frame);
endfunction

// Records of the model by stream, for runs without the scoreboard
function automatic void take_model_records();
  int queue_index;
  bit [OUT_USER_W-1:0] hdr_bits;
  while (mly_dpi_any_waiting() != 0) begin
    out_hdr_t hdr;
    logged_t r;
    void'(mly_dpi_next_any(queue_index, hdr_bits, payload_buf));
    hdr = out_hdr_t'(hdr_bits);
    if (hdr.rtype != REC_DATA && hdr.rtype != REC_GAP) continue;
    r.rtype = hdr.rtype;
    r.offset = hdr.offset;
    r.len = hdr.len;
    model_logged[$sformatf("%08h.%0d", hdr.flow_id, hdr.dir)].push_back(r);
  end
endfunction

// The records of a stream are the model's, one for one
function automatic string same_as_model(string key);
  int seen = logged.exists(key) ? logged[key].size() : 0;
  int want = model_logged.exists(key) ? model_logged[key].size() : 0;
  for (int i = 0; i < seen && i < want; i++)
    if (logged[key][i] != model_logged[key][i])
      return $sformatf(
          "record %0d is type %0d at %0d, %0d bytes, the model's type %0d at %0d, %0d bytes", i,
          logged[key][i].rtype, logged[key][i].offset, logged[key][i].len,
          model_logged[key][i].rtype, model_logged[key][i].offset, model_logged[key][i].len);
  if (seen != want) return $sformatf("%0d records, the model has %0d", seen, want);
  return "";
endfunction

// Gap records of a stream that the model does not have cover whole releases: none starts or ends
// inside the records that one segment or command released
function automatic int skip_gaps_checked(string key);
  int unsigned id;
  int dir;
  int count = 0;
  void'($sscanf(key, "%h.%d", id, dir));
  if (!logged.exists(key)) return 0;
  foreach (logged[key][i]) begin
    logged_t r = logged[key][i];
    if (r.rtype != REC_GAP) continue;
    count++;
    if (mly_dpi_release_inside(id, dir, r.offset) != 0 ||
        mly_dpi_release_inside(id, dir, r.offset + 64'(r.len)) != 0)
      fail($sformatf("stream %s: gap [%0d, %0d) cuts through a release", key, r.offset,
                     r.offset + 64'(r.len)));
  end
  return count;
endfunction

task automatic ooo2_done();
  while (host.events.size() > 0) void'(host.events.pop_front());
  if (host.protocol_errors != 0) fail($sformatf("%0d output protocol errors", host.protocol_errors));
  if (errors != 0) $fatal(1, "%s: %0d errors", test_name, errors);
  $display("TEST PASSED");
  $finish;
endtask

task automatic ooo_held(output int unsigned entries, output int unsigned cells);
  bit [31:0] value;
  apb.read(mly_dpi_reg("OOO_HELD"), value);
  entries = 32'(value[8:0]);
  cells   = 32'(value[26:16]);
endtask

// An acknowledgment inside the lowest hole gives up only the bytes below it. The tap loses
// [1,000, 2,460) to an FCS error, [3,920, 6,840) overtakes [2,460, 3,920), and the receiver
// acknowledges 2,460. A second connection gets an acknowledgment that passes one hole and stops
// inside the next.
task automatic test_ack_in_hole();
  byte unsigned bytes[$];
  int port;
  configure();
  grant_credits(4096);
  ooo_setup();
  mac[0].clear_stats();
  mac[1].clear_stats();
  conn_new(1, 1'b0, 0, 32'h0a71_0001, 16'd61001, OOO_SERVER, 16'd80);
  conn_open(1);
  seg_send(1, 0, 0, 1000);
  seg_acked(1, 0, 1000);
  port = conn_at(1, 0, 1000, 1460, 8'h18, 8'h00, bytes);
  push_status(port, bytes, 2'b01);
  seg_send(1, 0, 3920, 1460);
  seg_send(1, 0, 5380, 1460);
  seg_acked(1, 0, 2460);
  conn_send(1, STEP_ACK, 1);
  expect_model_count("GAP_RECORDS", 1);
  expect_model_count("RX_FCS", 1);
  seg_send(1, 0, 2460, 1460);
  seg_acked(1, 0, 6840);
  expect_model_count("GAP_RECORDS", 1);

  conn_new(2, 1'b0, 1, 32'h0a71_0002, 16'd61002, OOO_SERVER, 16'd80);
  conn_open(2);
  seg_send(2, 0, 1000, 500);
  seg_send(2, 0, 3000, 500);
  seg_acked(2, 0, 2000);
  conn_send(2, STEP_ACK, 1);
  expect_model_count("GAP_RECORDS", 3);
  seg_send(2, 0, 2000, 1000);
  seg_acked(2, 0, 3500);
  expect_model_count("GAP_RECORDS", 3);
  conn_close(1);
  conn_close(2);
  drain();
  check_hold("over the run");
endtask

// One flow at line rate into a queue whose host grants credits at a tenth of the flow's rate, with
// a hole closed after eight segments every ten segments, beside line-rate flows on other queues.
// Released records never wait for credits, so the input must not be held off. The slow flow's
// records that find its queue over the mark become gaps, a release only whole.
task automatic test_slow_queue();
  int size = 1400;
  int segments = 60;
  int others = 8;
  int slow = 1;
  int slow_queue;
  int gaps;
  int unsigned h1;
  int unsigned h2;
  void'($value$plusargs("segments=%d", segments));
  segments -= segments % 10;
  pace_limit = 0;
  configure();
  config_write("QUEUE_MARK", 16);
  config_write("QUEUE_CELL_LIMIT", 128);
  config_write("TOTAL_CELL_LIMIT", 512);
  grant_credits(4096);
  log_on = 1'b1;
  seen_on = 1'b1;

  // The slow flow arrives on rx0 and the others on rx1, none of them on its queue
  conn_new(slow, 1'b0, 0, 32'h0a72_0001, 16'd62001, OOO_SERVER, 16'd80);
  conn_hash(slow, h1, h2);
  slow_queue = queue_of(h2);
  for (int c = 2; c < 2 + others; c++)
    do begin
      conn_new(c, 1'b0, 1, 32'h0a72_0000 | 32'($urandom_range(2, 65000)), 16'($urandom_range(
               1024, 65535)), OOO_SERVER, 16'd80);
      conn_hash(c, h1, h2);
    end while (queue_of(
        h2
    ) == slow_queue);
  for (int c = 1; c < 2 + others; c++) conn_open(c);

  // In every ten segments of the slow flow the second comes last, so the eight behind it are
  // released at once. The other flows take turns on the other input.
  for (int step = 0; step < segments; step++) begin
    int k = step;
    int c = 2 + step % others;
    if (step % 10 >= 1 && step % 10 <= 8) k = step + 1;
    else if (step % 10 == 9) k = step - 8;
    line_frame(slow, 0, k * size, size);
    line_frame(c, 0, conns[c].sent[0], size);
    conns[c].sent[0] += size;
  end

  // A tenth of the flow's rate: one segment's beats in the time of ten of its frames
  host.credit_auto[slow_queue] = 1'b0;
  credit_running = 1'b1;
  fork
    while (credit_running) begin
      host.give_credit(slow_queue, (size + 63) / 64, 0);
      repeat (int'(10.0 * real'(size + 54 + WIRE_OVERHEAD) / WIRE_BYTES_PER_CYCLE)) @(negedge clk);
    end
  join_none
  mac[0].clear_stats();
  mac[1].clear_stats();
  push_line_rate();
  check_hold("at line rate");
  repeat (20000) @(negedge clk);
  credit_running = 1'b0;
  host.credit_auto[slow_queue] = 1'b1;
  host.give_credit(slow_queue, 8192, 0);
  repeat (2000) @(negedge clk);

  // The pending gap leaves ahead of one more in-order segment
  seg_send(slow, 0, segments * size, 100);
  seg_acked(slow, 0, segments * size + 100);
  drain();
  seen_index();
  for (int c = 2; c < 2 + others; c++) begin
    string verdict = side_verdict(c, 0, 0);
    if (verdict != "")
      fail($sformatf("connection %0d (%s) on another queue: %s", c, conn_name(c), verdict));
  end
  gaps = skip_gaps_checked(conn_stream(slow, 0));
  $display("slow_queue: queue %0d, %0d gap records on the slow stream, %0d releases, %0d records skipped",
           slow_queue, gaps, mly_dpi_release_groups(), overflow_skips);
  if (gaps == 0) fail("stimulus: the slow queue never passed its mark");
endtask

// Small segments into the holes of flows that are not live, beside legitimate flows reordered
// eight deep at line rate. Each hole segment needs the flow's record loaded, and every attacker
// gets at least one while there are fewer attackers than small segments. Every legitimate flow
// must come out byte-exact and as the model has it, and the attackers' streams whole once their
// holes are filled.
task automatic test_hole_crowd();
  int attackers = 2000;
  int legit = 40;
  int depth = 8;
  int segments = 16;
  int size = 900;
  int copies = 4;
  int missed = 0;
  int hits = 0;
  int order[int][$];
  int targets[$];
  longint unsigned drops;
  longint unsigned ranges_dropped;
  longint unsigned setup_start;
  longint unsigned setup_end;
  void'($value$plusargs("attackers=%d", attackers));
  void'($value$plusargs("copies=%d", copies));
  mode_pickup = 1;
  table_log2 = 14;
  pace_limit = 0;
  configure();
  config_write("WALK_INTERVAL", 0);
  grant_credits(65535);
  scoreboard_on = 1'b0;
  model_fed = 1'b1;
  seen_on = 1'b1;
  log_on = 1'b1;

  for (int c = 1; c <= legit; c++) begin
    conn_new(c, 1'b0, c % 2, 32'h0a73_0000 | 32'(c), 16'(21000 + c), OOO_SERVER, 16'd80);
    conn_open(c);
  end

  // Attackers picked up with 100 bytes, then a range above a hole of 1,200 bytes
  setup_start = cycle;
  for (int a = 0; a < attackers; a++) begin
    int c = ATTACKER_BASE + a;
    conn_new(c, 1'b0, a % 2, attacker_client(a), attacker_port(a), OOO_SERVER, 16'd80);
    conn_keyed(c, 0, 0, 100);
    conn_keyed(c, 0, 1300, 100);
  end
  wait_inputs_idle();
  setup_end = cycle;
  while (cycle < setup_end + 400000) begin
    int unsigned used;
    ift_used(used);
    if (used == 0) break;
    repeat (256) @(negedge clk);
  end
  $display("hole_crowd: the attackers' setup took %0d cycles, and their flows drained %0d cycles later",
           setup_end - setup_start, cycle - setup_end);
  ift_settle("after the attackers' setup");

  // Legitimate segments shuffled in blocks of depth + 1, each followed by small segments into the
  // holes of attackers
  for (int c = 1; c <= legit; c++)
    for (int b = 0; b < segments; b += depth + 1) begin
      int block[$];
      for (int i = b; i < b + depth + 1 && i < segments; i++) block.push_back(i);
      block.shuffle();
      foreach (block[i]) order[c].push_back(block[i]);
    end
  for (int a = 0; a < attackers; a++) targets.push_back(ATTACKER_BASE + a);
  targets.shuffle();
  for (int step = 0; step < segments; step++)
    for (int c = 1; c <= legit; c++) begin
      line_frame(c, 0, order[c][step] * size, size);
      for (int k = 0; k < copies; k++) begin
        line_frame(targets[hits % attackers], 0, 100 + 64 * $urandom_range(1, 17), 48);
        hits++;
      end
    end
  mac[0].clear_stats();
  mac[1].clear_stats();
  push_line_rate();
  check_hold("at line rate");

  // Ends of the legitimate streams, then every hole filled
  for (int c = 1; c <= legit; c++) begin
    seg_acked(c, 0, segments * size);
    conn_close(c);
  end
  for (int a = 0; a < attackers; a++) begin
    conn_keyed(ATTACKER_BASE + a, 0, 100, 1200);
    seg_acked(ATTACKER_BASE + a, 0, 1400);
  end
  seg_finish(0, 0);
  take_model_records();
  for (int c = 1; c <= legit; c++) begin
    string verdict = conn_verdict(c, 0);
    if (verdict == "") verdict = same_as_model(conn_stream(c, 0));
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
  seg_counter("OOO_SHARE_DROP", drops);
  seg_counter("RANGE_DROP", ranges_dropped);
  ooo2_done();
endtask

// Cache hits of direction 1 while direction 0's reassembly record is written back. Each round adds
// to direction 0's range above its hole, so the flow loads and drains its record again, and sends
// direction 1's next segment a little later than the round before.
task automatic test_writeback_hit();
  int size = 100;
  int rounds = 48;
  int step = 24;
  int unsigned worst = 0;
  int unsigned worst_during = 0;
  int during = 0;
  int unsigned id;
  void'($value$plusargs("rounds=%d", rounds));
  configure();
  grant_credits(4096);
  ooo_setup();
  rrec_watch_on = 1'b1;
  conn_new(1, 1'b0, 0, 32'h0a74_0001, 16'd63001, OOO_SERVER, 16'd80);
  conn_open(1);
  seg_send(1, 0, 0, 200);
  seg_acked(1, 0, 200);
  seg_send(1, 0, 400, 200);
  seg_send(1, 1, 0, size);
  seg_acked(1, 1, size);
  repeat (3000) @(negedge clk);
  id = conn_flow_id(1);
  if (!rrec_block_of.exists(id)) begin
    fail("stimulus: no reassembly record of the flow was written");
    return;
  end
  watched_block = rrec_block_of[id];
  mac[0].clear_stats();
  mac[1].clear_stats();

  for (int r = 0; r < rounds; r++) begin
    byte unsigned bytes[$];
    longint unsigned ts;
    longint unsigned sent_cycle;
    int port;
    bit hit = 1'b0;
    seg_send(1, 0, 600 + r * size, size);
    repeat (r * step) @(negedge clk);
    port = conn_at(1, 1, (r + 1) * size, size, 8'h18, 8'h00, bytes);
    begin
      mly_frame frame = new();
      frame.bytes = bytes;
      mac[port].push(frame);
      while (frame.last_cycle == 0) begin
        @(negedge clk);
        if (watched_open > 0) hit = 1'b1;
      end
      ts = frame.ts;
    end
    seg_acked(1, 1, (r + 2) * size);
    sent_cycle = cycle;
    while (!latency_of.exists(ts) && cycle < sent_cycle + 2000) begin
      @(negedge clk);
      if (watched_open > 0) hit = 1'b1;
    end
    if (!latency_of.exists(ts)) fail($sformatf("round %0d: no record of direction 1", r));
    else begin
      if (latency_of[ts] > longint'(worst)) worst = int'(latency_of[ts]);
      if (hit) begin
        during++;
        if (latency_of[ts] > longint'(worst_during)) worst_during = int'(latency_of[ts]);
      end
      if (verbose || latency_of[ts] > longint'(HIT_LIMIT))
        $display("writeback_hit: round %0d, %0d cycles after direction 0's segment, took %0d cycles%s",
                 r, r * step, latency_of[ts], hit ? " during a write-back of the record" : "");
    end
    repeat (1500) @(negedge clk);
  end
  $display("TARGET2 hit_during_writeback=%0d in %0d of %0d rounds, %0d in any round", worst_during,
           during, rounds, worst);
  if (during == 0) fail("stimulus: no segment met a write-back of the reassembly record");
  if (worst > HIT_LIMIT) fail($sformatf("a cache hit took %0d cycles, limit %0d", worst, HIT_LIMIT));
  check_hold("over the run");
  seg_send(1, 0, 200, 200);
  seg_acked(1, 0, 600 + rounds * size);
  conn_close(1);
  drain();
endtask

// A flow at its quota of six blocks (record, index and four data blocks) drops what comes beyond
// its lowest hole, but takes the delayed segment at rcv_nxt, which delivers the ranges behind it
task automatic test_quota_filler();
  bit [31:0] total;
  bit [31:0] free_blocks;
  configure();
  config_write("QUOTA_FLOW", 6);
  grant_credits(4096);
  ooo_setup();
  reg_read("FREE_BLOCKS", total);
  mac[0].clear_stats();
  mac[1].clear_stats();
  conn_new(1, 1'b0, 0, 32'h0a75_0001, 16'd64001, OOO_SERVER, 16'd80);
  conn_open(1);
  seg_send(1, 0, 0, 100);
  seg_acked(1, 0, 100);
  for (int slice = 2; slice < 6; slice++) seg_send(1, 0, slice * BLOCK_BYTES, BLOCK_BYTES);
  expect_model_count("QUOTA_DROP", 0);
  seg_send(1, 0, 6 * BLOCK_BYTES, 100);
  seg_send(1, 0, 200, 50);
  expect_model_count("QUOTA_DROP", 2);
  expect_model_count("SEG_FLOW_QUOTA", 1);

  // The filler comes after the flow has drained
  repeat (3000) @(negedge clk);
  seg_send(1, 0, 100, 2 * BLOCK_BYTES - 100);
  seg_acked(1, 0, 6 * BLOCK_BYTES);
  seg_send(1, 0, 6 * BLOCK_BYTES, 100);
  seg_acked(1, 0, 6 * BLOCK_BYTES + 100);
  expect_model_count("QUOTA_DROP", 2);
  conn_close(1);
  drain();
  check_hold("over the run");
  reg_read("FREE_BLOCKS", free_blocks);
  if (free_blocks != total) fail($sformatf("%0d of %0d blocks free at the end", free_blocks, total));
endtask

// A small share and a slow segment memory: overlapping copies wait for their compares, the
// segments behind them wait too, and the engines drop what would go to the out-of-order path once
// the share is used up. OOO_HELD must stay within OOO_SHARE and reach it, and every stream must
// still be covered once, its lost bytes as gaps.
task automatic test_ooo_share();
  int flows = 32;
  int entries = 4;
  int cells = 32;
  bit [31:0] value;
  bit [31:0] total;
  bit [31:0] free_blocks;
  int unsigned held_entries;
  int unsigned held_cells;
  int unsigned most_entries = 0;
  int unsigned most_cells = 0;
  longint unsigned drops;
  void'($value$plusargs("flows=%d", flows));
  configure();
  reg_read("OOO_SHARE", value);
  if (value != 32'h0100_0040) fail($sformatf("OOO_SHARE reads %h after reset", value));
  config_write("OOO_SHARE", 32'(cells) << 16 | 32'(entries));
  reg_read("OOO_SHARE", value);
  if (value != (32'(cells) << 16 | 32'(entries))) fail($sformatf("OOO_SHARE reads %h", value));
  grant_credits(8192);
  scoreboard_on = 1'b0;
  model_fed = 1'b1;
  seen_on = 1'b1;
  seen_by_offset = 1'b1;
  log_on = 1'b1;
  reg_read("FREE_BLOCKS", total);
  for (int c = 1; c <= flows; c++) begin
    conn_new(c, 1'b0, c % 2, 32'h0a76_0000 | 32'(c), 16'(65000 - c), OOO_SERVER, 16'd80);
    conn_open(c);
    seg_send(c, 0, 0, 100);
    seg_acked(c, 0, 100);
    seg_send(c, 0, 400, 400);
  end
  repeat (3000) @(negedge clk);

  // Equal copies over the ranges and new bytes above them, all at line rate, with a slow memory
  u_seg_mem.set_latency(3000, 3000);
  for (int c = 1; c <= flows; c++) begin
    line_frame(c, 0, 500, 200);
    line_frame(c, 0, 800, 100);
    line_frame(c, 0, 900, 100);
  end
  mac[0].clear_stats();
  mac[1].clear_stats();
  held_sampling = 1'b1;
  fork
    while (held_sampling) begin
      ooo_held(held_entries, held_cells);
      if (held_entries > most_entries) most_entries = held_entries;
      if (held_cells > most_cells) most_cells = held_cells;
      if (held_entries > entries || held_cells > cells)
        fail($sformatf("OOO_HELD reads %0d entries and %0d cells, the share is %0d and %0d",
                       held_entries, held_cells, entries, cells));
      repeat (8) @(negedge clk);
    end
  join_none
  push_line_rate();
  check_hold("at line rate");
  while (!u_seg_mem.idle()) @(negedge clk);
  repeat (2000) @(negedge clk);
  held_sampling = 1'b0;
  repeat (20) @(negedge clk);
  u_seg_mem.set_latency(MEM_LATENCY, MEM_LATENCY);
  ooo_held(held_entries, held_cells);
  $display("ooo_share: OOO_HELD reached %0d entries and %0d cells of %0d and %0d, %0d at the end",
           most_entries, most_cells, entries, cells, held_entries + held_cells);
  if (held_entries != 0 || held_cells != 0)
    fail($sformatf("OOO_HELD reads %0d entries and %0d cells with nothing waiting", held_entries,
                   held_cells));
  if (most_entries < entries && most_cells < cells) fail("OOO_HELD never reached OOO_SHARE");
  seg_counter("OOO_SHARE_DROP", drops);
  if (drops == 0) fail("no segment was dropped for the share");

  // Holes filled, the rest in order, then an acknowledgment past everything
  for (int c = 1; c <= flows; c++) begin
    seg_send(c, 0, 100, 300);
    seg_send(c, 0, 1000, 100);
    seg_acked(c, 0, 1100);
    conn_send(c, STEP_ACK, 1);
    conn_close(c);
  end
  seg_finish(1, flows);
  take_model_records();
  for (int c = 1; c <= flows; c++) begin
    string key = conn_stream(c, 0);
    foreach (logged[key][i])
      if (logged[key][i].rtype == REC_GAP &&
          (logged[key][i].offset < 800 || logged[key][i].offset + 64'(logged[key][i].len) > 1000))
        fail($sformatf("connection %0d: gap [%0d, %0d) outside the bytes sent during the drops", c,
                       logged[key][i].offset, logged[key][i].offset + 64'(logged[key][i].len)));
    if (model_logged[key].size() == 0 ||
        model_logged[key][$].offset + 64'(model_logged[key][$].len) != seen_next[key])
      fail($sformatf("connection %0d: stream covered to %0d, the model's to another offset", c,
                     seen_next[key]));
  end
  repeat (2000) @(negedge clk);
  reg_read("FREE_BLOCKS", free_blocks);
  if (free_blocks != total) fail($sformatf("%0d of %0d blocks free at the end", free_blocks, total));
  ooo2_done();
endtask

// Blocks that a reassembly record or an index block names, as the segment memory holds them
function automatic int data_blocks_of(longint unsigned index_block);
  int count = 0;
  for (int line = 0; line < 4; line++) begin
    logic [511:0] data = u_seg_mem.peek_beat(index_block * BLOCK_BYTES + longint'(64 * line));
    for (int e = 0; e < 16; e++) if (data[32*e+31]) count++;
  end
  return count;
endfunction

function automatic longint unsigned index_block_of(longint unsigned rrec, int dir);
  logic [511:0] data = u_seg_mem.peek_beat(rrec * BLOCK_BYTES + longint'(64 * dir));
  if (dir == 0) return data[85] ? longint'(data[84:65]) : 0;
  return data[213] ? longint'(data[212:193]) : 0;
endfunction

task automatic inject_block(longint unsigned block);
  for (int line = 0; line < 4; line++)
    u_seg_mem.inject_rd_err(block * BLOCK_BYTES + longint'(64 * line));
endtask

// A failed read on the next load of a drained flow: the model drops the buffered bytes of the
// directions the unreadable block covers, and the flow's next segment and those behind it follow
task automatic load_fails(int c, longint unsigned block, int dirs, int trigger_offset);
  byte unsigned bytes[$];
  longint unsigned failed_before = u_seg_mem.rd_err_count;
  int port = conn_at(c, 0, trigger_offset, 100, 8'h18, 8'h00, bytes);
  inject_block(block);
  foreach (bytes[i]) frame_buf[i] = bytes[i];
  if (mly_dpi_buffer_lost(frame_buf, bytes.size(), dirs) == 0) fail("stimulus: the model has no such flow");
  push_burst(port, bytes);
  seg_burst(c, 0, trigger_offset + 100, 100);
  seg_burst(c, 1, 100, 100);
  seg_burst(c, 0, 100, 100);
  for (int waited = 0; waited < 5000 && u_seg_mem.rd_err_count == failed_before; waited++) @(negedge clk);
  u_seg_mem.clear_errors();
  if (u_seg_mem.rd_err_count == failed_before) fail("stimulus: the load never read the failing block");
endtask

// Both directions of a flow buffer, the flow drains, and its next load fails: on the record for the
// first connection, on direction 0's index block for the second. Holes are then abandoned as gaps by
// the next acknowledgment, no byte comes twice, and only the blocks that the unreadable block alone
// named stay allocated.
task automatic test_load_errors();
  bit [31:0] total;
  bit [31:0] free_blocks;
  int leaked = 0;
  longint unsigned failed;
  configure();
  grant_credits(4096);
  ooo_setup();
  rrec_watch_on = 1'b1;
  counters_ignored.push_back("SEG_RD_ERR");
  reg_read("FREE_BLOCKS", total);
  mac[0].clear_stats();
  mac[1].clear_stats();
  for (int c = 1; c <= 2; c++) begin
    conn_new(c, 1'b0, c - 1, 32'h0a77_0000 | 32'(c), 16'(63500 + c), OOO_SERVER, 16'd80);
    conn_open(c);
    for (int side = 0; side < 2; side++) begin
      seg_send(c, side, 0, 100);
      seg_acked(c, side, 100);
      seg_send(c, side, 300, 100);
      seg_send(c, side, 500, 100);
    end
  end
  repeat (2000) @(negedge clk);
  ift_settle("after the ranges were buffered");
  while (!u_seg_mem.idle()) @(negedge clk);

  for (int c = 1; c <= 2; c++) begin
    int unsigned id = conn_flow_id(c);
    longint unsigned rrec;
    longint unsigned index[2];
    if (!rrec_block_of.exists(id)) begin
      fail($sformatf("stimulus: no reassembly record of connection %0d was written", c));
      continue;
    end
    rrec = rrec_block_of[id];
    foreach (index[d]) index[d] = index_block_of(rrec, d);
    if (index[0] == 0 || index[1] == 0) begin
      fail($sformatf("stimulus: connection %0d's record names index blocks %0d and %0d", c,
                     index[0], index[1]));
      continue;
    end
    if (c == 1) begin
      leaked += 2 + data_blocks_of(index[0]) + data_blocks_of(index[1]);
      load_fails(c, rrec, 3, 700);
    end else begin
      leaked += data_blocks_of(index[0]);
      load_fails(c, index[0], 1, 700);
    end
    $display("load_errors: connection %0d record %0d index blocks %0d and %0d, %0d blocks kept", c,
             rrec, index[0], index[1], leaked);
  end

  // Acknowledgments past every hole, the rest of direction 1, then the flows are deleted
  for (int c = 1; c <= 2; c++) begin
    seg_acked(c, 0, 900);
    conn_send(c, STEP_ACK, 1);
    seg_send(c, 1, 200, 100);
    seg_acked(c, 1, 600);
    conn_send(c, STEP_ACK, 0);
  end
  expect_model_count("GAP_RECORDS", 3);
  for (int c = 1; c <= 2; c++) host.push_command(make_command(2, c, 0, 0, conn_key(c)));
  drain();
  check_hold("over the run");
  seg_counter("SEG_RD_ERR", failed);
  if (failed != u_seg_mem.rd_err_count)
    fail($sformatf("SEG_RD_ERR = %0d, the memory failed %0d read bursts", failed,
                   u_seg_mem.rd_err_count));
  repeat (2000) @(negedge clk);
  reg_read("FREE_BLOCKS", free_blocks);
  $display("load_errors: %0d of %0d blocks free at the end, %0d kept by the failed loads",
           free_blocks, total, leaked);
  if (free_blocks != total - leaked)
    fail($sformatf("%0d of %0d blocks free at the end, %0d are named only by the unreadable blocks",
                   free_blocks, total, leaked));
endtask
