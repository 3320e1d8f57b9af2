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
      b_lane_q <= lane_i;
      b_mask_q <= mask;
      b_bank_q <= bank_i;
      b_word_q <= word_i;
      b_sym_q  <= sym_i;
    end
  end

  cost_sum_t [SYMS-1:0] b_sum;

  always_comb begin
    for (int i = 0; i < SYMS; i++) begin
      logic      [SLOT_IDX_W-1:0] slot;
      cost_vec_t                  old;
      slot = SLOT_IDX_W'(b_lane_q) + SLOT_IDX_W'(i);
      old = b_add_q ?
        sym_unpack(lr_data_i[slot[SLOT_IDX_W-1]][slot[LANE_W-1:0]][SYM32_W-1:0], Q32) : '0;
      b_sum[i] = sym_add(old, b_sure_q, b_new_q, b_sym_q[i], Q32);
    end
  end

  // ===========================================================================
  // Stage C: minimum
  // ===========================================================================

  logic                               c_valid_q;
  logic      [LANE_W-1:0]             c_lane_q;
  logic      [ SLOTS-1:0]             c_mask_q;
  logic      [       1:0][ COL_W-1:0] c_bank_q;
  logic      [       1:0][WORD_W-1:0] c_word_q;
  cost_sum_t [  SYMS-1:0]             c_sum_q;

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

  logic                               d_valid_q;
  logic      [LANE_W-1:0]             d_lane_q;
  logic      [ SLOTS-1:0]             d_mask_q;
  logic      [       1:0][ COL_W-1:0] d_bank_q;
  logic      [       1:0][WORD_W-1:0] d_word_q;
  cost_sum_t [  SYMS-1:0]             d_sum_q;
  logic      [  SYMS-1:0][ SUM_W-1:0] d_min_q;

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
      d_stored[i] = sym_pack(sym_normalize(d_sum_q[i], d_min_q[i], Q32), Q32);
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
