// =============================================================================
// erw_qmem_bank.sv : APP memory bank tile, both contexts
// =============================================================================

`include "erw_assert.svh"

module erw_qmem_bank
  import erw_pkg::*;
#(
  parameter int BANK = 0
) (
  input logic clk_i,
  input logic arst_ni,

  // ---------------------------------------------------------------------------
  // Decode read, fields of the columns of beat slot BANK % COLS_PER_BEAT
  // ---------------------------------------------------------------------------
  input  logic                               iss_valid_i,
  input  logic                               iss_ctx_i,
  input  logic                               iss_q32_i,
  input  logic [ BEAT_W-1:0]                 iss_beat_i,
  input  logic [BEATS32-1:0]                 iss_col_en_i,
  input  logic [BEATS32-1:0][    WORD_W-1:0] iss_word_i,
  input  logic [BEATS32-1:0][    LANE_W-1:0] iss_rot_i,
  input  logic [  GF4_W-1:0]                 iss_coef_i,
  input  logic [ WORD_W-1:0]                 iss_last_word_i,
  output logic [  LANES-1:0][    SYM4_W-1:0] rd_app_o,
  output logic [  LANES-1:0][APP_PART_W-1:0] rd_app32_o,

  // ---------------------------------------------------------------------------
  // Decode write
  // ---------------------------------------------------------------------------
  input logic                               wb_valid_i,
  input logic                               wb_ctx_i,
  input logic                               wb_q32_i,
  input logic [ BEAT_W-1:0]                 wb_beat_i,
  input logic [BEATS32-1:0]                 wb_col_en_i,
  input logic [BEATS32-1:0][    WORD_W-1:0] wb_word_i,
  input logic [BEATS32-1:0][    LANE_W-1:0] wb_rot_i,
  input logic [  GF4_W-1:0]                 wb_coef_i,
  input logic [ WORD_W-1:0]                 wb_last_word_i,
  input logic [  LANES-1:0][    SYM4_W-1:0] wb_app_i,
  input logic [  LANES-1:0][APP_PART_W-1:0] wb_app32_i,

  // ---------------------------------------------------------------------------
  // Word writes, GF(4) cells and the GF(32) quarter of each symbol
  // ---------------------------------------------------------------------------
  input logic [1:0]                             ld_valid_i,
  input logic                                   ld_ctx_i,
  input logic                                   ld_q32_i,
  input logic [1:0][ COL_W-1:0]                 ld_bank_i,
  input logic [1:0][WORD_W-1:0]                 ld_word_i,
  input logic [1:0][ LANES-1:0]                 ld_lane_en_i,
  input logic [1:0][ LANES-1:0][APP_SLOT_W-1:0] ld_data_i,
  input logic [1:0][ LANES-1:0][APP_PART_W-1:0] ld_part_i,

  // ---------------------------------------------------------------------------
  // Process loads
  // ---------------------------------------------------------------------------
  input logic                                    hl_valid_i,
  input logic                                    hl_ctx_i,
  input logic                                    hl_q32_i,
  input logic [HARQ_GROUP_W-1:0]                 hl_group_i,
  input logic [ HARQ_MACROS-1:0]                 hl_row_en_i,
  input logic [ HARQ_MACROS-1:0][HARQ_ROW_W-1:0] hl_data_i,

  // ---------------------------------------------------------------------------
  // Word reads and hard decisions
  // ---------------------------------------------------------------------------
  input  logic [1:0]                             lr_valid_i,
  input  logic                                   lr_ctx_i,
  input  logic [1:0][ COL_W-1:0]                 lr_bank_i,
  input  logic [1:0][WORD_W-1:0]                 lr_word_i,
  output logic [1:0][ LANES-1:0][APP_PART_W-1:0] lr_data_o,

  input  logic                        dr_valid_i,
  input  logic                        dr_ctx_i,
  input  logic                        dr_q32_i,
  input  logic [BEAT_W-1:0]           dr_beat_i,
  output logic [ MAX_Z-1:0][GF_W-1:0] dr_hd_o
);

  localparam int QUARTER = BANK / COLS_PER_BEAT;
  localparam int SLOT_BITS = $clog2(COLS_PER_BEAT);
  localparam int WORD32_W = $clog2(APP_WORDS32);

  logic rst_ni;

  erw_rst_sync #(
    .STAGES(1)
  ) u_rst (
    .clk_i (clk_i),
    .rst_ni(arst_ni),
    .rst_no(rst_ni)
  );

  // ===========================================================================
  // GF(4) h permutation in delta form
  // ===========================================================================

  // Products and inverses are tables built from the package functions at
  // elaboration, so no modulo of theirs reaches the netlist
  function automatic logic [Q4-1:0][Q4-1:0][GF4_W-1:0] gf4_products();
    logic [Q4-1:0][Q4-1:0][GF4_W-1:0] products;
    for (int a = 0; a < Q4; a++) begin
      for (int b = 0; b < Q4; b++) begin
        products[a][b] = gf4_mul(GF4_W'(a), GF4_W'(b));
      end
    end
    return products;
  endfunction

  function automatic logic [Q4-1:0][GF4_W-1:0] gf4_inverses();
    logic [Q4-1:0][GF4_W-1:0] inverses;
    for (int a = 0; a < Q4; a++) begin
      inverses[a] = gf4_inv(GF4_W'(a));
    end
    return inverses;
  endfunction

  localparam logic [Q4-1:0][Q4-1:0][GF4_W-1:0] GF4_PRODUCT = gf4_products();
  localparam logic [Q4-1:0][GF4_W-1:0] GF4_INVERSE = gf4_inverses();

  // z' = h*z, D'[e] = D[h^-1 * e]
  function automatic sym4_t permute4(input sym4_t sym, input logic [GF4_W-1:0] h);
    sym4_t perm;
    perm               = '0;
    perm[0][GF4_W-1:0] = GF4_PRODUCT[h][sym[0][GF4_W-1:0]];
    for (int e = 1; e < Q4; e++) begin
      perm[e] = sym[GF4_PRODUCT[GF4_INVERSE[h]][e]];
    end
    return perm;
  endfunction

  // z = h^-1 * z', D[e] = D'[h*e]
  function automatic sym4_t unpermute4(input sym4_t perm, input logic [GF4_W-1:0] h);
    sym4_t sym;
    sym               = '0;
    sym[0][GF4_W-1:0] = GF4_PRODUCT[GF4_INVERSE[h]][perm[0][GF4_W-1:0]];
    for (int e = 1; e < Q4; e++) begin
      sym[e] = perm[GF4_PRODUCT[h][e]];
    end
    return sym;
  endfunction

  // ===========================================================================
  // Row addresses
  // ===========================================================================

  // Second word of a column, wrapping at the last word of the circulant
  function automatic logic [WORD_W-1:0] next_word(input logic [WORD_W-1:0] word,
                                                  input logic [WORD_W-1:0] last_word);
    return (word == last_word) ? '0 : word + 1'b1;
  endfunction

  // Each slot reads or writes the one word it keeps after the splice, word
  // w at or above rot and w2 below it
  function automatic logic [APP_ROW_W-1:0] slot_row(
    input logic q32, input logic [BEAT_W-1:0] beat, input logic [WORD_W-1:0] word,
    input logic [LANE_W-1:0] rot, input logic [WORD_W-1:0] last_word,
    input logic [LANE_W-1:0] slot);
    logic [WORD_W-1:0] kept;
    kept = (slot >= rot) ? word : next_word(word, last_word);
    return q32 ? APP_ROW_W'({beat, kept[WORD32_W-1:0]}) : APP_ROW_W'(kept);
  endfunction

  // Row of a word read, the beat of a GF(32) bank above its word
  function automatic logic [APP_ROW_W-1:0] word_row(input logic q32, input logic [BEAT_W-1:0] beat,
                                                    input logic [WORD_W-1:0] word);
    return q32 ? APP_ROW_W'({beat, word[WORD32_W-1:0]}) : APP_ROW_W'(word);
  endfunction

  // ===========================================================================
  // Decode read, stage 0: register the rows
  // ===========================================================================

  // GF(4) takes this bank's own column, GF(32) the column of the beat
  logic                             iss_q32;
  logic [BEAT_W-1:0]                iss_pick;
  logic                             rd4_q;
  logic                             rd32_q;
  logic                             rd_col_q;
  logic                             rd_ctx_q;
  logic [LANE_W-1:0]                rd_rot_q;
  logic [ GF4_W-1:0]                rd_coef_q;
  logic [ LANES-1:0][APP_ROW_W-1:0] rd_row_q;

  assign iss_q32  = HAS_GF32 && iss_q32_i;
  assign iss_pick = iss_q32 ? iss_beat_i : BEAT_W'(QUARTER);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd4_q    <= 1'b0;
      rd32_q   <= 1'b0;
      rd_col_q <= 1'b0;
      rd_ctx_q <= 1'b0;
    end else begin
      rd4_q    <= iss_valid_i && !iss_q32;
      rd32_q   <= iss_valid_i && iss_q32;
      rd_col_q <= iss_valid_i && iss_col_en_i[iss_pick];
      if (iss_valid_i) begin
        rd_ctx_q <= iss_ctx_i;
      end
    end
  end

  // The data registers of the decode read and write, the word writes and the
  // process loads take their inputs in every cycle, and the registered valid
  // beside them qualifies every use. With an input valid as their enable, one
  // register of another unit would drive the enables of every tile.
  always_ff @(posedge clk_i) begin
    rd_rot_q  <= iss_rot_i[iss_pick];
    rd_coef_q <= iss_coef_i;
  end

  // One copy of the rows serves both arrays. A copy per context would take
  // the same value in every cycle, and synthesis merges such registers.
  always_ff @(posedge clk_i) begin
    for (int slot = 0; slot < LANES; slot++) begin
      rd_row_q[slot] <= slot_row(
        iss_q32,
        iss_beat_i,
        iss_word_i[iss_pick],
        iss_rot_i[iss_pick],
        iss_last_word_i,
        LANE_W'(slot)
      );
    end
  end

  // ===========================================================================
  // Decode write, stage 0: rows and data
  // ===========================================================================

  // Inverse of the read: slot i takes lane i-rot
  logic                              wb_q32;
  logic [BEAT_W-1:0]                 wb_pick;
  logic                              wb_hit;
  logic [ LANES-1:0][ APP_ROW_W-1:0] wb_row;
  logic [ LANES-1:0][APP_PART_W-1:0] wb_data;

  assign wb_q32  = HAS_GF32 && wb_q32_i;
  assign wb_pick = wb_q32 ? wb_beat_i : BEAT_W'(QUARTER);
  assign wb_hit  = wb_valid_i && wb_col_en_i[wb_pick];

  always_comb begin
    for (int slot = 0; slot < LANES; slot++) begin
      logic [LANE_W-1:0] lane;
      lane = LANE_W'(slot) - wb_rot_i[wb_pick];
      wb_row[slot] = slot_row(wb_q32, wb_beat_i, wb_word_i[wb_pick], wb_rot_i[wb_pick],
                              wb_last_word_i, LANE_W'(slot));
      if (wb_q32) begin
        wb_data[slot] = wb_app32_i[lane];
      end else begin
        wb_data[slot] = APP_PART_W'(unpermute4(wb_app_i[lane], wb_coef_i));
      end
    end
  end

  // ===========================================================================
  // Decode write, stage 1: register, then write the cells
  // ===========================================================================

  // The cells are written a cycle after the write stage, to keep the
  // scheduler's write record off the cell enables. This is still in time
  // for a group that issues in the cycle after the write stage, because its
  // array read comes a cycle after its issue.
  logic [NUM_CTX-1:0]                 wr_en_q;
  logic                               wr_q32_q;
  logic [  LANES-1:0][ APP_ROW_W-1:0] wr_row_q;
  logic [  LANES-1:0][APP_PART_W-1:0] wr_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_en_q <= '0;
    end else begin
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        wr_en_q[ctx] <= wb_hit && wb_ctx_i == 1'(ctx);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    wr_q32_q  <= wb_q32;
    wr_row_q  <= wb_row;
    wr_data_q <= wb_data;
  end

  // ===========================================================================
  // Word write and process load modes
  // ===========================================================================

  // The intake and the job queue set their q32 flags when a load is bound
  // to a context, cycles before its first write. Each context keeps its own
  // copy so that the flag reaches every cell from a local register.
  logic [NUM_CTX-1:0] ld_q32_q;
  logic [NUM_CTX-1:0] hl_q32_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ld_q32_q <= '0;
      hl_q32_q <= '0;
    end else begin
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        if (ld_ctx_i == 1'(ctx)) begin
          ld_q32_q[ctx] <= HAS_GF32 && ld_q32_i;
        end
        if (hl_ctx_i == 1'(ctx)) begin
          hl_q32_q[ctx] <= HAS_GF32 && hl_q32_i;
        end
      end
    end
  end

  // ===========================================================================
  // Word write register
  // ===========================================================================

  // Each context gets its own valid copy, so the cell enables start at flops
  // next to that array. The intake counts this cycle in its write history.
  logic [NUM_CTX-1:0][       1:0]                 load_valid_q;
  logic [        1:0][ COL_W-1:0]                 load_bank_q;
  logic [        1:0][WORD_W-1:0]                 load_word_q;
  logic [        1:0][ LANES-1:0]                 load_lane_en_q;
  logic [        1:0][ LANES-1:0][APP_SLOT_W-1:0] load_data_q;
  logic [        1:0][ LANES-1:0][APP_PART_W-1:0] load_part_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_valid_q <= '0;
    end else begin
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        load_valid_q[ctx] <= (ld_ctx_i == 1'(ctx)) ? ld_valid_i : 2'b00;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    load_bank_q    <= ld_bank_i;
    load_word_q    <= ld_word_i;
    load_lane_en_q <= ld_lane_en_i;
    load_data_q    <= ld_data_i;
    load_part_q    <= ld_part_i;
  end

  // ===========================================================================
  // Process load register
  // ===========================================================================

  // Registering the process load moves its cell writes a cycle later. The
  // job queue starts a decode of the context only after the load has ended,
  // and a_hl_iss below checks that no decode read meets the last write.
  logic [     NUM_CTX-1:0]                 hl_valid_q;
  logic [HARQ_GROUP_W-1:0]                 hl_group_q;
  logic [ HARQ_MACROS-1:0]                 hl_row_en_q;
  logic [ HARQ_MACROS-1:0][HARQ_ROW_W-1:0] hl_data_q;

  if (HAS_HARQ) begin : g_hl
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        hl_valid_q <= '0;
      end else begin
        for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
          hl_valid_q[ctx] <= hl_valid_i && hl_ctx_i == 1'(ctx);
        end
      end
    end

    always_ff @(posedge clk_i) begin
      hl_group_q  <= hl_group_i;
      hl_row_en_q <= hl_row_en_i;
      hl_data_q   <= hl_data_i;
    end
  end else begin : g_no_hl
    assign hl_valid_q  = '0;
    assign hl_group_q  = '0;
    assign hl_row_en_q = '0;
    assign hl_data_q   = '0;

    logic unused_hl;
    assign unused_hl = ^{hl_valid_i, hl_group_i, hl_row_en_i, hl_data_i};
  end

  // ===========================================================================
  // Word read and drain registers
  // ===========================================================================

  logic [       1:0]                lr_valid_q;
  logic                             lr_ctx_q;
  logic                             lr_q32_q;
  logic [       1:0][APP_ROW_W-1:0] lr_row_q;
  logic                             dr_ctx_q;
  logic                             dr_q32_q;
  logic [BEAT_W-1:0]                dr_beat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lr_valid_q <= '0;
    end else begin
      lr_valid_q <= lr_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (|lr_valid_i) begin
      lr_ctx_q <= lr_ctx_i;
      lr_q32_q <= ld_q32_q[lr_ctx_i];
    end
    for (int port = 0; port < 2; port++) begin
      if (lr_valid_i[port]) begin
        lr_row_q[port] <=
          word_row(ld_q32_q[lr_ctx_i], lr_bank_i[port][SLOT_BITS+:BEAT_W], lr_word_i[port]);
      end
    end
    if (dr_valid_i) begin
      dr_ctx_q  <= dr_ctx_i;
      dr_q32_q  <= HAS_GF32 && dr_q32_i;
      dr_beat_q <= dr_beat_i;
    end
  end

  // ===========================================================================
  // Context arrays
  // ===========================================================================

  logic [NUM_CTX-1:0][LANES-1:0][APP_PART_W-1:0]                 arr_rd_data;
  logic [NUM_CTX-1:0][      1:0][     LANES-1:0][APP_PART_W-1:0] arr_lr_data;
  logic [NUM_CTX-1:0][MAX_Z-1:0][      GF_W-1:0]                 arr_hd;

  for (genvar ctx = 0; ctx < NUM_CTX; ctx++) begin : g_ctx
    erw_app_array #(
      .BANK(BANK)
    ) u_array (
      .clk_i       (clk_i),
      .rd_valid_i  ((rd4_q || rd32_q) && rd_col_q && rd_ctx_q == 1'(ctx)),
      .rd_q32_i    (rd32_q),
      .rd_row_i    (rd_row_q),
      .rd_data_o   (arr_rd_data[ctx]),
      .wr_en_i     (wr_en_q[ctx]),
      .wr_q32_i    (wr_q32_q),
      .wr_row_i    (wr_row_q),
      .wr_data_i   (wr_data_q),
      .ld_valid_i  (load_valid_q[ctx]),
      .ld_q32_i    (ld_q32_q[ctx]),
      .ld_bank_i   (load_bank_q),
      .ld_word_i   (load_word_q),
      .ld_lane_en_i(load_lane_en_q),
      .ld_data_i   (load_data_q),
      .ld_part_i   (load_part_q),
      .hl_valid_i  (hl_valid_q[ctx]),
      .hl_q32_i    (hl_q32_q[ctx]),
      .hl_group_i  (hl_group_q),
      .hl_row_en_i (hl_row_en_q),
      .hl_data_i   (hl_data_q),
      .lr_valid_i  (lr_ctx_q == 1'(ctx) ? lr_valid_q : 2'b00),
      .lr_q32_i    (lr_q32_q),
      .lr_row_i    (lr_row_q),
      .lr_data_o   (arr_lr_data[ctx]),
      .hd_o        (arr_hd[ctx])
    );
  end

  // ===========================================================================
  // Decode read, stage 1: array read
  // ===========================================================================

  logic                              app4_q;
  logic                              app32_q;
  logic [ LANES-1:0][APP_PART_W-1:0] app_slot_q;
  logic [LANE_W-1:0]                 app_rot_q;
  logic [ GF4_W-1:0]                 app_coef_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      app4_q  <= 1'b0;
      app32_q <= 1'b0;
    end else begin
      app4_q  <= rd4_q;
      app32_q <= rd32_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd4_q || rd32_q) begin
      app_slot_q <= arr_rd_data[rd_ctx_q];
      app_rot_q  <= rd_rot_q;
      app_coef_q <= rd_coef_q;
    end
  end

  // ===========================================================================
  // Decode read, stage 2: rotate, permute
  // ===========================================================================

  // Lane k takes slot rot+k, which holds symbol rot+k of word w or, past the
  // end of the word, the matching symbol of w2. GF(32) symbols leave in
  // stored order.
  logic [LANES-1:0][    SYM4_W-1:0] rd_app_q;
  logic [LANES-1:0][APP_PART_W-1:0] rd_app32_q;

  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (app4_q) begin
        rd_app_q[lane] <= permute4(app_slot_q[LANE_W'(lane)+app_rot_q][SYM4_W-1:0], app_coef_q);
      end
      if (app32_q) begin
        rd_app32_q[lane] <= app_slot_q[LANE_W'(lane)+app_rot_q];
      end
    end
  end

  assign rd_app_o   = rd_app_q;
  assign rd_app32_o = rd_app32_q;

  // ===========================================================================
  // Word reads and drain
  // ===========================================================================

  // The read rows are registered here and the cells leave through the read
  // mux without a further register, as from a synchronous RAM. The select
  // shells register the data, which keeps both reads at two cycles.
  logic [MAX_Z-1:0][GF_W-1:0] hd_ctx;

  assign lr_data_o = arr_lr_data[lr_ctx_q];
  assign hd_ctx    = arr_hd[dr_ctx_q];

  // A GF(32) beat-b column keeps its byte 0 in rows b * APP_WORDS32 onward,
  // where GF(4) symbols b * MAX_Z32 onward sit
  always_comb begin
    dr_hd_o = hd_ctx;
    if (HAS_GF32 && dr_q32_q) begin
      for (int sym = 0; sym < MAX_Z32; sym++) begin
        for (int beat = 0; beat < BEATS32; beat++) begin
          if (dr_beat_q == BEAT_W'(beat)) begin
            dr_hd_o[sym] = hd_ctx[beat*MAX_Z32+sym];
          end
        end
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // The registered word write and process load meet no decode read at the
  // cells, decode write or other load of their context
  for (genvar ctx = 0; ctx < NUM_CTX; ctx++) begin : g_load_check
    logic loading;

    assign loading = |load_valid_q[ctx];

    `ERW_ASSERT(a_load_iss, loading && (rd4_q || rd32_q) |-> rd_ctx_q != 1'(ctx))
    `ERW_ASSERT(a_load_wr, loading |-> !wr_en_q[ctx])
    `ERW_ASSERT(a_load_hl, loading |-> !hl_valid_q[ctx])
    `ERW_ASSERT(a_load_q32, loading |-> $past(ld_q32_q[ctx]) == ld_q32_q[ctx])
    `ERW_ASSERT(a_hl_iss, hl_valid_q[ctx] && (rd4_q || rd32_q) |-> rd_ctx_q != 1'(ctx))
    `ERW_ASSERT(a_hl_wr, hl_valid_q[ctx] |-> !wr_en_q[ctx])
    `ERW_ASSERT(a_hl_q32, hl_valid_q[ctx] |-> $past(hl_q32_q[ctx]) == hl_q32_q[ctx])
  end

  // Load modes held from the cycle before every load write
  `ERW_ASSERT(a_ld_q32_held, |ld_valid_i |-> (HAS_GF32 && ld_q32_i) == ld_q32_q[ld_ctx_i])
  `ERW_ASSERT(a_hl_q32_held, hl_valid_i |-> (HAS_GF32 && hl_q32_i) == hl_q32_q[hl_ctx_i])

endmodule
