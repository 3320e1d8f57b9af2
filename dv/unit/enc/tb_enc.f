+incdir+rtl
rtl/erw_pkg.sv
rtl/erw_rst_sync.sv
rtl/erw_sram_sp_model.sv
rtl/erw_ram_sp.sv
rtl/erw_codetab.sv
rtl/erw_enc_pack.sv
rtl/erw_enc.sv
dv/unit/enc/tb_enc.sv
