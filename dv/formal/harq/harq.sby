[tasks]
saturate

# The combine pipeline is feed-forward, four stages deep, so every state it
# can hold is reached within four steps of reset. A bounded check of depth 8
# therefore covers every reachable state.
[options]
saturate: mode bmc
saturate: depth 8

[engines]
saturate: smtbmc bitwuzla

[script]
read_slang -I. erw_pkg.sv erw_harq_comb.sv harq_formal.sv --top harq_formal
prep -flatten -top harq_formal

[files]
../../../rtl/erw_assert.svh
../../../rtl/erw_pkg.sv
../../../rtl/erw_harq_comb.sv
harq_formal.sv
