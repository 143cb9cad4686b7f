rtl/mly_pkg.sv
rtl/mly_fifo.sv
rtl/mly_ram_1r1w.sv
rtl/mly_key_hash.sv
rtl/mly_tcpt_pkg.sv
rtl/mly_tcpt_core.sv
rtl/mly_tcpt_ctl.sv
rtl/mly_tcpt_ends.sv
rtl/mly_tcpt_queue.sv
rtl/mly_tcpt.sv
dv/unit/tcpt/tcpt_model.sv
dv/model/mly_hash.c
