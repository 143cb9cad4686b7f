-f rtl/mly.f
dv/common/mly_tb_if.sv
dv/common/mly_axi_check.sv
dv/common/mly_stream_check.sv
dv/common/mly_model_pkg.sv
dv/common/mly_mac_bfm.sv
dv/common/mly_host_bfm.sv
dv/common/mly_axi_mem.sv
dv/model/mly_model.c
dv/model/mly_hash_adapter.c
dv/model/mly_hash.c
dv/model/mly_pcap.c
dv/model/mly_model_dpi.c
dv/common/mly_traffic.c
dv/common/mly_target.c
