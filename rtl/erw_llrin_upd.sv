// =============================================================================
// erw_llrin_upd.sv : symbol conversion, repeat accumulation, load writes
// =============================================================================

`include "erw_assert.svh"

module erw_llrin_upd
  import erw_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input logic                            issue_i,
  input logic                            new_i,
  input logic                            add_i,
  input logic                            sure_i,
  input logic  [ LANE_W-1:0]             lane_i,
  input logic  [        4:0]             len_i,
  input logic  [        1:0][ COL_W-1:0] bank_i,
  input logic  [        1:0][WORD_W-1:0] word_i,
  input sym4_t [2*LANES-1:0]             sym_i,

  input logic [1:0][LANES-1:0][SYM_W-1:0] lr_data_i,

  output logic                              empty_o,
  output logic [1:0]                        ld_valid_o,
  output logic [1:0][ COL_W-1:0]            ld_bank_o,
  output logic [1:0][WORD_W-1:0]            ld_word_o,
  output logic [1:0][ LANES-1:0]            ld_lane_en_o,
  output logic [1:0][ LANES-1:0][SYM_W-1:0] ld_data_o
);

  localparam int SLOTS = 2 * LANES;
  localparam int SUM_W = COST_W + 1;

  typedef logic [Q4-1:0][SUM_W-1:0] sum4_t;

  // ===========================================================================
  // Stage B: incoming and stored vectors, read data arrives
  // ===========================================================================

  logic                          b_valid_q;
  logic                          b_new_q;
  logic                          b_add_q;
  logic                          b_sure_q;
  logic  [SLOTS-1:0]             b_mask_q;
  logic  [      1:0][ COL_W-1:0] b_bank_q;
  logic  [      1:0][WORD_W-1:0] b_word_q;
  sym4_t [SLOTS-1:0]             b_sym_q;
  logic  [SLOTS-1:0]             mask;

  assign mask = chunk_mask(lane_i, len_i);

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
      b_mask_q <= mask;
      b_bank_q <= bank_i;
      b_word_q <= word_i;
      b_sym_q  <= sym_i;
    end
  end

  sum4_t [SLOTS-1:0]            b_sum;
  logic  [SLOTS-1:0][SUM_W-1:0] b_min;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      cost_vec_t             old;
      logic      [SUM_W-1:0] m01;
      logic      [SUM_W-1:0] m23;
      old      = b_add_q ? sym_unpack(SYM32_W'(lr_data_i[s/LANES][s%LANES][SYM4_W-1:0]), Q4) : '0;
      b_sum[s] = sum4_t'(sym_add(old, b_sure_q, b_new_q, cost_vec_t'(b_sym_q[s]), Q4));
      m01      = (b_sum[s][0] < b_sum[s][1]) ? b_sum[s][0] : b_sum[s][1];
      m23      = (b_sum[s][2] < b_sum[s][3]) ? b_sum[s][2] : b_sum[s][3];
      b_min[s] = (m01 < m23) ? m01 : m23;
    end
  end

  // ===========================================================================
  // Stage C: normalize, saturate, convert
  // ===========================================================================

  logic                          c_valid_q;
  logic  [SLOTS-1:0]             c_mask_q;
  logic  [      1:0][ COL_W-1:0] c_bank_q;
  logic  [      1:0][WORD_W-1:0] c_word_q;
  sum4_t [SLOTS-1:0]             c_sum_q;
  logic  [SLOTS-1:0][ SUM_W-1:0] c_min_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c_valid_q <= 1'b0;
    end else begin
      c_valid_q <= b_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (b_valid_q) begin
      c_mask_q <= b_mask_q;
      c_bank_q <= b_bank_q;
      c_word_q <= b_word_q;
      c_sum_q  <= b_sum;
      c_min_q  <= b_min;
    end
  end

  logic [SLOTS-1:0][SYM4_W-1:0] c_stored;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      c_stored[s] = SYM4_W'(sym_pack(sym_normalize(cost_sum_t'(c_sum_q[s]), c_min_q[s], Q4), Q4));
    end
  end

  // ===========================================================================
  // Stage D: load port registers
  // ===========================================================================

  logic [1:0] ld_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ld_valid_q <= '0;
    end else begin
      for (int w = 0; w < 2; w++) begin
        ld_valid_q[w] <= c_valid_q && (c_mask_q[w*LANES+:LANES] != '0);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (c_valid_q) begin
      ld_bank_o <= c_bank_q;
      ld_word_o <= c_word_q;
      for (int w = 0; w < 2; w++) begin
        ld_lane_en_o[w] <= c_mask_q[w*LANES+:LANES];
        for (int l = 0; l < LANES; l++) begin
          ld_data_o[w][l] <= SYM_W'(c_stored[w*LANES+l]);
        end
      end
    end
  end

  assign ld_valid_o = ld_valid_q;
  assign empty_o    = !b_valid_q && !c_valid_q && (ld_valid_q == '0);

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `ERW_ASSERT(a_upd_first_word, issue_i |-> mask[LANES-1:0] != '0)

endmodule
