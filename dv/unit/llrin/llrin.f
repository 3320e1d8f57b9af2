+incdir+rtl
rtl/erw_pkg.sv
rtl/erw_rst_sync.sv
rtl/erw_llrin_walk.sv
rtl/erw_llrin_upd.sv
rtl/erw_llrin_upd32.sv
rtl/erw_llrin_harq.sv
rtl/erw_llrin.sv
rtl/erw_sram_sp_model.sv
rtl/erw_ram_sp.sv
rtl/erw_harq_comb.sv
rtl/erw_harq_region.sv
rtl/erw_harq_skid.sv
rtl/erw_harq.sv
rtl/erw_out.sv
dv/unit/llrin/tb_llrin.sv
dv/formal/streams/llrin_sva.sv
