// =============================================================================
// cnu_smoke_pkg.sv : behavioural check-node model and stimulus
// =============================================================================

package cnu_smoke_pkg;
  import erw_pkg::*;

  localparam int ABSENT_COST = 64;

  typedef int col_vec_t[MAX_COLS][Q4];

  // Coverage of the cases the model must meet
  typedef enum int {
    COV_FILL_M2,
    COV_DOUBLE_FILL,
    COV_LAND,
    COV_PAIR_DIFF,
    COV_PAIR_SAME,
    COV_PAIR_ALT,
    COV_PAIR_TIE,
    COV_M1_TIE,
    COV_M2_TIE,
    COV_V2C_SAT,
    COV_DU_SAT,
    COV_APP_SAT,
    COV_OFFSET_CLAMP,
    COV_ABSENT,
    COV_NC1,
    COV_NC2,
    COV_OFFSET_ZERO,
    COV_SAT,
    COV_UNSAT,
    COV_CHANGED,
    COV_UNCHANGED,
    COV_ITEMS
  } cov_e;

  int cov[COV_ITEMS];

  function automatic int min_int(input int a, input int b);
    return (a < b) ? a : b;
  endfunction

  // ===========================================================================
  // Behavioural model: equation (11) with initial value and fill
  // ===========================================================================

  function automatic void model(input cnu_ctl_t c, input cnu_app4_t a_in, input cnu_c2v4_t r_in,
                                output cnu_app4_t app_exp, output c2v_rec4_t rec_exp,
                                output logic sat_exp, output logic changed_exp,
                                output col_vec_t dv_out, output col_vec_t c2v_new);
    int v8 [MAX_COLS] [Q4];
    int du [MAX_COLS] [Q4];
    int zin[MAX_COLS];
    int zp [MAX_COLS];
    int m1[Q4], m2[Q4], idx1[Q4], idx2[Q4];
    int win[Q4], ndev[Q4];
    int dev_col[Q4][2], dev_row[Q4][2];
    int dv    [MAX_COLS][Q4];
    int writes[MAX_COLS][Q4];
    int beta, synd, absent;

    beta        = 0;
    synd        = 0;
    absent      = 0;
    app_exp     = 'x;
    rec_exp     = '0;
    changed_exp = 1'b0;

    // Per edge: V2C, hard decision, delta domain
    for (int p = 0; p < MAX_COLS; p++) begin
      int u   [Q4];
      int v2c [Q4];
      int low;
      zp[p] = 0;
      if (!c.col_en[p]) begin
        absent = 1;
        continue;
      end
      zin[p] = int'(a_in[p][1:0]);
      for (int a = 0; a < Q4; a++) begin
        u[a]   = (a == zin[p]) ? 0 : int'(a_in[p][8*(a^zin[p])+:8]);
        v2c[a] = u[a] - int'(r_in[p][6*a+:6]);
      end
      low = v2c[0];
      for (int a = 1; a < Q4; a++) low = min_int(low, v2c[a]);
      zp[p] = -1;
      for (int a = 0; a < Q4; a++) begin
        if (v2c[a] - low > 255) cov[COV_V2C_SAT]++;
        v8[p][a] = min_int(v2c[a] - low, 255);
        if (v8[p][a] == 0 && zp[p] < 0) zp[p] = a;
      end
      for (int e = 1; e < Q4; e++) begin
        if (v8[p][zp[p]^e] > 63) cov[COV_DU_SAT]++;
        du[p][e] = min_int(v8[p][zp[p]^e], 63);
      end
      beta ^= zp[p];
      synd ^= zin[p];
    end
    if (absent != 0) cov[COV_ABSENT]++;

    // Two minima per delta row
    for (int e = 1; e < Q4; e++) begin
      int n1;
      int n2;
      m1[e]   = ABSENT_COST;
      m2[e]   = ABSENT_COST;
      idx1[e] = -1;
      idx2[e] = -1;
      for (int p = 0; p < MAX_COLS; p++) begin
        if (c.col_en[p] && du[p][e] < m1[e]) begin
          m1[e]   = du[p][e];
          idx1[e] = p;
        end
      end
      for (int p = 0; p < MAX_COLS; p++) begin
        if (c.col_en[p] && p != idx1[e] && du[p][e] < m2[e]) begin
          m2[e]   = du[p][e];
          idx2[e] = p;
        end
      end
      n1 = 0;
      n2 = 0;
      for (int p = 0; p < MAX_COLS; p++) begin
        if (c.col_en[p] && du[p][e] == m1[e]) n1++;
        if (c.col_en[p] && p != idx1[e] && du[p][e] == m2[e]) n2++;
      end
      if (n1 > 1) cov[COV_M1_TIE]++;
      if (n2 > 1) cov[COV_M2_TIE]++;
    end

    // Extra column: single deviation, then the pairs
    for (int e = 1; e < Q4; e++) begin
      win[e]        = m1[e];
      ndev[e]       = 1;
      dev_col[e][0] = idx1[e];
      dev_row[e][0] = e;
      if (c.nc2) begin
        for (int a = 1; a < Q4; a++) begin
          int b;
          int cand  [2];
          int col_a [2];
          int col_b [2];
          int count;
          b = a ^ e;
          if (b <= a) continue;
          if (idx1[a] != idx1[b]) begin
            count    = 1;
            cand[0]  = m1[a] + m1[b];
            col_a[0] = idx1[a];
            col_b[0] = idx1[b];
          end else begin
            count    = 2;
            cand[0]  = m1[a] + m2[b];
            col_a[0] = idx1[a];
            col_b[0] = idx2[b];
            cand[1]  = m2[a] + m1[b];
            col_a[1] = idx2[a];
            col_b[1] = idx1[b];
          end
          for (int k = 0; k < count; k++) begin
            if (cand[k] == win[e]) cov[COV_PAIR_TIE]++;
            if (cand[k] < win[e]) begin
              win[e]        = cand[k];
              ndev[e]       = 2;
              dev_col[e][0] = col_a[k];
              dev_row[e][0] = a;
              dev_col[e][1] = col_b[k];
              dev_row[e][1] = b;
              if (count == 1) cov[COV_PAIR_DIFF]++;
              else if (k == 0) cov[COV_PAIR_SAME]++;
              else cov[COV_PAIR_ALT]++;
            end
          end
        end
      end
    end

    // Equation (11), literally, then the fill
    for (int p = 0; p < MAX_COLS; p++) begin
      for (int x = 0; x < Q4; x++) begin
        dv[p][x]     = (x == 0) ? 0 : ABSENT_COST;
        writes[p][x] = 0;
      end
    end
    for (int e = 1; e < Q4; e++) begin
      for (int p = 0; p < MAX_COLS; p++) begin
        int d;
        if (!c.col_en[p]) continue;
        d = 0;
        for (int k = 0; k < ndev[e]; k++) begin
          if (dev_col[e][k] == p) d = dev_row[e][k];
        end
        if (d == 0) begin
          dv[p][e] = min_int(dv[p][e], min_int(win[e], 63));
          writes[p][e]++;
        end else if ((d ^ e) != 0) begin
          dv[p][d^e] = min_int(dv[p][d^e], win[e] - du[p][d]);
          writes[p][d^e]++;
          cov[COV_LAND]++;
        end
      end
    end
    for (int p = 0; p < MAX_COLS; p++) begin
      if (!c.col_en[p]) continue;
      for (int e = 1; e < Q4; e++) begin
        if (writes[p][e] > 1) cov[COV_DOUBLE_FILL]++;
        if (dv[p][e] == ABSENT_COST) begin
          dv[p][e] = (idx1[e] != p) ? m1[e] : m2[e];
          if (idx1[e] == p) cov[COV_FILL_M2]++;
        end
      end
    end

    // Offset, normal domain, APP update
    for (int p = 0; p < MAX_COLS; p++) begin
      int    rn   [Q4];
      int    un   [Q4];
      int    low;
      int    znew;
      sym4_t sym;
      for (int x = 0; x < Q4; x++) begin
        dv_out[p][x]  = dv[p][x];
        c2v_new[p][x] = 0;
      end
      if (!c.col_en[p]) continue;
      for (int e = 0; e < Q4; e++) begin
        int dvo;
        dvo = dv[p][e] - int'(c.offset);
        if (dvo < 0) begin
          if (dv[p][e] > 0) cov[COV_OFFSET_CLAMP]++;
          dvo = 0;
        end
        rn[e^beta^zp[p]] = dvo;
      end
      for (int a = 0; a < Q4; a++) begin
        c2v_new[p][a] = rn[a];
        un[a]         = v8[p][a] + rn[a];
      end
      low = un[0];
      for (int a = 1; a < Q4; a++) low = min_int(low, un[a]);
      znew = -1;
      for (int a = 0; a < Q4; a++) begin
        if (un[a] - low > 255) cov[COV_APP_SAT]++;
        un[a] = min_int(un[a] - low, 255);
        if (un[a] == 0 && znew < 0) znew = a;
      end
      sym[0] = cost_t'(znew);
      for (int e = 1; e < Q4; e++) sym[e] = cost_t'(un[znew^e]);
      app_exp[p] = sym;
      if (znew != zin[p]) changed_exp = 1'b1;
    end

    // Record
    for (int p = 0; p < MAX_COLS; p++) rec_exp.zp[p] = GF4_W'(zp[p]);
    rec_exp.beta = GF4_W'(beta);
    for (int e = 1; e < Q4; e++) begin
      rec_exp.row[e-1].w          = C2V_W'(min_int(win[e], 63));
      rec_exp.row[e-1].dev0_valid = 1'b1;
      rec_exp.row[e-1].dev0_col   = COL_W'(dev_col[e][0]);
      rec_exp.row[e-1].dev1_valid = (ndev[e] == 2);
      rec_exp.row[e-1].dev1_col   = (ndev[e] == 2) ? COL_W'(dev_col[e][1]) : '0;
      rec_exp.row[e-1].m1         = C2V_W'(m1[e]);
      rec_exp.row[e-1].m2         = C2V_W'(m2[e]);
      rec_exp.row[e-1].idx1       = COL_W'(idx1[e]);
    end
    sat_exp = (synd == 0);

    if (c.nc2) cov[COV_NC2]++;
    else cov[COV_NC1]++;
    if (c.offset == 0) cov[COV_OFFSET_ZERO]++;
    if (sat_exp) cov[COV_SAT]++;
    else cov[COV_UNSAT]++;
    if (changed_exp) cov[COV_CHANGED]++;
    else cov[COV_UNCHANGED]++;
  endfunction

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  typedef enum int {
    MODE_TIES,
    MODE_LOW,
    MODE_WIDE,
    MODE_HIGH,
    MODE_MIXED,
    MODES
  } mode_e;

  function automatic int cost_draw(input mode_e mode);
    case (mode)
      MODE_TIES: return $urandom_range(3);
      MODE_LOW:  return $urandom_range(80);
      MODE_WIDE: return $urandom_range(255);
      MODE_HIGH: return ($urandom_range(3) == 0) ? 255 : $urandom_range(255, 180);
      default:   return ($urandom_range(1) == 0) ? $urandom_range(8) : $urandom_range(255);
    endcase
  endfunction

  task automatic random_check(output cnu_ctl_t c, output cnu_app4_t a_in, output cnu_c2v4_t r_in);
    mode_e mode;
    int    density;
    int    c2v_kind;
    mode     = mode_e'($urandom_range(MODES - 1));
    density  = $urandom_range(4);
    c2v_kind = $urandom_range(3);
    c.valid  = 1'b1;
    c.nc2    = 1'($urandom_range(1));
    case ($urandom_range(
      3
    ))
      0:       c.offset = '0;
      1:       c.offset = OFFSET_W'($urandom_range(63));
      default: c.offset = OFFSET_W'($urandom_range(4));
    endcase
    do begin
      for (int p = 0; p < MAX_COLS; p++) begin
        case (density)
          0:       c.col_en[p] = 1'b1;
          1:       c.col_en[p] = ($urandom_range(7) != 0);
          2:       c.col_en[p] = ($urandom_range(1) != 0);
          default: c.col_en[p] = ($urandom_range(7) == 0);
        endcase
      end
    end while ($countones(
      c.col_en
    ) < 2);
    for (int p = 0; p < MAX_COLS; p++) begin
      sym4_t sym;
      sym[0] = cost_t'($urandom_range(3));
      for (int e = 1; e < Q4; e++) sym[e] = cost_t'(cost_draw(mode));
      a_in[p] = sym;
      for (int x = 0; x < Q4; x++) begin
        case (c2v_kind)
          0: r_in[p][6*x+:6] = '0;
          1: r_in[p][6*x+:6] = C2V_W'($urandom_range(63));
          2: r_in[p][6*x+:6] = C2V_W'($urandom_range(4));
          default:
          r_in[p][6*x+:6] = ($urandom_range(3) == 0) ? C2V_MAX : C2V_W'($urandom_range(63));
        endcase
      end
      // Absent columns carry unknown data where the simulator has four states
      if (!c.col_en[p] && $urandom_range(1) == 0) begin
        a_in[p] = 'x;
        r_in[p] = 'x;
      end
    end
  endtask

endpackage
