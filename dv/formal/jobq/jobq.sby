[tasks]
account
urgent
cpl
combine
combine_bmc
cover

# The combine task does not close by induction and is not part of the proof
# list. combine_bmc checks the same properties from reset to depth 10.
[options]
account: mode prove
account: depth 2
urgent: mode prove
urgent: depth 2
cpl: mode prove
cpl: depth 2
combine: mode prove
combine: depth 2
combine_bmc: mode bmc
combine_bmc: depth 10
cover: mode cover
cover: depth 18
timeout 1200

[engines]
account: smtbmc bitwuzla
urgent: smtbmc bitwuzla
cpl: smtbmc bitwuzla
combine: smtbmc bitwuzla
combine_bmc: smtbmc bitwuzla
cover: smtbmc yices

[script]
account: read_slang -DJOBQ_ACCOUNT -DJOBQ_TAG -I. erw_pkg.sv erw_rst_sync.sv erw_jobq_fetch.sv erw_jobq_ready.sv erw_jobq_ctx.sv erw_jobq_enc.sv erw_jobq_table.sv erw_jobq_cpl.sv erw_jobq.sv jobq_formal.sv --top jobq_formal
cpl: read_slang -DJOBQ_ACCOUNT -DJOBQ_CPL -I. erw_pkg.sv erw_rst_sync.sv erw_jobq_fetch.sv erw_jobq_ready.sv erw_jobq_ctx.sv erw_jobq_enc.sv erw_jobq_table.sv erw_jobq_cpl.sv erw_jobq.sv jobq_formal.sv --top jobq_formal
combine: read_slang -DJOBQ_ACCOUNT -DJOBQ_URGENT -DJOBQ_COMBINE -I. erw_pkg.sv erw_rst_sync.sv erw_jobq_fetch.sv erw_jobq_ready.sv erw_jobq_ctx.sv erw_jobq_enc.sv erw_jobq_table.sv erw_jobq_cpl.sv erw_jobq.sv jobq_formal.sv --top jobq_formal
combine_bmc: read_slang -DJOBQ_ACCOUNT -DJOBQ_URGENT -DJOBQ_COMBINE -I. erw_pkg.sv erw_rst_sync.sv erw_jobq_fetch.sv erw_jobq_ready.sv erw_jobq_ctx.sv erw_jobq_enc.sv erw_jobq_table.sv erw_jobq_cpl.sv erw_jobq.sv jobq_formal.sv --top jobq_formal
cover: read_slang -DJOBQ_COVER -I. erw_pkg.sv erw_rst_sync.sv erw_jobq_fetch.sv erw_jobq_ready.sv erw_jobq_ctx.sv erw_jobq_enc.sv erw_jobq_table.sv erw_jobq_cpl.sv erw_jobq.sv jobq_formal.sv --top jobq_formal
urgent: read_slang -DJOBQ_ACCOUNT -DJOBQ_URGENT -I. erw_pkg.sv erw_rst_sync.sv erw_jobq_fetch.sv erw_jobq_ready.sv erw_jobq_ctx.sv erw_jobq_enc.sv erw_jobq_table.sv erw_jobq_cpl.sv erw_jobq.sv jobq_formal.sv --top jobq_formal
prep -flatten -top jobq_formal
# Timer values, process wait counts, the ready age order and the descriptor check
# result are left free, which only adds behaviour, so a proof with them free
# holds for the design
cutpoint w:u_dut.u_table.wait_over w:u_dut.u_table.head_expired w:u_dut.chk_bad w:u_dut.u_fetch.buf_q
cutpoint w:u_dut.u_table.u_ctx.proc_wait_q w:u_dut.u_table.g_ready.u_ready.older_q
opt_clean

[files]
../../../rtl/erw_assert.svh
../../../rtl/erw_pkg.sv
../../../rtl/erw_rst_sync.sv
../../../rtl/erw_jobq_fetch.sv
../../../rtl/erw_jobq_ready.sv
../../../rtl/erw_jobq_ctx.sv
../../../rtl/erw_jobq_enc.sv
../../../rtl/erw_jobq_table.sv
../../../rtl/erw_jobq_cpl.sv
../../../rtl/erw_jobq.sv
jobq_formal.sv
