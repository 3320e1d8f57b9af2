+incdir+rtl
rtl/erw_pkg.sv
rtl/erw_rst_sync.sv
rtl/erw_regfile_model.sv
rtl/erw_rf_1r1w.sv
rtl/erw_cnu32_v2c.sv
rtl/erw_cnu32_cfg.sv
rtl/erw_cnu32_upd.sv
rtl/erw_cnu32.sv
dv/unit/cnu32/tb_cnu32.sv
