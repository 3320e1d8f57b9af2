// =============================================================================
// tb_cnu_smoke.sv : check-node unit against a literal behavioural model
// =============================================================================

module tb_cnu_smoke;
  import erw_pkg::*;
  import cnu_smoke_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int RANDOM_CHECKS = 20000;
  localparam int SHOW_ERRORS = 10;

  // ===========================================================================
  // Design under test
  // ===========================================================================

  logic      clk;
  logic      rst_n;
  cnu_ctl_t  ctl;
  cnu_app4_t app;
  cnu_c2v4_t c2v;
  logic      out_valid;
  cnu_app4_t app_out;
  c2v_rec4_t rec_out;
  logic      sat_out;
  logic      changed_out;

  erw_cnu u_dut (
    .clk_i      (clk),
    .arst_ni    (rst_n),
    .ctl_i      (ctl),
    .app_i      (app),
    .c2v_i      (c2v),
    .out_valid_o(out_valid),
    .app_o      (app_out),
    .rec_o      (rec_out),
    .sat_o      (sat_out),
    .changed_o  (changed_out)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // ===========================================================================
  // Bookkeeping
  // ===========================================================================

  typedef struct {
    int        due;
    cnu_ctl_t  ctl;
    cnu_app4_t app;
    c2v_rec4_t rec;
    logic      sat;
    logic      changed;
  } expect_t;

  expect_t expect_q       [$];
  int      passed = 0;
  int      failed = 0;
  bit      running = 1'b0;

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= SHOW_ERRORS) $display("ERROR: %s", what);
    end
  endfunction

  // Columns 0 .. n-1 present, each given as three deltas with z' = 0
  typedef int rows_t[MAX_COLS][3];

  task automatic directed_check(input int n, input rows_t rows, input logic nc2, output cnu_ctl_t c,
                                output cnu_app4_t a_in, output cnu_c2v4_t r_in);
    c.valid  = 1'b1;
    c.nc2    = nc2;
    c.offset = '0;
    c.col_en = '0;
    a_in     = '0;
    r_in     = '0;
    for (int p = 0; p < n; p++) begin
      sym4_t sym;
      c.col_en[p] = 1'b1;
      sym[0]      = '0;
      for (int e = 1; e < Q4; e++) sym[e] = cost_t'(rows[p][e-1]);
      a_in[p] = sym;
    end
  endtask

  task automatic drive(input cnu_ctl_t c, input cnu_app4_t a_in, input cnu_c2v4_t r_in);
    expect_t  item;
    col_vec_t dv;
    col_vec_t c2v_new;
    @(negedge clk);
    ctl = c;
    app = a_in;
    c2v = r_in;
    if (c.valid) begin
      model(c, a_in, r_in, item.app, item.rec, item.sat, item.changed, dv, c2v_new);
      item.due = cycle + CNU4_LAT;
      item.ctl = c;
      expect_q.push_back(item);
    end
  endtask

  task automatic idle();
    @(negedge clk);
    ctl.valid  = 1'b0;
    ctl.col_en = 'x;
    app        = 'x;
    c2v        = 'x;
  endtask

  // ===========================================================================
  // Checker
  // ===========================================================================

  always @(negedge clk) begin
    if (running && out_valid) begin
      if (expect_q.size() == 0) begin
        check(1'b0, $sformatf("cycle %0d: output with no check in flight", cycle));
      end else begin
        expect_t item;
        bit      ok;
        item = expect_q.pop_front();
        ok   = (cycle == item.due);
        ok &= (rec_out === item.rec);
        ok &= (sat_out === item.sat);
        ok &= (changed_out === item.changed);
        for (int p = 0; p < MAX_COLS; p++) begin
          if (item.ctl.col_en[p]) ok &= (app_out[p] === item.app[p]);
        end
        if (!ok) begin
          if (failed < SHOW_ERRORS) begin
            $display("cycle %0d due %0d col_en %h nc2 %0d offset %0d", cycle, item.due,
                     item.ctl.col_en, item.ctl.nc2, item.ctl.offset);
            $display("  rec got %h", rec_out);
            $display("  rec exp %h", item.rec);
            $display("  sat %b/%b changed %b/%b", sat_out, item.sat, changed_out, item.changed);
            for (int p = 0; p < MAX_COLS; p++) begin
              if (item.ctl.col_en[p] && app_out[p] !== item.app[p]) begin
                $display("  col %0d app got %h exp %h", p, app_out[p], item.app[p]);
              end
            end
          end
          check(1'b0, $sformatf("cycle %0d: output differs from the model", cycle));
        end else begin
          passed++;
        end
      end
    end
  end

  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !out_valid)
  else $error("out_valid_o asserted in reset");

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    cnu_ctl_t  c;
    cnu_app4_t a_in;
    cnu_c2v4_t r_in;
    col_vec_t  dv;
    col_vec_t  c2v_new;
    expect_t   item;

    // Reset falls after time 0, so the asynchronous reset sees an edge even
    // where the simulator starts it low
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    ctl   = '0;
    app   = '0;
    c2v   = '0;
    repeat (4) @(negedge clk);
    rst_n   = 1'b1;
    running = 1'b1;

    // Single deviation of the reference document's example: column 1 holds
    // m1 = 5 of row 1, so its own entry 1 is filled with m2 = 10.
    begin
      rows_t rows;
      rows[0] = '{20, 40, 41};
      rows[1] = '{5, 42, 43};
      rows[2] = '{30, 44, 45};
      rows[3] = '{25, 46, 47};
      rows[4] = '{10, 48, 49};
      directed_check(5, rows, 1'b0, c, a_in, r_in);
      model(c, a_in, r_in, item.app, item.rec, item.sat, item.changed, dv, c2v_new);
      check(dv[1][1] == 10, "document example: column 1 entry 1 is not m2");
      check(dv[0][1] == 5 && dv[4][1] == 5, "document example: other columns not dW");
      drive(c, a_in, r_in);
    end

    // Pair for row 3 through column 0 lands on entry 1 of column 2, which the
    // single deviation of row 1 also fills.
    begin
      rows_t rows;
      int    fills_before;
      rows[0]      = '{1, 1, 40};
      rows[1]      = '{30, 30, 30};
      rows[2]      = '{2, 2, 50};
      fills_before = cov[COV_DOUBLE_FILL];
      directed_check(3, rows, 1'b1, c, a_in, r_in);
      model(c, a_in, r_in, item.app, item.rec, item.sat, item.changed, dv, c2v_new);
      check(cov[COV_DOUBLE_FILL] > fills_before, "pair example: no state filled twice");
      check(
        item.rec.row[2].dev1_valid && item.rec.row[2].dev0_col == 0
            && item.rec.row[2].dev1_col == 2 && item.rec.row[2].w == 3,
        "pair example: configuration of row 3");
      check(dv[2][1] == 1, "pair example: column 2 entry 1");
      drive(c, a_in, r_in);
    end

    // Random checks, back to back with occasional gaps
    for (int n = 0; n < RANDOM_CHECKS; n++) begin
      random_check(c, a_in, r_in);
      drive(c, a_in, r_in);
      if ($urandom_range(15) == 0) begin
        repeat ($urandom_range(1, 3)) idle();
      end
    end
    idle();
    repeat (CNU4_LAT + 2) @(negedge clk);

    check(expect_q.size() == 0, $sformatf("%0d checks never came out", expect_q.size()));
    for (int k = 0; k < COV_ITEMS; k++) begin
      check(cov[k] > 0, $sformatf("case %s never met", cov_e'(k)));
    end
    $display("coverage: fill_m2 %0d double_fill %0d pair_diff %0d pair_same %0d pair_alt %0d",
             cov[COV_FILL_M2], cov[COV_DOUBLE_FILL], cov[COV_PAIR_DIFF], cov[COV_PAIR_SAME],
             cov[COV_PAIR_ALT]);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("cnu_smoke failed");
    $finish;
  end

endmodule
