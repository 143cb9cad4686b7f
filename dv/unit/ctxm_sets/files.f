-f dv/unit/ctxm/files.f
dv/unit/ctxm/tb_ctxm.sv
