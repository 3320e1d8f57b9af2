+define+TB_QMEM
+incdir+rtl
rtl/erw_pkg.sv
rtl/erw_app_array.sv
rtl/erw_qmem_gf32.sv
rtl/erw_qmem.sv
rtl/erw_llrin_walk.sv
rtl/erw_llrin_upd.sv
rtl/erw_llrin_upd32.sv
rtl/erw_llrin.sv
rtl/erw_out.sv
dv/unit/llrin/tb_llrin.sv
