[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS --top fv_sbuf_quota mly_pkg.sv mly_ram_1r1w.sv mly_fifo_ram.sv mly_fifo.sv fv_key_hash_free.sv mly_sbuf_quota.sv fv_sbuf_quota.sv
hierarchy -top fv_sbuf_quota
setundef -undriven -anyseq
prep -top fv_sbuf_quota

[files]
../../rtl/mly_pkg.sv
../../rtl/mly_ram_1r1w.sv
../../rtl/mly_fifo_ram.sv
../../rtl/mly_fifo.sv
../../rtl/mly_sbuf_quota.sv
fv_key_hash_free.sv
fv_sbuf_quota.sv
