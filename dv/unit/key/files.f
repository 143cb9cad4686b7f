rtl/mly_pkg.sv
rtl/mly_ram_1r1w.sv
rtl/mly_rr_arb.sv
rtl/mly_key_hash.sv
rtl/mly_key_canon.sv
rtl/mly_key.sv
dv/model/mly_hash.c
