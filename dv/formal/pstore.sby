[options]
mode bmc
depth 8

[engines]
abc bmc3

[script]
read_slang -D SYNTHESIS --top fv_pstore mly_pkg.sv mly_ram_1r1w.sv mly_fifo_ram.sv mly_fifo.sv mly_rr_arb.sv mly_pstore.sv fv_pstore.sv
prep -top fv_pstore

[files]
../../rtl/mly_pkg.sv
../../rtl/mly_ram_1r1w.sv
../../rtl/mly_fifo_ram.sv
../../rtl/mly_fifo.sv
../../rtl/mly_rr_arb.sv
../../rtl/mly_pstore.sv
fv_pstore.sv
