// Segment-memory pool run dry, for builds with a small pool

localparam int unsigned POOL_FLOW_BLOCKS = 43;

// Waits until the output has been idle for the given number of cycles
task automatic wait_output_quiet(int cycles);
  int idle = 0;
  while (idle < cycles) begin
    @(negedge clk);
    idle = out_if.tvalid ? 0 : idle + 1;
  end
endtask

// Flows buffer out-of-order data until every block of the pool is held, then more flows try to
// buffer. Each full flow holds its record, its index block and 41 data blocks behind a hole at
// [100, 512), so the pool (a multiple of 43 blocks) runs dry exactly, and every later segment that
// needs a block is refused whatever the order the engines take them in. The holes are then filled,
// the refused segments sent again in order, and every stream must come out whole.
task automatic test_seg_alloc_fail();
  int extra = 8;
  int full_flows;
  bit [31:0] total;
  bit [31:0] free_blocks;
  longint unsigned value;
  longint unsigned start;
  void'($value$plusargs("extra=%d", extra));
  mode_pickup = 1;
  seg_setup();
  config_write("LOW_WATER", 0);
  reg_read("FREE_BLOCKS", total);
  if (total % POOL_FLOW_BLOCKS != 0)
    fail($sformatf("stimulus: a pool of %0d blocks is no multiple of %0d", total, POOL_FLOW_BLOCKS
         ));
  full_flows = int'(total / POOL_FLOW_BLOCKS);
  $display("seg_alloc_fail: %0d free blocks, %0d flows fill them, %0d flows come after", total,
           full_flows, extra);

  // Flows that fill the pool: 5 slices with the record and index, then 6 segments of 6 slices
  start = cycle;
  for (int c = 1; c <= full_flows + extra; c++)
    conn_new(c, 1'b0, c % 2, 32'h0a00_0001 | 32'(c) << 8, 16'(30000 + c), OOO_SERVER, 16'd80);
  for (int c = 1; c <= full_flows; c++) begin
    seg_burst(c, 0, 0, 100);
    seg_burst(c, 0, 512, 5 * 256);
    for (int k = 0; k < 6; k++) seg_burst(c, 0, (7 + 6 * k) * 256, 6 * 256);
  end
  wait_inputs_idle();
  for (int waited = 0; waited < 100000; waited += 500) begin
    reg_read("FREE_BLOCKS", free_blocks);
    if (free_blocks == 0) break;
    repeat (500) @(negedge clk);
  end
  $display("seg_alloc_fail: [%0d] %0d blocks free after %0d cycles", cycle, free_blocks,
           cycle - start);
  if (free_blocks != 0) fail($sformatf("%0d blocks free after the pool was filled", free_blocks));

  // One segment each that needs a block while none is free
  for (int c = full_flows + 1; c <= full_flows + extra; c++) begin
    seg_burst(c, 0, 0, 100);
    seg_burst(c, 0, 512, 256);
  end
  wait_inputs_idle();
  repeat (5000) @(negedge clk);
  seg_counter("SEG_ALLOC_FAIL", value);
  if (value != longint'(extra))
    fail($sformatf("CNT_SEG_ALLOC_FAIL = %0d, %0d segments found no block", value, extra));
  seg_counter("SEG_FLOW_QUOTA", value);
  if (value != 0) fail($sformatf("CNT_SEG_FLOW_QUOTA = %0d, no flow reached its quota", value));
  seg_counter("SEG_PREFIX_QUOTA", value);
  if (value != 0) fail($sformatf("CNT_SEG_PREFIX_QUOTA = %0d, no prefix reached its quota", value));
  seg_counter("QUOTA_DROP", value);
  if (value != longint'(extra))
    fail($sformatf("CNT_QUOTA_DROP = %0d, %0d segments were refused", value, extra));

  // Holes filled one flow at a time, so that no release meets a queue over its mark
  for (int c = 1; c <= full_flows + extra; c++) begin
    seg_send(c, 0, 100, 412);
    if (c > full_flows) seg_send(c, 0, 512, 256);
    wait_output_quiet(300);
  end
  for (int c = 1; c <= full_flows + extra; c++)
    seg_acked(c, 0, c > full_flows ? 768 : (7 + 36) * 256);
  seg_finish(1, full_flows + extra);
  reg_read("FREE_BLOCKS", free_blocks);
  if (free_blocks != total)
    fail($sformatf("%0d of %0d blocks free at the end", free_blocks, total));
  $display("seg_alloc_fail: %0d cycles", cycle - start);
  seg_done();
endtask

// A segment refused at the flow's quota sits above the last range of its direction. Once the
// hole below that range is filled, nothing is buffered, and the bytes of the refused segment
// must still end up inside a gap when the other side acknowledges past them.
task automatic test_quota_tail();
  int size = 900;
  string verdict;
  longint unsigned value;
  configure();
  grant_credits(4096);
  ooo_setup();
  seen_by_offset = 1'b1;
  config_write("QUOTA_FLOW", 6);
  conn_new(1, 1'b0, 0, 32'h0a47_0001, 16'd41000, OOO_SERVER, 16'd80);
  conn_open(1);
  seg_send(1, 0, 0, size);

  // Record, index block and four data blocks, which is the quota
  seg_send(1, 0, 2 * size, size);
  seg_send(1, 0, 3 * size, size);
  seg_send(1, 0, size, size);
  repeat (2000) @(negedge clk);
  seg_counter("QUOTA_DROP", value);
  if (value != 1)
    fail($sformatf("CNT_QUOTA_DROP = %0d, the segment at %0d is over quota", value, 3 * size));

  // FIN of the sender after the refused bytes, then the other side's FIN acknowledges them
  seg_acked(1, 0, 4 * size);
  conn_close(1);
  drain();
  seen_index();
  verdict = side_covered(1, 0);
  if (verdict != "") fail($sformatf("connection 1 (%s): %s", conn_name(1), verdict));
  else if (side_gaps(1, 0) != 1)
    fail($sformatf("connection 1: %0d gap records, one expected", side_gaps(1, 0)));
endtask
