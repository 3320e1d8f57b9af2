// =============================================================================
// tb_cnu32.sv : GF(32) check-node unit testbench against model vectors
// =============================================================================

module tb_cnu32;
  import erw_pkg::*;

  localparam int CtlW = $bits(cnu32_ctl_t);
  localparam int AppW = $bits(cnu_app32_t);
  localparam int C2vW = $bits(cnu_c2v32_t);
  localparam int BeatInW = CtlW + AppW + C2vW;
  localparam int AllAppW = MAX_COLS * SYM32_W;
  localparam int ExpW = 2 + C2V_REC32_W + AllAppW;
  localparam int PermW = 2 * AllAppW;
  localparam int MaxCheck = 4096;
  localparam int MaxShown = 12;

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

  cnu32_ctl_t              ctl;
  cnu_app32_t              app_in;
  cnu_c2v32_t              c2v_next;
  cnu_c2v32_t              c2v_in;
  logic                    out_valid;
  logic       [BEAT_W-1:0] out_beat;
  cnu_app32_t              app_out;
  c2v_rec32_t              rec_out;
  logic                    sat_out;
  logic                    changed_out;

  erw_cnu32 dut (
    .clk_i      (clk_i),
    .arst_ni    (rst_ni),
    .ctl_i      (ctl),
    .app_i      (app_in),
    .c2v_i      (c2v_in),
    .out_valid_o(out_valid),
    .out_beat_o (out_beat),
    .app_o      (app_out),
    .rec_o      (rec_out),
    .sat_o      (sat_out),
    .changed_o  (changed_out)
  );

  // The old C2V of a beat follows its APP by one cycle
  always_ff @(posedge clk_i) begin
    c2v_in <= c2v_next;
  end

  // ===========================================================================
  // Vectors and scoreboard
  // ===========================================================================

  logic  [BeatInW-1:0] in_mem       [BEATS32*MaxCheck];
  logic  [   ExpW-1:0] exp_mem      [        MaxCheck];
  logic  [  PermW-1:0] perm_mem     [        MaxCheck];
  logic  [       31:0] count_mem    [               1];
  int                  count;
  int                  cycle = 0;

  string               vec_dir;
  int                  gap_pct;
  int                  issued;
  int                  out_check;
  int                  out_beats;
  int                  passed;
  int                  failed;
  int                  shown;
  int                  back_to_back;
  int                  dropped;
  int                  reset_at;
  int                  perm_errors;
  int                  issue_cycle  [BEATS32*MaxCheck];

  initial begin
    forever begin
      @(posedge clk_i);
      cycle++;
    end
  end

  task automatic report(input int index, input string what);
    if (shown < MaxShown) $display("check %0d: %s", index, what);
    shown++;
  endtask

  // ===========================================================================
  // Compare one output beat against its check
  // ===========================================================================

  task automatic check_beat(input int index, input int beat, inout bit ok);
    logic       [    ExpW-1:0] expected;
    logic       [ AllAppW-1:0] app_all;
    c2v_rec32_t                rec_exp;
    logic                      sat_exp;
    logic                      changed_exp;
    logic       [MAX_COLS-1:0] col_en;
    cnu32_ctl_t                beat_ctl;

    expected                                 = exp_mem[index];
    {sat_exp, changed_exp, rec_exp, app_all} = expected;
    col_en                                   = '0;
    for (int b = 0; b < BEATS32; b++) begin
      beat_ctl = cnu32_ctl_t'(in_mem[BEATS32*index+b][BeatInW-1-:CtlW]);
      col_en[COLS_PER_BEAT*b+:COLS_PER_BEAT] = beat_ctl.col_en;
    end

    if (out_beat !== BEAT_W'(beat)) begin
      report(index, $sformatf("output beat %0d, expected %0d", out_beat, beat));
      ok = 1'b0;
    end
    if (cycle - issue_cycle[BEATS32*index+beat] != CNU32_LAT) begin
      report(index, $sformatf(
             "beat %0d latency %0d, expected %0d",
             beat,
             cycle - issue_cycle[BEATS32*index+beat],
             CNU32_LAT
             ));
      ok = 1'b0;
    end

    // APP of the beat's columns, zero where absent
    for (int k = 0; k < COLS_PER_BEAT; k++) begin
      int p;
      p = COLS_PER_BEAT * beat + k;
      if (!col_en[p]) begin
        if (app_out[k] !== '0) begin
          report(index, $sformatf("absent column %0d app %h, expected zero", p, app_out[k]));
          ok = 1'b0;
        end
        continue;
      end
      if (app_out[k] !== app_all[SYM32_W*p+:SYM32_W]) begin
        report(index, $sformatf(
               "column %0d app %h, expected %h", p, app_out[k], app_all[SYM32_W*p+:SYM32_W]));
        ok = 1'b0;
      end
    end

    // Record, on every beat
    if (rec_out.beta !== rec_exp.beta) begin
      report(index, $sformatf("beat %0d beta %0d, expected %0d", beat, rec_out.beta, rec_exp.beta));
      ok = 1'b0;
    end
    for (int p = 0; p < MAX_COLS; p++) begin
      if (col_en[p] && rec_out.zp[p] !== rec_exp.zp[p]) begin
        report(index, $sformatf(
               "beat %0d column %0d zp %0d, expected %0d", beat, p, rec_out.zp[p], rec_exp.zp[p]));
        ok = 1'b0;
      end
    end
    for (int e = 1; e < Q32; e++) begin
      if (rec_out.row[e-1] !== rec_exp.row[e-1]) begin
        c2v_row_t got;
        c2v_row_t want;
        got  = rec_out.row[e-1];
        want = rec_exp.row[e-1];
        report(index, $sformatf(
               "beat %0d row %0d w %0d m1 %0d m2 %0d idx1 %0d dev %b:%0d %b:%0d, expected w %0d m1 %0d m2 %0d idx1 %0d dev %b:%0d %b:%0d",
               beat,
               e,
               got.w,
               got.m1,
               got.m2,
               got.idx1,
               got.dev0_valid,
               got.dev0_col,
               got.dev1_valid,
               got.dev1_col,
               want.w,
               want.m1,
               want.m2,
               want.idx1,
               want.dev0_valid,
               want.dev0_col,
               want.dev1_valid,
               want.dev1_col
               ));
        ok = 1'b0;
      end
    end

    // Check flags, on the last beat
    if (beat == BEATS32 - 1) begin
      if (sat_out !== sat_exp) begin
        report(index, $sformatf("sat %b, expected %b", sat_out, sat_exp));
        ok = 1'b0;
      end
      if (changed_out !== changed_exp) begin
        report(index, $sformatf("changed %b, expected %b", changed_out, changed_exp));
        ok = 1'b0;
      end
    end
  endtask

  // ===========================================================================
  // Package permutation functions against the model
  // ===========================================================================

  // The stored input of every present column must permute to the model's
  // input, and the model's permuted output must return to the expected write.
  task automatic check_permutation(input int index, output int errors);
    logic       [AllAppW-1:0] perm_in;
    logic       [AllAppW-1:0] perm_out;
    logic       [AllAppW-1:0] app_all;
    logic       [   ExpW-1:0] expected;
    logic       [BeatInW-1:0] beat_in;
    cnu32_ctl_t               beat_ctl;
    cnu_app32_t               beat_app;
    sym32_t                   stored;
    logic       [ GF32_W-1:0] h;
    int                       p;

    errors              = 0;
    {perm_in, perm_out} = perm_mem[index];
    expected            = exp_mem[index];
    app_all             = expected[AllAppW-1:0];
    for (int b = 0; b < BEATS32; b++) begin
      beat_in  = in_mem[BEATS32*index+b];
      beat_ctl = cnu32_ctl_t'(beat_in[BeatInW-1-:CtlW]);
      beat_app = cnu_app32_t'(beat_in[BeatInW-CtlW-1-:AppW]);
      for (int k = 0; k < COLS_PER_BEAT; k++) begin
        if (!beat_ctl.col_en[k]) continue;
        p      = COLS_PER_BEAT * b + k;
        h      = beat_ctl.coef[k];
        stored = beat_app[k];
        if (permute32(stored, h) !== perm_in[SYM32_W*p+:SYM32_W]) begin
          report(index, $sformatf("column %0d permute32 by %0d differs from the model", p, h));
          errors++;
        end
        if (unpermute32(perm_out[SYM32_W*p+:SYM32_W], h) !== app_all[SYM32_W*p+:SYM32_W]) begin
          report(index, $sformatf("column %0d unpermute32 by %0d differs from the model", p, h));
          errors++;
        end
      end
    end
  endtask

  // ===========================================================================
  // Output monitor
  // ===========================================================================

  bit check_ok;

  initial begin
    check_ok = 1'b1;
    forever begin
      @(negedge clk_i);
      if (rst_ni !== 1'b1) begin
        if (out_valid !== 1'b0) begin
          $display("out_valid_o not low in reset");
          failed++;
        end
        check_ok = 1'b1;
      end else if (out_valid === 1'b1) begin
        if (out_beats >= BEATS32 * issued) begin
          $display("output without input at cycle %0d", cycle);
          failed++;
        end else begin
          check_beat(out_check, out_beats % BEATS32, check_ok);
          out_beats++;
          if (out_beats % BEATS32 == 0) begin
            if (check_ok) passed++;
            else failed++;
            check_ok = 1'b1;
            out_check++;
          end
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
    ctl       = cnu32_ctl_t'($urandom);
    ctl.valid = 1'b0;
    for (int k = 0; k < COLS_PER_BEAT; k++) begin
      for (int i = 0; i < SYM32_W / 32; i++) app_in[k][32*i+:32] = $urandom;
      for (int i = 0; i < Q32 * C2V_W / 32; i++) c2v_next[k][32*i+:32] = $urandom;
    end
  endtask

  initial begin
    if (!$value$plusargs("vectors=%s", vec_dir)) vec_dir = ".";
    if (!$value$plusargs("gap=%d", gap_pct)) gap_pct = 40;
    $readmemh({vec_dir, "/cnu32_count.hex"}, count_mem);
    count = int'(count_mem[0]);
    if (count <= 0 || count > MaxCheck) $fatal(1, "bad check count %0d", count);
    $readmemh({vec_dir, "/cnu32_in.hex"}, in_mem, 0, BEATS32 * count - 1);
    $readmemh({vec_dir, "/cnu32_exp.hex"}, exp_mem, 0, count - 1);
    $readmemh({vec_dir, "/cnu32_perm.hex"}, perm_mem, 0, count - 1);

    issued       = 0;
    out_check    = 0;
    out_beats    = 0;
    passed       = 0;
    failed       = 0;
    shown        = 0;
    back_to_back = 0;
    dropped      = 0;
    reset_at     = count / 2;
    perm_errors  = 0;
    for (int index = 0; index < count; index++) begin
      int errors;
      check_permutation(index, errors);
      perm_errors += errors;
    end
    // Reset falls at time zero, so the unit's own reset register is cleared
    // before the first edge whatever its start value
    rst_ni = 1'b1;
    #1 rst_ni = 1'b0;
    drive_idle();
    repeat (4) @(negedge clk_i);
    rst_ni = 1'b1;
    repeat (2) @(negedge clk_i);

    // Checks go back to back, or after a gap of one to nine idle cycles
    while (issued < count) begin
      if (issued != reset_at + 1 && $urandom_range(99) < gap_pct) begin
        repeat ($urandom_range(
          9, 1
        )) begin
          drive_idle();
          @(negedge clk_i);
        end
      end else if (issued > 0) begin
        back_to_back++;
      end
      for (int b = 0; b < BEATS32; b++) begin
        {ctl, app_in, c2v_next}       = in_mem[BEATS32*issued+b];
        issue_cycle[BEATS32*issued+b] = cycle;
        @(negedge clk_i);
        if (issued == reset_at && b == 1) break;
      end
      issued++;

      // Reset in the middle of a check. Every check still in the pipeline is
      // lost, and the next one starts in the first cycle after the unit's
      // own release, which follows the port by one cycle.
      if (issued - 1 == reset_at) begin
        drive_idle();
        rst_ni = 1'b0;
        dropped += issued - out_check;
        out_check = issued;
        out_beats = BEATS32 * issued;
        repeat (3) @(negedge clk_i);
        rst_ni = 1'b1;
        @(negedge clk_i);
      end
    end
    drive_idle();
    repeat (CNU32_LAT + 4) @(negedge clk_i);

    if (out_check != count) begin
      $display("%0d checks missing", count - out_check);
      failed += count - out_check;
    end
    $display("%0d checks passed, %0d failed, %0d back to back, %0d dropped by a reset", passed,
             failed, back_to_back, dropped);
    $display("%0d permutation function mismatches", perm_errors);
    if (perm_errors != 0) $fatal(1, "package permutation functions differ from the model");
    if (back_to_back == 0) $fatal(1, "no back-to-back checks");
    if (passed + dropped != count)
      $fatal(1, "%0d checks not accounted for", count - passed - dropped);
    if (failed != 0) $fatal(1, "GF(32) check-node unit mismatches");
    $finish;
  end

endmodule
