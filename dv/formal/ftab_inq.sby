[tasks]
registered
pop

[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
registered: read_slang -D SYNTHESIS --top fv_ftab_inq mly_pkg.sv mly_ftab_pkg.sv mly_ftab_inq.sv fv_ftab_inq.sv
pop: read_slang -D SYNTHESIS -G REGISTERED_READY=0 --top fv_ftab_inq mly_pkg.sv mly_ftab_pkg.sv mly_ftab_inq.sv fv_ftab_inq.sv
prep -top fv_ftab_inq

[files]
../../rtl/mly_pkg.sv
../../rtl/mly_ftab_pkg.sv
../../rtl/mly_ftab_inq.sv
fv_ftab_inq.sv
