+incdir+rtl
rtl/erw_pkg.sv
rtl/erw_regfile_model.sv
rtl/erw_rf_1r1w.sv
rtl/erw_rst_sync.sv
rtl/erw_c2v_lane.sv
rtl/erw_c2v.sv
dv/unit/cnu_smoke/cnu_smoke_pkg.sv
dv/unit/cnu_smoke/tb_c2v_smoke.sv
