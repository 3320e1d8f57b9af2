// =============================================================================
// erw_regfile_model.sv : simulation model of a 1R1W register-file macro
// =============================================================================

`include "erw_assert.svh"

// Pin names follow the PDK's fakeregfile macros so that one instance line
// serves both the model and the macro.
module erw_regfile_model #(
  parameter  int WORDS  = 128,
  parameter  int BITS   = 64,
  localparam int ADDR_W = $clog2(WORDS)
) (
  input  logic              rclk,
  input  logic              ren_in,
  input  logic [ADDR_W-1:0] raddr_in,
  output logic [  BITS-1:0] rdata_out,
  input  logic              wclk,
  input  logic              wen_in,
  input  logic [ADDR_W-1:0] waddr_in,
  input  logic [  BITS-1:0] wdata_in,
  input  logic [  BITS-1:0] wmask_in
);

  logic [BITS-1:0] mem_q[WORDS];

  // The Liberty defines neither the output of an idle read port, nor a read of
  // the word being written, nor the polarity of wmask_in. These cases give
  // random bits, because an X reads as a plain value in a two-state
  // simulation and would hide a design that uses them. Only a mask bit of 1
  // writes its bit, as the wrapper drives every mask bit high.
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

  // Read port
  always_ff @(posedge rclk) begin
    if (ren_in && !(wen_in && waddr_in == raddr_in)) begin
      rdata_out <= mem_q[raddr_in];
    end else begin
      rdata_out <= noise();
    end
  end

  // Write port
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem_q[waddr_in] <= (wdata_in & wmask_in) | (noise() & ~wmask_in);
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // The macro has no reset. Its checks skip the first edge, at which the
  // user's registers can still hold their start-up state. The same-word
  // check assumes one clock on both ports, as the wrapper connects them.
  if (1) begin : g_read_checks
    logic clk_i;
    logic rst_ni;

    assign clk_i  = rclk;
    assign rst_ni = 1'b1;

    `ERW_ASSERT(a_raddr_range, (1'b1 ##1 ren_in) |-> int'(raddr_in) < WORDS)
    `ERW_ASSERT_KNOWN(a_raddr_known, 1'b1 ##1 ren_in, raddr_in)
    `ERW_ASSERT(a_no_read_of_written_word, (1'b1 ##1 (ren_in && wen_in)) |-> raddr_in != waddr_in)
  end

  if (1) begin : g_write_checks
    logic clk_i;
    logic rst_ni;

    assign clk_i  = wclk;
    assign rst_ni = 1'b1;

    `ERW_ASSERT(a_waddr_range, (1'b1 ##1 wen_in) |-> int'(waddr_in) < WORDS)
    `ERW_ASSERT_KNOWN(a_waddr_known, 1'b1 ##1 wen_in, waddr_in)
    `ERW_ASSERT(a_full_mask, (1'b1 ##1 wen_in) |-> &wmask_in)
  end
`endif

endmodule
