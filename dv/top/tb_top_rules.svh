// Flush event room, start status, policy at entry, insert records and latency, reuse and reload,
// wide flow counts

// A flush of a small table full of datagram flows while the host takes every event beat at once
task automatic test_flush_no_drop();
  int flows = 100;
  void'($value$plusargs("flows=%d", flows));
  table_log2 = 4;
  configure();
  grant_credits(4096);
  host.evt_ready_pct = 100;

  for (int c = 0; c < flows; c++) begin
    conn_new(c, 1'b1, c % 2, 32'h0a70_0000 | 32'(c), 16'(30000 + c), OOO_SERVER, 16'd53);
    conn_send(c, STEP_DATA, 0, 64);
  end
  wait_inputs_idle();
  if (mly_dpi_counter(mly_dpi_counter_index("TAB_INSERT_FAIL")) == 0)
    fail("stimulus: every flow found room, so no bucket is full");

  repeat (2000) @(negedge clk);
  host.push_command(make_command(5, 1, 0, 0, '0));
  $display("flush_no_drop: %0d flows in the table", mly_dpi_counter(mly_dpi_counter_index(
                                                                    "TAB_INSERT")));
endtask

// STATUS read in the first setup phase after a start
function automatic void expect_status(string when, bit [31:0] value, string field, bit want);
  bit seen = (value & mly_dpi_field(field)) != 0;
  if (seen != want)
    fail($sformatf("%s: STATUS %08h has %s = %0d, expected %0d", when, value, field, seen, want));
  else $display("%s: STATUS %08h", when, value);
endfunction

task automatic await_status_clear(string field);
  bit [31:0] value;
  int polls = 0;
  do begin
    repeat (64) @(negedge clk);
    reg_read("STATUS", value);
    polls++;
  end while ((value & mly_dpi_field(
      field
  )) != 0 && polls < 2000);
  if ((value & mly_dpi_field(field)) != 0) fail($sformatf("STATUS.%s never cleared", field));
endtask

// The last beat of a command, signalled in the cycle it is taken so that an APB access started
// from it has its setup phase in the next cycle
event command_last_taken;

always @(posedge clk)
  if (rst_n && cmd_if.tvalid && cmd_if.tready && cmd_if.tlast)
    ->command_last_taken;

task automatic test_status_start();
  bit [31:0] value;
  bit taken = 1'b0;
  configure();
  grant_credits(256);

  // Flush started by CTRL, which keeps the datapath enabled
  apb.back_to_back = 1'b1;
  reg_write("CTRL", mly_dpi_field("DP_ENABLE") | mly_dpi_field("FLUSH_START"));
  reg_read("STATUS", value);
  apb.back_to_back = 1'b0;
  expect_status("read after the CTRL flush start", value, "FLUSH_BUSY", 1'b1);
  await_status_clear("FLUSH_BUSY");

  // Flush command, with the read's setup phase in the cycle after its last beat is taken
  host.push_command(make_command(5, 7, 0, 0, '0));
  fork
    begin
      @(command_last_taken);
      taken = 1'b1;
    end
    repeat (10000) @(negedge clk);
  join_any
  disable fork;
  if (!taken) fail("the flush command was never taken");
  reg_read("STATUS", value);
  expect_status("read after the flush command", value, "FLUSH_BUSY", 1'b1);
  await_status_clear("FLUSH_BUSY");

  // Second table initialization
  reg_write("CTRL", 32'h0);
  void'(mly_dpi_set("DP_ENABLE", 0));
  apb.back_to_back = 1'b1;
  reg_write("CTRL", mly_dpi_field("INIT_START"));
  reg_read("STATUS", value);
  apb.back_to_back = 1'b0;
  expect_status("read after the second INIT_START", value, "INIT_BUSY", 1'b1);
  expect_status("read after the second INIT_START", value, "INIT_DONE", 1'b0);
  await_status_clear("INIT_BUSY");
  reg_read("STATUS", value);
  expect_status("read after the second initialization", value, "INIT_DONE", 1'b1);
  mly_dpi_table_init();
endtask

// A segment sent under last-wins whose MODE write back to first-wins follows its last beat by five
// cycles keeps last-wins, and the bytes the filler releases come from the model
task automatic test_policy_entry();
  byte unsigned bytes[$];
  longint unsigned ts;
  int port;
  mode_pickup = 1;
  mode_csum = 1;
  mode_exc_malformed = 0;
  mode_exc_other = 0;
  mode_last_wins = 0;
  configure();
  grant_credits(2048);
  ooo_setup();
  conn_new(1, 1'b0, 0, 32'h0a71_0001, 16'd50101, OOO_SERVER, 16'd80);
  conn_open(1);
  seg_send(1, 0, 0, 100);
  seg_acked(1, 0, 100);
  seg_send(1, 0, 300, 100);

  mode_last_wins = 1;
  write_mode();
  port = conn_at(1, 0, 350, 100, 8'h18, 8'h5a, bytes);
  push_spaced(port, bytes, ts);

  // push_spaced returns on the falling edge after the last beat, so the access phase falls five
  // cycles after the last beat
  repeat (2) @(negedge clk);
  mode_last_wins = 0;
  write_mode();
  expect_model_count("CONFLICT", 1);

  seg_send(1, 0, 380, 40, 8'h18, 8'ha5);
  seg_send(1, 0, 90, 230);
  seg_acked(1, 0, 450);
  seg_send(1, 0, 450, 50);
  seg_acked(1, 0, 500);
  drain();
endtask

// Table writes on tab0 and tab1, matched with their addresses. The first write of beat 1 of a way
// that carries a valid record of a new generation is the flow's insert record.
typedef struct {
  longint unsigned addr;
  int beats;
} table_burst_t;

typedef struct {
  longint unsigned bucket;
  int way;
  int gen;
  bit [KEY_W-1:0] key;
  bit [31:0] first_seen;
  bit [31:0] last_seen;
  longint unsigned cycle;
} insert_record_t;

bit table_watch_on = 1'b0;
table_burst_t table_bursts[2][$];
logic [575:0] table_beats[2][$];
int table_beat_index[2];
int way_gen[longint unsigned];
insert_record_t insert_records[$];
int partial_writes = 0;

function automatic void table_beat_written(int port, longint unsigned addr, logic [511:0] data,
                                           logic [63:0] strb);
  insert_record_t  r;
  longint unsigned place;
  flow_rec_t       rec;
  // Every field looked at here lies in the upper beat
  rec = {data, (REC_W - 512)'(0)};
  if (addr[6] != 1'b1 || !rec.body.valid) return;
  if (strb[63:11] != '1) begin
    partial_writes++;
    return;
  end
  r.bucket = addr >> 8;
  r.way = port * 2 + int'(addr[7]);
  r.gen = int'(rec.body.gen);
  r.key = rec.body.key;
  r.first_seen = rec.body.first_seen;
  r.last_seen = rec.body.last_seen;
  r.cycle = cycle;
  place = r.bucket * 4 + longint'(r.way);
  if (way_gen.exists(place) && way_gen[place] == r.gen) return;
  way_gen[place] = r.gen;
  insert_records.push_back(r);
endfunction

function automatic void table_channel(int port, bit aw_taken, longint unsigned awaddr, int awlen,
                                      bit w_taken, logic [511:0] wdata, logic [63:0] wstrb);
  if (aw_taken) begin
    table_burst_t b;
    b.addr  = awaddr;
    b.beats = awlen + 1;
    table_bursts[port].push_back(b);
  end
  if (w_taken) table_beats[port].push_back({wstrb, wdata});

  // Data beats follow the order of the write addresses and may come ahead of their address
  while (table_bursts[port].size() > 0 && table_beats[port].size() > 0) begin
    logic [575:0] beat = table_beats[port].pop_front();
    longint unsigned addr = table_bursts[port][0].addr + 64'(table_beat_index[port] * 64);
    table_beat_written(port, addr, beat[511:0], beat[575:512]);
    table_beat_index[port]++;
    if (table_beat_index[port] == table_bursts[port][0].beats) begin
      void'(table_bursts[port].pop_front());
      table_beat_index[port] = 0;
    end
  end
endfunction

always @(posedge clk) begin
  if (rst_n && table_watch_on) begin
    table_channel(0, tab0_if.awvalid && tab0_if.awready, 64'(tab0_if.awaddr), int'(tab0_if.awlen),
                  tab0_if.wvalid && tab0_if.wready, tab0_if.wdata, tab0_if.wstrb);
    table_channel(1, tab1_if.awvalid && tab1_if.awready, 64'(tab1_if.awaddr), int'(tab1_if.awlen),
                  tab1_if.wvalid && tab1_if.wready, tab1_if.wdata, tab1_if.wstrb);
  end
end

// Datagram flows, more than a small cache holds, so that full buckets replace flows that have left
// the cache. Every insert record must carry its packet's record time in both time fields. The
// scoreboard is off, because which flow a full bucket replaces depends on when the fills of its
// cache set land, and the model cannot know that.
task automatic test_replace_time();
  int flows = 360;
  int spacing = 100;
  longint unsigned record_time[string];
  longint unsigned next_push;
  int replacing = 0;
  int checked = 0;
  longint unsigned inserts;
  longint unsigned replaced;
  void'($value$plusargs("flows=%d", flows));
  table_log2 = 7;
  time_shift = 10;
  configure();
  grant_credits(4096);
  scoreboard_on = 1'b0;
  table_watch_on = 1'b1;

  next_push = cycle + 100;
  for (int c = 0; c < flows; c++) begin
    byte unsigned bytes[$];
    mly_frame frame = new();
    bit [KEY_W-1:0] key;
    int unsigned h1;
    int unsigned h2;
    int port;
    conn_new(c, 1'b1, 0, 32'h0a72_0000 | 32'(c), 16'(40000 + c), OOO_SERVER, 16'd53);
    port = conn_frame(c, STEP_DATA, 0, 40, bytes);
    foreach (bytes[i]) frame_buf[i] = bytes[i];
    void'(mly_dpi_frame_key(frame_buf, bytes.size(), key, h1, h2));
    frame.bytes = bytes;
    while (cycle < next_push) @(negedge clk);
    mac[port].push(frame);
    while (frame.last_cycle == 0) @(negedge clk);
    record_time[$sformatf("%h", key)] = longint'(32'(frame.ts >> time_shift));
    next_push += 64'(spacing);
  end
  wait_inputs_idle();
  repeat (5000) @(negedge clk);
  table_watch_on = 1'b0;
  counter_read(mly_dpi_counter_index("TAB_INSERT"), inserts);
  counter_read(mly_dpi_counter_index("TAB_REPLACED"), replaced);

  foreach (insert_records[i]) begin
    insert_record_t r = insert_records[i];
    string name = $sformatf("%h", r.key);
    if (!record_time.exists(name)) begin
      fail($sformatf(
           "insert record of bucket %0d way %0d gen %0d holds a key that no flow sent",
           r.bucket,
           r.way,
           r.gen
           ));
      continue;
    end
    if (r.gen > 1) replacing++;
    checked++;
    if (r.first_seen != 32'(record_time[name]) || r.last_seen != 32'(record_time[name]))
      fail($sformatf(
           "insert record of bucket %0d way %0d gen %0d at cycle %0d: first_seen %0d last_seen %0d, packet time %0d",
           r.bucket,
           r.way,
           r.gen,
           r.cycle,
           r.first_seen,
           r.last_seen,
           record_time[name]
           ));
  end
  $display(
      "replace_time: %0d insert records checked, %0d in a victim's place, %0d partial writes; the block counts %0d inserts and %0d replaced",
      checked, replacing, partial_writes, inserts, replaced);
  if (checked == 0) fail("no insert record was written");
  if (replacing == 0 || replaced == 0) fail("stimulus: no insert took a victim's place");
  if (host.protocol_errors != 0)
    fail($sformatf("%0d output protocol errors", host.protocol_errors));
  if (errors != 0) $fatal(1, "replace_time: %0d errors", errors);
  $display("TEST PASSED");
  $finish;
endtask

// Target 2 for the first segment of a new flow, with a table that already holds flows and every
// memory answering 144 cycles late
task automatic rules_first_latency(int c, output int unsigned latency);
  byte unsigned bytes[$];
  mly_frame frame = new();
  int port = conn_frame(c, STEP_DATA, 0, 6, bytes);
  frame.bytes = bytes;
  wait_inputs_idle();
  mac[port].push(frame);
  while (frame.last_cycle == 0) @(negedge clk);
  repeat (3000) begin
    if (latency_of.exists(frame.ts)) break;
    @(negedge clk);
  end
  latency = latency_of.exists(frame.ts) ? int'(latency_of[frame.ts]) : 0;
  if (!latency_of.exists(frame.ts))
    fail($sformatf("no record for the segment of connection %0d", c));
endtask

task automatic test_insert_latency();
  int pickups = 16;
  int datagrams = 300;
  int fresh = 24;
  int unsigned limit = HIT_LIMIT + MEM_LATENCY + MISS_EXTRA;
  int unsigned worst = 0;
  int late = 0;
  void'($value$plusargs("fresh=%d", fresh));
  mode_pickup = 1;
  table_log2  = 10;
  u_tab0_mem.set_latency(MEM_LATENCY, MEM_LATENCY);
  u_tab1_mem.set_latency(MEM_LATENCY, MEM_LATENCY);
  u_seg_mem.set_latency(MEM_LATENCY, MEM_LATENCY);
  configure();
  grant_credits(4096);

  // Flows already in the table
  for (int c = 0; c < pickups + datagrams; c++) begin
    bit udp = c >= pickups;
    conn_new(c, udp, c % 2, 32'h0a73_0000 | 32'(c), 16'(20000 + c), OOO_SERVER,
             udp ? 16'd53 : 16'd443);
    conn_send(c, STEP_DATA, 0, 100);
  end
  drain();

  for (int i = 0; i < fresh; i++) begin
    int c = 1000 + i;
    int unsigned latency;
    conn_new(c, 1'b0, i % 2, 32'h0a74_0000 | 32'(i), 16'(21000 + i), OOO_SERVER, 16'd443);
    repeat (600) @(negedge clk);
    rules_first_latency(c, latency);
    if (latency > worst) worst = latency;
    if (latency > limit) begin
      late++;
      $display("connection %0d: first record %0d cycles after the last beat", c, latency);
    end
  end
  $display("TARGET2 first record of a new flow: largest %0d cycles over %0d flows, limit %0d",
           worst, fresh, limit);
  if (late > 0)
    fail($sformatf("%0d of %0d first records came later than %0d cycles", late, fresh, limit));
endtask

// Table write-backs, told apart by their write IDs, with the upper beat of the way as written
typedef struct {
  longint unsigned addr;
  int beats;
  bit writeback;
} id_burst_t;

typedef struct {
  longint unsigned bucket;
  int way;
  logic [511:0] data;
  logic [63:0] strb;
  longint unsigned cycle;
} writeback_beat_t;

bit writeback_watch_on = 1'b0;
id_burst_t id_bursts[2][$];
logic [575:0] id_beats[2][$];
int id_beat_index[2];
writeback_beat_t writeback_beats[$];

function automatic void writeback_channel(int port, bit aw_taken, int awid, longint unsigned awaddr,
                                          int awlen, bit w_taken, logic [511:0] wdata,
                                          logic [63:0] wstrb);
  if (aw_taken) begin
    id_burst_t b;
    b.addr = awaddr;
    b.beats = awlen + 1;
    b.writeback = awid >= 256;
    id_bursts[port].push_back(b);
  end
  if (w_taken) id_beats[port].push_back({wstrb, wdata});

  while (id_bursts[port].size() > 0 && id_beats[port].size() > 0) begin
    logic [575:0] beat = id_beats[port].pop_front();
    longint unsigned addr = id_bursts[port][0].addr + 64'(id_beat_index[port] * 64);
    if (id_bursts[port][0].writeback && addr[6]) begin
      writeback_beat_t w;
      w.bucket = addr >> 8;
      w.way = port * 2 + int'(addr[7]);
      w.data = beat[511:0];
      w.strb = beat[575:512];
      w.cycle = cycle;
      writeback_beats.push_back(w);
    end
    id_beat_index[port]++;
    if (id_beat_index[port] == id_bursts[port][0].beats) begin
      void'(id_bursts[port].pop_front());
      id_beat_index[port] = 0;
    end
  end
endfunction

always @(posedge clk) begin
  if (rst_n && writeback_watch_on) begin
    writeback_channel(0, tab0_if.awvalid && tab0_if.awready, int'(tab0_if.awid),
                      64'(tab0_if.awaddr), int'(tab0_if.awlen), tab0_if.wvalid && tab0_if.wready,
                      tab0_if.wdata, tab0_if.wstrb);
    writeback_channel(1, tab1_if.awvalid && tab1_if.awready, int'(tab1_if.awid),
                      64'(tab1_if.awaddr), int'(tab1_if.awlen), tab1_if.wvalid && tab1_if.wready,
                      tab1_if.wdata, tab1_if.wstrb);
  end
end

function automatic logic [511:0] way_top_beat(longint unsigned bucket, int way);
  longint unsigned addr = bucket * 256 + 64'((way % 2) * 128 + 64);
  return way < 2 ? u_tab0_mem.peek_beat(addr) : u_tab1_mem.peek_beat(addr);
endfunction

// Datagram flow of the server in the given bucket
function automatic void datagram_in_bucket(int c, longint unsigned bucket, bit [31:0] client_net);
  int unsigned h1;
  int unsigned h2;
  do begin
    conn_new(c, 1'b1, c % 2, client_net | 32'($urandom_range(1, 65000)), 16'($urandom_range(
             1024, 65535)), OOO_SERVER, 16'd53);
    conn_hash(c, h1, h2);
  end while (bucket_of(
      h1
  ) != bucket);
endfunction

// A handshake reuses the ports of a live flow, so the new flow takes its place with the next
// generation and without a table insert. Datagram flows of the same cache set then push the new
// flow out, and its next segments read it back from the table. The new flow must keep its flow ID
// through the write-back and the reload, and the write-back must carry the new generation.
task automatic test_reuse_reload();
  int fillers = 8;
  int unsigned h1;
  int unsigned h2;
  longint unsigned bucket;
  int way;
  int unsigned old_id;
  int unsigned want_id;
  int unsigned new_id;
  flow_rec_t top_old;
  flow_rec_t top_new;
  int written = 0;
  longint unsigned reload_cycle;
  void'($value$plusargs("fillers=%d", fillers));
  table_log2 = 12;
  configure();
  grant_credits(4096);
  ooo_setup();

  // Old flow with data both ways
  conn_new(1, 1'b0, 0, 32'h0a76_0001, 16'd45001, OOO_SERVER, 16'd80);
  conn_open(1);
  seg_send(1, 0, 0, 300);
  seg_acked(1, 0, 300);
  seg_send(1, 1, 0, 200);
  seg_acked(1, 1, 200);
  conn_hash(1, h1, h2);
  bucket = bucket_of(h1);
  old_id = conn_flow_id(1);
  way = int'(old_id[9:8]);
  want_id = {old_id[31:8], old_id[7:0] + 8'd1};
  if (old_id == 0 || longint'(old_id >> 10) != bucket) begin
    fail($sformatf("stimulus: the model gives the flow ID %08h in bucket %0d", old_id, bucket));
    return;
  end
  traced_buckets[bucket] = 1'b1;
  repeat (2000) @(negedge clk);
  top_old = {way_top_beat(bucket, way), (REC_W - 512)'(0)};
  if (!top_old.body.valid || top_old.body.gen != old_id[7:0] || top_old.body.key != conn_key(1))
    fail($sformatf(
         "the insert record of flow %08h is not in the table (valid %0d gen %0d)",
         old_id,
         top_old.body.valid,
         top_old.body.gen
         ));

  // Same ports, other initial sequence numbers
  do
    conn_new(2, 1'b0, 0, 32'h0a76_0001, 16'd45001, OOO_SERVER, 16'd80);
  while (conns[2].isn[0] == conns[1].isn[0] && conns[2].isn[1] == conns[1].isn[1]);
  writeback_watch_on = 1'b1;
  conn_open(2);
  expect_model_count("REUSED_PORTS", 1);
  new_id = conn_flow_id(2);
  if (new_id != want_id)
    fail($sformatf(
         "the model gives the reusing flow the ID %08h, the old flow had %08h", new_id, old_id));
  seg_send(2, 0, 0, 250);
  seg_acked(2, 0, 250);
  seg_send(2, 1, 0, 120);
  seg_acked(2, 1, 120);
  repeat (1000) @(negedge clk);

  // Datagram flows of the other buckets of the cache set, spread so that none fills its bucket.
  // Round-robin fills reach every line of the set within seven fills.
  for (int i = 0; i < fillers; i++) begin
    longint unsigned other = bucket % 1024 + 1024 * ((bucket / 1024 + 1 + i % 3) % 4);
    datagram_in_bucket(20 + i, other, 32'h0a77_0000);
    conn_send(20 + i, STEP_DATA, 0, 40);
  end
  repeat (3000) @(negedge clk);

  // The write-back of the new flow
  foreach (writeback_beats[i]) begin
    writeback_beat_t w = writeback_beats[i];
    flow_rec_t rec = {w.data, (REC_W - 512)'(0)};
    if (w.bucket != bucket || w.way != way) continue;
    written++;
    if (verbose) $display("[%0d] write-back of bucket %0d way %0d", w.cycle, bucket, way);
    if (!w.strb[59])
      fail($sformatf("write-back of bucket %0d way %0d leaves gen unwritten", bucket, way));
    else if (rec.body.gen != want_id[7:0])
      fail($sformatf(
           "write-back of bucket %0d way %0d at cycle %0d carries gen %0d, expected %0d",
           bucket,
           way,
           w.cycle,
           rec.body.gen,
           want_id[7:0]
           ));
    if (rec.body.key != conn_key(2))
      fail($sformatf("write-back of bucket %0d way %0d carries another key", bucket, way));
  end
  if (written == 0) fail($sformatf("stimulus: flow %08h was never written back", want_id));
  top_new = {way_top_beat(bucket, way), (REC_W - 512)'(0)};
  if (top_new.body.gen != want_id[7:0] || top_new.body.key != conn_key(2))
    fail($sformatf(
         "bucket %0d way %0d holds gen %0d after the write-back, expected %0d",
         bucket,
         way,
         top_new.body.gen,
         want_id[7:0]
         ));
  if ({top_new.dir, top_new.disp, top_new.body.valid} != {top_old.dir, top_old.disp, top_old.body.valid})
    fail($sformatf(
         "bucket %0d way %0d: the write-back changed bytes 124 to 127 from %h to %h",
         bucket,
         way,
         {
           top_old.dir, top_old.disp, top_old.body.valid
         },
         {
           top_new.dir, top_new.disp, top_new.body.valid
         }
         ));
  $display("reuse_reload: flow %08h reused as %08h in bucket %0d way %0d, %0d write-backs", old_id,
           want_id, bucket, way, written);

  // Reload by more data both ways, then a query and a delete
  reload_cycle = cycle;
  seg_send(2, 0, 250, 200);
  seg_acked(2, 0, 450);
  seg_send(2, 1, 120, 80);
  seg_acked(2, 1, 200);
  repeat (1000) @(negedge clk);
  if (!bucket_read_cycle.exists(bucket) || bucket_read_cycle[bucket] < reload_cycle)
    fail($sformatf(
         "stimulus: bucket %0d was not read after cycle %0d, last at %0d",
         bucket,
         reload_cycle,
         bucket_read_cycle.exists(
             bucket
         ) ? bucket_read_cycle[bucket] : 0
         ));
  if (conn_flow_id(2) != want_id)
    fail($sformatf("the model gives the reloaded flow the ID %08h", conn_flow_id(2)));
  host.push_command(make_command(3, 41, 0, 0, conn_key(2)));
  host.push_command(make_command(2, 42, 0, 0, conn_key(2)));
  drain();

  // Every byte once, in the stream of the flow's own ID
  seen_index();
  for (int c = 1; c <= 2; c++) begin
    string verdict = conn_verdict(c, 0);
    if (verdict != "") fail($sformatf("connection %0d (%s): %s", c, conn_name(c), verdict));
    for (int side = 0; side < 2; side++) begin
      string want = $sformatf("%08h.%0d", c == 1 ? old_id : want_id, side);
      if (seen_tagged.exists(c * 2 + side) && seen_tagged[c*2+side][0] != want)
        fail($sformatf(
             "connection %0d side %0d came as stream %s, expected %s",
             c,
             side,
             seen_tagged[c*2+side][0],
             want
             ));
    end
  end
endtask

// Flow-end events as they leave the event port
bit flow_end_watch_on = 1'b0;
bit [HOST_W-1:0] flow_end_beats[$];
event_body_t flow_ends[$];

function automatic void flow_end_beat();
  flow_end_beats.push_back(evt_if.tdata);
  if (evt_if.tlast) begin
    bit [EVENT_W-1:0] bits = '0;
    event_t seen;
    foreach (flow_end_beats[i])
    if (i < int'(EVENT_BEATS)) bits[HOST_W*i+:HOST_W] = flow_end_beats[i];
    seen = event_t'(bits);
    if (seen.body.etype == EVT_FLOW_END) flow_ends.push_back(seen.body);
    flow_end_beats.delete();
  end
endfunction

always @(posedge clk) begin
  if (!rst_n) flow_end_beats.delete();
  else if (flow_end_watch_on && evt_if.tvalid && evt_if.tready) flow_end_beat();
end

// Whole record of a way in the table memory
function automatic longint unsigned way_address(longint unsigned bucket, int way);
  return bucket * 256 + 64'((way % 2) * 128);
endfunction

function automatic flow_rec_t way_record(longint unsigned bucket, int way);
  longint unsigned addr = way_address(bucket, way);
  logic [511:0] low = way < 2 ? u_tab0_mem.peek_beat(addr) : u_tab1_mem.peek_beat(addr);
  return {way_top_beat(bucket, way), low};
endfunction

function automatic void way_record_write(longint unsigned bucket, int way, flow_rec_t rec);
  longint unsigned addr = way_address(bucket, way);
  logic [1023:0] bits = rec;
  if (way < 2) begin
    u_tab0_mem.poke_beat(addr, bits[511:0]);
    u_tab0_mem.poke_beat(addr + 64, bits[1023:512]);
  end else begin
    u_tab1_mem.poke_beat(addr, bits[511:0]);
    u_tab1_mem.poke_beat(addr + 64, bits[1023:512]);
  end
endfunction

// A flow's counts raised in its table record while the flow is out of the cache, just below 2^22
// segments and 2^29 bytes. The segments sent after the reload carry them past both, and the flush
// must report the sums.
task automatic test_wide_counts();
  int fillers = 8;
  int segments_before = 3;
  int segments_after = 5;
  int segment_bytes = 6;
  longint unsigned start_pkts = 4194302;
  longint unsigned start_bytes = 536870904;
  longint unsigned want_pkts = start_pkts + 64'(segments_after);
  longint unsigned want_bytes = start_bytes + 64'(segments_after * segment_bytes);
  int unsigned h1;
  int unsigned h2;
  longint unsigned bucket;
  int way;
  int unsigned flow_id;
  int written = 0;
  int ends = 0;
  flow_rec_t rec;
  longint unsigned reload_cycle;
  table_log2 = 12;
  configure();
  grant_credits(4096);
  ooo_setup();
  flow_end_watch_on = 1'b1;

  // Flow with a few segments from the initiator
  conn_new(1, 1'b0, 0, 32'h0a78_0001, 16'd46001, OOO_SERVER, 16'd80);
  conn_open(1);
  for (int i = 0; i < segments_before; i++) conn_send(1, STEP_DATA, 0, segment_bytes);
  conn_hash(1, h1, h2);
  bucket = bucket_of(h1);
  flow_id = conn_flow_id(1);
  way = int'(flow_id[9:8]);
  if (flow_id == 0 || (flow_id >> 10) != 32'(bucket)) begin
    fail($sformatf("stimulus: the model gives the flow ID %08h in bucket %0d", flow_id, bucket));
    return;
  end
  repeat (1000) @(negedge clk);

  // Datagram flows of the other buckets of the cache set push the flow out
  writeback_watch_on = 1'b1;
  for (int i = 0; i < fillers; i++) begin
    longint unsigned other = bucket % 1024 + 1024 * ((bucket / 1024 + 1 + i % 3) % 4);
    datagram_in_bucket(20 + i, other, 32'h0a79_0000);
    conn_send(20 + i, STEP_DATA, 0, 40);
  end
  repeat (3000) @(negedge clk);
  writeback_watch_on = 1'b0;
  foreach (writeback_beats[i])
    if (writeback_beats[i].bucket == bucket && writeback_beats[i].way == way) written++;
  rec = way_record(bucket, way);
  if (written == 0 || !rec.body.valid || rec.body.key != conn_key(1)) begin
    fail($sformatf(
         "stimulus: flow %08h was not written back to bucket %0d way %0d (%0d write-backs, valid %0d)",
         flow_id,
         bucket,
         way,
         written,
         rec.body.valid
         ));
    return;
  end

  // Raised counts of the initiator's direction, in the record and in the model
  rec.body.dirs[0].pkts  = REC_PKTS_W'(start_pkts);
  rec.body.dirs[0].bytes = REC_BYTES_W'(start_bytes);
  way_record_write(bucket, way, rec);
  if (mly_dpi_set_counts(frame_buf, conn_probe(1), 0, 32'(start_pkts), start_bytes) == 0) begin
    fail($sformatf("stimulus: the model holds no flow %08h", flow_id));
    return;
  end

  // Reload, then a flush
  reload_cycle = cycle;
  for (int i = 0; i < segments_after; i++) conn_send(1, STEP_DATA, 0, segment_bytes);
  repeat (1000) @(negedge clk);
  if (!bucket_read_cycle.exists(bucket) || bucket_read_cycle[bucket] < reload_cycle)
    fail($sformatf("stimulus: bucket %0d was not read after cycle %0d", bucket, reload_cycle));
  host.push_command(make_command(5, 44, 0, 0, '0));
  drain();

  foreach (flow_ends[i]) begin
    if (flow_ends[i].flow_id != flow_id || flow_ends[i].reason != END_HOST) continue;
    ends++;
    $display("wide_counts: flow %08h ended with pkts0 %0d bytes0 %0d, expected %0d and %0d",
             flow_id, flow_ends[i].pkts0, flow_ends[i].bytes0, want_pkts, want_bytes);
    if (64'(flow_ends[i].pkts0) != want_pkts || 64'(flow_ends[i].bytes0) != want_bytes)
      fail($sformatf(
           "flow-end event of flow %08h carries pkts0 %0d bytes0 %0d, expected %0d and %0d",
           flow_id,
           flow_ends[i].pkts0,
           flow_ends[i].bytes0,
           want_pkts,
           want_bytes
           ));
  end
  if (ends != 1)
    fail($sformatf("%0d flow-end events of flow %08h with reason host, expected 1", ends, flow_id));

  seen_index();
  begin
    string verdict = conn_verdict(1, 0);
    if (verdict != "") fail($sformatf("connection 1 (%s): %s", conn_name(1), verdict));
  end
endtask
