[tasks]
dc4
dc6

[options]
mode bmc
depth 1
multiclock off

[engines]
smtbmc bitwuzla

[script]
dc4: read_slang -I rtl rtl/erw_pkg.sv cnu_fill_fv.sv --top cnu_fill_fv -G NumCols=4
dc6: read_slang -I rtl rtl/erw_pkg.sv cnu_fill_fv.sv --top cnu_fill_fv -G NumCols=6
prep -top cnu_fill_fv

[files]
rtl/erw_pkg.sv ../../../rtl/erw_pkg.sv
cnu_fill_fv.sv
