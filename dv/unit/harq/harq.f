+incdir+rtl
rtl/erw_pkg.sv
rtl/erw_rst_sync.sv
rtl/erw_sram_sp_model.sv
rtl/erw_ram_sp.sv
rtl/erw_harq_comb.sv
rtl/erw_harq_region.sv
rtl/erw_harq_skid.sv
rtl/erw_harq.sv
dv/unit/harq/tb_harq.sv
dv/formal/harq/harq_sva.sv
