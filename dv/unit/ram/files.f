+define+MLY_ASAP7_MACROS
rtl/mly_ram_sp.sv
rtl/mly_ram_1r1w.sv
syn/macro_models.sv
