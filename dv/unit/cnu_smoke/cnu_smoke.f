+incdir+rtl
rtl/erw_pkg.sv
rtl/erw_rst_sync.sv
rtl/erw_cnu.sv
dv/unit/cnu_smoke/cnu_smoke_pkg.sv
dv/unit/cnu_smoke/tb_cnu_smoke.sv
