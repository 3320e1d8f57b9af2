+incdir+rtl
rtl/erw_pkg.sv
rtl/erw_cnu.sv
dv/unit/cnu/tb_cnu.sv
