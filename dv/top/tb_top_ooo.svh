// Out-of-order path, window edges and half-open ageing, on connections built frame by frame

localparam bit [31:0] OOO_SERVER = 32'hc0a8_0150;
localparam int unsigned HO_SWEEP_CYCLES = 16384;

// Frame of one side at a stream offset. The acknowledgment is the other side's in-order frontier,
// which only seg_acked moves, so a hole is never acknowledged by accident.
function automatic int conn_at(int c, int side, int offset, int len, bit [7:0] flags,
                               byte unsigned flip, ref byte unsigned frame[$]);
  byte unsigned payload[$];
  bit [31:0] seq = conns[c].isn[side] + 32'd1 + 32'(offset);
  bit [31:0] ack = conns[c].isn[side^1] + 32'd1 + 32'(conns[c].sent[side^1]) +
      32'(conns[c].fin[side^1]);
  for (int i = 0; i < len; i++) payload.push_back(stream_byte_of(c, side, offset + i) ^ flip);
  build_frame(frame, 1'b0, conns[c].addr[side], conns[c].addr[side^1], conns[c].port[side],
              conns[c].port[side^1], seq, ack, flags, 0, payload);
  return conns[c].rx ^ side;
endfunction

function automatic void seg_acked(int c, int side, int upto);
  conns[c].sent[side] = upto;
endfunction

task automatic push_spaced(int port, ref byte unsigned bytes[$], output longint unsigned ts);
  mly_frame frame = new();
  frame.bytes = bytes;
  wait_inputs_idle();
  repeat (FRAME_SPACING) @(negedge clk);
  mac[port].push(frame);
  while (frame.last_cycle == 0) @(negedge clk);
  ts = frame.ts;
endtask

// Frames of one side go back to back on its own input, so their order is kept
task automatic push_burst(int port, ref byte unsigned bytes[$]);
  mly_frame frame = new();
  frame.bytes = bytes;
  while (mac[port].pending.size() >= 2) @(negedge clk);
  mac[port].push(frame);
endtask

