// =============================================================================
// erw_harq_comb.sv : saturating combine of two soft rows
// =============================================================================

`include "erw_assert.svh"

module erw_harq_comb
  import erw_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input logic                  valid_i,
  input logic                  q32_i,
  input logic [     LANES-1:0] add_i,
  input logic [HARQ_ROW_W-1:0] stored_i,
  input logic [HARQ_ROW_W-1:0] recv_i,

  output logic                  valid_o,
  output logic [HARQ_ROW_W-1:0] row_o
);

  localparam int SUM_W = COST_W + 1;

  typedef logic [Q32-1:0][SUM_W-1:0] sum32_t;
  typedef logic [Q32-1:0][COST_W-1:0] cost32_t;

  // A row is eight GF(4) symbols or one GF(32) symbol. Both are kept as
  // cost vectors of 32 entries here, GF(4) lane l in entries 4l to 4l+3.

  function automatic cost32_t to_cost(input logic [HARQ_ROW_W-1:0] row, input logic q32);
    cost32_t              cost;
    logic    [ GF4_W-1:0] z4;
    logic    [ GF4_W-1:0] index;
    logic    [GF32_W-1:0] z32;
    cost = '0;
    if (q32) begin
      z32 = row[GF32_W-1:0];
      for (int a = 1; a < Q32; a++) begin
        cost[z32^GF32_W'(a)] = row[a*COST_W+:COST_W];
      end
    end else begin
      for (int l = 0; l < LANES; l++) begin
        z4 = row[l*SYM4_W+:GF4_W];
        for (int a = 1; a < Q4; a++) begin
          index                 = z4 ^ GF4_W'(a);
          cost[4*l+int'(index)] = row[l*SYM4_W+a*COST_W+:COST_W];
        end
      end
    end
    return cost;
  endfunction

  // ===========================================================================
  // Stage 1: cost form and sum
  // ===========================================================================

  logic                     s1_valid_q;
  logic                     s1_q32_q;
  logic    [     LANES-1:0] s1_add_q;
  sum32_t                   s1_sum_q;
  logic    [HARQ_ROW_W-1:0] s1_recv_q;
  cost32_t                  stored_cost;
  cost32_t                  recv_cost;

  assign stored_cost = to_cost(stored_i, q32_i);
  assign recv_cost   = to_cost(recv_i, q32_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      s1_q32_q  <= q32_i;
      s1_add_q  <= add_i;
      s1_recv_q <= recv_i;
      for (int a = 0; a < Q32; a++) begin
        s1_sum_q[a] <= SUM_W'(stored_cost[a]) + SUM_W'(recv_cost[a]);
      end
    end
  end

  // ===========================================================================
  // Stage 2: minimum of each vector
  // ===========================================================================

  logic                               s2_valid_q;
  logic                               s2_q32_q;
  logic   [     LANES-1:0]            s2_add_q;
  sum32_t                             s2_sum_q;
  logic   [HARQ_ROW_W-1:0]            s2_recv_q;
  logic   [     LANES-1:0][SUM_W-1:0] s2_min4_q;
  logic   [     SUM_W-1:0]            s2_min32_q;
  logic   [     LANES-1:0][SUM_W-1:0] min4;
  logic   [     SUM_W-1:0]            min32;
  logic   [           3:0][SUM_W-1:0] min_pair;
  logic   [           1:0][SUM_W-1:0] min_quad;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      logic [SUM_W-1:0] m01;
      logic [SUM_W-1:0] m23;
      m01     = (s1_sum_q[4*l] < s1_sum_q[4*l+1]) ? s1_sum_q[4*l] : s1_sum_q[4*l+1];
      m23     = (s1_sum_q[4*l+2] < s1_sum_q[4*l+3]) ? s1_sum_q[4*l+2] : s1_sum_q[4*l+3];
      min4[l] = (m01 < m23) ? m01 : m23;
    end

    // Balanced tree over the eight lanes, not a chain
    for (int l = 0; l < 4; l++) begin
      min_pair[l] = (min4[2*l] < min4[2*l+1]) ? min4[2*l] : min4[2*l+1];
    end
    for (int l = 0; l < 2; l++) begin
      min_quad[l] = (min_pair[2*l] < min_pair[2*l+1]) ? min_pair[2*l] : min_pair[2*l+1];
    end
    min32 = (min_quad[0] < min_quad[1]) ? min_quad[0] : min_quad[1];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_q32_q   <= s1_q32_q;
      s2_add_q   <= s1_add_q;
      s2_sum_q   <= s1_sum_q;
      s2_recv_q  <= s1_recv_q;
      s2_min4_q  <= min4;
      s2_min32_q <= min32;
    end
  end

  // ===========================================================================
  // Stage 3: normalize, saturate, hard decision
  // ===========================================================================

  logic                                s3_valid_q;
  logic                                s3_q32_q;
  logic    [     LANES-1:0]            s3_add_q;
  cost32_t                             s3_cost_q;
  logic    [     LANES-1:0][GF4_W-1:0] s3_z4_q;
  logic    [    GF32_W-1:0]            s3_z32_q;
  logic    [HARQ_ROW_W-1:0]            s3_recv_q;
  cost32_t                             norm;
  logic    [     LANES-1:0][GF4_W-1:0] z4;
  logic    [    GF32_W-1:0]            z32;

  always_comb begin
    for (int a = 0; a < Q32; a++) begin
      logic [SUM_W-1:0] base;
      logic [SUM_W-1:0] diff;
      base    = s2_q32_q ? s2_min32_q : s2_min4_q[a/4];
      diff    = s2_sum_q[a] - base;
      norm[a] = diff[COST_W] ? COST_MAX : diff[COST_W-1:0];
    end

    // Lowest index holding cost zero
    for (int l = 0; l < LANES; l++) begin
      z4[l] = '0;
      for (int a = Q4 - 1; a >= 0; a--) begin
        if (norm[4*l+a] == '0) z4[l] = GF4_W'(a);
      end
    end
    z32 = '0;
    for (int a = Q32 - 1; a >= 0; a--) begin
      if (norm[a] == '0) z32 = GF32_W'(a);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
    end else begin
      s3_valid_q <= s2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_valid_q) begin
      s3_q32_q  <= s2_q32_q;
      s3_add_q  <= s2_add_q;
      s3_cost_q <= norm;
      s3_z4_q   <= z4;
      s3_z32_q  <= z32;
      s3_recv_q <= s2_recv_q;
    end
  end

  // ===========================================================================
  // Stage 4: back to hard decision and deltas
  // ===========================================================================

  logic                  s4_valid_q;
  logic [HARQ_ROW_W-1:0] s4_row_q;
  logic [HARQ_ROW_W-1:0] packed_row;
  logic [     GF4_W-1:0] perm_index;

  always_comb begin
    packed_row = '0;
    perm_index = '0;
    if (s3_q32_q) begin
      packed_row[GF32_W-1:0] = s3_z32_q;
      for (int e = 1; e < Q32; e++) begin
        packed_row[e*COST_W+:COST_W] = s3_cost_q[s3_z32_q^GF32_W'(e)];
      end
      if (!s3_add_q[0]) packed_row = s3_recv_q;
    end else begin
      for (int l = 0; l < LANES; l++) begin
        if (s3_add_q[l]) begin
          packed_row[l*SYM4_W+:GF4_W] = s3_z4_q[l];
          for (int e = 1; e < Q4; e++) begin
            perm_index                            = s3_z4_q[l] ^ GF4_W'(e);
            packed_row[l*SYM4_W+e*COST_W+:COST_W] = s3_cost_q[4*l+int'(perm_index)];
          end
        end else begin
          packed_row[l*SYM4_W+:SYM4_W] = s3_recv_q[l*SYM4_W+:SYM4_W];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_valid_q <= 1'b0;
    end else begin
      s4_valid_q <= s3_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s3_valid_q) begin
      s4_row_q <= packed_row;
    end
  end

  assign valid_o = s4_valid_q;
  assign row_o   = s4_row_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Only a lane that adds has a defined sum, because the stored row of a lane
  // written afresh can be any value the process memory held
  `ERW_ASSERT(
    a_comb_min_zero,
    s3_valid_q && s3_add_q[0] |-> s3_q32_q ? s3_cost_q[s3_z32_q] == '0 : s3_cost_q[s3_z4_q[0]] == '0)
  `ERW_ASSERT(a_comb_no_wrap,
              s2_valid_q && s2_add_q[0] |-> s2_sum_q[0] >= (s2_q32_q ? s2_min32_q : s2_min4_q[0]))

endmodule
