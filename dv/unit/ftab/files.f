rtl/mly_pkg.sv
rtl/mly_ram_1r1w.sv
rtl/mly_ram_sp.sv
rtl/mly_fifo.sv
rtl/mly_rr_arb.sv
rtl/mly_ftab_pkg.sv
rtl/mly_ftab_rf.sv
rtl/mly_ftab_free.sv
rtl/mly_ftab_desc.sv
rtl/mly_ftab_bad.sv
rtl/mly_ftab_hint.sv
rtl/mly_ftab_bits.sv
rtl/mly_ftab_rd.sv
rtl/mly_ftab_wr.sv
rtl/mly_ftab_cmd.sv
rtl/mly_ftab_victim.sv
rtl/mly_ftab_ev.sv
rtl/mly_ftab_fetch.sv
rtl/mly_ftab_done.sv
rtl/mly_ftab_inq.sv
rtl/mly_ftab_wb.sv
rtl/mly_ftab_out.sv
rtl/mly_ftab_entry.sv
rtl/mly_ftab_issue.sv
rtl/mly_ftab.sv
dv/common/mly_axi_mem.sv
dv/unit/ftab/tb_ftab_mem.sv
