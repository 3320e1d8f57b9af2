// =============================================================================
// erw_qmem.sv : APP memory, two contexts, rotator and h permutation
// =============================================================================

`include "erw_assert.svh"

module erw_qmem
  import erw_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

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
  input  logic [COL_W-1:0]           dr_bank_i,
  output logic [MAX_Z-1:0][GF_W-1:0] dr_hd_o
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

  // Second word of a column, wrapping at the last word of the circulant
  function automatic logic [WORD_W-1:0] next_word(input logic [WORD_W-1:0] word,
                                                  input logic [WORD_W-1:0] last_word);
    return (word == last_word) ? '0 : word + 1'b1;
  endfunction

  // ===========================================================================
  // Decode read, stage 0: register the addresses
  // ===========================================================================

  // A GF(32) beat reads the same per-bank addresses, so stage 0 and the
  // array are shared and only the beat is added. The GF(32) coefficients are
  // applied in the check-node units.
  localparam int COEF_W = GF4_W;

  logic                                                     iss_q32;
  logic                                                     wb_q32;
  logic                                                     iss_rd4_q;
  logic                                                     iss_rd32_q;
  logic                                                     iss_ctx_q;
  logic [  BEAT_W-1:0]                                      iss_beat_q;
  logic [MAX_COLS-1:0][  LANE_W-1:0]                        iss_rot_q;
  logic [MAX_COLS-1:0][  COEF_W-1:0]                        iss_coef_q;
  logic [ NUM_CTX-1:0][MAX_COLS-1:0][LANES-1:0][WORD_W-1:0] iss_word_q;

  assign iss_q32 = HAS_GF32 && iss_i.q32;
  assign wb_q32  = HAS_GF32 && wb_i.q32;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      iss_rd4_q  <= 1'b0;
      iss_rd32_q <= 1'b0;
      iss_ctx_q  <= 1'b0;
    end else begin
      iss_rd4_q  <= iss_i.valid && !iss_q32;
      iss_rd32_q <= iss_i.valid && iss_q32;
      if (iss_i.valid) begin
        iss_ctx_q <= iss_i.ctx;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (iss_i.valid) begin
      iss_beat_q <= iss_i.beat;
      for (int col = 0; col < MAX_COLS; col++) begin
        iss_rot_q[col]  <= iss_i.addr.rot[col];
        iss_coef_q[col] <= iss_i.addr.coef[col][COEF_W-1:0];
      end
    end
  end

  // Each slot reads the one word it keeps after the splice, word w at or
  // above rot and w2 below it. The addresses are held per context so that
  // each array has its own copy near its cells.
  always_ff @(posedge clk_i) begin
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      if (iss_i.valid && iss_i.ctx == 1'(ctx)) begin
        for (int col = 0; col < MAX_COLS; col++) begin
          for (int slot = 0; slot < LANES; slot++) begin
            iss_word_q[ctx][col][slot] <=
                (LANE_W'(slot) >= iss_i.addr.rot[col]) ? iss_i.addr.word[col]
                                                       : next_word(iss_i.addr.word[col],
                                                                   iss_i.addr.last_word);
          end
        end
      end
    end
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

  // Word writes are registered once more before the cells. Each context gets
  // its own valid and address copy, so the cell enables start at flops next
  // to that array and the context select stays off them. The intake counts
  // this cycle in its write history.
  logic [NUM_CTX-1:0][      1:0]             load_valid_q;
  logic [NUM_CTX-1:0][      1:0][ COL_W-1:0] load_bank_q;
  logic [NUM_CTX-1:0][      1:0][WORD_W-1:0] load_word_q;
  logic [NUM_CTX-1:0][      1:0][ LANES-1:0] load_lane_en_q;
  logic [        1:0][LANES-1:0][ SYM_W-1:0] load_data_q;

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
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      if (|ld_valid_i && ld_ctx_i == 1'(ctx)) begin
        load_bank_q[ctx]    <= ld_bank_i;
        load_word_q[ctx]    <= ld_word_i;
        load_lane_en_q[ctx] <= ld_lane_en_i;
      end
    end
    if (|ld_valid_i) begin
      load_data_q <= ld_data_i;
    end
  end

  // ===========================================================================
  // Context arrays
  // ===========================================================================

  logic [ NUM_CTX-1:0][MAX_COLS-1:0][ LANES-1:0][SYM_W-1:0] arr_rd_data;
  logic [ NUM_CTX-1:0][         1:0][ LANES-1:0][SYM_W-1:0] arr_lr_data;
  logic [ NUM_CTX-1:0][   MAX_Z-1:0][  GF_W-1:0]            arr_hd;

  logic [MAX_COLS-1:0]                                      wr_q32_q;
  logic [ NUM_CTX-1:0][MAX_COLS-1:0]                        wr_en_q;
  logic [MAX_COLS-1:0][   LANES-1:0][WORD_W-1:0]            wr_word_q;
  logic [MAX_COLS-1:0][   LANES-1:0][ SYM_W-1:0]            wr_data;

  for (genvar ctx = 0; ctx < NUM_CTX; ctx++) begin : g_ctx
    erw_app_array u_array (
      .clk_i       (clk_i),
      .rd_word_i   (iss_word_q[ctx]),
      .rd_data_o   (arr_rd_data[ctx]),
      .wr_q32_i    (wr_q32_q),
      .wr_en_i     (wr_en_q[ctx]),
      .wr_word_i   (wr_word_q),
      .wr_data_i   (wr_data),
      .ld_valid_i  (load_valid_q[ctx]),
      .ld_q32_i    (ld_q32_q[ctx]),
      .ld_bank_i   (load_bank_q[ctx]),
      .ld_word_i   (load_word_q[ctx]),
      .ld_lane_en_i(load_lane_en_q[ctx]),
      .ld_data_i   (load_data_q),
      .hl_valid_i  (hl_valid_i && hl_ctx_i == 1'(ctx)),
      .hl_q32_i    (hl_q32_q[ctx]),
      .hl_group_i  (hl_group_i),
      .hl_row_en_i (hl_row_en_i),
      .hl_data_i   (hl_data_i),
      .lr_bank_i   (lr_bank_i),
      .lr_word_i   (lr_word_i),
      .lr_data_o   (arr_lr_data[ctx]),
      .hd_bank_i   (dr_bank_i),
      .hd_o        (arr_hd[ctx])
    );
  end

  // ===========================================================================
  // Decode read, stage 1: array read
  // ===========================================================================

  logic [MAX_COLS-1:0][LANES-1:0][SYM_W-1:0] rd_sel;

  assign rd_sel = arr_rd_data[iss_ctx_q];

  // Only the GF(4) part of each slot is kept
  logic                                        app_valid_q;
  logic [MAX_COLS-1:0][ LANES-1:0][SYM4_W-1:0] app_slot_q;
  logic [MAX_COLS-1:0][LANE_W-1:0]             app_rot_q;
  logic [MAX_COLS-1:0][ GF4_W-1:0]             app_coef_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      app_valid_q <= 1'b0;
    end else begin
      app_valid_q <= iss_rd4_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (iss_rd4_q) begin
      for (int col = 0; col < MAX_COLS; col++) begin
        for (int slot = 0; slot < LANES; slot++) begin
          app_slot_q[col][slot] <= rd_sel[col][slot][SYM4_W-1:0];
        end
        app_coef_q[col] <= iss_coef_q[col][GF4_W-1:0];
      end
      app_rot_q <= iss_rot_q;
    end
  end

  // ===========================================================================
  // Decode read, stage 2: rotate, permute
  // ===========================================================================

  // Lane k takes slot rot+k, which holds symbol rot+k of word w or, past the
  // end of the word, the matching symbol of w2
  cnu_app4_t [LANES-1:0] rd_app_d;
  cnu_app4_t [LANES-1:0] rd_app_q;

  always_comb begin
    for (int col = 0; col < MAX_COLS; col++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        rd_app_d[lane][col] =
          permute4(app_slot_q[col][LANE_W'(lane)+app_rot_q[col]], app_coef_q[col]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (app_valid_q) begin
      rd_app_q <= rd_app_d;
    end
  end

  assign rd_app_o = rd_app_q;

  // ===========================================================================
  // GF(32) read pipeline and write data
  // ===========================================================================

  logic [MAX_COLS-1:0][LANES-1:0][SYM_W-1:0] wb_data32;

  if (HAS_GF32) begin : g_gf32
    erw_qmem_gf32 u_gf32 (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .rd_valid_i(iss_rd32_q),
      .rd_beat_i (iss_beat_q),
      .rd_rot_i  (iss_rot_q),
      .rd_data_i (rd_sel),
      .rd_app32_o(rd_app32_o),
      .wb_i      (wb_i),
      .wb_app32_i(wb_app32_i),
      .wr_data_o (wb_data32)
    );
  end else begin : g_no_gf32
    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      for (genvar col = 0; col < COLS_PER_BEAT; col++) begin : g_col
        assign rd_app32_o[lane][col] = '0;
      end
    end
    for (genvar col = 0; col < MAX_COLS; col++) begin : g_data
      assign wb_data32[col] = '0;
    end

    logic unused_gf32;
    assign unused_gf32 = ^{wb_app32_i, iss_rd32_q, iss_beat_q};
  end

  // ===========================================================================
  // Decode write, stage 0: address, enables and data
  // ===========================================================================

  // Inverse of the read: slot i takes lane i-rot and goes to word w at or
  // above rot, to w2 below it. A GF(32) beat writes the eight banks of its
  // columns.
  logic [MAX_COLS-1:0]                        wb_col;
  logic [MAX_COLS-1:0][LANES-1:0][WORD_W-1:0] wb_word;
  logic [MAX_COLS-1:0][LANES-1:0][SYM4_W-1:0] wb_low;

  always_comb begin
    for (int col = 0; col < MAX_COLS; col++) begin
      wb_col[col] = wb_i.addr.col_en[col] && (!wb_q32 || col / COLS_PER_BEAT == int'(wb_i.beat));
      for (int slot = 0; slot < LANES; slot++) begin
        wb_word[col][slot] = (LANE_W'(slot) >= wb_i.addr.rot[col])
                           ? wb_i.addr.word[col]
                           : next_word(wb_i.addr.word[col], wb_i.addr.last_word);
        wb_low[col][slot] = wb_q32 ? wb_data32[col][slot][SYM4_W-1:0] : unpermute4(
          wb_app_i[LANE_W'(slot)-wb_i.addr.rot[col]][col], wb_i.addr.coef[col][GF4_W-1:0]);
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
  logic [MAX_COLS-1:0][LANES-1:0][SYM4_W-1:0] wr_low_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_en_q <= '0;
    end else begin
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        wr_en_q[ctx] <= (wb_i.valid && wb_i.ctx == 1'(ctx)) ? wb_col : '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int col = 0; col < MAX_COLS; col++) begin
      if (wb_i.valid && wb_col[col]) begin
        wr_q32_q[col]  <= wb_q32;
        wr_word_q[col] <= wb_word[col];
        wr_low_q[col]  <= wb_low[col];
      end
    end
  end

  // GF(32) chunks above chunk 0 are the same for the four beats' banks
  if (HAS_GF32) begin : g_wr_high
    logic [COLS_PER_BEAT-1:0][LANES-1:0][SYM_W-SYM4_W-1:0] wr_high_q;

    always_ff @(posedge clk_i) begin
      if (wb_i.valid && wb_q32) begin
        for (int col = 0; col < COLS_PER_BEAT; col++) begin
          for (int slot = 0; slot < LANES; slot++) begin
            wr_high_q[col][slot] <= wb_data32[col][slot][SYM_W-1:SYM4_W];
          end
        end
      end
    end

    always_comb begin
      for (int col = 0; col < MAX_COLS; col++) begin
        for (int slot = 0; slot < LANES; slot++) begin
          wr_data[col][slot] = {wr_high_q[col%COLS_PER_BEAT][slot], wr_low_q[col][slot]};
        end
      end
    end
  end else begin : g_wr_low
    assign wr_data = wr_low_q;
  end

  // ===========================================================================
  // Load reads and drain
  // ===========================================================================

  logic [      1:0][LANES-1:0][SYM_W-1:0] lr_data_q;
  logic [MAX_Z-1:0][ GF_W-1:0]            dr_hd_q;

  always_ff @(posedge clk_i) begin
    for (int port = 0; port < 2; port++) begin
      if (lr_valid_i[port]) begin
        lr_data_q[port] <= arr_lr_data[lr_ctx_i][port];
      end
    end
    if (dr_valid_i) begin
      dr_hd_q <= arr_hd[dr_ctx_i];
    end
  end

  assign lr_data_o = lr_data_q;
  assign dr_hd_o   = dr_hd_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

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

  // The registered word write meets no decode read at the cells, decode write
  // or process load of its context. A word read or drain in that cycle still
  // returns the old word, which the intake's write history allows for.
  for (genvar ctx = 0; ctx < NUM_CTX; ctx++) begin : g_load_check
    logic loading;

    assign loading = |load_valid_q[ctx];

    `ERW_ASSERT(a_load_iss, loading && (iss_rd4_q || iss_rd32_q) |-> iss_ctx_q != 1'(ctx))
    `ERW_ASSERT(a_load_wr, loading |-> wr_en_q[ctx] == '0)
    `ERW_ASSERT(a_load_hl, loading && hl_valid_i |-> hl_ctx_i != 1'(ctx))
    `ERW_ASSERT(a_load_q32, loading |-> $past(ld_q32_q[ctx]) == ld_q32_q[ctx])
  end

  // Load modes held from the cycle before every load write
  `ERW_ASSERT(a_ld_q32_held, |ld_valid_i |-> (HAS_GF32 && ld_q32_i) == ld_q32_q[ld_ctx_i])
  `ERW_ASSERT(a_hl_q32_held, hl_valid_i |-> (HAS_GF32 && hl_q32_i) == hl_q32_q[hl_ctx_i])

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
  `ERW_ASSERT_KNOWN(a_dr_known, dr_valid_i, {dr_ctx_i, dr_bank_i})

  // Addresses inside the bank
  `ERW_ASSERT(a_iss_last_word, iss_i.valid |-> iss_i.addr.last_word < WORD_W'(BANK_WORDS))
  `ERW_ASSERT(a_wb_last_word, wb_i.valid |-> wb_i.addr.last_word < WORD_W'(BANK_WORDS))
  `ERW_ASSERT(a_iss_last_word32,
              iss_i.valid && iss_i.q32 |-> iss_i.addr.last_word < WORD_W'(MAX_Z32 / LANES))
  `ERW_ASSERT(a_wb_last_word32,
              wb_i.valid && wb_i.q32 |-> wb_i.addr.last_word < WORD_W'(MAX_Z32 / LANES))

  // Per-column and per-port checks, with helper nets kept out of synthesis
`ifndef SYNTHESIS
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

  // Group and job fields belong to other units
  logic unused_fields;
  assign unused_fields = ^{iss_i.q32, iss_i.beat, iss_i.group, iss_i.first_iter, iss_i.offset, wb_i.q32, wb_i.beat, wb_i.group};

  // The upper coefficient bits are GF(32) only
  logic unused_coef32;

  always_comb begin
    unused_coef32 = 1'b0;
    for (int col = 0; col < MAX_COLS; col++) begin
      unused_coef32 ^= ^iss_i.addr.coef[col][GF_W-1:GF4_W];
    end
  end

endmodule
