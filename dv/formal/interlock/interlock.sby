[tasks]
kind gf4
cover gf4
kind32 gf32
cover32 gf32

[options]
kind: mode prove
kind: depth 4
kind: timeout 900
kind32: mode prove
kind32: depth 4
kind32: timeout 900
cover: mode cover
cover: depth 32
cover32: mode cover
cover32: depth 48
multiclock off

[engines]
kind: smtbmc bitwuzla
kind32: smtbmc bitwuzla
cover: smtbmc yices
cover32: smtbmc yices

[script]
gf4: read_slang -D SYNTHESIS -D FORMAL -I rtl rtl/erw_pkg.sv rtl/erw_rst_sync.sv rtl/erw_sched_cnu.sv rtl/erw_sched_term.sv rtl/erw_sched.sv dv/formal/interlock/erw_sched_fv.sv --top erw_sched_fv
gf32: read_slang -D SYNTHESIS -D FORMAL -I rtl rtl/erw_pkg.sv rtl/erw_rst_sync.sv rtl/erw_sched_cnu.sv rtl/erw_sched_term.sv rtl/erw_sched.sv dv/formal/interlock/erw_sched_fv.sv --top erw_sched_fv -G NumCols=3 -G NumWords=1 -G Q32=1
prep -top erw_sched_fv

[files]
rtl/erw_pkg.sv ../../../rtl/erw_pkg.sv
rtl/erw_sched_cnu.sv ../../../rtl/erw_sched_cnu.sv
rtl/erw_sched_term.sv ../../../rtl/erw_sched_term.sv
rtl/erw_sched.sv ../../../rtl/erw_sched.sv
rtl/erw_rst_sync.sv ../../../rtl/erw_rst_sync.sv
rtl/erw_assert.svh ../../../rtl/erw_assert.svh
dv/formal/interlock/erw_sched_fv.sv erw_sched_fv.sv
