rtl/mly_pkg.sv
rtl/mly_ram_1r1w.sv
rtl/mly_fifo.sv
rtl/mly_rr_arb.sv
rtl/mly_reasm_pkg.sv
rtl/mly_reasm_range.sv
rtl/mly_reasm_alloc.sv
rtl/mly_reasm_copy.sv
rtl/mly_reasm_cmp.sv
rtl/mly_reasm_ret.sv
rtl/mly_reasm_meta.sv
rtl/mly_reasm_load.sv
rtl/mly_reasm_wb.sv
rtl/mly_reasm_rows.sv
rtl/mly_reasm_slots.sv
rtl/mly_reasm_decide.sv
rtl/mly_reasm_share.sv
rtl/mly_reasm_park.sv
rtl/mly_reasm_accept.sv
rtl/mly_reasm_position.sv
rtl/mly_reasm_result.sv
rtl/mly_reasm_request.sv
rtl/mly_reasm_count.sv
rtl/mly_reasm.sv
