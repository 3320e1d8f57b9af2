// =============================================================================
// cnu_fill_fv.sv : proof that every C2V output entry is written
// =============================================================================

// The harness is purely combinational over free inputs, so a BMC of depth 1
// covers every input value and is a complete proof.
module cnu_fill_fv
  import erw_pkg::*;
#(
  parameter int NumCols = 4
) (
  input  logic [NumCols-1:0][Q4-2:0][C2V_W-1:0] du_i,
  input  logic                                  nc2_i,
  output logic                                  ok_o,
  output logic                                  gap_o
);

  // ===========================================================================
  // Local formats
  // ===========================================================================

  localparam int ROWS = Q4 - 1;
  localparam int SUM_W = C2V_W + 1;
  // Initial value of equation (11), one above every C2V cost
  localparam logic [SUM_W-1:0] UNWRITTEN = SUM_W'(64);

  typedef logic [SUM_W-1:0] sum_t;

  sum_t                 m1       [ 1:ROWS];
  sum_t                 m2       [ 1:ROWS];
  logic     [COL_W-1:0] idx1     [ 1:ROWS];
  logic     [COL_W-1:0] idx2     [ 1:ROWS];
  sum_t                 best_sum [ 1:ROWS];
  logic                 best_pair[ 1:ROWS];
  logic     [COL_W-1:0] best_col [ 1:ROWS] [     2];
  logic     [GF4_W-1:0] best_row [ 1:ROWS] [     2];
  sum_t                 dw       [ 1:ROWS];
  sum_t                 literal  [NumCols] [    Q4];
  sum_t                 filled   [NumCols] [    Q4];
  logic                 deviates [NumCols] [1:ROWS];
  c2v_row_t             rec_row  [ 1:ROWS];

  always_comb begin
    logic [GF4_W-1:0] b;
    logic [GF4_W-1:0] d;
    logic [GF4_W-1:0] entry;
    sum_t             cand_sum [2];
    logic [COL_W-1:0] cand_a   [2];
    logic [COL_W-1:0] cand_b   [2];
    sum_t             value;
    sum_t             selected;

    ok_o     = 1'b1;
    gap_o    = 1'b0;
    b        = '0;
    d        = '0;
    entry    = '0;
    cand_sum = '{default: '0};
    cand_a   = '{default: '0};
    cand_b   = '{default: '0};
    value    = '0;
    selected = '0;
    dw       = '{default: '0};
    literal  = '{default: '0};
    filled   = '{default: '0};
    deviates = '{default: '0};

    // Row minima, lowest column on ties
    for (int e = 1; e <= ROWS; e++) begin
      m1[e]   = UNWRITTEN;
      idx1[e] = '0;
      for (int c = 0; c < NumCols; c++) begin
        if (sum_t'(du_i[c][e-1]) < m1[e]) begin
          m1[e]   = sum_t'(du_i[c][e-1]);
          idx1[e] = COL_W'(c);
        end
      end
      m2[e]   = UNWRITTEN;
      idx2[e] = '0;
      for (int c = 0; c < NumCols; c++) begin
        if (COL_W'(c) != idx1[e] && sum_t'(du_i[c][e-1]) < m2[e]) begin
          m2[e]   = sum_t'(du_i[c][e-1]);
          idx2[e] = COL_W'(c);
        end
      end
    end

    // Extra column and its configuration
    for (int e = 1; e <= ROWS; e++) begin
      best_sum[e]    = m1[e];
      best_pair[e]   = 1'b0;
      best_col[e][0] = idx1[e];
      best_row[e][0] = GF4_W'(e);
      best_col[e][1] = '0;
      best_row[e][1] = '0;
      if (nc2_i) begin
        for (int a = 1; a <= ROWS; a++) begin
          b = GF4_W'(a) ^ GF4_W'(e);
          if (b != '0 && GF4_W'(a) < b) begin
            if (idx1[a] != idx1[b]) begin
              cand_sum[0] = m1[a] + m1[b];
              cand_a[0]   = idx1[a];
              cand_b[0]   = idx1[b];
              cand_sum[1] = '1;
              cand_a[1]   = '0;
              cand_b[1]   = '0;
            end else begin
              cand_sum[0] = m1[a] + m2[b];
              cand_a[0]   = idx1[a];
              cand_b[0]   = idx2[b];
              cand_sum[1] = m2[a] + m1[b];
              cand_a[1]   = idx2[a];
              cand_b[1]   = idx1[b];
            end
            for (int k = 0; k < 2; k++) begin
              if (cand_sum[k] < best_sum[e]) begin
                best_sum[e]    = cand_sum[k];
                best_pair[e]   = 1'b1;
                best_col[e][0] = cand_a[k];
                best_row[e][0] = GF4_W'(a);
                best_col[e][1] = cand_b[k];
                best_row[e][1] = b;
              end
            end
          end
        end
      end
      dw[e] = (best_sum[e] > sum_t'(C2V_MAX)) ? sum_t'(C2V_MAX) : best_sum[e];
    end

    // Equation (11) as written, no fill
    for (int p = 0; p < NumCols; p++) begin
      literal[p][0] = '0;
      for (int e = 1; e <= ROWS; e++) literal[p][e] = UNWRITTEN;
    end
    for (int e = 1; e <= ROWS; e++) begin
      for (int p = 0; p < NumCols; p++) begin
        deviates[p][e] = 1'b0;
        for (int k = 0; k < 2; k++) begin
          if ((k == 0 || best_pair[e]) && best_col[e][k] == COL_W'(p)) begin
            deviates[p][e] = 1'b1;
            d              = best_row[e][k];
            entry          = d ^ GF4_W'(e);
            value          = best_sum[e] - sum_t'(du_i[p][d-1]);
            if (entry != '0 && value < literal[p][entry]) literal[p][entry] = value;
          end
        end
        if (!deviates[p][e] && dw[e] < literal[p][e]) literal[p][e] = dw[e];
      end
    end

    // Fill with the row minimum that excludes p
    for (int p = 0; p < NumCols; p++) begin
      filled[p][0] = literal[p][0];
      for (int e = 1; e <= ROWS; e++) begin
        if (literal[p][e] != UNWRITTEN) filled[p][e] = literal[p][e];
        else if (idx1[e] != COL_W'(p)) filled[p][e] = m1[e];
        else filled[p][e] = m2[e];
      end
    end

    // Record as the check node stores it
    for (int e = 1; e <= ROWS; e++) begin
      rec_row[e].w          = C2V_W'(dw[e]);
      rec_row[e].dev0_valid = 1'b1;
      rec_row[e].dev0_col   = best_col[e][0];
      rec_row[e].dev1_valid = best_pair[e];
      rec_row[e].dev1_col   = best_pair[e] ? best_col[e][1] : '0;
      rec_row[e].m1         = C2V_W'(m1[e]);
      rec_row[e].m2         = C2V_W'(m2[e]);
      rec_row[e].idx1       = idx1[e];
    end

    // Checks
    // An unwritten entry must be one the fill covers. The converse is not
    // asserted because a pair of another row can write an entry whose own
    // configuration deviates in p, and gap_o flags those inputs.
    for (int p = 0; p < NumCols; p++) begin
      if (literal[p][0] != '0 || filled[p][0] != '0) ok_o = 1'b0;
      for (int e = 1; e <= ROWS; e++) begin
        selected = sum_t'(c2v_select(rec_row[e], COL_W'(p)));
        if (literal[p][e] == UNWRITTEN && !deviates[p][e]) ok_o = 1'b0;
        if (filled[p][e] == UNWRITTEN || filled[p][e] != selected) ok_o = 1'b0;
        if (literal[p][e] != UNWRITTEN && deviates[p][e]) gap_o = 1'b1;
        assert (literal[p][e] != UNWRITTEN || deviates[p][e]);
        assert (filled[p][e] != UNWRITTEN);
        assert (filled[p][e] == selected);
      end
      assert (literal[p][0] == '0 && filled[p][0] == '0);
    end
  end

endmodule
