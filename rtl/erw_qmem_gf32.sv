// =============================================================================
// erw_qmem_gf32.sv : GF(32) splice and rotator
// =============================================================================

`include "erw_assert.svh"

module erw_qmem_gf32
  import erw_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input  logic                                             rd_valid_i,
  input  logic       [  BEAT_W-1:0]                        rd_beat_i,
  input  logic       [MAX_COLS-1:0][LANE_W-1:0]            rd_rot_i,
  input  logic       [MAX_COLS-1:0][ LANES-1:0][SYM_W-1:0] rd_data_i,
  output cnu_app32_t [   LANES-1:0]                        rd_app32_o,

  input  dec_wb_t                                         wb_i,
  input  cnu_app32_t [   LANES-1:0]                       wb_app32_i,
  output logic       [MAX_COLS-1:0][LANES-1:0][SYM_W-1:0] wr_data_o
);

  localparam int COLS = COLS_PER_BEAT;
  localparam int COL32_W = $clog2(COLS_PER_BEAT);

  // ===========================================================================
  // Read stage 1: bank select
  // ===========================================================================

  // The array has already taken slots at or above rot from word w and the
  // ones below from w2
  logic                                   s1_valid_q;
  logic [COLS-1:0][ LANES-1:0][SYM_W-1:0] s1_data_q;
  logic [COLS-1:0][LANE_W-1:0]            s1_rot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= rd_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_valid_i) begin
      for (int col = 0; col < COLS; col++) begin
        logic [COL_W-1:0] bank;
        bank = {rd_beat_i, COL32_W'(col)};
        for (int slot = 0; slot < LANES; slot++) begin
          s1_data_q[col][slot] <= rd_data_i[bank][slot];
        end
        s1_rot_q[col] <= rd_rot_i[bank];
      end
    end
  end

  // ===========================================================================
  // Read stage 2: rotate into lanes
  // ===========================================================================

  cnu_app32_t [LANES-1:0] rd_app32_q;

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      for (int col = 0; col < COLS; col++) begin
        for (int lane = 0; lane < LANES; lane++) begin
          rd_app32_q[lane][col] <= s1_data_q[col][LANE_W'(lane)+s1_rot_q[col]];
        end
      end
    end
  end

  assign rd_app32_o = rd_app32_q;

  // Valid, context and the group fields are the caller's
  logic unused_wb;
  assign unused_wb = ^{wb_i.valid, wb_i.ctx, wb_i.q32, wb_i.group, wb_i.addr.col_en,
                       wb_i.addr.word, wb_i.addr.coef, wb_i.addr.last_word};

  // ===========================================================================
  // Write data
  // ===========================================================================

  // Slot i takes lane i - rot. Every bank gets the column of its position in
  // the beat and the enables pick the beat.
  logic [COLS-1:0][LANE_W-1:0]              wb_rot;
  logic [COLS-1:0][ LANES-1:0][SYM32_W-1:0] wb_slot;

  always_comb begin
    for (int col = 0; col < COLS; col++) begin
      logic [COL_W-1:0] bank;
      bank        = {wb_i.beat, COL32_W'(col)};
      wb_rot[col] = wb_i.addr.rot[bank];
      for (int slot = 0; slot < LANES; slot++) begin
        wb_slot[col][slot] = wb_app32_i[LANE_W'(slot)-wb_rot[col]][col];
      end
    end
    for (int bank = 0; bank < MAX_COLS; bank++) begin
      wr_data_o[bank] = wb_slot[bank%COLS];
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `ERW_ASSERT_KNOWN(a_rd32_known, rd_valid_i, rd_beat_i)
  `ERW_ASSERT_KNOWN(a_wb32_known, wb_i.valid && wb_i.q32, wb_i.beat)

endmodule
