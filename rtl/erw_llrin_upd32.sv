// =============================================================================
// erw_llrin_upd32.sv : GF(32) repeat accumulation and load writes
// =============================================================================

`include "erw_assert.svh"

module erw_llrin_upd32
  import erw_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input logic                                    issue_i,
  input logic                                    new_i,
  input logic                                    add_i,
  input logic                                    sure_i,
  input logic [         LANE_W-1:0]              lane_i,
  input logic [                4:0]              len_i,
  input logic [                1:0][  COL_W-1:0] bank_i,
  input logic [                1:0][ WORD_W-1:0] word_i,
  input logic [SYMS_PER_BEAT32-1:0][SYM32_W-1:0] sym_i,

  input logic [1:0][LANES-1:0][SYM_W-1:0] lr_data_i,

  output logic                              empty_o,
  output logic [1:0]                        ld_valid_o,
  output logic [1:0][ COL_W-1:0]            ld_bank_o,
  output logic [1:0][WORD_W-1:0]            ld_word_o,
  output logic [1:0][ LANES-1:0]            ld_lane_en_o,
  output logic [1:0][ LANES-1:0][SYM_W-1:0] ld_data_o
);

  localparam int SLOTS = 2 * LANES;
  localparam int SYMS = SYMS_PER_BEAT32;
  localparam int SUM_W = COST_W + 1;
  localparam int SLOT_IDX_W = $clog2(SLOTS);

  typedef logic [Q32-1:0][COST_W-1:0] vec32_t;
  typedef logic [Q32-1:0][SUM_W-1:0] sum32_t;

  // Cost vector of a stored symbol
  function automatic vec32_t sym_unpack(input logic [SYM32_W-1:0] stored);
    vec32_t              cost;
    logic   [GF32_W-1:0] z;
    logic   [GF32_W-1:0] e;
    z = stored[GF32_W-1:0];
    for (int a = 0; a < Q32; a++) begin
      e       = GF32_W'(a) ^ z;
      cost[a] = (e == '0) ? '0 : stored[COST_W*e+:COST_W];
    end
    return cost;
  endfunction

  // Hard decision and deltas of a normalized cost vector
  function automatic logic [SYM32_W-1:0] sym_pack(input vec32_t cost);
    logic [ GF32_W-1:0] z;
    logic [SYM32_W-1:0] stored;
    z = GF32_W'(Q32 - 1);
    for (int a = Q32 - 1; a >= 0; a--) begin
      if (cost[a] == '0) begin
        z = GF32_W'(a);
      end
    end
    stored             = '0;
    stored[GF32_W-1:0] = z;
    for (int e = 1; e < Q32; e++) begin
      stored[COST_W*e+:COST_W] = cost[GF32_W'(e)^z];
    end
    return stored;
  endfunction

  // ===========================================================================
  // Stage B: read data arrives, unpack and add
  // ===========================================================================

  logic                           b_valid_q;
  logic                           b_new_q;
  logic                           b_add_q;
  logic                           b_sure_q;
  logic [LANE_W-1:0]              b_lane_q;
  logic [ SLOTS-1:0]              b_mask_q;
  logic [       1:0][  COL_W-1:0] b_bank_q;
  logic [       1:0][ WORD_W-1:0] b_word_q;
  logic [  SYMS-1:0][SYM32_W-1:0] b_sym_q;
  logic [ SLOTS-1:0]              mask;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      mask[s] = (5'(s) >= 5'(lane_i)) && (5'(s) < 5'(lane_i) + len_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
    end else begin
      b_valid_q <= issue_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_i) begin
      b_new_q  <= new_i;
      b_add_q  <= add_i;
      b_sure_q <= sure_i;
      b_lane_q <= lane_i;
      b_mask_q <= mask;
      b_bank_q <= bank_i;
      b_word_q <= word_i;
      b_sym_q  <= sym_i;
    end
  end

  sum32_t [SYMS-1:0] b_sum;

  always_comb begin
    for (int i = 0; i < SYMS; i++) begin
      logic   [SLOT_IDX_W-1:0] slot;
      vec32_t                  old;
      vec32_t                  inc;
      slot = SLOT_IDX_W'(b_lane_q) + SLOT_IDX_W'(i);
      old = b_add_q ? sym_unpack(lr_data_i[slot[SLOT_IDX_W-1]][slot[LANE_W-1:0]][SYM32_W-1:0]) : '0;
      if (b_sure_q) begin
        inc    = '1;
        inc[0] = '0;
      end else if (b_new_q) begin
        inc = b_sym_q[i];
      end else begin
        inc = '0;
      end
      for (int a = 0; a < Q32; a++) begin
        b_sum[i][a] = SUM_W'(old[a]) + SUM_W'(inc[a]);
      end
    end
  end

  // ===========================================================================
  // Stage C: minimum
  // ===========================================================================

  logic                            c_valid_q;
  logic   [LANE_W-1:0]             c_lane_q;
  logic   [ SLOTS-1:0]             c_mask_q;
  logic   [       1:0][ COL_W-1:0] c_bank_q;
  logic   [       1:0][WORD_W-1:0] c_word_q;
  sum32_t [  SYMS-1:0]             c_sum_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c_valid_q <= 1'b0;
    end else begin
      c_valid_q <= b_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (b_valid_q) begin
      c_lane_q <= b_lane_q;
      c_mask_q <= b_mask_q;
      c_bank_q <= b_bank_q;
      c_word_q <= b_word_q;
      c_sum_q  <= b_sum;
    end
  end

  logic [SYMS-1:0][SUM_W-1:0] c_min;

  always_comb begin
    for (int i = 0; i < SYMS; i++) begin
      logic [Q32-1:0][SUM_W-1:0] level;
      level = c_sum_q[i];
      for (int width = Q32 / 2; width >= 1; width = width / 2) begin
        for (int j = 0; j < width; j++) begin
          level[j] = (level[2*j] < level[2*j+1]) ? level[2*j] : level[2*j+1];
        end
      end
      c_min[i] = level[0];
    end
  end

  // ===========================================================================
  // Stage D: normalize, saturate, convert
  // ===========================================================================

  logic                            d_valid_q;
  logic   [LANE_W-1:0]             d_lane_q;
  logic   [ SLOTS-1:0]             d_mask_q;
  logic   [       1:0][ COL_W-1:0] d_bank_q;
  logic   [       1:0][WORD_W-1:0] d_word_q;
  sum32_t [  SYMS-1:0]             d_sum_q;
  logic   [  SYMS-1:0][ SUM_W-1:0] d_min_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d_valid_q <= 1'b0;
    end else begin
      d_valid_q <= c_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (c_valid_q) begin
      d_lane_q <= c_lane_q;
      d_mask_q <= c_mask_q;
      d_bank_q <= c_bank_q;
      d_word_q <= c_word_q;
      d_sum_q  <= c_sum_q;
      d_min_q  <= c_min;
    end
  end

  logic [SYMS-1:0][SYM32_W-1:0] d_stored;

  always_comb begin
    for (int i = 0; i < SYMS; i++) begin
      vec32_t             cost;
      logic   [SUM_W-1:0] diff;
      for (int a = 0; a < Q32; a++) begin
        diff    = d_sum_q[i][a] - d_min_q[i];
        cost[a] = diff[SUM_W-1] ? COST_MAX : diff[COST_W-1:0];
      end
      d_stored[i] = sym_pack(cost);
    end
  end

  // ===========================================================================
  // Load port registers
  // ===========================================================================

  logic [1:0] ld_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ld_valid_q <= '0;
    end else begin
      for (int w = 0; w < 2; w++) begin
        ld_valid_q[w] <= d_valid_q && (d_mask_q[w*LANES+:LANES] != '0);
      end
    end
  end

  // Symbol i of the chunk goes to slot lane + i
  always_ff @(posedge clk_i) begin
    if (d_valid_q) begin
      ld_bank_o <= d_bank_q;
      ld_word_o <= d_word_q;
      for (int w = 0; w < 2; w++) begin
        ld_lane_en_o[w] <= d_mask_q[w*LANES+:LANES];
        for (int l = 0; l < LANES; l++) begin
          ld_data_o[w][l] <= (SLOT_IDX_W'(w * LANES + l) == SLOT_IDX_W'(d_lane_q)) ? d_stored[0]
                                                                           : d_stored[1];
        end
      end
    end
  end

  assign ld_valid_o = ld_valid_q;
  assign empty_o    = !b_valid_q && !c_valid_q && !d_valid_q && (ld_valid_q == '0);

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `ERW_ASSERT(a_upd32_len, issue_i |-> len_i inside {[1 : SYMS]})

endmodule
