// Context manager testbench with 32 cache sets, 64 buckets, 160 flows, 64 entries and 64 slots, so most lookups hit a
// full set, and the full count of write-back credits
module tb_ctxm_sets;
  tb_ctxm #(
      .WB_CREDITS(192),
      .SETS      (32),
      .BUCKETS   (64),
      .MAX_FLOWS (160),
      .CELLS     (16),
      .SLOTS     (64)
  ) u_tb ();
endmodule
