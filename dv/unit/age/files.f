rtl/mly_pkg.sv
rtl/mly_ram_1r1w.sv
rtl/mly_fifo_ram.sv
rtl/mly_age_check.sv
rtl/mly_age_fence.sv
rtl/mly_age.sv
