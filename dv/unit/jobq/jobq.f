+incdir+rtl
rtl/erw_pkg.sv
rtl/erw_rst_sync.sv
rtl/erw_jobq_fetch.sv
rtl/erw_jobq_ready.sv
rtl/erw_jobq_ctx.sv
rtl/erw_jobq_enc.sv
rtl/erw_jobq_table.sv
rtl/erw_jobq_cpl.sv
rtl/erw_jobq.sv
rtl/erw_csr.sv
rtl/erw_sram_sp_model.sv
rtl/erw_ram_sp.sv
rtl/erw_codetab.sv
dv/unit/jobq/tb_jobq.sv
