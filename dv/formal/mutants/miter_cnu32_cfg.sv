// =============================================================================
// miter_cnu32_cfg.sv : GF(32) configuration unit against its mutant
// =============================================================================

module miter_cnu32_cfg
  import erw_pkg::*;
(
  input logic                                            clk_i,
  input logic                                            rst_ni,
  input logic                                            valid_i,
  input logic [       BEAT_W-1:0]                        beat_i,
  input logic                                            bank_i,
  input logic [COLS_PER_BEAT-1:0]                        col_en_i,
  input logic                                            nc2_i,
  input logic [     OFFSET_W-1:0]                        offset_i,
  input logic [COLS_PER_BEAT-1:0][ROWS32-1:0][C2V_W-1:0] delta_i
);

  localparam int COLS = COLS_PER_BEAT;

  // ===========================================================================
  // Original and mutant
  // ===========================================================================

  logic     [1:0]                             copy;
  logic     [1:0]                             copy_bank;
  logic     [1:0]                             group_valid;
  logic     [1:0]                             group_bank;
  logic     [1:0][BEAT_W-1:0]                 group;
  logic     [1:0][  COLS-1:0]                 row_we;
  c2v_row_t [1:0][  COLS-1:0]                 row;
  logic     [1:0][  COLS-1:0][2:0][C2V_W-1:0] clamp;

  erw_cnu32_cfg gold (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .valid_i      (valid_i),
    .beat_i       (beat_i),
    .bank_i       (bank_i),
    .col_en_i     (col_en_i),
    .nc2_i        (nc2_i),
    .offset_i     (offset_i),
    .delta_i      (delta_i),
    .copy_o       (copy[0]),
    .copy_bank_o  (copy_bank[0]),
    .group_valid_o(group_valid[0]),
    .group_bank_o (group_bank[0]),
    .group_o      (group[0]),
    .row_we_o     (row_we[0]),
    .row_o        (row[0]),
    .clamp_o      (clamp[0])
  );

  erw_cnu32_cfg_mutant mutant (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .valid_i      (valid_i),
    .beat_i       (beat_i),
    .bank_i       (bank_i),
    .col_en_i     (col_en_i),
    .nc2_i        (nc2_i),
    .offset_i     (offset_i),
    .delta_i      (delta_i),
    .copy_o       (copy[1]),
    .copy_bank_o  (copy_bank[1]),
    .group_valid_o(group_valid[1]),
    .group_bank_o (group_bank[1]),
    .group_o      (group[1]),
    .row_we_o     (row_we[1]),
    .row_o        (row[1]),
    .clamp_o      (clamp[1])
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
  // Record bank writes
  // ===========================================================================

  // The record bank of erw_cnu32 takes slot s of group g only where
  // COLS * g + s < ROWS32, so slot 7 of group 3 (delta row 32) never lands.
  logic [1:0][COLS-1:0] lands;

  always_comb begin
    for (int c = 0; c < 2; c++) begin
      for (int s = 0; s < COLS; s++) begin
        lands[c][s] = group_valid[c] && row_we[c][s] && COLS * int'(group[c]) + s < ROWS32;
      end
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  always_comb begin
    assert (copy[0] == copy[1]);
    assert (group_valid[0] == group_valid[1]);
    assert (!copy[0] || copy_bank[0] == copy_bank[1]);
    assert (!group_valid[0] || (group_bank[0] == group_bank[1] && group[0] == group[1]));
    assert (lands[0] == lands[1]);
    for (int s = 0; s < COLS; s++) begin
      assert (!lands[0][s] || (row[0][s] == row[1][s] && clamp[0][s] == clamp[1][s]));
    end
  end

  // ===========================================================================
  // State
  // ===========================================================================

  // Slot 7 differs only in the configuration cycle of group 3
  always_comb begin
    `include "match.svh"
    assert (gold.we_c1_q[COLS-2:0] == mutant.we_c1_q[COLS-2:0]);
    assert (gold.group_c1_q == BEAT_W'(BEATS32 - 1) ||
            (gold.we_c1_q == mutant.we_c1_q && gold.row_c1_q[COLS-1] == mutant.row_c1_q[COLS-1] &&
             gold.clamp_c1_q[COLS-1] == mutant.clamp_c1_q[COLS-1] &&
             gold.level_c1_q[COLS-1] == mutant.level_c1_q[COLS-1]));
  end

  // ===========================================================================
  // Reachability
  // ===========================================================================

  always_comb begin
    cover (lands[0][COLS-2] && group[0] == BEAT_W'(BEATS32 - 1));
  end

endmodule
