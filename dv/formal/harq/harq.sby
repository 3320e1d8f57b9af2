[tasks]
lane0
lane7

# The combine pipeline is feed-forward, four stages deep, and the harness
# checks its output one cycle after the output register. Inputs taken in the
# first cycle after reset are checked in step 6, and every later step checks
# the same function of later inputs, so a bounded check of depth 7 (steps 0
# to 6) covers every reachable state.
[options]
mode bmc
depth 7

[engines]
smtbmc bitwuzla

[script]
lane0: read_slang -I. erw_pkg.sv erw_harq_comb.sv harq_formal.sv --top harq_formal -G Lane=0
lane7: read_slang -I. erw_pkg.sv erw_harq_comb.sv harq_formal.sv --top harq_formal -G Lane=7
prep -flatten -top harq_formal

[files]
../../../rtl/erw_assert.svh
../../../rtl/erw_pkg.sv
../../../rtl/erw_harq_comb.sv
harq_formal.sv
