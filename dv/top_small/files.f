-f dv/top/files.f
dv/top/tb_top.sv
