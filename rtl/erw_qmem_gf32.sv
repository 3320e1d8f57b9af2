// =============================================================================
// erw_qmem_gf32.sv : GF(32) splice, rotator and h permutation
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
  input  logic       [MAX_COLS-1:0][  GF_W-1:0]            rd_coef_i,
  input  logic       [MAX_COLS-1:0][ LANES-1:0][SYM_W-1:0] rd_data_i,
  output cnu_app32_t [   LANES-1:0]                        rd_app32_o,

  input  dec_wb_t                                         wb_i,
  input  cnu_app32_t [   LANES-1:0]                       wb_app32_i,
  output logic       [MAX_COLS-1:0][LANES-1:0][SYM_W-1:0] wr_data_o
);

  localparam int COLS = COLS_PER_BEAT;
  localparam int COL32_W = $clog2(COLS_PER_BEAT);

  typedef logic [Q32-1:0][COST_W-1:0] sym32_t;
  typedef logic [ROWS32-1:0][COST_W-1:0] ring32_t;

  // ===========================================================================
  // GF(32) h permutation in power order
  // ===========================================================================

  function automatic logic [Q32-1:0][Q32-1:0][GF32_W-1:0] gf32_products();
    logic [Q32-1:0][Q32-1:0][GF32_W-1:0] products;
    for (int a = 0; a < Q32; a++) begin
      for (int b = 0; b < Q32; b++) begin
        products[a][b] = gf32_mul(GF32_W'(a), GF32_W'(b));
      end
    end
    return products;
  endfunction

  function automatic logic [Q32-1:0][GF32_W-1:0] gf32_inverses();
    logic [Q32-1:0][GF32_W-1:0] inverses;
    for (int a = 0; a < Q32; a++) begin
      inverses[a] = gf32_inv(GF32_W'(a));
    end
    return inverses;
  endfunction

  // Tables of 32 entries, so that a coefficient read never passes their end
  localparam logic [Q32-1:0][Q32-1:0][GF32_W-1:0] GF32_PRODUCT = gf32_products();
  localparam logic [Q32-1:0][GF32_W-1:0] GF32_INVERSE = gf32_inverses();

  // Rotation of the power-order deltas by k places toward higher powers,
  // five fixed steps of a barrel
  function automatic ring32_t rotate_up(input ring32_t ring, input logic [GF32_W-1:0] k);
    ring32_t r;
    ring32_t t;
    r = ring;
    for (int bit_index = 0; bit_index < GF32_W; bit_index++) begin
      t = r;
      if (k[bit_index]) begin
        for (int i = 0; i < ROWS32; i++) begin
          r[i] = t[(i+ROWS32-((1<<bit_index)%ROWS32))%ROWS32];
        end
      end
    end
    return r;
  endfunction

  // Deltas by power, P[i] = D[alpha^i]
  function automatic ring32_t to_power(input sym32_t sym);
    ring32_t ring;
    for (int i = 0; i < ROWS32; i++) begin
      ring[i] = sym[GF32_EXP[i]];
    end
    return ring;
  endfunction

  function automatic sym32_t from_power(input ring32_t ring, input logic [GF32_W-1:0] z);
    sym32_t sym;
    sym                = '0;
    sym[0][GF32_W-1:0] = z;
    for (int e = 1; e < Q32; e++) begin
      sym[e] = ring[GF32_LOG[e]];
    end
    return sym;
  endfunction

  // z' = h*z, D'[e] = D[h^-1 * e], so P'[i] = P[i - log h]
  function automatic sym32_t permute32(input sym32_t sym, input logic [GF32_W-1:0] h);
    return from_power(rotate_up(to_power(sym), GF32_LOG[h]), GF32_PRODUCT[h][sym[0][GF32_W-1:0]]);
  endfunction

  // z = h^-1 * z', D[c] = D'[h * c], so P[i] = P'[i + log h]. The rotation
  // up by 31 - log h is the same as down by log h.
  function automatic sym32_t unpermute32(input sym32_t perm, input logic [GF32_W-1:0] h);
    logic [GF32_W-1:0] back;
    back = (GF32_LOG[h] == '0) ? '0 : GF32_W'(ROWS32) - GF32_LOG[h];
    return from_power(
      rotate_up(to_power(perm), back), GF32_PRODUCT[GF32_INVERSE[h]][perm[0][GF32_W-1:0]]
    );
  endfunction

  // ===========================================================================
  // Read stage 1: bank select
  // ===========================================================================

  // The array has already taken slots at or above rot from word w and the
  // ones below from w2
  logic                                   s1_valid_q;
  logic [COLS-1:0][ LANES-1:0][SYM_W-1:0] s1_data_q;
  logic [COLS-1:0][LANE_W-1:0]            s1_rot_q;
  logic [COLS-1:0][  GF_W-1:0]            s1_coef_q;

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
        s1_rot_q[col]  <= rd_rot_i[bank];
        s1_coef_q[col] <= rd_coef_i[bank];
      end
    end
  end

  // ===========================================================================
  // Read stage 2: rotate into lanes
  // ===========================================================================

  logic                                  s2_valid_q;
  logic [COLS-1:0][LANES-1:0][SYM_W-1:0] s2_data_q;
  logic [COLS-1:0][ GF_W-1:0]            s2_coef_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      for (int col = 0; col < COLS; col++) begin
        for (int lane = 0; lane < LANES; lane++) begin
          s2_data_q[col][lane] <= s1_data_q[col][LANE_W'(lane)+s1_rot_q[col]];
        end
      end
      s2_coef_q <= s1_coef_q;
    end
  end

  // ===========================================================================
  // Read stage 3: h permutation
  // ===========================================================================

  cnu_app32_t [LANES-1:0] rd_app32_q;

  for (genvar col = 0; col < COLS; col++) begin : g_perm
    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      always_ff @(posedge clk_i) begin
        if (s2_valid_q) begin
          rd_app32_q[lane][col] <= permute32(s2_data_q[col][lane], s2_coef_q[col]);
        end
      end
    end
  end

  assign rd_app32_o = rd_app32_q;

  // Valid, context and the group fields are the caller's
  logic unused_wb;
  assign unused_wb = ^{wb_i.valid, wb_i.ctx, wb_i.q32, wb_i.group, wb_i.addr.col_en,
                       wb_i.addr.word, wb_i.addr.last_word};

  // ===========================================================================
  // Write data
  // ===========================================================================

  // Inverse permutation per lane, then slot i takes lane i - rot. Every bank
  // gets the column of its position in the beat and the enables pick the beat.
  logic [COLS-1:0][LANE_W-1:0]              wb_rot;
  logic [COLS-1:0][  GF_W-1:0]              wb_coef;
  logic [COLS-1:0][ LANES-1:0][SYM32_W-1:0] wb_sym;
  logic [COLS-1:0][ LANES-1:0][SYM32_W-1:0] wb_slot;

  always_comb begin
    for (int col = 0; col < COLS; col++) begin
      logic [COL_W-1:0] bank;
      bank         = {wb_i.beat, COL32_W'(col)};
      wb_rot[col]  = wb_i.addr.rot[bank];
      wb_coef[col] = wb_i.addr.coef[bank];
      for (int lane = 0; lane < LANES; lane++) begin
        wb_sym[col][lane] = unpermute32(wb_app32_i[lane][col], wb_coef[col]);
      end
      for (int slot = 0; slot < LANES; slot++) begin
        wb_slot[col][slot] = wb_sym[col][LANE_W'(slot)-wb_rot[col]];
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
