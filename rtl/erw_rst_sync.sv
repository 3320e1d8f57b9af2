// =============================================================================
// erw_rst_sync.sv : reset synchronizer wrapper
// =============================================================================

module erw_rst_sync #(
  parameter int STAGES = 2
) (
  input  logic clk_i,
  input  logic rst_ni,
  output logic rst_no
);

  // The last stage drives the asynchronous resets of the block or unit, which
  // is the purpose of this wrapper, so the mixed use of sync_q is intended. A
  // unit takes one stage of its own behind the block's two, so that its
  // release is a one-cycle path inside its own layout.
  /* verilator lint_off SYNCASYNCNET */
  logic [STAGES-1:0] sync_q;
  /* verilator lint_on SYNCASYNCNET */

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
    end else begin
      sync_q <= STAGES'({sync_q, 1'b1});
    end
  end

  assign rst_no = sync_q[STAGES-1];

endmodule
