// =============================================================================
// erw_cnu32_cfg.sv : GF(32) row minima and extra-column processor
// =============================================================================

`include "erw_assert.svh"

module erw_cnu32_cfg
  import erw_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input logic                                            valid_i,
  input logic [       BEAT_W-1:0]                        beat_i,
  input logic                                            bank_i,
  input logic [COLS_PER_BEAT-1:0]                        col_en_i,
  input logic                                            nc2_i,
  input logic [     OFFSET_W-1:0]                        offset_i,
  input logic [COLS_PER_BEAT-1:0][ROWS32-1:0][C2V_W-1:0] delta_i,

  // First configuration cycle of a check
  output logic copy_o,
  output logic copy_bank_o,

  // One group of eight delta rows per cycle, rows 8 * group_o + slot + 1
  output logic                                         group_valid_o,
  output logic                                         group_bank_o,
  output logic     [       BEAT_W-1:0]                 group_o,
  output logic     [COLS_PER_BEAT-1:0]                 row_we_o,
  output c2v_row_t [COLS_PER_BEAT-1:0]                 row_o,
  output logic     [COLS_PER_BEAT-1:0][2:0][C2V_W-1:0] clamp_o
);

  // ===========================================================================
  // Local formats
  // ===========================================================================

  localparam int SLOTS = COLS_PER_BEAT;
  localparam int CANDS = Q32 / 2;
  localparam int SUM_W = C2V_W + 1;

  typedef logic [SUM_W-1:0] sum_t;

  // A pair candidate that nc = 1 rules out loses to every single deviation
  localparam sum_t SUM_OFF = '1;

  typedef logic [Q32-1:0][CANDS-1:1][GF32_W-1:0] pair_table_t;

  // Row a of pair j for delta row e: the rows a < a xor e in increasing a
  function automatic pair_table_t pair_table();
    pair_table_t table_out;
    int          count;
    table_out = '0;
    for (int e = 1; e < Q32; e++) begin
      count = 0;
      for (int a = 1; a < Q32; a++) begin
        if (a < (a ^ e)) begin
          count++;
          table_out[e][count] = GF32_W'(a);
        end
      end
    end
    return table_out;
  endfunction

  localparam pair_table_t PAIR_ROW = pair_table();

  function automatic sum_t row_sum(input c2v_t a, input c2v_t b);
    return sum_t'(a) + sum_t'(b);
  endfunction

  // Pair of rows a < b, first m1 + m1, else m1 + m2 then m2 + m1
  function automatic config_t pair_config(input min2_t ra, input min2_t rb);
    config_t cand;
    config_t alt;
    cand.total = row_sum(ra.m1[C2V_W-1:0], rb.m1[C2V_W-1:0]);
    cand.pair  = 1'b1;
    cand.col0  = ra.idx1;
    cand.col1  = rb.idx1;
    alt.total  = row_sum(ra.m2[C2V_W-1:0], rb.m1[C2V_W-1:0]);
    alt.pair   = 1'b1;
    alt.col0   = ra.idx2;
    alt.col1   = rb.idx1;
    if (ra.idx1 == rb.idx1) begin
      cand.total = row_sum(ra.m1[C2V_W-1:0], rb.m2[C2V_W-1:0]);
      cand.col1  = rb.idx2;
      cand       = config_min(cand, alt);
    end
    return cand;
  endfunction

  function automatic logic [C2V_W-1:0] clamp(input logic [C2V_W-1:0] value,
                                             input logic [OFFSET_W-1:0] offset);
    return (value > offset) ? value - offset : '0;
  endfunction

  function automatic logic [C2V_W-1:0] saturate(input sum_t total);
    return (total > sum_t'(C2V_MAX)) ? C2V_MAX : total[C2V_W-1:0];
  endfunction

  // ===========================================================================
  // Stage 4: first two merge levels of the beat
  // ===========================================================================

  min2_t [ROWS32-1:0][1:0] level2;

  always_comb begin
    for (int r = 0; r < ROWS32; r++) begin
      min2_t [  SLOTS-1:0] leaf;
      min2_t [SLOTS/2-1:0] level1;
      for (int k = 0; k < SLOTS; k++) begin
        leaf[k].m1   = col_en_i[k] ? cnu_sum_t'(delta_i[k][r]) : TREE_ABSENT;
        leaf[k].idx1 = {beat_i, LANE_W'(k)};
        leaf[k].m2   = TREE_ABSENT;
        leaf[k].idx2 = {beat_i, LANE_W'(k)};
      end
      for (int i = 0; i < SLOTS / 2; i++) level1[i] = min2_merge(leaf[2*i], leaf[2*i+1]);
      for (int i = 0; i < 2; i++) level2[r][i] = min2_merge(level1[2*i], level1[2*i+1]);
    end
  end

  min2_t [  ROWS32-1:0][1:0] level2_q;
  logic                      valid4_q;
  logic  [  BEAT_W-1:0]      beat4_q;
  logic                      bank4_q;
  logic                      nc2_4_q;
  logic  [OFFSET_W-1:0]      offset4_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid4_q <= 1'b0;
    end else begin
      valid4_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    level2_q  <= level2;
    beat4_q   <= beat_i;
    bank4_q   <= bank_i;
    nc2_4_q   <= nc2_i;
    offset4_q <= offset_i;
  end

  // ===========================================================================
  // Stage 5: last merge level and accumulation over the four beats
  // ===========================================================================

  // Earlier beats hold lower columns, so the accumulated minima are lo
  min2_t [ROWS32-1:0] acc_d;
  min2_t [ROWS32-1:0] acc_q;

  always_comb begin
    for (int r = 0; r < ROWS32; r++) begin
      min2_t beat_min;
      beat_min = min2_merge(level2_q[r][0], level2_q[r][1]);
      acc_d[r] = (beat4_q == '0) ? beat_min : min2_merge(acc_q[r], beat_min);
    end
  end

  logic load;

  assign load = valid4_q && beat4_q == BEAT_W'(BEATS32 - 1);

  always_ff @(posedge clk_i) begin
    if (valid4_q) begin
      acc_q <= acc_d;
    end
  end

  // The snapshot holds a check for the four cycles of its configuration
  // while the accumulator takes the next check.
  min2_t [  ROWS32-1:0] snap_q;
  logic                 snap_nc2_q;
  logic  [OFFSET_W-1:0] snap_offset_q;
  logic                 snap_bank_q;
  logic  [ BEATS32-1:0] phase_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= '0;
    end else begin
      phase_q <= {phase_q[BEATS32-2:0], load};
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      snap_q        <= acc_d;
      snap_nc2_q    <= nc2_4_q;
      snap_offset_q <= offset4_q;
      snap_bank_q   <= bank4_q;
    end
  end

  assign copy_o      = phase_q[0];
  assign copy_bank_o = snap_bank_q;

  // ===========================================================================
  // Config stage 1: candidate sums, first compare level
  // ===========================================================================

  config_t  [ SLOTS-1:0][CANDS/2-1:0]            level_c1;
  c2v_row_t [ SLOTS-1:0]                         row_c1;
  logic     [ SLOTS-1:0][        1:0][C2V_W-1:0] clamp_c1;
  logic     [ SLOTS-1:0]                         we_c1;
  logic     [BEAT_W-1:0]                         group_c1;

  always_comb begin
    config_t [CANDS-1:0] cand;
    level_c1 = '0;
    row_c1   = '0;
    clamp_c1 = '0;
    we_c1    = '0;
    group_c1 = '0;
    cand     = '0;
    for (int k = 0; k < BEATS32; k++) begin
      if (phase_q[k]) begin
        group_c1 = BEAT_W'(k);
        for (int s = 0; s < SLOTS; s++) begin
          if (SLOTS * k + s + 1 < Q32) begin
            cand[0].total = sum_t'(snap_q[SLOTS*k+s].m1[C2V_W-1:0]);
            cand[0].pair  = 1'b0;
            cand[0].col0  = snap_q[SLOTS*k+s].idx1;
            cand[0].col1  = '0;
            for (int j = 1; j < CANDS; j++) begin
              cand[j] = pair_config(
                snap_q[PAIR_ROW[SLOTS*k+s+1][j]-1],
                snap_q[(PAIR_ROW[SLOTS*k+s+1][j]^GF32_W'(SLOTS*k+s+1))-1]
              );
              if (!snap_nc2_q) cand[j].total = SUM_OFF;
            end
            for (int i = 0; i < CANDS / 2; i++) begin
              level_c1[s][i] = config_min(cand[2*i], cand[2*i+1]);
            end
            we_c1[s]       = 1'b1;
            row_c1[s].m1   = snap_q[SLOTS*k+s].m1[C2V_W-1:0];
            row_c1[s].m2   = snap_q[SLOTS*k+s].m2[C2V_W-1:0];
            row_c1[s].idx1 = snap_q[SLOTS*k+s].idx1;
            clamp_c1[s][0] = clamp(row_c1[s].m1, snap_offset_q);
            clamp_c1[s][1] = clamp(row_c1[s].m2, snap_offset_q);
          end
        end
      end
    end
  end

  config_t  [   SLOTS-1:0][CANDS/2-1:0]            level_c1_q;
  c2v_row_t [   SLOTS-1:0]                         row_c1_q;
  logic     [   SLOTS-1:0][        1:0][C2V_W-1:0] clamp_c1_q;
  logic     [   SLOTS-1:0]                         we_c1_q;
  logic     [  BEAT_W-1:0]                         group_c1_q;
  logic                                            valid_c1_q;
  logic     [OFFSET_W-1:0]                         offset_c1_q;
  logic                                            bank_c1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_c1_q <= 1'b0;
    end else begin
      valid_c1_q <= |phase_q;
    end
  end

  always_ff @(posedge clk_i) begin
    level_c1_q  <= level_c1;
    row_c1_q    <= row_c1;
    clamp_c1_q  <= clamp_c1;
    we_c1_q     <= we_c1;
    group_c1_q  <= group_c1;
    offset_c1_q <= snap_offset_q;
    bank_c1_q   <= snap_bank_q;
  end

  // ===========================================================================
  // Config stage 2: remaining compare levels, saturation and offset
  // ===========================================================================

  // Both finalists are saturated and clamped beside the last compare, to keep
  // the offset subtract off the compare path.
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      config_t [3:0]            level2c;
      config_t [1:0]            final_pair;
      logic    [1:0][C2V_W-1:0] final_clamp;
      logic                     take_second;
      for (int i = 0; i < 4; i++) level2c[i] = config_min(level_c1_q[s][2*i], level_c1_q[s][2*i+1]);
      for (int i = 0; i < 2; i++) begin
        final_pair[i]  = config_min(level2c[2*i], level2c[2*i+1]);
        final_clamp[i] = clamp(saturate(final_pair[i].total), offset_c1_q);
      end
      take_second         = final_pair[1].total < final_pair[0].total;

      row_o[s]            = row_c1_q[s];
      row_o[s].w          = saturate(final_pair[take_second].total);
      row_o[s].dev0_valid = 1'b1;
      row_o[s].dev0_col   = final_pair[take_second].col0;
      row_o[s].dev1_valid = final_pair[take_second].pair;
      row_o[s].dev1_col   = final_pair[take_second].pair ? final_pair[take_second].col1 : '0;
      clamp_o[s][0]       = final_clamp[take_second];
      clamp_o[s][2:1]     = clamp_c1_q[s];
    end
  end

  assign group_valid_o = valid_c1_q;
  assign group_bank_o  = bank_c1_q;
  assign group_o       = group_c1_q;
  assign row_we_o      = valid_c1_q ? we_c1_q : '0;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `ERW_ASSERT(a_beats_in_order, valid4_q && beat4_q != '0 |-> $past(valid4_q) && beat4_q == $past
                                (beat4_q) + BEAT_W'(1))

  for (genvar r = 0; r < ROWS32; r++) begin : g_row_check
    `ERW_ASSERT(a_m1_filled, load |-> !acc_d[r].m1[C2V_W])
    `ERW_ASSERT(a_m2_filled, load |-> !acc_d[r].m2[C2V_W])
    `ERW_ASSERT(a_idx_distinct, load |-> acc_d[r].idx1 != acc_d[r].idx2)
  end

endmodule
