// =============================================================================
// erw_enc.sv : systematic encoder for block staircase parity
// =============================================================================

`include "erw_assert.svh"

module erw_enc
  import erw_pkg::*;
(
  input logic clk_i,
  input logic arst_ni,

  input  logic                   start_valid_i,
  input  logic      [CODE_W-1:0] start_code_i,
  input  code_hdr_t              start_hdr_i,
  input  logic      [   POS_W:0] start_s_i,
  output logic                   idle_o,

  input  logic                  in_valid_i,
  output logic                  in_ready_o,
  input  logic [LLR_DATA_W-1:0] in_data_i,
  input  logic                  in_last_i,
  output logic                  frame_done_o,
  output logic                  frame_len_err_o,

  output logic                   row_rd_valid_o,
  input  logic                   row_rd_ready_i,
  output logic      [CODE_W-1:0] row_rd_code_o,
  output logic      [ ROW_W-1:0] row_rd_row_o,
  input  code_row_t              row_rd_data_i,

  output logic                  ready_o,
  output logic                  out_valid_o,
  input  logic                  out_ready_i,
  output logic [OUT_DATA_W-1:0] out_data_o,
  output logic                  out_last_o,
  output logic                  done_o
);

  // ===========================================================================
  // Reset release
  // ===========================================================================

  logic rst_ni;

  erw_rst_sync #(
    .STAGES(1)
  ) u_rst (
    .clk_i (clk_i),
    .rst_ni(arst_ni),
    .rst_no(rst_ni)
  );

  // ===========================================================================
  // Constants and helpers
  // ===========================================================================

  // A block column holds at most 160 GF(4) or 32 GF(32) symbols
  localparam int COL_BITS = MAX_Z * GF4_W;
  localparam int SHIFT_W = $clog2(COL_BITS + 1);
  localparam int BEAT_BITS = LLR_DATA_W;
  localparam int PTR_W = $clog2(BEAT_BITS);
  localparam int INFO_BEATS = 16;
  localparam int IBEAT_W = $clog2(INFO_BEATS + 1);
  localparam int K_W = POS_W + 1;
  localparam int KBITS_W = K_W + 3;
  localparam int CHUNK_LEN_W = $clog2(BEAT_BITS + 1);
  localparam int NB_W = 6;

  typedef logic [COL_BITS-1:0] col_t;
  typedef logic [GF32_W-1:0][GF32_W-1:0] mat_t;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_SETUP,
    ST_SIZE,
    ST_RUN,
    ST_SOLVE,
    ST_OUT,
    ST_DRAIN
  } state_e;

  function automatic logic [GF_W-1:0] gf_mul(input logic q32, input logic [GF_W-1:0] a,
                                             input logic [GF_W-1:0] b);
    if (q32) return gf32_mul(a, b);
    return GF_W'(gf4_mul(a[GF4_W-1:0], b[GF4_W-1:0]));
  endfunction

  function automatic logic [GF_W-1:0] gf_inv(input logic q32, input logic [GF_W-1:0] a);
    if (q32) return gf32_inv(a);
    return GF_W'(gf4_inv(a[GF4_W-1:0]));
  endfunction

  // Column k is the product of the coefficient and x^k, so a symbol times
  // the coefficient is an XOR of columns
  function automatic mat_t gf_matrix(input logic q32, input logic [GF_W-1:0] coef);
    mat_t mat;
    for (int k = 0; k < GF32_W; k++) begin
      mat[k] = (q32 || k < GF4_W) ? gf_mul(q32, coef, GF_W'(1 << k)) : '0;
    end
    return mat;
  endfunction

  function automatic col_t vec_mul(input logic q32, input mat_t mat, input col_t x);
    col_t y4;
    col_t y32;
    y4  = '0;
    y32 = '0;
    for (int i = 0; i < MAX_Z; i++) begin
      for (int k = 0; k < GF4_W; k++) begin
        if (x[GF4_W*i+k]) y4[GF4_W*i+:GF4_W] ^= mat[k][GF4_W-1:0];
      end
    end
    for (int i = 0; i < MAX_Z32; i++) begin
      for (int k = 0; k < GF32_W; k++) begin
        if (x[GF32_W*i+k]) y32[GF32_W*i+:GF32_W] ^= mat[k];
      end
    end
    return q32 ? y32 : y4;
  endfunction

  function automatic logic [Z_W-1:0] mod_add(input logic [Z_W-1:0] a, input logic [Z_W-1:0] b,
                                             input logic [Z_W-1:0] z);
    logic [Z_W:0] sum;
    sum = (Z_W + 1)'(a) + (Z_W + 1)'(b);
    return (sum >= (Z_W + 1)'(z)) ? Z_W'(sum - (Z_W + 1)'(z)) : Z_W'(sum);
  endfunction

  function automatic logic [Z_W-1:0] mod_sub(input logic [Z_W-1:0] a, input logic [Z_W-1:0] b,
                                             input logic [Z_W-1:0] z);
    return (a >= b) ? a - b : a + (z - b);
  endfunction

  // Symbol count in bits: two or five per symbol
  function automatic logic [SHIFT_W-1:0] sym_bits(input logic q32, input logic [Z_W-1:0] n);
    if (q32) return SHIFT_W'({n, 2'b00}) + SHIFT_W'(n);
    return SHIFT_W'({n, 1'b0});
  endfunction

  // Row indices are three bits wide for six rows. A read at row 6 or 7 is
  // folded onto row 0, so simulation and the netlist give the same value.
  function automatic logic [ROW_W-1:0] row_at(input logic [ROW_W-1:0] row);
    return (row < ROW_W'(MAX_ROWS)) ? row : '0;
  endfunction

  // ===========================================================================
  // Job state
  // ===========================================================================

  state_e               state_q;
  logic   [ CODE_W-1:0] code_q;
  logic                 q32_q;
  logic   [    Z_W-1:0] z_q;
  logic   [   NB_W-1:0] info_cols_q;
  logic   [  ROW_W-1:0] mb_q;
  logic   [    K_W-1:0] s_q;
  logic   [    K_W-1:0] k_q;
  logic   [SHIFT_W-1:0] zw_q;
  col_t                 zw_mask_q;
  logic   [  PTR_W-1:0] tail_q;
  logic   [IBEAT_W-1:0] beats_q;

  logic                 run_done;
  logic                 solve_done;
  logic                 len_err;
  logic                 frame_ok;
  logic                 drain_end;
  logic                 out_end;

  logic   [KBITS_W-1:0] kbits;

  assign kbits = q32_q ? (KBITS_W'(k_q) << 2) + KBITS_W'(k_q) : KBITS_W'(k_q) << 1;

  state_e state_d;
  logic   idle_q;
  logic   ready_q;

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      ST_IDLE: begin
        if (start_valid_i) begin
          state_d = ST_SETUP;
        end
      end
      ST_SETUP: state_d = ST_SIZE;
      ST_SIZE:  state_d = ST_RUN;
      ST_RUN: begin
        if (len_err) begin
          state_d = in_valid_i && in_last_i ? ST_IDLE : ST_DRAIN;
        end else if (run_done) begin
          state_d = ST_SOLVE;
        end
      end
      ST_SOLVE: begin
        if (solve_done) begin
          state_d = ST_OUT;
        end
      end
      ST_OUT: begin
        if (out_end) begin
          state_d = ST_IDLE;
        end
      end
      default: begin
        if (drain_end) begin
          state_d = ST_IDLE;
        end
      end
    endcase
  end

  // The idle and output flags leave from registers of their own
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ST_IDLE;
      idle_q  <= 1'b1;
      ready_q <= 1'b0;
    end else begin
      state_q <= state_d;
      idle_q  <= state_d == ST_IDLE;
      ready_q <= state_d == ST_OUT;
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == ST_IDLE && start_valid_i) begin
      code_q      <= start_code_i;
      q32_q       <= start_hdr_i.q32;
      z_q         <= start_hdr_i.z;
      info_cols_q <= start_hdr_i.nb - NB_W'(start_hdr_i.mb);
      mb_q        <= start_hdr_i.mb;
      s_q         <= start_s_i;
      zw_q        <= sym_bits(start_hdr_i.q32, start_hdr_i.z);
    end
    if (state_q == ST_SETUP) begin
      k_q <= K_W'(info_cols_q) * K_W'(z_q) - K_W'(s_q);
      for (int b = 0; b < COL_BITS; b++) begin
        zw_mask_q[b] <= SHIFT_W'(b) < zw_q;
      end
    end
  end

  // Frame length in beats, ready before the first beat is taken
  always_ff @(posedge clk_i) begin
    if (state_q == ST_SIZE) begin
      tail_q  <= kbits[PTR_W-1:0];
      beats_q <= IBEAT_W'((kbits + KBITS_W'(BEAT_BITS - 1)) >> PTR_W);
    end
  end

  assign idle_o = idle_q;

  // ===========================================================================
  // Information intake
  // ===========================================================================

  logic [            1:0][BEAT_BITS-1:0] slot_q;
  logic [            1:0]                slot_valid_q;
  logic [      PTR_W-1:0]                ptr_q;
  logic [    IBEAT_W-1:0]                beat_count_q;
  logic                                  in_done_q;
  logic                                  in_open_q;

  logic                                  beat;
  logic                                  beat_last_exp;
  logic                                  take;
  logic                                  col_avail;
  logic [        PTR_W:0]                ptr_next;
  logic [2*BEAT_BITS-1:0]                window;
  col_t                                  col_bits;

  logic [            1:0]                slot_valid_d;
  logic                                  in_open_d;
  logic                                  in_ready_q;

  assign beat = in_valid_i && in_ready_q;
  assign beat_last_exp = beat_count_q + IBEAT_W'(1) == beats_q;
  assign len_err = state_q == ST_RUN && beat && (in_last_i != beat_last_exp);
  assign frame_ok = state_q == ST_RUN && beat && in_last_i && beat_last_exp;
  assign drain_end = state_q == ST_DRAIN && beat && in_last_i;

  assign ptr_next = (PTR_W + 1)'(ptr_q) + (PTR_W + 1)'(zw_q);
  assign col_avail = in_done_q ||
                     (slot_valid_q[0] && (ptr_next <= (PTR_W + 1)'(BEAT_BITS) || slot_valid_q[1]));

  // Slots past the end of the frame read as zero
  always_comb begin
    window   = {slot_valid_q[1] ? slot_q[1] : '0, slot_valid_q[0] ? slot_q[0] : '0};
    col_bits = COL_BITS'(window >> ptr_q);
  end

  always_comb begin
    slot_valid_d = slot_valid_q;
    in_open_d    = in_open_q;
    if (state_q == ST_SETUP) begin
      slot_valid_d = '0;
      in_open_d    = 1'b1;
    end else if (state_q == ST_RUN) begin
      if (take && ptr_next[PTR_W]) begin
        slot_valid_d = {1'b0, slot_valid_d[1]};
      end
      if (beat) begin
        slot_valid_d[slot_valid_d[0]] = 1'b1;
        if (in_last_i) begin
          in_open_d = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q <= '0;
      ptr_q        <= '0;
      beat_count_q <= '0;
      in_done_q    <= 1'b0;
      in_open_q    <= 1'b0;
      in_ready_q   <= 1'b0;
    end else begin
      slot_valid_q <= slot_valid_d;
      in_open_q    <= in_open_d;
      in_ready_q   <= (state_d == ST_RUN && in_open_d && !(&slot_valid_d)) || state_d == ST_DRAIN;
      if (state_q == ST_SETUP) begin
        ptr_q        <= '0;
        beat_count_q <= '0;
        in_done_q    <= 1'b0;
      end else if (state_q == ST_RUN) begin
        if (take) begin
          ptr_q <= ptr_next[PTR_W-1:0];
        end
        if (beat) begin
          beat_count_q <= beat_count_q + IBEAT_W'(1);
          if (in_last_i) begin
            in_done_q <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == ST_RUN) begin
      logic [1:0] valid;
      valid = slot_valid_q;
      if (take && ptr_next[PTR_W]) begin
        slot_q[0] <= slot_q[1];
        valid = {1'b0, valid[1]};
      end
      if (beat) begin
        slot_q[valid[0]] <= in_data_i;
      end
    end
  end

  // Frame end for the intake
  logic frame_done_q;
  logic frame_len_err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_done_q    <= 1'b0;
      frame_len_err_q <= 1'b0;
    end else begin
      frame_done_q    <= frame_ok || drain_end || (len_err && in_last_i);
      frame_len_err_q <= !frame_ok;
    end
  end

  assign in_ready_o      = in_ready_q;
  assign frame_done_o    = frame_done_q;
  assign frame_len_err_o = frame_len_err_q;

  // ===========================================================================
  // Code rows and parity preparation
  // ===========================================================================

  // Each row gives the parity blocks of its own column and of the column
  // before it. The offset a of row l turns the staircase into
  // q_l = w_l + g_l q_(l-1), where p_l is q_l rotated back by a_l, so the
  // solve needs no rotation.
  code_row_t [MAX_ROWS-1:0] rows_q;
  logic      [   ROW_W-1:0] req_row_q;
  logic                     rsp_valid_q;
  logic      [   ROW_W-1:0] rsp_row_q;
  logic      [     Z_W-1:0] b_q            [MAX_ROWS];
  logic      [     Z_W-1:0] fix_q          [MAX_ROWS];
  logic      [    GF_W-1:0] hinv_q         [MAX_ROWS];
  mat_t                     gmat_q         [MAX_ROWS];
  logic                     prep_done_q;

  logic                     row_fire;
  code_blk_t                own_blk;
  code_blk_t                prev_blk;
  logic                     unused_present;
  logic      [   COL_W-1:0] own_col;

  logic                     row_valid_q;
  logic      [   ROW_W-1:0] req_row_d;

  assign row_rd_valid_o = row_valid_q;
  assign row_rd_code_o  = code_q;
  assign row_rd_row_o   = req_row_q;
  assign row_fire       = row_rd_valid_o && row_rd_ready_i;

  assign own_col        = COL_W'(info_cols_q) + COL_W'(rsp_row_q);
  assign own_blk        = row_rd_data_i[own_col];
  assign prev_blk       = row_rd_data_i[own_col-COL_W'(1)];

  // Parity blocks of an encodable entry are present by the commit rules
  assign unused_present = own_blk.present ^ prev_blk.present;

  logic             l1_valid_q;
  logic [ROW_W-1:0] l1_row_q;
  logic [  Z_W-1:0] l1_own_shift_q;
  logic [ GF_W-1:0] l1_own_coef_q;
  logic [  Z_W-1:0] l1_prev_shift_q;
  logic [ GF_W-1:0] l1_prev_coef_q;
  logic             l2_valid_q;
  logic [ROW_W-1:0] l2_row_q;
  logic [  Z_W-1:0] l2_a_q;
  logic [  Z_W-1:0] l2_s_q;
  logic [ GF_W-1:0] l2_hinv_q;
  logic [ GF_W-1:0] l2_hprev_q;
  logic             l3_valid_q;
  logic [ROW_W-1:0] l3_row_q;
  logic [ GF_W-1:0] l3_g_q;
  logic [  Z_W-1:0] a_last;

  assign a_last = l2_a_q;

  always_comb begin
    req_row_d = req_row_q;
    if (state_q == ST_SETUP) begin
      req_row_d = '0;
    end else if (row_fire) begin
      req_row_d = req_row_q + ROW_W'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_row_q   <= '0;
      row_valid_q <= 1'b0;
      rsp_valid_q <= 1'b0;
      rsp_row_q   <= '0;
      l1_valid_q  <= 1'b0;
      l2_valid_q  <= 1'b0;
      l3_valid_q  <= 1'b0;
      prep_done_q <= 1'b0;
    end else begin
      req_row_q   <= req_row_d;
      row_valid_q <= state_d == ST_RUN && req_row_d != mb_q;
      rsp_valid_q <= row_fire;
      l1_valid_q  <= rsp_valid_q;
      l2_valid_q  <= l1_valid_q;
      l3_valid_q  <= l2_valid_q;
      if (state_q == ST_SETUP) begin
        prep_done_q <= 1'b0;
      end else if (row_fire) begin
        rsp_row_q <= req_row_q;
      end
      if (l3_valid_q && l3_row_q + ROW_W'(1) == mb_q) begin
        prep_done_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rsp_valid_q) begin
      rows_q[rsp_row_q] <= row_rd_data_i;
      l1_row_q          <= rsp_row_q;
      l1_own_shift_q    <= own_blk.shift;
      l1_own_coef_q     <= own_blk.coef;
      l1_prev_shift_q   <= prev_blk.shift;
      l1_prev_coef_q    <= prev_blk.coef;
    end

    // Offset chain a_l = a_(l-1) + s_l - s'_l, rows arrive in order
    if (l1_valid_q) begin
      l2_row_q <= l1_row_q;
      l2_s_q <= l1_own_shift_q;
      l2_hinv_q <= gf_inv(q32_q, l1_own_coef_q);
      l2_hprev_q <= l1_prev_coef_q;
      l2_a_q <= (l1_row_q == '0) ? '0 : mod_sub(
        mod_add(a_last, l1_own_shift_q, z_q), l1_prev_shift_q, z_q
      );
    end

    if (l2_valid_q) begin
      b_q[l2_row_q]    <= mod_sub(l2_a_q, l2_s_q, z_q);
      fix_q[l2_row_q]  <= mod_sub('0, l2_a_q, z_q);
      hinv_q[l2_row_q] <= l2_hinv_q;
      l3_row_q         <= l2_row_q;
      l3_g_q           <= gf_mul(q32_q, l2_hinv_q, l2_hprev_q);
    end

    if (l3_valid_q) begin
      gmat_q[l3_row_q] <= gf_matrix(q32_q, l3_g_q);
    end
  end

  // ===========================================================================
  // Block issue
  // ===========================================================================

  // Every block (row l, column j) of the information part takes one issue,
  // present or not, column by column. The solve phase reuses the pipeline to
  // rotate each parity block back into place.
  col_t             col_q;
  logic             col_valid_q;
  logic [ NB_W-1:0] take_count_q;
  logic [ NB_W-1:0] issue_col_q;
  logic [ROW_W-1:0] issue_row_q;
  logic [  K_W-1:0] remain_q;

  logic             issue;
  logic             issue_last;
  logic             fix_issue;
  logic [ROW_W-1:0] fix_row;
  logic [  Z_W-1:0] limit;
  col_t             col_mask;

  assign issue = state_q == ST_RUN && col_valid_q && prep_done_q;
  assign issue_last = issue && issue_row_q + ROW_W'(1) == mb_q;
  assign take       = state_q == ST_RUN && (!col_valid_q || issue_last) &&
                      take_count_q != info_cols_q && col_avail;

  // Symbols past K are shortened or padding and enter as zero
  assign limit = (remain_q > K_W'(z_q)) ? z_q : Z_W'(remain_q);

  always_comb begin
    for (int i = 0; i < MAX_Z; i++) begin
      col_mask[GF4_W*i+:GF4_W] = {GF4_W{Z_W'(i) < limit}};
    end
    if (q32_q) begin
      col_mask = '0;
      for (int i = 0; i < MAX_Z32; i++) begin
        col_mask[GF32_W*i+:GF32_W] = {GF32_W{Z_W'(i) < limit}};
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      col_valid_q  <= 1'b0;
      take_count_q <= '0;
      issue_col_q  <= '0;
      issue_row_q  <= '0;
    end else if (state_q == ST_SETUP) begin
      col_valid_q  <= 1'b0;
      take_count_q <= '0;
      issue_col_q  <= '0;
      issue_row_q  <= '0;
    end else begin
      if (take) begin
        col_valid_q  <= 1'b1;
        take_count_q <= take_count_q + NB_W'(1);
      end else if (issue_last) begin
        col_valid_q <= 1'b0;
      end
      if (issue) begin
        issue_row_q <= issue_last ? '0 : issue_row_q + ROW_W'(1);
        if (issue_last) begin
          issue_col_q <= issue_col_q + NB_W'(1);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == ST_SETUP) begin
      remain_q <= K_W'(info_cols_q) * K_W'(z_q) - K_W'(s_q);
    end else if (take) begin
      remain_q <= (remain_q > K_W'(z_q)) ? remain_q - K_W'(z_q) : '0;
    end
    if (take) begin
      col_q <= col_bits & col_mask;
    end
  end

  // ===========================================================================
  // Rotate and accumulate pipeline
  // ===========================================================================

  col_t      [MAX_ROWS-1:0] syn_q;

  logic                     p0_valid_q;
  logic                     p0_write_q;
  logic                     p0_over_q;
  logic      [   ROW_W-1:0] p0_row_q;
  logic      [ SHIFT_W-1:0] p0_right_q;
  logic      [ SHIFT_W-1:0] p0_left_q;
  logic      [    GF_W-1:0] p0_coef_q;
  col_t                     p0_data_q;
  logic                     p1_valid_q;
  logic                     p1_write_q;
  logic                     p1_over_q;
  logic      [   ROW_W-1:0] p1_row_q;
  mat_t                     p1_mat_q;
  col_t                     p1_data_q;

  code_blk_t                blk;
  logic      [     Z_W-1:0] turn;
  logic      [    GF_W-1:0] coef;
  col_t                     issue_data;
  logic                     issue_any;

  // Term of block (l, j) with shift s and coefficient h is
  // h / h_l times column j rotated by s + b_l
  always_comb begin
    blk        = rows_q[row_at(issue_row_q)][issue_col_q[COL_W-1:0]];
    turn       = mod_add(blk.shift, b_q[row_at(issue_row_q)], z_q);
    coef       = gf_mul(q32_q, blk.coef, hinv_q[row_at(issue_row_q)]);
    issue_data = col_q;
    issue_any  = issue;
    if (fix_issue) begin
      turn       = fix_q[row_at(fix_row)];
      coef       = GF_W'(1);
      issue_data = syn_q[row_at(fix_row)];
      issue_any  = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p0_valid_q <= 1'b0;
      p1_valid_q <= 1'b0;
    end else begin
      p0_valid_q <= issue_any;
      p1_valid_q <= p0_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_any) begin
      p0_write_q <= fix_issue || blk.present;
      p0_over_q  <= fix_issue;
      p0_row_q   <= fix_issue ? fix_row : issue_row_q;
      p0_right_q <= sym_bits(q32_q, turn);
      p0_left_q  <= sym_bits(q32_q, z_q - turn);
      p0_coef_q  <= coef;
      p0_data_q  <= issue_data;
    end
    if (p0_valid_q) begin
      p1_write_q <= p0_write_q;
      p1_over_q  <= p0_over_q;
      p1_row_q   <= p0_row_q;
      p1_mat_q   <= gf_matrix(q32_q, p0_coef_q);
      p1_data_q  <= ((p0_data_q >> p0_right_q) | (p0_data_q << p0_left_q)) & zw_mask_q;
    end
  end

  assign run_done = state_q == ST_RUN && in_done_q && !col_valid_q &&
                    take_count_q == info_cols_q && !p0_valid_q && !p1_valid_q;

  // ===========================================================================
  // Parity solve, one block row per cycle
  // ===========================================================================

  logic [ROW_W:0] solve_q;
  logic           solve_step;

  assign solve_step = state_q == ST_SOLVE && solve_q != (ROW_W + 1)'(mb_q) + 1'b1;
  assign fix_issue  = solve_step && solve_q != '0;
  assign fix_row    = ROW_W'(solve_q - 1'b1);
  assign solve_done = state_q == ST_SOLVE && !solve_step && !p0_valid_q && !p1_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      solve_q <= '0;
    end else if (state_q != ST_SOLVE) begin
      solve_q <= '0;
    end else if (solve_step) begin
      solve_q <= solve_q + 1'b1;
    end
  end

  // The fix of row l lands two cycles after the solve of row l + 1 read it
  always_ff @(posedge clk_i) begin
    if (state_q == ST_SETUP) begin
      syn_q <= '0;
    end else begin
      if (p1_valid_q && p1_write_q) begin
        syn_q[p1_row_q] <= vec_mul(q32_q, p1_mat_q, p1_data_q) ^
          (p1_over_q ? '0 : syn_q[row_at(p1_row_q)]);
      end
      if (solve_step && solve_q != '0 && solve_q < (ROW_W + 1)'(mb_q)) begin
        syn_q[solve_q[ROW_W-1:0]] <= syn_q[row_at(solve_q[ROW_W-1:0])] ^ vec_mul(
          q32_q, gmat_q[row_at(solve_q[ROW_W-1:0])], syn_q[row_at(solve_q[ROW_W-1:0]-ROW_W'(1))]);
      end
    end
  end

  // ===========================================================================
  // Information store
  // ===========================================================================

  localparam int STORE_ADDR_W = $clog2(INFO_BEATS);

  logic                    store_en;
  logic                    store_we;
  logic [STORE_ADDR_W-1:0] store_addr;
  logic [   BEAT_BITS-1:0] store_rdata;
  logic [     IBEAT_W-1:0] read_count_q;
  logic                    read_pend_q;
  logic                    read_held_q;
  logic                    read_issue;

  assign store_we   = state_q == ST_RUN && beat && !len_err;
  assign store_en   = store_we || read_issue;
  assign store_addr = store_we ? STORE_ADDR_W'(beat_count_q) : STORE_ADDR_W'(read_count_q);

  erw_ram_sp #(
    .DEPTH(INFO_BEATS),
    .WIDTH(BEAT_BITS)
  ) u_store (
    .clk_i  (clk_i),
    .en_i   (store_en),
    .we_i   (store_we),
    .addr_i (store_addr),
    .wdata_i(in_data_i),
    .rdata_o(store_rdata)
  );

  // ===========================================================================
  // Codeword output
  // ===========================================================================

  logic [IBEAT_W+ROW_W-1:0] chunk_count_q;
  logic                     chunk_valid;
  logic                     chunk_ready;
  logic                     chunk_push;
  logic                     chunk_info;
  logic                     chunk_last;
  logic [    BEAT_BITS-1:0] chunk_data;
  logic [  CHUNK_LEN_W-1:0] chunk_len;
  logic [        ROW_W-1:0] parity_row;
  logic [        PTR_W-1:0] tail_bits;

  assign chunk_info = chunk_count_q < (IBEAT_W + ROW_W)'(beats_q);
  assign parity_row = ROW_W'(chunk_count_q - (IBEAT_W + ROW_W)'(beats_q));
  assign chunk_last = chunk_count_q + 1'b1 == (IBEAT_W + ROW_W)'(beats_q) + (IBEAT_W + ROW_W)'(mb_q);
  assign tail_bits = tail_q;

  always_comb begin
    if (chunk_info) begin
      chunk_valid = state_q == ST_OUT && (read_pend_q || read_held_q);
      chunk_data = store_rdata;
      chunk_len   = (chunk_count_q + 1'b1 == (IBEAT_W + ROW_W)'(beats_q)) ?
                    {tail_bits == '0, tail_bits} : CHUNK_LEN_W'(BEAT_BITS);
    end else begin
      chunk_valid = state_q == ST_OUT && parity_row < mb_q;
      chunk_data  = BEAT_BITS'(syn_q[row_at(parity_row)]);
      chunk_len   = CHUNK_LEN_W'(zw_q);
    end
  end

  assign chunk_push = chunk_valid && chunk_ready;
  assign read_issue = state_q == ST_OUT && read_count_q != beats_q &&
                      (!(read_pend_q || read_held_q) || (chunk_push && chunk_info));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chunk_count_q <= '0;
      read_count_q  <= '0;
      read_pend_q   <= 1'b0;
      read_held_q   <= 1'b0;
    end else if (state_q != ST_OUT) begin
      chunk_count_q <= '0;
      read_count_q  <= '0;
      read_pend_q   <= 1'b0;
      read_held_q   <= 1'b0;
    end else begin
      read_pend_q <= read_issue;
      read_held_q <= (read_pend_q || read_held_q) && !(chunk_push && chunk_info);
      if (read_issue) begin
        read_count_q <= read_count_q + IBEAT_W'(1);
      end
      if (chunk_push) begin
        chunk_count_q <= chunk_count_q + 1'b1;
      end
    end
  end

  erw_enc_pack u_pack (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .clear_i      (state_q == ST_SETUP),
    .chunk_valid_i(chunk_valid),
    .chunk_ready_o(chunk_ready),
    .chunk_data_i (chunk_data),
    .chunk_len_i  (chunk_len),
    .chunk_last_i (chunk_last),
    .out_valid_o  (out_valid_o),
    .out_ready_i  (out_ready_i),
    .out_data_o   (out_data_o),
    .out_last_o   (out_last_o)
  );

  assign out_end = state_q == ST_OUT && out_valid_o && out_ready_i && out_last_o;

  logic done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= 1'b0;
    end else begin
      done_q <= out_end;
    end
  end

  assign ready_o = ready_q;
  assign done_o  = done_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `ERW_ASSERT_HANDSHAKE(a_enc_in, in_valid_i, in_ready_o, {in_data_i, in_last_i})
  // A length error withdraws the row request
  `ERW_ASSERT(a_enc_row, row_rd_valid_o && !row_rd_ready_i && !len_err |=> row_rd_valid_o && $stable
                         ({row_rd_code_o, row_rd_row_o}))
  `ERW_ASSERT(a_enc_start_idle, start_valid_i |-> state_q == ST_IDLE)
  `ERW_ASSERT(a_enc_flags, idle_q == (state_q == ST_IDLE) && ready_q == (state_q == ST_OUT))
  `ERW_ASSERT(
    a_enc_in_ready,
    in_ready_q == ((state_q == ST_RUN && in_open_q && !(&slot_valid_q)) || state_q == ST_DRAIN))
  `ERW_ASSERT(a_enc_row_valid, row_valid_q == (state_q == ST_RUN && req_row_q != mb_q))
  `ERW_ASSERT(a_enc_out_in_job, out_valid_o |-> state_q == ST_OUT)
  `ERW_ASSERT(a_enc_slot_room, beat |-> !(&slot_valid_q) || state_q == ST_DRAIN)
  `ERW_ASSERT(a_enc_store_room, store_we |-> beat_count_q < IBEAT_W'(INFO_BEATS))
  `ERW_ASSERT(a_enc_store_port, !(store_we && read_issue))
  `ERW_ASSERT(a_enc_issue_rows, issue |-> issue_row_q < mb_q && issue_col_q < info_cols_q)
  `ERW_ASSERT(a_enc_take_window, take |-> in_done_q || slot_valid_q[0])
  `ERW_ASSERT_KNOWN(a_enc_out_known, out_valid_o, {out_data_o, out_last_o})

endmodule
