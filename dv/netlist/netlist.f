+define+ERW_NETLIST
+incdir+rtl
rtl/erw_pkg.sv
rtl/erw_sram_sp_model.sv
rtl/erw_regfile_model.sv
dv/netlist/macros/fakeram7_128x64.sv
dv/netlist/macros/fakeram7_256x32.sv
dv/netlist/macros/fakeram7_64x256.sv
dv/netlist/macros/fakeram7_256x256.sv
dv/netlist/macros/fakeram7_2048x39.sv
dv/netlist/macros/fakeram_256x128.sv
dv/netlist/macros/fakeregfile_128x64.sv
dv/netlist/macros/fakeregfile_64x64.sv
dv/netlist/macros/fakeregfile_32x46.sv
