// =============================================================================
// erw_sram_sp_model.sv : simulation model of a single-port SRAM macro
// =============================================================================

`include "erw_assert.svh"

// Pin names follow the PDK's fakeram macros so that one instance line serves
// both the model and the macro.
module erw_sram_sp_model #(
  parameter  int WORDS  = 128,
  parameter  int BITS   = 64,
  localparam int ADDR_W = $clog2(WORDS)
) (
  input  logic              clk,
  input  logic              ce_in,
  input  logic              we_in,
  input  logic [ADDR_W-1:0] addr_in,
  input  logic [  BITS-1:0] wd_in,
  output logic [  BITS-1:0] rd_out
);

  logic [BITS-1:0] mem_q[WORDS];

  // The Liberty defines no output for a write cycle or an idle cycle. Both
  // give a random word, because an X reads as a plain value in a two-state
  // simulation and would hide a design that uses it.
  function automatic logic [BITS-1:0] noise();
    logic [BITS-1:0] word = '0;
`ifdef SYNTHESIS
    word = 'x;
`else
    for (int part = 0; part < BITS; part += 32) begin
      word = (word << 32) ^ BITS'($urandom);
    end
`endif
    return word;
  endfunction

  always_ff @(posedge clk) begin
    if (ce_in && !we_in) begin
      rd_out <= mem_q[addr_in];
    end else begin
      rd_out <= noise();
    end
    if (ce_in && we_in) begin
      mem_q[addr_in] <= wd_in;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // The macro has no reset. Its checks skip the first edge, at which the
  // user's registers can still hold their start-up state.
  logic clk_i;
  logic rst_ni;

  assign clk_i  = clk;
  assign rst_ni = 1'b1;

  `ERW_ASSERT(a_addr_range, (1'b1 ##1 ce_in) |-> int'(addr_in) < WORDS)
  `ERW_ASSERT_KNOWN(a_access_known, 1'b1 ##1 ce_in, {we_in, addr_in})
`endif

endmodule
