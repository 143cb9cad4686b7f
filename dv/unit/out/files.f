rtl/mly_pkg.sv
rtl/mly_ram_1r1w.sv
rtl/mly_fifo.sv
rtl/mly_fifo_ram.sv
rtl/mly_rr_arb.sv
rtl/mly_out_pkg.sv
rtl/mly_out_in.sv
rtl/mly_out_queue.sv
rtl/mly_out_fetch.sv
rtl/mly_out_rdbuf.sv
rtl/mly_out_align.sv
rtl/mly_out_ovf.sv
rtl/mly_out.sv
