// =============================================================================
// tb_llrin.sv : intake rate recovery and output packing testbench
// =============================================================================

module tb;
  import erw_pkg::*;

  localparam int NBANK = MAX_COLS;
  localparam int NWORD = BANK_WORDS;
  localparam logic [SYM4_W-1:0] SENTINEL = 32'hA5C3_5A3C;
  localparam logic [SYM4_W-1:0] SURE = 32'hFFFF_FF00;
  localparam int TAIL_MAX = 32;

  // ===========================================================================
  // Clock, reset, design under test
  // ===========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #1 clk = ~clk;

  // Cycle watchdog: a run that stalls fails here instead of at a wall clock
  longint unsigned cycles = 0;
  longint unsigned watchdog = 5_000_000;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles == watchdog) begin
      $fatal(1, "watchdog: no end after %0d cycles", watchdog);
    end
  end

  logic                                              s_tvalid = 1'b0;
  logic                                              s_tready;
  logic      [LLR_DATA_W-1:0]                        s_tdata = '0;
  logic      [   TUSER_W-1:0]                        s_tuser = '0;
  logic                                              s_tlast = 1'b0;
  logic                                              head_valid;
  logic      [    SLOT_W-1:0]                        head_slot;
  logic      [     SEQ_W-1:0]                        head_seq;
  logic                                              act_valid = 1'b0;
  frm_act_t                                          act = '0;
  logic                                              frm_last;
  logic      [     LAT_W-1:0]                        frm_last_lat;
  logic                                              done_valid;
  frm_done_t                                         done;
  logic      [           1:0]                        dut_ld_valid;
  logic                                              dut_ld_ctx;
  logic                                              dut_ld_q32;
  logic                                              tb_ld_q32 = 1'b0;
  logic                                              ld_q32;
  logic      [           1:0][ COL_W-1:0]            dut_ld_bank;
  logic      [           1:0][WORD_W-1:0]            dut_ld_word;
  logic      [           1:0][ LANES-1:0]            dut_ld_lane_en;
  logic      [           1:0][ LANES-1:0][SYM_W-1:0] dut_ld_data;
  logic                                              tb_ld_sel = 1'b0;
  logic      [           1:0]                        tb_ld_valid = '0;
  logic                                              tb_ld_ctx = 1'b0;
  logic      [           1:0][ COL_W-1:0]            tb_ld_bank = '0;
  logic      [           1:0][WORD_W-1:0]            tb_ld_word = '0;
  logic      [           1:0][ LANES-1:0][SYM_W-1:0] tb_ld_data = '0;
  logic      [           1:0]                        ld_valid;
  logic                                              ld_ctx;
  logic      [           1:0][ COL_W-1:0]            ld_bank;
  logic      [           1:0][WORD_W-1:0]            ld_word;
  logic      [           1:0][ LANES-1:0]            ld_lane_en;
  logic      [           1:0][ LANES-1:0][SYM_W-1:0] ld_data;
  logic      [           1:0][ LANES-1:0][SYM_W-1:0] model_lr_data;
  logic      [     MAX_Z-1:0][  GF_W-1:0]            model_dr_hd;
  int                                                errors_mon;
  logic      [           1:0]                        lr_valid;
  logic                                              lr_ctx;
  logic      [           1:0][ COL_W-1:0]            lr_bank;
  logic      [           1:0][WORD_W-1:0]            lr_word;
  logic      [           1:0][ LANES-1:0][SYM_W-1:0] lr_data;

  logic                                              cmd_valid = 1'b0;
  logic                                              cmd_ready;
  out_cmd_t                                          cmd = '0;
  logic                                              odone_valid;
  out_done_t                                         odone;
  logic                                              dr_valid;
  logic                                              dr_ctx;
  logic                                              dr_q32;
  logic      [     COL_W-1:0]                        dr_bank;
  logic      [     MAX_Z-1:0][  GF_W-1:0]            dr_hd;
  logic                                              m_tvalid;
  logic                                              m_tready = 1'b0;
  logic      [OUT_DATA_W-1:0]                        m_tdata;
  logic      [   TUSER_W-1:0]                        m_tuser;
  logic                                              m_tlast;

  erw_llrin u_llrin (
    .clk_i           (clk),
    .arst_ni         (rst_n),
    .s_axis_tvalid_i (s_tvalid),
    .s_axis_tready_o (s_tready),
    .s_axis_tdata_i  (s_tdata),
    .s_axis_tuser_i  (s_tuser),
    .s_axis_tlast_i  (s_tlast),
    .frm_head_valid_o(head_valid),
    .frm_slot_o      (head_slot),
    .frm_seq_o       (head_seq),
    .frm_act_valid_i (act_valid),
    .frm_act_i       (act),
    .frm_last_o      (frm_last),
    .frm_last_lat_o  (frm_last_lat),
    .frm_done_valid_o(done_valid),
    .frm_done_o      (done),
    .ld_valid_o      (dut_ld_valid),
    .ld_ctx_o        (dut_ld_ctx),
    .ld_q32_o        (dut_ld_q32),
    .ld_bank_o       (dut_ld_bank),
    .ld_word_o       (dut_ld_word),
    .ld_lane_en_o    (dut_ld_lane_en),
    .ld_data_o       (dut_ld_data),
    .lr_valid_o      (lr_valid),
    .lr_ctx_o        (lr_ctx),
    .lr_bank_o       (lr_bank),
    .lr_word_o       (lr_word),
    .lr_data_i       (lr_data),
    .hw_valid_o      (hw_valid),
    .hw_ready_i      (hw_ready),
    .hw_proc_o       (hw_proc),
    .hw_q32_o        (hw_q32),
    .hw_row_o        (hw_row),
    .hw_lane_en_o    (hw_lane_en),
    .hw_add_o        (hw_add),
    .hw_data_o       (hw_data),
    .hc_valid_i      (hc_valid),
    .hc_lane_en_i    (hc_lane_en),
    .hc_data_i       (hc_data),
    .enc_start_o     (),
    .enc_valid_o     (),
    .enc_ready_i     (1'b0),
    .enc_data_o      (),
    .enc_last_o      (),
    .enc_done_i      (1'b0),
    .enc_len_err_i   (1'b0)
  );

  // Frames of this test never combine, so the process buffers pass every
  // row through to the context a few cycles later
  logic [       1:0]                  hw_valid;
  logic [       1:0]                  hw_ready;
  logic [PROC_W-1:0]                  hw_proc;
  logic                               hw_q32;
  logic [       1:0][HARQ_ROW_AW-1:0] hw_row;
  logic [       1:0][      LANES-1:0] hw_lane_en;
  logic [       1:0][      LANES-1:0] hw_add;
  logic [       1:0][ HARQ_ROW_W-1:0] hw_data;
  logic [       1:0]                  hc_valid;
  logic [       1:0][      LANES-1:0] hc_lane_en;
  logic [       1:0][ HARQ_ROW_W-1:0] hc_data;

  if (HAS_HARQ) begin : g_harq
    erw_harq u_harq (
      .clk_i      (clk),
      .arst_ni    (rst_n),
      .w_valid_i  (hw_valid),
      .w_ready_o  (hw_ready),
      .w_proc_i   (hw_proc),
      .w_q32_i    (hw_q32),
      .w_row_i    (hw_row),
      .w_lane_en_i(hw_lane_en),
      .w_add_i    (hw_add),
      .w_data_i   (hw_data),
      .c_valid_o  (hc_valid),
      .c_row_o    (),
      .c_lane_en_o(hc_lane_en),
      .c_data_o   (hc_data),
      .ld_start_i (1'b0),
      .ld_proc_i  ('0),
      .ld_rows_i  ('0),
      .ld_busy_o  (),
      .ld_done_o  (),
      .hl_valid_o (),
      .hl_row_o   (),
      .hl_row_en_o(),
      .hl_data_o  (),
      .frm_end_i  (1'b0),
      .frm_proc_i ('0),
      .frm_ok_i   (1'b0),
      .frm_q32_i  (1'b0),
      .frm_z_i    ('0),
      .frm_n_i    ('0),
      .clear_i    ('0),
      .valid_o    (),
      .q32_o      (),
      .z_o        (),
      .n_o        ()
    );
  end else begin : g_no_harq
    assign hw_ready   = '0;
    assign hc_valid   = '0;
    assign hc_lane_en = '0;
    assign hc_data    = '0;
  end

  erw_out u_out (
    .clk_i           (clk),
    .arst_ni         (rst_n),
    .out_cmd_valid_i (cmd_valid),
    .out_cmd_ready_o (cmd_ready),
    .out_cmd_i       (cmd),
    .out_done_valid_o(odone_valid),
    .out_done_o      (odone),
    .dr_valid_o      (dr_valid),
    .dr_ctx_o        (dr_ctx),
    .dr_q32_o        (dr_q32),
    .dr_bank_o       (dr_bank),
    .dr_hd_i         (dr_hd),
    .m_axis_tvalid_o (m_tvalid),
    .m_axis_tready_i (m_tready),
    .m_axis_tdata_o  (m_tdata),
    .m_axis_tuser_o  (m_tuser),
    .m_axis_tlast_o  (m_tlast),
    .enc_valid_i     (1'b0),
    .enc_ready_o     (),
    .enc_data_i      ('0),
    .enc_last_i      (1'b0)
  );

  // ===========================================================================
  // Context memory model
  // ===========================================================================

  // The testbench loads whole contexts for the output cases through the same port
  assign ld_valid   = tb_ld_sel ? tb_ld_valid : dut_ld_valid;
  assign ld_ctx     = tb_ld_sel ? tb_ld_ctx : dut_ld_ctx;
  assign ld_q32     = tb_ld_sel ? tb_ld_q32 : dut_ld_q32;
  assign ld_bank    = tb_ld_sel ? tb_ld_bank : dut_ld_bank;
  assign ld_word    = tb_ld_sel ? tb_ld_word : dut_ld_word;
  assign ld_lane_en = tb_ld_sel ? '1 : dut_ld_lane_en;
  assign ld_data    = tb_ld_sel ? tb_ld_data : dut_ld_data;

  // Mode of the frame or readout in progress
  bit q32_p = 1'b0;

  // Lanes that the frame has not written yet hold the fill value only in the
  // model. The intake can read such a word for its other lanes while the
  // first write of these lanes is still on its way, so they are left out.
  function automatic bit lr_match(input logic [LANES-1:0][SYM_W-1:0] got,
                                  input logic [LANES-1:0][SYM_W-1:0] want);
    bit ok = 1'b1;
    for (int l = 0; l < LANES; l++) begin
      if (q32_p ? want[l] === SYM_W'({8{SENTINEL}}) : want[l][SYM4_W-1:0] === SENTINEL) continue;
      if (q32_p) ok &= got[l] === want[l];
      else ok &= got[l][SYM4_W-1:0] === want[l][SYM4_W-1:0];
    end
    return ok;
  endfunction

`ifdef TB_QMEM
  // Real APP memory; the model runs beside it and checks every read
  dec_issue_t             iss = '0;
  dec_wb_t                wb = '0;
  cnu_app4_t  [LANES-1:0] app_rd;
  cnu_app4_t  [LANES-1:0] wb_app = '0;
  cnu_app32_t [LANES-1:0] app_rd32;
  cnu_app32_t [LANES-1:0] wb_app32 = '0;
  logic                   dr_valid_q;

  erw_qmem u_qmem (
    .clk_i       (clk),
    .arst_ni     (rst_n),
    .iss_i       (iss),
    .rd_app_o    (app_rd),
    .wb_i        (wb),
    .wb_app_i    (wb_app),
    .rd_app32_o  (app_rd32),
    .wb_app32_i  (wb_app32),
    .ld_valid_i  (ld_valid),
    .ld_ctx_i    (ld_ctx),
    .ld_q32_i    (ld_q32),
    .ld_bank_i   (ld_bank),
    .ld_word_i   (ld_word),
    .ld_lane_en_i(ld_lane_en),
    .ld_data_i   (ld_data),
    .hl_valid_i  (1'b0),
    .hl_ctx_i    (1'b0),
    .hl_q32_i    (1'b0),
    .hl_group_i  ('0),
    .hl_row_en_i ('0),
    .hl_data_i   ('0),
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

  logic [LR_RD_LAT-1:0][1:0] lr_valid_pipe = '0;
  logic [          1:0]      lr_valid_q;
  logic [DR_RD_LAT-1:0]      dr_valid_pipe = '0;

  assign lr_valid_q = lr_valid_pipe[LR_RD_LAT-1];
  assign dr_valid_q = dr_valid_pipe[DR_RD_LAT-1];

  always @(posedge clk) begin
    lr_valid_pipe <= {lr_valid_pipe, lr_valid};
    dr_valid_pipe <= {dr_valid_pipe, dr_valid};
    for (int p = 0; p < 2; p++) begin
      if (rst_n && lr_valid_q[p] && !lr_match(lr_data[p], model_lr_data[p])) begin
        $display("ERROR: memory read port %0d returned other data than the model", p);
        errors_mon++;
      end
    end
    if (rst_n && dr_valid_q && !dr_match(dr_hd, model_dr_hd)) begin
      $display("ERROR: memory drain returned other decisions than the model");
      errors_mon++;
    end
  end
`else
  assign lr_data = model_lr_data;
  assign dr_hd   = model_dr_hd;
`endif

  function automatic bit dr_match(input logic [MAX_Z-1:0][GF_W-1:0] got,
                                  input logic [MAX_Z-1:0][GF_W-1:0] want);
    return q32_p ? got[MAX_Z32-1:0] === want[MAX_Z32-1:0] : got === want;
  endfunction

  // Load writes reach the model one edge after the port, as in the memory, and
  // reads return the word LR_RD_LAT cycles later
  localparam int NWORD32 = MAX_Z32 / LANES;
  logic [ SYM4_W-1:0]                        mem             [  NUM_CTX] [NBANK][  NWORD][LANES];
  logic [SYM32_W-1:0]                        mem32           [  NUM_CTX] [NBANK][NWORD32][LANES];
  int                                        writes_seen;
  bit                                        no_write_window;

  logic [        1:0]                        ldq_valid = '0;
  bit                                        ldq_q32;
  logic                                      ldq_ctx;
  logic [        1:0][ COL_W-1:0]            ldq_bank;
  logic [        1:0][WORD_W-1:0]            ldq_word;
  logic [        1:0][ LANES-1:0]            ldq_lane_en;
  logic [        1:0][ LANES-1:0][SYM_W-1:0] ldq_data;

  // Read words on their way to the port
  logic [        1:0][ LANES-1:0][SYM_W-1:0] lr_pipe         [LR_RD_LAT];

  assign model_lr_data = lr_pipe[LR_RD_LAT-1];

  // Hard decisions on their way to the port
  logic [MAX_Z-1:0][GF_W-1:0] dr_pipe[DR_RD_LAT];

  assign model_dr_hd = dr_pipe[DR_RD_LAT-1];

  always @(posedge clk) begin
    for (int p = 0; p < 2; p++) begin
      for (int l = 0; l < LANES; l++) begin
        lr_pipe[0][p][l] <= '0;
        if (lr_valid[p] && q32_p) begin
          lr_pipe[0][p][l] <= SYM_W'(mem32[lr_ctx][lr_bank[p]][lr_word[p]%NWORD32][l]);
        end else if (lr_valid[p]) begin
          lr_pipe[0][p][l] <= SYM_W'(mem[lr_ctx][lr_bank[p]][lr_word[p]][l]);
        end
      end
    end
    for (int d = 1; d < LR_RD_LAT; d++) begin
      lr_pipe[d] <= lr_pipe[d-1];
    end
    for (int i = 0; i < MAX_Z; i++) begin
      dr_pipe[0][i] <= q32_p ? mem32[dr_ctx][dr_bank][(i/LANES)%NWORD32][i%LANES][GF_W-1:0]
                             : mem[dr_ctx][dr_bank][i/LANES][i%LANES][GF_W-1:0];
    end
    for (int d = 1; d < DR_RD_LAT; d++) begin
      dr_pipe[d] <= dr_pipe[d-1];
    end
    if (rst_n) begin
      for (int p = 0; p < 2; p++) begin
        if (ld_valid[p]) begin
          writes_seen++;
          if (no_write_window) begin
            $display("ERROR: write while no frame is being loaded");
            errors_mon++;
          end
          if (ld_q32 !== q32_p) begin
            $display("ERROR: load write of the wrong field size");
            errors_mon++;
          end else if (int'(ld_word[p]) >= (q32_p ? NWORD32 : NWORD)) begin
            $display("ERROR: word %0d out of range", ld_word[p]);
            errors_mon++;
          end else if (!q32_p) begin
            for (int l = 0; l < LANES; l++) begin
              if (ld_lane_en[p][l] && ld_data[p][l] >> SYM4_W != '0) begin
                $display("ERROR: upper slot bits set");
                errors_mon++;
              end
            end
          end
        end
      end
    end

    // The memory registers each load write once before its cells
    for (int p = 0; p < 2; p++) begin
      if (ldq_valid[p] && ldq_q32) begin
        for (int l = 0; l < LANES; l++) begin
          if (ldq_lane_en[p][l]) mem32[ldq_ctx][ldq_bank[p]][ldq_word[p]][l] <= ldq_data[p][l];
        end
      end else if (ldq_valid[p]) begin
        for (int l = 0; l < LANES; l++) begin
          if (ldq_lane_en[p][l]) begin
            mem[ldq_ctx][ldq_bank[p]][ldq_word[p]][l] <= ldq_data[p][l][SYM4_W-1:0];
          end
        end
      end
    end
    ldq_valid <= '0;
    if (rst_n) begin
      for (int p = 0; p < 2; p++) begin
        ldq_valid[p] <= ld_valid[p] && ld_q32 === q32_p &&
                        int'(ld_word[p]) < (q32_p ? NWORD32 : NWORD);
      end
    end
    ldq_q32     <= q32_p;
    ldq_ctx     <= ld_ctx;
    ldq_bank    <= ld_bank;
    ldq_word    <= ld_word;
    ldq_lane_en <= ld_lane_en;
    ldq_data    <= ld_data;
  end


  // ===========================================================================
  // Frame parameters and reference of the rate recovery
  // ===========================================================================

  int z_p, nb_p, mb_p, s_p, p_p, k0_p, e_p, n_p, km_p, l_p;
  logic              ctx_p;
  logic [SLOT_W-1:0] slot_p;
  logic [ SEQ_W-1:0] seq_p;
  bit                drop_p;
  int                slot_force = -1;
  logic [SYM4_W-1:0] frame           [ E_MAX];
  logic [SYM4_W-1:0] expect_sym      [MAX_N4];
  bit                fill_pos        [MAX_N4];
  int                fill_total;

  function automatic logic [SYM4_W-1:0] norm(logic [SYM4_W-1:0] v);
    int                m = 255;
    logic [SYM4_W-1:0] r;
    for (int a = 0; a < 4; a++) if (int'(v[8*a+:8]) < m) m = int'(v[8*a+:8]);
    for (int a = 0; a < 4; a++) r[8*a+:8] = 8'(int'(v[8*a+:8]) - m);
    return r;
  endfunction

  function automatic logic [SYM4_W-1:0] pack(logic [SYM4_W-1:0] c);
    int                z = -1;
    logic [SYM4_W-1:0] r;
    for (int a = 3; a >= 0; a--) if (c[8*a+:8] == 8'd0) z = a;
    r      = '0;
    r[7:0] = 8'(z);
    for (int e = 1; e < 4; e++) r[8*e+:8] = c[8*(z^e)+:8];
    return r;
  endfunction

  task automatic reference();
    logic [SYM4_W-1:0] acc [MAX_N4];
    bit                have[MAX_N4];
    for (int n = 0; n < n_p; n++) have[n] = 0;
    for (int f = 0; f < e_p; f++) begin
      int                b = (k0_p + f) % l_p;
      int                n = (p_p + b < km_p - s_p) ? p_p + b : p_p + b + s_p;
      logic [SYM4_W-1:0] v = norm(frame[f]);
      if (!have[n]) begin
        acc[n] = v;
      end else begin
        int sum         [4];
        int m = 1 << 20;
        for (int a = 0; a < 4; a++) begin
          sum[a] = int'(acc[n][8*a+:8]) + int'(v[8*a+:8]);
          if (sum[a] < m) m = sum[a];
        end
        for (int a = 0; a < 4; a++) acc[n][8*a+:8] = 8'((sum[a] - m > 255) ? 255 : sum[a] - m);
      end
      have[n] = 1;
    end
    fill_total = 0;
    for (int n = 0; n < n_p; n++) begin
      fill_pos[n] = n < p_p || (n >= km_p - s_p && n < km_p) || !have[n];
      if (fill_pos[n]) fill_total++;
      if (n < p_p) expect_sym[n] = '0;
      else if (n >= km_p - s_p && n < km_p) expect_sym[n] = SURE;
      else if (!have[n]) expect_sym[n] = '0;
      else expect_sym[n] = pack(acc[n]);
    end
  endtask

  task automatic mem_fill(logic [SYM4_W-1:0] value);
    for (int c = 0; c < NUM_CTX; c++)
      for (int b = 0; b < NBANK; b++)
        for (int w = 0; w < NWORD; w++) for (int l = 0; l < LANES; l++) mem[c][b][w][l] = value;
  endtask

  function automatic int mem_check();
    int bad = 0;
    for (int c = 0; c < NUM_CTX; c++)
    for (int b = 0; b < NBANK; b++)
    for (int w = 0; w < NWORD; w++)
    for (int l = 0; l < LANES; l++) begin
      int                n = b * z_p + 8 * w + l;
      logic [SYM4_W-1:0] want;
      want = (c == int'(ctx_p) && b < nb_p && 8 * w < z_p) ? expect_sym[n] : SENTINEL;
      if (mem[c][b][w][l] !== want) begin
        if (bad < 4)
          $display(
            "  mismatch ctx %0d n %0d (bank %0d word %0d lane %0d): got %h want %h",
            c,
            n,
            b,
            w,
            l,
            mem[c][b][w][l],
            want
          );
        bad++;
      end
    end
    return bad;
  endfunction

  // ===========================================================================
  // Job side: answers every frame head
  // ===========================================================================

  int act_delay_max = 4;
  int act_delay_fixed = -1;
  int stall_cycles = 0;
  int head_errors;

  initial begin
    forever begin
      @(posedge clk);
      if (rst_n && head_valid) begin
        if (head_slot !== slot_p || head_seq !== seq_p) begin
          $display("ERROR: head slot/seq %0d/%0d, want %0d/%0d", head_slot, head_seq, slot_p,
                   seq_p);
          head_errors++;
        end
        repeat (act_delay_fixed >= 0 ? act_delay_fixed : $urandom_range(
          act_delay_max
        )) begin
          @(posedge clk);
        end
        @(negedge clk);
        act_valid   = 1'b1;
        act.act     = drop_p ? FRM_DROP : FRM_ACCEPT;
        act.ctx     = ctx_p;
        act.hdr.q32 = q32_p;
        act.hdr.z   = Z_W'(z_p);
        act.hdr.nb  = 6'(nb_p);
        act.hdr.mb  = ROW_W'(mb_p);
        act.e       = E_W'(e_p);
        act.k0      = 16'(k0_p);
        act.s       = 16'(s_p);
        act.p       = 16'(p_p);
        @(negedge clk);
        act_valid = 1'b0;
        act       = '0;
      end
    end
  end

  int        last_pulses;
  int        dones;
  frm_done_t done_seen;
  int        done_cycle;
  int        cycle;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && frm_last) last_pulses <= last_pulses + 1;
    if (rst_n && done_valid) begin
      dones      <= dones + 1;
      done_seen  <= done;
      done_cycle <= cycle;
    end
  end

  // ===========================================================================
  // Latency of the last beat
  // ===========================================================================

  // Every last-beat report must carry the cycles from the port edge that
  // took the beat to the edge that ends the report, held at the top of the
  // count. A preset of the intake's count adds lat_shift cycles of wait.
  localparam logic [LAT_W-1:0] LatMax = '1;

  longint port_last_edge = -1;
  int     port_beats;
  int     port_last_beats;
  longint lat_shift = 0;
  longint lat_want;
  int     lat_reports;
  int     lat_waits;
  int     lat_waits_multi;

  always @(posedge clk) begin
    if (rst_n && frm_last) begin
      lat_want = longint'(cycle) - port_last_edge + lat_shift;
      if (lat_want > longint'(LatMax)) lat_want = longint'(LatMax);
      lat_reports++;
      if (lat_want > 1) lat_waits++;
      if (lat_want > 1 && port_last_beats > 1) lat_waits_multi++;
      if (port_last_edge < 0 || frm_last_lat !== LAT_W'(lat_want)) begin
        $display("ERROR: last beat reported with latency %0d, the port gives %0d", frm_last_lat,
                 lat_want);
        errors_mon++;
      end
    end
    if (!rst_n) begin
      port_beats = 0;
    end else if (s_tvalid && s_tready) begin
      port_beats++;
      if (s_tlast) begin
        port_last_edge  = longint'(cycle);
        port_last_beats = port_beats;
        port_beats      = 0;
      end
    end
  end

  // ===========================================================================
  // Fill writes
  // ===========================================================================

  // Fill writes of the GF(4) frame in progress as they leave the load port.
  // A chunk that does not pass a HARQ process leaves it FILL_LD_LAT cycles
  // after its issue, so the last fill write gives the edge of the last fill
  // issue.
  localparam int FILL_LD_LAT = LR_RD_LAT + 5;

  int     fill_seen;
  longint fill_last_edge;

  always @(posedge clk) begin
    int count;
    count = 0;
    if (rst_n && !tb_ld_sel && !q32_p) begin
      for (int p = 0; p < 2; p++) begin
        for (int l = 0; l < LANES; l++) begin
          int n;
          n = int'(ld_bank[p]) * z_p + 8 * int'(ld_word[p]) + l;
          if (ld_valid[p] && ld_lane_en[p][l] && n < n_p && fill_pos[n]) count++;
        end
      end
    end
    if (count != 0) begin
      fill_seen      <= fill_seen + count;
      fill_last_edge <= longint'(cycle);
    end
  end

  // ===========================================================================
  // Port window and frame head
  // ===========================================================================

  // The port takes beats only from the edge after a head is answered up to
  // the beat with TLAST. Each beat of the frame is kept with the edge at
  // which it was first offered, the fill writes seen by then and the edge
  // that took it. A frame reaches the head at the first edge that samples
  // its first beat valid while the intake is at the head, and the head shows
  // from the next edge.
  bit     port_open;
  longint act_edge;
  longint offer_now;
  int     offer_fill_now;
  longint offer_edge     [$];
  longint take_edge      [$];
  int     offer_fill     [$];
  int     reset_edges;
  bit     at_head;
  longint head_edge;

  always @(posedge clk) begin
    if (!rst_n) begin
      port_open   = 0;
      offer_now   = -1;
      reset_edges = 0;
      at_head     = 0;
      head_edge   = -1;
    end else begin
      if (s_tready && !port_open) begin
        $display("ERROR: port ready with no frame answered");
        errors_mon++;
      end
      if (head_valid && (head_edge < 0 || longint'(cycle) <= head_edge)) begin
        $display("ERROR: head shown before its frame reached the head");
        errors_mon++;
      end
      if (head_edge >= 0 && longint'(cycle) == head_edge + 1 && !head_valid) begin
        $display("ERROR: head not shown at the edge after its frame reached the head");
        errors_mon++;
      end
      if (act_valid && head_valid) begin
        act_edge  = longint'(cycle);
        port_open = 1;
        at_head   = 0;
        head_edge = -1;
        offer_edge.delete();
        take_edge.delete();
        offer_fill.delete();
      end
      if (s_tvalid && offer_now < 0) begin
        offer_now      = longint'(cycle);
        offer_fill_now = fill_seen;
      end
      if (s_tvalid && s_tready) begin
        offer_edge.push_back(offer_now);
        take_edge.push_back(longint'(cycle));
        offer_fill.push_back(offer_fill_now);
        offer_now = -1;
        if (s_tlast) port_open = 0;
      end
      // The unit's reset ends at the first edge, so a frame can reach the
      // head from the third
      reset_edges++;
      if (done_valid || reset_edges == 3) at_head = 1;
      if (at_head && s_tvalid && head_edge < 0) head_edge = longint'(cycle);
    end
  end

  // The first beat of a frame is taken at the edge after the answer, unless
  // it is the last beat of a decode frame and waits for the fill
  function automatic int first_take_errors(bit drop, int beat_syms);
    bit held = !drop && e_p <= beat_syms;
    if (take_edge.size() == 0) begin
      $display("  no beat taken at the port");
      return 1;
    end
    if (!held && take_edge[0] != act_edge + 1) begin
      $display("  first beat taken %0d edges after the answer", take_edge[0] - act_edge);
      return 1;
    end
    return 0;
  endfunction

  // ===========================================================================
  // Stream driver
  // ===========================================================================

  int                 gap_pct;
  int                 first_beat_cycle;
  int                 last_beat_cycle;

  logic [SYM32_W-1:0] frame32          [E_MAX];

  task automatic send_beats(int beats, int last_at);
    @(negedge clk);
    for (int i = 0; i < beats; i++) begin
      if (gap_pct != 0) begin
        while ($urandom_range(99) < gap_pct) @(negedge clk);
      end
      for (int j = 0; j < SYMS_PER_BEAT4; j++) begin
        s_tdata[j*SYM4_W+:SYM4_W] = (16 * i + j < e_p) ? frame[16*i+j] : $urandom();
      end
      if (q32_p) begin
        for (int j = 0; j < SYMS_PER_BEAT32; j++) begin
          if (2 * i + j < e_p) s_tdata[j*SYM32_W+:SYM32_W] = frame32[2*i+j];
        end
      end
      s_tuser  = {seq_p, slot_p};
      s_tlast  = (i == last_at);
      s_tvalid = 1'b1;
      // Ready is sampled before the edge that takes the beat
      forever begin
        bit ready_now;
        ready_now = s_tready;
        @(posedge clk);
        if (ready_now) break;
        @(negedge clk);
      end
      if (i == 0) first_beat_cycle = cycle;
      last_beat_cycle = cycle;
      @(negedge clk);
      s_tvalid = 1'b0;
      s_tlast  = 1'b0;
    end
  endtask

  task automatic wait_done(int limit);
    int d0 = dones;
    for (int t = 0; t < limit && dones == d0; t++) @(posedge clk);
  endtask

  // ===========================================================================
  // Frame cases
  // ===========================================================================

  int passed;
  int failed;
  bit verbose;

  task automatic pick_code(bit team);
    if (team) begin
      z_p  = 144;
      nb_p = 27;
      mb_p = 3;
    end else begin
      do begin
        z_p  = 8 * $urandom_range(1, 20);
        nb_p = $urandom_range(2, 32);
      end while (z_p * nb_p > MAX_N4);
      mb_p = $urandom_range(1, (nb_p - 1 < 6) ? nb_p - 1 : 6);
    end
    n_p  = nb_p * z_p;
    km_p = (nb_p - mb_p) * z_p;
  endtask

  task automatic pick_rate();
    int mode = $urandom_range(9);
    s_p  = (mode < 4) ? $urandom_range(km_p - 1) : (mode < 6) ? $urandom_range(km_p / 4) : 0;
    p_p  = (mode % 3 == 0) ? $urandom_range(km_p - s_p) : $urandom_range((km_p - s_p) / 8);
    l_p  = n_p - s_p - p_p;
    mode = $urandom_range(7);
    if (mode == 0) k0_p = 0;
    else if (mode == 1 && km_p - s_p - p_p < l_p) k0_p = km_p - s_p - p_p;
    else k0_p = $urandom_range(l_p - 1);
    mode = $urandom_range(9);
    if (mode < 4) e_p = $urandom_range(1, l_p);
    else if (mode < 5) e_p = l_p;
    else if (mode < 8) e_p = $urandom_range(l_p + 1, 2 * l_p + 40);
    else e_p = $urandom_range(l_p + 1, (8 * l_p < E_MAX) ? 8 * l_p : E_MAX);
    if (e_p > E_MAX) e_p = E_MAX;
  endtask

  // Runs one frame; beats_delta moves TLAST off the expected beat. A case
  // that makes the last beat wait gives the range its latency must reach.
  task automatic run_frame(string name, int beats_delta, bit drop, longint lat_low = 0,
                           longint lat_high = -1);
    int beats = (e_p + 15) / 16;
    int sent = beats + beats_delta;
    int bad = 0;
    int l0 = last_pulses;
    int d0 = dones;
    drop_p = drop;
    ctx_p  = 1'($urandom());
    slot_p = (slot_force < 0) ? SLOT_W'($urandom()) : SLOT_W'(slot_force);
    seq_p  = SEQ_W'($urandom());
    for (int f = 0; f < e_p; f++) frame[f] = $urandom();
    if (verbose)
      $display(
        "%s: Z %0d nb %0d mb %0d S %0d P %0d k0 %0d E %0d L %0d",
        name,
        z_p,
        nb_p,
        mb_p,
        s_p,
        p_p,
        k0_p,
        e_p,
        l_p
      );
    reference();
    mem_fill(SENTINEL);
    fill_seen       = 0;
    fill_last_edge  = -1;
    no_write_window = drop;
    send_beats(sent, sent - 1);
    wait_done(20000 + (act_delay_fixed > 0 ? act_delay_fixed : 0) + stall_cycles);
    @(posedge clk);
    if (dones != d0 + 1) begin
      $display("  no frame done");
      bad++;
    end else begin
      if (done_seen.dropped !== drop || done_seen.len_err !== (beats_delta != 0 && !drop) ||
          done_seen.ctx !== ctx_p) begin
        $display("  done fields ctx %0d dropped %0d len_err %0d", done_seen.ctx, done_seen.dropped,
                 done_seen.len_err);
        bad++;
      end
    end
    if (last_pulses != l0 + (drop ? 0 : 1)) begin
      $display("  %0d last pulses", last_pulses - l0);
      bad++;
    end
    if (!drop && beats_delta == 0) bad += mem_check();
    bad += first_take_errors(drop, SYMS_PER_BEAT4);
    if (lat_want < lat_low || (lat_high >= 0 && lat_want > lat_high)) begin
      $display("  last beat reported %0d cycles after the port, outside %0d to %0d", lat_want,
               lat_low, lat_high);
      bad++;
    end
    no_write_window = 0;
    if (bad != 0 || head_errors != 0 || errors_mon != 0) begin
      $display("FAIL %s: Z %0d nb %0d mb %0d S %0d P %0d k0 %0d E %0d L %0d", name, z_p, nb_p,
               mb_p, s_p, p_p, k0_p, e_p, l_p);
      failed++;
      head_errors = 0;
      errors_mon  = 0;
    end else begin
      passed++;
    end
  endtask

  // ===========================================================================
  // GF(32) frames against vectors from the rate recovery model
  // ===========================================================================

  localparam logic [SYM32_W-1:0] SENTINEL32 = {8{SENTINEL}};

  logic [SYM32_W-1:0] expect32[MAX_N32];

  function automatic int mem32_check();
    int bad = 0;
    for (int c = 0; c < NUM_CTX; c++)
    for (int b = 0; b < NBANK; b++)
    for (int w = 0; w < NWORD32; w++)
    for (int l = 0; l < LANES; l++) begin
      int                 n = b * z_p + 8 * w + l;
      logic [SYM32_W-1:0] want;
      want = (c == int'(ctx_p) && b < nb_p && 8 * w < z_p) ? expect32[n] : SENTINEL32;
      if (mem32[c][b][w][l] !== want) begin
        if (bad < 4)
          $display("  mismatch ctx %0d n %0d: got %h want %h", c, n, mem32[c][b][w][l], want);
        bad++;
      end
    end
    return bad;
  endfunction

  // One frame of the vector file: parameters, E frame vectors, N expected
  // stored symbols
  task automatic run_frame32(int fd);
    int bad = 0;
    int d0 = dones;
    int beats;
    void'($fscanf(fd, "%d %d %d %d %d %d %d", z_p, nb_p, mb_p, s_p, p_p, k0_p, e_p));
    n_p  = nb_p * z_p;
    km_p = (nb_p - mb_p) * z_p;
    l_p  = n_p - s_p - p_p;
    for (int f = 0; f < e_p; f++) void'($fscanf(fd, "%h", frame32[f]));
    for (int n = 0; n < n_p; n++) void'($fscanf(fd, "%h", expect32[n]));
    beats  = (e_p + 1) / 2;
    drop_p = 0;
    ctx_p  = 1'($urandom());
    slot_p = SLOT_W'($urandom());
    seq_p  = SEQ_W'($urandom());
    for (int c = 0; c < NUM_CTX; c++)
      for (int b = 0; b < NBANK; b++)
        for (int w = 0; w < NWORD32; w++)
          for (int l = 0; l < LANES; l++) mem32[c][b][w][l] = SENTINEL32;
    send_beats(beats, beats - 1);
    wait_done(200000);
    @(posedge clk);
    if (dones != d0 + 1 || done_seen.len_err || done_seen.dropped) begin
      $display("  no clean frame done");
      bad++;
    end
    bad += mem32_check();
    bad += first_take_errors(0, SYMS_PER_BEAT32);
    if (bad != 0 || head_errors != 0 || errors_mon != 0) begin
      $display("FAIL GF(32) frame: Z %0d nb %0d mb %0d S %0d P %0d k0 %0d E %0d L %0d", z_p, nb_p,
               mb_p, s_p, p_p, k0_p, e_p, l_p);
      failed++;
      head_errors = 0;
      errors_mon  = 0;
    end else begin
      passed++;
    end
  endtask

  // ===========================================================================
  // Output cases
  // ===========================================================================

  int ready_pct;

  // Random decisions into every word of context ctx_p, two words a cycle
  task automatic load_ctx();
    @(negedge clk);
    tb_ld_sel = 1'b1;
    tb_ld_ctx = ctx_p;
    tb_ld_q32 = q32_p;
    for (int b = 0; b < NBANK; b++) begin
      for (int w = 0; w < (q32_p ? NWORD32 : NWORD); w += 2) begin
        for (int p = 0; p < 2; p++) begin
          tb_ld_valid[p] = 1'b1;
          tb_ld_bank[p]  = COL_W'(b);
          tb_ld_word[p]  = WORD_W'(w + p);
          for (int l = 0; l < LANES; l++) begin
            tb_ld_data[p][l] = SYM_W'($urandom());
            if (q32_p) begin
              for (int i = 0; i < SYM_W / 32; i++) tb_ld_data[p][l][32*i+:32] = $urandom();
            end
          end
        end
        @(negedge clk);
      end
    end
    tb_ld_valid = '0;
    tb_ld_sel   = 1'b0;
  endtask

  always @(negedge clk) begin
    m_tready <= ($urandom_range(99) < ready_pct);
  end

  // Packs the decisions of ctx for the command in cmd and checks the packet
  task automatic run_out(string name, output int cycles);
    int                    k = (nb_p - mb_p) * z_p - s_p;
    int                    bits = q32_p ? GF32_W : GF4_W;
    int                    beats = (bits * k + OUT_DATA_W - 1) / OUT_DATA_W;
    int                    got = 0;
    int                    bad = 0;
    int                    t0;
    int                    guard = 0;
    bit                    done_flag = 0;
    logic [OUT_DATA_W-1:0] want;
    logic [OUT_DATA_W-1:0] held;
    bit                    stalled = 0;
    load_ctx();
    @(negedge clk);
    cmd_valid = 1'b1;
    cmd.ctx   = ctx_p;
    cmd.slot  = slot_p;
    cmd.seq   = seq_p;
    cmd.hdr   = '{q32: q32_p, z: Z_W'(z_p), nb: 6'(nb_p), mb: ROW_W'(mb_p)};
    cmd.s     = 16'(s_p);
    do @(posedge clk); while (!cmd_ready);
    t0 = cycle;
    @(negedge clk);
    cmd_valid = 1'b0;
    while (!done_flag && guard < 20000) begin
      @(posedge clk);
      guard++;
      if (odone_valid) begin
        done_flag = 1;
        if (got != beats || odone.ctx !== ctx_p || odone.slot !== slot_p) bad++;
      end
      if (stalled && (!m_tvalid || m_tdata !== held)) begin
        $display("  payload changed under backpressure");
        bad++;
      end
      stalled = m_tvalid && !m_tready;
      held    = m_tdata;
      if (m_tvalid && m_tready) begin
        cycles = cycle - t0 + 1;
        for (int bit_index = 0; bit_index < OUT_DATA_W; bit_index++) begin
          int              pos = got * OUT_DATA_W + bit_index;
          int              n = pos / bits;
          logic [GF_W-1:0] hd;
          hd = '0;
          if (n < k) begin
            hd = q32_p ? mem32[ctx_p][n/z_p][(n%z_p)/8][n%8][GF_W-1:0]
                       : GF_W'(mem[ctx_p][n/z_p][(n%z_p)/8][n%8][1:0]);
          end
          want[bit_index] = hd[pos%bits];
        end
        if (m_tdata !== want || m_tuser !== {seq_p, slot_p} || m_tlast !== (got == beats - 1)) begin
          if (bad < 3) $display("  beat %0d: data/user/last mismatch", got);
          bad++;
        end
        got++;
      end
    end
    if (!done_flag) bad++;
    if (bad != 0) begin
      $display("FAIL %s: Z %0d nb %0d mb %0d S %0d K %0d beats %0d/%0d", name, z_p, nb_p, mb_p,
               s_p, k, got, beats);
      failed++;
    end else begin
      passed++;
    end
  endtask

  // ===========================================================================
  // Last beats held behind the fill
  // ===========================================================================

  // Extra checks of a case, each counted as a pass or a failure of its own
  task automatic check(string name, bit ok);
    if (ok) begin
      passed++;
    end else begin
      $display("FAIL %s", name);
      failed++;
    end
  endtask

  // A short frame on the team code, most of whose buffer is fill, with or
  // without a punctured region ahead of the unsent positions. The slot
  // bypasses the HARQ processes, so every fill write leaves the load port
  // FILL_LD_LAT cycles after its issue.
  task automatic short_frame(int beats, bit punct = 1);
    pick_code(1);
    s_p             = 0;
    p_p             = punct ? 2 * z_p : 0;
    l_p             = n_p - p_p;
    k0_p            = 0;
    e_p             = 16 * beats;
    gap_pct         = 0;
    act_delay_fixed = 0;
    slot_force      = HAS_HARQ ? 8 + $urandom_range(7) : $urandom_range(15);
  endtask

  // Random walker stalls, one choice a cycle, while stall_noise is set. The
  // task is static, because a force may not name an automatic variable.
  bit stall_noise;

  task stall_noise_run();
    while (stall_noise) begin
      @(negedge clk);
      if ($urandom_range(1) == 0) force u_llrin.walk_stall = 1'b1;
      else release u_llrin.walk_stall;
    end
    release u_llrin.walk_stall;
  endtask

  // The frame's beats before its last are taken from the edge after the
  // answer while the fill is written. The last beat is offered while the
  // fill is written and taken only after the last fill issue. With stalls,
  // the last fill chunk may wait for its issue after the walk has passed it.
  task automatic run_held(string name, int beats, bit stalls, bit punct = 1);
    longint fill_issue;
    int     last;
    short_frame(beats, punct);
    stall_noise = stalls;
    fork
      begin
        run_frame(name, 0, 0);
        stall_noise = 0;
      end
      stall_noise_run();
    join
    slot_force      = -1;
    act_delay_fixed = -1;
    last            = take_edge.size() - 1;
    fill_issue      = fill_last_edge - FILL_LD_LAT;
    check({name, ": every beat taken"}, last == beats - 1);
    if (last != beats - 1) return;
    check({name, ": every fill position written once"}, fill_seen == fill_total);
    for (int b = 0; b < last; b++) begin
      check($sformatf("%s: beat %0d taken from the answer during the fill", name, b),
            take_edge[b] == act_edge + 1 + b && take_edge[b] < fill_issue);
    end
    check({name, ": last beat offered during the fill"},
          offer_edge[last] <= fill_issue && offer_fill[last] < fill_total);
    check({name, ": last beat taken after the last fill issue"}, take_edge[last] > fill_issue);
    check({name, ": fill not left after the last beat"}, done_cycle - last_beat_cycle <= TAIL_MAX);
    $display("intake: %0d-beat frame, last beat offered %0d and taken %0d edges %s %0d, done %0d",
             beats, offer_edge[last] - act_edge, take_edge[last] - act_edge,
             "after the answer, last fill issue", fill_issue - act_edge,
             done_cycle - last_beat_cycle);
  endtask

  // Two one-beat frames back to back into one context. The second beat is
  // offered as soon as the first is taken, and waits at the port for the end
  // of the first frame, its own answer and its own fill. Both frames carry
  // the same symbols, so the context ends as the reference.
  task automatic run_pair(string name);
    int     bad = 0;
    int     d0 = dones;
    int     l0 = last_pulses;
    longint min_wait;
    short_frame(1);
    drop_p   = 0;
    ctx_p    = 1'($urandom());
    slot_p   = SLOT_W'(slot_force);
    seq_p    = SEQ_W'($urandom());
    min_wait = (n_p - e_p) / (2 * LANES);
    for (int f = 0; f < e_p; f++) frame[f] = $urandom();
    reference();
    mem_fill(SENTINEL);
    send_beats(1, 0);
    send_beats(1, 0);
    for (int t = 0; t < 20000 && dones < d0 + 2; t++) @(posedge clk);
    @(posedge clk);
    slot_force      = -1;
    act_delay_fixed = -1;
    if (dones != d0 + 2 || done_seen.len_err || done_seen.dropped || last_pulses != l0 + 2) begin
      $display("  %0d frames done, %0d last pulses", dones - d0, last_pulses - l0);
      bad++;
    end
    bad += mem_check();
    if (take_edge.size() != 1 || take_edge[0] - offer_edge[0] < min_wait) begin
      $display("  second beat waited %0d cycles at the port, below %0d",
               take_edge[0] - offer_edge[0], min_wait);
      bad++;
    end
    if (bad != 0 || head_errors != 0 || errors_mon != 0) begin
      $display("FAIL %s: Z %0d nb %0d mb %0d S %0d P %0d k0 %0d E %0d L %0d", name, z_p, nb_p,
               mb_p, s_p, p_p, k0_p, e_p, l_p);
      failed++;
      head_errors = 0;
      errors_mon  = 0;
    end else begin
      passed++;
    end
    $display("intake: one-beat frame behind the fill of another, waited %0d cycles at the port",
             take_edge[0] - offer_edge[0]);
  endtask

  // A dropped frame is taken at one beat per cycle from the edge after the
  // answer
  task automatic run_drop_flow(int beats);
    bit ok;
    short_frame(beats);
    act_delay_fixed = 5;
    run_frame("dropped, beats from the answer", 0, 1);
    slot_force      = -1;
    act_delay_fixed = -1;
    ok              = take_edge.size() == beats;
    for (int b = 0; b < take_edge.size(); b++) ok &= take_edge[b] == act_edge + 1 + b;
    check("dropped frame taken at one beat per cycle from the answer", ok);
  endtask

  task automatic hold_cases();
    run_held("one-beat frame behind its fill", 1, 0);
    run_held("four-beat frame behind its fill", 4, 0);
    run_held("one-beat frame behind its unsent fill", 1, 0, 0);
    for (int i = 0; i < 4; i++) begin
      run_held("one-beat frame behind a stalled fill", 1, 1);
      run_held("four-beat frame behind a stalled fill", 4, 1);
    end
    run_pair("one-beat frame behind the fill of another");
    run_drop_flow(10);
  endtask

  // ===========================================================================
  // Last beats held in the skid register
  // ===========================================================================

  // A frame of four beats over a buffer of 64 positions with no fill. The
  // walker is stalled from the head on, so the first three beats fill the
  // ring and the held beat, and the last beat waits in the skid register
  // until the stall ends. The task is static, because a force may not name
  // an automatic variable.
  task stall_walk(input int cycles);
    wait (head_valid);
    @(negedge clk);
    force u_llrin.walk_stall = 1'b1;
    wait (u_llrin.skid_valid_q && u_llrin.skid_last_q);
    repeat (cycles) @(posedge clk);
    @(negedge clk);
    release u_llrin.walk_stall;
  endtask

  task automatic stall_frame();
    z_p     = 8;
    nb_p    = 8;
    mb_p    = 1;
    n_p     = nb_p * z_p;
    km_p    = (nb_p - mb_p) * z_p;
    s_p     = 0;
    p_p     = 0;
    l_p     = n_p;
    k0_p    = 0;
    e_p     = n_p;
    gap_pct = 0;
  endtask

  task automatic run_stall(string name, int cycles, longint lat_low, longint lat_high);
    stall_frame();
    stall_cycles = cycles;
    fork
      run_frame(name, 0, 0, lat_low, lat_high);
      stall_walk(cycles);
    join
    stall_cycles = 0;
  endtask

  // The preset is deposited at a falling edge with force and release in one
  // step, while the beat waits in the skid register, and stands for a longer
  // wait. The task is static, because a force may not name an automatic
  // variable.
  task preset_skid_lat(input logic [LAT_W-1:0] value);
    @(negedge clk);
    if (!u_llrin.skid_valid_q) begin
      $display("ERROR: no beat in the skid register at the preset");
      errors_mon++;
    end
    lat_shift = longint'(value) - longint'(u_llrin.skid_lat_q);
    force u_llrin.skid_lat_q = value;
    force u_llrin.skid_lat_low_full_q = &value[LAT_W/2-1:0];
    force u_llrin.skid_lat_high_full_q = &value[LAT_W-1:LAT_W/2];
    release u_llrin.skid_lat_q;
    release u_llrin.skid_lat_low_full_q;
    release u_llrin.skid_lat_high_full_q;
  endtask

  task automatic run_preset(string name, logic [LAT_W-1:0] value, longint lat_low,
                            longint lat_high);
    stall_frame();
    fork
      run_frame(name, 0, 0, lat_low, lat_high);
      stall_walk(100);
      begin
        wait (u_llrin.skid_valid_q && u_llrin.skid_last_q);
        repeat (20) @(posedge clk);
        preset_skid_lat(value);
      end
    join
    lat_shift = 0;
  endtask

  task automatic skid_cases();
    // Last beat held in the skid register for a few cycles, then past the
    // carry of the count into its upper half
    run_stall("last beat in the skid register, short stall", 10, 10, 30);
    $display("intake: last beat stalled 10 cycles, reported %0d cycles after the port", lat_want);
    run_stall("last beat in the skid register, long stall", 70000, 70000, 70100);
    $display("intake: last beat stalled 70000 cycles, reported %0d cycles after the port",
             lat_want);

    // Presets across the carry, below the top and past it
    run_preset("skid count across its carry", 32'h0000_FFF0, 32'h0001_0000, 32'h0001_0100);
    run_preset("skid count near the top", LatMax - 32'd300, longint'(LatMax) - 299,
               longint'(LatMax) - 1);
    run_preset("skid count past the top", LatMax - 32'd40, longint'(LatMax), longint'(LatMax));
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  int seed;
  int n_random;

  initial begin
    int cycles;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("frames=%d", n_random)) n_random = 300;
    verbose = $test$plusargs("verbose");
    void'($urandom(seed));
    cycle = 0;
    mem_fill(SENTINEL);

    // Reset falls before the first rising edge, so the reset registers see it
    #0.5 rst_n = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);

    // Team code, no gaps: rate of the intake
    pick_code(1);
    s_p           = 0;
    p_p           = 2 * z_p;
    l_p           = n_p - p_p;
    k0_p          = 0;
    e_p           = l_p;
    gap_pct       = 0;
    act_delay_max = 0;
    run_frame("team code", 0, 0);
    $display("intake: E %0d, first beat to done %0d cycles (%0d beats), last beat to done %0d",
             e_p, done_cycle - first_beat_cycle, (e_p + 15) / 16, done_cycle - last_beat_cycle);
    pick_code(1);
    s_p  = 0;
    p_p  = 2 * z_p;
    l_p  = n_p - p_p;
    k0_p = 77;
    e_p  = 2 * l_p;
    run_frame("team code, repeats", 0, 0);
    $display("intake: E %0d with repeats, first beat to done %0d cycles (%0d beats)", e_p,
             done_cycle - first_beat_cycle, (e_p + 15) / 16);
    pick_code(1);
    s_p  = 0;
    p_p  = 2 * z_p;
    l_p  = n_p - p_p;
    k0_p = 1000;
    e_p  = l_p;
    run_frame("team code, k0 inside", 0, 0);
    $display("intake: E %0d k0 %0d, first beat to done %0d cycles, last beat to done %0d", e_p,
             k0_p, done_cycle - first_beat_cycle, done_cycle - last_beat_cycle);

    // Fill is written ahead of the data, so a short frame, or one whose last
    // symbols follow the shortened region, ends as soon after its last beat
    // as a full one
    for (int i = 0; i < 2; i++) begin
      pick_code(1);
      s_p  = (i == 0) ? 0 : 1000;
      p_p  = (i == 0) ? 2 * z_p : 0;
      l_p  = n_p - s_p - p_p;
      k0_p = (i == 0) ? 0 : km_p - s_p - p_p + 20;
      e_p  = (i == 0) ? 400 : l_p;
      run_frame(i == 0 ? "team code, short frame" : "team code, shortened", 0, 0);
      $display("intake: S %0d P %0d k0 %0d E %0d of L %0d, last beat to done %0d cycles", s_p, p_p,
               k0_p, e_p, l_p, done_cycle - last_beat_cycle);
      if (done_cycle - last_beat_cycle > TAIL_MAX) begin
        $display("FAIL fill after the last beat: %0d cycles from last beat to done, over %0d",
                 done_cycle - last_beat_cycle, TAIL_MAX);
        failed++;
      end
    end

    // Random codes and rates
    act_delay_max = 4;
    for (int i = 0; i < n_random; i++) begin
      pick_code($urandom_range(9) == 0);
      pick_rate();
      gap_pct = ($urandom_range(1) == 0) ? 0 : $urandom_range(60);
      run_frame("random frame", 0, 0);
    end

    // Short circular buffers repeated back to back, so that a word comes
    // round again while its last write is still on the way to the context
    act_delay_max = 0;
    gap_pct       = 0;
    z_p           = 8;
    nb_p          = (MAX_COLS < 11) ? MAX_COLS : 11;
    mb_p          = 1;
    n_p           = nb_p * z_p;
    km_p          = (nb_p - mb_p) * z_p;
    for (int l = z_p; l <= n_p; l++) begin
      for (int bypass = 0; bypass < 2; bypass++) begin
        l_p        = l;
        p_p        = $urandom_range(n_p - l_p, n_p - l_p - km_p + 1 > 0 ? n_p - l_p - km_p + 1 : 0);
        s_p        = n_p - l_p - p_p;
        k0_p       = $urandom_range(l_p - 1);
        e_p        = 3 * l_p + $urandom_range(l_p);
        slot_force = bypass ? 8 + $urandom_range(7) : $urandom_range(7);
        run_frame("short buffer, repeats", 0, 0);
      end
    end
    slot_force = -1;

    // Length errors, then a clean frame
    for (int i = 0; i < 40; i++) begin
      int delta;
      pick_code(0);
      pick_rate();
      gap_pct = $urandom_range(40);
      if (e_p <= 16 || $urandom_range(1) == 0) delta = $urandom_range(1, 3);
      else delta = -int'($urandom_range(1, ((e_p + 15) / 16 - 1 < 3) ? (e_p + 15) / 16 - 1 : 3));
      run_frame(delta > 0 ? "TLAST late" : "TLAST early", delta, 0);
      pick_rate();
      run_frame("after length error", 0, 0);
    end

    // Dropped frames
    for (int i = 0; i < 20; i++) begin
      pick_code(0);
      pick_rate();
      gap_pct = $urandom_range(40);
      run_frame("dropped", $urandom_range(1) == 0 ? 0 : 2, 1);
    end

    // Reset in the middle of a frame, then a clean frame
    pick_code(1);
    s_p     = 0;
    p_p     = 2 * z_p;
    l_p     = n_p - p_p;
    k0_p    = 5;
    e_p     = l_p;
    gap_pct = 0;
    drop_p  = 0;
    fork
      send_beats(100, 99);
      begin
        repeat (60) @(posedge clk);
        @(negedge clk);
        rst_n = 1'b0;
      end
    join_any
    disable fork;
    @(negedge clk);
    s_tvalid = 1'b0;
    s_tlast  = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // The next frame is offered from the first edge after the reset, so
    // that it reaches the head at the earliest edge
    pick_rate();
    run_frame("after reset", 0, 0);

    // Output packing, first without backpressure
    pick_code(1);
    s_p       = 0;
    ctx_p     = 1;
    slot_p    = 4'd3;
    seq_p     = 4'd9;
    ready_pct = 100;
    run_out("team code output", cycles);
    $display("output: K %0d, command to last beat %0d cycles (%0d beats)", (nb_p - mb_p) * z_p,
             cycles, ((nb_p - mb_p) * z_p * 2 + 255) / 256);
    for (int i = 0; i < 100; i++) begin
      pick_code($urandom_range(4) == 0);
      s_p       = ($urandom_range(2) == 0) ? 0 : $urandom_range(km_p - 1);
      ctx_p     = 1'($urandom());
      slot_p    = SLOT_W'($urandom());
      seq_p     = SEQ_W'($urandom());
      ready_pct = ($urandom_range(2) == 0) ? 100 : $urandom_range(10, 90);
      run_out("random output", cycles);
    end

    // GF(32) intake from the model's vectors, then GF(32) output packing
    if (HAS_GF32) begin
      string vec_file;
      int    fd;
      int    frames32;
      if (!$value$plusargs("vectors32=%s", vec_file)) vec_file = "";
      fd = (vec_file == "") ? 0 : $fopen(vec_file, "r");
      if (fd == 0) begin
        $display("FAIL: no GF(32) vector file (+vectors32=PATH)");
        failed++;
      end else begin
        q32_p         = 1'b1;
        act_delay_max = 4;
        void'($fscanf(fd, "%d", frames32));
        for (int i = 0; i < frames32; i++) begin
          gap_pct = (i % 2 == 0) ? 0 : $urandom_range(50);
          run_frame32(fd);
        end
        $fclose(fd);
        $display("GF(32) frames: %0d", frames32);
        for (int i = 0; i < 60; i++) begin
          do begin
            z_p  = 8 * $urandom_range(1, 4);
            nb_p = $urandom_range(2, 32);
          end while (z_p * nb_p > MAX_N32);
          mb_p = $urandom_range(1, (nb_p - 1 < 6) ? nb_p - 1 : 6);
          km_p = (nb_p - mb_p) * z_p;
          if (i == 0) begin
            z_p  = 32;
            nb_p = 29;
            mb_p = 4;
            km_p = 800;
          end
          s_p       = (i == 0) ? 91 : ($urandom_range(2) == 0) ? 0 : $urandom_range(km_p - 1);
          ctx_p     = 1'($urandom());
          slot_p    = SLOT_W'($urandom());
          seq_p     = SEQ_W'($urandom());
          ready_pct = ($urandom_range(2) == 0) ? 100 : $urandom_range(10, 90);
          run_out("GF(32) output", cycles);
        end
        q32_p = 1'b0;
      end
    end

    // Last beats held behind the fill and in the skid register, and every
    // report of the run
    hold_cases();
    skid_cases();
    $display("intake: %0d last-beat reports, %0d after a wait, %0d of them ending longer frames",
             lat_reports, lat_waits, lat_waits_multi);
    if (lat_waits_multi == 0) begin
      $display("FAIL: no last beat of a longer frame waited in the skid register");
      failed++;
    end

    if (errors_mon != 0 || head_errors != 0) begin
      $display("FAIL: %0d monitor errors after the last case", errors_mon + head_errors);
      failed++;
    end

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("unit test failed");
    $finish;
  end

endmodule
