+incdir+rtl
rtl/erw_pkg.sv
rtl/erw_rst_sync.sv
rtl/erw_sram_sp_model.sv
rtl/erw_ram_sp.sv
rtl/erw_csr.sv
rtl/erw_codetab.sv
dv/unit/csr/tb_csr.sv
