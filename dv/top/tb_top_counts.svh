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
