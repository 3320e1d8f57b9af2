+incdir+rtl
rtl/erw_pkg.sv
rtl/erw_jobq_fetch.sv
rtl/erw_jobq_ready.sv
rtl/erw_jobq_ctx.sv
rtl/erw_jobq_enc.sv
rtl/erw_jobq_table.sv
rtl/erw_jobq_cpl.sv
rtl/erw_jobq.sv
rtl/erw_csr.sv
dv/unit/jobq/tb_jobq.sv
