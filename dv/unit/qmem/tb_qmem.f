+incdir+../../../rtl
../../../rtl/erw_pkg.sv
../../../rtl/erw_app_array.sv
../../../rtl/erw_qmem_gf32.sv
../../../rtl/erw_qmem.sv
tb_qmem.sv
