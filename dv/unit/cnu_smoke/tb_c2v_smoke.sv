// =============================================================================
// tb_c2v_smoke.sv : C2V record store against the check-node model
// =============================================================================

module tb_c2v_smoke;
  import erw_pkg::*;
  import cnu_smoke_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int CYCLES = 6000;
  localparam int SHOW_ERRORS = 10;

  // ===========================================================================
  // Design under test
  // ===========================================================================

  logic                   clk;
  logic                   rst_n;
  dec_issue_t             iss;
  dec_wb_t                wb;
  c2v_rec4_t  [LANES-1:0] wb_rec;
  cnu_c2v4_t  [LANES-1:0] rd_c2v;

  erw_c2v u_dut (
    .clk_i     (clk),
    .arst_ni   (rst_n),
    .iss_i     (iss),
    .rd_c2v_o  (rd_c2v),
    .rd_c2v32_o(),
    .wb_i      (wb),
    .wb_rec_i  (wb_rec),
    .wb_rec32_i('0)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // ===========================================================================
  // Shadow store
  // ===========================================================================

  typedef struct {
    logic [MAX_COLS-1:0] col_en;
    col_vec_t            c2v;
  } lane_exp_t;

  typedef struct {
    int        due;
    int        group;
    logic      first;
    lane_exp_t lane[LANES];
  } read_exp_t;

  lane_exp_t shadow               [MAX_GROUPS] [LANES];
  bit        written              [MAX_GROUPS];
  read_exp_t read_q               [         $];
  int        passed = 0;
  int        failed = 0;
  int        hits_after_write = 0;

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= SHOW_ERRORS) $display("ERROR: %s", what);
    end
  endfunction

  // Eight random checks of one group through the model, with the job offset
  task automatic make_group(input int group, input logic [OFFSET_W-1:0] offset,
                            output c2v_rec4_t [LANES-1:0] recs);
    for (int lane = 0; lane < LANES; lane++) begin
      cnu_ctl_t  c;
      cnu_app4_t a_in;
      cnu_c2v4_t r_in;
      cnu_app4_t app_exp;
      logic      sat_exp;
      logic      changed_exp;
      col_vec_t  dv;
      random_check(c, a_in, r_in);
      c.offset = offset;
      model(c, a_in, r_in, app_exp, recs[lane], sat_exp, changed_exp, dv, shadow[group][lane].c2v);
      shadow[group][lane].col_en = c.col_en;
    end
    written[group] = 1'b1;
  endtask

  // ===========================================================================
  // Checker
  // ===========================================================================

  always @(negedge clk) begin
    if (rst_n && read_q.size() != 0 && read_q[0].due == cycle) begin
      read_exp_t item;
      bit        ok;
      item = read_q.pop_front();
      ok   = 1'b1;
      for (int lane = 0; lane < LANES; lane++) begin
        for (int p = 0; p < MAX_COLS; p++) begin
          if (item.first) begin
            ok &= (rd_c2v[lane][p] === '0);
          end else if (item.lane[lane].col_en[p]) begin
            for (int a = 0; a < Q4; a++) begin
              ok &= (int'(rd_c2v[lane][p][C2V_W*a+:C2V_W]) == item.lane[lane].c2v[p][a]);
            end
          end
        end
      end
      check(ok, $sformatf(
            "cycle %0d: group %0d first %0d read back wrong", cycle, item.group, item.first));
    end
  end

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    logic [OFFSET_W-1:0] offset;
    int                  last_write;

    // Reset falls after time 0, so the asynchronous reset sees an edge even
    // where the simulator starts it low
    rst_n = 1'b1;
    #1;
    rst_n  = 1'b0;
    iss    = '0;
    wb     = '0;
    wb_rec = '0;
    repeat (4) @(negedge clk);
    rst_n      = 1'b1;

    last_write = -1;
    offset     = OFFSET_RESET;
    for (int n = 0; n < CYCLES; n++) begin
      c2v_rec4_t [LANES-1:0] recs;
      int                    wgroup;
      int                    rgroup;
      logic                  do_write;
      logic                  do_read;

      // A new job offset every 2000 cycles makes every record stale
      if (n % 2000 == 0) begin
        offset = (n == 0) ? OFFSET_RESET : OFFSET_W'($urandom_range(63));
        for (int g = 0; g < MAX_GROUPS; g++) written[g] = 1'b0;
      end

      @(negedge clk);
      do_write = ($urandom_range(1) == 0);
      do_read  = ($urandom_range(3) != 0);
      wgroup   = $urandom_range(MAX_GROUPS - 1);

      // Reads favour the group written last cycle
      if (last_write >= 0 && $urandom_range(2) == 0) rgroup = last_write;
      else rgroup = $urandom_range(MAX_GROUPS - 1);
      if (do_write && wgroup == rgroup) do_write = 1'b0;

      iss = '0;
      if (do_read) begin
        read_exp_t item;
        iss.valid      = 1'b1;
        iss.group      = GROUP_W'(rgroup);
        iss.offset     = offset;
        iss.first_iter = !written[rgroup] || ($urandom_range(15) == 0);
        item.due       = cycle + APP_RD_LAT;
        item.group     = rgroup;
        item.first     = iss.first_iter;
        for (int lane = 0; lane < LANES; lane++) item.lane[lane] = shadow[rgroup][lane];
        if (!item.first && rgroup == last_write) hits_after_write++;
        read_q.push_back(item);
      end

      wb         = '0;
      wb_rec     = 'x;
      last_write = -1;
      if (do_write) begin
        make_group(wgroup, offset, recs);
        wb.valid   = 1'b1;
        wb.group   = GROUP_W'(wgroup);
        wb_rec     = recs;
        last_write = wgroup;
      end
    end
    @(negedge clk);
    iss = '0;
    wb  = '0;
    repeat (APP_RD_LAT + 2) @(negedge clk);

    check(read_q.size() == 0, $sformatf("%0d reads never checked", read_q.size()));
    check(hits_after_write > 0, "no read of a group written the cycle before");
    $display("reads right after their write: %0d", hits_after_write);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("c2v_smoke failed");
    $finish;
  end

endmodule
