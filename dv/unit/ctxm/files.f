rtl/mly_pkg.sv
rtl/mly_ram_1r1w.sv
rtl/mly_fifo.sv
rtl/mly_fifo_ram.sv
rtl/mly_rr_arb.sv
rtl/mly_ctxm_pkg.sv
rtl/mly_ctxm_refs.sv
rtl/mly_ctxm_ift.sv
rtl/mly_ctxm_tm.sv
rtl/mly_ctxm_cache.sv
rtl/mly_ctxm_rel.sv
rtl/mly_ctxm_drain.sv
rtl/mly_ctxm_rsp.sv
rtl/mly_ctxm_cells.sv
rtl/mly_ctxm_treq.sv
rtl/mly_ctxm_tab.sv
rtl/mly_ctxm_retry.sv
rtl/mly_ctxm_full.sv
rtl/mly_ctxm_ret.sv
rtl/mly_ctxm_lk.sv
rtl/mly_ctxm.sv
