dv/tb/tb_pkg.sv
dv/tb/tb_mem.sv
dv/tb/tb_src.sv
dv/tb/tb_sink.sv
dv/tb/tb_sva.sv
dv/tb/tb_cpl.sv
dv/tb/tb_cover.sv
dv/tb/tb.sv
