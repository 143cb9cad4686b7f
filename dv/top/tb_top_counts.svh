// Drops at a quota, dropped events and a full bad-place table, each counted against the model

// A segment past the 64 slices of the buffering window is dropped at the quota. With +quota=N the
// flow quota is N blocks, so a segment that needs one more block keeps none, and one from the
// lowest buffered range on is settled before the out-of-order path.
task automatic test_quota_drop();
  int quota = 0;
  int size = 100;
  void'($value$plusargs("quota=%d", quota));
  configure();
  if (quota > 0) config_write("QUOTA_FLOW", 32'(quota));
  grant_credits(4096);
  ooo_setup();
  conn_new(1, 1'b0, 0, 32'h0a69_0001, 16'd57001, OOO_SERVER, 16'd80);
  conn_open(1);
  seg_send(1, 0, 0, size);
  seg_acked(1, 0, size);
  if (quota == 0) begin
    seg_send(1, 0, 1000, size);
    seg_send(1, 0, 64 * 256, size);
    expect_model_count("QUOTA_DROP", 1);
    for (int offset = size; offset < 1000; offset += 300)
      seg_send(1, 0, offset, offset + 300 > 1000 ? 1000 - offset : 300);
    seg_acked(1, 0, 1000 + size);
    for (int offset = 1000 + size; offset < 64 * 256 + size; offset += 1200)
      seg_send(1, 0, offset, offset + 1200 > 64 * 256 + size ? 64 * 256 + size - offset : 1200);
    seg_acked(1, 0, 64 * 256 + size);
  end else begin
    // Record, index and one data block reach the quota of 3; the second slice is refused, and a
    // segment behind the first buffered range is then settled at once
    seg_send(1, 0, 300, size);
    seg_send(1, 0, 600, size);
    seg_send(1, 0, 450, 50);
    expect_model_count("QUOTA_DROP", 2);
    seg_send(1, 0, size, 200);
    seg_acked(1, 0, 300 + size);
    seg_send(1, 0, 300 + size, 300);
    seg_acked(1, 0, 700);
  end
  conn_close(1);
  drain();
endtask

// The event stream is held while a flush ends every flow, so flow-end events find the event queue
// full. Those that never come must be the ones counted in CNT_EVT_DROP, and the flush completion
// keeps its reserved place.
task automatic test_evt_drop(int seed);
  int flows = 160;
  void'($value$plusargs("flows=%d", flows));
  gen_defaults(flows, seed);
  mly_gen_config("ACTIVE", flows);
  mly_gen_config("UDP_PCT", 100);
  mly_gen_config("STREAM_BYTES", 100);
  mly_gen_config("MIN_PAYLOAD", 20);
  mly_gen_config("MAX_PAYLOAD", 100);
  configure();
  grant_credits(4096);
  mly_gen_start();
  send_generated(64'hffff_ffff, 1);
  drain();
  events_may_drop = 1'b1;
  host.evt_ready_pct = 0;
  host.push_command(make_command(5, 9, 0, 0, '0));
  while (host.commands.size() > 0 || host.command_now != null) @(negedge clk);
  repeat (20000) @(negedge clk);
  host.evt_ready_pct = 100;
  drain();
  if (mly_dpi_counter(mly_dpi_counter_index("FLOW_END")) != longint'(flows))
    fail($sformatf("stimulus: the model ended %0d of %0d flows",
                   mly_dpi_counter(mly_dpi_counter_index("FLOW_END")), flows));
endtask

// Inserts whose record writes fail hold bad places in seventeen buckets, so the last one finds the
// bad-place table full and takes its cache set of buckets out of use. Every flow goes on from its
// context on chip.
task automatic test_bad_place();
  int flows = 17;
  int base = 6000;
  bit [31:0] status;
  mly_frame frames[$];
  int ports[$];
  mly_frame second[$];
  int second_port[$];
  bit used_set[longint unsigned];
  mode_pickup = 1;
  configure();
  grant_credits(1024);
  u_tab0_mem.wr_err_permille = 1000;
  mly_dpi_write_fault(1);
  for (int f = 0; f < flows; f++) begin
    bit [KEY_W-1:0] key;
    int unsigned h1;
    int unsigned h2;
    longint unsigned bucket;

    // A datagram flow with its home way on tab0, alone in its cache set
    do begin
      take_flow_frames(f, base++, 1'b1, 2, frames, ports);
      for (int b = 0; b < frames[0].bytes.size(); b++) frame_buf[b] = frames[0].bytes[b];
      void'(mly_dpi_frame_key(frame_buf, frames[0].bytes.size(), key, h1, h2));
      bucket = bucket_of(h1);
    end while (h2[1] != 1'b0 || used_set.exists(bucket % 1024) || frames.size() < 2);
    used_set[bucket%1024] = 1'b1;
    send_taken(frames[0], ports[0]);
    drain();
    second.push_back(frames[1]);
    second_port.push_back(ports[1]);
  end
  u_tab0_mem.clear_errors();
  mly_dpi_write_fault(0);
  expect_model_count("MEM_WR_ERR", flows);
  expect_model_count("BAD_PLACE_FULL", 1);
  reg_read("STATUS", status);
  if (((status & mly_dpi_field("TAB_BAD_FULL")) != 0) != (mly_dpi_bad_full() != 0))
    fail($sformatf("STATUS reads %h, the bad-place table is %sfull", status,
                   mly_dpi_bad_full() != 0 ? "" : "not "));
  foreach (second[f]) send_taken(second[f], second_port[f]);
  drain();
endtask

// A copy of a connection's segment whose TCP checksum is broken, so it becomes an exception record
task automatic send_bad_checksum(int c, int side, int offset, int len);
  byte unsigned bytes[$];
  longint unsigned ts;
  int port = conn_at(c, side, offset, len, 8'h18, 8'h00, bytes);
  bytes[bytes.size()-1] ^= 8'h01;
  push_spaced(port, bytes, ts);
endtask

// Exception records of malformed frames go to queue 0 and are judged by its fill alone. With
// +starve=flow the queue that the frames' key picks has no credit and is filled by its flow, and
// every exception record must still arrive on queue 0. With +starve=0 queue 0 has no credit, and
// every exception record is either delivered once credit returns or counted in CNT_QUEUE_SKIP.
task automatic test_exc_queue();
  string starve = "flow";
  int unsigned h1;
  int unsigned h2;
  int flow_queue;
  int starved;
  int copies = 30;
  longint unsigned skipped;
  void'($value$plusargs("starve=%s", starve));
  overflow_ok = 1'b0;
  seen_on = 1'b1;
  mode_exc_malformed = 1'b1;
  event_tolerated[EVT_QUEUE_OVERFLOW] = 1'b1;
  counters_ignored.push_back("QUEUE_SKIP");
  counters_ignored.push_back("GAP_RECORDS");
  configure();
  config_write("QUEUE_MARK", 8);

  // A connection whose key picks a queue other than 0
  do begin
    bit [31:0] client = 32'h0a56_0000 | 32'($urandom_range(1, 65000));
    bit [15:0] port = 16'($urandom_range(1024, 65535));
    conn_new(1, 1'b0, 0, client, port, OOO_SERVER, 16'd80);
    conn_hash(1, h1, h2);
    flow_queue = queue_of(h2);
  end while (flow_queue == 0);
  starved = starve == "0" ? 0 : flow_queue;
  host.credit_auto[starved] = 1'b0;
  lenient[starved] = 1'b1;
  grant_credits(512);
  conn_open(1);

  // The flow's own queue fills first when it is the starved one
  if (starved != 0)
    for (int i = 0; i < 20; i++) begin
      seg_send(1, 0, i * 100, 100);
      seg_acked(1, 0, (i + 1) * 100);
    end
  for (int i = 0; i < copies; i++) send_bad_checksum(1, 0, 0, 100);
  wait_inputs_idle();
  repeat (2000) @(negedge clk);
  if (mac[0].longest_hold > int'(HOLD_LIMIT) || mac[1].longest_hold > int'(HOLD_LIMIT))
    fail($sformatf(
         "input held off %0d/%0d beats while queue %0d had no credit",
         mac[0].longest_hold,
         mac[1].longest_hold,
         starved
         ));
  if (starved == 0 && seen_records[0] != 0)
    fail($sformatf("%0d records left queue 0 without credit", seen_records[0]));

  host.credit_auto[starved] = 1'b1;
  host.give_credit(starved, 4096, 0);
  drain();
  counter_read(mly_dpi_counter_index("QUEUE_SKIP"), skipped);
  $display(
      "exc_queue: queue %0d starved, flow on queue %0d, %0d records on queue 0, QUEUE_SKIP %0d",
      starved, flow_queue, seen_records[0], skipped);
  if (starved == 0 && longint'(seen_records[0]) + skipped != longint'(copies))
    fail($sformatf(
         "%0d exception records delivered and %0d skipped, %0d sent",
         seen_records[0],
         skipped,
         copies
         ));
  if (starved != 0 && seen_records[0] != copies)
    fail($sformatf("%0d of %0d exception records on queue 0", seen_records[0], copies));
endtask
