// Context manager testbench with two signature bits per hash half, so flows share signatures, and
// the full count of write-back credits
module tb_ctxm_sig;
  tb_ctxm #(
      .SIG_KEEP  (2),
      .WB_CREDITS(256)
  ) u_tb ();
endmodule
