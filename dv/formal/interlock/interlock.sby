[tasks]
kind
cover

[options]
kind: mode prove
kind: depth 4
cover: mode cover
cover: depth 32
multiclock off

[engines]
kind: smtbmc yices
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL -I rtl rtl/erw_pkg.sv rtl/erw_sched.sv dv/formal/interlock/erw_sched_fv.sv --top erw_sched_fv
prep -top erw_sched_fv

[files]
rtl/erw_pkg.sv ../../../rtl/erw_pkg.sv
rtl/erw_sched.sv ../../../rtl/erw_sched.sv
rtl/erw_assert.svh ../../../rtl/erw_assert.svh
dv/formal/interlock/erw_sched_fv.sv erw_sched_fv.sv
