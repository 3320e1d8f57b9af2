// =============================================================================
// erw_assert.svh : concurrent assertion macros
// =============================================================================

`ifndef ERW_ASSERT_SVH
`define ERW_ASSERT_SVH

`ifndef SYNTHESIS

// Property sampled on clk_i, off while rst_ni is low
`define ERW_ASSERT(name, prop) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop)) \
    else $error("%m: %s", `"name`");

// Valid held until ready, payload stable while held
`define ERW_ASSERT_HANDSHAKE(name, valid, ready, payload) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) \
    ((valid) && !(ready)) |=> ((valid) && $stable(payload))) \
    else $error("%m: %s", `"name`");

// No X on a signal while enabled
`define ERW_ASSERT_KNOWN(name, en, sig) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) \
    (en) |-> !$isunknown(sig)) \
    else $error("%m: %s", `"name`");

// Never set and clear in one cycle, never overflow
`define ERW_ASSERT_FIFO(name, push, pop, full, empty) \
  name``_no_overflow : assert property (@(posedge clk_i) disable iff (!rst_ni) \
    (push) |-> (!(full) || (pop))) else $error("%m: %s overflow", `"name`"); \
  name``_no_underflow : assert property (@(posedge clk_i) disable iff (!rst_ni) \
    (pop) |-> !(empty)) else $error("%m: %s underflow", `"name`");

`define ERW_COVER(name, prop) \
  name : cover property (@(posedge clk_i) disable iff (!rst_ni) (prop));

`else

`define ERW_ASSERT(name, prop)
`define ERW_ASSERT_HANDSHAKE(name, valid, ready, payload)
`define ERW_ASSERT_KNOWN(name, en, sig)
`define ERW_ASSERT_FIFO(name, push, pop, full, empty)
`define ERW_COVER(name, prop)

`endif

`endif
