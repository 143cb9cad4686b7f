// Runs from a random initial state, and line-rate runs over a full context cache

import "DPI-C" function int mly_t1_swap(input int per_10k);
import "DPI-C" function int mly_t1_pickup(
  input int flow,
  output byte unsigned bytes[],
  output int port
);
import "DPI-C" function int mly_dpi_evict(
  input byte unsigned bytes[],
  input int len,
  input longint unsigned ts
);

localparam int unsigned REST_CYCLES = 20000;

// Latest frame timestamp seen, which is the block's time while the inputs are idle
function automatic longint unsigned block_time();
  longint unsigned ts = 0;
  void'(frame_end.last(ts));
  return ts;
endfunction

task automatic free_blocks_now(output int unsigned free_blocks);
  bit [31:0] value;
  apb.read(mly_dpi_reg("FREE_BLOCKS"), value);
  free_blocks = value;
endtask

// FREE_BLOCKS reaches the count expected within REST_CYCLES
task automatic blocks_settle(string when, int unsigned want);
  int unsigned free_blocks = 0;
  for (int waited = 0; waited < int'(REST_CYCLES); waited += 64) begin
    free_blocks_now(free_blocks);
    if (free_blocks == want) return;
    repeat (64) @(negedge clk);
  end
  fail($sformatf("%s: %0d blocks free, expected %0d", when, free_blocks, want));
endtask

// Every block of the pool comes back once nothing is buffered
task automatic blocks_at_rest(string when, int unsigned total);
  blocks_settle(when, total);
endtask

// Memory that answers anywhere from 1 to 144 cycles late, with latencies drawn from +seed, and a
// table of 2**10 buckets
task automatic random_setup(output int unsigned total);
  table_log2 = 10;
  u_tab0_mem.seed({$urandom(), $urandom()});
  u_tab1_mem.seed({$urandom(), $urandom()});
  u_seg_mem.seed({$urandom(), $urandom()});
  u_tab0_mem.set_latency(1, MEM_LATENCY);
  u_tab1_mem.set_latency(1, MEM_LATENCY);
  u_seg_mem.set_latency(1, MEM_LATENCY);
  configure();
  grant_credits(4096);
  ooo_setup();
  free_blocks_now(total);
  $display("%s: %0d free blocks after reset", test_name, total);
endtask

// Handshake, [0, 100) in order and [300, 500) behind a hole. The flow then sits idle until its
// in-flight entry has drained, and the filler [100, 300) comes.
task automatic test_random_filler();
  int unsigned total;
  int idle = 300;
  void'($value$plusargs("idle=%d", idle));
  random_setup(total);
  conn_new(1, 1'b0, 0, 32'h0a5b_0001, 16'd47201, OOO_SERVER, 16'd80);
  conn_open(1);
  seg_send(1, 0, 0, 100);
  seg_acked(1, 0, 100);
  seg_send(1, 0, 300, 200);
  repeat (idle) @(negedge clk);
  ift_settle("before the filler");
  seg_send(1, 0, 100, 200);
  seg_acked(1, 0, 500);
  settle_expected("after the filler");
  ift_settle("after the filler");
  blocks_at_rest("after the filler", total);
  conn_close(1);
  ooo_verdicts(1, 1);
  ift_settle("at the end");
  blocks_at_rest("at the end", total);
endtask

// Both directions buffer two ranges and the flow drains. LOW_WATER is then raised above the free
// count, so the eviction list names the flow, which gives up its holes as gaps. The flow goes on
// in order afterwards.
task automatic test_random_evict();
  int unsigned total;
  longint unsigned value;
  random_setup(total);
  conn_new(1, 1'b0, 0, 32'h0a5c_0001, 16'd47301, OOO_SERVER, 16'd80);
  conn_open(1);
  for (int side = 0; side < 2; side++) begin
    seg_send(1, side, 0, 100);
    seg_send(1, side, 300, 200);
    seg_send(1, side, 700, 100);
  end

  // Drained with both directions buffered
  wait_inputs_idle();
  blocks_settle("after buffering", mly_dpi_free_blocks());
  ift_settle("after buffering");
  if (mly_dpi_free_blocks() == total) fail("stimulus: the model buffers nothing");

  // Eviction
  reg_write("LOW_WATER", total);
  if (mly_dpi_evict(frame_buf, conn_probe(1), block_time()) == 0)
    fail("stimulus: the model has nothing to evict");
  blocks_at_rest("after the eviction", total);
  reg_write("LOW_WATER", 1024);
  settle_expected("after the eviction");
  counter_read(mly_dpi_counter_index("SEG_EVICT"), value);
  if (value != 1) fail($sformatf("SEG_EVICT = %0d after one eviction", value));

  // In order from the end of the released ranges
  for (int side = 0; side < 2; side++) begin
    seg_acked(1, side, 800);
    seg_send(1, side, 800, 100);
    seg_acked(1, side, 900);
  end
  conn_close(1);
  settle_expected("at the end");
  ift_settle("at the end");
  blocks_at_rest("at the end", total);
endtask

// Every drawn flow picked up by one segment of direction 0, at most four to a bucket
task automatic pickup_flows(int flows);
  int in_bucket[longint unsigned];
  int most = 0;
  for (int f = 0; f < flows; f++) begin
    int port;
    int len = mly_t1_pickup(f, frame_buf, port);
    longint unsigned bucket;
    if (frame_bucket(len, bucket)) begin
      in_bucket[bucket] = in_bucket.exists(bucket) ? in_bucket[bucket] + 1 : 1;
      if (in_bucket[bucket] > most) most = in_bucket[bucket];
    end
    send_frame(port, f, len, 0);
  end
  drain();
  $display("%s: %0d flows picked up in %0d buckets, at most %0d in one", test_name, flows,
           1 << table_log2, most);
  if (most > 4) fail($sformatf("stimulus: a bucket gets %0d flows, try another seed", most));
endtask

// Flows picked up first, then 60-byte frames of drawn flows and directions at line rate with
// 400 ns memory. +swap is the share of frames, in parts per 10,000, sent right behind the next
// frame of their flow and direction.
task automatic line_rate_setup(int seed, int flows, int packets, int swap, int walk);
  int swapped;
  pace_limit = 0;
  mode_pickup = 1;
  u_tab0_mem.set_latency(MEM_LATENCY, MEM_LATENCY);
  u_tab1_mem.set_latency(MEM_LATENCY, MEM_LATENCY);
  u_seg_mem.set_latency(MEM_LATENCY, MEM_LATENCY);
  configure();
  config_write("WALK_INTERVAL", walk);
  grant_credits(65535);
  void'(mly_t1_setup(flows, seed, packets, 0));
  swapped = swap > 0 ? mly_t1_swap(swap) : 0;
  pickup_flows(flows);
  $display("%s: %0d frames, %0d of them swapped, walk interval %0d", test_name, packets, swapped,
           walk);
endtask

// Target 1 with most lookups missing a full cache: 4,096 flows in 2**14 buckets, in order
task automatic test_line_rate_full(int seed);
  int flows = 4096;
  int packets = 12000;
  int walk = 64;
  void'($value$plusargs("flows=%d", flows));
  void'($value$plusargs("packets=%d", packets));
  void'($value$plusargs("walk=%d", walk));
  table_log2 = 14;
  line_rate_setup(seed, flows, packets, 0, walk);
  offer_line_rate("LINE_RATE_FULL", packets, flows, 1'b1);
endtask

// Reordered pairs at line rate fill the park memory of the out-of-order path. The input may hold
// off here, so only the records are checked.
task automatic test_park_reorder(int seed);
  int flows = 1024;
  int packets = 20000;
  int swap = 200;
  void'($value$plusargs("flows=%d", flows));
  void'($value$plusargs("packets=%d", packets));
  void'($value$plusargs("swap=%d", swap));
  table_log2 = 14;
  line_rate_setup(seed, flows, packets, swap, 64);
  offer_line_rate("PARK_REORDER", packets, flows, 1'b0);
endtask
