// =============================================================================
// tb_cnu.sv : check-node unit testbench against model vectors
// =============================================================================

module tb_cnu;
  import erw_pkg::*;

  localparam int CtlW = $bits(cnu_ctl_t);
  localparam int AppW = $bits(cnu_app4_t);
  localparam int C2vW = $bits(cnu_c2v4_t);
  localparam int InW = CtlW + AppW + C2vW;
  localparam int ExpUsedW = 2 + C2V_REC4_W + AppW;
  localparam int ExpW = 1200;
  localparam int MaxVec = 8192;
  localparam int MaxShown = 10;

  // ===========================================================================
  // Clock, reset and design under test
  // ===========================================================================

  logic clk_i;
  // The monitor samples the reset as data to check outputs during reset
  // verilator lint_off SYNCASYNCNET
  logic rst_ni;
  // verilator lint_on SYNCASYNCNET

  initial begin
    clk_i = 1'b0;
    forever #5 clk_i = ~clk_i;
  end

  cnu_ctl_t  ctl;
  cnu_app4_t app_in;
  cnu_c2v4_t c2v_in;
  logic      out_valid;
  cnu_app4_t app_out;
  c2v_rec4_t rec_out;
  logic      sat_out;
  logic      changed_out;

  erw_cnu dut (
    .clk_i      (clk_i),
    .arst_ni    (rst_ni),
    .ctl_i      (ctl),
    .app_i      (app_in),
    .c2v_i      (c2v_in),
    .out_valid_o(out_valid),
    .app_o      (app_out),
    .rec_o      (rec_out),
    .sat_o      (sat_out),
    .changed_o  (changed_out)
  );

  // ===========================================================================
  // Vectors
  // ===========================================================================

  logic  [     InW-1:0] in_mem     [MaxVec];
  logic  [    ExpW-1:0] exp_mem    [MaxVec];
  logic  [        31:0] count_mem  [     1];
  int                   count;
  int                   cycle = 0;

  string                vec_dir;
  int                   idle_pct;
  int                   issued;
  int                   checked;
  int                   passed;
  int                   failed;
  int                   shown;
  int                   issue_cycle[MaxVec];
  logic  [MAX_COLS-1:0] col_en_q   [MaxVec];

  initial begin
    forever begin
      @(posedge clk_i);
      cycle++;
    end
  end

  // ===========================================================================
  // Compare one output against its vector
  // ===========================================================================

  function automatic logic [MAX_COLS-1:0] dev_mask(
    input logic dev0_valid, input logic [COL_W-1:0] dev0_col, input logic dev1_valid,
    input logic [COL_W-1:0] dev1_col);
    logic [MAX_COLS-1:0] mask;
    mask = '0;
    if (dev0_valid) mask[dev0_col] = 1'b1;
    if (dev1_valid) mask[dev1_col] = 1'b1;
    return mask;
  endfunction

  task automatic report(input int index, input string what);
    if (shown < MaxShown) $display("vector %0d: %s", index, what);
    shown++;
  endtask

  task automatic check_output(input int index);
    logic      [ExpUsedW-1:0] expected;
    cnu_app4_t                app_exp;
    c2v_rec4_t                rec_exp;
    logic                     sat_exp;
    logic                     changed_exp;
    logic      [MAX_COLS-1:0] col_en;
    bit                       ok;

    expected                                 = exp_mem[index][ExpUsedW-1:0];
    {sat_exp, changed_exp, rec_exp, app_exp} = expected;
    col_en                                   = col_en_q[index];
    ok                                       = 1'b1;

    if (cycle - issue_cycle[index] != CNU4_LAT) begin
      report(index, $sformatf("latency %0d, expected %0d", cycle - issue_cycle[index], CNU4_LAT));
      ok = 1'b0;
    end
    if (sat_out !== sat_exp) begin
      report(index, $sformatf("sat %b, expected %b", sat_out, sat_exp));
      ok = 1'b0;
    end
    if (changed_out !== changed_exp) begin
      report(index, $sformatf("changed %b, expected %b", changed_out, changed_exp));
      ok = 1'b0;
    end
    if (rec_out.beta !== rec_exp.beta) begin
      report(index, $sformatf("beta %0d, expected %0d", rec_out.beta, rec_exp.beta));
      ok = 1'b0;
    end

    // Present columns only
    for (int p = 0; p < MAX_COLS; p++) begin
      if (!col_en[p]) continue;
      if (app_out[p] !== app_exp[p]) begin
        report(index, $sformatf("column %0d app %h, expected %h", p, app_out[p], app_exp[p]));
        ok = 1'b0;
      end
      if (rec_out.zp[p] !== rec_exp.zp[p]) begin
        report(index, $sformatf("column %0d zp %0d, expected %0d", p, rec_out.zp[p], rec_exp.zp[p]
               ));
        ok = 1'b0;
      end
    end

    // Record rows; the two deviation columns may come in either order
    for (int e = 0; e < Q4 - 1; e++) begin
      c2v_row_t got;
      c2v_row_t want;
      got  = rec_out.row[e];
      want = rec_exp.row[e];
      if (got.w !== want.w || got.m1 !== want.m1 || got.m2 !== want.m2 ||
          got.idx1 !== want.idx1) begin
        report(index, $sformatf(
               "row %0d w/m1/m2/idx1 %0d/%0d/%0d/%0d, expected %0d/%0d/%0d/%0d",
               e + 1,
               got.w,
               got.m1,
               got.m2,
               got.idx1,
               want.w,
               want.m1,
               want.m2,
               want.idx1
               ));
        ok = 1'b0;
      end
      if (dev_mask(
          got.dev0_valid, got.dev0_col, got.dev1_valid, got.dev1_col
        ) !== dev_mask(
          want.dev0_valid, want.dev0_col, want.dev1_valid, want.dev1_col
        ) || (got.dev0_valid + got.dev1_valid) != (want.dev0_valid + want.dev1_valid) ||
          (!want.dev1_valid && (!got.dev0_valid || got.dev1_valid))) begin
        report(index, $sformatf(
               "row %0d deviations %b:%0d %b:%0d, expected %b:%0d %b:%0d",
               e + 1,
               got.dev0_valid,
               got.dev0_col,
               got.dev1_valid,
               got.dev1_col,
               want.dev0_valid,
               want.dev0_col,
               want.dev1_valid,
               want.dev1_col
               ));
        ok = 1'b0;
      end
    end

    if (ok) passed++;
    else failed++;
  endtask

  // ===========================================================================
  // Output monitor
  // ===========================================================================

  initial begin
    forever begin
      @(negedge clk_i);
      if (rst_ni !== 1'b1) begin
        if (out_valid !== 1'b0) begin
          $display("out_valid_o not low in reset");
          failed++;
        end
      end else if (out_valid === 1'b1) begin
        if (checked >= issued) begin
          $display("output without input at cycle %0d", cycle);
          failed++;
        end else begin
          check_output(checked);
          checked++;
        end
      end else if (out_valid !== 1'b0) begin
        $display("out_valid_o unknown at cycle %0d", cycle);
        failed++;
      end
    end
  end

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  task automatic drive_idle();
    ctl       = cnu_ctl_t'({$urandom, $urandom});
    ctl.valid = 1'b0;
    for (int p = 0; p < MAX_COLS; p++) begin
      app_in[p] = $urandom;
      c2v_in[p] = (Q4 * C2V_W)'($urandom);
    end
  endtask

  initial begin
    if (!$value$plusargs("vectors=%s", vec_dir)) vec_dir = ".";
    if (!$value$plusargs("idle=%d", idle_pct)) idle_pct = 20;
    $readmemh({vec_dir, "/cnu_count.hex"}, count_mem);
    count = int'(count_mem[0]);
    if (count <= 0 || count > MaxVec) $fatal(1, "bad vector count %0d", count);
    $readmemh({vec_dir, "/cnu_in.hex"}, in_mem, 0, count - 1);
    $readmemh({vec_dir, "/cnu_exp.hex"}, exp_mem, 0, count - 1);

    issued  = 0;
    checked = 0;
    passed  = 0;
    failed  = 0;
    shown   = 0;
    // Reset falls at time zero, so the unit's own reset register is cleared
    // before the first edge whatever its start value
    rst_ni  = 1'b1;
    #1 rst_ni = 1'b0;
    drive_idle();
    repeat (4) @(negedge clk_i);
    rst_ni = 1'b1;
    repeat (2) @(negedge clk_i);

    while (issued < count) begin
      @(negedge clk_i);
      if ($urandom_range(99) < idle_pct) begin
        drive_idle();
      end else begin
        {ctl, app_in, c2v_in} = in_mem[issued];
        issue_cycle[issued]   = cycle;
        col_en_q[issued]      = ctl.col_en;
        issued++;
      end
    end
    @(negedge clk_i);
    drive_idle();
    repeat (CNU4_LAT + 4) @(negedge clk_i);

    if (checked != count) begin
      $display("%0d outputs missing", count - checked);
      failed += count - checked;
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "check-node unit mismatches");
    $finish;
  end

endmodule
