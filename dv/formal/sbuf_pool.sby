[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS --top fv_sbuf_pool mly_pkg.sv mly_sbuf_pool.sv fv_sbuf_pool.sv
prep -top fv_sbuf_pool
memory_map
opt -fast

[files]
../../rtl/mly_pkg.sv
../../rtl/mly_sbuf_pool.sv
fv_sbuf_pool.sv
