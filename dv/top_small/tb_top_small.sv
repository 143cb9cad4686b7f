// Top-level testbench with a context cache and a block pool small enough to overflow in a run
module tb_top_small;

  tb_top #(
      .CTX_CACHE_SETS(64),
      .SEG_BLOCKS(16383)
  ) u_tb ();

endmodule
