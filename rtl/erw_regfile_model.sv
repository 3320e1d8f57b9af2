// =============================================================================
// erw_regfile_model.sv : simulation model of a 1R1W register-file macro
// =============================================================================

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

  // Reading one address while it is written returns the old word
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem_q[raddr_in];
    end else begin
      rdata_out <= 'x;
    end
  end

  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem_q[waddr_in] <= (mem_q[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

endmodule
