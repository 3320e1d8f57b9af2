// =============================================================================
// miter_harq_comb.sv : HARQ combine against its mutant
// =============================================================================

module miter_harq_comb
  import erw_pkg::*;
(
  input logic                  clk_i,
  input logic                  rst_ni,
  input logic                  valid_i,
  input logic                  q32_i,
  input logic [     LANES-1:0] add_i,
  input logic [HARQ_ROW_W-1:0] stored_i,
  input logic [HARQ_ROW_W-1:0] recv_i
);

  // ===========================================================================
  // Original and mutant
  // ===========================================================================

  logic [1:0]                 valid;
  logic [1:0][HARQ_ROW_W-1:0] row;

  erw_harq_comb gold (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .valid_i (valid_i),
    .q32_i   (q32_i),
    .add_i   (add_i),
    .stored_i(stored_i),
    .recv_i  (recv_i),
    .valid_o (valid[0]),
    .row_o   (row[0])
  );

  erw_harq_comb_mutant mutant (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .valid_i (valid_i),
    .q32_i   (q32_i),
    .add_i   (add_i),
    .stored_i(stored_i),
    .recv_i  (recv_i),
    .valid_o (valid[1]),
    .row_o   (row[1])
  );

  // ===========================================================================
  // Reset and start state
  // ===========================================================================

  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
      `include "couple.svh"
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  // The row register is compared in every cycle, not only while valid
  always_comb begin
    assert (valid[0] == valid[1]);
    assert (row[0] == row[1]);
  end

  // ===========================================================================
  // State
  // ===========================================================================

  // A valid stage 2 holds the sums and lane minima of one row, so every lane
  // has an entry equal to its minimum and normalizes to zero there. The
  // stage 2 registers are matched, so this is stated on the original only.
  always_comb begin
    `include "match.svh"
    for (int l = 0; l < LANES; l++) begin
      assert (!gold.s2_valid_q ||
              gold.s2_sum_q[4*l]   == gold.s2_min4_q[l] ||
              gold.s2_sum_q[4*l+1] == gold.s2_min4_q[l] ||
              gold.s2_sum_q[4*l+2] == gold.s2_min4_q[l] ||
              gold.s2_sum_q[4*l+3] == gold.s2_min4_q[l]);
    end
  end

  // The GF(4) hard decisions may differ only in a GF(32) row, where stage 4
  // takes the GF(32) decision instead
  always_comb begin
    assert (gold.s3_q32_q || gold.s3_z4_q == mutant.s3_z4_q);
  end

  // ===========================================================================
  // Reachability
  // ===========================================================================

  // A combined GF(4) row on the last lane, and a GF(32) row in which the
  // mutant holds other GF(4) decisions
  always_comb begin
    if (!init_q) begin
      cover (gold.s3_valid_q && !gold.s3_q32_q && gold.s3_add_q[LANES-1] &&
             gold.s3_z4_q[LANES-1] == 2'd3);
      cover (gold.s3_valid_q && gold.s3_q32_q && gold.s3_add_q[0] &&
             gold.s3_z4_q != mutant.s3_z4_q);
      cover (valid[0] && row[0] != '0);
    end
  end

endmodule
