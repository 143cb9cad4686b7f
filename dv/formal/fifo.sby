[tasks]
flops_d2
flops_d5
ram_d4
ram_d5
queue_d4
queue_d5

[options]
mode prove

[engines]
abc pdr

[script]
flops_d2: read_slang -D SYNTHESIS -G DEPTH=2 --top fv_fifo mly_ram_1r1w.sv mly_fifo_ram.sv mly_fifo.sv fv_fifo.sv
flops_d5: read_slang -D SYNTHESIS -G DEPTH=5 --top fv_fifo mly_ram_1r1w.sv mly_fifo_ram.sv mly_fifo.sv fv_fifo.sv
ram_d4: read_slang -D SYNTHESIS -G RAM=1 -G DEPTH=4 --top fv_fifo mly_ram_1r1w.sv mly_fifo_ram.sv mly_fifo.sv fv_fifo.sv
ram_d5: read_slang -D SYNTHESIS -G RAM=1 -G DEPTH=5 --top fv_fifo mly_ram_1r1w.sv mly_fifo_ram.sv mly_fifo.sv fv_fifo.sv
queue_d4: read_slang -D SYNTHESIS -G QUEUE=1 -G DEPTH=4 --top fv_fifo mly_ram_1r1w.sv mly_fifo_ram.sv mly_fifo.sv fv_fifo.sv
queue_d5: read_slang -D SYNTHESIS -G QUEUE=1 -G DEPTH=5 --top fv_fifo mly_ram_1r1w.sv mly_fifo_ram.sv mly_fifo.sv fv_fifo.sv
prep -top fv_fifo

[files]
../../rtl/mly_ram_1r1w.sv
../../rtl/mly_fifo_ram.sv
../../rtl/mly_fifo.sv
fv_fifo.sv
