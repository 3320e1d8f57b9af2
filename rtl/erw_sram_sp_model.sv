// =============================================================================
// erw_sram_sp_model.sv : simulation model of a single-port SRAM macro
// =============================================================================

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

  // A write cycle also reads the old word. The output is unknown after a
  // cycle without ce_in, as the macro does not hold it.
  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem_q[addr_in] <= wd_in;
      end
      rd_out <= mem_q[addr_in];
    end else begin
      rd_out <= 'x;
    end
  end

endmodule
