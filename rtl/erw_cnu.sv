// =============================================================================
// erw_cnu.sv : GF(4) trellis EMS check-node unit
// =============================================================================

`include "erw_assert.svh"

module erw_cnu
  import erw_pkg::*;
(
  input logic clk_i,
  input logic arst_ni,

  input cnu_ctl_t  ctl_i,
  input cnu_app4_t app_i,
  input cnu_c2v4_t c2v_i,

  output logic      out_valid_o,
  output cnu_app4_t app_o,
  output c2v_rec4_t rec_o,
  output logic      sat_o,
  output logic      changed_o
);

  logic rst_ni;

  erw_rst_sync #(
    .STAGES(1)
  ) u_rst (
    .clk_i (clk_i),
    .rst_ni(arst_ni),
    .rst_no(rst_ni)
  );

  // ===========================================================================
  // Local formats
  // ===========================================================================

  localparam int STAGES = 9;
  localparam int ROWS = Q4 - 1;
  localparam int PAIRS = MAX_COLS / 2;
  localparam int NORM_W = COST_W + 1;
  localparam int SUM_W = C2V_W + 1;

  typedef logic [NORM_W-1:0] norm_t;
  typedef logic [SUM_W-1:0] sum_t;
  typedef logic [MAX_COLS-1:0][GF4_W-1:0] zcol_t;
  typedef logic [Q4-1:0][COST_W-1:0] delta_t;

  function automatic sum_t tree_sum(input c2v_t a, input c2v_t b);
    return sum_t'(a) + sum_t'(b);
  endfunction

  // Pair of rows a < b, first m1 + m1, else m1 + m2 then m2 + m1
  function automatic config_t pair_config(input min2_t ra, input min2_t rb);
    config_t cand;
    config_t alt;
    cand.total = tree_sum(ra.m1[C2V_W-1:0], rb.m1[C2V_W-1:0]);
    cand.pair  = 1'b1;
    cand.col0  = ra.idx1;
    cand.col1  = rb.idx1;
    alt.total  = tree_sum(ra.m2[C2V_W-1:0], rb.m1[C2V_W-1:0]);
    alt.pair   = 1'b1;
    alt.col0   = ra.idx2;
    alt.col1   = rb.idx1;
    if (ra.idx1 == rb.idx1) begin
      cand.total = tree_sum(ra.m1[C2V_W-1:0], rb.m2[C2V_W-1:0]);
      cand.col1  = rb.idx2;
      cand       = config_min(cand, alt);
    end
    return cand;
  endfunction

  // Configuration of delta row e: the single deviation, then every pair of
  // rows a < b with a xor b = e in increasing a.
  function automatic config_t extra_config(input min2_t [ROWS-1:0] rows, input int e,
                                           input logic nc2);
    config_t best;
    best.total = tree_sum(rows[e-1].m1[C2V_W-1:0], '0);
    best.pair  = 1'b0;
    best.col0  = rows[e-1].idx1;
    best.col1  = '0;
    if (nc2) begin
      for (int a = 1; a < Q4; a++) begin
        if (a < (a ^ e)) begin
          best = config_min(best, pair_config(rows[a-1], rows[(a^e)-1]));
        end
      end
    end
    return best;
  endfunction

  function automatic c2v_t offset_clamp(input c2v_t value, input logic [OFFSET_W-1:0] offset);
    return (value > offset) ? value - offset : '0;
  endfunction

  if (CNU4_LAT != STAGES) begin : g_latency_check
    $error("erw_cnu has %0d stages, CNU4_LAT is %0d", STAGES, CNU4_LAT);
  end

  // ===========================================================================
  // Control pipeline
  // ===========================================================================

  logic  [    STAGES:1] valid_q;
  logic  [MAX_COLS-1:0] col_en_q    [  1:STAGES];
  logic  [  STAGES-1:2] synd_zero_q;
  logic  [         6:1] nc2_q;
  logic  [OFFSET_W-1:0] offset_q    [       1:6];
  zcol_t                zin_q       [1:STAGES-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-1:1], ctl_i.valid};
    end
  end

  always_ff @(posedge clk_i) begin
    col_en_q[1] <= ctl_i.col_en;
    nc2_q[1]    <= ctl_i.nc2;
    offset_q[1] <= ctl_i.offset;
    for (int p = 0; p < MAX_COLS; p++) begin
      zin_q[1][p] <= app_i[p][GF4_W-1:0];
    end
    for (int s = 2; s <= STAGES; s++) begin
      col_en_q[s] <= col_en_q[s-1];
    end
    for (int s = 2; s < STAGES; s++) begin
      zin_q[s] <= zin_q[s-1];
    end
    synd_zero_q[STAGES-1:3] <= synd_zero_q[STAGES-2:2];
    nc2_q[6:2]              <= nc2_q[5:1];
    for (int s = 2; s <= 6; s++) begin
      offset_q[s] <= offset_q[s-1];
    end
  end

  // ===========================================================================
  // Stage 1: input register
  // ===========================================================================

  // The APP and old C2V are registered on entry, so that no logic of this
  // unit shares a cycle with the long wires from the APP memory. The merge
  // of the last two stages pays for the extra register.
  cnu_app4_t app_q;
  cnu_c2v4_t c2v_q;

  always_ff @(posedge clk_i) begin
    app_q <= app_i;
    c2v_q <= c2v_i;
  end

  logic synd_zero;

  always_comb begin
    logic [GF4_W-1:0] synd;
    synd = '0;
    for (int p = 0; p < MAX_COLS; p++) begin
      if (col_en_q[1][p]) begin
        synd ^= zin_q[1][p];
      end
    end
    synd_zero = (synd == '0);
  end

  always_ff @(posedge clk_i) begin
    synd_zero_q[2] <= synd_zero;
  end

  // ===========================================================================
  // Stage 2: V2C and the minimum of each half
  // ===========================================================================

  // V2C is kept with a bias of C2V_MAX so that it never goes negative, and
  // C2V_MAX - old is the complement of the 6-bit old C2V.
  norm_t [MAX_COLS-1:0][Q4-1:0] v2c;
  norm_t [MAX_COLS-1:0]         lo_min;
  norm_t [MAX_COLS-1:0]         hi_min;
  logic  [MAX_COLS-1:0]         lo_arg;
  logic  [MAX_COLS-1:0]         hi_arg;

  always_comb begin
    for (int p = 0; p < MAX_COLS; p++) begin
      sym4_t             sym;
      logic  [GF4_W-1:0] z;
      cost_t             cost;
      c2v_t              old_inv;
      sym = app_q[p];
      z   = sym[0][GF4_W-1:0];
      for (int a = 0; a < Q4; a++) begin
        cost      = (GF4_W'(a) == z) ? '0 : sym[GF4_W'(a)^z];
        old_inv   = ~c2v_q[p][C2V_W*a+:C2V_W];
        v2c[p][a] = norm_t'(cost) + norm_t'(old_inv);
      end
      lo_arg[p] = v2c[p][1] < v2c[p][0];
      hi_arg[p] = v2c[p][3] < v2c[p][2];
      lo_min[p] = lo_arg[p] ? v2c[p][1] : v2c[p][0];
      hi_min[p] = hi_arg[p] ? v2c[p][3] : v2c[p][2];
    end
  end

  norm_t [MAX_COLS-1:0][Q4-1:0] v2c_q;
  norm_t [MAX_COLS-1:0]         lo_min_q;
  norm_t [MAX_COLS-1:0]         hi_min_q;
  logic  [MAX_COLS-1:0]         lo_arg_q;
  logic  [MAX_COLS-1:0]         hi_arg_q;

  always_ff @(posedge clk_i) begin
    v2c_q    <= v2c;
    lo_min_q <= lo_min;
    hi_min_q <= hi_min;
    lo_arg_q <= lo_arg;
    hi_arg_q <= hi_arg;
  end

  // ===========================================================================
  // Stage 3: V2C minimum and normalization
  // ===========================================================================

  // The copy saturated to C2V_MAX feeds the minimum trees, so stage 4 starts
  // with its leaves
  cost_t [MAX_COLS-1:0][Q4-1:0] v2c8;
  c2v_t  [MAX_COLS-1:0][Q4-1:0] v2c6;
  zcol_t                        zp1;

  always_comb begin
    for (int p = 0; p < MAX_COLS; p++) begin
      norm_t v2c_min;
      norm_t norm;
      if (hi_min_q[p] < lo_min_q[p]) begin
        zp1[p]  = {1'b1, hi_arg_q[p]};
        v2c_min = hi_min_q[p];
      end else begin
        zp1[p]  = {1'b0, lo_arg_q[p]};
        v2c_min = lo_min_q[p];
      end
      for (int a = 0; a < Q4; a++) begin
        norm       = v2c_q[p][a] - v2c_min;
        v2c8[p][a] = (norm > norm_t'(COST_MAX)) ? COST_MAX : norm[COST_W-1:0];
        v2c6[p][a] = (norm > norm_t'(C2V_MAX)) ? C2V_MAX : norm[C2V_W-1:0];
      end
    end
  end

  cost_t [MAX_COLS-1:0][Q4-1:0] v2c8_q;
  c2v_t  [MAX_COLS-1:0][Q4-1:0] v2c6_q;
  zcol_t                        zp3_q;

  always_ff @(posedge clk_i) begin
    v2c8_q <= v2c8;
    v2c6_q <= v2c6;
    zp3_q  <= zp1;
  end

  // ===========================================================================
  // Stage 4: delta domain, merge level one, beta
  // ===========================================================================

  // The five merge levels of the row minima are spread over stages 4 to 6,
  // because three levels and the delta select in one stage missed the clock.
  delta_t [MAX_COLS-1:0]            v2c_delta;
  min2_t  [    ROWS-1:0][PAIRS-1:0] level1;
  zcol_t                            zp_masked;
  logic   [   GF4_W-1:0]            beta;

  always_comb begin
    min2_t [ROWS-1:0][MAX_COLS-1:0] leaf;
    for (int p = 0; p < MAX_COLS; p++) begin
      logic present;
      present         = col_en_q[3][p];
      v2c_delta[p][0] = '0;
      for (int e = 1; e < Q4; e++) begin
        v2c_delta[p][e]   = v2c8_q[p][zp3_q[p]^GF4_W'(e)];
        leaf[e-1][p].m1   = present ? cnu_sum_t'(v2c6_q[p][zp3_q[p]^GF4_W'(e)]) : TREE_ABSENT;
        leaf[e-1][p].idx1 = COL_W'(p);
        leaf[e-1][p].m2   = TREE_ABSENT;
        leaf[e-1][p].idx2 = COL_W'(p);
      end
      zp_masked[p] = present ? zp3_q[p] : '0;
    end
    for (int r = 0; r < ROWS; r++) begin
      for (int k = 0; k < PAIRS; k++) begin
        level1[r][k] = min2_merge(leaf[r][2*k], leaf[r][2*k+1]);
      end
    end
    beta = '0;
    for (int p = 0; p < MAX_COLS; p++) begin
      beta ^= zp_masked[p];
    end
  end

  delta_t [MAX_COLS-1:0]            delta4_q;
  min2_t  [    ROWS-1:0][PAIRS-1:0] level1_q;
  zcol_t                            zp4_q;
  logic   [   GF4_W-1:0]            beta4_q;

  always_ff @(posedge clk_i) begin
    delta4_q <= v2c_delta;
    level1_q <= level1;
    zp4_q    <= zp_masked;
    beta4_q  <= beta;
  end

  // ===========================================================================
  // Stage 5: merge levels two and three
  // ===========================================================================

  min2_t [ROWS-1:0][PAIRS/4-1:0] level3;

  always_comb begin
    min2_t [PAIRS/2-1:0] level2;
    for (int r = 0; r < ROWS; r++) begin
      for (int k = 0; k < PAIRS / 2; k++) begin
        level2[k] = min2_merge(level1_q[r][2*k], level1_q[r][2*k+1]);
      end
      for (int k = 0; k < PAIRS / 4; k++) begin
        level3[r][k] = min2_merge(level2[2*k], level2[2*k+1]);
      end
    end
  end

  delta_t [MAX_COLS-1:0]              delta5_q;
  min2_t  [    ROWS-1:0][PAIRS/4-1:0] level3_q;
  zcol_t                              zp5_q;
  logic   [   GF4_W-1:0]              beta5_q;

  always_ff @(posedge clk_i) begin
    delta5_q <= delta4_q;
    level3_q <= level3;
    zp5_q    <= zp4_q;
    beta5_q  <= beta4_q;
  end

  // ===========================================================================
  // Stage 6: merge levels four and five
  // ===========================================================================

  min2_t [ROWS-1:0] row_min;

  always_comb begin
    min2_t [1:0] level4;
    for (int r = 0; r < ROWS; r++) begin
      for (int k = 0; k < 2; k++) begin
        level4[k] = min2_merge(level3_q[r][2*k], level3_q[r][2*k+1]);
      end
      row_min[r] = min2_merge(level4[0], level4[1]);
    end
  end

  delta_t [MAX_COLS-1:0] delta6_q;
  min2_t  [    ROWS-1:0] row_min_q;
  zcol_t                 zp6_q;
  logic   [   GF4_W-1:0] beta6_q;

  always_ff @(posedge clk_i) begin
    delta6_q  <= delta5_q;
    row_min_q <= row_min;
    zp6_q     <= zp5_q;
    beta6_q   <= beta5_q;
  end

  // ===========================================================================
  // Stage 7: extra column and record
  // ===========================================================================

  c2v_rec4_t rec;

  always_comb begin
    rec.zp   = zp6_q;
    rec.beta = beta6_q;
    for (int e = 1; e < Q4; e++) begin
      config_t best;
      best                    = extra_config(row_min_q, e, nc2_q[6]);

      rec.row[e-1].w          = (best.total > sum_t'(C2V_MAX)) ? C2V_MAX : best.total[C2V_W-1:0];
      rec.row[e-1].dev0_valid = 1'b1;
      rec.row[e-1].dev0_col   = best.col0;
      rec.row[e-1].dev1_valid = best.pair;
      rec.row[e-1].dev1_col   = best.pair ? best.col1 : '0;
      rec.row[e-1].m1         = row_min_q[e-1].m1[C2V_W-1:0];
      rec.row[e-1].m2         = row_min_q[e-1].m2[C2V_W-1:0];
      rec.row[e-1].idx1       = row_min_q[e-1].idx1;
    end
  end

  // The offset is applied per row here, ahead of the per-column select of
  // stage 8, which then runs with a zero offset. Select and clamp commute.
  c2v_rec4_t rec_clamped;

  always_comb begin
    rec_clamped = rec;
    for (int r = 0; r < ROWS; r++) begin
      rec_clamped.row[r].w  = offset_clamp(rec.row[r].w, offset_q[6]);
      rec_clamped.row[r].m1 = offset_clamp(rec.row[r].m1, offset_q[6]);
      rec_clamped.row[r].m2 = offset_clamp(rec.row[r].m2, offset_q[6]);
    end
  end

  delta_t    [MAX_COLS-1:0] delta7_q;
  c2v_rec4_t                rec7_q;
  c2v_rec4_t                clamped7_q;

  always_ff @(posedge clk_i) begin
    delta7_q   <= delta6_q;
    rec7_q     <= rec;
    clamped7_q <= rec_clamped;
  end

  // ===========================================================================
  // Stage 8: output select, offset, normal domain, APP sum
  // ===========================================================================

  norm_t [MAX_COLS-1:0][Q4-1:0] app_sum;

  always_comb begin
    for (int p = 0; p < MAX_COLS; p++) begin
      c2v4_t             c2v_new;
      cost_t             v2c8_out;
      logic  [GF4_W-1:0] zp;
      zp      = clamped7_q.zp[p];
      c2v_new = c2v_regen4(clamped7_q, COL_W'(p), '0);
      for (int a = 0; a < Q4; a++) begin
        v2c8_out      = delta7_q[p][GF4_W'(a)^zp];
        app_sum[p][a] = norm_t'(v2c8_out) + norm_t'(c2v_new[a]);
      end
    end
  end

  norm_t     [MAX_COLS-1:0][Q4-1:0] app_sum_q;
  c2v_rec4_t                        rec8_q;

  always_ff @(posedge clk_i) begin
    app_sum_q <= app_sum;
    rec8_q    <= rec7_q;
  end

  // ===========================================================================
  // Stage 9: APP minimum, deltas and changed flag
  // ===========================================================================

  // Every difference of two sums is formed at once. Their signs give the
  // minimum, lowest element on ties, and the deltas are selected from the
  // differences, so no subtract waits for the compare.
  cnu_app4_t app_new;
  logic      changed;

  always_comb begin
    changed = 1'b0;
    for (int p = 0; p < MAX_COLS; p++) begin
      norm_t [   Q4-1:0][Q4-1:0] diff;
      cost_t [   Q4-1:0][Q4-1:0] delta_sat;
      logic  [   Q4-1:0]         is_min;
      logic  [GF4_W-1:0]         arg;
      sym4_t                     sym;
      for (int a = 0; a < Q4; a++) begin
        for (int b = 0; b < Q4; b++) begin
          diff[a][b]      = app_sum_q[p][a] - app_sum_q[p][b];
          delta_sat[a][b] = (diff[a][b] > norm_t'(COST_MAX)) ? COST_MAX : diff[a][b][COST_W-1:0];
        end
      end

      // Element a is the minimum when every lower element is strictly
      // larger and no higher element is smaller
      for (int a = 0; a < Q4; a++) begin
        is_min[a] = 1'b1;
        for (int b = 0; b < Q4; b++) begin
          if (b < a && app_sum_q[p][b] <= app_sum_q[p][a]) is_min[a] = 1'b0;
          if (b > a && app_sum_q[p][b] < app_sum_q[p][a]) is_min[a] = 1'b0;
        end
      end
      arg = '0;
      for (int a = Q4 - 1; a >= 0; a--) begin
        if (is_min[a]) arg = GF4_W'(a);
      end

      sym = '0;
      for (int a = 0; a < Q4; a++) begin
        if (is_min[a]) begin
          sym[0] = cost_t'(a);
          for (int e = 1; e < Q4; e++) begin
            sym[e] = delta_sat[a^e][a];
          end
        end
      end
      app_new[p] = sym;
      if (col_en_q[STAGES-1][p] && arg != zin_q[STAGES-1][p]) begin
        changed = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    app_o     <= app_new;
    rec_o     <= rec8_q;
    sat_o     <= synd_zero_q[STAGES-1];
    changed_o <= changed;
  end

  assign out_valid_o = valid_q[STAGES];

  // Upper bits of byte 0 are zero by format and carry no information
  logic unused_app_hi;

  always_comb begin
    unused_app_hi = 1'b0;
    for (int p = 0; p < MAX_COLS; p++) begin
      unused_app_hi ^= ^app_q[p][COST_W-1:GF4_W];
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `ERW_ASSERT_KNOWN(a_ctl_valid_known, 1'b1, ctl_i.valid)
  `ERW_ASSERT_KNOWN(a_ctl_known, ctl_i.valid, ctl_i)
  `ERW_ASSERT(a_two_columns, ctl_i.valid |-> $countones(ctl_i.col_en) >= 2)
  `ERW_ASSERT(a_valid_latency, ctl_i.valid |-> ##(STAGES) out_valid_o)
  `ERW_ASSERT(a_valid_origin, out_valid_o |-> $past(ctl_i.valid, STAGES))
  `ERW_ASSERT_KNOWN(a_out_known, out_valid_o, {rec_o, sat_o, changed_o})

  // The minimum trees start from the absent marker, which must never survive
  for (genvar r = 0; r < ROWS; r++) begin : g_row_check
    `ERW_ASSERT(a_m1_filled, valid_q[6] |-> !row_min_q[r].m1[C2V_W])
    `ERW_ASSERT(a_m2_filled, valid_q[6] |-> !row_min_q[r].m2[C2V_W])
    `ERW_ASSERT(a_idx1_present, valid_q[6] |-> col_en_q[6][row_min_q[r].idx1])
    `ERW_ASSERT(a_idx2_present, valid_q[6] |-> col_en_q[6][row_min_q[r].idx2])
    `ERW_ASSERT(a_idx_distinct, valid_q[6] |-> row_min_q[r].idx1 != row_min_q[r].idx2)
    `ERW_ASSERT(a_dev0_present,
                valid_q[6] |-> rec.row[r].dev0_valid && col_en_q[6][rec.row[r].dev0_col])
    `ERW_ASSERT(a_dev1_present,
                (valid_q[6] && rec.row[r].dev1_valid) |->
                col_en_q[6][rec.row[r].dev1_col] && rec.row[r].dev1_col != rec.row[r].dev0_col)
    `ERW_ASSERT(a_dev1_nc2, (valid_q[6] && rec.row[r].dev1_valid) |-> nc2_q[6])
  end

  for (genvar p = 0; p < MAX_COLS; p++) begin : g_col_check
    `ERW_ASSERT_KNOWN(a_in_known, ctl_i.valid && ctl_i.col_en[p], {app_i[p], c2v_i[p]})
    `ERW_ASSERT_KNOWN(a_app_known, out_valid_o && col_en_q[STAGES][p], app_o[p])
  end

endmodule
