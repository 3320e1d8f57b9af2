// =============================================================================
// erw_cnu32_upd.sv : GF(32) output select and APP update
// =============================================================================

`include "erw_assert.svh"

module erw_cnu32_upd
  import erw_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input logic                                             valid_i,
  input logic [       BEAT_W-1:0]                         beat_i,
  input logic [COLS_PER_BEAT-1:0]                         col_en_i,
  input logic [COLS_PER_BEAT-1:0][GF32_W-1:0]             coef_i,
  input logic [COLS_PER_BEAT-1:0][GF32_W-1:0]             zin_i,
  input logic [COLS_PER_BEAT-1:0][   Q32-1:0][COST_W-1:0] v8_i,

  // Record of the check, offset already applied to the select values
  input c2v_row_t [       ROWS32-1:0]                        row_i,
  input logic     [       ROWS32-1:0][       2:0][C2V_W-1:0] clamp_i,
  input logic     [COLS_PER_BEAT-1:0][GF32_W-1:0]            zp_i,
  input logic     [       GF32_W-1:0]                        beta_i,

  output cnu_app32_t app_o,
  output logic       changed_o
);

  // ===========================================================================
  // Local formats
  // ===========================================================================

  localparam int COLS = COLS_PER_BEAT;
  localparam int NORM_W = COST_W + 1;

  typedef logic [NORM_W-1:0] norm_t;
  typedef logic [GF32_W-1:0] elem_t;

  function automatic logic at_least(input norm_t [Q32-1:0] sums, input norm_t floor);
    logic result;
    result = 1'b1;
    for (int a = 0; a < Q32; a++) begin
      if (sums[a] < floor) result = 1'b0;
    end
    return result;
  endfunction

  function automatic logic clamp_ordered(input logic [ROWS32-1:0][2:0][C2V_W-1:0] clamp);
    logic result;
    result = 1'b1;
    for (int e = 0; e < ROWS32; e++) begin
      if (clamp[e][0] > clamp[e][1] || clamp[e][1] > clamp[e][2]) result = 1'b0;
    end
    return result;
  endfunction

  // ===========================================================================
  // Stage 1: output select, normal domain, APP sum, first minimum level
  // ===========================================================================

  // The sums are in permuted order and the tree compares them in that order,
  // but each leaf carries its element in stored order (h^-1 * a). The tree
  // then ends on the stored hard decision with the ties of the permuted
  // domain, and the write needs no inverse permutation after the minimum.
  norm_t    [COLS-1:0][  Q32-1:0] app_sum;
  arg_min_t [COLS-1:0][Q32/2-1:0] level1;

  always_comb begin
    for (int k = 0; k < COLS; k++) begin
      logic  [  Q32-1:0][C2V_W-1:0] dv;
      logic  [COL_W-1:0]            col;
      logic                         deviates;
      elem_t                        base;
      elem_t [  Q32-1:0]            stored;
      col   = {beat_i, LANE_W'(k)};
      dv[0] = '0;
      for (int e = 1; e < Q32; e++) begin
        deviates = (row_i[e-1].dev0_valid && row_i[e-1].dev0_col == col) ||
                   (row_i[e-1].dev1_valid && row_i[e-1].dev1_col == col);
        if (!deviates) begin
          dv[e] = clamp_i[e-1][0];
        end else if (row_i[e-1].idx1 == col) begin
          dv[e] = clamp_i[e-1][2];
        end else begin
          dv[e] = clamp_i[e-1][1];
        end
      end
      base = beta_i ^ zp_i[k];
      for (int a = 0; a < Q32; a++) begin
        app_sum[k][a] = norm_t'(v8_i[k][a]) + norm_t'(dv[elem_t'(a)^base]);
      end
      stored = GF32_PRODUCT[GF32_INVERSE[coef_i[k]]];
      for (int i = 0; i < Q32 / 2; i++) begin
        level1[k][i] =
          arg_min('{app_sum[k][2*i], stored[2*i]}, '{app_sum[k][2*i+1], stored[2*i+1]});
      end
    end
  end

  norm_t    [  COLS-1:0][   Q32-1:0] app_sum1_q;
  arg_min_t [  COLS-1:0][ Q32/2-1:0] level1_q;
  logic     [  COLS-1:0]             col_en1_q;
  logic     [  COLS-1:0][GF32_W-1:0] coef1_q;
  logic     [  COLS-1:0][GF32_W-1:0] zin1_q;
  logic     [BEAT_W-1:0]             beat1_q;
  logic                              valid1_q;

  always_ff @(posedge clk_i) begin
    app_sum1_q <= app_sum;
    level1_q   <= level1;
    col_en1_q  <= col_en_i;
    coef1_q    <= coef_i;
    zin1_q     <= zin_i;
    beat1_q    <= beat_i;
  end

  // ===========================================================================
  // Stage 2: minimum levels two to four, sums to stored order
  // ===========================================================================

  // Stored element y takes the sum of permuted element h * y, beside the tree
  arg_min_t [COLS-1:0][    1:0] level4;
  norm_t    [COLS-1:0][Q32-1:0] app_stored;

  always_comb begin
    for (int k = 0; k < COLS; k++) begin
      arg_min_t [7:0] level2;
      arg_min_t [3:0] level3;
      for (int i = 0; i < 8; i++) level2[i] = arg_min(level1_q[k][2*i], level1_q[k][2*i+1]);
      for (int i = 0; i < 4; i++) level3[i] = arg_min(level2[2*i], level2[2*i+1]);
      for (int i = 0; i < 2; i++) level4[k][i] = arg_min(level3[2*i], level3[2*i+1]);
      for (int y = 0; y < Q32; y++) begin
        app_stored[k][y] = app_sum1_q[k][GF32_PRODUCT[coef1_q[k]][y]];
      end
    end
  end

  norm_t    [  COLS-1:0][   Q32-1:0] app_sum2_q;
  arg_min_t [  COLS-1:0][       1:0] level4_q;
  logic     [  COLS-1:0]             col_en2_q;
  logic     [  COLS-1:0][GF32_W-1:0] zin2_q;
  logic     [BEAT_W-1:0]             beat2_q;
  logic                              valid2_q;

  always_ff @(posedge clk_i) begin
    app_sum2_q <= app_stored;
    level4_q   <= level4;
    col_en2_q  <= col_en1_q;
    zin2_q     <= zin1_q;
    beat2_q    <= beat1_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid1_q <= 1'b0;
      valid2_q <= 1'b0;
    end else begin
      valid1_q <= valid_i;
      valid2_q <= valid1_q;
    end
  end

  // ===========================================================================
  // Stage 3: hard decision, APP deltas, changed flag, all in stored order
  // ===========================================================================

  cnu_app32_t            app_new;
  logic                  changed;
  arg_min_t   [COLS-1:0] best;

  always_comb begin
    changed = 1'b0;
    app_new = '0;
    for (int k = 0; k < COLS; k++) begin
      norm_t diff;
      best[k] = arg_min(level4_q[k][0], level4_q[k][1]);
      diff    = '0;
      if (col_en2_q[k]) begin
        app_new[k][COST_W-1:0] = cost_t'(best[k].arg);
        for (int e = 1; e < Q32; e++) begin
          diff                         = app_sum2_q[k][best[k].arg^elem_t'(e)] - best[k].value;
          app_new[k][COST_W*e+:COST_W] = (diff > norm_t'(COST_MAX)) ? COST_MAX : diff[COST_W-1:0];
        end
        if (best[k].arg != zin2_q[k]) changed = 1'b1;
      end
    end
  end

  // The flag collects over the beats of a check and is complete on beat 3
  logic changed_q;

  always_ff @(posedge clk_i) begin
    if (valid2_q) begin
      changed_q <= changed || (beat2_q != '0 && changed_q);
    end
    app_o <= app_new;
  end

  assign changed_o = changed_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Pipeline alignment
  `ERW_ASSERT(a_valid_latency, valid_i |-> ##2 valid2_q)
  `ERW_ASSERT(a_valid_origin, valid2_q |-> $past(valid_i, 2))
  `ERW_ASSERT(a_beat_follows, valid2_q && beat2_q != '0 |-> $past(valid2_q) && beat2_q == $past
                              (beat2_q) + BEAT_W'(1))

  // Record of the check
  `ERW_ASSERT_KNOWN(a_record_known, valid_i, {row_i, clamp_i, beta_i})
  `ERW_ASSERT(a_clamp_order, valid_i |-> clamp_ordered(clamp_i))

  // V8 and new APP normalized, saturation limits
  for (genvar k = 0; k < COLS; k++) begin : g_col_check
    `ERW_ASSERT_KNOWN(a_in_known, valid_i && col_en_i[k], {zin_i[k], v8_i[k], zp_i[k], coef_i[k]})
    `ERW_ASSERT(a_coef_nonzero, valid_i && col_en_i[k] |-> coef_i[k] != '0)
    `ERW_ASSERT(a_v8_zero, valid_i && col_en_i[k] |-> v8_i[k][zp_i[k]] == '0)
    `ERW_ASSERT(a_min_zero,
                valid2_q && col_en2_q[k] |-> app_sum2_q[k][best[k].arg] == best[k].value)
    `ERW_ASSERT(a_min_floor, valid2_q && col_en2_q[k] |-> at_least(app_sum2_q[k], best[k].value))
    `ERW_ASSERT(a_min_limit, valid2_q && col_en2_q[k] |-> best[k].value <= norm_t'(C2V_MAX))
    `ERW_ASSERT(a_hard_format, valid2_q |=> app_o[k][COST_W-1:GF32_W] == '0)
  end

endmodule
