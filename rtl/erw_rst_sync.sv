// =============================================================================
// erw_rst_sync.sv : reset synchronizer wrapper
// =============================================================================

module erw_rst_sync (
  input  logic clk_i,
  input  logic rst_ni,
  output logic rst_no
);

  // The last stage drives the asynchronous resets of the block, which is the
  // purpose of this wrapper, so the mixed use of sync_q is intended.
  /* verilator lint_off SYNCASYNCNET */
  logic [1:0] sync_q;
  /* verilator lint_on SYNCASYNCNET */

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[0], 1'b1};
    end
  end

  assign rst_no = sync_q[1];

endmodule
