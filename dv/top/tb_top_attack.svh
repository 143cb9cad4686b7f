// Attack traffic and moves of a flow's context, with frames built here

/* verilator lint_off UNUSEDSIGNAL */  // DPI outputs, header fields and input numbers used in part

localparam real FLOOD_RATE = 148.8 / 360.0;
localparam int unsigned FRAME_SPACING = 24;
localparam byte unsigned STREAM_TAG = 8'hc5;
localparam int unsigned HO_SET_MASK = 16383;

typedef enum int {
  STEP_SYN,
  STEP_SYNACK,
  STEP_ACK,
  STEP_DATA,
  STEP_FIN
} step_e;

// One conversation, whose side 0 is the client that sends the SYN
typedef struct {
  bit udp;
  int rx;
  bit [31:0] addr[2];
  bit [15:0] port[2];
  bit [31:0] isn[2];
  int sent[2];
  bit fin[2];
} conn_t;

conn_t conns[int];

// Window field of every TCP frame built here
bit [15:0] frame_window = 16'hffff;

// Frame assembly
function automatic void put16(ref byte unsigned frame[$], input bit [15:0] value);
  frame.push_back(value[15:8]);
  frame.push_back(value[7:0]);
endfunction

function automatic void put32(ref byte unsigned frame[$], input bit [31:0] value);
  put16(frame, value[31:16]);
  put16(frame, value[15:0]);
endfunction

function automatic bit [31:0] sum_words(input bit [31:0] sum, ref byte unsigned frame[$],
                                        input int first, input int count);
  for (int i = 0; i < count; i += 2)
  sum += {16'h0, frame[first+i], i + 1 < count ? frame[first+i+1] : 8'h00};
  return sum;
endfunction

function automatic bit [15:0] fold_sum(input bit [31:0] sum);
  sum = {16'h0, sum[15:0]} + {16'h0, sum[31:16]};
  sum = {16'h0, sum[15:0]} + {16'h0, sum[31:16]};
  return ~sum[15:0];
endfunction

