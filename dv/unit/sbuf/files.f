rtl/mly_pkg.sv
rtl/mly_ram_1r1w.sv
rtl/mly_fifo.sv
rtl/mly_fifo_ram.sv
rtl/mly_rr_arb.sv
rtl/mly_key_hash.sv
rtl/mly_sbuf_pool.sv
rtl/mly_sbuf_quota.sv
rtl/mly_sbuf_ps.sv
rtl/mly_sbuf_wr.sv
rtl/mly_sbuf_rd.sv
rtl/mly_sbuf_cmp.sv
rtl/mly_sbuf_evict.sv
rtl/mly_sbuf_bad.sv
rtl/mly_sbuf.sv
dv/unit/sbuf/tb_sbuf_mem.sv
dv/unit/sbuf/tb_sbuf_small.sv
