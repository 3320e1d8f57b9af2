+incdir+rtl
rtl/erw_pkg.sv
rtl/erw_rst_sync.sv
rtl/erw_cnu.sv
dv/unit/cnu/tb_cnu.sv