// IPv4 TCP or UDP frame, padded to 60 bytes, with 0, 4 (MSS) or 8 (MSS and window scale 7) bytes
// of options
function automatic void build_frame(
    ref byte unsigned frame[$], input bit udp, input bit [31:0] src, input bit [31:0] dst,
    input bit [15:0] sport, input bit [15:0] dport, input bit [31:0] seq, input bit [31:0] ack,
    input bit [7:0] flags, input int options, ref byte unsigned payload[$]);
  int l4_len = (udp ? 8 : 20 + options) + payload.size();
  bit [31:0] sum;
  bit [15:0] check;
  frame.delete();

  // Ethernet and IPv4
  put32(frame, 32'h0200_0000);
  put16(frame, 16'h0001);
  put32(frame, 32'h0200_0000);
  put16(frame, 16'h0002);
  put16(frame, 16'h0800);
  put16(frame, 16'h4500);
  put16(frame, 16'(20 + l4_len));
  put16(frame, sport ^ dport);
  put16(frame, 16'h0000);
  put16(frame, {8'd64, udp ? 8'd17 : 8'd6});
  put16(frame, 16'h0000);
  put32(frame, src);
  put32(frame, dst);
  check = fold_sum(sum_words(0, frame, 14, 20));
  frame[24] = check[15:8];
  frame[25] = check[7:0];

  // Transport header and payload
  put16(frame, sport);
  put16(frame, dport);
  if (udp) begin
    put16(frame, 16'(l4_len));
    put16(frame, 16'h0000);
  end else begin
    put32(frame, seq);
    put32(frame, ack);
    put16(frame, {4'((20 + options) / 4), 4'h0, flags});
    put16(frame, frame_window);
    put32(frame, 32'h0000_0000);
    if (options >= 4) put32(frame, 32'h0204_05b4);
    if (options >= 8) put32(frame, 32'h0103_0307);
  end
  foreach (payload[i]) frame.push_back(payload[i]);

  // Checksum with the pseudo-header
  sum   = sum_words(0, frame, 26, 8) + 32'(udp ? 17 : 6) + 32'(l4_len);
  check = fold_sum(sum_words(sum, frame, 34, l4_len));
  if (udp && check == 0) check = 16'hffff;
  frame[udp?40 : 50] = check[15:8];
  frame[udp?41 : 51] = check[7:0];
  while (frame.size() < 60) frame.push_back(8'h00);
endfunction

// Stream bytes start with a tag naming the connection and side, so output streams can be matched
// to connections without the flow ID
function automatic byte unsigned stream_byte_of(int c, int side, int offset);
  bit [31:0] x;
  case (offset)
    0: return STREAM_TAG;
    1: return 8'(c >> 8);
    2: return 8'(c);
    3: return 8'(side);
    default: begin
      x = 32'(c) * 32'h9e37_79b1 ^ 32'(side) * 32'h85eb_ca6b ^ 32'(offset) * 32'hc2b2_ae35;
      x ^= x >> 15;
      x *= 32'h2c1b_3c6d;
      x ^= x >> 12;
      return x[7:0];
    end
  endcase
endfunction

function automatic void conn_new(int c, bit udp, int rx, bit [31:0] client, bit [15:0] client_port,
                                 bit [31:0] server, bit [15:0] server_port);
  conn_t n;
  n.udp = udp;
  n.rx = rx;
  n.addr[0] = client;
  n.addr[1] = server;
  n.port[0] = client_port;
  n.port[1] = server_port;
  n.isn[0] = $urandom();
  n.isn[1] = $urandom();
  n.sent[0] = 0;
  n.sent[1] = 0;
  n.fin[0] = 1'b0;
  n.fin[1] = 1'b0;
  conns[c] = n;
endfunction

// Next frame of a connection, and the input it arrives on
function automatic int conn_frame(int c, step_e kind, int side, int len,
                                  ref byte unsigned frame[$]);
  byte unsigned payload[$];
  bit [31:0] seq;
  bit [31:0] ack;
  bit [7:0] flags = 8'h18;
  int options = 0;
  if (kind == STEP_SYN) side = 0;
  if (kind == STEP_SYNACK) side = 1;
  seq = conns[c].isn[side] + 1 + 32'(conns[c].sent[side]) + 32'(conns[c].fin[side]);
  ack = conns[c].isn[side^1] + 1 + 32'(conns[c].sent[side^1]) + 32'(conns[c].fin[side^1]);
  case (kind)
    STEP_SYN: begin
      seq = conns[c].isn[0];
      ack = 0;
      flags = 8'h02;
      options = 8;
    end
    STEP_SYNACK: begin
      seq = conns[c].isn[1];
      ack = conns[c].isn[0] + 1;
      flags = 8'h12;
      options = 8;
    end
    STEP_ACK: flags = 8'h10;
    STEP_FIN: flags = 8'h11;
    default:
    for (int i = 0; i < len; i++)
    payload.push_back(stream_byte_of(c, side, conns[c].sent[side] + i));
  endcase
  build_frame(frame, conns[c].udp, conns[c].addr[side], conns[c].addr[side^1], conns[c].port[side],
              conns[c].port[side^1], seq, ack, flags, options, payload);
  if (kind == STEP_DATA) conns[c].sent[side] += len;
  if (kind == STEP_FIN) conns[c].fin[side] = 1'b1;
  return conns[c].rx ^ side;
endfunction

// Hashes of a connection's key, from the model
function automatic void conn_hash(int c, output int unsigned h1, output int unsigned h2);
  byte unsigned frame[$];
  byte unsigned none[$];
  bit [KEY_W-1:0] key;
  build_frame(frame, conns[c].udp, conns[c].addr[0], conns[c].addr[1], conns[c].port[0],
              conns[c].port[1], conns[c].isn[0], 0, 8'h02, 0, none);
  foreach (frame[i]) frame_buf[i] = frame[i];
  void'(mly_dpi_frame_key(frame_buf, frame.size(), key, h1, h2));
endfunction

// The half-open set index is H2[15:2]
function automatic int ho_set_of(int c);
  int unsigned h1;
  int unsigned h2;
  conn_hash(c, h1, h2);
  return int'((h2 >> 2) & HO_SET_MASK);
endfunction

function automatic int queue_of(int unsigned h2);
  return int'(((h2 & 32'hffff) * 32'(queue_count)) >> 16);
endfunction

function automatic longint unsigned bucket_of(int unsigned h1);
  return longint'(32'(h1 & ((32'd1 << table_log2) - 32'd1)));
endfunction

// A new client of the server whose key falls into the given half-open set
function automatic void conn_in_set(int c, int set, int rx, bit [31:0] server);
  do conn_new(c, 1'b0, rx, {8'd10, 24'($urandom())}, 16'($urandom_range(1024, 65535)), server,
              16'd80); while (ho_set_of(c) != set);
endfunction

// One frame at a time, well apart from the one before, so the merge and the model see one order
task automatic conn_send(int c, step_e kind, int side = 0, int len = 0);
  byte unsigned bytes[$];
  mly_frame frame = new();
  int port;
  if (verbose) begin
    int unsigned h1;
    int unsigned h2;
    conn_hash(c, h1, h2);
    $display("[%0d] connection %0d step %0d side %0d: bucket %0d home way %0d half-open set %0d",
             cycle, c, kind, side, bucket_of(h1), h2 & 3, (h2 >> 2) & HO_SET_MASK);
  end
  port = conn_frame(c, kind, side, len, bytes);
  frame.bytes = bytes;
  wait_inputs_idle();
  repeat (FRAME_SPACING) @(negedge clk);
  mac[port].push(frame);
  while (frame.last_cycle == 0) @(negedge clk);
endtask

// Data both ways, alternating sides, then a FIN from each side
task automatic conn_talk(int c, int first_side, int segments);
  for (int i = 0; i < segments; i++)
    conn_send(c, STEP_DATA, first_side ^ (i % 2), $urandom_range(40, 900));
  conn_send(c, STEP_FIN, 0);
  conn_send(c, STEP_FIN, 1);
endtask

// Output streams as the host sees them, by flow ID and direction
bit seen_on = 1'b0;
bit seen_inside;
longint unsigned seen_next[string];
byte unsigned seen_bytes[string][$];
int seen_gaps[string];
int seen_faults[string];
bit seen_pickup[string];
bit seen_by_offset = 1'b0;
longint unsigned seen_at;
byte unsigned seen_byte_at[string][longint unsigned];
int seen_records[NUM_QUEUES];
string seen_tagged[int][$];

function automatic void seen_beat();
  out_hdr_t hdr = out_hdr_t'(out_if.tuser);
  string key = $sformatf("%08h.%0d", hdr.flow_id, hdr.dir);
  if (!seen_inside) begin
    seen_records[out_if.tdest]++;
    if (hdr.rtype == REC_DATA || hdr.rtype == REC_GAP) begin
      if (!seen_next.exists(key)) begin
        seen_next[key]   = 0;
        seen_gaps[key]   = 0;
        seen_faults[key] = 0;
        seen_pickup[key] = 1'b0;
      end
      if (hdr.offset != seen_next[key]) seen_faults[key]++;
      if (hdr.rtype == REC_GAP) seen_gaps[key]++;
      if (hdr.flags.pickup) seen_pickup[key] = 1'b1;
      seen_next[key] = hdr.offset + 64'(hdr.len);
    end
  end
  if (!seen_inside) seen_at = hdr.offset;
  if (hdr.rtype == REC_DATA)
    for (int i = 0; i < 64; i++)
    if (out_if.tkeep[i]) begin
      seen_bytes[key].push_back(out_if.tdata[8*i+:8]);
      if (seen_by_offset) seen_byte_at[key][seen_at] = out_if.tdata[8*i+:8];
      seen_at++;
    end
  seen_inside = !out_if.tlast;
endfunction

initial
  forever begin
    @(posedge clk);
    if (!rst_n) seen_inside = 1'b0;
    else if (seen_on && out_if.tvalid && out_if.tready) seen_beat();
  end

function automatic void seen_index();
  seen_tagged.delete();
  foreach (seen_bytes[k])
  if (seen_bytes[k].size() >= 4 && seen_bytes[k][0] == STREAM_TAG)
    seen_tagged[int'({seen_bytes[k][1], seen_bytes[k][2]})*2+int'(seen_bytes[k][3])].push_back(k);
endfunction

// Empty when the side's bytes came out once, in order, exactly as sent. A negative want_pickup
// skips the flag check.
function automatic string side_verdict(int c, int side, int want_pickup);
  string key;
  int total = conns[c].sent[side];
  int tag = c * 2 + side;
  if (total == 0) return "";
  if (!seen_tagged.exists(tag)) return $sformatf("side %0d: none of its %0d bytes", side, total);
  if (seen_tagged[tag].size() != 1)
    return $sformatf("side %0d: bytes in %0d streams", side, seen_tagged[tag].size());
  key = seen_tagged[tag][0];
  if (seen_faults[key] != 0) return $sformatf("side %0d: records out of stream order", side);
  if (seen_gaps[key] != 0) return $sformatf("side %0d: %0d gap records", side, seen_gaps[key]);
  if (seen_bytes[key].size() != total)
    return $sformatf("side %0d: %0d of %0d bytes", side, seen_bytes[key].size(), total);
  for (int i = 0; i < total; i++)
  if (seen_bytes[key][i] != stream_byte_of(c, side, i))
    return $sformatf("side %0d: byte %0d differs", side, i);
  if (want_pickup >= 0 && int'(seen_pickup[key]) != want_pickup)
    return $sformatf("side %0d: flags.pickup is %0d", side, seen_pickup[key]);
  return "";
endfunction

function automatic string conn_verdict(int c, int want_pickup);
  string first = side_verdict(c, 0, want_pickup);
  string second = side_verdict(c, 1, want_pickup);
  if (first == "") return second;
  if (second == "") return first;
  return {first, ", ", second};
endfunction

function automatic string conn_name(int c);
  return $sformatf(
      "%0d.%0d.%0d.%0d:%0d to %0d.%0d.%0d.%0d:%0d",
      conns[c].addr[0][31:24],
      conns[c].addr[0][23:16],
      conns[c].addr[0][15:8],
      conns[c].addr[0][7:0],
      conns[c].port[0],
      conns[c].addr[1][31:24],
      conns[c].addr[1][23:16],
      conns[c].addr[1][15:8],
      conns[c].addr[1][7:0],
      conns[c].port[1]
  );
endfunction

function automatic void expect_model_count(string name, longint unsigned want);
  longint unsigned value = mly_dpi_counter(mly_dpi_counter_index(name));
  if (value != want)
    fail($sformatf("stimulus: the model counts %0d in %s, the scenario needs %0d", value, name, want
         ));
endfunction

// Handshakes whose half-open entries are evicted or expire before the completing ACK. Each flow is
// then picked up from its first later segment and must deliver every byte from the first data byte.
task automatic test_pickup_evicted();
  bit [31:0] server = 32'hc000_020a;
  int set;
  mode_pickup = 1;
  configure();
  grant_credits(256);
  seen_on = 1'b1;

  // Expiry of an entry that has seen its SYN-ACK
  conn_new(1, 1'b0, 1, 32'h0a4d_0001, 16'd40001, server, 16'd80);
  config_write("HO_TIMEOUT", 64);
  config_write("HO_SYNACK_FLOOR", 64);
  conn_send(1, STEP_SYN);
  conn_send(1, STEP_SYNACK);
  repeat (3000) @(negedge clk);
  conn_send(1, STEP_ACK);
  conn_talk(1, 0, 6);
  config_write("HO_TIMEOUT", 32'hffff_ffff);
  config_write("HO_SYNACK_FLOOR", 32'hffff_ffff);

  // Three more handshakes fill the set with SYN-ACK entries, then a SYN evicts the oldest before
  // the completing ACK
  conn_new(2, 1'b0, 0, 32'h0a4d_0002, 16'd40002, server, 16'd80);
  set = ho_set_of(2);
  conn_send(2, STEP_SYN);
  conn_send(2, STEP_SYNACK);
  for (int i = 20; i < 24; i++) begin
    conn_in_set(i, set, i % 2, server);
    conn_send(i, STEP_SYN);
    if (i < 23) conn_send(i, STEP_SYNACK);
  end
  conn_send(2, STEP_ACK);
  conn_talk(2, 0, 6);

  // The same eviction, but the server speaks first and becomes the initiator
  conn_new(3, 1'b0, 1, 32'h0a4d_0003, 16'd40003, server, 16'd80);
  set = ho_set_of(3);
  conn_send(3, STEP_SYN);
  conn_send(3, STEP_SYNACK);
  for (int i = 30; i < 34; i++) begin
    conn_in_set(i, set, i % 2, server);
    conn_send(i, STEP_SYN);
    if (i < 33) conn_send(i, STEP_SYNACK);
  end
  conn_talk(3, 1, 6);

  // A SYN-only entry pushed out by four SYNs, so its SYN-ACK finds nothing
  conn_new(4, 1'b0, 0, 32'h0a4d_0004, 16'd40004, server, 16'd80);
  set = ho_set_of(4);
  conn_send(4, STEP_SYN);
  for (int i = 40; i < 44; i++) begin
    conn_in_set(i, set, 0, server);
    conn_send(i, STEP_SYN);
  end
  conn_send(4, STEP_SYNACK);
  conn_send(4, STEP_ACK);
  conn_talk(4, 0, 4);

  // Eight SYNs into the set of a SYN-ACK entry evict only SYN-only entries, so this one completes
  conn_new(5, 1'b0, 1, 32'h0a4d_0005, 16'd40005, server, 16'd80);
  set = ho_set_of(5);
  conn_send(5, STEP_SYN);
  conn_send(5, STEP_SYNACK);
  for (int i = 50; i < 58; i++) begin
    conn_in_set(i, set, 1, server);
    conn_send(i, STEP_SYN);
  end
  conn_send(5, STEP_ACK);
  conn_talk(5, 0, 4);

  expect_model_count("HO_EXPIRED", 1);
  expect_model_count("HO_EVICT_SYNACK", 2);
  expect_model_count("HO_EVICT_SYN", 6);
  expect_model_count("HO_PROMOTED", 1);
  drain();
  seen_index();
  for (int c = 1; c <= 5; c++) begin
    string verdict = conn_verdict(c, c == 5 ? 0 : 1);
    if (verdict != "") fail($sformatf("connection %0d (%s): %s", c, conn_name(c), verdict));
  end
endtask

// Inserts into one bucket wait for each other, so a flow's first records and its fill of the cache
// can come hundreds of cycles after its frame. This waits until every record expected outside the
// stalled queue has left. With +nosettle traffic goes on at once and the cache is not checked.
task automatic settle_outside(int stalled);
  if ($test$plusargs("nosettle")) return;
  for (int waited = 0; waited < 40000; waited++) begin
    int outside = 0;
    foreach (expected[k])
    foreach (expected[k][i]) if (expected[k][i].queue_index != stalled) outside++;
    if (outside == 0) break;
    @(negedge clk);
  end
  repeat (300) @(negedge clk);
endtask

// Table reads of chosen buckets, shown with +verbose
bit traced_buckets[longint unsigned];
always @(posedge clk) begin
  if (verbose && tab0_if.arvalid && tab0_if.arready && traced_buckets.exists(
          64'(tab0_if.araddr) >> 8
      ))
    $display("[%0d] tab0 read bucket %0d", cycle, 64'(tab0_if.araddr) >> 8);
  if (verbose && tab1_if.arvalid && tab1_if.arready && traced_buckets.exists(
          64'(tab1_if.araddr) >> 8
      ))
    $display("[%0d] tab1 read bucket %0d", cycle, 64'(tab1_if.araddr) >> 8);
end

// Two flows on a queue without credit drain from their engine and reload many times, from the cache
// and from the table, while their earlier records wait in the queue. The engine a context lands on
// cannot be seen at the ports, so background datagrams keep every engine busy and the twelve
// reloads make it very likely that some land on another engine than the one before.
task automatic test_engine_move();
  int unsigned h1;
  int unsigned h2;
  int flows[2] = '{201, 202};
  longint unsigned bucket[2];
  int fillers[2][$];
  int background[$];
  int per_bucket[longint unsigned];
  int stalled;
  int waiting = 0;
  string reads = "";
  longint unsigned sent_at[2];
  pace_limit = 0;

  // Eight buckets share a cache set, so the fillers of one flow find room in the other seven
  table_log2 = 13;
  configure();

  // Flows, fillers in their cache sets and background flows, none of the others on the stalled queue
  conn_new(flows[0], 1'b0, 0, 32'h0a58_0001, 16'd50001, 32'hc000_0214, 16'd80);
  conn_hash(flows[0], h1, h2);
  stalled   = queue_of(h2);
  bucket[0] = bucket_of(h1);
  do begin
    conn_new(flows[1], 1'b0, 1, {8'd10, 24'($urandom())}, 16'($urandom_range(1024, 65535)),
             32'hc000_0214, 16'd80);
    conn_hash(flows[1], h1, h2);
    bucket[1] = bucket_of(h1);
  end while (queue_of(
      h2
  ) != stalled || bucket[1] % 1024 == bucket[0] % 1024);
  for (int k = 0; k < 2; k++) begin
    int c = 1000 + 100 * k;
    while (fillers[k].size() < 24) begin
      longint unsigned b;
      conn_new(c, 1'b1, $urandom_range(0, 1), {8'd10, 24'($urandom())}, 16'($urandom_range(
               1024, 65535)), 32'hc000_0215, 16'd53);
      conn_hash(c, h1, h2);
      b = bucket_of(h1);
      if (b % 1024 != bucket[k] % 1024 || b == bucket[k]) continue;
      if (queue_of(h2) == stalled || (per_bucket.exists(b) && per_bucket[b] >= 4)) continue;
      per_bucket[b] = per_bucket.exists(b) ? per_bucket[b] + 1 : 1;
      fillers[k].push_back(c);
      c++;
    end
  end
  for (int c = 300; background.size() < 32; c++) begin
    do begin
      conn_new(c, 1'b1, $urandom_range(0, 1), {8'd10, 24'($urandom())}, 16'($urandom_range(
               1024, 65535)), 32'hc000_0216, 16'd53);
      conn_hash(c, h1, h2);
    end while (queue_of(
        h2
    ) == stalled);
    background.push_back(c);
  end

  if (!$test$plusargs("nostall")) host.credit_auto[stalled] = 1'b0;
  foreach (bucket[k]) traced_buckets[bucket[k]] = 1'b1;
  grant_credits(512);
  seen_on = 1'b1;
  foreach (flows[k]) begin
    conn_send(flows[k], STEP_SYN);
    conn_send(flows[k], STEP_SYNACK);
    conn_send(flows[k], STEP_ACK);
  end

  repeat (500) @(negedge clk);

  // Six live periods per flow. After even rounds eight new flows fill each cache set, three into
  // free lines at most and then at least four in round-robin order, so the contexts are evicted and
  // odd rounds reload from the table. Even rounds reload from the cache.
  for (int round = 0; round < 6; round++) begin
    foreach (flows[k]) begin
      sent_at[k] = cycle;
      if (verbose) $display("[%0d] flow %0d round %0d", cycle, k, round);
      conn_send(flows[k], STEP_DATA, round % 2, $urandom_range(60, 600));
    end
    repeat (12) begin
      conn_send(background[$urandom_range(0, background.size()-1)], STEP_DATA, $urandom_range(0, 1),
                $urandom_range(20, 400));
    end
    settle_outside(stalled);
    foreach (flows[k]) begin
      bit read = bucket_read_cycle.exists(bucket[k]) && bucket_read_cycle[bucket[k]] >= sent_at[k];
      reads = {reads, read ? "T" : "c"};
      if (round % 2 == 1 && !read && !$test$plusargs("nosettle"))
        fail($sformatf("flow %0d kept its context in the cache through eight fills of its set", k));
    end
    if (round % 2 == 0)
      foreach (fillers[k])
      for (int i = 0; i < 8; i++)
      conn_send(fillers[k][4*round+i], STEP_DATA, 0, $urandom_range(20, 200));
    settle_outside(stalled);
  end

  // Every record of the two flows waited for this release
  repeat (500) @(negedge clk);
  foreach (expected[k])
    foreach (expected[k][i]) if (expected[k][i].queue_index == stalled) waiting++;
  $display(
      "engine_move: queue %0d holds %0d records; lookups by round and flow (T table, c cache): %s",
      stalled, waiting, reads);
  if (seen_records[stalled] != 0)
    fail($sformatf("%0d records left queue %0d without credit", seen_records[stalled], stalled));
  if (waiting < 14) fail($sformatf("only %0d records wait on the stalled queue", waiting));
  host.credit_auto[stalled] = 1'b1;
  host.give_credit(stalled, 512, 0);
  drain();
  seen_index();
  foreach (flows[k]) begin
    string verdict = conn_verdict(flows[k], 0);
    if (verdict != "") fail($sformatf("flow %0d (%s): %s", k, conn_name(flows[k]), verdict));
  end
endtask

// Target 3: a spoofed SYN flood at 148.8 Mpps on rx0 toward four servers, with legitimate clients
// on rx0 and their servers on rx1. Mid-stream pickup is off unless +pickup is given, so by default a
// connection counts only when its handshake came through the half-open table. The flood runs alone
// for +warm cycles, which fills the table to about 98%. A SYN-ACK follows its SYN by +answer cycles
// (10 us by default), or by a delay drawn uniformly from +answer to +answer_max, the time in which
// four more flood SYNs into the set would push a SYN-only entry out.
task automatic test_syn_flood();
  bit [31:0] servers[4] = '{32'hc633_6401, 32'hc633_6402, 32'hc633_6403, 32'hc633_6404};
  int total = 2000;
  int warm = 320000;
  int spacing = 40;
  int answer = 3600;
  int answer_max = 0;
  int next = 0;
  int finished = 0;
  int delivered = 0;
  longint unsigned start;
  longint unsigned flood_sent = 0;
  longint unsigned flood_cycles;
  bit [31:0] occupancy;
  int active[$];
  longint unsigned due[int];
  mly_frame last[int];
  int script[int][$];
  mly_frame ready[2][$];
  byte unsigned none[$];
  void'($value$plusargs("conns=%d", total));
  void'($value$plusargs("warm=%d", warm));
  void'($value$plusargs("spacing=%d", spacing));
  void'($value$plusargs("answer=%d", answer));
  void'($value$plusargs("answer_max=%d", answer_max));
  pace_limit  = 0;
  mode_pickup = $test$plusargs("pickup");
  configure();

  // Register defaults for time and the half-open table
  config_write("TIME_SHIFT", 10);
  config_write("HO_TIMEOUT", 32'h0080_0000);
  config_write("HO_SYNACK_FLOOR", 32'h0010_0000);
  config_write("HO_STEP0", 32'h0001_8000);
  config_write("HO_STEP1", 32'h0002_c000);
  config_write("HO_STEP2", 32'h0003_e000);
  config_write("HO_STEP3", 32'h0004_f000);
  config_write("IDLE_TIMEOUT", 32'h1000_0000);
  config_write("CLOSED_TIMEOUT", 32'h0080_0000);
  config_write("HOLE_TIMEOUT", 32'h0010_0000);
  grant_credits(1024);
  seen_on = 1'b1;
  mac[0].clear_stats();
  mac[1].clear_stats();
  start = cycle;
  fork
    begin
      while (cycle < start + longint'(warm)) @(negedge clk);
      reg_read("HO_OCCUPANCY", occupancy);
      $display("syn_flood: half-open occupancy %0d when the first connection starts", occupancy);
    end
  join_none

  while (finished < total) begin
    @(negedge clk);

    // Connections start at a fixed spacing once the flood has run for a while
    while (next < total && cycle >= start + longint'(warm) + longint'(next) * longint'(spacing)) begin
      int c = 1000 + next;
      int count = 2 + int'($urandom_range(0, 2));
      conn_new(c, 1'b0, 0, 32'hac10_0000 + 32'(next), 16'($urandom_range(1024, 65535)),
               servers[next%4], 16'd80);
      script[c].push_back(STEP_SYN);
      script[c].push_back(STEP_SYNACK);
      script[c].push_back(STEP_ACK);
      for (int i = 0; i < 2 * count; i++)
      script[c].push_back(int'(STEP_DATA) | (i % 2) << 4 | $urandom_range(16, i % 2 == 1 ? 700 : 300
                          ) << 8);
      script[c].push_back(int'(STEP_FIN));
      script[c].push_back(int'(STEP_FIN) | 1 << 4);
      active.push_back(c);
      last[c] = null;
      due[c]  = cycle;
      next++;
    end

    // A connection sends its next frame some time after its last one went in
    for (int i = 0; i < active.size(); i++) begin
      int c = active[i];
      int step;
      int port;
      byte unsigned bytes[$];
      mly_frame frame;
      if (last[c] != null) begin
        if (last[c].last_cycle != 0) begin
          last[c] = null;
          due[c]  = cycle + longint'($urandom_range(FRAME_SPACING, 100));
          if (script[c].size() > 0 && script[c][0] == int'(STEP_SYNACK)) begin
            int unsigned delay = answer;
            if (answer_max > answer) delay = $urandom_range(answer, answer_max);
            due[c] += longint'(delay);
          end
        end
        continue;
      end
      if (cycle < due[c]) continue;
      if (script[c].size() == 0) begin
        active.delete(i);
        i--;
        finished++;
        continue;
      end
      step = script[c].pop_front();
      port = conn_frame(c, step_e'(step & 15), (step >> 4) & 1, step >> 8, bytes);
      frame = new();
      frame.bytes = bytes;
      ready[port].push_back(frame);
      last[c] = frame;
    end

    // The flood takes every rx0 slot that no legitimate frame needs, at its own pace
    if (mac[0].pending.size() < 2) begin
      if (ready[0].size() > 0) begin
        mac[0].push(ready[0].pop_front());
      end else if (real'(cycle - start) >= real'(flood_sent) / FLOOD_RATE) begin
        byte unsigned bytes[$];
        mly_frame frame = new();
        build_frame(bytes, 1'b0, $urandom(), servers[$urandom_range(0, 3)], 16'($urandom_range(
                    1024, 65535)), 16'd80, $urandom(), 0, 8'h02, 4, none);
        frame.bytes = bytes;
        mac[0].push(frame);
        flood_sent++;
      end
    end
    if (mac[1].pending.size() < 2 && ready[1].size() > 0) mac[1].push(ready[1].pop_front());
  end
  flood_cycles = cycle - start;
  wait_inputs_idle();
  $display(
      "syn_flood: %0d SYNs in %0d cycles, %.1f Mpps at 360 MHz, rx0 held off %0d beats at most",
      flood_sent, flood_cycles, 360.0 * real'(flood_sent) / real'(flood_cycles),
      mac[0].longest_hold);
  if (real'(flood_sent) < 0.99 * FLOOD_RATE * real'(flood_cycles))
    fail($sformatf("the flood ran at %.1f Mpps", 360.0 * real'(flood_sent) / real'(flood_cycles)));

  drain();
  seen_index();
  for (int i = 0; i < total; i++) begin
    string verdict = conn_verdict(1000 + i, mode_pickup ? -1 : 0);
    if (verdict == "") delivered++;
    else $display("TARGET3 miss: connection %0d (%s): %s", i, conn_name(1000 + i), verdict);
  end
  $display("TARGET3 delivered=%0d of %0d", delivered, total);
  if (delivered * 100 < total * 99)
    fail($sformatf("%0d of %0d legitimate connections delivered, target 99%%", delivered, total));
endtask

// Four closed flows fill a bucket and leave the cache, then a fifth flow of the bucket replaces the
// one seen longest ago
task automatic test_replace_closed();
  int unsigned h1;
  int unsigned h2;
  longint unsigned bucket;
  int per_bucket[longint unsigned];
  int fillers = 0;
  configure();
  grant_credits(256);
  seen_on = 1'b1;
  conn_new(401, 1'b0, 0, 32'h0a63_0001, 16'd30001, 32'hc000_0220, 16'd80);
  conn_hash(401, h1, h2);
  bucket = bucket_of(h1);
  for (int c = 402; c <= 405; c++)
    do begin
      conn_new(c, 1'b0, c % 2, {8'd10, 24'($urandom())}, 16'($urandom_range(1024, 65535)),
               32'hc000_0220, 16'd80);
      conn_hash(c, h1, h2);
    end while (bucket_of(
        h1
    ) != bucket);

  for (int c = 401; c <= 404; c++) begin
    conn_send(c, STEP_SYN);
    conn_send(c, STEP_SYNACK);
    conn_send(c, STEP_ACK);
    conn_talk(c, 0, 2);
  end
  drain();

  // Eight new flows in the other buckets of the cache set push the four out of the cache
  for (int c = 410; fillers < 8; c++) begin
    longint unsigned b;
    conn_new(c, 1'b1, 0, {8'd10, 24'($urandom())}, 16'($urandom_range(1024, 65535)), 32'hc000_0221,
             16'd53);
    conn_hash(c, h1, h2);
    b = bucket_of(h1);
    if (b % 1024 != bucket % 1024 || b == bucket || (per_bucket.exists(b) && per_bucket[b] >= 3))
      continue;
    per_bucket[b] = per_bucket.exists(b) ? per_bucket[b] + 1 : 1;
    conn_send(c, STEP_DATA, 0, 64);
    fillers++;
  end
  drain();

  conn_send(405, STEP_SYN);
  conn_send(405, STEP_SYNACK);
  conn_send(405, STEP_ACK);
  conn_talk(405, 0, 2);
  expect_model_count("TAB_REPLACED", 1);
  drain();
  seen_index();
  for (int c = 401; c <= 405; c++) begin
    string verdict = conn_verdict(c, 0);
    if (verdict != "") fail($sformatf("connection %0d (%s): %s", c, conn_name(c), verdict));
  end
endtask

// Four new flows of one bucket arrive back to back, so their inserts overlap in the table, and
// each bucket gets its own mix of home ways
task automatic test_bucket_inserts();
  int unsigned h1;
  int unsigned h2;
  configure();
  grant_credits(256);
  seen_on = 1'b1;
  for (int b = 0; b < 8; b++) begin
    longint unsigned bucket;
    int first = 500 + 10 * b;
    conn_new(first, 1'b1, 0, {8'd10, 24'($urandom())}, 16'($urandom_range(1024, 65535)),
             32'hc000_0230, 16'd53);
    conn_hash(first, h1, h2);
    bucket = bucket_of(h1);
    for (int c = first + 1; c < first + 4; c++)
    do begin
      conn_new(c, 1'b1, c % 2, {8'd10, 24'($urandom())}, 16'($urandom_range(1024, 65535)),
               32'hc000_0230, 16'd53);
      conn_hash(c, h1, h2);
    end while (bucket_of(
        h1
    ) != bucket);
    for (int c = first; c < first + 4; c++) begin
      byte unsigned bytes[$];
      mly_frame frame = new();
      int port = conn_frame(c, STEP_DATA, 0, 64 + c % 64, bytes);
      frame.bytes = bytes;
      if (verbose) begin
        conn_hash(c, h1, h2);
        $display("[%0d] connection %0d: bucket %0d home way %0d", cycle, c, bucket, h2 & 3);
      end
      wait_inputs_idle();
      repeat (FRAME_SPACING) @(negedge clk);
      mac[port].push(frame);
    end
    drain();
  end
  seen_index();
  for (int c = 500; c < 580; c++)
    if (conns.exists(c)) begin
      string verdict = conn_verdict(c, 0);
      if (verdict != "") fail($sformatf("connection %0d (%s): %s", c, conn_name(c), verdict));
    end
endtask

/* verilator lint_on UNUSEDSIGNAL */
