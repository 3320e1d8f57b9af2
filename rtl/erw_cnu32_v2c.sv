// =============================================================================
// erw_cnu32_v2c.sv : GF(32) V2C, normalization and delta domain
// =============================================================================

`include "erw_assert.svh"

module erw_cnu32_v2c
  import erw_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input logic                           valid_i,
  input logic       [COLS_PER_BEAT-1:0] col_en_i,
  input cnu_app32_t                     app_i,
  input cnu_c2v32_t                     c2v_i,

  output logic [COLS_PER_BEAT-1:0][   Q32-1:0][COST_W-1:0] v8_o,
  output logic [COLS_PER_BEAT-1:0][GF32_W-1:0]             zp_o,
  output logic [COLS_PER_BEAT-1:0][ROWS32-1:0][ C2V_W-1:0] delta_o
);

  // ===========================================================================
  // Local formats
  // ===========================================================================

  localparam int COLS = COLS_PER_BEAT;
  localparam int NORM_W = COST_W + 1;

  typedef logic [NORM_W-1:0] norm_t;
  typedef logic [GF32_W-1:0] elem_t;

  // ===========================================================================
  // Stage 1: permuted APP in element order, V2C, first minimum level
  // ===========================================================================

  // V2C carries a bias of C2V_MAX so that it never goes negative. The
  // complement of a 6-bit old C2V is C2V_MAX minus it.
  norm_t    [COLS-1:0][  Q32-1:0] v2c;
  arg_min_t [COLS-1:0][Q32/2-1:0] level1;

  always_comb begin
    for (int k = 0; k < COLS; k++) begin
      cost_t [Q32-1:0] sym;
      cost_t           cost;
      c2v_t            old_inv;
      elem_t           z;
      sym = app_i[k];
      z   = sym[0][GF32_W-1:0];
      for (int a = 0; a < Q32; a++) begin
        cost      = (elem_t'(a) == z) ? '0 : sym[elem_t'(a)^z];
        old_inv   = ~c2v_i[k][C2V_W*a+:C2V_W];
        v2c[k][a] = norm_t'(cost) + norm_t'(old_inv);
      end
      for (int i = 0; i < Q32 / 2; i++) begin
        level1[k][i] =
          arg_min('{v2c[k][2*i], elem_t'(2 * i)}, '{v2c[k][2*i+1], elem_t'(2 * i + 1)});
      end
    end
  end

  norm_t    [COLS-1:0][  Q32-1:0] v2c1_q;
  arg_min_t [COLS-1:0][Q32/2-1:0] level1_q;
  logic     [COLS-1:0]            col_en1_q;

  always_ff @(posedge clk_i) begin
    v2c1_q    <= v2c;
    level1_q  <= level1;
    col_en1_q <= col_en_i;
  end

  // ===========================================================================
  // Stage 2: minimum levels two to four
  // ===========================================================================

  arg_min_t [COLS-1:0][1:0] level4;

  always_comb begin
    for (int k = 0; k < COLS; k++) begin
      arg_min_t [7:0] level2;
      arg_min_t [3:0] level3;
      for (int i = 0; i < 8; i++) level2[i] = arg_min(level1_q[k][2*i], level1_q[k][2*i+1]);
      for (int i = 0; i < 4; i++) level3[i] = arg_min(level2[2*i], level2[2*i+1]);
      for (int i = 0; i < 2; i++) level4[k][i] = arg_min(level3[2*i], level3[2*i+1]);
    end
  end

  norm_t    [COLS-1:0][Q32-1:0] v2c2_q;
  arg_min_t [COLS-1:0][    1:0] level4_q;
  logic     [COLS-1:0]          col_en2_q;

  always_ff @(posedge clk_i) begin
    v2c2_q    <= v2c1_q;
    level4_q  <= level4;
    col_en2_q <= col_en1_q;
  end

  // ===========================================================================
  // Stage 3: normalize, hard decision, delta domain
  // ===========================================================================

  logic [COLS-1:0][   Q32-1:0][COST_W-1:0] v8;
  logic [COLS-1:0][GF32_W-1:0]             zp;
  logic [COLS-1:0][ROWS32-1:0][ C2V_W-1:0] delta;

  always_comb begin
    for (int k = 0; k < COLS; k++) begin
      arg_min_t best;
      norm_t    norm;
      best = arg_min(level4_q[k][0], level4_q[k][1]);
      for (int a = 0; a < Q32; a++) begin
        norm     = v2c2_q[k][a] - best.value;
        v8[k][a] = (norm > norm_t'(COST_MAX)) ? COST_MAX : norm[COST_W-1:0];
      end
      for (int e = 1; e < Q32; e++) begin
        norm          = norm_t'(v8[k][best.arg^elem_t'(e)]);
        delta[k][e-1] = (norm > norm_t'(C2V_MAX)) ? C2V_MAX : norm[C2V_W-1:0];
      end
      zp[k] = col_en2_q[k] ? best.arg : '0;
    end
  end

  // V8 leaves unregistered because the delay array registers it
  assign v8_o = v8;

  always_ff @(posedge clk_i) begin
    zp_o    <= zp;
    delta_o <= delta;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  for (genvar k = 0; k < COLS; k++) begin : g_col_check
    `ERW_ASSERT_KNOWN(a_in_known, valid_i && col_en_i[k], {app_i[k], c2v_i[k]})
    `ERW_ASSERT(a_z_in_range, (valid_i && col_en_i[k]) |-> app_i[k][COST_W-1:GF32_W] == '0)
  end

endmodule
