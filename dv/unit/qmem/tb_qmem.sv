// =============================================================================
// tb_qmem.sv : self-checking unit testbench of erw_qmem
// =============================================================================

module tb;
  import erw_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int NUM_Z = 3;
  localparam int Z_SET[NUM_Z] = '{8, 144, 160};
  localparam int MAX_GROUPS_Z = MAX_Z / LANES;
  localparam int PRINT_LIMIT = 20;
  localparam int NUM_Z32 = 3;
  localparam int Z32_SET[NUM_Z32] = '{8, 16, 32};
  localparam int COLS32 = COLS_PER_BEAT;
  localparam int GROUPS32 = MAX_Z32 / LANES;
  localparam int RD_LAT_MAX = APP_RD_LAT32;

  // GF(4) tables of the testbench, written out apart from the package
  localparam logic [1:0] MUL4[4][4] = '{
    '{2'd0, 2'd0, 2'd0, 2'd0},
    '{2'd0, 2'd1, 2'd2, 2'd3},
    '{2'd0, 2'd2, 2'd3, 2'd1},
    '{2'd0, 2'd3, 2'd1, 2'd2}
  };
  localparam logic [1:0] INV4[4] = '{2'd0, 2'd1, 2'd3, 2'd2};

  // ===========================================================================
  // Device under test
  // ===========================================================================

  logic                                                     clk;
  logic                                                     rst_n = 1'b1;

  dec_issue_t                                               iss;
  cnu_app4_t  [       LANES-1:0]                            rd_app;
  dec_wb_t                                                  wb;
  cnu_app4_t  [       LANES-1:0]                            wb_app;
  cnu_app32_t [       LANES-1:0]                            rd_app32;
  cnu_app32_t [       LANES-1:0]                            wb_app32;

  logic       [             1:0]                            ld_valid;
  logic                                                     ld_ctx;
  logic                                                     ld_q32;
  logic       [             1:0][     COL_W-1:0]            ld_bank;
  logic       [             1:0][    WORD_W-1:0]            ld_word;
  logic       [             1:0][     LANES-1:0]            ld_lane_en;
  logic       [             1:0][     LANES-1:0][SYM_W-1:0] ld_data;

  logic       [             1:0]                            lr_valid;
  logic                                                     lr_ctx;
  logic       [             1:0][     COL_W-1:0]            lr_bank;
  logic       [             1:0][    WORD_W-1:0]            lr_word;
  logic       [             1:0][     LANES-1:0][SYM_W-1:0] lr_data;

  logic                                                     hl_valid;
  logic                                                     hl_ctx;
  logic                                                     hl_q32;
  logic       [HARQ_GROUP_W-1:0]                            hl_group;
  logic       [ HARQ_MACROS-1:0]                            hl_row_en;
  logic       [ HARQ_MACROS-1:0][HARQ_ROW_W-1:0]            hl_data;

  logic                                                     dr_valid;
  logic                                                     dr_ctx;
  logic                                                     dr_q32;
  logic       [       COL_W-1:0]                            dr_bank;
  logic       [       MAX_Z-1:0][      GF_W-1:0]            dr_hd;

  erw_qmem dut (
    .clk_i       (clk),
    .arst_ni     (rst_n),
    .iss_i       (iss),
    .rd_app_o    (rd_app),
    .wb_i        (wb),
    .wb_app_i    (wb_app),
    .rd_app32_o  (rd_app32),
    .wb_app32_i  (wb_app32),
    .ld_valid_i  (ld_valid),
    .ld_ctx_i    (ld_ctx),
    .ld_q32_i    (ld_q32),
    .ld_bank_i   (ld_bank),
    .ld_word_i   (ld_word),
    .ld_lane_en_i(ld_lane_en),
    .ld_data_i   (ld_data),
    .hl_valid_i  (hl_valid),
    .hl_ctx_i    (hl_ctx),
    .hl_q32_i    (hl_q32),
    .hl_group_i  (hl_group),
    .hl_row_en_i (hl_row_en),
    .hl_data_i   (hl_data),
    .lr_valid_i  (lr_valid),
    .lr_ctx_i    (lr_ctx),
    .lr_bank_i   (lr_bank),
    .lr_word_i   (lr_word),
    .lr_data_o   (lr_data),
    .dr_valid_i  (dr_valid),
    .dr_ctx_i    (dr_ctx),
    .dr_q32_i    (dr_q32),
    .dr_bank_i   (dr_bank),
    .dr_hd_o     (dr_hd)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // ===========================================================================
  // Reference model
  // ===========================================================================

  // Every stored symbol by context, block column and position
  sym_slot_t ref_mem[NUM_CTX][MAX_COLS][MAX_Z];

  // Permuted view U[a] = Q[h^-1 a], built through the cost vector
  function automatic sym4_t ref_view(input sym_slot_t stored, input logic [1:0] h);
    logic  [3:0][7:0] cost;
    logic  [3:0][7:0] perm;
    logic  [1:0]      z;
    logic  [1:0]      z_perm;
    sym4_t            view;
    z       = stored[1:0];
    cost[z] = 8'd0;
    for (int e = 1; e < 4; e++) begin
      cost[z^2'(e)] = stored[8*e+:8];
    end
    for (int a = 0; a < 4; a++) begin
      perm[a] = cost[MUL4[INV4[h]][a]];
    end
    z_perm  = MUL4[h][z];
    view    = '0;
    view[0] = {6'd0, z_perm};
    for (int e = 1; e < 4; e++) begin
      view[e] = perm[z_perm^2'(e)];
    end
    return view;
  endfunction

  // Stored symbol of a new permuted vector, Q[c] = U[h c]
  function automatic sym_slot_t ref_store(input sym4_t view, input logic [1:0] h);
    logic      [3:0][7:0] perm;
    logic      [1:0]      z;
    logic      [1:0]      z_perm;
    sym_slot_t            stored;
    z_perm       = view[0][1:0];
    perm[z_perm] = 8'd0;
    for (int e = 1; e < 4; e++) begin
      perm[z_perm^2'(e)] = view[e];
    end
    z           = MUL4[INV4[h]][z_perm];
    stored      = '0;
    stored[7:0] = {6'd0, z};
    for (int e = 1; e < 4; e++) begin
      stored[8*e+:8] = perm[MUL4[h][z^2'(e)]];
    end
    return stored;
  endfunction

  function automatic int sym_pos(input int z, input int r0, input int lane, input int shift);
    return (r0 + lane + shift) % z;
  endfunction

  // Absent columns and idle cycles carry random addresses
  function automatic app_addr_t junk_addr();
    app_addr_t addr;
    addr.col_en    = $urandom();
    addr.last_word = WORD_W'($urandom());
    for (int col = 0; col < MAX_COLS; col++) begin
      addr.word[col] = WORD_W'($urandom());
      addr.rot[col]  = LANE_W'($urandom());
      addr.coef[col] = GF_W'($urandom());
    end
    return addr;
  endfunction

  // A GF(4) slot is 32 bits, and the rest of a slot read at q = 4 is not
  // defined
  bit q32_mode;

  function automatic sym_slot_t rand_slot();
    sym_slot_t slot;
    slot = '0;
    for (int i = 0; i < (q32_mode ? SYM_W : APP_SLOT_W) / 32; i++) begin
      slot[32*i+:32] = $urandom();
    end
    return slot;
  endfunction

  function automatic bit slot_match(input sym_slot_t got, input sym_slot_t exp, input bit q32);
    if (q32) return got === exp;
    return got[APP_SLOT_W-1:0] === exp[APP_SLOT_W-1:0];
  endfunction

  // ===========================================================================
  // Results
  // ===========================================================================

  int passed;
  int failed;
  int prints;
  int wrap_reads;
  int wrap_writes;
  int wrap_reads32;
  int wrap_writes32;

  task automatic result(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (prints < PRINT_LIMIT) begin
        prints++;
        $display("FAIL %0t: %s", $time, what);
      end
    end
  endtask

  // ===========================================================================
  // Stimulus of the next cycle
  // ===========================================================================

  // Decode group layout
  bit rd_req;
  int rd_z;
  int rd_r0;
  int rd_shift[MAX_COLS];
  logic [1:0] rd_coef[MAX_COLS];
  logic [MAX_COLS-1:0] rd_col_en;
  logic rd_ctx;

  bit wb_req;
  int wb_z;
  int wb_r0;
  int wb_shift[MAX_COLS];
  logic [1:0] wb_coef[MAX_COLS];
  logic [GF32_W-1:0] rd_coef32[MAX_COLS];
  logic [GF32_W-1:0] wb_coef32[MAX_COLS];
  logic [MAX_COLS-1:0] wb_col_en;
  logic wb_ctx;
  cnu_app4_t [LANES-1:0] wb_vals;

  // GF(32) beats
  bit rd32_req;
  int rd32_beat;
  bit wb32_req;
  int wb32_beat;
  cnu_app32_t [LANES-1:0] wb32_vals;

  // Load, load read and drain
  logic [1:0] ld_req;
  logic ld_req_ctx;
  int ld_req_bank[2];
  int ld_req_word[2];
  logic [1:0][LANES-1:0] ld_req_en;
  logic [1:0][LANES-1:0][SYM_W-1:0] ld_req_data;

  logic [1:0] lr_req;
  logic lr_req_ctx;
  int lr_req_bank[2];
  int lr_req_word[2];

  bit hl_req;
  logic hl_req_ctx;
  int hl_req_group;
  logic [HARQ_MACROS-1:0] hl_req_en;
  logic [HARQ_MACROS-1:0][HARQ_ROW_W-1:0] hl_req_data;

  bit dr_req;
  logic dr_req_ctx;
  int dr_req_bank;

  // Expected values in flight
  bit rd_pend[3];
  logic [MAX_COLS-1:0] rd_pend_en[3];
  sym4_t rd_pend_exp[3][LANES][MAX_COLS];
  string rd_pend_tag[3];

  bit rd32_pend[APP_RD_LAT32];
  logic [COLS32-1:0] rd32_pend_en[APP_RD_LAT32];
  logic [SYM32_W-1:0] rd32_pend_exp[APP_RD_LAT32][LANES][COLS32];
  string rd32_pend_tag[APP_RD_LAT32];

  logic [1:0] lr_pend[LR_RD_LAT];
  logic [1:0][LANES-1:0][SYM_W-1:0] lr_pend_exp[LR_RD_LAT];

  bit dr_pend[DR_RD_LAT];
  logic [MAX_Z-1:0][GF_W-1:0] dr_pend_exp[DR_RD_LAT];
  logic dr_tag_ctx[DR_RD_LAT];
  int dr_tag_bank[DR_RD_LAT];
  bit dr_tag_q32[DR_RD_LAT];
  bit lr_tag_q32[LR_RD_LAT];

  // The memory registers a word write once before its cells. A decode read
  // already sees the write of the cycle before. A word read or drain with a
  // latency of one still gets the old symbols it replaced, and one with a
  // latency of two reads the cells a cycle later and sees the new ones.
  logic [1:0] ldq_valid = '0;
  logic ldq_ctx;
  int ldq_bank[2];
  int ldq_word[2];
  logic [1:0][LANES-1:0] ldq_en;
  logic [1:0][LANES-1:0][SYM_W-1:0] ldq_data;
  sym_slot_t ldq_old[2][LANES];

  // A process load is registered once before its cells, like a word write
  bit hlq_valid = 1'b0;
  logic hlq_ctx;
  int hlq_group;
  logic [HARQ_MACROS-1:0] hlq_en;
  logic [HARQ_MACROS-1:0][HARQ_ROW_W-1:0] hlq_data;

  task automatic clear_req();
    rd_req   = 1'b0;
    wb_req   = 1'b0;
    rd32_req = 1'b0;
    wb32_req = 1'b0;
    ld_req   = '0;
    hl_req   = 1'b0;
    lr_req   = '0;
    dr_req   = 1'b0;
  endtask

  // ===========================================================================
  // One clock cycle
  // ===========================================================================

  // The work of a cycle is done by the cycle process at the end of the file.
  // A task is copied by Verilator into every place that calls it, and this
  // work called from each step of the test was most of its C++ build.
  bit    cycle_req = 1'b0;
  event  cycle_done;
  string cycle_state;

  task automatic cycle();
`ifndef VERILATOR
    process test_process;
    test_process = process::self();
    cycle_state  = test_process.get_randstate();
`endif
    cycle_req = 1'b1;
    @(cycle_done);
`ifndef VERILATOR
    test_process.set_randstate(cycle_state);
`endif
  endtask

  task automatic check_due();
    bit ok;
    if (rd_pend[2]) begin
      ok = 1'b1;
      for (int lane = 0; lane < LANES; lane++) begin
        for (int col = 0; col < MAX_COLS; col++) begin
          if (rd_pend_en[2][col] && rd_app[lane][col] !== rd_pend_exp[2][lane][col]) begin
            ok = 1'b0;
            if (prints < PRINT_LIMIT) begin
              $display("  lane %0d col %0d got %h expected %h", lane, col, rd_app[lane][col],
                       rd_pend_exp[2][lane][col]);
            end
          end
        end
      end
      result(ok, {"decode read ", rd_pend_tag[2]});
    end

    if (rd32_pend[APP_RD_LAT32-1]) begin
      ok = 1'b1;
      for (int lane = 0; lane < LANES; lane++) begin
        for (int col = 0; col < COLS32; col++) begin
          if (rd32_pend_en[APP_RD_LAT32-1][col]
              && rd_app32[lane][col] !== rd32_pend_exp[APP_RD_LAT32-1][lane][col]) begin
            ok = 1'b0;
            if (prints < PRINT_LIMIT) begin
              $display("  lane %0d col %0d got %h expected %h", lane, col, rd_app32[lane][col],
                       rd32_pend_exp[APP_RD_LAT32-1][lane][col]);
            end
          end
        end
      end
      result(ok, {"GF(32) decode read ", rd32_pend_tag[APP_RD_LAT32-1]});
    end

    for (int port = 0; port < 2; port++) begin
      if (lr_pend[LR_RD_LAT-1][port]) begin
        ok = 1'b1;
        for (int slot = 0; slot < LANES; slot++) begin
          ok &= slot_match(lr_data[port][slot], lr_pend_exp[LR_RD_LAT-1][port][slot],
                           lr_tag_q32[LR_RD_LAT-1]);
        end
        result(ok, $sformatf("load read port %0d", port));
      end
    end

    if (dr_pend[DR_RD_LAT-1]) begin
      ok = 1'b1;
      for (int sym = 0; sym < (dr_tag_q32[DR_RD_LAT-1] ? MAX_Z32 : MAX_Z); sym++) begin
        if (dr_hd[sym] !== dr_pend_exp[DR_RD_LAT-1][sym]) begin
          ok = 1'b0;
          if (prints < PRINT_LIMIT) begin
            $display("  symbol %0d got %h expected %h", sym, dr_hd[sym],
                     dr_pend_exp[DR_RD_LAT-1][sym]);
          end
        end
      end
      result(ok, $sformatf(
             "drain ctx %0d bank %0d", dr_tag_ctx[DR_RD_LAT-1], dr_tag_bank[DR_RD_LAT-1]));
    end
  endtask

  // Stored symbol as a word read or drain sees it in this cycle
  function automatic sym_slot_t ref_word_view(input logic ctx, input int bank, input int sym,
                                              input int latency);
    for (int port = 0; port < 2 && latency == 1; port++) begin
      if (ldq_valid[port] && ldq_ctx == ctx && ldq_bank[port] == bank &&
          ldq_word[port] == sym / LANES && ldq_en[port][sym%LANES]) begin
        return ldq_old[port][sym%LANES];
      end
    end
    return ref_mem[ctx][bank][sym];
  endfunction

  task automatic drive_and_expect();
    // Word writes of the cycle before reach the cells at the end of this one
    for (int port = 0; port < 2; port++) begin
      if (ldq_valid[port]) begin
        for (int slot = 0; slot < LANES; slot++) begin
          ldq_old[port][slot] = ref_mem[ldq_ctx][ldq_bank[port]][ldq_word[port]*LANES+slot];
        end
      end
    end
    for (int port = 0; port < 2; port++) begin
      if (ldq_valid[port]) begin
        for (int slot = 0; slot < LANES; slot++) begin
          if (ldq_en[port][slot]) begin
            ref_mem[ldq_ctx][ldq_bank[port]][ldq_word[port]*LANES+slot] = ldq_data[port][slot];
          end
        end
      end
    end

    // Process load rows of the cycle before, as laid out in the HARQ store:
    // GF(4) row bank * BANK_WORDS + word holds a word, GF(32) row
    // bank * MAX_Z32 + word * 8 + lane one symbol, and macro m holds the rows
    // 8g + m of group g
    if (hlq_valid) begin
      for (int m = 0; m < HARQ_MACROS; m++) begin
        int row;
        row = hlq_group * HARQ_MACROS + m;
        if (hlq_en[m] && q32_mode) begin
          ref_mem[hlq_ctx][row/MAX_Z32][row%MAX_Z32] = SYM_W'(hlq_data[m]);
        end else if (hlq_en[m]) begin
          for (int slot = 0; slot < LANES; slot++) begin
            ref_mem[hlq_ctx][row/BANK_WORDS][(row%BANK_WORDS)*LANES+slot] =
                SYM_W'(hlq_data[m][32*slot+:32]);
          end
        end
      end
    end

    // Read pipeline
    rd_pend[2]     = rd_pend[1];
    rd_pend_en[2]  = rd_pend_en[1];
    rd_pend_exp[2] = rd_pend_exp[1];
    rd_pend_tag[2] = rd_pend_tag[1];
    rd_pend[1]     = rd_pend[0];
    rd_pend_en[1]  = rd_pend_en[0];
    rd_pend_exp[1] = rd_pend_exp[0];
    rd_pend_tag[1] = rd_pend_tag[0];
    rd_pend[0]     = rd_req;
    for (int stage = APP_RD_LAT32 - 1; stage > 0; stage--) begin
      rd32_pend[stage]     = rd32_pend[stage-1];
      rd32_pend_en[stage]  = rd32_pend_en[stage-1];
      rd32_pend_exp[stage] = rd32_pend_exp[stage-1];
      rd32_pend_tag[stage] = rd32_pend_tag[stage-1];
    end
    rd32_pend[0] = rd32_req;
    for (int stage = LR_RD_LAT - 1; stage > 0; stage--) begin
      lr_pend[stage]     = lr_pend[stage-1];
      lr_pend_exp[stage] = lr_pend_exp[stage-1];
      lr_tag_q32[stage]  = lr_tag_q32[stage-1];
    end
    for (int stage = DR_RD_LAT - 1; stage > 0; stage--) begin
      dr_pend[stage]     = dr_pend[stage-1];
      dr_pend_exp[stage] = dr_pend_exp[stage-1];
      dr_tag_ctx[stage]  = dr_tag_ctx[stage-1];
      dr_tag_bank[stage] = dr_tag_bank[stage-1];
      dr_tag_q32[stage]  = dr_tag_q32[stage-1];
    end

    // Decode read
    iss            = '0;
    iss.valid      = rd_req;
    iss.ctx        = 1'($urandom());
    iss.addr       = junk_addr();
    iss.group      = GROUP_W'($urandom());
    iss.first_iter = 1'($urandom());
    iss.offset     = OFFSET_W'($urandom());
    iss.q32        = 1'b0;
    if (rd_req) begin
      iss.ctx            = rd_ctx;
      iss.addr.col_en    = rd_col_en;
      iss.addr.last_word = WORD_W'(rd_z / LANES - 1);
      for (int col = 0; col < MAX_COLS; col++) begin
        int pos0;
        pos0 = sym_pos(rd_z, rd_r0, 0, rd_shift[col]);
        if (rd_col_en[col]) begin
          iss.addr.word[col] = WORD_W'(pos0 / LANES);
          iss.addr.rot[col]  = LANE_W'(pos0 % LANES);
          iss.addr.coef[col] = GF_W'(rd_coef[col]);
          if (pos0 % LANES != 0 && pos0 / LANES == rd_z / LANES - 1) begin
            wrap_reads++;
          end
        end
        for (int lane = 0; lane < LANES; lane++) begin
          rd_pend_exp[0][lane][col] =
            ref_view(ref_mem[rd_ctx][col][sym_pos(rd_z, rd_r0, lane, rd_shift[col])], rd_coef[col]);
        end
      end
      rd_pend_en[0] = rd_col_en;
      rd_pend_tag[0] =
        $sformatf("ctx %0d z %0d r0 %0d shift0 %0d", rd_ctx, rd_z, rd_r0, rd_shift[0]);
    end

    // GF(32) beat read: every column's address, the beat's eight columns
    if (rd32_req) begin
      iss.valid          = 1'b1;
      iss.q32            = 1'b1;
      iss.beat           = BEAT_W'(rd32_beat);
      iss.ctx            = rd_ctx;
      iss.addr.col_en    = rd_col_en;
      iss.addr.last_word = WORD_W'(rd_z / LANES - 1);
      for (int col = 0; col < MAX_COLS; col++) begin
        int pos0;
        pos0 = sym_pos(rd_z, rd_r0, 0, rd_shift[col]);
        if (rd_col_en[col]) begin
          iss.addr.word[col] = WORD_W'(pos0 / LANES);
          iss.addr.rot[col]  = LANE_W'(pos0 % LANES);
          iss.addr.coef[col] = rd_coef32[col];
        end
      end
      for (int k = 0; k < COLS32; k++) begin
        int col;
        int pos0;
        col                = rd32_beat * COLS32 + k;
        pos0               = sym_pos(rd_z, rd_r0, 0, rd_shift[col]);
        rd32_pend_en[0][k] = rd_col_en[col];
        if (rd_col_en[col]) begin
          if (pos0 % LANES != 0 && pos0 / LANES == rd_z / LANES - 1) begin
            wrap_reads32++;
          end
        end
        for (int lane = 0; lane < LANES; lane++) begin
          rd32_pend_exp[0][lane][k] =
            SYM32_W'(ref_mem[rd_ctx][col][sym_pos(rd_z, rd_r0, lane, rd_shift[col])]);
        end
      end
      rd32_pend_tag[0] = $sformatf(
        "ctx %0d z %0d r0 %0d beat %0d shift0 %0d",
        rd_ctx,
        rd_z,
        rd_r0,
        rd32_beat,
        rd_shift[rd32_beat*COLS32]
      );
    end

    // Decode write
    wb       = '0;
    wb.valid = wb_req;
    wb.ctx   = 1'($urandom());
    wb.addr  = junk_addr();
    wb.group = GROUP_W'($urandom());
    wb_app   = wb_vals;
    wb_app32 = wb32_vals;
    if (wb32_req) begin
      wb.valid          = 1'b1;
      wb.q32            = 1'b1;
      wb.beat           = BEAT_W'(wb32_beat);
      wb.ctx            = wb_ctx;
      wb.addr.col_en    = wb_col_en;
      wb.addr.last_word = WORD_W'(wb_z / LANES - 1);
      for (int col = 0; col < MAX_COLS; col++) begin
        int pos0;
        pos0 = sym_pos(wb_z, wb_r0, 0, wb_shift[col]);
        if (wb_col_en[col]) begin
          wb.addr.word[col] = WORD_W'(pos0 / LANES);
          wb.addr.rot[col]  = LANE_W'(pos0 % LANES);
          wb.addr.coef[col] = wb_coef32[col];
          if (col / COLS32 == wb32_beat && pos0 % LANES != 0 &&
              pos0 / LANES == wb_z / LANES - 1) begin
            wrap_writes32++;
          end
        end
      end
    end
    if (wb_req) begin
      wb.ctx            = wb_ctx;
      wb.addr.col_en    = wb_col_en;
      wb.addr.last_word = WORD_W'(wb_z / LANES - 1);
      for (int col = 0; col < MAX_COLS; col++) begin
        int pos0;
        pos0 = sym_pos(wb_z, wb_r0, 0, wb_shift[col]);
        if (wb_col_en[col]) begin
          wb.addr.word[col] = WORD_W'(pos0 / LANES);
          wb.addr.rot[col]  = LANE_W'(pos0 % LANES);
          wb.addr.coef[col] = GF_W'(wb_coef[col]);
          if (pos0 % LANES != 0 && pos0 / LANES == wb_z / LANES - 1) begin
            wrap_writes++;
          end
        end
      end
    end

    // Word writes and reads
    ld_valid = ld_req;
    ld_ctx   = ld_req_ctx;
    ld_q32   = q32_mode;
    lr_valid = lr_req;
    lr_ctx   = lr_req_ctx;
    for (int port = 0; port < 2; port++) begin
      ld_bank[port]    = COL_W'(ld_req_bank[port]);
      ld_word[port]    = WORD_W'(ld_req_word[port]);
      ld_lane_en[port] = ld_req_en[port];
      ld_data[port]    = ld_req_data[port];
      if (!ld_req[port]) begin
        ld_bank[port]    = COL_W'($urandom());
        ld_word[port]    = WORD_W'($urandom());
        ld_lane_en[port] = LANES'($urandom());
        for (int slot = 0; slot < LANES; slot++) begin
          ld_data[port][slot] = rand_slot();
        end
      end
      lr_bank[port]    = COL_W'(lr_req_bank[port]);
      lr_word[port]    = WORD_W'(lr_req_word[port]);
      lr_pend[0][port] = lr_req[port];
      lr_tag_q32[0]    = q32_mode;
      if (lr_req[port]) begin
        for (int slot = 0; slot < LANES; slot++) begin
          lr_pend_exp[0][port][slot] = ref_word_view(lr_req_ctx, lr_req_bank[port],
                                                     lr_req_word[port] * LANES + slot, LR_RD_LAT);
        end
      end
    end

    // Process load
    hl_valid  = hl_req;
    hl_ctx    = hl_req_ctx;
    hl_q32    = q32_mode;
    hl_group  = HARQ_GROUP_W'(hl_req_group);
    hl_row_en = hl_req_en;
    hl_data   = hl_req_data;
    hlq_valid = hl_req;
    hlq_ctx   = hl_req_ctx;
    hlq_group = hl_req_group;
    hlq_en    = hl_req_en;
    hlq_data  = hl_req_data;
    if (!hl_req) begin
      hl_group  = HARQ_GROUP_W'($urandom());
      hl_row_en = HARQ_MACROS'($urandom());
      for (int m = 0; m < HARQ_MACROS; m++) begin
        for (int i = 0; i < HARQ_ROW_W / 32; i++) begin
          hl_data[m][32*i+:32] = $urandom();
        end
      end
    end

    // Drain
    dr_valid       = dr_req;
    dr_ctx         = dr_req_ctx;
    dr_q32         = q32_mode;
    dr_bank        = COL_W'(dr_req_bank);
    dr_pend[0]     = dr_req;
    dr_tag_ctx[0]  = dr_req_ctx;
    dr_tag_bank[0] = dr_req_bank;
    dr_tag_q32[0]  = q32_mode;
    if (dr_req) begin
      for (int sym = 0; sym < MAX_Z; sym++) begin
        sym_slot_t stored;
        stored              = ref_word_view(dr_req_ctx, dr_req_bank, sym, DR_RD_LAT);
        dr_pend_exp[0][sym] = stored[GF_W-1:0];
      end
    end

    // Writes land at the end of this cycle
    if (wb_req) begin
      for (int col = 0; col < MAX_COLS; col++) begin
        if (wb_col_en[col]) begin
          for (int lane = 0; lane < LANES; lane++) begin
            ref_mem[wb_ctx][col][sym_pos(wb_z, wb_r0, lane, wb_shift[col])] =
              ref_store(wb_vals[lane][col], wb_coef[col]);
          end
        end
      end
    end
    if (wb32_req) begin
      for (int k = 0; k < COLS32; k++) begin
        int col;
        col = wb32_beat * COLS32 + k;
        if (wb_col_en[col]) begin
          for (int lane = 0; lane < LANES; lane++) begin
            ref_mem[wb_ctx][col][sym_pos(wb_z, wb_r0, lane, wb_shift[col])] =
              SYM_W'(wb32_vals[lane][k]);
          end
        end
      end
    end
    ldq_valid = ld_req;
    ldq_ctx   = ld_req_ctx;
    ldq_en    = ld_req_en;
    ldq_data  = ld_req_data;
    for (int port = 0; port < 2; port++) begin
      ldq_bank[port] = ld_req_bank[port];
      ldq_word[port] = ld_req_word[port];
    end
  endtask

  // ===========================================================================
  // Request builders
  // ===========================================================================

  task automatic rand_coefs(output logic [1:0] coef[MAX_COLS]);
    for (int col = 0; col < MAX_COLS; col++) begin
      coef[col] = 2'($urandom_range(1, 3));
    end
  endtask

  task automatic rand_coefs32(output logic [GF32_W-1:0] coef[MAX_COLS]);
    for (int col = 0; col < MAX_COLS; col++) begin
      coef[col] = GF32_W'($urandom_range(1, 31));
    end
  endtask

  function automatic int words();
    return q32_mode ? GROUPS32 : BANK_WORDS;
  endfunction

  function automatic logic [MAX_COLS-1:0] rand_col_en();
    logic [MAX_COLS-1:0] col_en;
    for (int col = 0; col < MAX_COLS; col++) begin
      col_en[col] = ($urandom_range(0, 7) != 0);
    end
    return col_en;
  endfunction

  task automatic rand_wb32_vals();
    for (int lane = 0; lane < LANES; lane++) begin
      for (int col = 0; col < COLS32; col++) begin
        for (int i = 0; i < SYM32_W / 32; i++) begin
          wb32_vals[lane][col][32*i+:32] = $urandom();
        end
        // The memory stores the beat as written, and the check-node units
        // write byte 0 with its spare bits clear
        wb32_vals[lane][col][COST_W-1:GF32_W] = '0;
      end
    end
  endtask

  task automatic rand_wb_vals();
    for (int lane = 0; lane < LANES; lane++) begin
      for (int col = 0; col < MAX_COLS; col++) begin
        wb_vals[lane][col] = $urandom();
      end
    end
  endtask

  // Traffic on the context that is not decoding: word writes with lane
  // enables and word reads, sometimes of a word written in the same cycle
  // (which returns the old data), or a drain
  task automatic rand_side_traffic(input logic ctx);
    int pick;
    pick = $urandom_range(0, 99);
    if (pick < 50) begin
      ld_req_ctx = ctx;
      lr_req_ctx = ctx;
      for (int port = 0; port < 2; port++) begin
        ld_req[port]      = ($urandom_range(0, 9) < 7);
        ld_req_bank[port] = $urandom_range(0, MAX_COLS - 1);
        ld_req_word[port] = $urandom_range(0, words() - 1);
        ld_req_en[port]   = ($urandom_range(0, 3) == 0) ? '1 : LANES'($urandom());
        for (int slot = 0; slot < LANES; slot++) begin
          ld_req_data[port][slot] = rand_slot();
        end
        lr_req[port] = ($urandom_range(0, 9) < 6);
        if ($urandom_range(0, 9) < 3) begin
          lr_req_bank[port] = ld_req_bank[port];
          lr_req_word[port] = ld_req_word[port];
        end else begin
          lr_req_bank[port] = $urandom_range(0, MAX_COLS - 1);
          lr_req_word[port] = $urandom_range(0, words() - 1);
        end
      end
      if (ld_req_bank[0] == ld_req_bank[1] && ld_req_word[0] == ld_req_word[1]) begin
        ld_req_en[1] &= ~ld_req_en[0];
      end
    end else if (pick < 65) begin
      dr_req      = 1'b1;
      dr_req_ctx  = ctx;
      dr_req_bank = $urandom_range(0, MAX_COLS - 1);
    end
  endtask

  // ===========================================================================
  // Phases
  // ===========================================================================

  // Every word of both contexts through the word write ports
  task automatic fill_all();
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      // Bind the context a cycle ahead, as the intake does
      ld_req_ctx = 1'(ctx);
      cycle();
      for (int bank = 0; bank < MAX_COLS; bank++) begin
        for (int word = 0; word < words(); word += 2) begin
          ld_req     = 2'b11;
          ld_req_ctx = 1'(ctx);
          for (int port = 0; port < 2; port++) begin
            ld_req_bank[port] = bank;
            ld_req_word[port] = word + port;
            ld_req_en[port]   = '1;
            for (int slot = 0; slot < LANES; slot++) begin
              ld_req_data[port][slot] = rand_slot();
            end
          end
          cycle();
        end
      end
    end
  endtask

  // Every group of one context through the process load, some rows
  // disabled
  task automatic hl_fill(input logic ctx);
    int groups;
    groups     = q32_mode ? MAX_COLS * MAX_Z32 / HARQ_MACROS : MAX_COLS * BANK_WORDS / HARQ_MACROS;
    hl_req_ctx = ctx;
    cycle();
    for (int group = 0; group < groups; group++) begin
      hl_req       = 1'b1;
      hl_req_ctx   = ctx;
      hl_req_group = group;
      hl_req_en    = ($urandom_range(0, 3) == 0) ? HARQ_MACROS'($urandom()) : '1;
      for (int m = 0; m < HARQ_MACROS; m++) begin
        for (int i = 0; i < HARQ_ROW_W / 32; i++) begin
          hl_req_data[m][32*i+:32] = $urandom();
        end
      end
      cycle();
    end
  endtask

  // Read every word of one context while draining every bank of the other
  task automatic check_all(input logic ctx);
    for (int bank = 0; bank < MAX_COLS; bank++) begin
      for (int word = 0; word < words(); word += 2) begin
        lr_req     = 2'b11;
        lr_req_ctx = ctx;
        for (int port = 0; port < 2; port++) begin
          lr_req_bank[port] = bank;
          lr_req_word[port] = word + port;
        end
        if (word == 0) begin
          dr_req      = 1'b1;
          dr_req_ctx  = ~ctx;
          dr_req_bank = bank;
        end
        cycle();
      end
    end
  endtask

  // Decode reads and write-backs of every shift and group on one context.
  // A read and a write of one cycle use disjoint columns, as the scoreboard
  // guarantees, and an echo read returns the previous cycle's write.
  task automatic sweep(input int z, input logic ctx);
    int                    groups;
    int                    total;
    int                    rd_step;
    int                    wb_step;
    int                    mode;
    bit                    last_wb;
    bit                    rd_cov     [MAX_Z][MAX_GROUPS_Z];
    bit                    wb_cov     [MAX_Z][MAX_GROUPS_Z];
    bit                    cov_ok;
    cnu_app4_t [LANES-1:0] echo_vals;
    bit                    echo_check;

    groups     = z / LANES;
    total      = z * groups;
    rd_step    = 0;
    wb_step    = 0;
    last_wb    = 1'b0;
    echo_check = 1'b0;
    for (int s = 0; s < MAX_Z; s++) begin
      for (int g = 0; g < MAX_GROUPS_Z; g++) begin
        rd_cov[s][g] = 1'b0;
        wb_cov[s][g] = 1'b0;
      end
    end

    while (rd_step < total || wb_step < total) begin
      mode = $urandom_range(0, 9);
      if (rd_step >= total) begin
        mode = 1;
      end else if (wb_step >= total && mode != 0) begin
        mode = 0;
      end

      if (mode == 9 && last_wb) begin
        // Echo the previous write
        rd_req     = 1'b1;
        rd_ctx     = ctx;
        rd_z       = wb_z;
        rd_r0      = wb_r0;
        rd_shift   = wb_shift;
        rd_coef    = wb_coef;
        rd_col_en  = wb_col_en;
        echo_vals  = wb_vals;
        echo_check = 1'b1;
      end else begin
        if (mode == 0 || mode >= 4) begin
          rd_req = 1'b1;
          rd_ctx = ctx;
          rd_z   = z;
          rd_r0  = (rd_step % groups) * LANES;
          for (int col = 0; col < MAX_COLS; col++) begin
            rd_shift[col] = (rd_step / groups + col) % z;
          end
          rand_coefs(rd_coef);
          rd_col_en = rand_col_en();
          for (int col = 0; col < MAX_COLS; col++) begin
            if (rd_col_en[col]) begin
              rd_cov[rd_shift[col]][rd_step%groups] = 1'b1;
            end
          end
          rd_step++;
        end
        if (mode >= 1 && mode <= 8 && wb_step < total) begin
          wb_req = 1'b1;
          wb_ctx = ctx;
          wb_z   = z;
          wb_r0  = ((wb_step + groups / 2) % groups) * LANES;
          for (int col = 0; col < MAX_COLS; col++) begin
            wb_shift[col] = (wb_step / groups + 5 * col + 1) % z;
          end
          rand_coefs(wb_coef);
          wb_col_en = rand_col_en();
          if (rd_req) begin
            wb_col_en &= ~rd_col_en;
          end
          rand_wb_vals();
          for (int col = 0; col < MAX_COLS; col++) begin
            if (wb_col_en[col]) begin
              wb_cov[wb_shift[col]][(wb_step+groups/2)%groups] = 1'b1;
            end
          end
          wb_step++;
        end
      end
      last_wb = wb_req;

      rand_side_traffic(~ctx);
      cycle();

      // The reference must return an echoed write unchanged
      if (echo_check) begin
        bit ok;
        ok = 1'b1;
        for (int lane = 0; lane < LANES; lane++) begin
          for (int col = 0; col < MAX_COLS; col++) begin
            if (rd_pend_en[0][col]
                && rd_pend_exp[0][lane][col] !== {echo_vals[lane][col][31:8], 6'd0,
                                                  echo_vals[lane][col][1:0]}) begin
              ok = 1'b0;
            end
          end
        end
        result(ok, "reference echo");
        echo_check = 1'b0;
      end
    end

    // Every shift of every group was read and written in some column
    cov_ok = 1'b1;
    for (int s = 0; s < z; s++) begin
      for (int g = 0; g < groups; g++) begin
        if (!rd_cov[s][g] || !wb_cov[s][g]) begin
          cov_ok = 1'b0;
        end
      end
    end
    result(cov_ok, $sformatf("shift coverage z %0d", z));
  endtask

  // GF(32) beats of every shift and group on one context. Each group is
  // read and written as four beats, and a read and a write of one cycle use
  // disjoint columns. An echo read returns the previous cycle's beat write.
  task automatic sweep32(input int z, input logic ctx);
    int                     groups;
    int                     total;
    int                     rd_step;
    int                     wb_step;
    int                     mode;
    bit                     last_wb;
    bit                     rd_cov     [MAX_Z32][GROUPS32][BEATS32];
    bit                     wb_cov     [MAX_Z32][GROUPS32][BEATS32];
    bit                     cov_ok;
    bit                     echo_check;
    int                     echo_beat;
    cnu_app32_t [LANES-1:0] echo_vals;

    groups     = z / LANES;
    total      = z * groups * BEATS32;
    rd_step    = 0;
    wb_step    = 0;
    last_wb    = 1'b0;
    echo_check = 1'b0;
    echo_beat  = 0;
    for (int sh = 0; sh < MAX_Z32; sh++) begin
      for (int g = 0; g < GROUPS32; g++) begin
        for (int b = 0; b < BEATS32; b++) begin
          rd_cov[sh][g][b] = 1'b0;
          wb_cov[sh][g][b] = 1'b0;
        end
      end
    end

    while (rd_step < total || wb_step < total) begin
      mode = $urandom_range(0, 9);
      if (rd_step >= total) begin
        mode = 1;
      end else if (wb_step >= total && mode != 0) begin
        mode = 0;
      end

      if (mode == 9 && last_wb) begin
        rd32_req   = 1'b1;
        rd32_beat  = wb32_beat;
        rd_ctx     = ctx;
        rd_z       = wb_z;
        rd_r0      = wb_r0;
        rd_shift   = wb_shift;
        rd_coef32  = wb_coef32;
        rd_col_en  = wb_col_en;
        echo_vals  = wb32_vals;
        echo_beat  = wb32_beat;
        echo_check = 1'b1;
      end else begin
        if (mode == 0 || mode >= 4) begin
          int step;
          step      = rd_step / BEATS32;
          rd32_req  = 1'b1;
          rd32_beat = rd_step % BEATS32;
          rd_ctx    = ctx;
          rd_z      = z;
          rd_r0     = (step % groups) * LANES;
          for (int col = 0; col < MAX_COLS; col++) begin
            rd_shift[col] = (step / groups + col) % z;
          end
          rand_coefs32(rd_coef32);
          rd_col_en = rand_col_en();
          for (int k = 0; k < COLS32; k++) begin
            int col;
            col = rd32_beat * COLS32 + k;
            if (rd_col_en[col]) begin
              rd_cov[rd_shift[col]][step%groups][rd32_beat] = 1'b1;
            end
          end
          rd_step++;
        end
        if (mode >= 1 && mode <= 8 && wb_step < total) begin
          int step;
          step      = wb_step / BEATS32;
          wb32_req  = 1'b1;
          wb32_beat = wb_step % BEATS32;
          wb_ctx    = ctx;
          wb_z      = z;
          wb_r0     = ((step + groups / 2) % groups) * LANES;
          for (int col = 0; col < MAX_COLS; col++) begin
            wb_shift[col] = (step / groups + 5 * col + 1) % z;
          end
          rand_coefs32(wb_coef32);
          wb_col_en = rand_col_en();
          if (rd32_req && rd32_beat == wb32_beat) begin
            wb_col_en &= ~rd_col_en;
          end
          rand_wb32_vals();
          for (int k = 0; k < COLS32; k++) begin
            int col;
            col = wb32_beat * COLS32 + k;
            if (wb_col_en[col]) begin
              wb_cov[wb_shift[col]][(step+groups/2)%groups][wb32_beat] = 1'b1;
            end
          end
          wb_step++;
        end
      end
      last_wb = wb32_req;

      rand_side_traffic(~ctx);
      cycle();

      // GF(32) symbols are stored as written, so an echoed beat returns
      // unchanged
      if (echo_check) begin
        bit ok;
        ok = 1'b1;
        for (int lane = 0; lane < LANES; lane++) begin
          for (int k = 0; k < COLS32; k++) begin
            if (rd32_pend_en[0][k] && rd32_pend_exp[0][lane][k] !== echo_vals[lane][k]) begin
              ok = 1'b0;
            end
          end
        end
        result(ok, "GF(32) reference echo");
        echo_check = 1'b0;
      end
    end

    cov_ok = 1'b1;
    for (int sh = 0; sh < z; sh++) begin
      for (int g = 0; g < groups; g++) begin
        for (int b = 0; b < BEATS32; b++) begin
          if (!rd_cov[sh][g][b] || !wb_cov[sh][g][b]) begin
            cov_ok = 1'b0;
          end
        end
      end
    end
    result(cov_ok, $sformatf("GF(32) shift coverage z %0d", z));
  endtask

  // ===========================================================================
  // Test
  // ===========================================================================

  initial begin
    passed      = 0;
    failed      = 0;
    prints      = 0;
    wrap_reads  = 0;
    wrap_writes = 0;
    for (int i = 0; i < 3; i++) begin
      rd_pend[i] = 1'b0;
    end
    for (int i = 0; i < APP_RD_LAT32; i++) begin
      rd32_pend[i] = 1'b0;
    end
    q32_mode      = 1'b0;
    wrap_reads32  = 0;
    wrap_writes32 = 0;
    wb32_vals     = '0;
    rd32_beat     = 0;
    wb32_beat     = 0;
    for (int i = 0; i < LR_RD_LAT; i++) begin
      lr_pend[i] = '0;
    end
    for (int i = 0; i < DR_RD_LAT; i++) begin
      dr_pend[i] = 1'b0;
    end
    clear_req();
    ld_req_ctx   = 1'b0;
    lr_req_ctx   = 1'b0;
    dr_req_ctx   = 1'b0;
    dr_req_bank  = 0;
    hl_req_ctx   = 1'b0;
    hl_req_group = 0;
    hl_req_en    = '0;
    hl_req_data  = '0;
    for (int port = 0; port < 2; port++) begin
      ld_req_bank[port] = 0;
      ld_req_word[port] = 0;
      lr_req_bank[port] = 0;
      lr_req_word[port] = 0;
    end
    ld_req_en   = '0;
    ld_req_data = '0;
    wb_vals     = '0;

    // Reset falls after time zero so that the tiles' reset registers see it
    #0.5 rst_n = 1'b0;
    repeat (4) cycle();
    rst_n = 1'b1;
    repeat (2) cycle();

    for (int zi = 0; zi < NUM_Z; zi++) begin
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        fill_all();
        sweep(Z_SET[zi], 1'(ctx));
        repeat (3) cycle();
        check_all(1'b0);
        check_all(1'b1);
        repeat (2) cycle();
      end
    end

    $display("wrapping reads %0d, wrapping writes %0d, SYM_W %0d", wrap_reads, wrap_writes, SYM_W);
    if (wrap_reads == 0 || wrap_writes == 0) begin
      failed++;
      $display("FAIL: no wrapping access");
    end

    // GF(32) after GF(4), then GF(4) again on the same arrays
    if (HAS_GF32) begin
      q32_mode = 1'b1;
      for (int zi = 0; zi < NUM_Z32; zi++) begin
        for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
          fill_all();
          sweep32(Z32_SET[zi], 1'(ctx));
          repeat (4) cycle();
          check_all(1'b0);
          check_all(1'b1);
          repeat (2) cycle();
        end
      end
      $display("GF(32) wrapping reads %0d, wrapping writes %0d", wrap_reads32, wrap_writes32);
      if (wrap_reads32 == 0 || wrap_writes32 == 0) begin
        failed++;
        $display("FAIL: no GF(32) wrapping access");
      end

      // Process loads, each context decoded from the cycle after its last
      // load
      if (HAS_HARQ) begin
        hl_fill(1'b1);
        hl_fill(1'b0);
        sweep32(Z32_SET[NUM_Z32-1], 1'b0);
        repeat (4) cycle();
        check_all(1'b0);
        check_all(1'b1);
      end

      q32_mode = 1'b0;
      fill_all();
      sweep(Z_SET[0], 1'b1);
      repeat (3) cycle();
      check_all(1'b0);
      check_all(1'b1);

      if (HAS_HARQ) begin
        hl_fill(1'b0);
        hl_fill(1'b1);
        sweep(Z_SET[NUM_Z-1], 1'b1);
        repeat (3) cycle();
        check_all(1'b0);
        check_all(1'b1);
      end
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $error("qmem unit test failed");
    end
    $finish;
  end

  // ===========================================================================
  // Cycle process
  // ===========================================================================

  // Declared after the test, so that the simulator seeds the test as before.
  // The process takes over the test's random state and hands it back, so
  // that the simulator draws the same values as when the test did this work.
  // Every process draws from one generator in Verilator, which skips this.

  // Check what is due, drive the requests, record expectations from the
  // reference as it stands, then apply this cycle's writes to it
  always @(negedge clk) begin
    if (cycle_req) begin
`ifndef VERILATOR
      process::self().set_randstate(cycle_state);
`endif
      check_due();
      drive_and_expect();
      clear_req();
`ifndef VERILATOR
      cycle_state = process::self().get_randstate();
`endif
      cycle_req = 1'b0;
      ->cycle_done;
    end
  end

endmodule