task automatic seg_send(int c, int side, int offset, int len, bit [7:0] flags = 8'h18,
                        byte unsigned flip = 8'h00);
  byte unsigned bytes[$];
  longint unsigned ts;
  int port = conn_at(c, side, offset, len, flags, flip, bytes);
  push_spaced(port, bytes, ts);
endtask

task automatic seg_burst(int c, int side, int offset, int len, bit [7:0] flags = 8'h18);
  byte unsigned bytes[$];
  int port = conn_at(c, side, offset, len, flags, 8'h00, bytes);
  push_burst(port, bytes);
endtask

// Handshake, then a pure ACK from the responder so that both windows are known
task automatic conn_open(int c);
  conn_send(c, STEP_SYN);
  conn_send(c, STEP_SYNACK);
  conn_send(c, STEP_ACK, 0);
  conn_send(c, STEP_ACK, 1);
endtask

task automatic conn_close(int c);
  seg_send(c, 0, conns[c].sent[0], 0, 8'h11);
  conns[c].fin[0] = 1'b1;
  seg_send(c, 1, conns[c].sent[1], 0, 8'h11);
  conns[c].fin[1] = 1'b1;
endtask

function automatic void conn_in_bucket(int c, longint unsigned bucket, bit [31:0] client_net);
  int unsigned h1;
  int unsigned h2;
  do begin
    conn_new(c, 1'b0, c % 2, client_net | 32'($urandom_range(1, 65000)),
             16'($urandom_range(1024, 65535)), OOO_SERVER, 16'd443);
    conn_hash(c, h1, h2);
  end while (bucket_of(h1) != bucket);
endfunction

// After reset the half-open table clears its sets for 16,384 cycles and holds the descriptors
// meanwhile. Runs that time frames against the block wait for it.
task automatic settle_after_reset();
  repeat (HO_SWEEP_CYCLES + 1000) @(negedge clk);
endtask

function automatic void ooo_setup();
  overflow_ok = 1'b0;
  seen_on = 1'b1;
endfunction

task automatic ooo_verdicts(int first, int last);
  drain();
  seen_index();
  for (int c = first; c <= last; c++) begin
    string verdict;
    if (!conns.exists(c)) continue;
    verdict = conn_verdict(c, 0);
    if (verdict != "") fail($sformatf("connection %0d (%s): %s", c, conn_name(c), verdict));
  end
endtask

// FIN and RST against the receive window. The responder advertises 8 << 7 = 1,024 bytes.
task automatic test_fin_window();
  configure();
  grant_credits(512);
  seen_on = 1'b1;
  frame_window = 16'd8;
  conn_new(1, 1'b0, 0, 32'h0a50_0001, 16'd41001, OOO_SERVER, 16'd80);
  conn_open(1);
  seg_send(1, 0, 0, 300);
  seg_acked(1, 0, 300);

  // Data up to the right edge is delivered, and its FIN on the edge is ignored
  seg_send(1, 0, 200, 1124, 8'h19);
  seg_acked(1, 0, 1324);

  // Overlapping data whose FIN lies inside the window delivers the new bytes and the FIN
  seg_send(1, 0, 1224, 300, 8'h19);
  seg_acked(1, 0, 1524);
  conns[1].fin[0] = 1'b1;

  // The FIN again, alone and with its data, is behind the FIN taken
  seg_send(1, 0, 1524, 0, 8'h11);
  seg_send(1, 0, 1224, 300, 8'h19);
  expect_model_count("OOW_FIN", 3);

  // The responder: a FIN alone one behind rcv_nxt, then RSTs on and inside the right edge
  seg_send(1, 1, 0, 100);
  seg_acked(1, 1, 100);
  seg_send(1, 1, 99, 0, 8'h11);
  seg_send(1, 1, 100 + 1024, 50);
  expect_model_count("OOW_DATA", 1);
  seg_send(1, 1, 100 + 1024, 0, 8'h04);
  expect_model_count("OOW_RST", 1);
  seg_send(1, 1, 100 + 1023, 0, 8'h04);
  expect_model_count("OOW_FIN", 4);
  expect_model_count("END_RST", 1);
  drain();
endtask

// Until the peer has sent a segment after the handshake, its window counts as 65,535 shifted by its
// scale (7 here), whatever the SYN-ACK advertised
task automatic test_window_unseen();
  int right_edge = 65535 * 128;
  configure();
  grant_credits(512);
  conn_new(2, 1'b0, 1, 32'h0a50_0002, 16'd41002, OOO_SERVER, 16'd80);
  conn_send(2, STEP_SYN);
  conn_send(2, STEP_SYNACK);
  conn_send(2, STEP_ACK, 0);
  seg_send(2, 0, 0, 200, 8'h19);
  seg_acked(2, 0, 200);
  conns[2].fin[0] = 1'b1;
  expect_model_count("OOW_FIN", 0);
  seg_send(2, 0, 201 + right_edge, 0, 8'h04);
  expect_model_count("OOW_RST", 1);
  seg_send(2, 0, 200 + right_edge, 0, 8'h04);
  expect_model_count("END_RST", 1);

  // Payload that starts exactly one window ahead is dropped
  conn_new(3, 1'b0, 0, 32'h0a50_0003, 16'd41003, OOO_SERVER, 16'd80);
  conn_send(3, STEP_SYN);
  conn_send(3, STEP_SYNACK);
  conn_send(3, STEP_ACK, 0);
  seg_send(3, 0, right_edge, 10);
  expect_model_count("OOW_DATA", 1);
  seg_send(3, 0, 0, 100);
  seg_acked(3, 0, 100);
  drain();
endtask

// FIN of in-order data on and inside the right edge, and a FIN without payload above rcv_nxt, which
// stays only with a buffered range that ends at it. The responder advertises 8 << 7 = 1,024 bytes.
task automatic test_fin_edges();
  configure();
  grant_credits(512);
  seen_on = 1'b1;
  frame_window = 16'd8;
  conn_new(1, 1'b0, 0, 32'h0a54_0001, 16'd44001, OOO_SERVER, 16'd80);
  conn_open(1);

  // In-order data that fills the window puts its FIN on the edge, outside, and the FIN alone at the
  // new rcv_nxt is taken
  seg_send(1, 0, 0, 1024, 8'h19);
  seg_acked(1, 0, 1024);
  expect_model_count("OOW_FIN", 1);
  seg_send(1, 0, 1024, 0, 8'h11);
  conns[1].fin[0] = 1'b1;
  expect_model_count("OOW_FIN", 1);

  // No range ends at the responder's FIN, so it is dropped, and the range that later reaches that
  // sequence number leaves without it
  seg_send(1, 1, 0, 100);
  seg_acked(1, 1, 100);
  seg_send(1, 1, 200, 100);
  seg_send(1, 1, 400, 0, 8'h11);
  seg_send(1, 1, 300, 100);
  seg_send(1, 1, 100, 100);
  seg_acked(1, 1, 400);

  // A FIN that ends a buffered range goes out on the range's last record
  seg_send(1, 1, 500, 100);
  seg_send(1, 1, 600, 0, 8'h11);
  seg_send(1, 1, 400, 100);
  seg_acked(1, 1, 600);
  conns[1].fin[1] = 1'b1;
  expect_model_count("OOW_FIN", 1);

  // With nothing buffered, a FIN alone above rcv_nxt is dropped uncounted as well, and the FIN at
  // rcv_nxt is then taken
  conn_new(2, 1'b0, 1, 32'h0a54_0002, 16'd44002, OOO_SERVER, 16'd80);
  conn_open(2);
  seg_send(2, 0, 0, 100);
  seg_send(2, 0, 200, 0, 8'h11);
  seg_send(2, 0, 100, 100);
  seg_acked(2, 0, 200);
  seg_send(2, 0, 200, 0, 8'h11);
  conns[2].fin[0] = 1'b1;
  expect_model_count("OOW_FIN", 1);
  ooo_verdicts(1, 2);
endtask

// A FIN that comes with out-of-order data goes out on the last record of its range, once the
// hole below it is filled, also when it is filled in two steps
task automatic test_fin_buffered();
  configure();
  grant_credits(512);
  seen_on = 1'b1;
  conn_new(1, 1'b0, 0, 32'h0a57_0001, 16'd47001, OOO_SERVER, 16'd80);
  conn_open(1);
  seg_send(1, 0, 0, 100);
  seg_acked(1, 0, 100);
  seg_send(1, 0, 200, 100, 8'h19);
  seg_send(1, 0, 100, 100);
  seg_acked(1, 0, 300);
  conns[1].fin[0] = 1'b1;

  seg_send(1, 1, 0, 100);
  seg_acked(1, 1, 100);
  seg_send(1, 1, 300, 100, 8'h19);
  seg_send(1, 1, 100, 100);
  seg_send(1, 1, 200, 100);
  seg_acked(1, 1, 400);
  conns[1].fin[1] = 1'b1;
  expect_model_count("OOW_FIN", 0);
  ooo_verdicts(1, 1);
endtask

// A closed window takes no payload, not even at rcv_nxt, and a later window update opens it again
task automatic test_zero_window();
  configure();
  grant_credits(512);
  seen_on = 1'b1;
  frame_window = 16'd0;
  conn_new(1, 1'b0, 0, 32'h0a55_0001, 16'd45001, OOO_SERVER, 16'd80);
  conn_open(1);
  seg_send(1, 0, 0, 100);
  expect_model_count("OOW_DATA", 1);

  frame_window = 16'd8;
  conn_send(1, STEP_ACK, 1);
  seg_send(1, 0, 0, 100);
  seg_acked(1, 0, 100);
  expect_model_count("OOW_DATA", 1);
  ooo_verdicts(1, 1);
endtask

// Half-open ages: the SYN-ACK restarts an entry's age, and the sweep alone frees expired entries
task automatic test_half_open_age();
  bit [31:0] occupancy;
  longint unsigned ts;
  byte unsigned bytes[$];
  configure();
  grant_credits(256);

  // One unit is 8 cycles at TIME_SHIFT 4, so the 400-unit timeout is 3,200 cycles
  config_write("HO_TIMEOUT", 400);
  config_write("HO_SYNACK_FLOOR", 0);
  conn_new(1, 1'b0, 0, 32'h0a51_0001, 16'd42001, OOO_SERVER, 16'd80);
  conn_send(1, STEP_SYN);
  repeat (2400) @(negedge clk);
  conn_send(1, STEP_SYNACK);
  repeat (2400) @(negedge clk);
  conn_send(1, STEP_ACK);
  conn_talk(1, 0, 4);
  expect_model_count("HO_PROMOTED", 1);

  // Without a SYN-ACK in between the same wait lets the entry expire, and the flow stays untracked
  conn_new(2, 1'b0, 1, 32'h0a51_0002, 16'd42002, OOO_SERVER, 16'd80);
  conn_send(2, STEP_SYN);
  repeat (2400) @(negedge clk);
  conn_send(2, STEP_SYNACK);
  repeat (4000) @(negedge clk);
  conn_send(2, STEP_ACK);
  conn_send(2, STEP_DATA, 0, 100);
  expect_model_count("HO_EXPIRED", 1);

  // Fifty SYNs, ten of them answered and kept by the floor, then one datagram moves time on
  config_write("HO_SYNACK_FLOOR", 100000);
  for (int c = 10; c < 60; c++) begin
    conn_new(c, 1'b0, c % 2, 32'h0a52_0000 | 32'(c), 16'(43000 + c), OOO_SERVER, 16'd80);
    conn_send(c, STEP_SYN);
    if (c < 20) conn_send(c, STEP_SYNACK);
  end
  repeat (4000) @(negedge clk);
  conn_new(99, 1'b1, 0, 32'h0a53_0001, 16'd5353, OOO_SERVER, 16'd53);
  void'(conn_frame(99, STEP_DATA, 0, 20, bytes));
  push_spaced(conns[99].rx, bytes, ts);
  repeat (3 * HO_SWEEP_CYCLES) @(negedge clk);
  mly_dpi_ho_sweep(ts);
  reg_read("HO_OCCUPANCY", occupancy);
  if (occupancy != mly_dpi_ho_occupancy() || occupancy != 10)
    fail($sformatf("half-open occupancy %0d after the sweep, model %0d", occupancy,
                   mly_dpi_ho_occupancy()));

  // Without the floor the answered entries go too
  config_write("HO_SYNACK_FLOOR", 0);
  void'(conn_frame(99, STEP_DATA, 0, 20, bytes));
  push_spaced(conns[99].rx, bytes, ts);
  repeat (3 * HO_SWEEP_CYCLES) @(negedge clk);
  mly_dpi_ho_sweep(ts);
  reg_read("HO_OCCUPANCY", occupancy);
  if (occupancy != mly_dpi_ho_occupancy() || occupancy != 0)
    fail($sformatf("half-open occupancy %0d after the second sweep, model %0d", occupancy,
                   mly_dpi_ho_occupancy()));
endtask

// Eight buffered ranges, then one filler that closes every hole, then in-order data at once, with
// the output stalled most of the time. Everything must leave in stream order.
task automatic test_ooo_ranges();
  int size = 80;
  configure();
  grant_credits(4096);
  ooo_setup();
  conn_new(1, 1'b0, 0, 32'h0a54_0001, 16'd44001, OOO_SERVER, 16'd80);
  conn_open(1);
  seg_send(1, 0, 0, size);
  seg_acked(1, 0, size);
  for (int i = 1; i <= 8; i++) seg_send(1, 0, 2 * i * size, size);
  expect_model_count("OOO_SEGMENTS", 8);
  host.ready_pct = 30;
  seg_burst(1, 0, size, 16 * size);
  for (int i = 0; i < 6; i++) seg_burst(1, 0, (17 + i) * size, size);
  seg_acked(1, 0, 23 * size);
  wait_inputs_idle();
  repeat (3000) @(negedge clk);
  host.ready_pct = 100;
  conn_close(1);
  ooo_verdicts(1, 1);
endtask

// The hole filler is the only packet of its flow in flight, so the hand-back meets the last retire.
// After the drain the flow goes on in order, and new flows take the freed cells.
task automatic test_handback();
  int size = 300;
  configure();
  grant_credits(2048);
  ooo_setup();
  for (int c = 1; c <= 4; c++) begin
    conn_new(c, 1'b0, c % 2, 32'h0a55_0000 | 32'(c), 16'(45000 + c), OOO_SERVER, 16'd80);
    conn_open(c);
    seg_send(c, 0, 0, size);
    seg_acked(c, 0, size);
    seg_send(c, 0, 2 * size, size);
    repeat (3000) @(negedge clk);
    seg_send(c, 0, size, size);
    seg_acked(c, 0, 3 * size);
    repeat (3000) @(negedge clk);
    seg_send(c, 0, 3 * size, size);
    seg_acked(c, 0, 4 * size);
    conn_new(c + 10, 1'b0, c % 2, 32'h0a56_0000 | 32'(c), 16'(46000 + c), OOO_SERVER, 16'd80);
    conn_open(c + 10);
    conn_talk(c + 10, 0, 4);
  end
  for (int c = 1; c <= 4; c++) conn_close(c);
  ooo_verdicts(1, 14);
endtask

// Target 2 for a cache-hit segment whose reverse direction holds a hole
task automatic test_hole_latency();
  int unsigned worst = 0;
  int size = 200;
  u_tab0_mem.set_latency(MEM_LATENCY, MEM_LATENCY);
  u_tab1_mem.set_latency(MEM_LATENCY, MEM_LATENCY);
  u_seg_mem.set_latency(MEM_LATENCY, MEM_LATENCY);
  configure();
  grant_credits(4096);
  ooo_setup();
  conn_new(1, 1'b0, 0, 32'h0a57_0001, 16'd47001, OOO_SERVER, 16'd80);
  conn_open(1);
  seg_send(1, 1, 0, size);
  seg_acked(1, 1, size);
  seg_send(1, 1, 3 * size, size);
  for (int i = 0; i < 8; i++) begin
    byte unsigned bytes[$];
    longint unsigned ts;
    int port;
    repeat (600) @(negedge clk);
    port = conn_at(1, 0, i * size, size, 8'h18, 8'h00, bytes);
    push_spaced(port, bytes, ts);
    seg_acked(1, 0, (i + 1) * size);
    repeat (2000) begin
      if (latency_of.exists(ts)) break;
      @(negedge clk);
    end
    if (!latency_of.exists(ts)) fail($sformatf("no record for in-order segment %0d", i));
    else begin
      $display("hole_latency: segment %0d took %0d cycles", i, latency_of[ts]);
      if (i > 0 && latency_of[ts] > longint'(worst)) worst = int'(latency_of[ts]);
    end
  end
  $display("TARGET2 hit_with_reverse_hole=%0d", worst);
  if (worst > HIT_LIMIT)
    fail($sformatf("cache hit with a hole in the reverse direction took %0d cycles, limit %0d", worst,
                   HIT_LIMIT));
  seg_send(1, 1, size, 2 * size);
  seg_acked(1, 1, 4 * size);
  conn_close(1);
  ooo_verdicts(1, 1);
endtask

// A long range released at once while the flow's next full-size segments arrive back to back, then
// an overlap aimed at the end of a long range, all with 400 ns memory
task automatic test_long_release();
  int size = 1400;
  int held;
  u_tab0_mem.set_latency(MEM_LATENCY, MEM_LATENCY);
  u_tab1_mem.set_latency(MEM_LATENCY, MEM_LATENCY);
  u_seg_mem.set_latency(MEM_LATENCY, MEM_LATENCY);
  configure();
  grant_credits(65535);
  ooo_setup();
  conn_new(1, 1'b0, 0, 32'h0a58_0001, 16'd48001, OOO_SERVER, 16'd80);
  conn_open(1);
  seg_send(1, 0, 0, size);
  seg_acked(1, 0, size);
  for (int i = 2; i < 12; i++) seg_send(1, 0, i * size, size);
  mac[0].clear_stats();
  mac[1].clear_stats();
  seg_burst(1, 0, size, size);
  for (int i = 12; i < 40; i++) seg_burst(1, 0, i * size, size);
  seg_acked(1, 0, 40 * size);
  wait_inputs_idle();
  held = mac[0].longest_hold > mac[1].longest_hold ? mac[0].longest_hold : mac[1].longest_hold;
  $display("long_release: input held off %0d beats at most during the release", held);
  if (held > int'(HOLD_LIMIT)) fail($sformatf("input held off %0d beats during the release", held));

  // A second long range, and a segment that overlaps its last 100 bytes with the same bytes
  for (int i = 41; i < 50; i++) seg_send(1, 0, i * size, size);
  seg_send(1, 0, 50 * size - 100, size);
  seg_send(1, 0, 40 * size, size);
  seg_acked(1, 0, 51 * size - 100);
  conn_close(1);
  ooo_verdicts(1, 1);
endtask

// A hole that straddles the sequence wrap in each direction: one closed by its filler, one
// abandoned when the other side acknowledges past it
task automatic test_wrap_hole();
  configure();
  grant_credits(2048);
  ooo_setup();
  conn_new(1, 1'b0, 0, 32'h0a59_0001, 16'd49001, OOO_SERVER, 16'd80);
  conns[1].isn[0] = 32'hffff_ffff - 700;
  conns[1].isn[1] = 32'hffff_fff0;
  conn_open(1);
  seg_send(1, 0, 0, 500);
  seg_acked(1, 0, 500);
  seg_send(1, 0, 1500, 500);
  seg_send(1, 0, 2200, 300);
  seg_send(1, 0, 500, 1000);
  seg_send(1, 0, 2000, 200);
  seg_acked(1, 0, 2500);

  seg_send(1, 1, 400, 200);
  seg_acked(1, 1, 300);
  seg_send(1, 0, 2500, 100);
  seg_acked(1, 0, 2600);
  expect_model_count("GAP_RECORDS", 1);
  seg_acked(1, 1, 600);
  seg_send(1, 1, 600, 100);
  seg_acked(1, 1, 700);
  drain();
endtask

// A conflicting segment over two buffered ranges and the hole between them, then a conflicting
// hole filler
task automatic test_conflict_span();
  if ($test$plusargs("lastwins")) mode_last_wins = 1;
  configure();
  grant_credits(2048);
  ooo_setup();
  conn_new(1, 1'b0, 0, 32'h0a5a_0001, 16'd50001, OOO_SERVER, 16'd80);
  conn_open(1);
  seg_send(1, 0, 0, 100);
  seg_acked(1, 0, 100);
  seg_send(1, 0, 300, 100);
  seg_send(1, 0, 500, 100);
  seg_send(1, 0, 350, 200, 8'h18, 8'h5a);
  expect_model_count("CONFLICT", 1);
  seg_send(1, 0, 100, 200);
  seg_acked(1, 0, 600);
  seg_send(1, 0, 600, 100);
  seg_acked(1, 0, 700);

  // A hole filler that differs from the range it reaches marks its own records as well
  seg_send(1, 0, 900, 100);
  seg_send(1, 0, 700, 250, 8'h18, 8'h5a);
  expect_model_count("CONFLICT", 2);
  seg_acked(1, 0, 1000);
  seg_send(1, 0, 1000, 100);
  seg_acked(1, 0, 1100);
  drain();
endtask

// A bucket full of established TCP flows: with all four cached a fifth is refused, and once they
// have left the cache the oldest, which holds buffered data, is replaced. The specification does not
// order a full-bucket decision against fills of its cache set by other buckets, so each step waits
// until the block has counted the one before it as the model does.
task automatic await_counter(string name);
  longint unsigned want = mly_dpi_counter(mly_dpi_counter_index(name));
  longint unsigned value = 0;
  repeat (100) begin
    counter_read(mly_dpi_counter_index(name), value);
    if (value >= want) return;
    repeat (200) @(negedge clk);
  end
  fail($sformatf("%s stayed at %0d, the step needs %0d", name, value, want));
endtask

task automatic test_full_bucket_tcp();
  longint unsigned bucket = 77;
  int size = 200;
  table_log2 = 12;
  configure();
  grant_credits(4096);
  ooo_setup();
  for (int c = 1; c <= 4; c++) begin
    conn_in_bucket(c, bucket, 32'h0a5b_0000);
    conn_open(c);
    seg_send(c, 0, 0, size);
    seg_acked(c, 0, size);
    if (c == 1) seg_send(c, 0, 2 * size, size);
  end
  conn_in_bucket(5, bucket, 32'h0a5c_0000);
  conn_open(5);
  seg_send(5, 0, 0, size);
  expect_model_count("TAB_INSERT_FAIL", 1);
  await_counter("TAB_INSERT_FAIL");

  // Four datagram flows of other buckets in the same cache set push the bucket's flows out
  for (int c = 20; c < 24; c++) begin
    int unsigned h1;
    int unsigned h2;
    do begin
      conn_new(c, 1'b1, 0, 32'h0a5d_0000 | 32'($urandom_range(1, 65000)), 16'($urandom_range(1024, 65535)),
               OOO_SERVER, 16'd53);
      conn_hash(c, h1, h2);
    end while (bucket_of(h1) % 1024 != bucket % 1024 || bucket_of(h1) == bucket);
    conn_send(c, STEP_DATA, 0, 40);
  end
  repeat (2000) @(negedge clk);
  conn_in_bucket(6, bucket, 32'h0a5e_0000);
  conn_open(6);
  seg_send(6, 0, 0, size);
  seg_acked(6, 0, size);
  expect_model_count("TAB_REPLACED", 1);
  expect_model_count("END_REPLACED", 1);
  await_counter("TAB_INSERT");
  for (int c = 2; c <= 4; c++) begin
    seg_send(c, 0, size, size);
    seg_acked(c, 0, 2 * size);
  end
  drain();
endtask

// Datagram that moves the block's time on
task automatic keepalive(int c, output longint unsigned ts);
  byte unsigned bytes[$];
  void'(conn_frame(c, STEP_DATA, 0, 16, bytes));
  push_spaced(conns[c].rx, bytes, ts);
endtask

// Each timeout of the age walk: idle, closed, and two holes of one direction with data behind them
task automatic test_age_kinds();
  longint unsigned ts;
  table_log2 = 6;
  configure();
  config_write("WALK_INTERVAL", 4);
  config_write("IDLE_TIMEOUT", 1500);
  config_write("CLOSED_TIMEOUT", 200);
  config_write("HOLE_TIMEOUT", 300);
  void'(mly_dpi_set("AGE_EACH_FRAME", 1));
  grant_credits(2048);
  ooo_setup();
  settle_after_reset();
  conn_new(1, 1'b0, 0, 32'h0a60_0001, 16'd51001, OOO_SERVER, 16'd80);
  conn_open(1);
  seg_send(1, 0, 0, 300);
  seg_acked(1, 0, 300);
  conn_new(2, 1'b0, 1, 32'h0a60_0002, 16'd51002, OOO_SERVER, 16'd80);
  conn_open(2);
  conn_talk(2, 0, 4);
  conn_new(3, 1'b0, 0, 32'h0a60_0003, 16'd51003, OOO_SERVER, 16'd80);
  conn_open(3);
  seg_send(3, 0, 0, 200);
  seg_acked(3, 0, 200);
  seg_send(3, 0, 400, 200);
  seg_send(3, 0, 800, 200);
  conn_new(99, 1'b1, 0, 32'h0a60_0063, 16'd5353, OOO_SERVER, 16'd53);
  for (int i = 0; i < 48; i++) begin
    repeat (400) @(negedge clk);
    keepalive(99, ts);
  end
  expect_model_count("HOLE_EXPIRED", 2);
  expect_model_count("END_IDLE", 2);
  expect_model_count("END_FIN", 1);
  drain();
endtask

// The walk finds a flow idle while one of its packets waits on a table miss. The age command parks
// behind the packet, the packet is delivered, and the flow stays.
task automatic test_age_miss();
  longint unsigned bucket = 5;
  longint unsigned ts;
  longint unsigned sent_cycle;
  byte unsigned bytes[$];
  int port;
  table_log2 = 12;
  configure();
  config_write("WALK_INTERVAL", 0);
  config_write("IDLE_TIMEOUT", 500);
  grant_credits(2048);
  ooo_setup();
  settle_after_reset();
  conn_in_bucket(1, bucket, 32'h0a61_0000);
  conn_open(1);
  seg_send(1, 0, 0, 200);
  seg_acked(1, 0, 200);

  // Four datagram flows of the same cache set push the flow out of the cache
  for (int c = 20; c < 24; c++) begin
    int unsigned h1;
    int unsigned h2;
    do begin
      conn_new(c, 1'b1, 0, 32'h0a62_0000 | 32'($urandom_range(1, 65000)),
               16'($urandom_range(1024, 65535)), OOO_SERVER, 16'd53);
      conn_hash(c, h1, h2);
    end while (bucket_of(h1) % 1024 != bucket % 1024 || bucket_of(h1) == bucket);
    conn_send(c, STEP_DATA, 0, 40);
  end
  repeat (4400) @(negedge clk);

  // The packet's read is slow, and the walk's reads of the first buckets are fast
  u_tab0_mem.set_latency(3000, 3000);
  u_tab1_mem.set_latency(3000, 3000);
  port = conn_at(1, 0, 200, 200, 8'h18, 8'h00, bytes);
  push_spaced(port, bytes, ts);
  seg_acked(1, 0, 400);
  sent_cycle = cycle;
  repeat (40) @(negedge clk);
  u_tab0_mem.set_latency(20, 20);
  u_tab1_mem.set_latency(20, 20);
  config_write("WALK_INTERVAL", 1);
  mly_dpi_age(ts);
  repeat (2000) @(negedge clk);
  if (!bucket_read_cycle.exists(bucket) || bucket_read_cycle[bucket] < sent_cycle)
    fail("the walk did not read the flow's bucket while its packet waited");
  else if (latency_of.exists(ts))
    fail($sformatf("the packet came out %0d cycles after its frame, before the walk's read",
                   latency_of[ts]));
  expect_model_count("END_IDLE", 4);
  seg_send(1, 0, 400, 100);
  seg_acked(1, 0, 500);
  mly_dpi_age(ts);
  ooo_verdicts(1, 1);
endtask

// Flush with traffic running, then a flush of a quiet table. Which packets meet a flow before its
// flush command is free, so the streams are checked against their own bytes and not the model.
task automatic test_flush_traffic(int seed);
  bit [KEY_W-1:0] none = '0;
  int done = 0;
  int ends[int unsigned];
  int starts = 0;
  mode_pickup = 1;
  table_log2 = 8;
  configure();
  grant_credits(4096);
  gen_defaults(64, seed);
  mly_gen_config("ACTIVE", 32);
  mly_gen_config("PICKUP", 1);
  mly_gen_config("FIN", 0);
  mly_gen_config("STREAM_BYTES", 20000);
  mly_gen_start();
  scoreboard_on = 1'b0;
  seen_on = 1'b1;
  fork
    send_generated(3000, 1);
    begin
      repeat (20000) @(negedge clk);
      host.push_command(make_command(5, 1, 0, 0, none));
    end
  join
  wait_inputs_idle();
  repeat (5000) @(negedge clk);
  host.push_command(make_command(5, 2, 0, 0, none));
  repeat (20000) @(negedge clk);

  // Every flow that sent records ended once, and both flushes completed
  while (host.events.size() > 0) begin
    event_t e = host.events.pop_front();
    if (e.body.etype == EVT_CMD_DONE) begin
      if (e.body.status != 0) fail($sformatf("flush %0d completed with status %0d", e.body.tag, e.body.status));
      done++;
    end else if (e.body.etype == EVT_FLOW_END) begin
      if (e.body.reason != END_HOST) fail($sformatf("flow %08h ended with reason %0d", e.body.flow_id, e.body.reason));
      ends[e.body.flow_id] = ends.exists(e.body.flow_id) ? ends[e.body.flow_id] + 1 : 1;
    end
  end
  if (done != 2) fail($sformatf("%0d of 2 flush completions", done));
  foreach (seen_next[k]) begin
    int unsigned id;
    void'($sscanf(k, "%h.", id));
    if (seen_faults[k] != 0) fail($sformatf("stream %s: records out of stream order", k));
    if (!ends.exists(id)) fail($sformatf("flow %08h sent records but never ended", id));
  end
  foreach (ends[id]) begin
    starts++;
    if (ends[id] != 1) fail($sformatf("flow %08h ended %0d times", id, ends[id]));
  end
  $display("flush_traffic: %0d flows ended, %0d streams", starts, seen_next.size());
  while (host.records.size() > 0) void'(host.records.pop_front());
  $display("TEST PASSED");
  if (errors != 0) $fatal(1, "flush_traffic: %0d errors", errors);
  $finish;
endtask

// Bytes of one node of tshark's raw TCP stream following: node 0 lines start in column 0, node 1
// lines with a tab
function automatic void tshark_bytes(string path, int node, ref byte unsigned bytes[$]);
  int desc = $fopen(path, "r");
  string line;
  bytes.delete();
  if (desc == 0) return;
  while ($fgets(line, desc) != 0) begin
    int first = 0;
    bit tabbed;
    bit hex = 1'b1;
    while (line.len() > 0 && (line[line.len()-1] == "\n" || line[line.len()-1] == "\r"))
      line = line.substr(0, line.len() - 2);
    tabbed = line.len() > 0 && line[0] == "\t";
    if (tabbed) first = 1;
    if (line.len() <= first || int'(tabbed) != node) continue;
    for (int i = first; i < line.len(); i++)
      if (!((line[i] >= "0" && line[i] <= "9") || (line[i] >= "a" && line[i] <= "f"))) hex = 1'b0;
    if (!hex || (line.len() - first) % 2 != 0) continue;
    for (int i = first; i < line.len(); i += 2) begin
      int unsigned value;
      void'($sscanf(line.substr(i, i + 1), "%h", value));
      bytes.push_back(8'(value));
    end
  end
  $fclose(desc);
endfunction

// A committed trace through the block, and its streams against tshark's TCP stream following. Only
// traces whose overlapping bytes agree are used.
task automatic test_tshark();
  string name = "tcp_inorder";
  string path;
  string keys[$];
  int ordinal_of[string];
  chandle pcap;
  int len;
  longint unsigned ts;
  int checked = 0;
  void'($value$plusargs("trace=%s", name));
  path = {cases_dir, "/", name, ".pcap"};

  // tshark numbers TCP conversations in the order their first packet appears
  pcap = mly_dpi_pcap_open(path);
  if (pcap == null) $fatal(1, "no trace %s", name);
  while (mly_dpi_pcap_next(pcap, frame_buf, len, ts) != 0) begin
    bit [KEY_W-1:0] key;
    int unsigned h1;
    int unsigned h2;
    flow_key_t fkey;
    string text;
    if (mly_dpi_frame_key(frame_buf, len, key, h1, h2) == 0) continue;
    fkey = flow_key_t'(key);
    if (fkey.proto != PROTO_TCP) continue;
    text = $sformatf("%h", key);
    if (!ordinal_of.exists(text)) begin
      ordinal_of[text] = keys.size();
      keys.push_back(text);
    end
  end
  mly_dpi_pcap_close(pcap);

  trace_modes(name);
  configure();
  grant_credits(256);
  seen_on = 1'b1;
  flow_of_key_on = 1'b1;
  replay_trace(name);
  drain();

  foreach (keys[n]) begin
    string follow = $sformatf("tshark_%s_%0d.txt", name, n);
    if ($system($sformatf("tshark -r %s -q -z follow,tcp,raw,%0d > %s 2>/dev/null", path, n, follow)) != 0)
      fail($sformatf("tshark could not follow stream %0d of %s", n, path));
    for (int d = 0; d < 2; d++) begin
      byte unsigned want[$];
      string stream;
      tshark_bytes(follow, d, want);
      if (!flow_of_key.exists(keys[n])) begin
        if (want.size() != 0) fail($sformatf("stream %0d node %0d: no flow for its key", n, d));
        continue;
      end
      stream = $sformatf("%08h.%0d", flow_of_key[keys[n]], d);
      if (!seen_bytes.exists(stream)) seen_bytes[stream] = {};
      if (seen_bytes[stream] != want)
        fail($sformatf("stream %0d node %0d: the block delivered %0d bytes, tshark follows %0d%s", n, d,
                       seen_bytes[stream].size(), want.size(),
                       seen_bytes[stream].size() == want.size() ? " that differ" : ""));
      else checked++;
    end
  end
  $display("tshark: %0d stream directions of %s agree with tshark", checked, name);
  if (checked == 0) fail("no stream was compared with tshark");
endtask

// Segment-buffer runs: which bytes eviction and quotas take is the design's choice within the
// specification, so each stream is checked against the bytes sent. It must cover every offset up to
// the end once, in order, and every byte delivered must be the byte sent there.
function automatic string side_covered(int c, int side);
  int tag = c * 2 + side;
  string key;
  if (conns[c].sent[side] == 0) return "";
  if (!seen_tagged.exists(tag) || seen_tagged[tag].size() != 1)
    return $sformatf("side %0d: stream not found once", side);
  key = seen_tagged[tag][0];
  if (seen_faults[key] != 0) return $sformatf("side %0d: records out of stream order", side);
  if (seen_next[key] != longint'(conns[c].sent[side]))
    return $sformatf("side %0d: stream covered to %0d of %0d", side, seen_next[key], conns[c].sent[side]);
  foreach (seen_byte_at[key][offset])
    if (seen_byte_at[key][offset] != stream_byte_of(c, side, int'(offset)))
      return $sformatf("side %0d: byte %0d differs", side, offset);
  return "";
endfunction

function automatic int side_gaps(int c, int side);
  int tag = c * 2 + side;
  if (!seen_tagged.exists(tag) || seen_tagged[tag].size() != 1) return -1;
  return seen_gaps[seen_tagged[tag][0]];
endfunction

task automatic seg_setup();
  configure();
  grant_credits(8192);
  scoreboard_on = 1'b0;
  seen_on = 1'b1;
  seen_by_offset = 1'b1;
endtask

task automatic seg_finish(int first, int last);
  longint unsigned quiet = 0;
  wait_inputs_idle();
  while (quiet < 20000) begin
    int waiting = host.records.size();
    @(negedge clk);
    quiet = host.records.size() == waiting ? quiet + 1 : 0;
    host.records.delete();
  end
  seen_index();
  for (int c = first; c <= last; c++) begin
    string verdict;
    if (!conns.exists(c)) continue;
    verdict = side_covered(c, 0);
    if (verdict == "") verdict = side_covered(c, 1);
    if (verdict != "") fail($sformatf("connection %0d (%s): %s", c, conn_name(c), verdict));
  end
endtask

task automatic seg_counter(string name, output longint unsigned value);
  counter_read(mly_dpi_counter_index(name), value);
  $display("%s: %s = %0d", test_name, name, value);
endtask

// Segment-memory counts and free blocks of a run without eviction, against the model
task automatic seg_model_counts();
  string names[$] = '{"QUOTA_DROP", "SEG_FLOW_QUOTA", "SEG_PREFIX_QUOTA", "SEG_ALLOC_FAIL", "OOO_DROP"};
  longint unsigned value;
  bit [31:0] free_blocks;
  foreach (names[i]) begin
    seg_counter(names[i], value);
    if (value != mly_dpi_counter(mly_dpi_counter_index(names[i])))
      fail($sformatf("counter %s = %0d, expected %0d", names[i], value,
                     mly_dpi_counter(mly_dpi_counter_index(names[i]))));
  end
  reg_read("FREE_BLOCKS", free_blocks);
  if (free_blocks != mly_dpi_free_blocks())
    fail($sformatf("FREE_BLOCKS reads %0d, expected %0d", free_blocks, mly_dpi_free_blocks()));
endtask

task automatic seg_done();
  while (host.events.size() > 0) void'(host.events.pop_front());
  if (errors != 0) $fatal(1, "%s: %0d errors", test_name, errors);
  $display("TEST PASSED");
  $finish;
endtask

// Many flows buffer more than the segment memory keeps above LOW_WATER, so the oldest are evicted.
// Each flow holds 10 blocks (record, index and 8 data blocks) and 80 may stay held, so at least 8 of
// the 16 must give up their data. An evicted flow's only hole becomes one gap of [size, 2 * size),
// and its filler then comes too late to deliver anything.
task automatic test_seg_pressure();
  bit [31:0] total;
  bit [31:0] free_blocks;
  longint unsigned evicted;
  longint unsigned gaps;
  int gapped = 0;
  int size = 256;
  seg_setup();
  reg_read("FREE_BLOCKS", total);
  config_write("LOW_WATER", total > 80 ? total - 80 : 1);
  for (int c = 1; c <= 16; c++) begin
    conn_new(c, 1'b0, c % 2, 32'h0a63_0000 | 32'(c), 16'(52000 + c), OOO_SERVER, 16'd80);
    conn_open(c);
    seg_send(c, 0, 0, size);
    seg_acked(c, 0, size);
    for (int k = 0; k < 8; k++) seg_send(c, 0, (2 + k) * size, size);
  end
  repeat (5000) @(negedge clk);
  reg_read("FREE_BLOCKS", free_blocks);
  if (free_blocks < total - 80)
    fail($sformatf("eviction stopped at %0d free blocks, LOW_WATER is %0d", free_blocks, total - 80));
  for (int c = 1; c <= 16; c++) begin
    seg_send(c, 0, size, size);
    seg_acked(c, 0, 10 * size);
    seg_send(c, 0, 10 * size, size);
    seg_acked(c, 0, 11 * size);
    conn_close(c);
  end
  seg_finish(1, 16);
  seg_counter("SEG_EVICT", evicted);
  seg_counter("GAP_RECORDS", gaps);

  // One gap of one slice per evicted flow, and every other byte delivered
  for (int c = 1; c <= 16; c++) begin
    int count = side_gaps(c, 0);
    string key;
    if (count < 0) continue;
    key = seen_tagged[c*2][0];
    if (count > 1) fail($sformatf("connection %0d: %0d gap records", c, count));
    else if (seen_byte_at[key].size() != conns[c].sent[0] - count * size)
      fail($sformatf("connection %0d: %0d data bytes with %0d gaps, %0d sent", c, seen_byte_at[key].size(),
                     count, conns[c].sent[0]));
    gapped += count;
  end
  $display("seg_pressure: %0d flows evicted, %0d streams with a gap", evicted, gapped);
  if (evicted < 8) fail($sformatf("%0d flows evicted, at least 8 must be", evicted));
  if (gaps != evicted || gapped != int'(evicted))
    fail($sformatf("%0d gap records counted and %0d seen for %0d evicted flows", gaps, gapped, evicted));
  repeat (2000) @(negedge clk);
  reg_read("FREE_BLOCKS", free_blocks);
  if (free_blocks != total) fail($sformatf("%0d of %0d blocks free at the end", free_blocks, total));
  seg_done();
endtask

// Stream offset that one side has reached at the output so far
function automatic longint unsigned side_progress(int c, int side);
  seen_index();
  if (!seen_tagged.exists(c * 2 + side) || seen_tagged[c*2+side].size() != 1) return 0;
  return seen_next[seen_tagged[c*2+side][0]];
endfunction

// A hole, one segment behind it, then the filler: the segment comes out with the filler when it was
// buffered, and only when it is sent again when its blocks were refused
task automatic seg_probe(int c, int first, int ahead, int len, output bit buffered);
  seg_send(c, 0, 0, first);
  seg_acked(c, 0, first);
  seg_send(c, 0, ahead, len);
  seg_send(c, 0, first, ahead - first);
  seg_acked(c, 0, ahead);
  repeat (3000) @(negedge clk);
  buffered = side_progress(c, 0) == longint'(ahead + len);
  if (!buffered && side_progress(c, 0) != longint'(ahead))
    fail($sformatf("connection %0d reached offset %0d after its filler", c, side_progress(c, 0)));
  seg_send(c, 0, ahead, len);
  seg_acked(c, 0, ahead + len);
endtask

// The reassembly record counts against QUOTA_FLOW: at 2 blocks no data block is left for a flow,
// at 3 exactly one
task automatic test_seg_quota();
  longint unsigned refused;
  bit [31:0] total;
  bit [31:0] free_blocks;
  bit buffered[3];
  model_fed = 1'b1;
  seg_setup();
  reg_read("FREE_BLOCKS", total);
  for (int c = 1; c <= 2; c++) begin
    config_write("QUOTA_FLOW", c + 1);
    conn_new(c, 1'b0, 0, 32'h0a64_0000 | 32'(c), 16'(53000 + c), OOO_SERVER, 16'd80);
    conn_open(c);
    seg_probe(c, 100, 400, 50, buffered[c]);
    conn_close(c);
  end
  if (buffered[1]) fail("with QUOTA_FLOW 2 a data block was given besides the record and the index");
  if (!buffered[2]) fail("with QUOTA_FLOW 3 no data block was given");
  seg_finish(1, 2);
  seg_counter("SEG_FLOW_QUOTA", refused);
  if (refused == 0) fail("no allocation was refused by the flow quota");
  repeat (2000) @(negedge clk);
  seg_model_counts();
  reg_read("FREE_BLOCKS", free_blocks);
  if (free_blocks != total) fail($sformatf("%0d of %0d blocks free at the end", free_blocks, total));
  seg_done();
endtask

// Flows of one source prefix together hold at most QUOTA_PREFIX blocks, while flows of other
// prefixes buffer as usual. Every buffering flow needs at least two blocks, so at most three of the
// four flows of the prefix can buffer.
task automatic test_seg_prefix();
  longint unsigned refused;
  int taken = 0;
  bit buffered[7];
  model_fed = 1'b1;
  seg_setup();
  config_write("QUOTA_PREFIX", 6);
  for (int c = 1; c <= 6; c++) begin
    bit [31:0] client = c <= 4 ? 32'h0a65_0700 | 32'(c) : 32'h0a66_0000 | 32'(c << 8);
    conn_new(c, 1'b0, c % 2, client, 16'(54000 + c), OOO_SERVER, 16'd80);
    conn_open(c);
  end

  // Every flow buffers its segment before any filler comes, so the prefix holds them together
  for (int c = 1; c <= 6; c++) begin
    seg_send(c, 0, 0, 200);
    seg_acked(c, 0, 200);
    seg_send(c, 0, 600, 50);
  end
  for (int c = 1; c <= 6; c++) begin
    seg_send(c, 0, 200, 400);
    seg_acked(c, 0, 600);
  end
  repeat (3000) @(negedge clk);
  for (int c = 1; c <= 6; c++) begin
    buffered[c] = side_progress(c, 0) == 650;
    seg_send(c, 0, 600, 50);
    seg_acked(c, 0, 650);
    conn_close(c);
  end
  for (int c = 1; c <= 4; c++) taken += int'(buffered[c]);
  $display("seg_prefix: %0d of 4 flows of one prefix buffered", taken);
  if (taken == 0 || taken > 3) fail($sformatf("%0d of 4 flows of one prefix buffered under a quota of 6 blocks", taken));
  if (!buffered[5] || !buffered[6]) fail("a flow of another prefix could not buffer");
  seg_finish(1, 6);
  seg_counter("SEG_PREFIX_QUOTA", refused);
  if (refused == 0) fail("no allocation was refused by the prefix quota");
  repeat (2000) @(negedge clk);
  seg_model_counts();
  seg_done();
endtask

// A ninth range is dropped, and its bytes come out inside a gap once the other side acknowledges
// past the hole
task automatic test_ninth_range();
  int size = 100;
  configure();
  grant_credits(2048);
  ooo_setup();
  conn_new(1, 1'b0, 0, 32'h0a67_0001, 16'd55001, OOO_SERVER, 16'd80);
  conn_open(1);
  seg_send(1, 0, 0, size);
  seg_acked(1, 0, size);
  for (int i = 1; i <= 9; i++) seg_send(1, 0, 2 * i * size, size);
  expect_model_count("RANGE_DROP", 1);
  for (int i = 1; i <= 8; i++) seg_send(1, 0, (2 * i - 1) * size, size);
  seg_acked(1, 0, 17 * size);
  seg_send(1, 0, 19 * size, size);
  seg_acked(1, 0, 20 * size);
  seg_send(1, 1, 0, 50);
  seg_acked(1, 1, 50);
  expect_model_count("GAP_RECORDS", 1);
  drain();
endtask

// Errors on the segment port: no wrong byte is delivered, no block is lost, and every stream is
// still covered once
task automatic test_seg_errors();
  bit [31:0] total;
  bit [31:0] free_blocks;
  longint unsigned read_errors;
  longint unsigned write_errors;
  int size = 300;
  seg_setup();
  reg_read("FREE_BLOCKS", total);
  u_seg_mem.rd_err_permille = 30;
  u_seg_mem.wr_err_permille = 30;
  for (int c = 1; c <= 12; c++) begin
    conn_new(c, 1'b0, c % 2, 32'h0a68_0000 | 32'(c), 16'(56000 + c), OOO_SERVER, 16'd80);
    conn_open(c);
    seg_send(c, 0, 0, size);
    seg_acked(c, 0, size);
    for (int k = 5; k > 1; k--) seg_send(c, 0, k * size, size);
    seg_send(c, 0, 3 * size - 50, 100);
    seg_send(c, 0, size, size);
    seg_acked(c, 0, 6 * size);
    seg_send(c, 0, 6 * size, size);
    seg_acked(c, 0, 7 * size);
    conn_send(c, STEP_ACK, 1);
    conn_close(c);
  end
  seg_finish(1, 12);
  u_seg_mem.rd_err_permille = 0;
  u_seg_mem.wr_err_permille = 0;
  seg_counter("SEG_RD_ERR", read_errors);
  seg_counter("SEG_WR_ERR", write_errors);
  if (read_errors + write_errors == 0) fail("no segment-port error was counted");

  // Each burst that the memory failed counts once, and a read of a line whose write failed not at all
  if ($test$plusargs("exact_counts")) begin
    if (read_errors != u_seg_mem.rd_err_count)
      fail(
          $sformatf(
          "SEG_RD_ERR = %0d, the memory failed %0d read bursts", read_errors, u_seg_mem.rd_err_count
          ));
    if (write_errors != u_seg_mem.wr_err_count)
      fail($sformatf(
           "SEG_WR_ERR = %0d, the memory failed %0d write bursts",
           write_errors,
           u_seg_mem.wr_err_count
           ));
  end
  repeat (2000) @(negedge clk);
  reg_read("FREE_BLOCKS", free_blocks);
  if (free_blocks != total) fail($sformatf("%0d of %0d blocks free at the end", free_blocks, total));
  seg_error_events(1'b0);
  seg_done();
endtask

// Memory-error events of the segment port against the bursts the memory failed. Flow-table events
// are passed over, as in every run without +mem_events. When events were dropped, each kind may
// have lost some, and together they must make up CNT_EVT_DROP.
task automatic seg_error_events(bit drops_wanted);
  longint unsigned read_events = 0;
  longint unsigned write_events = 0;
  longint unsigned failed_reads;
  longint unsigned failed_writes;
  longint unsigned dropped;
  longint unsigned quiet = 0;

  // Quiet memory and event stream
  while (quiet < 2000) begin
    int waiting = host.events.size();
    @(negedge clk);
    quiet = host.events.size() == waiting && u_seg_mem.idle() ? quiet + 1 : 0;
  end
  failed_reads  = u_seg_mem.rd_err_count;
  failed_writes = u_seg_mem.wr_err_count;

  // Fields and kinds
  while (host.events.size() > 0) begin
    event_t seen = host.events.pop_front();
    event_body_t want = '0;
    if (seen.body.etype != EVT_MEM_ERROR || seen.body.status[1:0] != 2'd2) continue;
    want.etype  = EVT_MEM_ERROR;
    want.status = seen.body.status;
    if (seen.body != want)
      fail($sformatf("segment memory-error event with fields other than status set: %h", seen.body
           ));
    if (seen.body.status == 4'h2) read_events++;
    else if (seen.body.status == 4'h6) write_events++;
    else fail($sformatf("segment memory-error event with status %h", seen.body.status));
  end

  // Counts
  seg_counter("EVT_DROP", dropped);
  $display("%s: %0d read and %0d write memory-error events, the memory failed %0d and %0d bursts",
           test_name, read_events, write_events, failed_reads, failed_writes);
  if (dropped == 0) begin
    if (read_events != failed_reads)
      fail($sformatf(
           "%0d read memory-error events, the memory failed %0d read bursts",
           read_events,
           failed_reads
           ));
    if (write_events != failed_writes)
      fail($sformatf(
           "%0d write memory-error events, the memory failed %0d write bursts",
           write_events,
           failed_writes
           ));
  end else begin
    if (read_events > failed_reads || write_events > failed_writes)
      fail($sformatf(
           "%0d read and %0d write memory-error events for %0d and %0d failed bursts",
           read_events,
           write_events,
           failed_reads,
           failed_writes
           ));
    if (read_events + write_events + dropped != failed_reads + failed_writes)
      fail($sformatf(
           "%0d memory-error events and %0d dropped, the memory failed %0d bursts",
           read_events + write_events,
           dropped,
           failed_reads + failed_writes
           ));
  end
  if (drops_wanted && dropped == 0) fail("no event was dropped while the event stream was held");
endtask

// Buffered segments fail every write while the host holds the event stream, so the segment port
// has more memory-error events than it and the event queue can keep. Nothing else may send an
// event during the hold, because every drop is taken for a memory-error event. Read errors come
// after the hold, when the holes are filled.
task automatic test_seg_event_drop();
  bit [31:0] total;
  bit [31:0] free_blocks;
  longint unsigned read_errors;
  longint unsigned write_errors;
  int size = 300;
  int connections = 16;
  void'($value$plusargs("connections=%d", connections));
  seg_setup();
  reg_read("FREE_BLOCKS", total);
  for (int c = 1; c <= connections; c++) begin
    conn_new(c, 1'b0, c % 2, 32'h0a69_0000 | 32'(c), 16'(57000 + c), OOO_SERVER, 16'd80);
    conn_open(c);
    seg_send(c, 0, 0, size);
    seg_acked(c, 0, size);
  end
  wait_inputs_idle();
  repeat (2000) @(negedge clk);

  // Held stream, failing writes
  host.evt_ready_pct = 0;
  u_seg_mem.wr_err_permille = 1000;
  for (int c = 1; c <= connections; c++) for (int k = 5; k > 1; k--) seg_send(c, 0, k * size, size);
  wait_inputs_idle();
  while (!u_seg_mem.idle()) @(negedge clk);
  repeat (2000) @(negedge clk);
  u_seg_mem.wr_err_permille = 0;
  host.evt_ready_pct = 100;

  // Holes filled with some reads failing
  u_seg_mem.rd_err_permille = 30;
  for (int c = 1; c <= connections; c++) begin
    seg_send(c, 0, size, size);
    seg_acked(c, 0, 6 * size);
    seg_send(c, 0, 6 * size, size);
    seg_acked(c, 0, 7 * size);
    conn_send(c, STEP_ACK, 1);
    conn_close(c);
  end
  seg_finish(1, connections);
  u_seg_mem.rd_err_permille = 0;

  seg_counter("SEG_RD_ERR", read_errors);
  seg_counter("SEG_WR_ERR", write_errors);
  if (read_errors != u_seg_mem.rd_err_count)
    fail($sformatf(
         "SEG_RD_ERR = %0d, the memory failed %0d read bursts", read_errors, u_seg_mem.rd_err_count
         ));
  if (write_errors != u_seg_mem.wr_err_count)
    fail(
        $sformatf(
        "SEG_WR_ERR = %0d, the memory failed %0d write bursts", write_errors, u_seg_mem.wr_err_count
        ));
  repeat (2000) @(negedge clk);
  reg_read("FREE_BLOCKS", free_blocks);
  if (free_blocks != total)
    fail($sformatf("%0d of %0d blocks free at the end", free_blocks, total));
  seg_error_events(1'b1);
  seg_done();
endtask
