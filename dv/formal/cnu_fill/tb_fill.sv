// =============================================================================
// tb_fill.sv : random check of the C2V fill harness
// =============================================================================

module tb_fill;
  import erw_pkg::*;

  localparam int CASES = 100000;

  logic [3:0][Q4-2:0][C2V_W-1:0] du4;
  logic [5:0][Q4-2:0][C2V_W-1:0] du6;
  logic                          nc2;
  logic                          ok4;
  logic                          ok6;
  logic                          gap4;
  logic                          gap6;

  cnu_fill_fv #(
    .NumCols(4)
  ) u_dc4 (
    .du_i (du4),
    .nc2_i(nc2),
    .ok_o (ok4),
    .gap_o(gap4)
  );

  cnu_fill_fv #(
    .NumCols(6)
  ) u_dc6 (
    .du_i (du6),
    .nc2_i(nc2),
    .ok_o (ok6),
    .gap_o(gap6)
  );

  // Small values most of the time so that ties and pair wins are common
  function automatic logic [C2V_W-1:0] draw();
    int unsigned pick;
    pick = $urandom_range(0, 7);
    if (pick < 4) return C2V_W'($urandom_range(0, 3));
    if (pick < 6) return C2V_W'($urandom_range(0, 63));
    return C2V_W'($urandom_range(58, 63));
  endfunction

  initial begin
    logic [5:0][Q4-2:0][C2V_W-1:0] stim;
    int                            passed;
    int                            failed;
    int                            gaps;
    passed = 0;
    failed = 0;
    gaps   = 0;

    for (int i = 0; i < CASES; i++) begin
      for (int c = 0; c < 6; c++) begin
        for (int e = 0; e < Q4 - 1; e++) stim[c][e] = draw();
      end
      du6 = stim;
      du4 = stim[3:0];
      nc2 = 1'($urandom_range(0, 1));
      #1;
      if (ok4 && ok6) begin
        passed++;
      end else begin
        failed++;
        if (failed <= 5) $error("case %0d mismatch, nc2 %0b du %h", i, nc2, stim);
      end
      if (gap4 || gap6) gaps++;
    end

    $display("%0d cases with a deviating entry written by another row", gaps);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "fill check failed");
    $finish;
  end

endmodule
