// =============================================================================
// erw_qmem.sv : APP memory, bank tiles and read select shells
// =============================================================================

`include "erw_assert.svh"

module erw_qmem
  import erw_pkg::*;
(
  input logic clk_i,
  // The wrapper's assertions are disabled by the unit reset itself, because
  // only the tiles and shells hold reset registers
  /* verilator lint_off SYNCASYNCNET */
  input logic arst_ni,
  /* verilator lint_on SYNCASYNCNET */

  input  dec_issue_t             iss_i,
  output cnu_app4_t  [LANES-1:0] rd_app_o,

  input dec_wb_t               wb_i,
  input cnu_app4_t [LANES-1:0] wb_app_i,

  output cnu_app32_t [LANES-1:0] rd_app32_o,
  input  cnu_app32_t [LANES-1:0] wb_app32_i,

  input logic [1:0]                        ld_valid_i,
  input logic                              ld_ctx_i,
  input logic                              ld_q32_i,
  input logic [1:0][ COL_W-1:0]            ld_bank_i,
  input logic [1:0][WORD_W-1:0]            ld_word_i,
  input logic [1:0][ LANES-1:0]            ld_lane_en_i,
  input logic [1:0][ LANES-1:0][SYM_W-1:0] ld_data_i,

  input logic                                    hl_valid_i,
  input logic                                    hl_ctx_i,
  input logic                                    hl_q32_i,
  input logic [HARQ_GROUP_W-1:0]                 hl_group_i,
  input logic [ HARQ_MACROS-1:0]                 hl_row_en_i,
  input logic [ HARQ_MACROS-1:0][HARQ_ROW_W-1:0] hl_data_i,

  input  logic [1:0]                        lr_valid_i,
  input  logic                              lr_ctx_i,
  input  logic [1:0][ COL_W-1:0]            lr_bank_i,
  input  logic [1:0][WORD_W-1:0]            lr_word_i,
  output logic [1:0][ LANES-1:0][SYM_W-1:0] lr_data_o,

  input  logic                       dr_valid_i,
  input  logic                       dr_ctx_i,
  input  logic                       dr_q32_i,
  input  logic [COL_W-1:0]           dr_bank_i,
  output logic [MAX_Z-1:0][GF_W-1:0] dr_hd_o
);

  // ===========================================================================
  // Tile shape
  // ===========================================================================

  // One tile per bank. A GF(32) symbol is split by entry across the four
  // banks of its beat slot, so beat slot p is the four outputs of tiles p,
  // p+8, p+16 and p+24 joined here by wiring, and the h permutation sits in
  // the GF(32) check-node unit. A tile of those four banks was not taken,
  // because its word write, process load and word read buses come to about
  // 15,000 port bits.
  localparam int RDSEL_SLOTS = 2;
  localparam int RDSEL_GROUPS = LANES / RDSEL_SLOTS;
  localparam int HDSEL_COUNT = 4;
  localparam int HDSEL_SYMS = MAX_Z / HDSEL_COUNT;
  localparam int SLOT_BITS = $clog2(COLS_PER_BEAT);

  // ===========================================================================
  // Tile wiring
  // ===========================================================================

  logic [MAX_COLS-1:0][BEATS32-1:0]                                 iss_col_en;
  logic [MAX_COLS-1:0][BEATS32-1:0][    WORD_W-1:0]                 iss_word;
  logic [MAX_COLS-1:0][BEATS32-1:0][    LANE_W-1:0]                 iss_rot;
  logic [MAX_COLS-1:0][BEATS32-1:0]                                 wb_col_en;
  logic [MAX_COLS-1:0][BEATS32-1:0][    WORD_W-1:0]                 wb_word;
  logic [MAX_COLS-1:0][BEATS32-1:0][    LANE_W-1:0]                 wb_rot;
  logic [MAX_COLS-1:0][  LANES-1:0][    SYM4_W-1:0]                 tile_rd_app;
  logic [MAX_COLS-1:0][  LANES-1:0][APP_PART_W-1:0]                 tile_rd_app32;
  logic [MAX_COLS-1:0][  LANES-1:0][    SYM4_W-1:0]                 tile_wb_app;
  logic [MAX_COLS-1:0][  LANES-1:0][APP_PART_W-1:0]                 tile_wb_app32;
  logic [         1:0][  LANES-1:0][APP_SLOT_W-1:0]                 ld_low;
  logic [ BEATS32-1:0][        1:0][     LANES-1:0][APP_PART_W-1:0] ld_part;
  logic [MAX_COLS-1:0][        1:0][     LANES-1:0][APP_PART_W-1:0] tile_lr_data;
  logic [MAX_COLS-1:0][  MAX_Z-1:0][      GF_W-1:0]                 tile_hd;

  for (genvar port = 0; port < 2; port++) begin : g_ld_port
    for (genvar slot = 0; slot < LANES; slot++) begin : g_ld_slot
      assign ld_low[port][slot] = ld_data_i[port][slot][APP_SLOT_W-1:0];
      for (genvar quarter = 0; quarter < BEATS32; quarter++) begin : g_ld_quarter
        if (HAS_GF32) begin : g_part
          assign ld_part[quarter][port][slot] =
              ld_data_i[port][slot][APP_PART_W*quarter+:APP_PART_W];
        end else begin : g_no_part
          assign ld_part[quarter][port][slot] = '0;
        end
      end
    end
  end

  // ===========================================================================
  // Bank tiles
  // ===========================================================================

  for (genvar bank = 0; bank < MAX_COLS; bank++) begin : g_bank
    localparam int QUARTER = bank / COLS_PER_BEAT;
    localparam int SLOT = bank % COLS_PER_BEAT;

    for (genvar beat = 0; beat < BEATS32; beat++) begin : g_beat
      assign iss_col_en[bank][beat] = iss_i.addr.col_en[beat*COLS_PER_BEAT+SLOT];
      assign iss_word[bank][beat]   = iss_i.addr.word[beat*COLS_PER_BEAT+SLOT];
      assign iss_rot[bank][beat]    = iss_i.addr.rot[beat*COLS_PER_BEAT+SLOT];
      assign wb_col_en[bank][beat]  = wb_i.addr.col_en[beat*COLS_PER_BEAT+SLOT];
      assign wb_word[bank][beat]    = wb_i.addr.word[beat*COLS_PER_BEAT+SLOT];
      assign wb_rot[bank][beat]     = wb_i.addr.rot[beat*COLS_PER_BEAT+SLOT];
    end

    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      assign rd_app_o[lane][bank] = tile_rd_app[bank][lane];
      assign rd_app32_o[lane][SLOT][APP_PART_W*QUARTER+:APP_PART_W] = tile_rd_app32[bank][lane];
      assign tile_wb_app[bank][lane] = wb_app_i[lane][bank];
      assign tile_wb_app32[bank][lane] = wb_app32_i[lane][SLOT][APP_PART_W*QUARTER+:APP_PART_W];
    end

    erw_qmem_bank #(
      .BANK(bank)
    ) u_bank (
      .clk_i          (clk_i),
      .arst_ni        (arst_ni),
      .iss_valid_i    (iss_i.valid),
      .iss_ctx_i      (iss_i.ctx),
      .iss_q32_i      (iss_i.q32),
      .iss_beat_i     (iss_i.beat),
      .iss_col_en_i   (iss_col_en[bank]),
      .iss_word_i     (iss_word[bank]),
      .iss_rot_i      (iss_rot[bank]),
      .iss_coef_i     (iss_i.addr.coef[bank][GF4_W-1:0]),
      .iss_last_word_i(iss_i.addr.last_word),
      .rd_app_o       (tile_rd_app[bank]),
      .rd_app32_o     (tile_rd_app32[bank]),
      .wb_valid_i     (wb_i.valid),
      .wb_ctx_i       (wb_i.ctx),
      .wb_q32_i       (wb_i.q32),
      .wb_beat_i      (wb_i.beat),
      .wb_col_en_i    (wb_col_en[bank]),
      .wb_word_i      (wb_word[bank]),
      .wb_rot_i       (wb_rot[bank]),
      .wb_coef_i      (wb_i.addr.coef[bank][GF4_W-1:0]),
      .wb_last_word_i (wb_i.addr.last_word),
      .wb_app_i       (tile_wb_app[bank]),
      .wb_app32_i     (tile_wb_app32[bank]),
      .ld_valid_i     (ld_valid_i),
      .ld_ctx_i       (ld_ctx_i),
      .ld_q32_i       (ld_q32_i),
      .ld_bank_i      (ld_bank_i),
      .ld_word_i      (ld_word_i),
      .ld_lane_en_i   (ld_lane_en_i),
      .ld_data_i      (ld_low),
      .ld_part_i      (ld_part[QUARTER]),
      .hl_valid_i     (hl_valid_i),
      .hl_ctx_i       (hl_ctx_i),
      .hl_q32_i       (hl_q32_i),
      .hl_group_i     (hl_group_i),
      .hl_row_en_i    (hl_row_en_i),
      .hl_data_i      (hl_data_i),
      .lr_valid_i     (lr_valid_i),
      .lr_ctx_i       (lr_ctx_i),
      .lr_bank_i      (lr_bank_i),
      .lr_word_i      (lr_word_i),
      .lr_data_o      (tile_lr_data[bank]),
      .dr_valid_i     (dr_valid_i),
      .dr_ctx_i       (dr_ctx_i),
      .dr_q32_i       (dr_q32_i),
      .dr_beat_i      (dr_bank_i[SLOT_BITS+:BEAT_W]),
      .dr_hd_o        (tile_hd[bank])
    );
  end

  // ===========================================================================
  // Word read shells, one per port and pair of slots
  // ===========================================================================

  for (genvar port = 0; port < 2; port++) begin : g_rdsel_port
    for (genvar group = 0; group < RDSEL_GROUPS; group++) begin : g_rdsel
      logic [   MAX_COLS-1:0][RDSEL_SLOTS-1:0][APP_PART_W-1:0] tile_data;
      logic [RDSEL_SLOTS-1:0][      SYM_W-1:0]                 rdsel_data;

      for (genvar bank = 0; bank < MAX_COLS; bank++) begin : g_tile
        for (genvar slot = 0; slot < RDSEL_SLOTS; slot++) begin : g_slot
          assign tile_data[bank][slot] = tile_lr_data[bank][port][group*RDSEL_SLOTS+slot];
        end
      end

      for (genvar slot = 0; slot < RDSEL_SLOTS; slot++) begin : g_out
        assign lr_data_o[port][group*RDSEL_SLOTS+slot] = rdsel_data[slot];
      end

      erw_qmem_rdsel #(
        .SLOTS(RDSEL_SLOTS)
      ) u_rdsel (
        .clk_i      (clk_i),
        .arst_ni    (arst_ni),
        .ld_ctx_i   (ld_ctx_i),
        .ld_q32_i   (ld_q32_i),
        .lr_valid_i (lr_valid_i[port]),
        .lr_ctx_i   (lr_ctx_i),
        .lr_bank_i  (lr_bank_i[port]),
        .tile_data_i(tile_data),
        .lr_data_o  (rdsel_data)
      );
    end
  end

  // ===========================================================================
  // Hard-decision shells, one per range of symbols
  // ===========================================================================

  for (genvar group = 0; group < HDSEL_COUNT; group++) begin : g_hdsel
    logic [  MAX_COLS-1:0][HDSEL_SYMS-1:0][GF_W-1:0] tile_hd_part;
    logic [HDSEL_SYMS-1:0][      GF_W-1:0]           hdsel_data;

    for (genvar bank = 0; bank < MAX_COLS; bank++) begin : g_tile
      assign tile_hd_part[bank] = tile_hd[bank][group*HDSEL_SYMS+:HDSEL_SYMS];
    end

    assign dr_hd_o[group*HDSEL_SYMS+:HDSEL_SYMS] = hdsel_data;

    erw_qmem_hdsel #(
      .SYMS(HDSEL_SYMS)
    ) u_hdsel (
      .clk_i     (clk_i),
      .arst_ni   (arst_ni),
      .dr_valid_i(dr_valid_i),
      .dr_q32_i  (dr_q32_i),
      .dr_bank_i (dr_bank_i),
      .tile_hd_i (tile_hd_part),
      .dr_hd_o   (hdsel_data)
    );
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic rst_ni;
  assign rst_ni = arst_ni;

  // Context phases exclude each other
  `ERW_ASSERT(a_ctx_iss_ld, iss_i.valid && |ld_valid_i |-> iss_i.ctx != ld_ctx_i)
  `ERW_ASSERT(a_ctx_iss_lr, iss_i.valid && |lr_valid_i |-> iss_i.ctx != lr_ctx_i)
  `ERW_ASSERT(a_ctx_iss_dr, iss_i.valid && dr_valid_i |-> iss_i.ctx != dr_ctx_i)
  `ERW_ASSERT(a_ctx_wb_ld, wb_i.valid && |ld_valid_i |-> wb_i.ctx != ld_ctx_i)
  `ERW_ASSERT(a_ctx_wb_lr, wb_i.valid && |lr_valid_i |-> wb_i.ctx != lr_ctx_i)
  `ERW_ASSERT(a_ctx_wb_dr, wb_i.valid && dr_valid_i |-> wb_i.ctx != dr_ctx_i)
  `ERW_ASSERT(a_ctx_ld_dr, |ld_valid_i && dr_valid_i |-> ld_ctx_i != dr_ctx_i)
  `ERW_ASSERT(a_ctx_lr_dr, |lr_valid_i && dr_valid_i |-> lr_ctx_i != dr_ctx_i)
  `ERW_ASSERT(a_ctx_hl_iss, hl_valid_i && iss_i.valid |-> hl_ctx_i != iss_i.ctx)
  `ERW_ASSERT(a_ctx_hl_wb, hl_valid_i && wb_i.valid |-> hl_ctx_i != wb_i.ctx)
  `ERW_ASSERT(a_ctx_hl_ld, hl_valid_i && |ld_valid_i |-> hl_ctx_i != ld_ctx_i)

  // Control known
  `ERW_ASSERT_KNOWN(a_iss_valid_known, 1'b1, iss_i.valid)
  `ERW_ASSERT_KNOWN(a_wb_valid_known, 1'b1, wb_i.valid)
  `ERW_ASSERT_KNOWN(a_ld_valid_known, 1'b1, ld_valid_i)
  `ERW_ASSERT_KNOWN(a_lr_valid_known, 1'b1, lr_valid_i)
  `ERW_ASSERT_KNOWN(a_dr_valid_known, 1'b1, dr_valid_i)
  `ERW_ASSERT_KNOWN(a_iss_known, iss_i.valid, {iss_i.ctx, iss_i.q32, iss_i.addr.col_en,
                                               iss_i.addr.last_word})
  `ERW_ASSERT_KNOWN(a_wb_known, wb_i.valid, {wb_i.ctx, wb_i.q32, wb_i.addr.col_en,
                                             wb_i.addr.last_word})
  `ERW_ASSERT_KNOWN(a_ld_known, |ld_valid_i, {
                    ld_ctx_i, ld_q32_i, ld_bank_i, ld_word_i, ld_lane_en_i})
  `ERW_ASSERT_KNOWN(a_lr_known, |lr_valid_i, {lr_ctx_i, lr_bank_i, lr_word_i})
  `ERW_ASSERT_KNOWN(a_dr_known, dr_valid_i, {dr_ctx_i, dr_q32_i, dr_bank_i})

  // Addresses inside the bank
  `ERW_ASSERT(a_iss_last_word, iss_i.valid |-> iss_i.addr.last_word < WORD_W'(BANK_WORDS))
  `ERW_ASSERT(a_wb_last_word, wb_i.valid |-> wb_i.addr.last_word < WORD_W'(BANK_WORDS))
  `ERW_ASSERT(a_iss_last_word32,
              iss_i.valid && iss_i.q32 |-> iss_i.addr.last_word < WORD_W'(MAX_Z32 / LANES))
  `ERW_ASSERT(a_wb_last_word32,
              wb_i.valid && wb_i.q32 |-> wb_i.addr.last_word < WORD_W'(MAX_Z32 / LANES))

  // Per-column and per-port checks
  for (genvar col = 0; col < MAX_COLS; col++) begin : g_col_check
    logic                          iss_present;
    logic                          wb_present;
    logic [WORD_W+LANE_W+GF_W-1:0] iss_fields;
    logic [WORD_W+LANE_W+GF_W-1:0] wb_fields;

    assign iss_present = iss_i.valid && iss_i.addr.col_en[col];
    assign wb_present  = wb_i.valid && wb_i.addr.col_en[col];
    assign iss_fields  = {iss_i.addr.word[col], iss_i.addr.rot[col], iss_i.addr.coef[col]};
    assign wb_fields   = {wb_i.addr.word[col], wb_i.addr.rot[col], wb_i.addr.coef[col]};

    `ERW_ASSERT_KNOWN(a_iss_col_known, iss_present, iss_fields)
    `ERW_ASSERT_KNOWN(a_wb_col_known, wb_present, wb_fields)
    `ERW_ASSERT(a_iss_word, iss_present |-> iss_i.addr.word[col] <= iss_i.addr.last_word)
    `ERW_ASSERT(a_wb_word, wb_present |-> wb_i.addr.word[col] <= wb_i.addr.last_word)
    `ERW_ASSERT(a_iss_coef4, iss_present && !iss_i.q32 |-> iss_i.addr.coef[col] inside {[1 : 3]})
    `ERW_ASSERT(a_iss_coef32, iss_present && iss_i.q32 |-> iss_i.addr.coef[col] != '0)
    `ERW_ASSERT(a_wb_coef32, wb_present && wb_i.q32 |-> wb_i.addr.coef[col] != '0)
  end

  for (genvar port = 0; port < 2; port++) begin : g_port_check
    `ERW_ASSERT(a_ld_word, ld_valid_i[port] |-> ld_word_i[port] < WORD_W'(BANK_WORDS))
    `ERW_ASSERT(a_ld_word32,
                ld_valid_i[port] && ld_q32_i |-> ld_word_i[port] < WORD_W'(MAX_Z32 / LANES))
    `ERW_ASSERT(a_lr_word, lr_valid_i[port] |-> lr_word_i[port] < WORD_W'(BANK_WORDS))
  end

  // The two word writes of a cycle never share a symbol
  logic ld_same_word;
  assign ld_same_word = &ld_valid_i && ld_bank_i[0] == ld_bank_i[1] && ld_word_i[0] == ld_word_i[1];
  `ERW_ASSERT(a_ld_overlap, ld_same_word |-> (ld_lane_en_i[0] & ld_lane_en_i[1]) == '0)
`endif

  // ===========================================================================
  // Unused fields
  // ===========================================================================

  // Group and job fields belong to other units, and the GF(32) coefficients
  // to the GF(32) check-node unit
  logic unused_fields;
  assign unused_fields = ^{iss_i.group, iss_i.first_iter, iss_i.offset, iss_i.addr.coef,
                           wb_i.group, wb_i.addr.coef};

endmodule
