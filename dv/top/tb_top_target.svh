// Targets 1 and 4 at the top level

import "DPI-C" function int mly_t1_setup(
  input int flows,
  input int seed,
  input int packets,
  input int displace_pct
);
import "DPI-C" function int mly_t1_touched(input int flow);
import "DPI-C" function int mly_t1_handshake(
  input int flow,
  input int step,
  output byte unsigned bytes[],
  output int port
);
import "DPI-C" function int mly_t1_frame(
  input int n,
  output byte unsigned bytes[],
  output int port,
  output int flow
);

localparam int unsigned HANDSHAKE_BATCH = 4096;

// The frames of mly_t1_frame at line rate over both inputs. With check_rate the inputs must take
// them on time and never hold a beat off longer than HOLD_LIMIT.
task automatic offer_line_rate(string label, int packets, int flows, bit check_rate);
  int sent = 0;
  longint unsigned start;
  longint unsigned stop;
  longint unsigned offered_end;
  real rate;
  real offered;
  int held;
  serial_ports = 1'b0;
  mac[0].clear_stats();
  mac[1].clear_stats();
  start = cycle;
  reads_sampling = 1'b1;
  for (int n = 0; n < packets; n++) begin
    int port;
    int flow;
    int len;
    while (real'(cycle - start) < real'(n) / LINE_RATE) @(negedge clk);
    len = mly_t1_frame(n, frame_buf, port, flow);
    if (len == 0) break;
    send_frame(port, -1, len, 0);
    sent++;
  end
  offered_end = cycle;
  wait_inputs_idle();
  stop = cycle;
  reads_sampling = 1'b0;
  held = mac[0].longest_hold > mac[1].longest_hold ? mac[0].longest_hold : mac[1].longest_hold;
  rate = real'(mac[0].frames_sent + mac[1].frames_sent) / real'(stop - start);
  offered = real'(sent) / (real'(sent) / LINE_RATE);
  $display(
      "%s packets_per_cycle=%.4f offered=%.4f longest_hold=%0d beats frames=%0d flows=%0d lookups_in_flight avg=%.1f max=%0d",
      label, rate, offered, held, sent, flows, real'(reads_sum) / real'(reads_samples), reads_max);
  if (!check_rate) return;
  if (offered_end - start > longint'(real'(sent) / LINE_RATE) + HOLD_LIMIT)
    fail($sformatf("the offered frames took %0d cycles, %0d at line rate", offered_end - start,
                   longint'(real'(sent) / LINE_RATE)));
  if (stop - offered_end > 2 * HOLD_LIMIT)
    fail($sformatf("the inputs took the last frames %0d cycles after they were offered",
                   stop - offered_end));
  if (held > int'(HOLD_LIMIT)) fail($sformatf("input held off %0d beats", held));
endtask

// Target 1: established flows drawn uniformly, both directions at 64-byte frames, 400 ns memory.
// Only the flows that get packets are set up, by handshakes in batches that the half-open table
// holds, and the block places them in the table itself.
task automatic test_target1(int seed);
  int flows = 16384;
  int packets = 20000;
  int displace = 2;
  int walk = 0;
  int touched;
  void'($value$plusargs("flows=%d", flows));
  void'($value$plusargs("packets=%d", packets));
  void'($value$plusargs("displace=%d", displace));
  void'($value$plusargs("walk=%d", walk));
  // The scaled run initializes its whole table. +grow=N initializes 16 buckets and then grows the
  // table to 2**N buckets, for sizes whose initialization takes too long to simulate.
  table_log2 = 14;
  if ($value$plusargs("grow=%d", table_log2_run)) table_log2 = 4;
  pace_limit = 0;
  u_tab0_mem.set_latency(MEM_LATENCY, MEM_LATENCY);
  u_tab1_mem.set_latency(MEM_LATENCY, MEM_LATENCY);
  u_seg_mem.set_latency(MEM_LATENCY, MEM_LATENCY);
  configure();
  config_write("WALK_INTERVAL", walk);
  grant_credits(65535);
  touched = mly_t1_setup(flows, seed, packets, displace);
  begin
    int batch[$];
    for (int f = 0; f < flows; f++) begin
      if (mly_t1_touched(f) != 0) batch.push_back(f);
      if (batch.size() == HANDSHAKE_BATCH || (f == flows - 1 && batch.size() > 0)) begin
        for (int step = 0; step < 3; step++)
          foreach (batch[i]) begin
            int port;
            int len = mly_t1_handshake(batch[i], step, frame_buf, port);
            send_frame(port, batch[i], len, 0);
          end
        batch.delete();
      end
    end
  end
  drain();
  $display("target1: %0d flows drawn in %0d buckets, %0d of them get packets, walk interval %0d",
           flows, 1 << table_log2, touched, walk);

  offer_line_rate("TARGET1", packets, flows, 1'b1);
endtask

function automatic bit [31:0] attacker_client(int a);
  return 32'hac10_0000 + 32'(a) * 32'd257;
endfunction

function automatic bit [15:0] attacker_port(int a);
  return 16'(1024 + a % 60000);
endfunction

// Flows of the most crowded table bucket, with the attackers as test_target4 makes them. A fifth
// flow in a bucket ends the oldest of the others, which the run must not count against the block.
function automatic int target4_crowding(int legit, int attackers);
  int flows_in[longint unsigned];
  int most = 0;
  for (int n = 0; n < legit + attackers; n++) begin
    int unsigned h1;
    int unsigned h2;
    longint unsigned bucket;
    conn_t probe;
    if (n < legit) probe = conns[n];
    else begin
      probe.udp = 1'b0;
      probe.addr[0] = attacker_client(n - legit);
      probe.addr[1] = OOO_SERVER;
      probe.port[0] = attacker_port(n - legit);
      probe.port[1] = 16'd80;
      probe.isn[0] = 0;
    end
    conns[-1] = probe;
    conn_hash(-1, h1, h2);
    bucket = bucket_of(h1);
    flows_in[bucket] = flows_in.exists(bucket) ? flows_in[bucket] + 1 : 1;
    if (flows_in[bucket] > most) most = flows_in[bucket];
  end
  conns.delete(-1);
  return most;
endfunction

// Target 4: attacker flows each hold a hole at their quota while legitimate flows, reordered up to
// eight segments deep, must come out byte-exact. The streams are checked against the bytes sent.
task automatic test_target4();
  int attackers = 300;
  int legit = 40;
  int depth = 8;
  int quota = 40;
  int quota_prefix;
  int held;
  int segments = 16;
  int size = 900;
  int delivered = 0;
  int order[int][$];
  bit [31:0] free_blocks;
  bit [31:0] attacker_free;
  longint unsigned start;
  longint unsigned quiet = 0;
  longint unsigned seg_beats;
  longint unsigned setup_start;
  longint unsigned setup_writes;
  int crowding;
  void'($value$plusargs("attackers=%d", attackers));
  void'($value$plusargs("legit=%d", legit));
  void'($value$plusargs("quota=%d", quota));
  void'($value$plusargs("size=%d", size));

  // A pool smaller than the attackers' quotas gets +attacker_blocks, the blocks each attacker holds,
  // and their segments over the legitimate traffic are then buffered, not dropped
  held = quota;
  void'($value$plusargs("attacker_blocks=%d", held));
  mode_pickup = 1;
  pace_limit = 0;
  table_log2 = 12;
  void'($value$plusargs("table_log2=%d", table_log2));
  if ($value$plusargs("grow=%d", table_log2_run)) table_log2 = 4;
  u_tab0_mem.set_latency(MEM_LATENCY, MEM_LATENCY);
  u_tab1_mem.set_latency(MEM_LATENCY, MEM_LATENCY);
  u_seg_mem.set_latency(MEM_LATENCY, MEM_LATENCY);
  configure();
  config_write("QUOTA_FLOW", quota);
  if ($value$plusargs("quota_prefix=%d", quota_prefix)) config_write("QUOTA_PREFIX", quota_prefix);
  grant_credits(65535);
  reg_read("FREE_BLOCKS", free_blocks);
  $display("target4: %0d free segment blocks, quota %0d blocks per flow, table of %0d buckets",
           free_blocks, quota, 1 << table_log2);
  scoreboard_on = 1'b0;
  seen_on = 1'b1;

  // Legitimate connections
  for (int c = 0; c < legit; c++) begin
    conn_new(c, 1'b0, c % 2, 32'h0a46_0000 | 32'(c + 1), 16'(20000 + c), OOO_SERVER, 16'd80);
    conn_open(c);
  end

  crowding = target4_crowding(legit, attackers);
  $display("target4: at most %0d flows share a bucket", crowding);
  if (crowding > 4)
    fail($sformatf("stimulus: a bucket gets %0d flows, so the block must end some", crowding));

  setup_start = cycle;
  setup_writes = u_seg_mem.wr_beats;
  mac[0].clear_stats();
  mac[1].clear_stats();

  // Attackers, picked up from their first segment, then a hole below slice 2 and whole slices from
  // there, so that each holds its record, its index block and held - 2 data blocks
  for (int a = 0; a < attackers; a++) begin
    int c = 100000 + a;
    conn_new(c, 1'b0, a % 2, attacker_client(a), attacker_port(a), OOO_SERVER, 16'd80);
    seg_burst(c, 0, 0, 100);
    for (int slice = 2; slice < held; slice += 4)
      seg_burst(c, 0, 256 * slice, 256 * (slice + 4 <= held ? 4 : held - slice));
    if ((a + 1) % 1000 == 0) $display("target4: [%0d] %0d attackers sent", cycle, a + 1);
  end
  wait_inputs_idle();
  $display(
      "target4: [%0d] attacker frames took %0d cycles, %0d input beats, input held off %0d beats at most, %0d segment-port write beats",
      cycle, cycle - setup_start, mac[0].beats_sent + mac[1].beats_sent,
      mac[0].longest_hold > mac[1].longest_hold ? mac[0].longest_hold : mac[1].longest_hold,
      u_seg_mem.wr_beats - setup_writes);

  // Every attacker holding its blocks
  for (int waited = 0; waited < 50000; waited += 500) begin
    reg_read("FREE_BLOCKS", attacker_free);
    if (free_blocks - attacker_free >= attackers * held) break;
    repeat (500) @(negedge clk);
  end
  $display("target4: [%0d] the attackers hold %0d blocks, %0d expected", cycle,
           free_blocks - attacker_free, attackers * held);
  if (free_blocks - attacker_free != attackers * held)
    fail($sformatf("the attackers hold %0d blocks, %0d attackers of %0d blocks hold %0d",
                   free_blocks - attacker_free, attackers, held, attackers * held));

  // Each legitimate stream in blocks of depth + 1 segments, shuffled within the block
  for (int c = 0; c < legit; c++) begin
    for (int b = 0; b < segments; b += depth + 1) begin
      int block[$];
      for (int i = b; i < b + depth + 1 && i < segments; i++) block.push_back(i);
      block.shuffle();
      foreach (block[i]) order[c].push_back(block[i]);
    end
  end

  // Legitimate segments in turn, each followed by an attacker segment just above its range, which
  // the attacker's quota drops
  start = cycle;
  seg_beats = u_seg_mem.rd_beats + u_seg_mem.wr_beats;
  for (int step = 0; step < segments; step++) begin
    for (int c = 0; c < legit; c++) begin
      int a = $urandom_range(0, attackers - 1);
      seg_burst(c, 0, order[c][step] * size, size);
      seg_burst(100000 + a, 0, 256 * held + 64 * step, 10);
    end
  end
  for (int c = 0; c < legit; c++) seg_acked(c, 0, segments * size);
  for (int c = 0; c < legit; c++) conn_close(c);
  while (quiet < 20000) begin
    int waiting = host.records.size();
    @(negedge clk);
    quiet = host.records.size() == waiting ? quiet + 1 : 0;
    host.records.delete();
  end
  seg_beats = u_seg_mem.rd_beats + u_seg_mem.wr_beats - seg_beats;
  $display("target4: [%0d] legitimate traffic started at cycle %0d is out", cycle, start);

  seen_index();
  for (int c = 0; c < legit; c++) begin
    string verdict = conn_verdict(c, 0);
    if (verdict == "") delivered++;
    else
      $display("target4 miss: connection %0d (%s), stream %s: %s", c, conn_name(c),
               seen_tagged.exists(c * 2) ? seen_tagged[c*2][0] : "none", verdict);
  end
  $display("TARGET4 delivered=%0d of %0d legitimate flows (%.1f %%) attackers=%0d quota=%0d attacker_blocks=%0d segment_port_beats_per_cycle=%.3f",
           delivered, legit, 100.0 * real'(delivered) / real'(legit), attackers, quota, held,
           real'(seg_beats) / real'(cycle - start));
  begin
    string names[$] = '{"SEG_FLOW_QUOTA", "SEG_PREFIX_QUOTA", "SEG_ALLOC_FAIL", "SEG_EVICT",
                        "QUOTA_DROP", "RANGE_DROP", "GAP_RECORDS", "TAB_REPLACED"};
    longint unsigned value;
    foreach (names[i]) seg_counter(names[i], value);
  end
  if (delivered * 100 < legit * 99)
    fail($sformatf("%0d of %0d legitimate flows delivered byte-exact, target 99%%", delivered, legit));
  while (host.events.size() > 0) void'(host.events.pop_front());
  if (errors != 0) $fatal(1, "target4: %0d errors", errors);
  $display("TEST PASSED");
  $finish;
endtask
