// Context manager testbench with two signature bits per hash half, so flows share signatures
module tb_ctxm_sig;
  tb_ctxm #(.SIG_KEEP(2)) u_tb ();
endmodule
