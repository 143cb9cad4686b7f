// Test programs of tb_top, chosen with +test=NAME

string cases_dir = "../../../dv/tests/cases";
bit gen_pickup = 0;
bit traffic_stop = 0;
int unsigned flow_key_known[int];
bit [KEY_W-1:0] flow_key[int];

// Generator frames, remembering each flow's key for commands
task automatic gen_frame(output int port, output int flow, output int len, output bit ok);
  bit [KEY_W-1:0] key;
  int unsigned h1;
  int unsigned h2;
  ok = mly_gen_next(frame_buf, len, port, flow) != 0;
  if (ok && !flow_key_known.exists(
          flow
      ) && mly_dpi_frame_key(
          frame_buf, len, key, h1, h2
      ) != 0) begin
    flow_key[flow] = key;
    flow_key_known[flow] = h2;
  end
endtask

task automatic send_generated(longint unsigned frames, int gap_max);
  int port;
  int flow;
  int len;
  bit ok;
  for (longint unsigned n = 0; n < frames && !traffic_stop; n++) begin
    gen_frame(port, flow, len, ok);
    if (!ok) break;
    send_frame(port, flow, len, gap_max > 0 ? $urandom_range(0, gap_max) : 0);
  end
endtask

// Replays a committed trace; every frame waits for the one before it, so the order is the trace's
task automatic replay_trace(string name);
  chandle pcap;
  int len;
  longint unsigned ts;
  int index = 0;
  int status_of[int];
  int desc;
  string line;
  int value;
  int number;
  int port;
  longint unsigned bucket;
  bit keyed;

  desc = $fopen({cases_dir, "/", name, ".txt"}, "r");
  if (desc == 0) $fatal(1, "no description for trace %s", name);
  while ($fgets(
      line, desc
  ) != 0)
    if ($sscanf(line, "status %d %d", number, value) == 2) status_of[number] = value;
  $fclose(desc);

  pcap = mly_dpi_pcap_open({cases_dir, "/", name, ".pcap"});
  if (pcap == null) $fatal(1, "no trace %s", name);
  while (mly_dpi_pcap_next(
      pcap, frame_buf, len, ts
  ) != 0) begin
    mly_frame frame = new();
    for (int i = 0; i < len; i++) frame.bytes.push_back(frame_buf[i]);
    frame.status = status_of.exists(index) ? 2'(status_of[index]) : 2'b00;
    frame.flow = 0;
    port = (len > 11 && frame_buf[11] == 8'h02) ? 1 : 0;
    keyed = frame_bucket(len, bucket);
    while (flow_inflight.exists(0) && flow_inflight[0] > 0) @(negedge clk);
    if (keyed) wait_cross_port(port, bucket);
    pace_output();
    flow_inflight[0] = 1;
    mac[port].push(frame);
    index++;
  end
  mly_dpi_pcap_close(pcap);
endtask

function automatic void trace_modes(string name);
  int desc = $fopen({cases_dir, "/", name, ".txt"}, "r");
  string line;
  string word;
  int value;
  if (desc == 0) return;
  while ($fgets(
      line, desc
  ) != 0) begin
    if ($sscanf(line, "config %s %d", word, value) != 2) continue;
    if (word == "PICKUP_EN") mode_pickup = value != 0;
    if (word == "EXC_MALFORMED_EN") mode_exc_malformed = value != 0;
    if (word == "EXC_OTHER_EN") mode_exc_other = value != 0;
    if (word == "CSUM_ENFORCE") mode_csum = value != 0;
  end
  $fclose(desc);
endfunction

// Commands: header in beat 0, key in beats 1 to 3
function automatic mly_command make_command(int opcode, int tag, int action, int limit,
                                            bit [KEY_W-1:0] key);
  mly_command command = new();
  bit [3*HOST_W-1:0] wide = '0;
  wide[KEY_W-1:0] = key;
  command.beats[0] = '0;
  command.beats[0][3:0] = 4'(opcode);
  command.beats[0][11:4] = 8'(tag);
  command.beats[0][13:12] = 2'(action);
  command.beats[0][37:14] = 24'(limit);
  command.beats[1] = wide[HOST_W-1:0];
  command.beats[2] = wide[2*HOST_W-1:HOST_W];
  command.beats[3] = wide[3*HOST_W-1:2*HOST_W];
  command.count = opcode == 5 ? 1 : 4;
  return command;
endfunction

// Configuration, disabled datapath and a little traffic
task automatic test_config(int seed);
  bit [31:0] value;
  gen_defaults(4, seed);
  mly_gen_start();
  send_generated(12, 2);
  wait_inputs_idle();
  reg_read("VERSION", value);
  configure();
  reg_read("TABLE_LOG2", value);
  if (value != 32'(table_log2)) fail($sformatf("TABLE_LOG2 reads %0d", value));
  grant_credits(256);
  gen_defaults(4, seed + 1);
  mly_gen_config("FLOW_BASE", 100);
  mly_gen_start();
  send_generated(1000, 2);
endtask

// Generated TCP and UDP flows with the given shape
task automatic test_traffic(int seed, int flows, int active, int udp, int ipv6, int vlan,
                            int retrans, int displace, int gap);
  gen_defaults(flows, seed);
  mly_gen_config("ACTIVE", active);
  mly_gen_config("UDP_PCT", udp);
  mly_gen_config("IPV6_PCT", ipv6);
  mly_gen_config("VLAN_PCT", vlan);
  mly_gen_config("RETRANS_PCT", retrans);
  mly_gen_config("DISPLACE_PCT", displace);
  if ($test$plusargs("wrap")) mly_gen_config("WRAP", 1);
  if (gen_pickup) mly_gen_config("PICKUP", 1);
  configure();
  grant_credits(512);
  mly_gen_start();
  send_generated(64'hffff_ffff, gap);
endtask

// Every malformed class, with exception records on or off
task automatic test_malformed();
  int exc = 1;
  void'($value$plusargs("exc=%d", exc));
  trace_modes("malformed");
  mode_exc_malformed = exc != 0;
  mode_exc_other = exc != 0;
  configure();
  grant_credits(256);
  replay_trace("malformed");
endtask

task automatic test_trace();
  string name = "tcp_inorder";
  void'($value$plusargs("trace=%s", name));
  trace_modes(name);
  configure();
  grant_credits(256);
  replay_trace(name);
endtask

// Every generated flow is deleted, one command at a time, so that gaps still pending come out ahead
// of their flow-end events
task automatic delete_all_flows();
  int tag = 0;
  wait_inputs_idle();
  repeat (2000) @(negedge clk);
  host.ready_pct = 100;
  host.evt_ready_pct = 100;
  foreach (flow_key[f]) begin
    host.push_command(make_command(2, tag % 256, 0, 0, flow_key[f]));
    tag++;
    while (host.commands.size() > 0 || host.command_now != null) @(negedge clk);
    repeat (2) @(negedge clk);
    for (int waited = 0; waited < 5000 && expected_events.size() > 0; waited++) @(negedge clk);
  end
  flows_deleted = 1'b1;
endtask

// Random back-pressure on the output, events and memories
task automatic test_backpressure(int seed);
  pace_limit = 0;
  serial_ports = 1'b0;
  host.ready_pct = 40;
  host.evt_ready_pct = 50;
  host.credit_delay = 40;
  u_tab0_mem.set_latency(20, 400);
  u_tab1_mem.set_latency(20, 400);
  u_seg_mem.set_latency(20, 400);
  u_tab0_mem.stall_percent = 20;
  u_tab1_mem.stall_percent = 20;
  u_seg_mem.stall_percent  = 20;
  test_traffic(seed, 96, 24, 30, 30, 20, 10, 0, 1);
  delete_all_flows();
endtask

// One queue gets no credit while the others run; the input must not be held up by it
task automatic test_starve(int seed);
  int starved = 5;
  pace_limit   = 0;
  serial_ports = 1'b0;
  void'($value$plusargs("queue=%d", starved));
  host.credit_auto[starved] = 1'b0;
  lenient[starved] = 1'b1;
  event_tolerated[EVT_QUEUE_OVERFLOW] = 1'b1;
  counters_ignored.push_back("QUEUE_SKIP");
  counters_ignored.push_back("GAP_RECORDS");
  counters_ignored.push_back("EVT_DROP");
  gen_defaults(128, seed);
  mly_gen_config("ACTIVE", 32);
  mly_gen_config("UDP_PCT", 20);
  configure();
  config_write("QUEUE_MARK", 8);

  // Reset cell limits, so the starved queue cannot take the cells that frames in flight need
  config_write("QUEUE_CELL_LIMIT", 128);
  config_write("TOTAL_CELL_LIMIT", 512);
  grant_credits(512);
  mly_gen_start();
  send_generated(64'hffff_ffff, 0);
  wait_inputs_idle();
  if (mac[0].longest_hold > int'(HOLD_LIMIT) || mac[1].longest_hold > int'(HOLD_LIMIT))
    fail($sformatf(
         "input held off %0d/%0d beats while queue %0d was starved",
         mac[0].longest_hold,
         mac[1].longest_hold,
         starved
         ));
  repeat (2000) @(negedge clk);
  host.credit_auto[starved] = 1'b1;
  host.give_credit(starved, 4096, 0);
endtask

// Handshakes on every port, for a reset that must fall in mid-traffic
longint unsigned port_active[string];

always @(posedge clk) begin
  if (rst_n) begin
    if (rx0_if.tvalid && rx0_if.tready) port_active["rx0"] = cycle;
    if (rx1_if.tvalid && rx1_if.tready) port_active["rx1"] = cycle;
    if (out_if.tvalid && out_if.tready) port_active["out"] = cycle;
    if (credit_if.valid) port_active["credit"] = cycle;
    if (cmd_if.tvalid && cmd_if.tready) port_active["cmd"] = cycle;
    if (evt_if.tvalid && evt_if.tready) port_active["evt"] = cycle;
    if ((tab0_if.arvalid && tab0_if.arready) || (tab0_if.rvalid && tab0_if.rready) ||
        (tab0_if.awvalid && tab0_if.awready) || (tab0_if.bvalid && tab0_if.bready))
      port_active["tab0"] = cycle;
    if ((tab1_if.arvalid && tab1_if.arready) || (tab1_if.rvalid && tab1_if.rready) ||
        (tab1_if.awvalid && tab1_if.awready) || (tab1_if.bvalid && tab1_if.bready))
      port_active["tab1"] = cycle;
    if ((seg_if.arvalid && seg_if.arready) || (seg_if.rvalid && seg_if.rready) ||
        (seg_if.awvalid && seg_if.awready) || (seg_if.bvalid && seg_if.bready))
      port_active["seg"] = cycle;
  end
end

// Queries of keys that no flow has, one after the other, until they are stopped for good
bit queries_stop = 1'b0;

task automatic query_stream();
  int tag = 0;
  while (!queries_stop) begin
    int f = $urandom_range(0, 63);
    if (host.commands.size() == 0 && flow_key.exists(f)) begin
      bit [KEY_W-1:0] missing = flow_key[f];
      missing[20+:16] = missing[20+:16] ^ 16'h5a5a;
      host.push_command(make_command(3, 128 + tag % 128, 0, 0, missing));
      tag++;
    end
    repeat ($urandom_range(4, 40)) @(negedge clk);
  end
endtask

function automatic bit flush_done_pending();
  foreach (expected_events[i]) if (expected_events[i].body.etype == EVT_CMD_DONE) return 1'b1;
  return 1'b0;
endfunction

// Reset in mid-traffic, with both inputs inside a frame and every other port busy: out-of-order
// segments keep the segment port going and queries the command and event streams. The first cycle
// after the reset carries a frame on each input, an APB read, a credit and a flush command.
task automatic test_reset(int seed);
  bit [31:0] value;
  mly_frame frames[2];
  int len;
  int port;
  int flow;
  bit ok;
  int apb_edges = 0;
  bit cmd_first = 1'b0;
  int waited = 0;
  longint unsigned release_cycle;
  gen_defaults(64, seed);
  mly_gen_config("ACTIVE", 32);
  mly_gen_config("DISPLACE_PCT", 5);
  serial_ports = 1'b0;
  host.ready_pct = 80;
  configure();
  grant_credits(256);
  mly_gen_start();
  fork
    send_generated(64'hffff_ffff, 0);
    query_stream();
  join_none
  repeat (3000) @(negedge clk);
  while (!(mac[0].current != null && mac[0].beat > 0 && mac[1].current != null && mac[1].beat > 0) &&
         waited < 20000) begin
    @(negedge clk);
    waited++;
  end
  if (waited >= 20000) fail("stimulus: the two inputs were never inside a frame at once");
  if (port_active.num() != 9)
    fail($sformatf("stimulus: %0d of 9 ports had traffic before the reset", port_active.num()));
  foreach (port_active[name]) begin
    $display("reset: last handshake on %s %0d cycles before the reset", name,
             cycle - port_active[name]);
    if (cycle - port_active[name] > 2000)
      fail($sformatf("stimulus: port %s idle for %0d cycles before the reset", name,
                     cycle - port_active[name]));
  end
  traffic_stop = 1'b1;
  queries_stop = 1'b1;

  // Reset edges fall between clock edges, so every driver sees the new level at its next edge
  @(posedge clk);
  #2 rst_n = 1'b0;
  repeat (10) @(posedge clk);
  #2;
  reset_mirrors();
  host.commands.delete();
  host.command_now = null;

  // A frame waiting on each input, a credit and a flush due when the reset ends
  for (int p = 0; p < 2; p++) begin
    if (mac[p].current != null) begin
      frames[p] = mac[p].current;
    end else begin
      gen_defaults(2, seed + 7 + p);
      mly_gen_config("FLOW_BASE", 5000 + 1000 * p);
      mly_gen_start();
      gen_frame(port, flow, len, ok);
      frames[p] = new();
      for (int i = 0; i < len; i++) frames[p].bytes.push_back(frame_buf[i]);
      mac[p].pending.push_front(frames[p]);
    end
  end
  host.push_command(make_command(5, 77, 0, 0, '0));
  host.give_credit(1, 4, 0);
  rst_n = 1'b1;
  release_cycle = mac[0].cycle;
  last_progress = cycle;

  // The read is set up in the first cycle and completes in the second, without a wait state
  fork
    begin
      do begin
        @(posedge clk);
        apb_edges++;
        if (apb_edges == 1) cmd_first = cmd_if.tvalid && cmd_if.tready;
      end while (!(apb_if.psel && apb_if.penable && apb_if.pready) && apb_edges < 10);
    end
    reg_read("ID", value);
  join
  if (value != 32'h4D4C5953) fail($sformatf("ID after reset reads %h", value));
  if (apb_edges != 2)
    fail($sformatf("APB read set up in the first cycle after reset completed at edge %0d, not 2",
                   apb_edges));
  if (!cmd_first) fail("command beat offered in the first cycle after reset not taken");
  for (int p = 0; p < 2; p++) begin
    while (frames[p].last_cycle == 0) @(negedge clk);
    if (frames[p].first_cycle != release_cycle + 1)
      fail($sformatf("first rx%0d beat after reset taken in cycle %0d after it", p,
                     frames[p].first_cycle - release_cycle));
  end
  traffic_stop = 1'b0;
  serial_ports = 1'b1;
  host.ready_pct = 100;

  // A fresh start after the reset, once the flush that waited for the datapath has completed
  configure();
  grant_credits(256);
  for (int wait_done = 0; wait_done < 100000 && flush_done_pending(); wait_done++) @(negedge clk);
  if (flush_done_pending()) fail("the flush taken in the first cycle after reset never completed");
  gen_defaults(48, seed + 1);
  mly_gen_config("FLOW_BASE", 1000);
  mly_gen_start();
  send_generated(64'hffff_ffff, 1);
endtask

// Target 2: last beat in to first beat out, for a cache hit, for an established flow whose context was
// evicted from the cache (a table hit), and for a flow's first segment (a table miss and an insert)
task automatic send_one(int port, int flow, int len, output longint unsigned ts,
                        output int unsigned latency, input string what);
  mly_frame frame = new();
  for (int b = 0; b < len; b++) frame.bytes.push_back(frame_buf[b]);
  frame.flow = flow;
  mac[port].push(frame);
  while (frame.last_cycle == 0) @(negedge clk);
  ts = frame.ts;
  repeat (3000) begin
    if (latency_of.exists(frame.ts)) break;
    @(negedge clk);
  end
  latency = latency_of.exists(frame.ts) ? int'(latency_of[frame.ts]) : 0;
  if (!latency_of.exists(frame.ts))
    fail($sformatf("no record for the %s frame of flow %0d", what, flow));
endtask

task automatic test_latency(int seed);
  int unsigned hit_max = 0;
  int unsigned miss_max = 0;
  int unsigned insert_max = 0;
  int unsigned miss_extra = 0;
  int unsigned insert_extra = 0;
  int unsigned misses = 0;
  int candidate = 100000;
  int flows = 4;
  void'($value$plusargs("flows=%d", flows));
  mode_pickup = 1;
  u_tab0_mem.set_latency(MEM_LATENCY, MEM_LATENCY);
  u_tab1_mem.set_latency(MEM_LATENCY, MEM_LATENCY);
  u_seg_mem.set_latency(MEM_LATENCY, MEM_LATENCY);
  configure();
  grant_credits(1024);
  for (int i = 0; i < flows; i++) begin
    int unsigned latency[3];
    int port;
    int flow;
    int len;
    bit ok;
    bit [KEY_W-1:0] key;
    int unsigned h1;
    int unsigned h2;
    longint unsigned bucket;
    longint unsigned ts;
    int fillers = 0;
    int per_bucket[longint unsigned];
    mly_frame held;

    // First segment inserts the flow, the second hits the cache
    gen_defaults(1, seed + i);
    mly_gen_config("FLOW_BASE", 2000 + i);
    mly_gen_config("PICKUP", 1);
    mly_gen_config("MIN_PAYLOAD", 100);
    mly_gen_config("MAX_PAYLOAD", 300);
    mly_gen_start();
    repeat (600) @(negedge clk);
    gen_frame(port, flow, len, ok);
    void'(mly_dpi_frame_key(frame_buf, len, key, h1, h2));
    bucket = longint'(32'(h1 & ((32'd1 << table_log2) - 1)));
    send_one(port, flow, len, ts, latency[0], "insert");
    repeat (600) @(negedge clk);
    gen_frame(port, flow, len, ok);
    send_one(port, flow, len, ts, latency[1], "hit");

    // The next segment waits while datagrams of six new flows in the other buckets of the same cache
    // set evict the flow's context, two per bucket so that no bucket fills
    held = new();
    gen_frame(port, flow, len, ok);
    for (int b = 0; b < len; b++) held.bytes.push_back(frame_buf[b]);
    held.flow = flow;
    while (fillers < 6) begin
      int fport;
      int fflow;
      int flen;
      bit [KEY_W-1:0] fkey;
      int unsigned fh1;
      int unsigned fh2;
      longint unsigned fbucket;
      gen_defaults(1, seed);
      mly_gen_config("FLOW_BASE", candidate++);
      mly_gen_config("UDP_PCT", 100);
      mly_gen_config("MIN_PAYLOAD", 20);
      mly_gen_config("MAX_PAYLOAD", 40);
      mly_gen_start();
      gen_frame(fport, fflow, flen, ok);
      void'(mly_dpi_frame_key(frame_buf, flen, fkey, fh1, fh2));
      fbucket = longint'(32'(fh1 & ((32'd1 << table_log2) - 1)));
      if (fbucket == bucket || fbucket % 1024 != bucket % 1024) continue;
      if (per_bucket.exists(fbucket) && per_bucket[fbucket] >= 2) continue;
      per_bucket[fbucket] = per_bucket.exists(fbucket) ? per_bucket[fbucket] + 1 : 1;
      send_one(fport, fflow, flen, ts, latency[2], "filler");
      fillers++;
    end
    repeat (600) @(negedge clk);
    for (int b = 0; b < held.bytes.size(); b++) frame_buf[b] = held.bytes[b];
    begin
      longint unsigned sent_cycle = cycle;
      send_one(port, flow, held.bytes.size(), ts, latency[2], "miss");
      if (!bucket_read_cycle.exists(bucket) || bucket_read_cycle[bucket] < sent_cycle) begin
        $display("note: flow %0d stayed in the cache after six fills of its set (latency %0d)",
                 flow, latency[2]);
      end else begin
        misses++;
        if (latency[2] > miss_max) miss_max = latency[2];
        if (latency[2] > latency[1] && latency[2] - latency[1] > miss_extra)
          miss_extra = latency[2] - latency[1];
      end
    end
    $display("latency flow %0d bucket %0d: insert %0d hit %0d evicted %0d", flow, bucket,
             latency[0], latency[1], latency[2]);
    if (latency[0] > insert_max) insert_max = latency[0];
    if (latency[0] > latency[1] && latency[0] - latency[1] > insert_extra)
      insert_extra = latency[0] - latency[1];
    if (latency[1] > hit_max) hit_max = latency[1];
  end
  $display("TARGET2 hit=%0d miss=%0d insert=%0d", hit_max, miss_max, insert_max);
  if (misses == 0) fail("no segment of an evicted flow read the table");
  if (hit_max > HIT_LIMIT)
    fail($sformatf("cache hit took %0d cycles, limit %0d", hit_max, HIT_LIMIT));
  if (miss_extra > MEM_LATENCY + MISS_EXTRA)
    fail($sformatf(
         "a table hit after eviction added %0d cycles, limit %0d",
         miss_extra,
         MEM_LATENCY + MISS_EXTRA
         ));
  if (insert_extra > MEM_LATENCY + MISS_EXTRA)
    fail($sformatf(
         "a first segment (insert) added %0d cycles, limit %0d",
         insert_extra,
         MEM_LATENCY + MISS_EXTRA
         ));
endtask

// Target 1, scaled down: 64-byte frames at line rate on established flows
task automatic test_throughput(int seed);
  int flows = 1024;
  int frames = 20000;
  int displace = 0;
  int sent = 0;
  longint unsigned start;
  longint unsigned stop;
  longint unsigned offered_end;
  real rate;
  int port;
  int flow;
  int len;
  bit ok;
  void'($value$plusargs("flows=%d", flows));
  void'($value$plusargs("frames=%d", frames));
  void'($value$plusargs("displace=%d", displace));
  pace_limit = 0;
  table_log2 = 13;
  u_tab0_mem.set_latency(MEM_LATENCY, MEM_LATENCY);
  u_tab1_mem.set_latency(MEM_LATENCY, MEM_LATENCY);
  u_seg_mem.set_latency(MEM_LATENCY, MEM_LATENCY);
  gen_defaults(flows, seed);
  mly_gen_config("ACTIVE", flows);
  mly_gen_config("HANDSHAKE_FIRST", 1);
  mly_gen_config("FRAME_LEN", 60);
  mly_gen_config("FIN", 0);
  mly_gen_config("DISPLACE_PCT", displace);

  // Flows set up by handshakes, or picked up from their first segment
  if ($test$plusargs("pickup")) begin
    mode_pickup = 1;
    mly_gen_config("PICKUP", 1);
  end
  configure();
  grant_credits(4096);
  mly_gen_start();
  begin
    int setup_gap = 0;
    void'($value$plusargs("setup_gap=%d", setup_gap));
    send_generated(longint'(flows) * ($test$plusargs("pickup") ? 1 : 3), setup_gap);
  end
  drain();

  // Frames offered at line rate, both directions together
  serial_ports = 1'b0;
  mac[0].clear_stats();
  mac[1].clear_stats();
  start = cycle;
  reads_sampling = 1'b1;
  for (int n = 0; n < frames; n++) begin
    while (real'(cycle - start) < real'(n) / LINE_RATE) @(negedge clk);
    gen_frame(port, flow, len, ok);
    if (!ok) break;
    send_frame(port, flow, len, 0);
    sent++;
  end
  offered_end = cycle;
  wait_inputs_idle();
  stop = cycle;
  reads_sampling = 1'b0;
  rate = real'(mac[0].frames_sent + mac[1].frames_sent) / real'(stop - start);
  $display(
      "TARGET1 packets_per_cycle=%.3f offered=%.3f longest_hold=%0d beats frames=%0d flows=%0d table_reads_in_flight avg=%.1f max=%0d",
      rate, LINE_RATE,
      mac[0].longest_hold > mac[1].longest_hold ? mac[0].longest_hold : mac[1].longest_hold,
      frames, flows, real'(reads_sum) / real'(reads_samples), reads_max);
  // The frames were offered at line rate, so the accepted rate is the offered one when the inputs
  // kept pace with the schedule
  if (offered_end - start > longint'(real'(sent) / LINE_RATE) + HOLD_LIMIT)
    fail($sformatf("the offered frames took %0d cycles, %0d at line rate", offered_end - start,
                   longint'(real'(sent) / LINE_RATE)));
  if (stop - offered_end > 2 * HOLD_LIMIT)
    fail($sformatf("the inputs took the last frames %0d cycles after they were offered",
                   stop - offered_end));
  if (mac[0].longest_hold > int'(HOLD_LIMIT) || mac[1].longest_hold > int'(HOLD_LIMIT))
    fail($sformatf("input held off %0d/%0d beats", mac[0].longest_hold, mac[1].longest_hold));
endtask

// Host commands on live flows, then a flush
task automatic test_commands(int seed);
  bit [KEY_W-1:0] missing;
  gen_defaults(6, seed);
  mly_gen_config("ACTIVE", 6);
  mly_gen_config("FIN", 0);
  mly_gen_config("STREAM_BYTES", 2000);
  configure();
  grant_credits(256);
  mly_gen_start();
  send_generated(64'hffff_ffff, 1);
  drain();
  missing = flow_key[0];
  missing[20+:16] = missing[20+:16] ^ 16'h5a5a;
  host.push_command(make_command(3, 1, 0, 0, flow_key[0]));
  host.push_command(make_command(4, 2, 3, 0, flow_key[1]));
  host.push_command(make_command(2, 3, 0, 0, flow_key[2]));
  host.push_command(make_command(1, 4, 2, 100, missing));
  host.push_command(make_command(3, 5, 0, 0, missing ^ KEY_W'(1)));
  drain();
  host.push_command(make_command(5, 6, 0, 0, '0));
endtask

// Idle and closed flows end on the age walk while a keepalive flow moves time on
task automatic test_aging(int seed);
  longint unsigned last_ts = 0;
  gen_defaults(8, seed);
  mly_gen_config("FIN", 0);
  mly_gen_config("STREAM_BYTES", 1500);
  configure();
  config_write("IDLE_TIMEOUT", 400);
  config_write("CLOSED_TIMEOUT", 200);
  config_write("WALK_INTERVAL", 4);
  void'(mly_dpi_set("AGE_EACH_FRAME", 1));
  grant_credits(256);
  mly_gen_start();
  send_generated(64'hffff_ffff, 1);
  gen_defaults(8, seed + 1);
  mly_gen_config("FLOW_BASE", 100);
  mly_gen_config("STREAM_BYTES", 1500);
  mly_gen_start();
  send_generated(64'hffff_ffff, 1);

  // Keepalive datagrams
  gen_defaults(1, seed + 2);
  mly_gen_config("FLOW_BASE", 900);
  mly_gen_config("UDP_PCT", 100);
  mly_gen_config("STREAM_BYTES", 40000);
  mly_gen_config("MIN_PAYLOAD", 10);
  mly_gen_config("MAX_PAYLOAD", 10);
  mly_gen_start();
  for (int i = 0; i < 40; i++) begin
    mly_frame frame = new();
    int port;
    int flow;
    int len;
    bit ok;
    repeat (500) @(negedge clk);
    gen_frame(port, flow, len, ok);
    for (int b = 0; b < len; b++) frame.bytes.push_back(frame_buf[b]);
    mac[port].push(frame);
    while (frame.last_cycle == 0) @(negedge clk);
    last_ts = frame.ts;
  end
  repeat (4) @(negedge clk);
  mly_dpi_age(last_ts);
endtask

// A table read error on a flow's first lookup drops the packet; the next one inserts the flow. With
// +port=N only that table port fails, and the flows have their home way there.
task automatic test_mem_error(int seed);
  int inject_port = -1;
  int candidate = 3000;
  void'($value$plusargs("port=%d", inject_port));
  mode_pickup = 1;
  configure();
  grant_credits(256);
  for (int i = 0; i < 4; i++) begin
    int port;
    int flow;
    int len;
    bit ok;
    bit [KEY_W-1:0] key;
    int unsigned h1;
    int unsigned h2;
    longint unsigned bucket_base;
    mly_frame frame = new();
    if (inject_port < 0) candidate = 3000 + i;
    do begin
      gen_defaults(1, seed + i);
      mly_gen_config("FLOW_BASE", candidate++);
      mly_gen_config("PICKUP", 1);
      mly_gen_config("STREAM_BYTES", 3000);
      mly_gen_start();
      gen_frame(port, flow, len, ok);
      void'(mly_dpi_frame_key(frame_buf, len, key, h1, h2));
    end while (inject_port >= 0 && int'(h2[1]) != inject_port);
    bucket_base = longint'(32'(h1 & ((32'd1 << table_log2) - 1))) * 256;
    for (int b = 0; b < 4; b++) begin
      if (inject_port != 1) u_tab0_mem.inject_rd_err(bucket_base + longint'(b * 64));
      if (inject_port != 0) u_tab1_mem.inject_rd_err(bucket_base + longint'(b * 64));
    end
    for (int b = 0; b < len; b++) frame.bytes.push_back(frame_buf[b]);
    frame.flow = flow;
    mly_dpi_read_error_ports(inject_port < 0 ? 3 : 1 << inject_port);
    mac[port].push(frame);
    while (frame.last_cycle == 0) @(negedge clk);
    repeat (1000) @(negedge clk);
    u_tab0_mem.clear_errors();
    u_tab1_mem.clear_errors();
    send_generated(64'hffff_ffff, 1);
    drain();
  end
endtask

function automatic longint unsigned table_write_errors(int port);
  return port == 0 ? u_tab0_mem.wr_err_count : u_tab1_mem.wr_err_count;
endfunction

// The model ends a flow when the memory answers its write-back with an error, which is before the
// block can send the flow-end event
bit watch_armed = 1'b0;
bit watch_hit = 1'b0;
int watch_port;
int watch_len;
int unsigned watch_flow;
longint unsigned watch_before;
byte unsigned watch_buf[4096];

always @(negedge clk) begin
  if (watch_armed && table_write_errors(watch_port) != watch_before) begin
    watch_armed = 1'b0;
    watch_hit   = 1'b1;

    // Later writes succeed, so only the write-back that carried the flow fails
    u_tab0_mem.clear_errors();
    u_tab1_mem.clear_errors();
    if (mly_dpi_write_error(watch_buf, watch_len) != watch_flow)
      fail($sformatf("flow %08h was not in the model at its write error", watch_flow));
  end
end

// Frames of one generated flow, taken ahead so that other flows can be generated in between
task automatic take_flow_frames(int seed, int base, bit udp, int count, output mly_frame frames[$],
                                output int ports[$]);
  frames.delete();
  ports.delete();
  gen_defaults(1, seed);
  mly_gen_config("FLOW_BASE", base);
  mly_gen_config("PICKUP", 1);
  mly_gen_config("UDP_PCT", udp ? 100 : 0);
  mly_gen_config("STREAM_BYTES", 3000);
  mly_gen_config("MIN_PAYLOAD", 200);
  mly_gen_config("MAX_PAYLOAD", 600);
  mly_gen_config("FIN", 0);
  mly_gen_start();
  for (int n = 0; n < count; n++) begin
    mly_frame frame = new();
    int port;
    int flow;
    int len;
    bit ok;
    gen_frame(port, flow, len, ok);
    if (!ok) break;
    for (int b = 0; b < len; b++) frame.bytes.push_back(frame_buf[b]);
    frame.flow = flow;
    frames.push_back(frame);
    ports.push_back(port);
  end
endtask

task automatic send_taken(mly_frame frame, int port);
  for (int b = 0; b < frame.bytes.size(); b++) frame_buf[b] = frame.bytes[b];
  send_frame(port, frame.flow, frame.bytes.size(), 0);
endtask

// A failed write-back of a flow evicted from the context cache ends it with END_WRITE_ERR. Its place
// then reads as empty, so the flow's next segment is picked up as a new flow there. With +port=N
// that table port fails, and the flows have their home way on it.
task automatic test_mem_wr_error(int seed);
  int inject_port = 0;
  int candidate = 4000;
  void'($value$plusargs("port=%d", inject_port));
  mode_pickup = 1;
  configure();
  grant_credits(256);
  for (int i = 0; i < 2; i++) begin
    mly_frame frames[$];
    int ports[$];
    bit [KEY_W-1:0] key;
    int unsigned h1;
    int unsigned h2;
    int unsigned flow_id;
    longint unsigned bucket;
    longint unsigned way_base;
    int per_bucket[longint unsigned];
    int fillers = 0;

    // A flow with its home way on the failing port, a TCP flow first and then a UDP flow
    do begin
      take_flow_frames(seed + i, candidate++, i == 1, 8, frames, ports);
      for (int b = 0; b < frames[0].bytes.size(); b++) frame_buf[b] = frames[0].bytes[b];
      void'(mly_dpi_frame_key(frame_buf, frames[0].bytes.size(), key, h1, h2));
    end while (int'(h2[1]) != inject_port || frames.size() < 6);
    for (int n = 0; n < 3; n++) send_taken(frames[n], ports[n]);
    drain();
    for (int b = 0; b < frames[0].bytes.size(); b++) frame_buf[b] = frames[0].bytes[b];
    flow_id = mly_dpi_flow_of(frame_buf, frames[0].bytes.size());
    if (flow_id == 0) begin
      fail("the model holds no flow for the first frames");
      continue;
    end
    bucket   = longint'(32'(flow_id >> 10));
    way_base = bucket * 256 + longint'(32'((flow_id >> 8) & 1)) * 128;
    if (int'((flow_id >> 9) & 1) != inject_port)
      fail($sformatf("flow %08h is not on table port %0d", flow_id, inject_port));

    // Writes of the flow's way fail until the first error response
    if (inject_port == 0) begin
      u_tab0_mem.inject_wr_err(way_base);
      u_tab0_mem.inject_wr_err(way_base + 64);
    end else begin
      u_tab1_mem.inject_wr_err(way_base);
      u_tab1_mem.inject_wr_err(way_base + 64);
    end

    for (int b = 0; b < frames[0].bytes.size(); b++) watch_buf[b] = frames[0].bytes[b];
    watch_len = frames[0].bytes.size();
    watch_port = inject_port;
    watch_flow = flow_id;
    watch_before = table_write_errors(inject_port);
    watch_hit = 1'b0;
    watch_armed = 1'b1;

    // Datagrams of new flows in the other buckets of the same cache set evict the flow's context,
    // two per bucket so that no bucket fills
    while (!watch_hit && fillers < 16) begin
      mly_frame filler[$];
      int filler_ports[$];
      bit [KEY_W-1:0] fkey;
      int unsigned fh1;
      int unsigned fh2;
      longint unsigned fbucket;
      take_flow_frames(seed, candidate++, 1'b1, 1, filler, filler_ports);
      for (int b = 0; b < filler[0].bytes.size(); b++) frame_buf[b] = filler[0].bytes[b];
      void'(mly_dpi_frame_key(frame_buf, filler[0].bytes.size(), fkey, fh1, fh2));
      fbucket = longint'(32'(fh1 & ((32'd1 << table_log2) - 1)));
      if (fbucket == bucket || fbucket % 1024 != bucket % 1024) continue;
      if (per_bucket.exists(fbucket) && per_bucket[fbucket] >= 2) continue;
      per_bucket[fbucket] = per_bucket.exists(fbucket) ? per_bucket[fbucket] + 1 : 1;
      send_taken(filler[0], filler_ports[0]);
      drain();
      fillers++;
    end
    repeat (2000) @(negedge clk);
    watch_armed = 1'b0;
    if (!watch_hit)
      fail($sformatf(
           "no write-back of flow %08h reached table port %0d after %0d fills of its set",
           flow_id,
           inject_port,
           fillers
           ));
    u_tab0_mem.clear_errors();
    u_tab1_mem.clear_errors();

    // The rest of the flow after its end
    for (int n = 3; n < frames.size(); n++) send_taken(frames[n], ports[n]);
    drain();
  end
endtask

// More flows than a small table holds: full buckets refuse inserts
task automatic test_full_bucket(int seed);
  table_log2 = 4;
  gen_defaults(120, seed);
  mly_gen_config("UDP_PCT", 100);
  mly_gen_config("STREAM_BYTES", 300);
  mly_gen_config("MIN_PAYLOAD", 40);
  mly_gen_config("MAX_PAYLOAD", 150);
  mly_gen_config("ACTIVE", 120);
  configure();
  grant_credits(512);
  mly_gen_start();
  send_generated(64'hffff_ffff, 1);
endtask

`include "tb_top_attack.svh"
`include "tb_top_ooo.svh"
`include "tb_top_target.svh"
`include "tb_top_counts.svh"
`include "tb_top_hold.svh"
`include "tb_top_pool.svh"
`include "tb_top_trace.svh"

task automatic run_test(string name, int seed);
  // Builds sit two or three levels below the repository
  if (!$value$plusargs("cases=%s", cases_dir)) begin
    int probe = $fopen("../../dv/tests/cases/malformed.txt", "r");
    if (probe != 0) begin
      $fclose(probe);
      cases_dir = "../../dv/tests/cases";
    end
  end
  case (name)
    "config": fork test_config(seed); join
    "handshake": fork test_traffic(seed, 32, 8, 0, 0, 0, 0, 0, 3); join
    "pickup": fork
      begin
        mode_pickup = 1;
        gen_pickup  = 1;
        test_traffic(seed, 24, 8, 0, 0, 0, 0, 0, 2);
      end
    join
    "untracked": fork
      begin
        gen_pickup = 1;
        test_traffic(seed, 8, 4, 0, 0, 0, 0, 0, 2);
      end
    join
    "inorder": fork
      begin
        table_log2 = 12;
        test_traffic(seed, 256, 32, 30, 30, 20, 10, 0, 1);
      end
    join
    "actions": fork
      begin
        default_byte_limit = 1000;
        void'($value$plusargs("action=%d", mode_action));
        void'($value$plusargs("limit=%d", default_byte_limit));
        test_traffic(seed, 24, 8, 30, 0, 0, 10, 0, 2);
      end
    join
    "malformed": fork test_malformed(); join
    "trace": fork test_trace(); join
    "backpressure": fork test_backpressure(seed); join
    "starve": fork test_starve(seed); join
    "reset": fork test_reset(seed); join
    "latency": fork test_latency(seed); join
    "throughput": fork test_throughput(seed); join
    "reorder": fork test_traffic(seed, 32, 8, 0, 0, 0, 0, 5, 1); join
    "commands": fork test_commands(seed); join
    "aging": fork test_aging(seed); join
    "full_bucket": fork test_full_bucket(seed); join
    "mem_error": fork test_mem_error(seed); join
    "pickup_evicted": fork test_pickup_evicted(); join
    "engine_move": fork test_engine_move(); join
    "syn_flood": fork test_syn_flood(); join
    "replace_closed": fork test_replace_closed(); join
    "bucket_inserts": fork test_bucket_inserts(); join
    "mem_wr_error": fork test_mem_wr_error(seed); join
    "fin_window": fork test_fin_window(); join
    "window_unseen": fork test_window_unseen(); join
    "fin_edges": fork test_fin_edges(); join
    "zero_window": fork test_zero_window(); join
    "fin_buffered": fork test_fin_buffered(); join
    "exc_queue": fork test_exc_queue(); join
    "half_open_age": fork test_half_open_age(); join
    "ooo_ranges": fork test_ooo_ranges(); join
    "handback": fork test_handback(); join
    "hole_latency": fork test_hole_latency(); join
    "long_release": fork test_long_release(); join
    "wrap_hole": fork test_wrap_hole(); join
    "conflict_span": fork test_conflict_span(); join
    "full_bucket_tcp": fork test_full_bucket_tcp(); join
    "age_kinds": fork test_age_kinds(); join
    "age_miss": fork test_age_miss(); join
    "flush_traffic": fork test_flush_traffic(seed); join
    "target1": fork test_target1(seed); join
    "target4": fork test_target4(); join
    "random_filler": fork test_random_filler(); join
    "random_evict": fork test_random_evict(); join
    "line_rate_full": fork test_line_rate_full(seed); join
    "park_reorder": fork test_park_reorder(seed); join
    "tshark": fork test_tshark(); join
    "seg_pressure": fork test_seg_pressure(); join
    "seg_quota": fork test_seg_quota(); join
    "seg_prefix": fork test_seg_prefix(); join
    "ninth_range": fork test_ninth_range(); join
    "seg_errors": fork test_seg_errors(); join
    "seg_event_drop": fork test_seg_event_drop(); join
    "quota_drop": fork test_quota_drop(); join
    "evt_drop": fork test_evt_drop(seed); join
    "bad_place": fork test_bad_place(); join
    "hole_hold": fork test_hole_hold(); join
    "overlap_attack": fork test_overlap_attack(); join
    "ack_in_hole": fork test_ack_in_hole(); join
    "slow_queue": fork test_slow_queue(); join
    "hole_crowd": fork test_hole_crowd(); join
    "writeback_hit": fork test_writeback_hit(); join
    "quota_filler": fork test_quota_filler(); join
    "ooo_share": fork test_ooo_share(); join
    "load_errors": fork test_load_errors(); join
    "seg_alloc_fail": fork test_seg_alloc_fail(); join
    "quota_tail": fork test_quota_tail(); join
    "flush_no_drop": fork test_flush_no_drop(); join
    "status_start": fork test_status_start(); join
    "policy_entry": fork test_policy_entry(); join
    "replace_time": fork test_replace_time(); join
    "insert_latency": fork test_insert_latency(); join
    "reuse_reload": fork test_reuse_reload(); join
    "wide_counts": fork test_wide_counts(); join
    default: $fatal(1, "unknown test %s", name);
  endcase
  finish_test();
endtask
