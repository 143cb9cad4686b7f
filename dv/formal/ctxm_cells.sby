[tasks]
cells2
cells4

[options]
mode prove

[engines]
abc pdr

[script]
cells2: read_slang -D SYNTHESIS -G CELLS=2 --top fv_ctxm_cells mly_pkg.sv mly_fifo.sv mly_ctxm_cells.sv fv_ctxm_cells.sv
cells4: read_slang -D SYNTHESIS -G CELLS=4 --top fv_ctxm_cells mly_pkg.sv mly_fifo.sv mly_ctxm_cells.sv fv_ctxm_cells.sv
prep -top fv_ctxm_cells

[files]
../../rtl/mly_pkg.sv
../../rtl/mly_fifo.sv
../../rtl/mly_ctxm_cells.sv
fv_ctxm_cells.sv
