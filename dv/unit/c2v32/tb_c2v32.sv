// =============================================================================
// tb_c2v32.sv : GF(32) C2V records against the model's regeneration
// =============================================================================

module tb_c2v32;
  import erw_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int MAX_PHASES = 8;
  localparam int PHASE_GROUPS = MAX_ROWS * (MAX_Z32 / LANES);
  localparam int MAX_CHECKS = MAX_PHASES * PHASE_GROUPS * LANES;
  localparam int VEC_W = Q32 * C2V_W;
  localparam int SHOW_ERRORS = 10;

  typedef logic [MAX_COLS-1:0][VEC_W-1:0] check_vecs_t;

  // ===========================================================================
  // Vectors from the model
  // ===========================================================================

  logic        [         7:0] phases_mem[         1];
  logic        [   C2V_W-1:0] offset_mem[MAX_PHASES];
  c2v_rec32_t                 rec_mem   [MAX_CHECKS];
  check_vecs_t                exp_mem   [MAX_CHECKS];
  logic        [MAX_COLS-1:0] mask_mem  [MAX_CHECKS];

  // ===========================================================================
  // Design under test
  // ===========================================================================

  logic                       clk;
  logic                       rst_n;
  dec_issue_t                 iss;
  dec_wb_t                    wb;
  c2v_rec4_t   [   LANES-1:0] wb_rec;
  c2v_rec32_t  [   LANES-1:0] wb_rec32;
  cnu_c2v4_t   [   LANES-1:0] rd_c2v;
  cnu_c2v32_t  [   LANES-1:0] rd_c2v32;

  erw_c2v u_dut (
    .clk_i     (clk),
    .rst_ni    (rst_n),
    .iss_i     (iss),
    .rd_c2v_o  (rd_c2v),
    .rd_c2v32_o(rd_c2v32),
    .wb_i      (wb),
    .wb_rec_i  (wb_rec),
    .wb_rec32_i(wb_rec32)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // ===========================================================================
  // Checker
  // ===========================================================================

  typedef struct {
    int due;
    int group;
    int beat;
    bit first;
    int base;
  } read_exp_t;

  read_exp_t read_q              [$];
  int        passed = 0;
  int        failed = 0;
  int        tight_reads = 0;
  int        columns_checked = 0;

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= SHOW_ERRORS) $display("ERROR: %s", what);
    end
  endfunction

  always @(negedge clk) begin
    while (rst_n && read_q.size() != 0 && read_q[0].due == cycle) begin
      read_exp_t item;
      bit        ok;
      item = read_q.pop_front();
      ok   = 1'b1;
      for (int lane = 0; lane < LANES; lane++) begin
        for (int k = 0; k < COLS_PER_BEAT; k++) begin
          int p;
          p = COLS_PER_BEAT * item.beat + k;
          if (item.first) begin
            ok &= (rd_c2v32[lane][k] === '0);
          end else if (mask_mem[item.base+lane][p]) begin
            ok &= (rd_c2v32[lane][k] === exp_mem[item.base+lane][p]);
            columns_checked++;
          end
        end
      end
      check(ok, $sformatf(
            "cycle %0d: group %0d beat %0d first %0d read back wrong",
            cycle,
            item.group,
            item.beat,
            item.first
            ));
    end
  end

  // ===========================================================================
  // Drivers
  // ===========================================================================

  // base: first check of the group in the vector files, -1 when not written
  int stored_base[PHASE_GROUPS];

  task automatic drive_cycle(input int write_group, input int write_base, input int write_beat,
                             input int read_group, input int read_beat, input bit read_first,
                             input logic [OFFSET_W-1:0] offset);
    @(negedge clk);
    wb       = '0;
    wb_rec32 = '0;
    iss      = '0;
    if (write_group >= 0) begin
      wb.valid = 1'b1;
      wb.q32   = 1'b1;
      wb.beat  = BEAT_W'(write_beat);
      wb.group = GROUP_W'(write_group);
      // Only beat 0 may be written, so the other beats carry other records
      for (int lane = 0; lane < LANES; lane++) begin
        wb_rec32[lane] = (write_beat == 0) ? rec_mem[write_base+lane] :
          rec_mem[$urandom_range(MAX_CHECKS-1)];
      end
    end
    if (read_group >= 0) begin
      read_exp_t item;
      iss.valid      = 1'b1;
      iss.q32        = 1'b1;
      iss.beat       = BEAT_W'(read_beat);
      iss.group      = GROUP_W'(read_group);
      iss.first_iter = read_first;
      iss.offset     = offset;
      item.due       = cycle + C2V_RD_LAT32;
      item.group     = read_group;
      item.beat      = read_beat;
      item.first     = read_first;
      item.base      = stored_base[read_group];
      read_q.push_back(item);
    end
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    string vec_dir;
    int    phases;

    if (!$value$plusargs("vectors=%s", vec_dir)) vec_dir = "vectors";
    $readmemh({vec_dir, "/c2v32_phases.hex"}, phases_mem);
    phases = int'(phases_mem[0]);
    if (phases < 1 || phases > MAX_PHASES) $fatal(1, "bad phase count %0d", phases);
    $readmemh({vec_dir, "/c2v32_offset.hex"}, offset_mem, 0, phases - 1);
    $readmemh({vec_dir, "/c2v32_rec.hex"}, rec_mem, 0, phases * PHASE_GROUPS * LANES - 1);
    $readmemh({vec_dir, "/c2v32_exp.hex"}, exp_mem, 0, phases * PHASE_GROUPS * LANES - 1);
    $readmemh({vec_dir, "/c2v32_mask.hex"}, mask_mem, 0, phases * PHASE_GROUPS * LANES - 1);

    // Reset falls after time 0, so the asynchronous reset sees an edge
    rst_n = 1'b1;
    #1;
    rst_n    = 1'b0;
    iss      = '0;
    wb       = '0;
    wb_rec   = '0;
    wb_rec32 = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    for (int phase = 0; phase < phases; phase++) begin
      int                  order  [PHASE_GROUPS];
      int                  written[           $];
      logic [OFFSET_W-1:0] offset;

      offset = offset_mem[phase];
      written.delete();
      for (int g = 0; g < PHASE_GROUPS; g++) begin
        order[g]       = g;
        stored_base[g] = -1;
      end
      order.shuffle();

      // Reads trail the writes by one to three cycles and often take the group
      // being written
      for (int slot = 0; slot <= PHASE_GROUPS; slot++) begin
        int wgroup;
        int wbase;
        int rgroup;
        int lag;
        bit first;
        wgroup = (slot < PHASE_GROUPS) ? order[slot] : -1;
        wbase  = (phase * PHASE_GROUPS + slot) * LANES;
        rgroup = -1;
        if (wgroup >= 0 && $urandom_range(2) == 0) begin
          rgroup = wgroup;
          tight_reads++;
        end else if (written.size() != 0) begin
          rgroup = written[$urandom_range(written.size()-1)];
        end
        first = ($urandom_range(7) == 0);
        lag   = $urandom_range(3, 1);
        for (int cyc = 0; cyc < BEATS32 + lag; cyc++) begin
          int wbeat;
          int rbeat;
          wbeat = (cyc < BEATS32) ? cyc : -1;
          rbeat = cyc - lag;
          drive_cycle(wbeat >= 0 ? wgroup : -1, wbase, wbeat, rbeat >= 0 ? rgroup : -1,
                      rbeat >= 0 ? rbeat : 0, first, offset);
          if (wbeat == 0 && wgroup >= 0) stored_base[wgroup] = wbase;
        end
        if (wgroup >= 0) written.push_back(wgroup);
      end

      // Every group read once more, beats back to back
      foreach (order[g]) begin
        for (int beat = 0; beat < BEATS32; beat++) begin
          drive_cycle(-1, 0, 0, order[g], beat, 1'b0, offset);
        end
      end
    end

    @(negedge clk);
    iss = '0;
    wb  = '0;
    repeat (C2V_RD_LAT32 + 2) @(negedge clk);

    check(read_q.size() == 0, $sformatf("%0d reads never checked", read_q.size()));
    check(tight_reads > 0, "no read right after its write");
    $display("columns compared with the model: %0d, reads one cycle after their write: %0d",
             columns_checked, tight_reads);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("c2v32 failed");
    $finish;
  end

endmodule
