+incdir+../../../rtl
../../../rtl/erw_pkg.sv
../../../rtl/erw_app_array.sv
../../../rtl/erw_rst_sync.sv
../../../rtl/erw_qmem_bank.sv
../../../rtl/erw_qmem_rdsel.sv
../../../rtl/erw_qmem_hdsel.sv
../../../rtl/erw_qmem.sv
tb_qmem.sv
