[tasks]
out
llrin
llrin_min

[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
out: read_slang -D SYNTHESIS -I rtl rtl/erw_pkg.sv rtl/erw_rst_sync.sv rtl/erw_out.sv dv/formal/streams/fv_out.sv --top fv_out
llrin: read_slang -D SYNTHESIS -I rtl rtl/erw_pkg.sv rtl/erw_rst_sync.sv rtl/erw_llrin_walk.sv rtl/erw_llrin_upd.sv rtl/erw_llrin_upd32.sv rtl/erw_llrin_harq.sv rtl/erw_llrin.sv dv/formal/streams/fv_llrin.sv --top fv_llrin
llrin_min: read_slang -D SYNTHESIS -D ERW_MIN_BUILD -I rtl rtl/erw_pkg.sv rtl/erw_rst_sync.sv rtl/erw_llrin_walk.sv rtl/erw_llrin_upd.sv rtl/erw_llrin_harq.sv rtl/erw_llrin.sv dv/formal/streams/fv_llrin.sv --top fv_llrin
out: prep -top fv_out
llrin: prep -top fv_llrin
llrin_min: prep -top fv_llrin

[files]
rtl/erw_pkg.sv ../../../rtl/erw_pkg.sv
rtl/erw_assert.svh ../../../rtl/erw_assert.svh
rtl/erw_rst_sync.sv ../../../rtl/erw_rst_sync.sv
rtl/erw_out.sv ../../../rtl/erw_out.sv
rtl/erw_llrin_walk.sv ../../../rtl/erw_llrin_walk.sv
rtl/erw_llrin_upd.sv ../../../rtl/erw_llrin_upd.sv
rtl/erw_llrin_upd32.sv ../../../rtl/erw_llrin_upd32.sv
rtl/erw_llrin_harq.sv ../../../rtl/erw_llrin_harq.sv
rtl/erw_llrin.sv ../../../rtl/erw_llrin.sv
dv/formal/streams/fv_out.sv fv_out.sv
dv/formal/streams/fv_llrin.sv fv_llrin.sv
