// =============================================================================
// tb_csr.sv : unit testbench of the registers and code table
// =============================================================================

module tb;
  import erw_pkg::*;

  // ===========================================================================
  // Clock, reset and signals
  // ===========================================================================

  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;

  // Identification word of release 1.0, written out apart from the package
  localparam logic [15:0] ID_RELEASE = 16'hE711;

  // Code table controller states, as encoded in erw_codetab
  localparam logic [2:0] CT_DECODE = 3'd1;
  localparam logic [2:0] CT_BLK_WRITE = 3'd4;
  localparam logic [2:0] CT_FINISH = 3'd6;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #1 clk = ~clk;

  logic                         awvalid = 1'b0;
  logic                         awready;
  logic       [AXIL_ADDR_W-1:0] awaddr = '0;
  logic                         wvalid = 1'b0;
  logic                         wready;
  logic       [AXIL_DATA_W-1:0] wdata = '0;
  logic                         bvalid;
  logic                         bready = 1'b0;
  logic       [            1:0] bresp;
  logic                         arvalid = 1'b0;
  logic                         arready;
  logic       [AXIL_ADDR_W-1:0] araddr = '0;
  logic                         rvalid;
  logic                         rready = 1'b0;
  logic       [AXIL_DATA_W-1:0] rdata;
  logic       [            1:0] rresp;

  csr_cfg_t                     cfg;
  jobq_stat_t                   stat;
  jobq_evt_t                    evt;
  logic                         irq;

  logic                         ct_req_valid;
  logic                         ct_req_ready;
  ct_req_t                      ct_req;
  logic                         ct_rsp_valid;
  ct_rsp_t                      ct_rsp;
  logic                         ct_refused;
  logic       [  NUM_CODES-1:0] lock = '0;
  logic       [  NUM_CODES-1:0] code_valid;
  code_hdr_t  [  NUM_CODES-1:0] code_hdr;

  logic                         row_valid = 1'b0;
  logic                         row_ready;
  logic       [     CODE_W-1:0] row_code = '0;
  logic       [      ROW_W-1:0] row_row = '0;
  code_row_t                    row_data;

  // ===========================================================================
  // Units under test
  // ===========================================================================

  erw_csr u_csr (
    .clk_i           (clk),
    .arst_ni         (rst_n),
    .s_axil_awvalid_i(awvalid),
    .s_axil_awready_o(awready),
    .s_axil_awaddr_i (awaddr),
    .s_axil_awprot_i (3'b000),
    .s_axil_wvalid_i (wvalid),
    .s_axil_wready_o (wready),
    .s_axil_wdata_i  (wdata),
    .s_axil_wstrb_i  (4'hF),
    .s_axil_bvalid_o (bvalid),
    .s_axil_bready_i (bready),
    .s_axil_bresp_o  (bresp),
    .s_axil_arvalid_i(arvalid),
    .s_axil_arready_o(arready),
    .s_axil_araddr_i (araddr),
    .s_axil_arprot_i (3'b000),
    .s_axil_rvalid_o (rvalid),
    .s_axil_rready_i (rready),
    .s_axil_rdata_o  (rdata),
    .s_axil_rresp_o  (rresp),
    .cfg_o           (cfg),
    .stat_i          (stat),
    .evt_i           (evt),
    .ct_refused_i    (ct_refused),
    .ct_req_valid_o  (ct_req_valid),
    .ct_req_ready_i  (ct_req_ready),
    .ct_req_o        (ct_req),
    .ct_rsp_valid_i  (ct_rsp_valid),
    .ct_rsp_i        (ct_rsp),
    .irq_o           (irq)
  );

  erw_codetab u_codetab (
    .clk_i            (clk),
    .arst_ni          (rst_n),
    .ct_req_valid_i   (ct_req_valid),
    .ct_req_ready_o   (ct_req_ready),
    .ct_req_i         (ct_req),
    .ct_rsp_valid_o   (ct_rsp_valid),
    .ct_rsp_o         (ct_rsp),
    .refused_o        (ct_refused),
    .lock_i           (lock),
    .valid_o          (code_valid),
    .hdr_o            (code_hdr),
    .enc_ok_o         (),
    .sched_row_valid_i(row_valid),
    .sched_row_ready_o(row_ready),
    .sched_row_code_i (row_code),
    .sched_row_row_i  (row_row),
    .sched_row_data_o (row_data),
    .enc_row_valid_i  (1'b0),
    .enc_row_ready_o  (),
    .enc_row_code_i   ('0),
    .enc_row_row_i    ('0),
    .enc_row_data_o   ()
  );

  // ===========================================================================
  // Scoring
  // ===========================================================================

  int passed = 0;
  int failed = 0;
  int b_stall_max = 0;
  int r_stall_max = 0;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("FAIL %s", what);
    end
  endtask

  task automatic check_eq(input logic [31:0] got, input logic [31:0] exp, input string what);
    check(got === exp, $sformatf("%s: got 0x%08h, expected 0x%08h", what, got, exp));
  endtask

  // ===========================================================================
  // Monitors
  // ===========================================================================

  int                  ring_reset_seen        [NUM_RINGS+1];
  int                  fatal_clear_seen = 0;
  logic [NUM_PROC-1:0] harq_cleared = '0;
  int                  harq_clear_pulses = 0;
  int                  refused_seen = 0;
  int                  irq_set_clear_hits = 0;
  int                  cnt_clear_hits = 0;
  int                  stop_clear_hits = 0;

  // Sampled mid-cycle so that counts are current when a task resumes at an edge
  always @(negedge clk) begin
    if (rst_n) begin
      for (int r = 0; r <= NUM_RINGS; r++) begin
        if (cfg.ring_reset[r]) ring_reset_seen[r]++;
      end
      if (cfg.fatal_clear) fatal_clear_seen++;
      if (cfg.harq_clear != '0) begin
        harq_cleared |= cfg.harq_clear;
        harq_clear_pulses++;
      end
      if (ct_refused) refused_seen++;
      if (u_csr.wr_reg_go && u_csr.we_irq_status && u_csr.evt_q.cpl) irq_set_clear_hits++;
      if (u_csr.wr_reg_go && u_csr.clr_frames && u_csr.decoded) cnt_clear_hits++;
      if (u_csr.wr_reg_go && u_csr.clr_stop_stall && u_csr.stop_stall) stop_clear_hits++;
    end
  end

  function automatic bit quiet();
    return !(awready || wready || arready || bvalid || rvalid || row_ready || ct_req_valid
             || ct_req_ready || ct_rsp_valid || irq);
  endfunction

  // ===========================================================================
  // AXI4-Lite manager
  // ===========================================================================

  // Stimulus is driven with nonblocking assignments just after a rising edge,
  // and handshakes are sampled at the edge.
  task automatic send_aw(input logic [15:0] addr, input int delay);
    repeat (delay) @(posedge clk);
    awvalid <= 1'b1;
    awaddr  <= addr;
    do @(posedge clk); while (!awready);
    awvalid <= 1'b0;
  endtask

  task automatic send_w(input logic [31:0] data, input int delay);
    repeat (delay) @(posedge clk);
    wvalid <= 1'b1;
    wdata  <= data;
    do @(posedge clk); while (!wready);
    wvalid <= 1'b0;
  endtask

  task automatic take_b(output logic [1:0] resp);
    repeat ($urandom_range(b_stall_max, 0)) @(posedge clk);
    bready <= 1'b1;
    do @(posedge clk); while (!bvalid);
    resp = bresp;
    bready <= 1'b0;
  endtask

  task automatic axil_write_ord(input logic [15:0] addr, input logic [31:0] data,
                                output logic [1:0] resp, input int aw_delay, input int w_delay);
    fork
      send_aw(addr, aw_delay);
      send_w(data, w_delay);
    join
    take_b(resp);
  endtask

  task automatic axil_write(input logic [15:0] addr, input logic [31:0] data,
                            output logic [1:0] resp);
    axil_write_ord(addr, data, resp, 0, 0);
  endtask

  task automatic axil_read(input logic [15:0] addr, output logic [31:0] data,
                           output logic [1:0] resp);
    arvalid <= 1'b1;
    araddr  <= addr;
    do @(posedge clk); while (!arready);
    arvalid <= 1'b0;
    repeat ($urandom_range(r_stall_max, 0)) @(posedge clk);
    rready <= 1'b1;
    do @(posedge clk); while (!rvalid);
    data = rdata;
    resp = rresp;
    rready <= 1'b0;
  endtask

  task automatic wr(input logic [15:0] addr, input logic [31:0] data, input logic [1:0] exp_resp,
                    input string what);
    logic [1:0] resp;
    axil_write(addr, data, resp);
    check_eq(32'(resp), 32'(exp_resp), $sformatf("%s: write 0x%04h resp", what, addr));
  endtask

  task automatic rd(input logic [15:0] addr, input logic [31:0] exp, input logic [1:0] exp_resp,
                    input string what);
    logic [31:0] data;
    logic [ 1:0] resp;
    axil_read(addr, data, resp);
    check_eq(32'(resp), 32'(exp_resp), $sformatf("%s: read 0x%04h resp", what, addr));
    check_eq(data, exp, $sformatf("%s: read 0x%04h data", what, addr));
  endtask

  // ===========================================================================
  // Job queue and scheduler models
  // ===========================================================================

  task automatic pulse_evt(input jobq_evt_t e);
    evt <= e;
    @(posedge clk);
    evt <= '0;
    @(posedge clk);
  endtask

  function automatic jobq_evt_t cpl_evt(input bit decoded, input int iters, input int latency,
                                        input bit err, input bit fail);
    jobq_evt_t e;
    e         = '0;
    e.cpl     = 1'b1;
    e.decoded = decoded;
    e.iters   = ITER_W'(iters);
    e.latency = LAT_W'(latency);
    e.err     = err;
    e.fail    = fail;
    return e;
  endfunction

  task automatic row_read(input int code, input int row, output code_row_t data);
    row_valid <= 1'b1;
    row_code  <= CODE_W'(code);
    row_row   <= ROW_W'(row);
    do @(posedge clk); while (!row_ready);
    row_valid <= 1'b0;
    @(posedge clk);
    data = row_data;
  endtask

  // ===========================================================================
  // Code window helpers
  // ===========================================================================

  logic [15:0] blk_model[NUM_CODES][MAX_ROWS][MAX_COLS];

  function automatic logic [15:0] hdr_addr(input int c);
    return 16'(CT_WIN_BASE + CT_ENTRY_BYTES * c);
  endfunction

  function automatic logic [15:0] cmd_addr(input int c);
    return 16'(CT_WIN_BASE + CT_ENTRY_BYTES * c + 4);
  endfunction

  function automatic logic [15:0] blk_addr(input int c, input int l, input int j);
    return 16'(CT_WIN_BASE + CT_ENTRY_BYTES * c + 4 * (CT_WORD_BLK + 32 * l + j));
  endfunction

  function automatic logic [31:0] hdr_word(input bit q32, input int z, input int nb, input int mb);
    return {5'b0, 3'(mb), 2'b0, 6'(nb), 8'(z), 7'b0, q32};
  endfunction

  function automatic logic [15:0] blk_word(input bit present, input int coef, input int shift);
    return {present, 2'b0, 5'(coef), 8'(shift)};
  endfunction

  task automatic put_blk(input int c, input int l, input int j, input logic [15:0] word);
    wr(blk_addr(c, l, j), 32'(word), OKAY, "block write");
    blk_model[c][l][j] = word;
  endtask

  task automatic clear_rows(input int c);
    for (int l = 0; l < MAX_ROWS; l++) begin
      for (int j = 0; j < MAX_COLS; j++) begin
        if (blk_model[c][l][j] != '0) put_blk(c, l, j, '0);
      end
    end
  endtask

  // Two or three blocks per row in columns l, l+1 and l+2
  task automatic load_code(input int c, input bit q32, input int z, input int nb, input int mb);
    clear_rows(c);
    wr(hdr_addr(c), hdr_word(q32, z, nb, mb), OKAY, "header write");
    for (int l = 0; l < mb && l < MAX_ROWS; l++) begin
      for (int j = l; j < l + 3 && j < nb; j++) begin
        put_blk(c, l, j, blk_word(1'b1, 1 + (l + j) % (q32 ? 31 : 3), z > 0 ? (3 * l + j) % z : 0));
      end
    end
  endtask

  task automatic commit(input int c, input bit exp_valid, input string what);
    int refused_before;
    refused_before = refused_seen;
    wr(cmd_addr(c), 32'h1, OKAY, what);
    rd(cmd_addr(c), {29'b0, !exp_valid, 1'b0, exp_valid}, OKAY, what);
    check(code_valid[c] == exp_valid, $sformatf("%s: valid_o", what));
    check(refused_seen == refused_before + int'(!exp_valid), {what, ": refused pulse"});
  endtask

  function automatic code_row_t expect_row(input int c, input int l, input int nb);
    code_row_t row;
    row = '0;
    for (int j = 0; j < nb && j < MAX_COLS; j++) begin
      row[j].present = blk_model[c][l][j][15];
      row[j].coef    = blk_model[c][l][j][12:8];
      row[j].shift   = blk_model[c][l][j][7:0];
    end
    return row;
  endfunction

  // ===========================================================================
  // Rule set registers
  // ===========================================================================

  // Fields of section 10: [3:0] W, [7:4] F, [12:8] I_T, [25:16] T
  localparam logic [31:0] EtSetUsed = 32'h03FF_1FFF;

  function automatic logic [15:0] et_set_addr(input int s);
    return 16'(16'h00B0 + 4 * (s - 1));
  endfunction

  function automatic et_rules_t et_set_rules(input logic [31:0] word);
    et_rules_t rules;
    rules.stall_window    = word[3:0];
    rules.frozen_count    = word[7:4];
    rules.threshold_iter  = word[12:8];
    rules.threshold_count = word[25:16];
    return rules;
  endfunction

  // ===========================================================================
  // Tests
  // ===========================================================================

  task automatic test_reset_values();
    logic [31:0] id;
    id = {ID_RELEASE, 13'b0, HAS_ENC, HAS_HARQ, HAS_GF32};
    rd(REG_ID, id, OKAY, "reset ID");
    rd(REG_CTRL, 32'h0, OKAY, "reset CTRL");
    rd(REG_STATUS, 32'h2, OKAY, "reset STATUS");
    rd(REG_OFFSET, 32'h1, OKAY, "reset OFFSET");
    rd(REG_FRAME_TIMEOUT, 32'd65536, OKAY, "reset FRAME_TIMEOUT");
    rd(REG_IRQ_STATUS, 32'h0, OKAY, "reset IRQ_STATUS");
    rd(REG_IRQ_ENABLE, 32'h0, OKAY, "reset IRQ_ENABLE");
    rd(REG_ERR_INFO, 32'h0, OKAY, "reset ERR_INFO");
    rd(REG_FATAL_INFO, 32'h0, OKAY, "reset FATAL_INFO");
    for (int r = 0; r <= NUM_RINGS; r++) begin
      for (int f = 0; f < 4; f++) begin
        rd(16'(int'(REG_RING_BASE) + RING_STRIDE * r + 4 * f), 32'h0, OKAY, "reset ring register");
      end
    end
    for (int a = int'(REG_CNT_FRAMES); a <= int'(REG_CNT_STOP_FROZEN); a += 4) begin
      rd(16'(a), 32'h0, OKAY, "reset counter");
    end
    for (int s = 1; s <= 3; s++) rd(et_set_addr(s), 32'h0, OKAY, "reset ET_SET");
    for (int c = 0; c < NUM_CODES; c += 5) begin
      rd(hdr_addr(c), 32'h0, OKAY, "reset CODE_HDR");
      rd(cmd_addr(c), 32'h0, OKAY, "reset CODE_CMD");
      rd(blk_addr(c, 0, 0), 32'h0, OKAY, "reset CODE_BLK");
      rd(blk_addr(c, 5, 31), 32'h0, OKAY, "reset CODE_BLK");
    end
    check(cfg.enable == 1'b0 && cfg.offset == OFFSET_RESET && cfg.frame_timeout == TIMEOUT_RESET,
          "reset cfg fields");
    check(cfg.ring_base == '0 && cfg.ring_size == '0 && cfg.desc_tail == '0 && cfg.cpl_head == '0,
          "reset cfg rings");
    check(code_valid == '0 && irq == 1'b0, "reset valid_o and irq");
    check(cfg.et_sets == '0, "reset cfg rule sets");
  endtask

  task automatic test_rw_registers();
    wr(REG_CTRL, 32'hFFFF_FFFF, OKAY, "CTRL");
    rd(REG_CTRL, 32'h1, OKAY, "CTRL");
    check(cfg.enable, "cfg enable");
    wr(REG_CTRL, 32'h0, OKAY, "CTRL");
    wr(REG_OFFSET, 32'hFFFF_FFFF, OKAY, "OFFSET");
    rd(REG_OFFSET, 32'h3F, OKAY, "OFFSET");
    check(cfg.offset == 6'h3F, "cfg offset");
    wr(REG_OFFSET, 32'h5, OKAY, "OFFSET");
    rd(REG_OFFSET, 32'h5, OKAY, "OFFSET");
    wr(REG_FRAME_TIMEOUT, 32'hFFFF_FFFF, OKAY, "FRAME_TIMEOUT");
    rd(REG_FRAME_TIMEOUT, 32'h00FF_FFFF, OKAY, "FRAME_TIMEOUT");
    wr(REG_FRAME_TIMEOUT, 32'h0, OKAY, "FRAME_TIMEOUT");
    rd(REG_FRAME_TIMEOUT, 32'h0, OKAY, "FRAME_TIMEOUT");
    check(cfg.frame_timeout == '0, "cfg frame_timeout");
    wr(REG_IRQ_ENABLE, 32'hFFFF_FFFF, OKAY, "IRQ_ENABLE");
    rd(REG_IRQ_ENABLE, 32'h3F, OKAY, "IRQ_ENABLE");
    wr(REG_IRQ_ENABLE, 32'h0, OKAY, "IRQ_ENABLE");
    for (int r = 0; r <= NUM_RINGS; r++) begin
      logic [15:0] base;
      base = 16'(int'(REG_RING_BASE) + RING_STRIDE * r);
      wr(base, 32'hFFFF_FFFF - 32'(r << 4), OKAY, "RING_BASE");
      rd(base, 32'hFFFF_FFF0 - 32'(r << 4), OKAY, "RING_BASE");
      check(cfg.ring_base[r] == 32'hFFFF_FFF0 - 32'(r << 4), "cfg ring_base");
      wr(base + 4, 32'hABCD_0000 + 32'(100 + r), OKAY, "RING_SIZE");
      rd(base + 4, 32'(100 + r), OKAY, "RING_SIZE");
      check(cfg.ring_size[r] == 16'(100 + r), "cfg ring_size");
    end
  endtask

  task automatic test_rings();
    int seen[NUM_RINGS+1];
    for (int r = 0; r <= NUM_RINGS; r++) seen[r] = ring_reset_seen[r];

    // Pointers written by software
    for (int r = 0; r < NUM_RINGS; r++) begin
      logic [15:0] tail;
      tail = 16'(int'(REG_RING_BASE) + RING_STRIDE * r + 12);
      wr(tail, 32'(99 + r), OKAY, "RING_TAIL below size");
      rd(tail, 32'(99 + r), OKAY, "RING_TAIL");
      check(cfg.desc_tail[r] == 16'(99 + r), "cfg desc_tail");
      wr(tail, 32'(100 + r), SLVERR, "RING_TAIL at size");
      wr(tail, 32'h0001_0000, SLVERR, "RING_TAIL above 16 bits");
      rd(tail, 32'(99 + r), OKAY, "RING_TAIL kept");
      wr(tail - 4, 32'h1, SLVERR, "RING_HEAD read-only");
    end
    wr(16'h007C, 32'h1, SLVERR, "completion RING_TAIL read-only");
    wr(16'h0078, 32'd102, OKAY, "completion RING_HEAD below size");
    rd(16'h0078, 32'd102, OKAY, "completion RING_HEAD");
    check(cfg.cpl_head == 16'd102, "cfg cpl_head");
    wr(16'h0078, 32'd103, SLVERR, "completion RING_HEAD at size");
    rd(16'h0078, 32'd102, OKAY, "completion RING_HEAD kept");

    // Size writes empty the ring and pulse its reset
    for (int r = 0; r <= NUM_RINGS; r++) begin
      wr(16'(int'(REG_RING_BASE) + RING_STRIDE * r + 4), 32'd200, OKAY, "RING_SIZE rewrite");
      check(ring_reset_seen[r] == seen[r] + 1, "ring_reset pulse");
    end
    rd(16'h004C, 32'h0, OKAY, "tail after size write");
    rd(16'h0078, 32'h0, OKAY, "completion head after size write");
    check(cfg.desc_tail == '0 && cfg.cpl_head == '0, "cfg pointers after size write");

    // Base and size are frozen while enabled
    wr(REG_CTRL, 32'h1, OKAY, "CTRL enable");
    wr(16'h0050, 32'h1234_5670, SLVERR, "RING_BASE while enabled");
    wr(16'h0054, 32'h10, SLVERR, "RING_SIZE while enabled");
    rd(16'h0054, 32'd200, OKAY, "RING_SIZE kept");
    check(ring_reset_seen[1] == seen[1] + 1, "no ring_reset on refused size");
    wr(16'h004C, 32'd7, OKAY, "RING_TAIL while enabled");
    wr(REG_CTRL, 32'h0, OKAY, "CTRL disable");
    wr(16'h0050, 32'h1234_5670, OKAY, "RING_BASE while disabled");
    rd(16'h0050, 32'h1234_5670, OKAY, "RING_BASE");
  endtask

  task automatic test_status();
    stat              <= '0;
    stat.halted       <= 1'b1;
    stat.idle         <= 1'b0;
    stat.ctx_busy     <= 2'b10;
    stat.desc_head[0] <= 16'h1111;
    stat.desc_head[1] <= 16'h2222;
    stat.desc_head[2] <= 16'h3333;
    stat.cpl_tail     <= 16'h4444;
    stat.err_info     <= 16'hA5C3;
    stat.fatal_info   <= 8'hFF;
    @(posedge clk);
    rd(REG_STATUS, 32'h9, OKAY, "STATUS from job queue");
    rd(16'h0048, 32'h1111, OKAY, "RING_HEAD 0");
    rd(16'h0058, 32'h2222, OKAY, "RING_HEAD 1");
    rd(16'h0068, 32'h3333, OKAY, "RING_HEAD 2");
    rd(16'h007C, 32'h4444, OKAY, "completion RING_TAIL");
    rd(REG_ERR_INFO, 32'hA5C3, OKAY, "ERR_INFO");
    rd(REG_FATAL_INFO, 32'h37, OKAY, "FATAL_INFO unused bits");
    stat      <= '0;
    stat.idle <= 1'b1;
    @(posedge clk);
  endtask

  // HARQ process state and clear, refused while the slot holds a job
  task automatic test_harq();
    logic [31:0] status;
    status = HAS_HARQ ? 32'h0000_A53C : 32'h0;
    stat            <= '0;
    stat.idle       <= 1'b1;
    stat.harq_valid <= 8'h3C;
    stat.harq_ready <= 8'hA5;
    stat.slot_live  <= 8'h81;
    @(posedge clk);
    rd(REG_HARQ_STATUS, status, OKAY, "HARQ_STATUS");
    rd(REG_HARQ_CLEAR, 32'h0, OKAY, "HARQ_CLEAR reads 0");
    wr(REG_HARQ_STATUS, 32'h0, SLVERR, "HARQ_STATUS read-only");

    harq_cleared      = '0;
    harq_clear_pulses = 0;
    wr(REG_HARQ_CLEAR, 32'h0000_0101, HAS_HARQ ? SLVERR : OKAY, "HARQ_CLEAR of a live slot");
    repeat (3) @(posedge clk);
    check(harq_clear_pulses == 0, "no clear from a refused write");
    wr(REG_HARQ_CLEAR, 32'hFFFF_FF7E, OKAY, "HARQ_CLEAR of idle slots");
    repeat (3) @(posedge clk);
    check(harq_cleared == (HAS_HARQ ? 8'h7E : 8'h00), "clear pulse on the written processes");
    check(harq_clear_pulses == (HAS_HARQ ? 1 : 0), "one clear pulse");
    stat      <= '0;
    stat.idle <= 1'b1;
    @(posedge clk);
  endtask

  task automatic test_slverr();
    logic [15:0] unmapped[$] = '{
      16'h002C,
      16'h003C,
      16'h00A4,
      16'h00A8,
      16'h00AC,
      16'h00BC,
      16'h00FC,
      16'h1000,
      16'h3FFC,
      16'h8000,
      16'hC004,
      16'hFFFC
    };
    logic [15:0] ro[$] = '{REG_ID, REG_STATUS, REG_ERR_INFO, REG_FATAL_INFO};
    foreach (unmapped[i]) begin
      rd(unmapped[i], 32'h0, SLVERR, "unmapped read");
      wr(unmapped[i], 32'hFFFF_FFFF, SLVERR, "unmapped write");
    end
    foreach (ro[i]) wr(ro[i], 32'h0, SLVERR, "read-only write");
    rd(REG_ID, {ID_RELEASE, 13'b0, HAS_ENC, HAS_HARQ, HAS_GF32}, OKAY, "ID kept");

    // Window words 2 to 63 of an entry hold nothing
    foreach (unmapped[i]) begin
      int c;
      c = i;
      rd(16'(hdr_addr(c) + 8), 32'h0, SLVERR, "window hole read");
      wr(16'(hdr_addr(c) + 8), 32'h1, SLVERR, "window hole write");
      rd(16'(hdr_addr(c) + 4 * 63), 32'h0, SLVERR, "window hole read");
    end
    wr(hdr_addr(15) + 16'h00FC, 32'h1, SLVERR, "window hole write");
  endtask

  task automatic test_counters();
    pulse_evt(cpl_evt(1, 7, 300, 0, 0));
    pulse_evt(cpl_evt(1, 31, 1200, 0, 1));
    pulse_evt(cpl_evt(0, 0, 0, 1, 0));
    pulse_evt(cpl_evt(1, 3, 900, 0, 0));
    begin
      jobq_evt_t e;
      e      = '0;
      e.drop = 1'b1;
      pulse_evt(e);
      pulse_evt(e);
    end
    rd(REG_CNT_FRAMES, 32'd3, OKAY, "CNT_FRAMES");
    rd(REG_CNT_ITERS, 32'd41, OKAY, "CNT_ITERS");
    rd(REG_CNT_FAILS, 32'd1, OKAY, "CNT_FAILS");
    rd(REG_CNT_LAT_MAX, 32'd1200, OKAY, "CNT_LAT_MAX");
    rd(REG_CNT_DROPS, 32'd2, OKAY, "CNT_DROPS");
    rd(REG_CNT_ERRORS, 32'd1, OKAY, "CNT_ERRORS");

    // Any write clears a counter
    for (int a = int'(REG_CNT_FRAMES); a <= int'(REG_CNT_ERRORS); a += 4) begin
      wr(16'(a), 32'hDEAD_BEEF, OKAY, "counter clear");
      rd(16'(a), 32'h0, OKAY, "counter cleared");
    end

    // A clear in the cycle of an increment leaves zero
    pulse_evt(cpl_evt(1, 4, 10, 0, 0));
    rd(REG_CNT_FRAMES, 32'd1, OKAY, "CNT_FRAMES before race");
    begin
      int         hits;
      logic [1:0] resp;
      hits = cnt_clear_hits;
      awvalid <= 1'b1;
      awaddr  <= REG_CNT_FRAMES;
      wvalid  <= 1'b1;
      wdata   <= 32'h0;
      evt     <= cpl_evt(1, 4, 10, 0, 0);
      @(posedge clk);
      awvalid <= 1'b0;
      wvalid  <= 1'b0;
      evt     <= '0;
      take_b(resp);
      check(hits + 1 == cnt_clear_hits, "clear and increment met in one cycle");
      check_eq(32'(resp), 32'(OKAY), "counter clear resp");
    end
    rd(REG_CNT_FRAMES, 32'd0, OKAY, "CNT_FRAMES after clear race");
    rd(REG_CNT_ITERS, 32'd8, OKAY, "CNT_ITERS untouched by the other clear");

    // Saturation, from a preset near the top
    @(posedge clk);
    force u_csr.cnt_iters_q = 32'hFFFF_FFF0;
    force u_csr.cnt_iters_top_q = 1'b1;
    force u_csr.cnt_iters_full_q = 1'b1;
    force u_csr.cnt_frames_q = 32'hFFFF_FFFF;
    force u_csr.cnt_frames_top_q = 1'b1;
    force u_csr.cnt_frames_full_q = 1'b1;
    @(posedge clk);
    release u_csr.cnt_iters_q;
    release u_csr.cnt_iters_top_q;
    release u_csr.cnt_iters_full_q;
    release u_csr.cnt_frames_q;
    release u_csr.cnt_frames_top_q;
    release u_csr.cnt_frames_full_q;
    pulse_evt(cpl_evt(1, 31, 10, 0, 0));
    rd(REG_CNT_ITERS, 32'hFFFF_FFFF, OKAY, "CNT_ITERS saturates");
    rd(REG_CNT_FRAMES, 32'hFFFF_FFFF, OKAY, "CNT_FRAMES saturates");
    wr(REG_CNT_ITERS, 32'h0, OKAY, "counter clear");
    wr(REG_CNT_FRAMES, 32'h0, OKAY, "counter clear");
  endtask

  // ===========================================================================
  // Counter carry and saturation
  // ===========================================================================

  localparam int CountFrames = 0;
  localparam int CountIters = 1;
  localparam int CountFails = 2;
  localparam int CountDrops = 3;
  localparam int CountErrors = 4;
  localparam int CountStall = 5;
  localparam int CountThreshold = 6;
  localparam int CountFrozen = 7;
  localparam int NumCounts = 8;

  localparam logic [15:0] CountAddr[NumCounts] = '{
    REG_CNT_FRAMES,
    REG_CNT_ITERS,
    REG_CNT_FAILS,
    REG_CNT_DROPS,
    REG_CNT_ERRORS,
    REG_CNT_STOP_STALL,
    REG_CNT_STOP_THRESHOLD,
    REG_CNT_STOP_FROZEN
  };

  localparam logic [31:0] CountMax = 32'hFFFF_FFFF;

  logic [31:0] count_model[NumCounts];

  function automatic logic [31:0] sat_add(input logic [31:0] count, input int step);
    logic [32:0] sum;
    sum = {1'b0, count} + 33'(step);
    return sum[32] ? CountMax : sum[31:0];
  endfunction

  // One completion that decodes and fails, or one error completion with a
  // frame dropped in the same cycle
  function automatic jobq_evt_t count_evt(input bit decode, input int iters);
    jobq_evt_t e;
    e     = '0;
    e.cpl = 1'b1;
    if (decode) begin
      e.decoded = 1'b1;
      e.iters   = ITER_W'(iters);
      e.fail    = 1'b1;
    end else begin
      e.err  = 1'b1;
      e.drop = 1'b1;
    end
    return e;
  endfunction

  // Counters of single steps that the mixed event stream moves
  function automatic bit stream_count(input int which);
    return which inside {CountFrames, CountFails, CountDrops, CountErrors};
  endfunction

  function automatic bit rule_count(input int which);
    return which inside {CountStall, CountThreshold, CountFrozen};
  endfunction

  // A rule count follows the record's rule field, whatever its status
  task automatic model_evt(input jobq_evt_t e);
    if (e.cpl && e.decoded) begin
      count_model[CountFrames] = sat_add(count_model[CountFrames], 1);
      count_model[CountIters]  = sat_add(count_model[CountIters], int'(e.iters));
    end
    if (e.fail) count_model[CountFails] = sat_add(count_model[CountFails], 1);
    if (e.drop) count_model[CountDrops] = sat_add(count_model[CountDrops], 1);
    if (e.err) count_model[CountErrors] = sat_add(count_model[CountErrors], 1);
    if (e.cpl && e.rule == RULE_STALL) begin
      count_model[CountStall] = sat_add(count_model[CountStall], 1);
    end
    if (e.cpl && e.rule == RULE_THRESHOLD) begin
      count_model[CountThreshold] = sat_add(count_model[CountThreshold], 1);
    end
    if (e.cpl && e.rule == RULE_FROZEN) begin
      count_model[CountFrozen] = sat_add(count_model[CountFrozen], 1);
    end
  endtask

  // Events on consecutive edges, decode and error completions in turn
  task automatic stream_evts(input int count, input int first);
    for (int i = 0; i < count; i++) begin
      jobq_evt_t e;
      e = count_evt((first + i) % 2 == 0, (7 * (first + i) + 3) % 32);
      model_evt(e);
      evt <= e;
      @(posedge clk);
    end
    evt <= '0;
    @(posedge clk);
  endtask

  task automatic check_counts(input string what);
    for (int k = 0; k < NumCounts; k++) begin
      rd(CountAddr[k], count_model[k], OKAY, $sformatf("%s, counter 0x%04h", what, CountAddr[k]));
    end
  endtask

  task automatic clear_counts();
    for (int k = 0; k < NumCounts; k++) begin
      wr(CountAddr[k], 32'h0, OKAY, "counter clear");
      count_model[k] = '0;
    end
  endtask

  // A preset is deposited with force and release in one step, so the count
  // goes on from it at the next edge. It is a value the counter reaches by
  // counting, with its two flags as the counting leaves them, and it must
  // read back unchanged. The task is static, because a force may not name an
  // automatic variable.
  `define TB_PRESET(name) \
  begin \
    force u_csr.cnt_``name``_q = value; \
    force u_csr.cnt_``name``_top_q = &value[15:ITER_W]; \
    force u_csr.cnt_``name``_full_q = &value[31:16]; \
    release u_csr.cnt_``name``_q; \
    release u_csr.cnt_``name``_top_q; \
    release u_csr.cnt_``name``_full_q; \
  end

  task preset_count(input int which, input logic [31:0] value);
    @(negedge clk);
    case (which)
      CountFrames:    `TB_PRESET(frames)
      CountIters:     `TB_PRESET(iters)
      CountFails:     `TB_PRESET(fails)
      CountDrops:     `TB_PRESET(drops)
      CountErrors:    `TB_PRESET(errors)
      CountStall:     `TB_PRESET(stop_stall)
      CountThreshold: `TB_PRESET(stop_threshold)
      default:        `TB_PRESET(stop_frozen)
    endcase
    count_model[which] = value;
    rd(CountAddr[which], value, OKAY, $sformatf("preset of counter 0x%04h", CountAddr[which]));
  endtask

  `undef TB_PRESET

  task automatic preset_single(input logic [31:0] value);
    foreach (CountAddr[k]) begin
      if (stream_count(k)) preset_count(k, value);
    end
  endtask

  task automatic pulse_count_evt(input bit decode, input int iters);
    model_evt(count_evt(decode, iters));
    pulse_evt(count_evt(decode, iters));
  endtask

  task automatic test_counter_carry();
    clear_counts();

    // Every counter stops one below its upper half, then steps across it
    stream_evts(2 * 65535, 0);
    check_counts("below the carry");
    for (int k = 0; k < NumCounts; k++) begin
      if (stream_count(k)) check_eq(count_model[k], 32'h0000_FFFF, "model below the carry");
    end
    stream_evts(2, 0);
    check_counts("at the carry");
    stream_evts(2, 0);
    check_counts("past the carry");
    check(count_model[CountIters] > 32'h0001_0000, "iteration sum crossed its upper half");
    clear_counts();
  endtask

  task automatic test_counter_saturation();
    clear_counts();

    // Counters of single steps
    preset_single(32'hFFFE_FFFE);
    stream_evts(2, 0);
    check_counts("low half full below the top");
    stream_evts(2, 0);
    check_counts("carry into the full upper half");
    preset_single(32'hFFFF_FFFD);
    stream_evts(4, 0);
    check_counts("at saturation");
    foreach (CountAddr[k]) begin
      if (stream_count(k)) check_eq(count_model[k], CountMax, "model at saturation");
    end
    stream_evts(6, 0);
    check_counts("past saturation");

    // Iteration sum, steps across the carry and onto the top
    preset_count(CountIters, 32'hFFFE_FFF0);
    pulse_count_evt(1'b1, 31);
    check_counts("iteration sum across the carry below the top");
    preset_count(CountIters, 32'hFFFF_FFE0);
    pulse_count_evt(1'b1, 15);
    pulse_count_evt(1'b1, 16);
    check_eq(count_model[CountIters], CountMax, "model iteration sum at saturation");
    check_counts("iteration sum at saturation");
    pulse_count_evt(1'b1, 31);
    pulse_count_evt(1'b1, 1);
    check_counts("iteration sum past saturation");
    preset_count(CountIters, 32'hFFFF_FFF0);
    pulse_count_evt(1'b1, 31);
    check_counts("iteration sum saturated by one step");

    // Counting again after a clear
    clear_counts();
    pulse_count_evt(1'b1, 5);
    pulse_count_evt(1'b0, 0);
    check_counts("after a clear from saturation");
    clear_counts();
  endtask

  // ===========================================================================
  // Early-termination rule counters
  // ===========================================================================

  localparam rule_e StopRules[3] = '{RULE_STALL, RULE_THRESHOLD, RULE_FROZEN};

  // A decode stopped by a rule, failed or passed by its check-only pass
  function automatic jobq_evt_t rule_evt(input rule_e rule, input bit fail, input int iters);
    jobq_evt_t e;
    e         = '0;
    e.cpl     = 1'b1;
    e.decoded = 1'b1;
    e.rule    = rule;
    e.iters   = ITER_W'(iters);
    e.fail    = fail;
    return e;
  endfunction

  task automatic pulse_rule_evt(input rule_e rule, input bit fail, input int iters);
    model_evt(rule_evt(rule, fail, iters));
    pulse_evt(rule_evt(rule, fail, iters));
  endtask

  // Events on consecutive edges, the three rules in turn and every fourth
  // one passed by its check-only pass
  task automatic stream_rule_evts(input int count, input int first);
    for (int i = 0; i < count; i++) begin
      jobq_evt_t e;
      e = rule_evt(StopRules[(first+i)%3], (first + i) % 4 != 3, (5 * (first + i) + 1) % 32);
      model_evt(e);
      evt <= e;
      @(posedge clk);
    end
    evt <= '0;
    @(posedge clk);
  endtask

  task automatic test_rule_counters();
    clear_counts();

    // One stop, one success after a rule and one failure at the cap
    pulse_rule_evt(RULE_STALL, 1'b1, 9);
    pulse_rule_evt(RULE_FROZEN, 1'b0, 4);
    pulse_rule_evt(RULE_NONE, 1'b1, 20);
    check_counts("rule events");
    check_eq(count_model[CountStall], 32'd1, "model stall count");
    check_eq(count_model[CountFrozen], 32'd1, "model frozen count of a success");
    check_eq(count_model[CountThreshold], 32'd0, "model threshold count");
    check_eq(count_model[CountFails], 32'd2, "model fails");

    // Each write clears its own counter only
    stream_rule_evts(12, 0);
    check_counts("before the clears");
    foreach (CountAddr[k]) begin
      if (rule_count(k)) begin
        wr(CountAddr[k], 32'hFFFF_FFFF, OKAY, "rule counter clear");
        count_model[k] = '0;
        check_counts($sformatf("after the clear of 0x%04h", CountAddr[k]));
      end
    end

    // A clear in the cycle of an increment leaves zero
    pulse_rule_evt(RULE_STALL, 1'b1, 3);
    rd(REG_CNT_STOP_STALL, 32'd1, OKAY, "CNT_STOP_STALL before race");
    begin
      int         hits;
      logic [1:0] resp;
      hits = stop_clear_hits;
      awvalid <= 1'b1;
      awaddr  <= REG_CNT_STOP_STALL;
      wvalid  <= 1'b1;
      wdata   <= 32'h0;
      evt     <= rule_evt(RULE_STALL, 1'b1, 3);
      model_evt(rule_evt(RULE_STALL, 1'b1, 3));
      count_model[CountStall] = '0;
      @(posedge clk);
      awvalid <= 1'b0;
      wvalid  <= 1'b0;
      evt     <= '0;
      take_b(resp);
      check(hits + 1 == stop_clear_hits, "rule clear and increment met in one cycle");
      check_eq(32'(resp), 32'(OKAY), "rule counter clear resp");
    end
    check_counts("after the rule clear race");

    // Each counts on from below the point where its low half fills, across
    // the carry into the upper half
    foreach (CountAddr[k]) begin
      if (rule_count(k)) preset_count(k, 32'h0000_FF00);
    end
    stream_rule_evts(3 * 255, 0);
    check_counts("rule counters below the carry");
    foreach (CountAddr[k]) begin
      if (rule_count(k)) check_eq(count_model[k], 32'h0000_FFFF, "model below the carry");
    end
    stream_rule_evts(3, 0);
    check_counts("rule counters at the carry");
    foreach (CountAddr[k]) begin
      if (rule_count(k)) check_eq(count_model[k], 32'h0001_0000, "model at the carry");
    end
    stream_rule_evts(6, 0);
    check_counts("rule counters past the carry");

    // Saturation from presets near the top
    foreach (CountAddr[k]) begin
      if (rule_count(k)) preset_count(k, 32'hFFFE_FFFE);
    end
    stream_rule_evts(6, 0);
    check_counts("rule counters across the carry below the top");
    foreach (CountAddr[k]) begin
      if (rule_count(k)) preset_count(k, 32'hFFFF_FFFD);
    end
    stream_rule_evts(9, 0);
    check_counts("rule counters at saturation");
    foreach (CountAddr[k]) begin
      if (rule_count(k)) check_eq(count_model[k], CountMax, "model at saturation");
    end
    stream_rule_evts(9, 1);
    check_counts("rule counters past saturation");
    clear_counts();
    stream_rule_evts(3, 0);
    check_counts("rule counters after a clear from saturation");
    clear_counts();
  endtask

  // Reserved bits read as 0 and every set reaches the job queue on its own
  task automatic test_et_sets();
    logic [31:0] words[3];
    words = '{32'hFFFF_FFFF, 32'h0155_0A5A, 32'hFC00_E000};
    for (int s = 1; s <= 3; s++) begin
      wr(et_set_addr(s), words[s-1], OKAY, "ET_SET write");
    end
    for (int s = 1; s <= 3; s++) begin
      rd(et_set_addr(s), words[s-1] & EtSetUsed, OKAY, $sformatf("ET_SET%0d read back", s));
      check(cfg.et_sets[s-1] == et_set_rules(words[s-1]), $sformatf("cfg ET_SET%0d", s));
    end
    check_eq(words[2] & EtSetUsed, 32'h0, "third word holds reserved bits only");
    wr(et_set_addr(2), 32'h0000_0001, OKAY, "ET_SET2 stall window only");
    rd(et_set_addr(1), EtSetUsed, OKAY, "ET_SET1 kept");
    rd(et_set_addr(2), 32'h0000_0001, OKAY, "ET_SET2 rewritten");
    check(cfg.et_sets[1] == et_set_rules(32'h1) && cfg.et_sets[0] == et_set_rules(EtSetUsed),
          "cfg after a rewrite");
    for (int s = 1; s <= 3; s++) wr(et_set_addr(s), 32'h0, OKAY, "ET_SET clear");
    check(cfg.et_sets == '0, "cfg rule sets cleared");
  endtask

  // The worst latency is compared by halves, so the cases differ in one
  // half only
  task automatic test_latency_max();
    logic [31:0] latencies[$] = '{
      32'h0000_FFFF,
      32'h0001_0000,
      32'h0000_FFFF,
      32'h0001_0001,
      32'h0001_0000,
      32'h0002_0000,
      32'hFFFE_FFFF,
      32'hFFFF_0000,
      32'hFFFF_FFFE,
      32'hFFFF_FFFF,
      32'hFFFF_FFFE,
      32'h0000_0001
    };
    logic [31:0] worst;
    wr(REG_CNT_LAT_MAX, 32'h0, OKAY, "CNT_LAT_MAX clear");
    worst = '0;
    foreach (latencies[i]) begin
      jobq_evt_t e;
      e         = cpl_evt(1, 3, 0, 0, i % 2 == 1);
      e.latency = latencies[i];
      pulse_evt(e);
      if (latencies[i] > worst) worst = latencies[i];
      rd(REG_CNT_LAT_MAX, worst, OKAY, $sformatf("CNT_LAT_MAX after 0x%08h", latencies[i]));
    end
    wr(REG_CNT_LAT_MAX, 32'h0, OKAY, "CNT_LAT_MAX clear");
    clear_counts();
  endtask

  task automatic test_irq();
    jobq_evt_t e;
    wr(REG_IRQ_STATUS, 32'h3F, OKAY, "IRQ_STATUS clear all");
    rd(REG_IRQ_STATUS, 32'h0, OKAY, "IRQ_STATUS clear");

    // Each cause sets its bit, and irq follows the enable
    e     = '0;
    e.cpl = 1'b1;
    pulse_evt(e);
    e     = '0;
    e.err = 1'b1;
    pulse_evt(e);
    e      = '0;
    e.fail = 1'b1;
    pulse_evt(e);
    e      = '0;
    e.drop = 1'b1;
    pulse_evt(e);
    e       = '0;
    e.fatal = 1'b1;
    pulse_evt(e);
    rd(REG_IRQ_STATUS, 32'h1F, OKAY, "IRQ_STATUS causes");
    check(irq == 1'b0, "irq low while disabled");
    for (int b = 0; b < IRQ_W - 1; b++) begin
      wr(REG_IRQ_ENABLE, 32'(1 << b), OKAY, "IRQ_ENABLE one cause");
      repeat (2) @(posedge clk);
      check(irq == 1'b1, $sformatf("irq for cause %0d", b));
    end
    wr(REG_IRQ_ENABLE, 32'h20, OKAY, "IRQ_ENABLE code only");
    repeat (2) @(posedge clk);
    check(irq == 1'b0, "irq low for a clear cause");

    // Write one to clear, and fatal_clear on bit 4
    begin
      int fatal_before;
      fatal_before = fatal_clear_seen;
      wr(REG_IRQ_STATUS, 32'h0000_0005, OKAY, "IRQ_STATUS W1C");
      rd(REG_IRQ_STATUS, 32'h1A, OKAY, "IRQ_STATUS after W1C");
      check(fatal_clear_seen == fatal_before, "no fatal_clear without bit 4");
      wr(REG_IRQ_STATUS, 32'h0000_0010, OKAY, "IRQ_STATUS W1C fatal");
      rd(REG_IRQ_STATUS, 32'h0A, OKAY, "IRQ_STATUS after fatal clear");
      check(fatal_clear_seen == fatal_before + 1, "fatal_clear pulse");
      wr(REG_IRQ_STATUS, 32'hFFFF_FFFF, OKAY, "IRQ_STATUS W1C all");
      rd(REG_IRQ_STATUS, 32'h0, OKAY, "IRQ_STATUS empty");
    end

    // An event in the cycle of its clear keeps the cause set
    begin
      int         hits;
      logic [1:0] resp;
      hits  = irq_set_clear_hits;
      e     = '0;
      e.cpl = 1'b1;
      awvalid <= 1'b1;
      awaddr  <= REG_IRQ_STATUS;
      wvalid  <= 1'b1;
      wdata   <= 32'h1;
      evt     <= e;
      @(posedge clk);
      awvalid <= 1'b0;
      wvalid  <= 1'b0;
      evt     <= '0;
      take_b(resp);
      check(hits + 1 == irq_set_clear_hits, "clear and set met in one cycle");
      rd(REG_IRQ_STATUS, 32'h1, OKAY, "set wins over W1C");
    end
    wr(REG_IRQ_ENABLE, 32'h1, OKAY, "IRQ_ENABLE cpl");
    repeat (2) @(posedge clk);
    check(irq == 1'b1, "irq with cpl enabled");
    wr(REG_IRQ_STATUS, 32'h1, OKAY, "IRQ_STATUS W1C cpl");
    repeat (2) @(posedge clk);
    check(irq == 1'b0, "irq drops after W1C");
    wr(REG_IRQ_ENABLE, 32'h0, OKAY, "IRQ_ENABLE off");

    // A success after a rule is no failure, a stop by a rule is one
    wr(REG_IRQ_STATUS, 32'h3F, OKAY, "IRQ_STATUS clear all");
    pulse_evt(rule_evt(RULE_THRESHOLD, 1'b0, 6));
    rd(REG_IRQ_STATUS, 32'h1, OKAY, "IRQ_STATUS after a success after a rule");
    pulse_evt(rule_evt(RULE_THRESHOLD, 1'b1, 6));
    rd(REG_IRQ_STATUS, 32'h5, OKAY, "IRQ_STATUS after a stop");
    wr(REG_IRQ_STATUS, 32'h3F, OKAY, "IRQ_STATUS clear all");
    clear_counts();
  endtask

  task automatic test_code_rw();
    load_code(3, 1'b0, 16, 6, 3);
    rd(hdr_addr(3), hdr_word(0, 16, 6, 3), OKAY, "CODE_HDR read back");
    wr(hdr_addr(4), 32'hFFFF_FFFF, OKAY, "CODE_HDR all ones");
    rd(hdr_addr(4), 32'h073F_FF01, OKAY, "CODE_HDR fields only");
    wr(blk_addr(4, 5, 31), 32'hFFFF_FFFF, OKAY, "CODE_BLK all ones");
    rd(blk_addr(4, 5, 31), 32'h0000_9FFF, OKAY, "CODE_BLK fields only");
    rd(blk_addr(4, 5, 30), 32'h0, OKAY, "CODE_BLK neighbour untouched");
    wr(blk_addr(4, 5, 31), 32'h0, OKAY, "CODE_BLK clear");
    for (int l = 0; l < 3; l++) begin
      for (int j = 0; j < 6; j++) begin
        rd(blk_addr(3, l, j), 32'(blk_model[3][l][j]), OKAY, "CODE_BLK read back");
      end
    end
    check(code_hdr[3] == code_hdr_t'({1'b0, 8'd16, 6'd6, 3'd3}), "hdr_o");
  endtask

  task automatic test_commit();
    code_row_t row;

    // Accepted codes
    load_code(1, 1'b0, 16, 6, 3);
    commit(1, 1'b1, "GF(4) code");
    check(code_hdr[1] == code_hdr_t'({1'b0, 8'd16, 6'd6, 3'd3}), "hdr_o fields");
    load_code(2, 1'b0, 144, 27, 6);
    commit(2, 1'b1, "GF(4) N at 3,888");
    load_code(2, 1'b0, 8, 2, 1);
    commit(2, 1'b1, "smallest code");
    load_code(2, 1'b0, 160, 24, 6);
    commit(2, 1'b1, "Z at 160");
    load_code(2, 1'b1, 32, 32, 6);
    commit(2, HAS_GF32, "GF(32) N at 1,024");
    load_code(2, 1'b1, 8, 4, 3);
    put_blk(2, 0, 0, blk_word(1, 31, 7));
    commit(2, HAS_GF32, "GF(32) coefficient 31");

    // Header rules
    load_code(2, 1'b0, 12, 6, 3);
    commit(2, 1'b0, "Z not a multiple of 8");
    load_code(2, 1'b0, 0, 6, 3);
    commit(2, 1'b0, "Z of 0");
    load_code(2, 1'b0, 168, 6, 3);
    commit(2, 1'b0, "GF(4) Z above 160");
    load_code(2, 1'b1, 40, 6, 3);
    commit(2, 1'b0, "GF(32) Z above 32");
    load_code(2, 1'b0, 8, 1, 1);
    commit(2, 1'b0, "nb of 1");
    load_code(2, 1'b0, 8, 33, 3);
    commit(2, 1'b0, "nb above 32");
    load_code(2, 1'b0, 8, 6, 0);
    commit(2, 1'b0, "mb of 0");
    load_code(2, 1'b0, 8, 8, 7);
    commit(2, 1'b0, "mb above 6");
    load_code(2, 1'b0, 8, 3, 3);
    commit(2, 1'b0, "mb equal to nb");
    load_code(2, 1'b0, 160, 25, 3);
    commit(2, 1'b0, "GF(4) N above 3,888");
    load_code(2, 1'b0, 152, 26, 3);
    commit(2, 1'b0, "GF(4) N of 3,952");

    // Block rules
    load_code(2, 1'b0, 16, 6, 3);
    put_blk(2, 1, 2, '0);
    put_blk(2, 1, 3, '0);
    commit(2, 1'b0, "row with one block");
    load_code(2, 1'b0, 16, 6, 3);
    put_blk(2, 2, 2, '0);
    put_blk(2, 2, 3, '0);
    put_blk(2, 2, 4, '0);
    commit(2, 1'b0, "row with no block");
    load_code(2, 1'b0, 16, 4, 3);
    put_blk(2, 2, 3, '0);
    put_blk(2, 2, 4, blk_word(1, 1, 1));
    commit(2, 1'b0, "second block beyond nb does not count");
    load_code(2, 1'b0, 16, 6, 3);
    put_blk(2, 0, 1, blk_word(1, 1, 16));
    commit(2, 1'b0, "shift equal to Z");
    load_code(2, 1'b0, 16, 6, 3);
    put_blk(2, 0, 1, blk_word(1, 1, 15));
    commit(2, 1'b1, "shift Z-1");
    load_code(2, 1'b0, 16, 6, 3);
    put_blk(2, 2, 4, blk_word(1, 0, 1));
    commit(2, 1'b0, "GF(4) coefficient 0");
    load_code(2, 1'b0, 16, 6, 3);
    put_blk(2, 1, 1, blk_word(1, 4, 1));
    commit(2, 1'b0, "GF(4) coefficient 4");
    load_code(2, 1'b1, 16, 6, 3);
    put_blk(2, 1, 1, blk_word(1, 0, 1));
    commit(2, 1'b0, "GF(32) coefficient 0");

    // Ignored blocks: absent ones, rows at or beyond mb, columns at or beyond nb
    load_code(2, 1'b0, 16, 6, 3);
    put_blk(2, 0, 5, blk_word(0, 0, 200));
    put_blk(2, 3, 0, blk_word(1, 0, 200));
    put_blk(2, 5, 31, blk_word(1, 7, 255));
    put_blk(2, 1, 6, blk_word(1, 0, 200));
    put_blk(2, 1, 31, blk_word(1, 9, 100));
    commit(2, 1'b1, "ignored blocks");
    row_read(2, 1, row);
    check(row == expect_row(2, 1, 6), "row port masks columns at or beyond nb");
    check(row[6] == '0 && row[31] == '0, "masked blocks read as zero");
    rd(blk_addr(2, 1, 31), 32'(blk_word(1, 9, 100)), OKAY, "masked block still in the window");

    // A write clears valid and refused
    wr(blk_addr(2, 0, 0), 32'(blk_model[2][0][0]), OKAY, "block rewrite");
    rd(cmd_addr(2), 32'h0, OKAY, "valid cleared by block write");
    load_code(2, 1'b0, 12, 6, 3);
    commit(2, 1'b0, "refused again");
    wr(hdr_addr(2), hdr_word(0, 16, 6, 3), OKAY, "header rewrite");
    rd(cmd_addr(2), 32'h0, OKAY, "refused cleared by header write");
    check(code_valid[2] == 1'b0, "valid_o low after write");
    wr(cmd_addr(2), 32'h0, OKAY, "command write without commit");
    rd(cmd_addr(2), 32'h0, OKAY, "no commit without bit 0");

    // Refused commit raises the code cause
    wr(REG_IRQ_STATUS, 32'h3F, OKAY, "IRQ_STATUS clear");
    load_code(2, 1'b0, 12, 6, 3);
    commit(2, 1'b0, "refused for irq");
    rd(REG_IRQ_STATUS, 32'h20, OKAY, "CODE cause");
    wr(REG_IRQ_STATUS, 32'h20, OKAY, "CODE cause clear");

    // Never-written rows read as empty and refuse a commit
    wr(hdr_addr(9), hdr_word(0, 8, 4, 2), OKAY, "header only");
    put_blk(9, 0, 0, blk_word(1, 1, 0));
    put_blk(9, 0, 1, blk_word(1, 1, 0));
    commit(9, 1'b0, "unwritten row");
    row_read(9, 1, row);
    check(row == '0, "unwritten row reads empty");
  endtask

  task automatic test_lock();
    logic [1:0] resp;
    load_code(5, 1'b0, 16, 6, 3);
    commit(5, 1'b1, "lock target");
    lock <= 16'(1 << 5);
    @(posedge clk);
    wr(hdr_addr(5), hdr_word(0, 8, 4, 2), SLVERR, "header write while locked");
    wr(blk_addr(5, 0, 0), 32'(blk_word(1, 2, 3)), SLVERR, "block write while locked");
    wr(cmd_addr(5), 32'h1, SLVERR, "commit while locked");
    wr(cmd_addr(5), 32'h0, SLVERR, "command write while locked");
    rd(hdr_addr(5), hdr_word(0, 16, 6, 3), OKAY, "header unchanged");
    rd(blk_addr(5, 0, 0), 32'(blk_model[5][0][0]), OKAY, "block unchanged");
    rd(cmd_addr(5), 32'h3, OKAY, "valid and locked");
    check(code_valid[5], "still valid while locked");
    wr(hdr_addr(6), hdr_word(0, 8, 4, 2), OKAY, "other entry unlocked");
    lock <= '0;
    @(posedge clk);
    rd(cmd_addr(5), 32'h1, OKAY, "unlocked");

    // A lock raised in the cycle the write takes effect wins
    fork
      wr(hdr_addr(5), hdr_word(0, 8, 4, 2), SLVERR, "header write against same-cycle lock");
      begin
        do @(negedge clk); while (u_codetab.state_q != CT_DECODE);
        lock[5] <= 1'b1;
        @(negedge clk);
        lock[5] <= 1'b0;
      end
    join
    rd(hdr_addr(5), hdr_word(0, 16, 6, 3), OKAY, "header unchanged by same-cycle lock");
    fork
      wr(blk_addr(5, 0, 0), 32'(blk_word(1, 2, 3)), SLVERR, "block write against same-cycle lock");
      begin
        do @(negedge clk); while (u_codetab.state_q != CT_BLK_WRITE);
        lock[5] <= 1'b1;
        @(negedge clk);
        lock[5] <= 1'b0;
      end
    join
    rd(blk_addr(5, 0, 0), 32'(blk_model[5][0][0]), OKAY, "block unchanged by same-cycle lock");
    rd(cmd_addr(5), 32'h1, OKAY, "still valid");

    // A lock one cycle late does not stop the write
    fork
      axil_write(hdr_addr(6), hdr_word(0, 24, 5, 2), resp);
      begin
        do @(negedge clk); while (u_codetab.state_q != CT_DECODE);
        @(negedge clk);
        lock[6] <= 1'b1;
        @(negedge clk);
        lock[6] <= 1'b0;
      end
    join
    check_eq(32'(resp), 32'(OKAY), "write before the lock");
    rd(hdr_addr(6), hdr_word(0, 24, 5, 2), OKAY, "header written before the lock");

    // A commit whose entry locks before its result is stored gets SLVERR
    wr(blk_addr(5, 0, 0), 32'(blk_model[5][0][0]), OKAY, "invalidate");
    fork
      wr(cmd_addr(5), 32'h1, SLVERR, "commit against lock at finish");
      begin
        do @(negedge clk); while (u_codetab.state_q != CT_FINISH);
        lock[5] <= 1'b1;
        @(negedge clk);
        lock[5] <= 1'b0;
      end
    join
    rd(cmd_addr(5), 32'h0, OKAY, "commit had no effect");
    commit(5, 1'b1, "commit after unlock");
  endtask

  task automatic test_row_port();
    code_row_t row;
    code_row_t held;
    load_code(7, 1'b0, 32, 10, 6);
    put_blk(7, 4, 12, blk_word(1, 3, 5));
    commit(7, 1'b1, "row port code");
    for (int l = 0; l < 6; l++) begin
      row_read(7, l, row);
      check(row == expect_row(7, l, 10), $sformatf("row %0d", l));
    end

    // Held across window traffic
    row_read(7, 2, held);
    rd(blk_addr(7, 5, 5), 32'(blk_model[7][5][5]), OKAY, "window read after row read");
    wr(blk_addr(8, 1, 1), 32'(blk_word(1, 1, 1)), OKAY, "window write after row read");
    blk_model[8][1][1] = blk_word(1, 1, 1);
    check(row_data == held, "row data held until the next request");

    // Back-to-back row reads keep the window waiting
    fork
      begin
        for (int i = 0; i < 40; i++) begin
          row_valid <= 1'b1;
          row_code  <= 4'd7;
          row_row   <= ROW_W'(i % 6);
          @(posedge clk);
          check(row_ready, "row read accepted");
          if (i > 0) begin
            check(row_data == expect_row(7, (i - 1) % 6, 10), "pipelined row data");
          end
        end
        row_valid <= 1'b0;
      end
      begin
        repeat (2) @(posedge clk);
        wr(blk_addr(7, 5, 9), 32'(blk_word(1, 2, 6)), OKAY, "window write under row reads");
        blk_model[7][5][9] = blk_word(1, 2, 6);
        check(!row_valid, "window write waited for the row reads");
      end
    join
    rd(blk_addr(7, 5, 9), 32'(blk_word(1, 2, 6)), OKAY, "write under row reads landed");

    // Row reads in every other cycle leave no two free cycles in a row
    fork
      begin
        for (int i = 0; i < 40; i++) begin
          row_valid <= i % 2 == 0;
          row_code  <= 4'd7;
          row_row   <= ROW_W'(i % 6);
          @(posedge clk);
        end
        row_valid <= 1'b0;
      end
      begin
        repeat (3) @(posedge clk);
        wr(blk_addr(7, 5, 10), 32'(blk_word(1, 3, 7)), OKAY, "window write between row reads");
        blk_model[7][5][10] = blk_word(1, 3, 7);
        check(row_valid || u_codetab.row_fresh_q, "window write done while row reads go on");
      end
    join
    rd(blk_addr(7, 5, 10), 32'(blk_word(1, 3, 7)), OKAY, "write between row reads landed");
    rd(cmd_addr(7), 32'h0, OKAY, "write cleared valid");
  endtask

  task automatic test_orders();
    logic [ 1:0] resp;
    logic [31:0] data;
    axil_write_ord(REG_OFFSET, 32'h11, resp, 0, 3);
    check_eq(32'(resp), 32'(OKAY), "AW before W");
    rd(REG_OFFSET, 32'h11, OKAY, "AW before W data");
    axil_write_ord(REG_OFFSET, 32'h22, resp, 4, 0);
    check_eq(32'(resp), 32'(OKAY), "W before AW");
    rd(REG_OFFSET, 32'h22, OKAY, "W before AW data");
    axil_write_ord(hdr_addr(10), hdr_word(0, 40, 7, 2), resp, 0, 2);
    check_eq(32'(resp), 32'(OKAY), "window AW before W");
    axil_write_ord(blk_addr(10, 1, 3), 32'(blk_word(1, 1, 9)), resp, 3, 0);
    check_eq(32'(resp), 32'(OKAY), "window W before AW");
    blk_model[10][1][3] = blk_word(1, 1, 9);
    rd(hdr_addr(10), hdr_word(0, 40, 7, 2), OKAY, "window AW before W data");
    rd(blk_addr(10, 1, 3), 32'(blk_word(1, 1, 9)), OKAY, "window W before AW data");
    axil_write_ord(16'h002C, 32'h1, resp, 2, 0);
    check_eq(32'(resp), 32'(SLVERR), "unmapped W before AW");

    // One write outstanding: a second address waits for the response
    awvalid <= 1'b1;
    awaddr  <= REG_OFFSET;
    wvalid  <= 1'b1;
    wdata   <= 32'h33;
    @(posedge clk);
    awvalid <= 1'b1;
    awaddr  <= REG_FRAME_TIMEOUT;
    wvalid  <= 1'b1;
    wdata   <= 32'h44;
    for (int k = 0; k < 6; k++) begin
      @(posedge clk);
      check(!awready && !wready, "second write held off");
      if (k > 0) check(bvalid && bresp == OKAY, "first response held");
    end
    bready <= 1'b1;
    @(posedge clk);
    bready <= 1'b0;
    do @(posedge clk); while (!(awready && wready));
    awvalid <= 1'b0;
    wvalid  <= 1'b0;
    take_b(resp);
    check_eq(32'(resp), 32'(OKAY), "second write");
    rd(REG_OFFSET, 32'h33, OKAY, "first write data");
    rd(REG_FRAME_TIMEOUT, 32'h44, OKAY, "second write data");

    // Read response held under backpressure
    arvalid <= 1'b1;
    araddr  <= REG_FRAME_TIMEOUT;
    @(posedge clk);
    arvalid <= 1'b0;
    repeat (5) begin
      @(posedge clk);
      check(!arready, "one read outstanding");
    end
    check(rvalid && rdata == 32'h44, "read response held");
    rready <= 1'b1;
    @(posedge clk);
    rready <= 1'b0;
    @(posedge clk);
    check(!rvalid, "read response taken");

    // Read and write of the window at once
    fork
      wr(blk_addr(11, 2, 2), 32'(blk_word(1, 3, 3)), OKAY, "window write beside read");
      rd(blk_addr(10, 1, 3), 32'(blk_word(1, 1, 9)), OKAY, "window read beside write");
    join
    blk_model[11][2][2] = blk_word(1, 3, 3);
    fork
      wr(REG_OFFSET, 32'h7, OKAY, "register write beside window read");
      axil_read(blk_addr(11, 2, 2), data, resp);
    join
    check_eq(data, 32'(blk_word(1, 3, 3)), "window read beside register write");
  endtask

  task automatic test_random_traffic(input int count);
    logic [ 1:0] resp;
    logic [31:0] data;
    b_stall_max = 4;
    r_stall_max = 4;
    for (int i = 0; i < count; i++) begin
      int          c;
      int          l;
      int          j;
      int          aw_delay;
      int          w_delay;
      logic [15:0] word;
      c    = $urandom_range(15, 11);
      l    = $urandom_range(5, 0);
      j    = $urandom_range(31, 0);
      word = blk_word(1'($urandom_range(1, 0)), $urandom_range(31, 0), $urandom_range(255, 0));
      if ($urandom_range(1, 0) == 1) begin
        aw_delay = $urandom_range(3, 0);
        w_delay  = $urandom_range(3, 0);
        axil_write_ord(blk_addr(c, l, j), 32'(word), resp, aw_delay, w_delay);
        check_eq(32'(resp), 32'(OKAY), "random block write");
        blk_model[c][l][j] = word;
      end else begin
        axil_read(blk_addr(c, l, j), data, resp);
        check_eq(data, 32'(blk_model[c][l][j]), "random block read");
      end
    end
    b_stall_max = 0;
    r_stall_max = 0;
  endtask

  task automatic test_reset_again();
    load_code(12, 1'b0, 16, 6, 3);
    commit(12, 1'b1, "before reset");
    wr(REG_OFFSET, 32'h9, OKAY, "before reset");
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    check(quiet() && !ct_refused && code_valid == '0, "valid and ready low in reset");
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    rd(cmd_addr(12), 32'h0, OKAY, "entry invalid after reset");
    rd(blk_addr(12, 0, 0), 32'h0, OKAY, "block reads zero after reset");
    rd(REG_OFFSET, 32'h1, OKAY, "OFFSET after reset");
    for (int c = 0; c < NUM_CODES; c++) begin
      for (int l = 0; l < MAX_ROWS; l++) begin
        for (int j = 0; j < MAX_COLS; j++) blk_model[c][l][j] = '0;
      end
    end
  endtask

  task automatic report(input string name);
    $display("%s: %0d passed, %0d failed at %0t", name, passed, failed, $time);
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    stat      = '0;
    stat.idle = 1'b1;
    evt       = '0;
    for (int c = 0; c < NUM_CODES; c++) begin
      for (int l = 0; l < MAX_ROWS; l++) begin
        for (int j = 0; j < MAX_COLS; j++) blk_model[c][l][j] = '0;
      end
    end

    // Reset falls before the first rising edge, so the reset registers see it
    #0.5 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    check(quiet(), "valid and ready low in reset");
    rst_n <= 1'b1;
    @(posedge clk);
    check(!awready && !arready && !row_ready, "ready low in the first cycle after reset");
    @(posedge clk);

    test_reset_values();
    report("reset_values");
    test_rw_registers();
    report("rw_registers");
    test_rings();
    report("rings");
    test_status();
    report("status");
    test_slverr();
    report("slverr");
    test_harq();
    report("harq");
    test_counters();
    report("counters");
    test_counter_carry();
    report("counter_carry");
    test_counter_saturation();
    report("counter_saturation");
    test_rule_counters();
    report("rule_counters");
    test_et_sets();
    report("et_sets");
    test_latency_max();
    report("latency_max");
    test_irq();
    report("irq");
    test_code_rw();
    report("code_rw");
    test_commit();
    report("commit");
    test_lock();
    report("lock");
    test_row_port();
    report("row_port");
    test_orders();
    report("orders");
    test_random_traffic(300);
    report("random_traffic");
    test_reset_again();
    report("reset_again");

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  initial begin
    #2000000;
    $error("timeout");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

endmodule
