// =============================================================================
// erw_sched_cnu.sv : check node controls of the decode pipe
// =============================================================================

`include "erw_assert.svh"

module erw_sched_cnu
  import erw_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input logic                rd4_valid_i,
  input logic [MAX_COLS-1:0] rd4_col_en_i,
  input logic                rd4_nc2_i,
  input logic [OFFSET_W-1:0] rd4_offset_i,

  input logic                     rd32_valid_i,
  input logic      [  BEAT_W-1:0] rd32_beat_i,
  input app_addr_t                rd32_addr_i,
  input logic                     rd32_nc2_i,
  input logic      [OFFSET_W-1:0] rd32_offset_i,

  output cnu_ctl_t   cnu_ctl_o,
  output cnu32_ctl_t cnu32_ctl_o
);

  // ===========================================================================
  // GF(4) controls
  // ===========================================================================

  // Taken from the stage before and registered, so the controls leave from
  // flops
  logic                cnu_valid_q;
  logic [MAX_COLS-1:0] cnu_col_en_q;
  logic                cnu_nc2_q;
  logic [OFFSET_W-1:0] cnu_offset_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cnu_valid_q <= 1'b0;
    end else begin
      cnu_valid_q <= rd4_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    cnu_col_en_q <= rd4_col_en_i;
    cnu_nc2_q    <= rd4_nc2_i;
    cnu_offset_q <= rd4_offset_i;
  end

  assign cnu_ctl_o.valid  = cnu_valid_q;
  assign cnu_ctl_o.col_en = cnu_col_en_q;
  assign cnu_ctl_o.nc2    = cnu_nc2_q;
  assign cnu_ctl_o.offset = cnu_offset_q;

  // ===========================================================================
  // GF(32) controls, the columns and coefficients of one beat
  // ===========================================================================

  if (HAS_GF32) begin : g_cnu32_ctl
    logic                                 valid_q;
    logic [       BEAT_W-1:0]             beat_q;
    logic [COLS_PER_BEAT-1:0]             col_en_q;
    logic [COLS_PER_BEAT-1:0][GF32_W-1:0] coef_q;
    logic                                 nc2_q;
    logic [     OFFSET_W-1:0]             offset_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q <= 1'b0;
      end else begin
        valid_q <= rd32_valid_i;
      end
    end

    always_ff @(posedge clk_i) begin
      beat_q   <= rd32_beat_i;
      col_en_q <= rd32_addr_i.col_en[COLS_PER_BEAT*rd32_beat_i+:COLS_PER_BEAT];
      nc2_q    <= rd32_nc2_i;
      offset_q <= rd32_offset_i;
      for (int k = 0; k < COLS_PER_BEAT; k++) begin
        coef_q[k] <= rd32_addr_i.coef[COLS_PER_BEAT*rd32_beat_i+k][GF32_W-1:0];
      end
    end

    assign cnu32_ctl_o.valid  = valid_q;
    assign cnu32_ctl_o.beat   = beat_q;
    assign cnu32_ctl_o.col_en = col_en_q;
    assign cnu32_ctl_o.coef   = coef_q;
    assign cnu32_ctl_o.nc2    = nc2_q;
    assign cnu32_ctl_o.offset = offset_q;

    // Fields of the stage that the controls do not need
    logic unused_addr;
    assign unused_addr = ^{rd32_addr_i.word, rd32_addr_i.rot, rd32_addr_i.last_word};
  end else begin : g_no_cnu32_ctl
    assign cnu32_ctl_o = '0;

    logic unused_rd32;
    assign unused_rd32 = ^{rd32_valid_i, rd32_beat_i, rd32_addr_i, rd32_nc2_i, rd32_offset_i};
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `ERW_ASSERT(a_one_field, !(rd4_valid_i && rd32_valid_i))
  `ERW_ASSERT_KNOWN(a_cnu_known, cnu_ctl_o.valid, cnu_ctl_o)
  `ERW_ASSERT_KNOWN(a_cnu32_known, cnu32_ctl_o.valid, cnu32_ctl_o)

endmodule
