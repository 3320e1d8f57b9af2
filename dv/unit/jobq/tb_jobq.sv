// =============================================================================
// tb_jobq.sv : job queue unit testbench
// =============================================================================

module tb;
  import erw_pkg::*;

  // ===========================================================================
  // Clock, reset and cycle count
  // ===========================================================================

  logic        clk_i = 1'b0;
  logic        rst_ni;
  int unsigned cycle = 0;

  always #1 clk_i = ~clk_i;

  // Reset rises and falls again before the first rising clock edge, so the
  // reset registers see a falling edge whatever the order of the processes
  // at time zero
  initial begin
    #0.2 rst_ni = 1'b1;
    #0.3 rst_ni = 1'b0;
  end

  always @(posedge clk_i) cycle <= cycle + 1;

  // ===========================================================================
  // Design under test
  // ===========================================================================

  logic                        m_axi_awvalid;
  logic                        m_axi_awready;
  logic       [  AXI_ID_W-1:0] m_axi_awid;
  logic       [AXI_ADDR_W-1:0] m_axi_awaddr;
  logic       [           7:0] m_axi_awlen;
  logic       [           2:0] m_axi_awsize;
  logic       [           1:0] m_axi_awburst;
  logic       [           3:0] m_axi_awcache;
  logic       [           2:0] m_axi_awprot;
  logic                        m_axi_wvalid;
  logic                        m_axi_wready;
  logic       [AXI_DATA_W-1:0] m_axi_wdata;
  logic       [AXI_STRB_W-1:0] m_axi_wstrb;
  logic                        m_axi_wlast;
  logic                        m_axi_bvalid;
  logic                        m_axi_bready;
  logic       [           1:0] m_axi_bresp;
  logic                        m_axi_arvalid;
  logic                        m_axi_arready;
  logic       [  AXI_ID_W-1:0] m_axi_arid;
  logic       [AXI_ADDR_W-1:0] m_axi_araddr;
  logic       [           7:0] m_axi_arlen;
  logic       [           2:0] m_axi_arsize;
  logic       [           1:0] m_axi_arburst;
  logic       [           3:0] m_axi_arcache;
  logic       [           2:0] m_axi_arprot;
  logic                        m_axi_rvalid;
  logic                        m_axi_rready;
  logic       [AXI_DATA_W-1:0] m_axi_rdata;
  logic       [           1:0] m_axi_rresp;

  csr_cfg_t                    cfg;
  csr_cfg_t                    cfg_dut;
  jobq_stat_t                  stat;
  jobq_evt_t                   evt;
  logic       [ NUM_CODES-1:0] code_valid;
  code_hdr_t  [ NUM_CODES-1:0] code_hdr;
  logic       [ NUM_CODES-1:0] code_enc_ok;
  logic                        enc_ready;
  logic       [ NUM_CODES-1:0] code_lock;
  logic       [ NUM_CODES-1:0] dut_code_valid;
  code_hdr_t  [ NUM_CODES-1:0] dut_code_hdr;
  logic       [ NUM_CODES-1:0] dut_code_enc_ok;

  logic                        frm_head_valid;
  logic       [    SLOT_W-1:0] frm_slot;
  logic       [     SEQ_W-1:0] frm_seq;
  logic                        frm_act_valid;
  frm_act_t                    frm_act;
  logic                        frm_last;
  logic       [     LAT_W-1:0] frm_last_lat;
  logic                        frm_done_valid;
  frm_done_t                   frm_done;
  logic                        dec_cmd_valid;
  logic                        dec_cmd_ready;
  dec_cmd_t                    dec_cmd;
  logic                        dec_done_valid;
  dec_done_t                   dec_done;
  logic                        out_cmd_valid;
  logic                        out_cmd_ready;
  out_cmd_t                    out_cmd;
  logic                        out_done_valid;
  out_done_t                   out_done;

  erw_jobq u_dut (
    .clk_i           (clk_i),
    .arst_ni         (rst_ni),
    .m_axi_awvalid_o (m_axi_awvalid),
    .m_axi_awready_i (m_axi_awready),
    .m_axi_awid_o    (m_axi_awid),
    .m_axi_awaddr_o  (m_axi_awaddr),
    .m_axi_awlen_o   (m_axi_awlen),
    .m_axi_awsize_o  (m_axi_awsize),
    .m_axi_awburst_o (m_axi_awburst),
    .m_axi_awcache_o (m_axi_awcache),
    .m_axi_awprot_o  (m_axi_awprot),
    .m_axi_wvalid_o  (m_axi_wvalid),
    .m_axi_wready_i  (m_axi_wready),
    .m_axi_wdata_o   (m_axi_wdata),
    .m_axi_wstrb_o   (m_axi_wstrb),
    .m_axi_wlast_o   (m_axi_wlast),
    .m_axi_bvalid_i  (m_axi_bvalid),
    .m_axi_bready_o  (m_axi_bready),
    .m_axi_bid_i     ('0),
    .m_axi_bresp_i   (m_axi_bresp),
    .m_axi_arvalid_o (m_axi_arvalid),
    .m_axi_arready_i (m_axi_arready),
    .m_axi_arid_o    (m_axi_arid),
    .m_axi_araddr_o  (m_axi_araddr),
    .m_axi_arlen_o   (m_axi_arlen),
    .m_axi_arsize_o  (m_axi_arsize),
    .m_axi_arburst_o (m_axi_arburst),
    .m_axi_arcache_o (m_axi_arcache),
    .m_axi_arprot_o  (m_axi_arprot),
    .m_axi_rvalid_i  (m_axi_rvalid),
    .m_axi_rready_o  (m_axi_rready),
    .m_axi_rid_i     ('0),
    .m_axi_rdata_i   (m_axi_rdata),
    .m_axi_rresp_i   (m_axi_rresp),
    .m_axi_rlast_i   (1'b1),
    .cfg_i           (cfg_dut),
    .stat_o          (stat),
    .evt_o           (evt),
    .code_valid_i    (dut_code_valid),
    .code_hdr_i      (dut_code_hdr),
    .code_enc_ok_i   (dut_code_enc_ok),
    .code_lock_o     (code_lock),
    .frm_head_valid_i(frm_head_valid),
    .frm_slot_i      (frm_slot),
    .frm_seq_i       (frm_seq),
    .frm_act_valid_o (frm_act_valid),
    .frm_act_o       (frm_act),
    .frm_last_i      (frm_last),
    .frm_last_lat_i  (frm_last_lat),
    .frm_done_valid_i(frm_done_valid),
    .frm_done_i      (frm_done),
    .dec_cmd_valid_o (dec_cmd_valid),
    .dec_cmd_ready_i (dec_cmd_ready),
    .dec_cmd_o       (dec_cmd),
    .dec_done_valid_i(dec_done_valid),
    .dec_done_i      (dec_done),
    .out_cmd_valid_o (out_cmd_valid),
    .out_cmd_ready_i (out_cmd_ready),
    .out_cmd_o       (out_cmd),
    .out_done_valid_i(out_done_valid),
    .out_done_i      (out_done),
    .harq_valid_i    (proc_valid),
    .harq_q32_i      (proc_q32),
    .harq_z_i        (proc_z),
    .harq_n_i        (proc_n),
    .hl_start_o      (hl_start),
    .hl_proc_o       (hl_proc),
    .hl_rows_o       (hl_rows),
    .hl_ctx_o        (hl_ctx),
    .hl_q32_o        (hl_q32),
    .hl_done_i       (hl_done),
    .harq_end_o      (harq_end),
    .harq_end_proc_o (harq_end_proc),
    .harq_end_ok_o   (harq_end_ok),
    .harq_end_q32_o  (harq_end_q32),
    .harq_end_z_o    (harq_end_z),
    .harq_end_n_o    (harq_end_n),
    .enc_ready_i     (enc_ready)
  );

  // ===========================================================================
  // Results
  // ===========================================================================

  int    passed = 0;
  int    failed = 0;
  int    test_errors = 0;
  string test_name;

  task automatic check(input bit cond, input string msg);
    if (!cond) begin
      test_errors++;
      $display("[%0d] %s: FAIL %s", cycle, test_name, msg);
    end
  endtask

  task automatic begin_test(input string name);
    test_name   = name;
    test_errors = 0;
  endtask

  task automatic end_test();
    if (test_errors == 0) begin
      passed++;
      $display("%s: pass", test_name);
    end else begin
      failed++;
      $display("%s: FAIL (%0d)", test_name, test_errors);
    end
  endtask

  // ===========================================================================
  // Memory and AXI subordinate
  // ===========================================================================

  localparam logic [AXI_ADDR_W-1:0] RING_BASE_ADDR[4] = '{
    32'h0001_0000,
    32'h0002_0000,
    32'h0003_0000,
    32'h0008_0000
  };

  logic [AXI_DATA_W-1:0] mem                 [logic [27:0]];

  int                    ready_pct = 70;
  bit                    rd_err_next = 1'b0;
  bit                    rd_hold = 1'b0;
  logic [           1:0] rd_err_resp = 2'b10;
  bit                    wr_err_next = 1'b0;
  logic [           1:0] wr_err_resp = 2'b10;
  logic [AXI_ADDR_W-1:0] ar_log              [$];
  logic [AXI_ADDR_W-1:0] rd_pending          [$];
  logic [AXI_ADDR_W-1:0] aw_pending          [$];
  logic [AXI_DATA_W-1:0] w_pending           [$];
  int                    b_owed = 0;
  cpl_t                  cpl_log             [$];
  int                    cpl_cycle           [$];
  int                    attr_errors = 0;

  function automatic logic [AXI_DATA_W-1:0] mem_read(input logic [AXI_ADDR_W-1:0] addr);
    if (mem.exists(addr[31:4])) return mem[addr[31:4]];
    return '0;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m_axi_arready <= 1'b0;
      m_axi_rvalid  <= 1'b0;
      m_axi_rdata   <= '0;
      m_axi_rresp   <= '0;
      m_axi_awready <= 1'b0;
      m_axi_wready  <= 1'b0;
      m_axi_bvalid  <= 1'b0;
      m_axi_bresp   <= '0;
      rd_pending.delete();
      aw_pending.delete();
      w_pending.delete();
      b_owed = 0;
    end else begin
      // Address read
      if (m_axi_arvalid && m_axi_arready) begin
        rd_pending.push_back(m_axi_araddr);
        ar_log.push_back(m_axi_araddr);
        if (m_axi_arlen != 0 || m_axi_arsize != 3'd4 || m_axi_arburst != 2'b01 ||
            m_axi_arcache != 4'b0011 || m_axi_arid != 0 || m_axi_arprot != 0) begin
          attr_errors++;
        end
      end
      m_axi_arready <= ($urandom_range(99) < ready_pct);

      // Read data
      if (m_axi_rvalid && m_axi_rready) begin
        m_axi_rvalid <= 1'b0;
      end else if (!m_axi_rvalid && rd_pending.size() > 0 && !rd_hold) begin
        if ($urandom_range(99) < ready_pct) begin
          m_axi_rvalid <= 1'b1;
          m_axi_rdata  <= mem_read(rd_pending.pop_front());
          m_axi_rresp  <= rd_err_next ? rd_err_resp : 2'b00;
          rd_err_next = 1'b0;
        end
      end

      // Record writes
      if (m_axi_awvalid && m_axi_awready) begin
        aw_pending.push_back(m_axi_awaddr);
        if (m_axi_awlen != 0 || m_axi_awsize != 3'd4 || m_axi_awburst != 2'b01 ||
            m_axi_awcache != 4'b0011 || m_axi_awid != 0 || m_axi_awprot != 0) begin
          attr_errors++;
        end
      end
      if (m_axi_wvalid && m_axi_wready) begin
        w_pending.push_back(m_axi_wdata);
        if (m_axi_wstrb != '1 || !m_axi_wlast) attr_errors++;
      end
      m_axi_awready <= ($urandom_range(99) < ready_pct);
      m_axi_wready  <= ($urandom_range(99) < ready_pct);
      if (aw_pending.size() > 0 && w_pending.size() > 0) begin
        logic [AXI_ADDR_W-1:0] addr;
        logic [AXI_DATA_W-1:0] data;
        addr = aw_pending.pop_front();
        data = w_pending.pop_front();
        if (!wr_err_next) begin
          mem[addr[31:4]] = data;
          cpl_log.push_back(cpl_t'(data));
          cpl_cycle.push_back(cycle);
        end
        b_owed++;
      end

      // Write response
      if (m_axi_bvalid && m_axi_bready) begin
        m_axi_bvalid <= 1'b0;
      end else if (!m_axi_bvalid && b_owed > 0 && $urandom_range(99) < ready_pct) begin
        m_axi_bvalid <= 1'b1;
        m_axi_bresp  <= wr_err_next ? wr_err_resp : 2'b00;
        wr_err_next = 1'b0;
        b_owed--;
      end
    end
  end

  // ===========================================================================
  // Intake stand-in
  // ===========================================================================

  typedef struct {
    int     slot;
    int     seq;
    int     beats;
    bit     len_err;
    longint last_wait;
  } frame_t;

  frame_t   frame_q             [        $];
  bit       head_at_done = 1'b0;
  int       frm_state = 0;
  int       frm_count = 0;
  bit       frm_accepted;
  bit       frm_ctx;
  bit       frm_len_err;
  bit       frm_enc;
  int       done_delay          [        $];
  bit       done_ctx            [        $];
  bit       done_enc            [        $];
  bit       done_err            [        $];
  int       acts_accept = 0;
  int       acts_drop = 0;
  int       drops_seen = 0;
  longint   last_cycle          [NUM_SLOTS];
  longint   frm_wait;
  int       frm_slot_cur;
  frm_act_t act_log             [        $];
  int       act_slot_log        [        $];
  int       act_edge_log        [        $];

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frm_head_valid <= 1'b0;
      frm_slot       <= '0;
      frm_seq        <= '0;
      frm_last       <= 1'b0;
      frm_last_lat   <= '0;
      frm_done_valid <= 1'b0;
      frm_done       <= '0;
      frm_state = 0;
      done_delay.delete();
      done_ctx.delete();
      done_enc.delete();
      done_err.delete();
    end else begin
      frm_last       <= 1'b0;
      frm_last_lat   <= LAT_W'($urandom());
      frm_done_valid <= 1'b0;
      if (evt.drop) drops_seen++;

      case (frm_state)
        // Like the intake, the next frame is offered only after the previous
        // one has reported its end. The intake can offer it on the edge after
        // the report, which head_at_done copies; otherwise the stand-in waits
        // one edge more.
        0: begin
          if (frame_q.size() > 0 && done_delay.size() == 0 && (!frm_done_valid || head_at_done))
          begin
            frm_head_valid <= 1'b1;
            frm_slot       <= SLOT_W'(frame_q[0].slot);
            frm_seq        <= SEQ_W'(frame_q[0].seq);
            frm_state = 1;
          end
        end
        1: begin
          if (frm_act_valid) begin
            frame_t f;
            f = frame_q.pop_front();
            act_log.push_back(frm_act);
            act_slot_log.push_back(f.slot);
            act_edge_log.push_back(int'(cycle));
            frm_head_valid <= 1'b0;
            frm_accepted = frm_act.act == FRM_ACCEPT;
            frm_ctx      = frm_act.ctx;
            frm_enc      = frm_act.enc;
            frm_slot_cur = f.slot;
            frm_len_err  = f.len_err;
            frm_count    = f.beats;
            frm_wait     = f.last_wait;
            if (frm_accepted) acts_accept++;
            else acts_drop++;
            frm_state = 2;
          end
        end
        default: begin
          if (frm_count > 1) begin
            frm_count--;
          end else begin
            if (frm_accepted) begin
              // The intake raises frm_last in the cycle after it took the
              // last beat, where the latency already counts one. A beat that
              // waited in the skid register came through the port frm_wait
              // cycles earlier, which the report adds.
              frm_last     <= 1'b1;
              frm_last_lat <= lat_sat(frm_wait + 1);
              last_cycle[frm_slot_cur] = longint'(cycle) - 1 - frm_wait;
              done_delay.push_back(cycle + 4);
              done_ctx.push_back(frm_ctx);
              done_enc.push_back(frm_enc);
              done_err.push_back(frm_len_err);
            end
            frm_state = 0;
          end
        end
      endcase

      if (done_delay.size() > 0 && cycle >= done_delay[0]) begin
        void'(done_delay.pop_front());
        frm_done_valid   <= 1'b1;
        frm_done.ctx     <= done_ctx.pop_front();
        frm_done.enc     <= done_enc.pop_front();
        frm_done.dropped <= 1'b0;
        frm_done.len_err <= done_err.pop_front();
      end
    end
  end

  task automatic send_frame(input int slot, input int seq, input int beats = 4,
                            input bit len_err = 1'b0, input longint last_wait = 0);
    frame_t f;
    f.slot      = slot;
    f.seq       = seq;
    f.beats     = beats;
    f.len_err   = len_err;
    f.last_wait = last_wait;
    frame_q.push_back(f);
  endtask

  // ===========================================================================
  // HARQ process stand-in
  // ===========================================================================

  logic [ NUM_PROC-1:0]            proc_valid;
  logic [ NUM_PROC-1:0]            proc_q32;
  logic [ NUM_PROC-1:0][  Z_W-1:0] proc_z;
  logic [ NUM_PROC-1:0][POS_W-1:0] proc_n;
  logic                            hl_start;
  logic [   PROC_W-1:0]            hl_proc;
  logic [HARQ_ROW_AW:0]            hl_rows;
  logic                            hl_ctx;
  logic                            hl_q32;
  logic                            hl_done;
  logic                            harq_end;
  logic [   PROC_W-1:0]            harq_end_proc;
  logic                            harq_end_ok;
  logic                            harq_end_q32;
  logic [      Z_W-1:0]            harq_end_z;
  logic [    POS_W-1:0]            harq_end_n;
  int                              load_time = 12;
  bit                              verbose = 1'b0;
  int                              load_left;
  int                              load_log       [$];
  int                              load_rows      [$];
  int                              load_ctx_log   [$];
  int                              load_cycle     [$];
  int                              harq_end_log   [$];

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      proc_valid <= '0;
      proc_q32   <= '0;
      proc_z     <= '0;
      proc_n     <= '0;
      hl_done    <= 1'b0;
      load_left = 0;
    end else begin
      hl_done <= 1'b0;
      if (harq_end) begin
        harq_end_log.push_back(int'(harq_end_proc));
        proc_valid[harq_end_proc] <= harq_end_ok;
        proc_q32[harq_end_proc]   <= harq_end_q32;
        proc_z[harq_end_proc]     <= harq_end_z;
        proc_n[harq_end_proc]     <= harq_end_n;
      end
      if (load_left > 0) begin
        load_left--;
        if (load_left == 0) hl_done <= 1'b1;
      end
      if (hl_start) begin
        check(load_left == 0, "load started while another runs");
        load_left = load_time;
        load_log.push_back(int'(hl_proc));
        load_ctx_log.push_back(int'(hl_ctx));
        if (verbose) $display("[%0d] load proc %0d into context %0d", cycle, hl_proc, hl_ctx);
        load_rows.push_back(int'(hl_rows));
        load_cycle.push_back(cycle);
      end
    end
  end

  // ===========================================================================
  // Decoder stand-in
  // ===========================================================================

  bit        dec_enable = 1'b1;
  int        dec_time = 20;
  bit        dec_busy;
  int        dec_left;
  dec_cmd_t  dec_cur;
  int        dec_log           [        $];
  int        dec_cycle         [        $];
  bit        dec_fail          [NUM_SLOTS];
  int        dec_iters         [NUM_SLOTS];
  rule_e     dec_rule          [NUM_SLOTS];
  int        dec_u_last        [NUM_SLOTS];
  et_rules_t dec_rules_log     [        $];

  assign dec_cmd_ready = rst_ni && dec_enable && !dec_busy;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dec_busy       <= 1'b0;
      dec_done_valid <= 1'b0;
      dec_done       <= '0;
    end else begin
      dec_done_valid <= 1'b0;
      if (dec_busy) begin
        if (dec_left > 1) begin
          dec_left <= dec_left - 1;
        end else begin
          dec_busy        <= 1'b0;
          dec_done_valid  <= 1'b1;
          dec_done.ctx    <= dec_cur.ctx;
          dec_done.slot   <= dec_cur.slot;
          dec_done.iters  <= ITER_W'(dec_iters[dec_cur.slot]);
          dec_done.ok     <= !dec_fail[dec_cur.slot];
          dec_done.rule   <= dec_rule[dec_cur.slot];
          dec_done.u_last <= UNSAT_W'(dec_u_last[dec_cur.slot]);
        end
      end else if (dec_cmd_valid && dec_cmd_ready) begin
        dec_busy <= 1'b1;
        dec_left <= dec_time;
        dec_cur  <= dec_cmd;
        dec_log.push_back(int'(dec_cmd.slot));
        dec_rules_log.push_back(dec_cmd.rules);
        if (verbose) begin
          $display("[%0d] decode slot %0d context %0d", cycle, dec_cmd.slot, dec_cmd.ctx);
        end
        dec_cycle.push_back(cycle);
      end
    end
  end

  // ===========================================================================
  // Output stand-in
  // ===========================================================================

  bit       out_enable = 1'b1;
  int       out_time = 6;
  bit       out_busy;
  int       out_left;
  out_cmd_t out_cur;
  int       out_log           [        $];
  longint   lat_expect        [NUM_SLOTS];

  assign out_cmd_ready = rst_ni && out_enable && !out_busy;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_busy       <= 1'b0;
      out_done_valid <= 1'b0;
      out_done       <= '0;
    end else begin
      out_done_valid <= 1'b0;
      if (out_busy) begin
        if (out_left > 1) begin
          out_left <= out_left - 1;
        end else begin
          out_busy       <= 1'b0;
          out_done_valid <= 1'b1;
          out_done.ctx   <= out_cur.ctx;
          out_done.slot  <= out_cur.slot;
          lat_expect[out_cur.slot] = longint'(cycle) - last_cycle[out_cur.slot];
        end
      end else if (out_cmd_valid && out_cmd_ready) begin
        out_busy <= 1'b1;
        out_left <= out_time;
        out_cur  <= out_cmd;
        out_log.push_back(int'(out_cmd.slot));
      end
    end
  end

  // ===========================================================================
  // Software side
  // ===========================================================================

  bit                    auto_consume = 1'b1;
  bit                    clear_by_csr = 1'b0;
  logic                  csr_fatal_clear;
  int                    fatal_seen = 0;
  logic [RING_PTR_W-1:0] tail_seen;

  always @(posedge clk_i) begin
    tail_seen <= stat.cpl_tail;
    if (rst_ni && evt.fatal) fatal_seen++;
  end

  always_comb begin
    cfg_dut = cfg;
    if (auto_consume) cfg_dut.cpl_head = tail_seen;
    if (clear_by_csr) cfg_dut.fatal_clear = csr_fatal_clear;
  end

  task automatic set_timeout(input int value);
    @(negedge clk_i);
    cfg.frame_timeout = TIMEOUT_W'(value);
  endtask

  task automatic set_dec(input bit en);
    @(negedge clk_i);
    dec_enable = en;
  endtask

  task automatic put_desc(input int ring, input int slot, input int seq, input int tag,
                          input int code = 0, input int nc = 1, input int cap = 5,
                          input int e = 128, input int k0 = 0, input int s = 0, input int p = 0,
                          input bit encode = 1'b0, input bit combine = 1'b0, input int et_set = 0,
                          input bit rsvd = 1'b0);
    desc_t                  d;
    logic  [RING_PTR_W-1:0] tail;
    d              = '0;
    d.tag          = 32'(tag);
    d.slot         = SLOT_W'(slot);
    d.seq          = SEQ_W'(seq);
    d.code         = CODE_W'(code);
    d.encode       = encode;
    d.harq_combine = combine;
    d.nc           = 2'(nc);
    d.et_set       = ET_SET_W'(et_set);
    if (rsvd) begin
      d.rsvd0 = '1;
      d.rsvd1 = '1;
      d.rsvd2 = '1;
    end
    d.cap                                     = ITER_W'(cap);
    d.e                                       = E_W'(e);
    d.k0                                      = 16'(k0);
    d.s                                       = 16'(s);
    d.p                                       = 16'(p);
    tail                                      = cfg.desc_tail[ring];
    mem[RING_BASE_ADDR[ring][31:4]+28'(tail)] = AXI_DATA_W'(d);
    @(negedge clk_i);
    cfg.desc_tail[ring] = (tail + 1'b1 == cfg.ring_size[ring]) ? '0 : tail + 1'b1;
  endtask

  task automatic cycles(input int n);
    repeat (n) @(posedge clk_i);
  endtask

  task automatic wait_cpl(input int n, input int limit = 3000);
    int t;
    t = 0;
    while (cpl_log.size() < n && t < limit) begin
      @(posedge clk_i);
      t++;
    end
    check(cpl_log.size() >= n, $sformatf("expected %0d records, saw %0d", n, cpl_log.size()));
  endtask

  task automatic wait_idle(input int limit = 3000);
    int t;
    t = 0;
    while (!(stat.idle && frame_q.size() == 0) && t < limit) begin
      @(posedge clk_i);
      t++;
    end
    check(stat.idle, "job table did not drain");
  endtask

  function automatic int find_cpl(input int tag);
    foreach (cpl_log[i]) begin
      if (cpl_log[i].tag == 32'(tag)) return i;
    end
    return -1;
  endfunction

  // Slot used once in the test, so its last output end is this job's
  task automatic expect_latency(input int tag, input int slot);
    int i;
    i = find_cpl(tag);
    if (i >= 0) begin
      check(cpl_log[i].latency == 32'(lat_expect[slot]), $sformatf(
            "latency of tag %0d %0d, expected %0d", tag, cpl_log[i].latency, lat_expect[slot]));
    end
  endtask

  task automatic expect_cpl(input int tag, input status_e status, input int slot = -1);
    int i;
    i = find_cpl(tag);
    check(i >= 0, $sformatf("no record for tag %0d", tag));
    if (i >= 0) begin
      check(cpl_log[i].status == status, $sformatf(
            "tag %0d status %0d, expected %0d", tag, cpl_log[i].status, status));
      if (slot >= 0) check(cpl_log[i].slot == SLOT_W'(slot), $sformatf("tag %0d slot", tag));
    end
  endtask

  // ===========================================================================
  // Register block
  // ===========================================================================

  logic                       s_axil_awvalid = 1'b0;
  logic                       s_axil_awready;
  logic     [AXIL_ADDR_W-1:0] s_axil_awaddr = '0;
  logic                       s_axil_wvalid = 1'b0;
  logic                       s_axil_wready;
  logic     [AXIL_DATA_W-1:0] s_axil_wdata = '0;
  logic                       s_axil_bvalid;
  logic                       s_axil_bready = 1'b0;
  logic     [            1:0] s_axil_bresp;
  logic                       s_axil_arready;
  logic                       s_axil_rvalid;
  logic     [AXIL_DATA_W-1:0] s_axil_rdata;
  logic     [            1:0] s_axil_rresp;
  csr_cfg_t                   csr_cfg;
  logic                       ct_req_valid;
  logic                       ct_req_ready;
  ct_req_t                    ct_req;
  logic                       ct_rsp_valid;
  ct_rsp_t                    ct_rsp;
  logic                       ct_refused;
  logic                       irq;

  // The job queue runs from cfg, the register block only watches its status
  erw_csr u_csr (
    .clk_i           (clk_i),
    .arst_ni         (rst_ni),
    .s_axil_awvalid_i(s_axil_awvalid),
    .s_axil_awready_o(s_axil_awready),
    .s_axil_awaddr_i (s_axil_awaddr),
    .s_axil_awprot_i (3'b000),
    .s_axil_wvalid_i (s_axil_wvalid),
    .s_axil_wready_o (s_axil_wready),
    .s_axil_wdata_i  (s_axil_wdata),
    .s_axil_wstrb_i  (4'hF),
    .s_axil_bvalid_o (s_axil_bvalid),
    .s_axil_bready_i (s_axil_bready),
    .s_axil_bresp_o  (s_axil_bresp),
    .s_axil_arvalid_i(1'b0),
    .s_axil_arready_o(s_axil_arready),
    .s_axil_araddr_i ('0),
    .s_axil_arprot_i (3'b000),
    .s_axil_rvalid_o (s_axil_rvalid),
    .s_axil_rready_i (1'b1),
    .s_axil_rdata_o  (s_axil_rdata),
    .s_axil_rresp_o  (s_axil_rresp),
    .cfg_o           (csr_cfg),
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

  assign csr_fatal_clear = csr_cfg.fatal_clear;

  // The job queue takes its entries from the code table only in the tests
  // that set use_codetab, the others drive them directly
  bit                        use_codetab = 1'b0;
  logic      [NUM_CODES-1:0] ct_valid;
  code_hdr_t [NUM_CODES-1:0] ct_hdr;
  logic      [NUM_CODES-1:0] ct_enc_ok;
  code_row_t                 ct_row;

  erw_codetab u_codetab (
    .clk_i            (clk_i),
    .arst_ni          (rst_ni),
    .ct_req_valid_i   (ct_req_valid),
    .ct_req_ready_o   (ct_req_ready),
    .ct_req_i         (ct_req),
    .ct_rsp_valid_o   (ct_rsp_valid),
    .ct_rsp_o         (ct_rsp),
    .refused_o        (ct_refused),
    .lock_i           (code_lock),
    .valid_o          (ct_valid),
    .hdr_o            (ct_hdr),
    .enc_ok_o         (ct_enc_ok),
    .sched_row_valid_i(1'b0),
    .sched_row_ready_o(),
    .sched_row_code_i ('0),
    .sched_row_row_i  ('0),
    .sched_row_data_o (ct_row),
    .enc_row_valid_i  (1'b0),
    .enc_row_ready_o  (),
    .enc_row_code_i   ('0),
    .enc_row_row_i    ('0),
    .enc_row_data_o   ()
  );

  assign dut_code_valid  = use_codetab ? ct_valid : code_valid;
  assign dut_code_hdr    = use_codetab ? ct_hdr : code_hdr;
  assign dut_code_enc_ok = use_codetab ? ct_enc_ok : code_enc_ok;

  task automatic lite_write_resp(input logic [AXIL_ADDR_W-1:0] addr, input logic [31:0] data,
                                 output logic [1:0] resp);
    bit aw_done;
    bit w_done;
    aw_done = 1'b0;
    w_done  = 1'b0;
    @(negedge clk_i);
    s_axil_awvalid = 1'b1;
    s_axil_awaddr  = addr;
    s_axil_wvalid  = 1'b1;
    s_axil_wdata   = data;
    while (!(aw_done && w_done)) begin
      @(posedge clk_i);
      if (s_axil_awvalid && s_axil_awready) aw_done = 1'b1;
      if (s_axil_wvalid && s_axil_wready) w_done = 1'b1;
      @(negedge clk_i);
      if (aw_done) s_axil_awvalid = 1'b0;
      if (w_done) s_axil_wvalid = 1'b0;
    end
    s_axil_bready = 1'b1;
    do @(posedge clk_i); while (!s_axil_bvalid);
    resp = s_axil_bresp;
    @(negedge clk_i);
    s_axil_bready = 1'b0;
  endtask

  task automatic lite_write(input logic [AXIL_ADDR_W-1:0] addr, input logic [31:0] data);
    logic [1:0] resp;
    lite_write_resp(addr, data, resp);
  endtask

  // Registers that a failed or discarded record must leave alone
  logic [RING_PTR_W+16+6*32+3-1:0] quiet_view;

  assign quiet_view = {
    stat.cpl_tail,
    stat.err_info,
    u_csr.cnt_frames_q,
    u_csr.cnt_iters_q,
    u_csr.cnt_fails_q,
    u_csr.cnt_lat_max_q,
    u_csr.cnt_drops_q,
    u_csr.cnt_errors_q,
    u_csr.irq_status_q[IRQ_FAIL:IRQ_CPL]
  };

  int err_edge = -1;
  int rd_err_edge = -1;
  int aw_count = 0;

  always @(posedge clk_i) begin
    if (rst_ni && m_axi_bvalid && m_axi_bready && m_axi_bresp != 2'b00) err_edge = cycle + 1;
    if (rst_ni && m_axi_rvalid && m_axi_rready && m_axi_rresp != 2'b00) rd_err_edge = cycle + 1;
    if (rst_ni && m_axi_awvalid && m_axi_awready) aw_count++;
  end

  // Reset with every valid and ready output checked low
  int reset_violations = 0;

  always @(posedge clk_i) begin
    if (!rst_ni && cycle > 0 && (m_axi_awvalid || m_axi_wvalid || m_axi_bready || m_axi_arvalid ||
                    m_axi_rready || frm_act_valid || dec_cmd_valid || out_cmd_valid)) begin
      reset_violations++;
      $display("[%0d] output active in reset: aw %b w %b b %b ar %b r %b act %b dec %b out %b",
               cycle, m_axi_awvalid, m_axi_wvalid, m_axi_bready, m_axi_arvalid, m_axi_rready,
               frm_act_valid, dec_cmd_valid, out_cmd_valid);
    end
  end

  // The entry of every fetched descriptor is locked in the cycle it enters
  // the table, the first cycle of the new ring head
  // Every record belongs to exactly one fetched job; a halt drops records
  int                     acct_errors = 0;
  bit                     halt_seen;
  logic   [NUM_SLOTS-1:0] open_job;
  logic   [         31:0] open_tag        [NUM_SLOTS];
  class_e                 slot_class      [NUM_SLOTS];
  cpl_t                   wrec;

  assign wrec = cpl_t'(m_axi_wdata);

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      open_job  = '0;
      halt_seen = 1'b0;
    end else begin
      if (stat.halted) halt_seen = 1'b1;
      if (m_axi_wvalid && m_axi_wready) open_job[wrec.slot] = 1'b0;
    end
  end

  a_record_of_open_job :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   m_axi_wvalid && m_axi_wready |-> open_job[wrec.slot] &&
                                                    open_tag[wrec.slot] == wrec.tag)
  else $error("record without an open job");

  // Every job is held in the table from its entry to its record, and a
  // record that is discarded or fails while halted also closes it
  logic [NUM_SLOTS-1:0] acct_open_q;
  cpl_t                 acct_rec_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acct_open_q <= '0;
    end else begin
      if (u_dut.new_valid) acct_open_q[u_dut.new_desc.slot] <= 1'b1;
      if (m_axi_bvalid && m_axi_bready) acct_open_q[acct_rec_q.slot] <= 1'b0;
      if (u_dut.free_valid && u_dut.halted_q) acct_open_q[u_dut.free_slot] <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (m_axi_wvalid && m_axi_wready) acct_rec_q <= cpl_t'(m_axi_wdata);
  end

  a_entry_closed_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   u_dut.new_valid |-> !acct_open_q[u_dut.new_desc.slot])
  else $error("descriptor entered a slot with an open job");

  a_record_open_job :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   m_axi_bvalid && m_axi_bready |-> acct_open_q[acct_rec_q.slot])
  else $error("record response without an open job");

  a_open_job_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) acct_open_q == ~u_dut.slot_free)
  else $error("open jobs %b, table %b", acct_open_q, ~u_dut.slot_free);

  // A frame combines exactly when its descriptor asks for it and its process
  // is valid with the q, Z and N of the frame's code. A frame end records
  // those of its code, and a record carries harq_reset exactly for a
  // combining frame that found no match.
  code_hdr_t [NUM_SLOTS-1:0] start_hdr_q;
  logic      [NUM_SLOTS-1:0] start_combine_q;
  logic      [NUM_SLOTS-1:0] start_reset_q;
  logic                      start_accept;
  logic                      start_match;
  code_hdr_t                 start_hdr;
  logic      [    POS_W-1:0] start_n;
  logic      [   PROC_W-1:0] start_proc;
  code_hdr_t                 end_hdr;
  logic      [    POS_W-1:0] end_n;

  function automatic logic [POS_W-1:0] code_length(input code_hdr_t hdr);
    return POS_W'(hdr.nb) * POS_W'(hdr.z);
  endfunction

  assign start_accept = frm_act_valid && frm_act.act == FRM_ACCEPT && !frm_act.enc;
  assign start_proc = frm_slot[PROC_W-1:0];
  assign start_hdr = start_hdr_q[frm_slot];
  assign start_n = code_length(start_hdr);
  assign start_match  = proc_valid[start_proc] && proc_q32[start_proc] == start_hdr.q32 &&
                        proc_z[start_proc] == start_hdr.z && proc_n[start_proc] == start_n;
  assign end_hdr = start_hdr_q[{1'b0, harq_end_proc}];
  assign end_n = code_length(end_hdr);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_reset_q <= '0;
    end else begin
      if (u_dut.new_valid) begin
        start_hdr_q[u_dut.new_desc.slot]     <= dut_code_hdr[u_dut.new_desc.code];
        start_combine_q[u_dut.new_desc.slot] <= HAS_HARQ && u_dut.new_desc.harq_combine;
        start_reset_q[u_dut.new_desc.slot]   <= 1'b0;
      end
      if (start_accept) begin
        start_reset_q[frm_slot] <= start_combine_q[frm_slot] && !start_match;
      end
    end
  end

  a_frame_combine :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   start_accept |-> frm_act.combine == (start_combine_q[frm_slot] && start_match))
  else $error("frame of slot %0d combine %b", frm_slot, frm_act.combine);

  a_end_code :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   harq_end && harq_end_ok |->
                   harq_end_q32 == end_hdr.q32 && harq_end_z == end_hdr.z && harq_end_n == end_n)
  else $error("frame end of process %0d with another code", harq_end_proc);

  a_record_harq_reset :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   m_axi_wvalid && m_axi_wready |-> wrec.harq_reset == start_reset_q[wrec.slot])
  else $error("record of slot %0d harq_reset %b", wrec.slot, wrec.harq_reset);

  // A ready urgent job is passed only by an earlier urgent job, never preempted
  logic       frm_act_ctx_off;
  logic [1:0] ctx_urgent;
  logic [1:0] ctx_loading;
  logic [1:0] ctx_loaded;
  logic [1:0] ctx_started;
  logic [1:0] urgent_ready;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frm_act_ctx_off <= 1'b0;
    end else if (frm_act_valid) begin
      frm_act_ctx_off <= frm_act.act == FRM_ACCEPT && (frm_act.ctx_off || frm_act.enc);
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_urgent  <= '0;
      ctx_loading <= '0;
      ctx_loaded  <= '0;
      ctx_started <= '0;
    end else begin
      if (hl_start) begin
        ctx_urgent[hl_ctx]  <= slot_class[hl_proc] == CLASS_URGENT;
        ctx_loading[hl_ctx] <= 1'b1;
        ctx_loaded[hl_ctx]  <= 1'b0;
        ctx_started[hl_ctx] <= 1'b0;
      end
      if (hl_done) begin
        ctx_loading[hl_ctx] <= 1'b0;
        ctx_loaded[hl_ctx]  <= 1'b1;
      end
      if (frm_done_valid && !frm_act_ctx_off && ctx_loading[frm_done.ctx]) begin
        ctx_loading[frm_done.ctx] <= 1'b0;
        ctx_loaded[frm_done.ctx]  <= !frm_done.len_err;
      end
      if (dec_cmd_valid && dec_cmd_ready) ctx_started[dec_cmd.ctx] <= 1'b1;
      if (frm_act_valid && frm_act.act == FRM_ACCEPT && !frm_act.ctx_off && !frm_act.enc) begin
        ctx_urgent[frm_act.ctx]  <= slot_class[frm_slot] == CLASS_URGENT;
        ctx_loading[frm_act.ctx] <= 1'b1;
        ctx_loaded[frm_act.ctx]  <= 1'b0;
        ctx_started[frm_act.ctx] <= 1'b0;
      end
    end
  end

  assign urgent_ready = ctx_urgent & ctx_loaded & ~ctx_started;

  // The choice is made in the cycle before the command is offered
  logic [1:0] urgent_ready_prev;

  always @(posedge clk_i) urgent_ready_prev <= urgent_ready;

  a_urgent_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(
    dec_cmd_valid
  ) && urgent_ready_prev[!dec_cmd.ctx] |-> urgent_ready_prev[dec_cmd.ctx])
  else $error("urgent job passed");

  a_urgent_not_loaded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hl_start |-> !urgent_ready[hl_ctx])
  else $error("ready urgent job overwritten by a load");

  // Context claims by kind, counted at the edge they are made
  typedef enum int {
    CLAIM_RESERVE,
    CLAIM_READY,
    CLAIM_READY_YIELDS,
    CLAIM_READY_PREEMPT,
    CLAIM_FRAME_FREE,
    CLAIM_FRAME_PREEMPT,
    CLAIM_FRAME_PROC,
    CLAIM_URGENT_WITH_FRAME,
    CLAIM_URGENT_LOAD,
    CLAIM_KINDS
  } claim_kind_e;

  localparam string CLAIM_NAME[CLAIM_KINDS] = '{
    "reserve",
    "ready job",
    "ready job behind a higher frame",
    "ready urgent preempt",
    "frame into a free context",
    "frame preempt",
    "frame into its process only",
    "urgent claim beside a frame start",
    "urgent load"
  };

  int claim_seen[CLAIM_KINDS];

  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (u_dut.u_table.accept && !u_dut.u_table.head_enc) begin
        if (u_dut.u_table.head_proc_only) claim_seen[CLAIM_FRAME_PROC]++;
        else if (u_dut.u_table.head_preempt) claim_seen[CLAIM_FRAME_PREEMPT]++;
        else claim_seen[CLAIM_FRAME_FREE]++;
      end
      if (HAS_HARQ) begin
        if (u_dut.u_table.u_ctx.claim_resv) claim_seen[CLAIM_RESERVE]++;
        if (u_dut.u_table.u_ctx.claim_ready) claim_seen[CLAIM_READY]++;
        if (u_dut.u_table.u_ctx.claim_preempt) claim_seen[CLAIM_READY_PREEMPT]++;
        if (u_dut.u_table.u_ctx.sel_valid_i && |u_dut.u_table.u_ctx.ctx_free &&
            !u_dut.u_table.u_ctx.claim_resv && !u_dut.u_table.u_ctx.claim_ready) begin
          claim_seen[CLAIM_READY_YIELDS]++;
        end
        if (hl_done && ctx_urgent[hl_ctx]) claim_seen[CLAIM_URGENT_LOAD]++;
        // Antecedent of a_urgent_with_frame in the context unit
        if (u_dut.u_table.sel_valid && u_dut.u_table.sel_class == CLASS_URGENT &&
            u_dut.u_table.accept && !u_dut.u_table.head_proc_only && !u_dut.u_table.head_enc) begin
          claim_seen[CLAIM_URGENT_WITH_FRAME]++;
        end
      end
    end
  end

  // Normal or background frames that take a context while an urgent job waits
  // ready in its process, and those of them beside which the job is not served
  int urgent_at_start = 0;
  int urgent_passed = 0;

  always @(posedge clk_i) begin
    if (rst_ni && HAS_HARQ && u_dut.u_table.accept && !u_dut.u_table.head_proc_only &&
        !u_dut.u_table.head_enc && slot_class[frm_slot] != CLASS_URGENT) begin
      for (int p = 0; p < NUM_PROC; p++) begin
        if (stat.harq_ready[p] && slot_class[p] == CLASS_URGENT) begin
          urgent_at_start++;
          if (!u_dut.u_table.u_ctx.claim_ready && !u_dut.u_table.u_ctx.claim_preempt) begin
            urgent_passed++;
            $display("[%0d] frame of slot %0d takes context %0d while urgent job %0d is ready",
                     cycle, frm_slot, u_dut.u_table.head_ctx, p);
          end
        end
      end
    end
  end

  a_dec_valid_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   dec_cmd_valid && !dec_cmd_ready |=> dec_cmd_valid)
  else $error("decode command withdrawn");

  a_urgent_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   frm_act_valid && frm_act.act == FRM_ACCEPT && !frm_act.ctx_off &&
                   !frm_act.enc |-> !urgent_ready[frm_act.ctx])
  else $error("ready urgent job preempted");

  // A frame of an encode slot goes to the encoder, never to a context or a
  // process, so no context ever holds an encode-slot job
  a_enc_slot_no_context :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   frm_act_valid && frm_act.act == FRM_ACCEPT && frm_slot[SLOT_W-1] |->
                   frm_act.enc && !frm_act.ctx_off)
  else $error("encode-slot frame given a context or a process");

  a_enc_slot_no_decode :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dec_cmd_valid |-> !dec_cmd.slot[SLOT_W-1])
  else $error("encode-slot job decoded");

  int                                   lock_errors = 0;
  int                                   entry_log       [        $];
  int                                   entry_edge      [NUM_SLOTS];
  logic [NUM_RINGS-1:0][RING_PTR_W-1:0] head_prev;
  logic [  NUM_RINGS:0]                 ring_reset_prev;

  always @(posedge clk_i) begin
    if (rst_ni) begin
      for (int r = 0; r < NUM_RINGS; r++) begin
        if (stat.desc_head[r] != head_prev[r] && !ring_reset_prev[r]) begin
          desc_t d;
          d = desc_t'(mem_read(RING_BASE_ADDR[r] + {head_prev[r], 4'b0000}));
          if (!code_lock[d.code]) lock_errors++;
          entry_log.push_back(r);
          entry_edge[d.slot] = int'(cycle);
          if (open_job[d.slot] && !halt_seen) acct_errors++;
          open_job[d.slot]   = 1'b1;
          open_tag[d.slot]   = d.tag;
          slot_class[d.slot] = class_e'(r);
        end
      end
    end
    head_prev       <= stat.desc_head;
    ring_reset_prev <= cfg_dut.ring_reset;
  end

  // Edges at which the answer to the head frame waits with a record to push
  // while the completion queue has no room
  int answer_wait_edge[$];

  always @(posedge clk_i) begin
    if (rst_ni && frm_head_valid && !frm_act_valid && u_dut.u_table.head_push &&
        !u_dut.push_ready) begin
      answer_wait_edge.push_back(int'(cycle));
    end
  end

  task automatic do_reset();
    @(negedge clk_i);
    rst_ni            = 1'b0;
    cfg               = '0;
    cfg.offset        = OFFSET_RESET;
    cfg.frame_timeout = 24'd400;
    for (int r = 0; r < 4; r++) begin
      cfg.ring_base[r] = RING_BASE_ADDR[r];
      cfg.ring_size[r] = 16'd16;
    end
    frame_q.delete();
    cpl_log.delete();
    cpl_cycle.delete();
    ar_log.delete();
    dec_log.delete();
    dec_rules_log.delete();
    dec_cycle.delete();
    out_log.delete();
    act_log.delete();
    act_slot_log.delete();
    act_edge_log.delete();
    answer_wait_edge.delete();
    entry_log.delete();
    load_log.delete();
    load_rows.delete();
    load_ctx_log.delete();
    load_cycle.delete();
    harq_end_log.delete();
    load_time   = 12;
    enc_ready   = 1'b1;
    code_enc_ok = '0;
    mem.delete();
    rd_err_next  = 1'b0;
    rd_err_resp  = 2'b10;
    rd_hold      = 1'b0;
    clear_by_csr = 1'b0;
    head_at_done = 1'b0;
    wr_err_next  = 1'b0;
    dec_enable   = 1'b1;
    out_enable   = 1'b1;
    dec_time     = 20;
    auto_consume = 1'b1;
    acts_accept  = 0;
    acts_drop    = 0;
    drops_seen   = 0;
    fatal_seen   = 0;
    foreach (dec_fail[i]) dec_fail[i] = 1'b0;
    foreach (dec_iters[i]) dec_iters[i] = 3;
    foreach (dec_rule[i]) dec_rule[i] = RULE_NONE;
    foreach (dec_u_last[i]) dec_u_last[i] = 0;
    cycles(4);
    @(negedge clk_i);
    rst_ni = 1'b1;
    cycles(2);
  endtask

  task automatic enable();
    @(negedge clk_i);
    cfg.enable = 1'b1;
  endtask

  task automatic pulse_ring_reset(input int ring);
    @(negedge clk_i);
    cfg.ring_reset[ring] = 1'b1;
    if (ring < NUM_RINGS) cfg.desc_tail[ring] = '0;
    @(negedge clk_i);
    cfg.ring_reset[ring] = 1'b0;
  endtask

  task automatic pulse_fatal_clear();
    @(negedge clk_i);
    cfg.fatal_clear = 1'b1;
    @(negedge clk_i);
    cfg.fatal_clear = 1'b0;
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================

  task automatic test_basic();
    begin_test("basic decode and record fields");
    do_reset();
    enable();
    dec_iters[1] = 7;
    dec_fail[2]  = 1'b1;
    put_desc(1, 1, 3, 101);
    put_desc(1, 2, 4, 102);
    send_frame(1, 3);
    send_frame(2, 4);
    wait_cpl(2);
    expect_cpl(101, ST_OK, 1);
    expect_cpl(102, ST_DECODE_FAIL, 2);
    if (cpl_log.size() >= 2) begin
      check(cpl_log[0].seq == 3 && cpl_log[0].iters == 7 && !cpl_log[0].unsat, "record 0 fields");
      check(cpl_log[1].unsat && cpl_log[1].iters == 3, "record 1 unsat");
      check(cpl_log[0].latency == 32'(lat_expect[1]), $sformatf(
            "latency %0d, expected %0d", cpl_log[0].latency, lat_expect[1]));
      check(cpl_log[0].latency > 20, "latency covers the decode");
      check(mem_read(RING_BASE_ADDR[3]) == AXI_DATA_W'(cpl_log[0]), "record at base");
      check(mem_read(RING_BASE_ADDR[3] + 16) == AXI_DATA_W'(cpl_log[1]), "record at base + 16");
    end
    cycles(20);
    check(stat.cpl_tail == 2, "completion tail");
    check(stat.desc_head[1] == 2, "normal ring head");
    check(dec_log.size() == 2, "two decodes");
    check(attr_errors == 0, "AXI attributes");
    wait_idle();
    end_test();
  endtask

  task automatic test_priority();
    begin_test("fetch in class priority");
    do_reset();
    put_desc(2, 5, 0, 205);
    put_desc(2, 6, 0, 206);
    put_desc(1, 3, 0, 103);
    put_desc(1, 4, 0, 104);
    put_desc(0, 1, 0, 1);
    put_desc(0, 2, 0, 2);
    enable();
    cycles(200);
    check(ar_log.size() == 6, $sformatf("six reads, saw %0d", ar_log.size()));
    check(entry_log.size() == 6, $sformatf("six entries, saw %0d", entry_log.size()));
    if (entry_log.size() == 6) begin
      check(entry_log[0] == 0 && entry_log[1] == 0, "urgent first");
      check(entry_log[2] == 1 && entry_log[3] == 1, "normal next");
      check(entry_log[4] == 2 && entry_log[5] == 2, "background last");
    end
    check(lock_errors == 0, "entry lock in its check cycle");
    check(code_lock[0] && !code_lock[1], "code 0 locked by live jobs");
    for (int s = 1; s <= 6; s++) send_frame(s, 0);
    wait_cpl(6);
    wait_idle();
    check(!code_lock[0], "lock released after the records");
    end_test();
  endtask

  task automatic test_slot_busy();
    begin_test("slot busy waits at ring head");
    do_reset();
    put_desc(0, 1, 0, 10);
    put_desc(0, 1, 1, 11);
    put_desc(1, 2, 0, 20);
    enable();
    cycles(100);
    check(stat.desc_head[0] == 1, "second urgent descriptor waits");
    check(stat.desc_head[1] == 1, "normal ring served meanwhile");
    send_frame(1, 0);
    send_frame(2, 0);
    wait_cpl(2);
    cycles(60);
    check(stat.desc_head[0] == 2, "second urgent descriptor taken after the record");
    send_frame(1, 1);
    wait_cpl(3);
    expect_cpl(10, ST_OK);
    expect_cpl(11, ST_OK);
    expect_cpl(20, ST_OK);
    if (cpl_log.size() >= 3) check(cpl_log[2].tag == 11, "record order");
    wait_idle();
    end_test();
  endtask

  task automatic test_sequence();
    begin_test("older frame dropped, newer frame waits");
    do_reset();
    enable();
    put_desc(1, 3, 5, 30);
    cycles(60);
    send_frame(3, 4);
    send_frame(3, 5);
    send_frame(3, 6);
    cycles(150);
    check(drops_seen == 1, $sformatf("one drop counted, saw %0d", drops_seen));
    check(acts_accept == 1, "frame 5 accepted");
    check(frame_q.size() == 1 && frm_head_valid, "frame 6 waits at the head");
    put_desc(1, 3, 6, 31);
    wait_cpl(2);
    expect_cpl(30, ST_OK);
    expect_cpl(31, ST_OK);
    check(drops_seen == 1, "no further drop");
    wait_idle();

    // A newer frame ahead of the waiting job's frame waits for its timeout
    set_timeout(200);
    send_frame(3, 15);
    cycles(50);
    put_desc(1, 3, 7, 32);
    send_frame(3, 7);
    cycles(100);
    check(drops_seen == 1 && cpl_log.size() == 2, "newer frame (gap 8) not dropped");
    wait_cpl(3, 400);
    expect_cpl(32, ST_OK);
    check(drops_seen == 2, "newer frame dropped at its timeout");
    wait_idle();
    end_test();
  endtask

  task automatic test_timeouts();
    int t0;
    begin_test("frame timeout and frame missing");
    do_reset();
    set_timeout(60);
    enable();
    t0 = cycle;
    send_frame(4, 0);
    cycles(40);
    check(drops_seen == 0 && frame_q.size() == 1, "unmatched frame waits");
    cycles(40);
    check(drops_seen == 1 && frame_q.size() == 0, "unmatched frame dropped at the timeout");
    put_desc(1, 5, 2, 50);
    cycles(40);
    check(cpl_log.size() == 0, "job waits for its frame");
    wait_cpl(1, 200);
    expect_cpl(50, ST_FRAME_MISSING, 5);
    if (cpl_log.size() >= 1) check(cpl_log[0].latency == 0 && cpl_log[0].iters == 0, "no output");
    // Timeouts off
    set_timeout(0);
    put_desc(1, 6, 0, 60);
    send_frame(7, 0);
    cycles(300);
    check(cpl_log.size() == 1 && drops_seen == 1, "zero disables both timeouts");
    // The job timer ran while the unmatched frame 7 held the head
    send_frame(6, 0);
    set_timeout(60);
    wait_cpl(2);
    expect_cpl(60, ST_FRAME_MISSING);
    cycles(200);
    check(drops_seen == 3, "both waiting frames dropped once enabled again");
    wait_idle();
    end_test();
  endtask

  task automatic test_frame_missing_paused();
    begin_test("frame-missing timer paused while head waits for a context");
    do_reset();
    set_timeout(80);
    set_dec(1'b0);
    enable();
    put_desc(1, 1, 0, 1);
    put_desc(1, 2, 0, 2);
    put_desc(1, 3, 0, 3);
    put_desc(1, 4, 0, 4);
    send_frame(1, 0);
    send_frame(2, 0);
    send_frame(3, 0);
    cycles(300);
    if (HAS_HARQ) begin
      // Frames never wait for a context here, so the missing frame times out
      check(cpl_log.size() == 1 && find_cpl(4) == 0, "only the job without a frame timed out");
    end else begin
      check(cpl_log.size() == 0, "no job timed out while the head waited for a context");
    end
    set_dec(1'b1);
    wait_cpl(4, 2000);
    expect_cpl(1, ST_OK);
    expect_cpl(2, ST_OK);
    expect_cpl(3, ST_OK);
    expect_cpl(4, ST_FRAME_MISSING);
    wait_idle();
    end_test();
  endtask

  task automatic test_invalid();
    begin_test("invalid descriptors");
    do_reset();
    set_timeout(100);
    enable();
    // code 0: Km = 96, N = 128
    put_desc(1, 0, 0, 1, 2);
    put_desc(1, 1, 0, 2, 1);
    put_desc(1, 2, 0, 3, 0, 3);
    put_desc(1, 3, 0, 4, 0, 1, 0);
    put_desc(1, 4, 0, 5, 0, 1, 5, 0);
    put_desc(1, 5, 0, 6, 0, 1, 5, 16385);
    put_desc(1, 6, 0, 7, 0, 1, 5, 128, 0, 96);
    put_desc(1, 7, 0, 8, 0, 1, 5, 128, 0, 10, 87);
    wait_cpl(8, 400);
    put_desc(1, 0, 1, 9, 0, 1, 5, 128, 128);
    put_desc(1, 9, 0, 10, 0);
    put_desc(1, 10, 0, 11, 0, 1, 5, 128, 0, 0, 0, 1'b1);
    put_desc(1, 1, 1, 12, 0, 1, 5, 128, 0, 0, 0, 1'b1);
    send_frame(0, 1);
    send_frame(10, 0);
    wait_cpl(12, 400);
    // Tag 2 names the GF(32) code, valid where GF(32) is built, and then
    // times out without a frame
    for (int t = 1; t <= 12; t++) begin
      expect_cpl(t, (t == 2 && HAS_GF32) ? ST_FRAME_MISSING : ST_DESC_INVALID);
    end
    check(acts_drop == 2 && acts_accept == 0, "frames of invalid jobs dropped");
    check(drops_seen == 0, "not counted as dropped frames");
    check(dec_log.size() == 0, "nothing decoded");
    // Limits that hold exactly
    put_desc(1, 1, 2, 20, 0, 2, 31, 16384, 0, 95);
    put_desc(1, 2, 0, 21, 0, 1, 1, 1, 0, 10, 86);
    put_desc(1, 3, 0, 22, 0, 1, 5, 128, 127);
    send_frame(1, 2);
    send_frame(2, 0);
    send_frame(3, 0);
    wait_cpl(15, 600);
    expect_cpl(20, ST_OK);
    expect_cpl(21, ST_OK);
    expect_cpl(22, ST_OK);
    wait_idle();
    end_test();
  endtask

  task automatic test_frame_length();
    begin_test("frame length error");
    do_reset();
    enable();
    put_desc(1, 1, 0, 1);
    put_desc(1, 2, 0, 2);
    send_frame(1, 0, 4, 1'b1);
    send_frame(2, 0);
    wait_cpl(2);
    expect_cpl(1, ST_FRAME_LENGTH);
    expect_cpl(2, ST_OK);
    check(dec_log.size() == 1 && dec_log[0] == 2, "only the good frame decoded");
    if (cpl_log.size() >= 1) check(cpl_log[0].latency == 0, "no latency without output");
    wait_idle();
    end_test();
  endtask

  task automatic test_preempt();
    begin_test("preemption and urgent first");
    do_reset();
    dec_time = 300;
    enable();
    // One normal job decoding, one loaded, then an urgent frame
    put_desc(1, 1, 0, 1);
    put_desc(1, 2, 0, 2);
    send_frame(1, 0);
    send_frame(2, 0);
    cycles(60);
    put_desc(0, 3, 0, 3);
    cycles(30);
    send_frame(3, 0);
    cycles(60);
    if (HAS_HARQ) begin
      // The preempted job stays ready in its process and is loaded again
      check(cpl_log.size() == 0, "preempted job kept");
      check(stat.harq_ready == 8'b0000_0100, "preempted job ready in its process");
      wait_cpl(3, 4000);
      expect_cpl(2, ST_OK);
      check(dec_log.size() == 3 && dec_log[2] == 2, "preempted job decoded last");
      check(load_log.size() == 1 && load_log[0] == 2, "preempted job reloaded");
      check(load_rows.size() == 1 && load_rows[0] == 8 * BANK_WORDS, "load covers the code");
    end else begin
      check(cpl_log.size() == 1, "one normal job preempted");
      expect_cpl(2, ST_PREEMPTED);
      wait_cpl(3);
    end
    expect_cpl(1, ST_OK);
    expect_cpl(3, ST_OK);
    check(dec_log.size() >= 2 && dec_log[1] == 3, "urgent job decoded next");
    dec_time = 20;
    wait_idle();

    // A lower-class frame is dropped while an urgent job awaits its frame
    set_dec(1'b0);
    put_desc(0, 4, 0, 4);
    put_desc(0, 5, 0, 5);
    put_desc(2, 6, 0, 6);
    put_desc(0, 7, 0, 7);
    cycles(100);
    send_frame(4, 0);
    send_frame(5, 0);
    send_frame(6, 0);
    cycles(100);
    if (HAS_HARQ) begin
      check(acts_drop == 0, "background frame taken into its process");
      check(stat.harq_ready == 8'b0100_0000, "background job ready");
    end else begin
      expect_cpl(6, ST_PREEMPTED);
      check(acts_drop == 1, "background frame dropped");
    end
    send_frame(7, 0);
    cycles(60);
    set_dec(1'b1);
    wait_cpl(7, 4000);
    expect_cpl(4, ST_OK);
    expect_cpl(5, ST_OK);
    expect_cpl(7, ST_OK);
    if (HAS_HARQ) begin
      // Both frames went into their processes only; the urgent one reserved
      // the first context that came free and goes before the ready job
      expect_cpl(6, ST_OK);
      check(find_cpl(7) < find_cpl(6), "urgent job before the background job");
      check(load_log.size() == 3 && load_log[1] == 7 && load_log[2] == 6, "load order");
    end
    wait_idle();
    end_test();
  endtask

  task automatic test_urgent_wait();
    int i_u;
    begin_test("urgent job waits behind at most the decode in progress");
    do_reset();
    dec_time = 200;
    enable();
    put_desc(1, 1, 0, 1);
    put_desc(1, 2, 0, 2);
    send_frame(1, 0);
    send_frame(2, 0);
    cycles(80);
    put_desc(0, 3, 0, 3);
    send_frame(3, 0);
    wait_cpl(3, 3000);
    expect_cpl(2, HAS_HARQ ? ST_OK : ST_PREEMPTED);
    check(dec_log.size() >= 2 && dec_log[1] == 3, "urgent job decoded right after job 1");
    if (dec_cycle.size() == 2) begin
      check(dec_cycle[1] - dec_cycle[0] <= 200 + 40, "urgent start within the decode in progress");
    end
    i_u = find_cpl(3);
    check(i_u >= 0, "urgent record");
    wait_idle();
    end_test();
  endtask


  task automatic test_enc_slot();
    begin_test("encode-slot frames never take, preempt or wait for a context");
    do_reset();
    set_timeout(80);
    set_dec(1'b0);
    enable();
    code_enc_ok[0] = 1'b1;
    enc_ready      = 1'b0;
    // Both contexts hold loaded jobs that have not started, and context 1
    // holds a background job that an urgent decode frame could preempt
    put_desc(1, 1, 0, 1);
    put_desc(2, 2, 0, 2);
    send_frame(1, 0);
    send_frame(2, 0);
    cycles(60);
    check(stat.ctx_busy == 2'b11, "both contexts bound");

    // Two urgent encode jobs and a background decode job queued behind them
    put_desc(0, 8, 0, 8, .encode(1'b1));
    put_desc(0, 9, 0, 9, .encode(1'b1));
    put_desc(2, 3, 0, 3);
    cycles(30);
    send_frame(8, 0);
    send_frame(9, 0);
    send_frame(3, 0);
    cycles(150);
    if (HAS_ENC) begin
      // The first frame holds the encoder and the second waits at the head
      // for it, with every frame-missing timer held
      check(acts_accept == 3 && acts_drop == 0, "only the first encode frame taken");
      check(act_log.size() == 3 && act_log[2].enc && !act_log[2].ctx_off,
            "encode frame taken by the encoder");
      check(frame_q.size() == 2 && frame_q[0].slot == 9, "second encode frame waits at the head");
      check(cpl_log.size() == 0, "no frame-missing record while the head waits");
      check(stat.harq_ready == '0 && load_log.size() == 0, "no context preempted or loaded");
      check(stat.ctx_busy == 2'b11, "contexts kept by their decode jobs");
      enc_ready = 1'b1;
      wait_cpl(2, 2000);
      expect_cpl(8, ST_OK);
      expect_cpl(9, ST_OK);
      check(act_log.size() == 5 && act_log[3].enc && !act_log[3].ctx_off,
            "second encode frame taken once the encoder is free");
      cycles(40);
      if (HAS_HARQ) begin
        // The background frame behind them finds no context and goes to its
        // process only
        check(act_log.size() == 5 && act_log[4].ctx_off, "decode frame into its process only");
        check(stat.harq_ready == 8'b0000_1000, "decode job ready in its process");
      end
    end else begin
      // Without the encoder an encode descriptor is invalid and its frame is
      // dropped
      expect_cpl(8, ST_DESC_INVALID);
      expect_cpl(9, ST_DESC_INVALID);
      check(stat.ctx_busy == 2'b11, "contexts kept by their decode jobs");
    end

    // No process is written by an encode frame
    foreach (harq_end_log[k]) begin
      check(harq_end_log[k] inside {1, 2, 3}, "process written only by decode frames");
    end
    set_dec(1'b1);
    wait_cpl(5, 4000);
    expect_cpl(1, ST_OK);
    expect_cpl(2, ST_OK);
    expect_cpl(3, ST_OK);
    check(load_log.size() == (HAS_HARQ ? 1 : 0), "only the ready decode job loaded");
    code_enc_ok = '0;
    wait_idle();
    end_test();
  endtask

  // ===========================================================================
  // Early-termination rules
  // ===========================================================================

  // Rule settings as the register block holds them
  function automatic et_rules_t rules_of(input int window, input int frozen, input int iter,
                                         input int count);
    et_rules_t rules;
    rules.stall_window    = 4'(window);
    rules.frozen_count    = 4'(frozen);
    rules.threshold_iter  = ITER_W'(iter);
    rules.threshold_count = UNSAT_W'(count);
    return rules;
  endfunction

  // The set named by a descriptor, none for 0
  function automatic et_rules_t named_rules(input int et_set);
    if (et_set == 0) return '0;
    return cfg.et_sets[et_set-1];
  endfunction

  // Record status of a decode from the decoder's report
  function automatic status_e rule_status(input bit ok, input rule_e rule);
    if (ok) return ST_OK;
    case (rule)
      RULE_STALL:     return ST_STOP_STALL;
      RULE_THRESHOLD: return ST_STOP_THRESHOLD;
      RULE_FROZEN:    return ST_STOP_FROZEN;
      default:        return ST_DECODE_FAIL;
    endcase
  endfunction

  function automatic int dec_index(input int slot, input int nth = 0);
    int seen;
    seen = 0;
    foreach (dec_log[i]) begin
      if (dec_log[i] == slot) begin
        if (seen == nth) return i;
        seen++;
      end
    end
    return -1;
  endfunction

  task automatic expect_rules(input int slot, input et_rules_t want, input string what,
                              input int nth = 0);
    int i;
    i = dec_index(slot, nth);
    check(i >= 0, $sformatf("%s: slot %0d not decoded", what, slot));
    if (i >= 0) begin
      check(dec_rules_log[i] == want, $sformatf(
            "%s: slot %0d rules %h, expected %h", what, slot, dec_rules_log[i], want));
    end
  endtask

  task automatic wait_decodes(input int n, input int limit = 2000);
    int t;
    t = 0;
    while (dec_log.size() < n && t < limit) begin
      @(posedge clk_i);
      t++;
    end
    check(dec_log.size() >= n, $sformatf("expected %0d decodes, saw %0d", n, dec_log.size()));
  endtask

  task automatic wait_offer(input int slot, input int limit = 2000);
    int t;
    t = 0;
    while (!(dec_cmd_valid && dec_cmd.slot == SLOT_W'(slot)) && t < limit) begin
      @(posedge clk_i);
      t++;
    end
    check(dec_cmd_valid && dec_cmd.slot == SLOT_W'(slot), $sformatf("slot %0d not offered", slot));
  endtask

  task automatic test_rule_sets();
    et_rules_t want      [NUM_SLOTS];
    et_rules_t old_rules;
    begin_test("rule sets latched into the decode command");
    do_reset();
    enable();
    @(negedge clk_i);
    cfg.et_sets[0] = rules_of(3, 0, 0, 0);
    cfg.et_sets[1] = rules_of(0, 5, 7, 700);
    cfg.et_sets[2] = rules_of(15, 15, 31, 1023);

    // Slot s names set s, slot 4 set 0 with every set in use. The
    // reserved bits are set in the descriptors of slots 2 and 4.
    for (int s = 0; s < 5; s++) begin
      put_desc(1, s, 0, 400 + s, .et_set(s % 4), .rsvd(s == 2 || s == 4));
      want[s] = named_rules(s % 4);
    end
    for (int s = 0; s < 5; s++) send_frame(s, 0);
    wait_cpl(5);
    for (int s = 0; s < 5; s++) expect_rules(s, want[s], "named set");
    check(want[4] == '0 && want[3] != '0, "sets of the first jobs");

    // A set written while its job decodes stays with that job, and the next
    // job of the set, offered after the write, takes the new value
    dec_time = 150;
    put_desc(1, 5, 0, 405, .et_set(2));
    put_desc(1, 6, 0, 406, .et_set(2));
    send_frame(5, 0);
    send_frame(6, 0);
    wait_decodes(6);
    check(dec_log[5] == 5, "slot 5 decodes first");
    old_rules = cfg.et_sets[1];
    cycles(20);
    @(negedge clk_i);
    cfg.et_sets[1] = rules_of(9, 2, 30, 17);
    check(dec_busy && dec_cur.slot == 5, "set written during the decode");
    wait_cpl(7, 2000);
    expect_rules(5, old_rules, "set written during the decode");
    expect_rules(6, cfg.et_sets[1], "job offered after the write");

    // The command keeps its set while it waits for the decoder
    dec_time = 20;
    set_dec(1'b0);
    put_desc(1, 7, 0, 407, .et_set(3));
    send_frame(7, 0);
    wait_offer(7);
    old_rules = cfg.et_sets[2];
    @(negedge clk_i);
    cfg.et_sets[2] = rules_of(1, 1, 1, 1);
    cycles(10);
    set_dec(1'b1);
    wait_cpl(8);
    expect_rules(7, old_rules, "set written while the command waits");

    // A job of the same slot later takes the set as it is then
    put_desc(1, 7, 1, 408, .et_set(3));
    send_frame(7, 1);
    wait_cpl(9);
    expect_rules(7, rules_of(1, 1, 1, 1), "set of the next job", 1);
    for (int i = 0; i < cpl_log.size(); i++) begin
      check(cpl_log[i].status == ST_OK && cpl_log[i].rule == RULE_NONE, $sformatf(
            "tag %0d status %0d rule %0d", cpl_log[i].tag, cpl_log[i].status, cpl_log[i].rule));
    end
    wait_idle();
    end_test();
  endtask

  // Encode jobs ignore their set, and their records name no rule
  task automatic test_rule_set_encode();
    begin_test("encode jobs ignore the rule set");
    do_reset();
    enable();
    code_enc_ok[0] = 1'b1;
    @(negedge clk_i);
    cfg.et_sets[2] = rules_of(4, 4, 4, 4);
    put_desc(1, 9, 0, 509, .encode(1'b1), .et_set(3));
    put_desc(1, 1, 0, 501, .et_set(3));
    send_frame(9, 0);
    send_frame(1, 0);
    wait_cpl(2);
    expect_cpl(509, HAS_ENC ? ST_OK : ST_DESC_INVALID, 9);
    expect_cpl(501, ST_OK, 1);
    check(dec_log.size() == 1 && dec_log[0] == 1, "only the decode job decoded");
    expect_rules(1, rules_of(4, 4, 4, 4), "decode job beside an encode job");
    if (find_cpl(509) >= 0) begin
      cpl_t rec;
      rec = cpl_log[find_cpl(509)];
      check(rec.rule == RULE_NONE && rec.u_last == '0 && rec.iters == '0 && !rec.unsat,
            "encode record fields");
    end
    code_enc_ok = '0;
    wait_idle();
    end_test();
  endtask

  // Expected counters, ERR_INFO and interrupt causes of a list of records,
  // by the status and rule rules of the specification
  typedef struct {
    int          frames;
    int          iters;
    int          fails;
    int          errors;
    int          stops[4];
    logic [15:0] err_info;
    bit          err;
    bit          fail;
  } rec_sum_t;

  function automatic rec_sum_t sum_records(input int first);
    rec_sum_t sum;
    sum = '{default: 0};
    for (int i = first; i < cpl_log.size(); i++) begin
      int st;
      st = int'(cpl_log[i].status);
      if (st inside {0, 1, 6, 7, 8}) begin
        sum.frames++;
        sum.iters += int'(cpl_log[i].iters);
      end
      if (st inside {1, 6, 7, 8}) begin
        sum.fails++;
        sum.fail = 1'b1;
      end
      if (st inside {[2 : 5]}) begin
        sum.errors++;
        sum.err      = 1'b1;
        sum.err_info = {cpl_log[i].seq, cpl_log[i].slot, cpl_log[i].status};
      end
      sum.stops[int'(cpl_log[i].rule)]++;
    end
    return sum;
  endfunction

  // Records are logged when their data is taken, ahead of their responses
  task automatic check_sum(input rec_sum_t sum, input string what);
    cycles(30);
    check(u_csr.cnt_frames_q == 32'(sum.frames), $sformatf(
          "%s: CNT_FRAMES %0d, expected %0d", what, u_csr.cnt_frames_q, sum.frames));
    check(u_csr.cnt_iters_q == 32'(sum.iters), $sformatf(
          "%s: CNT_ITERS %0d, expected %0d", what, u_csr.cnt_iters_q, sum.iters));
    check(u_csr.cnt_fails_q == 32'(sum.fails), $sformatf(
          "%s: CNT_FAILS %0d, expected %0d", what, u_csr.cnt_fails_q, sum.fails));
    check(u_csr.cnt_errors_q == 32'(sum.errors), $sformatf(
          "%s: CNT_ERRORS %0d, expected %0d", what, u_csr.cnt_errors_q, sum.errors));
    check(u_csr.cnt_stop_stall_q == 32'(sum.stops[1]), $sformatf(
          "%s: CNT_STOP_STALL %0d, expected %0d", what, u_csr.cnt_stop_stall_q, sum.stops[1]));
    check(u_csr.cnt_stop_threshold_q == 32'(sum.stops[2]), $sformatf(
          "%s: CNT_STOP_THRESHOLD %0d, expected %0d", what, u_csr.cnt_stop_threshold_q, sum.stops[2]
          ));
    check(u_csr.cnt_stop_frozen_q == 32'(sum.stops[3]), $sformatf(
          "%s: CNT_STOP_FROZEN %0d, expected %0d", what, u_csr.cnt_stop_frozen_q, sum.stops[3]));
    check(stat.err_info == sum.err_info, $sformatf(
          "%s: ERR_INFO %h, expected %h", what, stat.err_info, sum.err_info));
    check(u_csr.irq_status_q[IRQ_ERR] == sum.err && u_csr.irq_status_q[IRQ_FAIL] == sum.fail,
          $sformatf("%s: IRQ_STATUS %b", what, u_csr.irq_status_q));
  endtask

  // Record of a decode, as section 8.5 builds it from the decoder's report
  task automatic end_decode(input int slot, input bit ok, input rule_e rule, input int iters,
                            input int u_last);
    dec_fail[slot]   = !ok;
    dec_rule[slot]   = rule;
    dec_iters[slot]  = iters;
    dec_u_last[slot] = u_last;
  endtask

  task automatic expect_rule_record(input int tag, input int slot, input int seq = 0);
    int   i;
    cpl_t want;
    i = find_cpl(tag);
    check(i >= 0, $sformatf("no record for tag %0d", tag));
    if (i >= 0) begin
      want         = '0;
      want.tag     = 32'(tag);
      want.slot    = SLOT_W'(slot);
      want.seq     = SEQ_W'(seq);
      want.status  = rule_status(!dec_fail[slot], dec_rule[slot]);
      want.rule    = dec_rule[slot];
      want.u_last  = UNSAT_W'(dec_u_last[slot]);
      want.iters   = ITER_W'(dec_iters[slot]);
      want.unsat   = dec_fail[slot];
      want.latency = LAT_W'(lat_expect[slot]);
      check(cpl_log[i] == want, $sformatf("tag %0d record %h, expected %h", tag, cpl_log[i], want));
    end
  endtask

  task automatic test_rule_records();
    int       reps;
    rec_sum_t sum;
    begin_test("records of decodes stopped by a rule");
    do_reset();
    set_timeout(200);
    enable();

    // Every ending the decoder can report. The jobs overlap, so both
    // contexts end with a job that a rule stopped or that passed after one.
    end_decode(0, 1'b0, RULE_NONE, 5, 33);
    end_decode(1, 1'b1, RULE_NONE, 2, 0);
    end_decode(2, 1'b0, RULE_STALL, 6, 17);
    end_decode(3, 1'b0, RULE_THRESHOLD, 4, 960);
    end_decode(4, 1'b0, RULE_FROZEN, 9, 1);
    end_decode(5, 1'b1, RULE_STALL, 7, 5);
    end_decode(6, 1'b1, RULE_FROZEN, 31, 511);
    for (int s = 0; s < 7; s++) begin
      put_desc(1, s, 0, 600 + s, .cap(31), .et_set(1 + s % 3));
      send_frame(s, 0);
    end
    wait_cpl(7);
    for (int s = 0; s < 7; s++) expect_rule_record(600 + s, s);
    check(out_log.size() == 7, "every decode delivers its output");
    sum = sum_records(0);
    check(sum.stops[1] == 2 && sum.stops[2] == 1 && sum.stops[3] == 2 && sum.fails == 4,
          "rule counts of the decode records");
    check_sum(sum, "after the decodes");

    // Records of jobs that were not decoded name no rule, also in a context
    // that last held a job with one
    cycles(10);
    check(
      u_dut.u_table.u_ctx.ctx_rule_q[0] != RULE_NONE &&
          u_dut.u_table.u_ctx.ctx_rule_q[1] != RULE_NONE,
      "contexts left with a rule");
    put_desc(1, 7, 0, 607, .et_set(1));
    send_frame(7, 0, 4, 1'b1);
    put_desc(1, 3, 1, 608, .nc(3), .et_set(2));
    send_frame(3, 1);
    put_desc(1, 4, 1, 609, .et_set(3));
    wait_cpl(10, 1000);
    expect_cpl(607, ST_FRAME_LENGTH, 7);
    expect_cpl(608, ST_DESC_INVALID, 3);
    expect_cpl(609, ST_FRAME_MISSING, 4);
    for (int i = 7; i < cpl_log.size(); i++) begin
      check(cpl_log[i].rule == RULE_NONE && cpl_log[i].u_last == '0 && cpl_log[i].iters == '0,
            $sformatf("tag %0d names a rule or U", cpl_log[i].tag));
    end
    check_sum(sum_records(0), "after the errors");

    // After a clear of the causes, a success after a rule raises CPL only,
    // and a stop raises FAIL but not ERR, and leaves ERR_INFO alone
    lite_write(16'h0014, 32'h7);
    reps = cpl_log.size();
    end_decode(2, 1'b1, RULE_THRESHOLD, 8, 3);
    put_desc(1, 2, 1, 612, .et_set(2));
    send_frame(2, 1);
    wait_cpl(reps + 1);
    cycles(30);
    check(u_csr.irq_status_q[IRQ_FAIL:IRQ_CPL] == 3'b001, $sformatf(
          "IRQ_STATUS %b after a success after a rule", u_csr.irq_status_q));
    end_decode(2, 1'b0, RULE_FROZEN, 12, 40);
    put_desc(1, 2, 2, 613, .et_set(2));
    send_frame(2, 2);
    wait_cpl(reps + 2);
    cycles(30);
    check(u_csr.irq_status_q[IRQ_FAIL:IRQ_CPL] == 3'b101, $sformatf(
          "IRQ_STATUS %b after a stop", u_csr.irq_status_q));
    expect_rule_record(613, 2, 2);
    expect_cpl(612, ST_OK, 2);
    expect_cpl(613, ST_STOP_FROZEN, 2);
    if (find_cpl(612) >= 0) begin
      check(cpl_log[find_cpl(612)].rule == RULE_THRESHOLD && cpl_log[find_cpl(612)].u_last == 3,
            "success after a rule names the rule");
    end
    sum = sum_records(0);
    check(sum.err_info == 16'h1404 && stat.err_info == 16'h1404, $sformatf(
          "ERR_INFO %h of the frame-missing job", stat.err_info));
    sum.err = 1'b0;
    check_sum(sum, "after the last stop");
    wait_idle();
    end_test();
  endtask

  // ===========================================================================
  // HARQ builds
  // ===========================================================================

  task automatic test_harq_ready();
    int i;
    begin_test("HARQ frames without a context, ready order and reload");
    do_reset();
    enable();
    set_dec(1'b0);
    // Both contexts taken, then three frames go to their processes only
    put_desc(1, 1, 0, 1, .combine(1'b1));
    put_desc(1, 2, 0, 2);
    send_frame(1, 0);
    send_frame(2, 0);
    cycles(60);
    put_desc(1, 3, 0, 3, .combine(1'b1));
    put_desc(2, 4, 0, 4);
    put_desc(1, 5, 0, 5);
    cycles(40);
    send_frame(3, 0);
    send_frame(4, 0);
    send_frame(5, 0);
    cycles(60);
    check(acts_accept == 5 && acts_drop == 0, "every frame accepted");
    check(stat.harq_ready == 8'b0011_1000, "three jobs ready in their processes");
    check(load_log.size() == 0, "no load while both contexts are held");
    cycles(200);
    check(cpl_log.size() == 0, "no frame-missing record for a ready job");

    // Normal class before background, then the order they became ready
    set_dec(1'b1);
    wait_cpl(5, 4000);
    check(load_log.size() == 3, "three loads");
    if (load_log.size() == 3) begin
      check(load_log[0] == 3 && load_log[1] == 5 && load_log[2] == 4, $sformatf(
            "load order %0d %0d %0d", load_log[0], load_log[1], load_log[2]));
    end
    check(dec_log.size() == 5 && dec_log[2] == 3 && dec_log[3] == 5 && dec_log[4] == 4,
          "decode order follows the loads");
    for (int t = 1; t <= 5; t++) expect_cpl(t, ST_OK);
    for (int t = 1; t <= 5; t++) expect_latency(t, t);
    i = find_cpl(3);
    if (i >= 0) check(cpl_log[i].harq_reset, "combine on an empty process restarts it");
    i = find_cpl(1);
    if (i >= 0) check(cpl_log[i].harq_reset, "harq_reset on an empty process");
    i = find_cpl(2);
    if (i >= 0) check(!cpl_log[i].harq_reset, "no harq_reset without combining");
    wait_idle();

    // A second combining frame on slot 1 finds its process valid
    put_desc(1, 1, 1, 11, .combine(1'b1));
    send_frame(1, 1);
    wait_cpl(6);
    i = find_cpl(11);
    if (i >= 0) check(!cpl_log[i].harq_reset, "combine on a valid process of the same size");
    check(proc_valid[1] && proc_valid[3], "processes valid after their frames");

    // A length error leaves the process invalid and completes without a context
    set_dec(1'b0);
    put_desc(1, 6, 0, 12);
    put_desc(1, 7, 0, 13);
    send_frame(6, 0);
    send_frame(7, 0);
    cycles(40);
    put_desc(0, 1, 2, 14, .combine(1'b1));
    cycles(20);
    send_frame(1, 2, 4, 1'b1);
    wait_cpl(7);
    expect_cpl(14, ST_FRAME_LENGTH);
    i = find_cpl(14);
    if (i >= 0) check(!cpl_log[i].harq_reset && cpl_log[i].latency == 0, "length error record");
    cycles(4);
    check(!proc_valid[1], "process invalid after a length error");
    set_dec(1'b1);
    wait_idle();
    end_test();
  endtask

  task automatic test_harq_reserve();
    begin_test("urgent frame reserves the next free context");
    do_reset();
    dec_time = 120;
    enable();
    // Context 0 decodes a normal job, context 1 holds a loaded urgent job
    put_desc(1, 1, 0, 1);
    put_desc(0, 2, 0, 2);
    send_frame(1, 0);
    cycles(30);
    send_frame(2, 0);
    cycles(30);
    // A ready normal job, then a long urgent frame into its process only
    put_desc(1, 3, 0, 3);
    put_desc(0, 4, 0, 4);
    cycles(30);
    send_frame(3, 0);
    send_frame(4, 0, 300);
    wait_cpl(1, 2000);
    cycles(20);
    check(load_log.size() == 0, "the free context waits for the urgent frame");
    check(stat.ctx_busy == 2'b11, "context reserved");
    wait_cpl(4, 4000);
    // The context freed first stays with the urgent frame; the ready job takes
    // the one freed next
    check(load_log.size() == 2 && load_ctx_log.size() == 2, "two loads");
    if (load_log.size() == 2 && load_ctx_log.size() == 2) begin
      check(load_log[0] == 3 && load_ctx_log[0] == 1, "ready job loaded into the later context");
      check(load_log[1] == 4 && load_ctx_log[1] == 0,
            "urgent job loaded into its reserved context");
    end
    check(dec_log.size() == 4, "four decodes");
    for (int t = 1; t <= 4; t++) expect_cpl(t, ST_OK);
    for (int t = 1; t <= 4; t++) expect_latency(t, t);
    wait_idle();
    end_test();
  endtask

  task automatic test_harq_preempt();
    int tags[4] = '{1, 2, 3, 5};
    begin_test("ready urgent job preempts a loaded job, never a loading one");
    do_reset();
    dec_time = 200;
    enable();
    // Context 0 decodes job 1 and context 1 holds the urgent job 2
    put_desc(1, 1, 0, 1);
    put_desc(0, 2, 0, 2);
    send_frame(1, 0);
    cycles(20);
    send_frame(2, 0);
    cycles(20);
    // Job 3 (normal) becomes ready and is loaded slowly once job 1 is out
    put_desc(1, 3, 0, 3);
    cycles(20);
    send_frame(3, 0);
    load_time = 150;
    cycles(40);
    check(stat.harq_ready == 8'b0000_1000, "job 3 ready");
    wait_cpl(1, 2000);
    // Urgent job 5 becomes ready while context 0 is loading
    put_desc(0, 5, 0, 5);
    cycles(20);
    send_frame(5, 0);
    cycles(40);
    check(load_log.size() == 1, "loading context not preempted");
    wait_cpl(4, 6000);
    check(load_log.size() == 3, "three loads");
    if (load_log.size() == 3) begin
      check(load_log[0] == 3 && load_log[1] == 5 && load_log[2] == 3, "job 3 reloaded after job 5");
      check(load_cycle[1] >= load_cycle[0] + 150, "preempted only after its load ended");
    end
    check(dec_log.size() == 4 && dec_log[2] == 5 && dec_log[3] == 3, "urgent job decoded first");
    expect_cpl(3, ST_OK);
    expect_cpl(5, ST_OK);
    foreach (tags[k]) expect_latency(tags[k], tags[k]);
    wait_idle();
    end_test();
  endtask

  // Code 3 has the q and N of code 0 and twice its Z, so neither code may
  // combine with a process that the other wrote
  task automatic test_harq_other_z();
    int               tags      [4] = '{1, 2, 3, 4};
    int               codes     [4] = '{0, 3, 3, 0};
    bit               combine   [4] = '{1'b0, 1'b1, 1'b1, 1'b1};
    bit               restart   [4] = '{1'b0, 1'b1, 1'b0, 1'b1};
    logic             q32_first;
    logic [  Z_W-1:0] z_first;
    logic [POS_W-1:0] n_first;
    int               i;
    begin_test("HARQ combine across a change of Z restarts the process");
    do_reset();
    code_valid[3] = 1'b1;
    code_hdr[3]   = '{q32: 1'b0, z: 8'd32, nb: 6'd4, mb: 3'd2};
    enable();
    foreach (tags[k]) begin
      put_desc(1, 1, k, tags[k], .code(codes[k]), .combine(combine[k]));
      send_frame(1, k);
      wait_cpl(k + 1);
      cycles(4);
      check(proc_valid[1], $sformatf("process valid after frame %0d", k));
      check(act_log.size() == k + 1, $sformatf(
            "frame %0d: %0d frame answers logged, %0d expected", k, act_log.size(), k + 1));
      if (act_log.size() == k + 1) begin
        check(act_log[k].combine == (combine[k] && !restart[k]), $sformatf(
              "frame %0d combine %b", k, act_log[k].combine));
      end
      if (k == 0) begin
        q32_first = proc_q32[1];
        z_first   = proc_z[1];
        n_first   = proc_n[1];
      end else if (k == 1) begin
        check(proc_q32[1] == q32_first && proc_n[1] == n_first && proc_z[1] != z_first,
              "same q and N, another Z");
      end
    end
    foreach (tags[k]) begin
      expect_cpl(tags[k], ST_OK, 1);
      i = find_cpl(tags[k]);
      if (i >= 0) begin
        check(cpl_log[i].harq_reset == restart[k], $sformatf(
              "tag %0d harq_reset %b", tags[k], cpl_log[i].harq_reset));
      end
    end
    code_valid[3] = 1'b0;
    wait_idle();
    end_test();
  endtask

  // Two normal jobs decoded in both contexts with their output held
  task automatic both_decoded_held(input bit early_head);
    int wait_count;
    do_reset();
    ready_pct    = 100;
    dec_time     = 10;
    out_time     = 1;
    head_at_done = early_head;
    enable();
    @(negedge clk_i);
    out_enable = 1'b0;

    put_desc(1, 1, 0, 1);
    put_desc(1, 2, 0, 2);
    send_frame(1, 0);
    send_frame(2, 0);
    wait_count = 0;
    while (u_dut.u_table.ctx_decoded != 2'b11 && wait_count < 400) begin
      @(negedge clk_i);
      wait_count++;
    end
    check(u_dut.u_table.ctx_decoded == 2'b11, "both contexts decoded");
  endtask

  // Both contexts hold decoded jobs whose output is held while an urgent frame
  // goes to its process only. Releasing the output frees the contexts two
  // edges apart, and the release is moved one cycle per trial.
  task automatic urgent_frame_trial(input int shift, input bit early_head);
    int wait_count;
    both_decoded_held(early_head);

    // Urgent job 3 into its process only, normal job 4 behind it
    put_desc(0, 3, 0, 3);
    put_desc(1, 4, 0, 4);
    cycles(40);
    send_frame(3, 0, 8);
    send_frame(4, 0, 30);
    wait_count = 0;
    while (act_log.size() < 3 && wait_count < 400) begin
      @(negedge clk_i);
      wait_count++;
    end
    check(act_log.size() == 3 && act_log[2].ctx_off, "urgent frame into its process only");
    repeat (shift) @(negedge clk_i);
    out_enable = 1'b1;

    wait_cpl(4, 2000);
    for (int t = 1; t <= 4; t++) expect_cpl(t, ST_OK);
  endtask

  // The trial whose release leaves both contexts free on the edge the urgent
  // job is served and the next frame starts puts them in one cycle
  task automatic test_urgent_with_frame();
    int hits;
    int hits_start;
    begin_test("urgent claim and frame start in one cycle");
    hits = 0;
    for (int shift = 0; shift <= 14; shift++) begin
      hits_start = claim_seen[CLAIM_URGENT_WITH_FRAME];
      urgent_frame_trial(shift, 1'b0);

      // The ready urgent job is served ahead of the frame, so it takes
      // context 0 and the frame the other one
      if (claim_seen[CLAIM_URGENT_WITH_FRAME] > hits_start) begin
        hits++;
        if (verbose) $display("urgent claim beside a frame start at shift %0d", shift);
        check(
          act_log.size() == 4 && act_log[3].act == FRM_ACCEPT && !act_log[3].ctx_off &&
              act_log[3].ctx == 1'b1,
          "frame 4 written into context 1");
        check(load_log.size() == 1 && load_log[0] == 3 && load_ctx_log[0] == 0,
              "urgent job 3 loaded into context 0");
      end
      wait_idle();
    end
    $display("urgent claim beside a frame start: %0d of 15 trials", hits);
    check(hits > 0, "no trial put the urgent claim on the frame start edge");
    ready_pct = 70;
    out_time  = 6;
    end_test();
  endtask

  // The intake offers the next frame on the edge after the end report, when
  // the urgent job of the report is already ready in its process. A context
  // that came free on the report edge belongs to that job, and the normal
  // frame finds none.
  task automatic test_urgent_ready_at_frame_end();
    int aligned;
    int aligned_start;
    begin_test("urgent job ready at a frame end keeps the next free context");
    aligned       = 0;
    urgent_passed = 0;
    for (int shift = 0; shift <= 14; shift++) begin
      aligned_start = urgent_at_start;
      urgent_frame_trial(shift, 1'b1);
      if (urgent_at_start > aligned_start) begin
        aligned++;
        if (verbose) $display("normal frame starts beside a ready urgent job at shift %0d", shift);
      end
      wait_idle();
    end
    $display("normal frame start beside a ready urgent job: %0d of 15 trials, %0d passed it",
             aligned, urgent_passed);
    check(aligned > 0, "no trial started the frame beside the ready urgent job");
    check(urgent_passed == 0, "a normal frame took a context ahead of a ready urgent job");
    ready_pct = 70;
    out_time  = 6;
    end_test();
  endtask

  // A normal job waits ready in its process while both contexts wait on the
  // output. The output is released a few cycles ahead of an urgent frame, one
  // cycle later per trial, until the first context comes free on the edge
  // the frame starts.
  task automatic test_ready_behind_frame();
    int hits;
    int hits_start;
    int wait_count;
    begin_test("ready job and a higher frame in one cycle");
    hits = 0;
    for (int shift = 0; shift <= 8; shift++) begin
      both_decoded_held(1'b0);

      // Normal job 3 ready in its process, urgent job 4 fetched
      put_desc(1, 3, 0, 3);
      put_desc(0, 4, 0, 4);
      cycles(40);
      send_frame(3, 0);
      cycles(40);
      check(stat.harq_ready == 8'b0000_1000, "job 3 ready");

      hits_start = claim_seen[CLAIM_READY_YIELDS];
      @(negedge clk_i);
      out_enable = 1'b1;
      repeat (shift) @(negedge clk_i);
      send_frame(4, 0, 30);

      wait_cpl(4, 2000);
      for (int t = 1; t <= 4; t++) expect_cpl(t, ST_OK);

      // The urgent frame takes the first free context, the ready job the next
      if (claim_seen[CLAIM_READY_YIELDS] > hits_start) begin
        hits++;
        if (verbose) $display("ready job behind a higher frame at shift %0d", shift);
        check(act_log.size() == 4 && act_log[3].act == FRM_ACCEPT && !act_log[3].ctx_off,
              "urgent frame written into a context");
        check(load_log.size() == 1 && load_log[0] == 3 && load_ctx_log[0] != int'(act_log[3].ctx),
              "ready job loaded into the other context");
      end
      wait_idle();
    end
    $display("ready job behind a higher frame: %0d of 9 trials", hits);
    check(hits > 0, "no trial put the frame start on the edge a context came free");
    ready_pct = 70;
    out_time  = 6;
    end_test();
  endtask

  task automatic test_cpl_full();
    int n;
    begin_test("full completion ring holds records back");
    do_reset();
    @(negedge clk_i);
    cfg.ring_size[3] = 16'd4;
    auto_consume     = 1'b0;
    cfg.cpl_head     = '0;
    enable();
    for (int s = 0; s < 6; s++) begin
      put_desc(1, s, 0, 100 + s);
      send_frame(s, 0);
    end
    cycles(600);
    check(cpl_log.size() == 3, $sformatf("three records fit, saw %0d", cpl_log.size()));
    check(stat.cpl_tail == 3, "tail stops before head");
    check(!stat.idle, "jobs held");
    @(negedge clk_i);
    cfg.cpl_head = 16'd2;
    cycles(100);
    check(cpl_log.size() == 5, "two more records after the head moved");
    check(stat.cpl_tail == 1, "tail wrapped");
    @(negedge clk_i);
    cfg.cpl_head = 16'd1;
    auto_consume = 1'b1;
    wait_cpl(6);
    n = cpl_log.size();
    for (int i = 0; i < n; i++) check(cpl_log[i].tag == 32'(100 + i), "record order");
    check(mem_read(RING_BASE_ADDR[3]) == AXI_DATA_W'(cpl_log[4]), "wrapped record at entry 0");
    wait_idle();
    end_test();
  endtask

  // Sizes 0 and 1 hold every record as a full ring does. The size write is
  // made with fetching off, as the register block requires, and resets the
  // ring pointers on the edge the new size is taken.
  task automatic resize_cpl(input int size);
    @(negedge clk_i);
    cfg.enable = 1'b0;
    @(negedge clk_i);
    cfg.ring_size[3]  = 16'(size);
    cfg.ring_reset[3] = 1'b1;
    @(negedge clk_i);
    cfg.ring_reset[3] = 1'b0;
    cfg.enable        = 1'b1;
  endtask

  task automatic test_cpl_small_ring();
    logic [$bits(quiet_view)-1:0] quiet_ref;
    int                           writes;
    cpl_t                         want;
    begin_test("completion ring of size 0 or 1 holds records");
    do_reset();
    lite_write(REG_IRQ_ENABLE, 32'(1 << IRQ_CPL));
    @(negedge clk_i);
    cfg.ring_size[3] = '0;
    enable();
    quiet_ref    = quiet_view;
    writes       = aw_count;
    dec_iters[4] = 6;
    put_desc(1, 4, 5, 401);
    send_frame(4, 5);
    cycles(300);
    check(out_log.size() == 1, "output ended");
    check(aw_count == writes && cpl_log.size() == 0, "no record written at size 0");
    check(quiet_view == quiet_ref, "tail, counters and interrupt causes unchanged at size 0");
    check(!stat.idle && !irq, "job held without an interrupt at size 0");

    resize_cpl(1);
    cycles(200);
    check(aw_count == writes && cpl_log.size() == 0, "no record written at size 1");
    check(quiet_view == quiet_ref, "tail, counters and interrupt causes unchanged at size 1");
    check(!stat.idle && !irq, "job held without an interrupt at size 1");

    // Room for the record at entry 0
    resize_cpl(4);
    wait_cpl(1, 400);
    cycles(20);
    want         = '0;
    want.tag     = 32'd401;
    want.status  = ST_OK;
    want.slot    = SLOT_W'(4);
    want.seq     = SEQ_W'(5);
    want.iters   = ITER_W'(6);
    want.latency = LAT_W'(lat_expect[4]);
    check(aw_count == writes + 1 && cpl_log.size() == 1, "one record after the size write");
    if (cpl_log.size() == 1) begin
      check(cpl_log[0] == want, $sformatf("record %h, expected %h", cpl_log[0], want));
    end
    check(mem_read(RING_BASE_ADDR[3]) == AXI_DATA_W'(want), "record at entry 0");
    check(stat.cpl_tail == 1, "tail after the record");
    check(u_csr.cnt_frames_q == 1 && u_csr.irq_status_q[IRQ_CPL] && irq,
          "counter and interrupt after the record");
    check(stat.idle, "job table empty");
    end_test();
  endtask

  task automatic test_axi_error();
    begin_test("AXI error halts the rings");
    do_reset();
    enable();
    put_desc(1, 1, 0, 1);
    send_frame(1, 0);
    wr_err_next = 1'b1;
    cycles(200);
    check(stat.halted, "halted after BRESP error");
    check(fatal_seen == 1, "fatal event");
    check(stat.fatal_info == 8'b0010_0111, $sformatf("fatal info %b", stat.fatal_info));
    check(cpl_log.size() == 0, "failed record not logged");
    check(stat.cpl_tail == 0, "tail unchanged");
    // Jobs already in the table finish without records, no fetch while halted
    put_desc(1, 2, 0, 2);
    cycles(100);
    check(stat.desc_head[1] == 1, "no fetch while halted");
    pulse_fatal_clear();
    check(!stat.halted, "halt cleared");
    send_frame(2, 0);
    wait_cpl(1);
    expect_cpl(2, ST_OK);
    check(find_cpl(1) < 0, "failed record not written again");
    // Read error
    rd_err_next = 1'b1;
    put_desc(2, 3, 0, 3);
    cycles(100);
    check(stat.halted, "halted after RRESP error");
    check(stat.fatal_info == 8'b0010_0100, $sformatf("fatal info %b", stat.fatal_info));
    check(stat.desc_head[2] == 0, "head kept");
    // Halted: a job in flight completes silently
    pulse_fatal_clear();
    cycles(100);
    check(stat.desc_head[2] == 1, "descriptor fetched again after clear");
    send_frame(3, 0);
    wait_cpl(2);
    expect_cpl(3, ST_OK);
    put_desc(1, 4, 0, 4);
    cycles(60);
    rd_err_next = 1'b1;
    put_desc(1, 5, 0, 5);
    cycles(60);
    check(stat.halted, "halted again");
    send_frame(4, 0);
    cycles(200);
    check(find_cpl(4) < 0 && stat.idle, "job finished without record while halted");
    check(fatal_seen == 3, "fatal events");
    pulse_fatal_clear();
    send_frame(5, 0);
    wait_cpl(3);
    expect_cpl(5, ST_OK);
    wait_idle();
    end_test();
  endtask

  task automatic test_record_error();
    logic [$bits(quiet_view)-1:0] quiet_ref;
    logic [                  7:0] info_ref;
    logic [       RING_PTR_W-1:0] tail_ref;
    int                           edge_t;
    int                           aw_ref;
    int                           wait_count;
    begin_test("record write error edges");
    do_reset();
    set_timeout(60);
    enable();
    lite_write(16'h0018, 32'(1 << IRQ_FATAL));

    // One good record moves the tail off zero
    put_desc(1, 1, 0, 11);
    send_frame(1, 0);
    wait_cpl(1);
    cycles(10);
    lite_write(16'h0014, 32'h7);
    cycles(4);
    check(stat.cpl_tail == 1 && u_csr.cnt_frames_q == 1, "first record counted");
    check(u_csr.irq_status_q[IRQ_FAIL:IRQ_CPL] == '0 && !irq, "causes cleared");

    // Job 3 is held at the decoder, job 2 times out and its record fails
    set_dec(1'b0);
    put_desc(1, 3, 0, 13);
    send_frame(3, 0);
    put_desc(1, 2, 0, 12);
    wr_err_resp = 2'b11;
    wr_err_next = 1'b1;
    err_edge    = -1;
    wait_count  = 0;
    forever begin
      @(negedge clk_i);
      if (err_edge >= 0 || wait_count == 400) break;
      quiet_ref = quiet_view;
      info_ref  = stat.fatal_info;
      tail_ref  = stat.cpl_tail;
      aw_ref    = aw_count;
      check(!stat.halted && !u_csr.irq_status_q[IRQ_FATAL], "halted before the error");
      wait_count++;
    end
    check(err_edge >= 0, "no error response");
    edge_t = err_edge;
    check(cycle == edge_t, "edge count");

    // Edges T to T + 12
    for (int k = 0; k <= 12; k++) begin
      check(quiet_view == quiet_ref, $sformatf("T + %0d tail, counters, ERR_INFO or causes moved", k
            ));
      check(stat.halted == (k >= 2), $sformatf("T + %0d STATUS.HALTED %b", k, stat.halted));
      check(stat.fatal_info == (k >= 2 ? 8'b0011_0111 : info_ref), $sformatf(
            "T + %0d FATAL_INFO %b", k, stat.fatal_info));
      check(u_csr.irq_status_q[IRQ_FATAL] == (k >= 2), $sformatf("T + %0d IRQ_STATUS.FATAL", k));
      check(irq == (k >= 3), $sformatf("T + %0d irq_o %b", k, irq));
      check(!stat.slot_live[2], $sformatf("T + %0d slot 2 still held", k));
      @(negedge clk_i);
    end
    check(find_cpl(12) < 0, "failed record logged");

    // Job 3 completes while halted and leaves every register alone
    set_dec(1'b1);
    wait_count = 0;
    while (!stat.idle && wait_count < 1000) begin
      @(negedge clk_i);
      check(quiet_view == quiet_ref, "halted completion moved a register");
      wait_count++;
    end
    check(stat.idle, "job 3 finished");
    cycles(8);
    @(negedge clk_i);
    check(quiet_view == quiet_ref, "registers after the halted completion");
    check(aw_count == aw_ref && find_cpl(13) < 0, "record written while halted");
    check(stat.halted && irq, "halt held");

    // After the clear the next record lands at the unchanged tail
    pulse_fatal_clear();
    lite_write(16'h0014, 32'(1 << IRQ_FATAL));
    check(!stat.halted && !irq, "halt cleared");
    put_desc(1, 4, 0, 14);
    send_frame(4, 0);
    wait_cpl(2);
    expect_cpl(14, ST_OK, 4);
    check(cpl_log.size() == 2, "one record after the clear");
    check(mem_read(RING_BASE_ADDR[3] + {tail_ref, 4'b0000}) == AXI_DATA_W'(cpl_log[1]),
          "record at the unchanged tail");
    // The record is logged when its data is taken, ahead of its response
    wait_count = 0;
    while (stat.cpl_tail == tail_ref && wait_count < 40) begin
      @(negedge clk_i);
      wait_count++;
    end
    cycles(10);
    check(stat.cpl_tail == tail_ref + 1'b1, "tail advanced once");
    wait_idle();
    wr_err_resp = 2'b10;
    end_test();
  endtask

  // The read of the second descriptor of the normal ring answers DECERR. The
  // clear here is the IRQ_STATUS.FATAL write itself, through the register
  // block.
  task automatic test_read_error();
    logic [$bits(quiet_view)-1:0] quiet_ref;
    logic [                  7:0] info_ref;
    int                           edge_t;
    int                           ar_ref;
    int                           clear_edge;
    int                           wait_count;
    begin_test("descriptor read error edges");
    do_reset();
    clear_by_csr = 1'b1;
    enable();
    lite_write(16'h0018, 32'(1 << IRQ_FATAL));

    // One good record moves the tail off zero
    put_desc(1, 1, 0, 31);
    send_frame(1, 0);
    wait_cpl(1);
    cycles(10);
    lite_write(16'h0014, 32'h7);
    cycles(4);
    check(stat.cpl_tail == 1 && stat.desc_head[1] == 1, "first job done");
    check(u_csr.irq_status_q[IRQ_FAIL:IRQ_CPL] == '0 && !irq, "causes cleared");

    rd_err_resp = 2'b11;
    rd_err_next = 1'b1;
    rd_err_edge = -1;
    put_desc(1, 2, 0, 32);
    wait_count = 0;
    forever begin
      @(negedge clk_i);
      if (rd_err_edge >= 0 || wait_count == 400) break;
      quiet_ref = quiet_view;
      info_ref  = stat.fatal_info;
      check(!stat.halted && !u_csr.irq_status_q[IRQ_FATAL], "halted before the error");
      wait_count++;
    end
    check(rd_err_edge >= 0, "no read error response");
    edge_t = rd_err_edge;
    check(cycle == edge_t, "edge count");
    ar_ref = ar_log.size();
    check(info_ref == '0, "FATAL_INFO before the first error");

    // Edges T to T + 12, FATAL_INFO: descriptor read, ring 1, DECERR
    for (int k = 0; k <= 12; k++) begin
      check(quiet_view == quiet_ref, $sformatf("T + %0d tail, counters, ERR_INFO or causes moved", k
            ));
      check(stat.halted == (k >= 2), $sformatf("T + %0d STATUS.HALTED %b", k, stat.halted));
      check(stat.fatal_info == (k >= 2 ? 8'b0011_0010 : info_ref), $sformatf(
            "T + %0d FATAL_INFO %b", k, stat.fatal_info));
      check(u_csr.irq_status_q[IRQ_FATAL] == (k >= 2), $sformatf("T + %0d IRQ_STATUS.FATAL", k));
      check(irq == (k >= 3), $sformatf("T + %0d irq_o %b", k, irq));
      check(stat.desc_head[1] == 1, $sformatf("T + %0d head moved", k));
      @(negedge clk_i);
    end

    // Held with no fetch until the clear, also for a doorbell on another ring
    put_desc(2, 3, 0, 33);
    for (int k = 0; k < 100; k++) begin
      check(stat.halted && stat.fatal_info == 8'b0011_0010 && u_csr.irq_status_q[IRQ_FATAL] && irq,
            "halt held");
      check(quiet_view == quiet_ref && ar_log.size() == ar_ref, "activity while halted");
      @(negedge clk_i);
    end
    check(fatal_seen == 1, $sformatf("fatal events %0d", fatal_seen));

    // The W1C of FATAL releases the rings, and HALTED falls on that edge
    clear_edge = -1;
    fork
      lite_write(16'h0014, 32'(1 << IRQ_FATAL));
      begin
        wait_count = 0;
        while (clear_edge < 0 && wait_count < 40) begin
          @(posedge clk_i);
          #0.1;
          check(stat.halted == u_dut.halted_q, "STATUS.HALTED apart from the ring halt");
          if (!u_dut.halted_q) clear_edge = cycle;
          wait_count++;
        end
      end
    join
    check(clear_edge >= 0, "rings not released");
    @(negedge clk_i);
    check(!stat.halted && !u_csr.irq_status_q[IRQ_FATAL] && !irq, "halt and cause cleared");
    check(stat.fatal_info == 8'b0011_0010, "FATAL_INFO kept after the clear");

    // The failed descriptor is read again, the record lands at the unchanged tail
    send_frame(2, 0);
    send_frame(3, 0);
    wait_cpl(3);
    expect_cpl(32, ST_OK, 2);
    expect_cpl(33, ST_OK, 3);
    check(ar_log.size() >= ar_ref + 2 && ar_log[ar_ref] == RING_BASE_ADDR[1] + 16,
          "failed descriptor read again");
    check(mem_read(RING_BASE_ADDR[3] + 16) == AXI_DATA_W'(cpl_log[1]),
          "record at the unchanged tail");
    check(stat.fatal_info == 8'b0011_0010, "FATAL_INFO kept after later records");
    wait_idle();
    clear_by_csr = 1'b0;
    rd_err_resp  = 2'b10;
    end_test();
  endtask

  // ===========================================================================
  // Conflicts in one cycle
  // ===========================================================================

  function automatic logic [AXI_DATA_W-1:0] desc_word(input int slot, input int seq, input int tag,
                                                      input int e = 128);
    desc_t d;
    d      = '0;
    d.tag  = 32'(tag);
    d.slot = SLOT_W'(slot);
    d.seq  = SEQ_W'(seq);
    d.nc   = 2'd1;
    d.cap  = ITER_W'(5);
    d.e    = E_W'(e);
    return AXI_DATA_W'(d);
  endfunction

  // Records held back by a full ring, with one record of every source
  // waiting, leave in the order their jobs completed. The two jobs without
  // frames have already waited past the timeout written last, so they expire
  // on one edge and go by slot. The invalid job has its frame at the stream
  // head and does not time out, and the answer to that frame waits behind
  // them.
  task automatic test_cpl_same_cycle();
    int         expected   [$];
    int         wait_count;
    logic [5:0] held;
    begin_test("held completions in completion order");
    do_reset();
    set_timeout(0);
    @(negedge clk_i);
    auto_consume   = 1'b0;
    cfg.cpl_head   = 16'd1;
    code_enc_ok[0] = 1'b1;
    out_time       = 400;
    enable();

    // Three records fill the queue behind the full ring
    put_desc(1, 12, 0, 201);
    put_desc(1, 13, 0, 202);
    put_desc(1, 14, 0, 203);
    cycles(40);
    set_timeout(4);
    cycles(10);
    set_timeout(0);
    check(u_dut.u_cpl.fifo_count_q == 3, "three records queued");

    // Context 0 starts its output, then a fourth record fills the queue
    put_desc(1, 0, 0, 210);
    send_frame(0, 0);
    wait_count = 0;
    while (!out_busy && wait_count < 300) begin
      @(negedge clk_i);
      wait_count++;
    end
    check(out_busy, "context 0 output running");
    put_desc(1, 15, 0, 204);
    cycles(20);
    set_timeout(4);
    cycles(10);
    set_timeout(0);
    check(!u_dut.push_ready, "queue full");

    // Context 1 and the encoder end with a length error, the head frame
    // belongs to an invalid job, two jobs wait for frames
    put_desc(1, 1, 0, 211);
    if (HAS_ENC) put_desc(1, 8, 0, 212, .encode(1'b1));
    put_desc(1, 2, 0, 213, .code(2));
    put_desc(1, 6, 0, 215);
    put_desc(1, 5, 0, 214);
    cycles(20);
    send_frame(1, 0, 4, 1'b1);
    if (HAS_ENC) send_frame(8, 0, 4, 1'b1);
    send_frame(2, 0);
    wait_count = 0;
    while (!u_dut.u_table.ctx_finish[0] && wait_count < 1000) begin
      @(negedge clk_i);
      wait_count++;
    end
    set_timeout(4);
    cycles(10);
    held = {
      frm_head_valid && u_dut.u_table.head_push,
      u_dut.u_table.ctx_finish[0],
      u_dut.u_table.ctx_finish[1],
      u_dut.u_table.enc_finish || !HAS_ENC,
      u_dut.u_table.job_expired[5],
      u_dut.u_table.job_expired[6]
    };
    check(held == '1 && !u_dut.push_ready, $sformatf("sources held %b", held));

    // Free the ring and watch the edge the queue gets room
    @(negedge clk_i);
    cfg.cpl_head = '0;
    auto_consume = 1'b1;
    wait_count   = 0;
    forever begin
      @(posedge clk_i);
      if (u_dut.push_ready || wait_count == 200) break;
      wait_count++;
    end
    held = {
      !(u_dut.u_table.decide && u_dut.u_table.head_push),
      u_dut.u_table.ctx_finish[0],
      u_dut.u_table.ctx_finish[1],
      u_dut.u_table.enc_finish || !HAS_ENC,
      u_dut.u_table.job_expired[5],
      u_dut.u_table.job_expired[6]
    };
    check(held == '1, $sformatf("sources at the release edge %b", held));

    expected = {201, 202, 203, 204, 211};
    if (HAS_ENC) expected.push_back(212);
    expected.push_back(210);
    expected.push_back(214);
    expected.push_back(215);
    expected.push_back(213);
    wait_cpl(expected.size(), 4000);
    for (int i = 0; i < expected.size() && i < cpl_log.size(); i++) begin
      check(cpl_log[i].tag == 32'(expected[i]), $sformatf(
            "record %0d tag %0d, expected %0d", i, cpl_log[i].tag, expected[i]));
    end
    expect_cpl(213, ST_DESC_INVALID, 2);
    expect_cpl(210, ST_OK, 0);
    expect_cpl(211, ST_FRAME_LENGTH, 1);
    if (HAS_ENC) expect_cpl(212, ST_FRAME_LENGTH, 8);
    expect_cpl(214, ST_FRAME_MISSING, 5);
    expect_cpl(215, ST_FRAME_MISSING, 6);
    out_time = 6;
    wait_idle();
    end_test();
  endtask

  // ===========================================================================
  // Frame answers held for room in the completion queue
  // ===========================================================================

  localparam int HoldTimeout = 120;
  localparam int HoldCycles = 2 * HoldTimeout + 60;

  function automatic bit answer_held(input int slot);
    return frm_head_valid && int'(frm_slot) == slot && !frm_act_valid &&
           u_dut.u_table.head_push && !u_dut.push_ready;
  endfunction

  function automatic int answer_waits_after(input int edge_at);
    int count;
    count = 0;
    foreach (answer_wait_edge[i]) if (answer_wait_edge[i] > edge_at) count++;
    return count;
  endfunction

  function automatic int act_index(input int slot);
    foreach (act_slot_log[i]) if (act_slot_log[i] == slot) return i;
    return -1;
  endfunction

  // Background jobs tag and tag + 1 in slots 0 and 1 are decoded and hold
  // both contexts, because their packets wait for room
  task automatic hold_decoded_contexts(input int tag);
    put_desc(2, 0, 0, tag);
    put_desc(2, 1, 0, tag + 1);
    send_frame(0, 0);
    send_frame(1, 0);
    wait_decodes(2);
    cycles(dec_time + 20);
    check(stat.ctx_busy == 2'b11 && !dec_busy && out_log.size() == 0,
          "contexts not held by decoded jobs");
  endtask

  // The completion ring is held full at tail 0, and four invalid jobs in the
  // encode slots time out into the internal completion queue
  task automatic fill_cpl_queue(input int tag);
    int wait_count;
    do_reset();
    set_timeout(HoldTimeout);
    @(negedge clk_i);
    auto_consume = 1'b0;
    cfg.cpl_head = 16'd1;
    enable();
    for (int s = 12; s < 16; s++) put_desc(1, s, 0, tag + s);
    wait_count = 0;
    while (u_dut.push_ready && wait_count < HoldTimeout + 400) begin
      @(negedge clk_i);
      wait_count++;
    end
    check(!u_dut.push_ready && u_dut.u_cpl.fifo_count_q == 4 && cpl_log.size() == 0,
          "completion queue not full behind the full ring");
  endtask

  // Once the answer to the frame of the slot waits for room, the ring is
  // kept full for HoldCycles and then freed
  task automatic hold_answer(input int slot, output int room_edge);
    int run;
    int longest;
    for (int t = 0; t < 1000 && !answer_held(slot); t++) @(negedge clk_i);
    check(answer_held(slot), $sformatf("answer to the frame of slot %0d never waits for room", slot
          ));
    run     = 0;
    longest = 0;
    repeat (HoldCycles) begin
      @(negedge clk_i);
      run     = answer_held(slot) ? run + 1 : 0;
      longest = run > longest ? run : longest;
    end
    check(longest > HoldTimeout, $sformatf(
          "answer to the frame of slot %0d waited for room %0d cycles, timeout %0d",
          slot,
          longest,
          HoldTimeout
          ));
    auto_consume = 1'b1;
    room_edge    = int'(cycle);
  endtask

  // The answer to the head frame goes once room is given, ahead of the
  // record it pushes, and no frame is counted as a drop
  task automatic expect_answer(input int slot, input frm_act_e act, input int tag,
                               input int room_edge);
    int i;
    int record_edge;
    i           = act_index(slot);
    record_edge = cpl_at(tag);
    check(i >= 0, $sformatf("frame of slot %0d never answered", slot));
    if (i >= 0) begin
      check(act_log[i].act == act, $sformatf(
            "frame of slot %0d answered %s", slot, act_log[i].act.name()));
      check(act_edge_log[i] >= room_edge && act_edge_log[i] < room_edge + HoldTimeout, $sformatf(
            "frame of slot %0d answered at edge %0d, room given at edge %0d",
            slot,
            act_edge_log[i],
            room_edge
            ));
      check(act_edge_log[i] <= record_edge, $sformatf(
            "frame of slot %0d answered at edge %0d, after the record of tag %0d at edge %0d",
            slot,
            act_edge_log[i],
            tag,
            record_edge
            ));
    end
    check(drops_seen == 0 && u_csr.cnt_drops_q == 0, $sformatf(
          "%0d frames counted as drops, CNT_DROPS %0d", drops_seen, u_csr.cnt_drops_q));
  endtask

  // A job whose frame queued behind the held one takes it before its timeout,
  // which runs on only outside the held cycles
  task automatic expect_taken_in_time(input int slot);
    int    i;
    int    limit;
    string answer;
    i     = act_index(slot);
    limit = entry_edge[slot] + HoldTimeout + answer_waits_after(entry_edge[slot]);
    check(i >= 0, $sformatf("frame of slot %0d never answered", slot));
    if (i >= 0) begin
      answer = act_log[i].act == FRM_ACCEPT ? "taken" : "dropped";
      check(act_log[i].act == FRM_ACCEPT && act_edge_log[i] < limit, $sformatf(
            "frame of slot %0d %s at edge %0d, timeout of its job at edge %0d",
            slot,
            answer,
            act_edge_log[i],
            limit
            ));
    end
  endtask

  task automatic expect_missing_after_hold(input int tag, input int slot);
    int held;
    int record_edge;
    expect_cpl(tag, ST_FRAME_MISSING, slot);
    held        = answer_waits_after(entry_edge[slot]);
    record_edge = cpl_at(tag);
    check(record_edge >= entry_edge[slot] + HoldTimeout + held, $sformatf(
          "tag %0d frame missing at edge %0d, taken at %0d, timeout %0d, held %0d cycles",
          tag,
          record_edge,
          entry_edge[slot],
          HoldTimeout,
          held
          ));
  endtask

  // Job 305 times out while the queue is full, and the frame of invalid job
  // 306 then waits for its answer behind that record. Job 307 sends its
  // frame behind it, job 301 sends none.
  task automatic test_invalid_answer_held();
    int wait_count;
    int room_edge;
    int order      [6] = '{312, 313, 314, 315, 305, 306};
    begin_test("invalid-job frame held behind a full completion queue");
    fill_cpl_queue(300);

    // Older completion waiting
    put_desc(1, 5, 0, 305);
    wait_count = 0;
    while (!u_dut.u_table.job_expired[5] && wait_count < HoldTimeout + 200) begin
      @(negedge clk_i);
      wait_count++;
    end
    check(u_dut.u_table.job_expired[5] && !u_dut.push_ready, "record of tag 305 not waiting");

    // Invalid head frame and two waiting jobs
    put_desc(1, 6, 0, 306, .cap(0));
    send_frame(6, 0);
    put_desc(1, 7, 0, 307);
    send_frame(7, 0);
    put_desc(1, 1, 0, 301);
    hold_answer(6, room_edge);

    // Records and answers after the room
    wait_cpl(8, 2000);
    expect_cpl(305, ST_FRAME_MISSING, 5);
    expect_cpl(306, ST_DESC_INVALID, 6);
    expect_cpl(307, ST_OK, 7);
    for (int i = 0; i < 6 && i < cpl_log.size(); i++) begin
      check(cpl_log[i].tag == 32'(order[i]), $sformatf(
            "record %0d tag %0d, expected %0d", i, cpl_log[i].tag, order[i]));
    end
    wait_idle();
    cycles(10);
    expect_answer(6, FRM_DROP, 306, room_edge);
    expect_taken_in_time(7);
    expect_missing_after_hold(301, 1);
    end_test();
  endtask

  // Background jobs 400 and 401 are decoded and hold both contexts, because
  // their packets wait for room. The frame of normal job 403 waits for a
  // context until urgent job 404 is taken without its frame, and its drop
  // then waits for room. The frame of job 404 queues behind it, job 402
  // sends none.
  task automatic test_preempt_drop_held();
    int room_edge;
    begin_test("preempted drop held behind a full completion queue");
    fill_cpl_queue(400);

    hold_decoded_contexts(400);

    // Head frame waiting for a context
    put_desc(1, 3, 0, 403);
    send_frame(3, 0);
    put_desc(1, 2, 0, 402);
    cycles(60);
    check(frm_head_valid && frm_slot == 3 && act_index(3) < 0 && cpl_log.size() == 0,
          "frame of slot 3 not waiting for a context");

    // Urgent job without its frame
    put_desc(0, 4, 0, 404);
    send_frame(4, 0);
    hold_answer(3, room_edge);

    // Records and answers after the room
    wait_cpl(9, 2000);
    expect_cpl(403, ST_PREEMPTED, 3);
    expect_cpl(400, ST_OK, 0);
    expect_cpl(401, ST_OK, 1);
    expect_cpl(404, ST_OK, 4);
    for (int i = 0; i < 4 && i < cpl_log.size(); i++) begin
      check(cpl_log[i].tag == 32'(412 + i), $sformatf("record %0d tag %0d", i, cpl_log[i].tag));
    end
    wait_idle();
    cycles(10);
    expect_answer(3, FRM_DROP, 403, room_edge);
    expect_taken_in_time(4);
    expect_missing_after_hold(402, 2);
    end_test();
  endtask

  // Background jobs 500 and 501 are loaded with the decoder stopped, and
  // the decode of job 500 is offered, so only job 501 can be preempted. The
  // frame of normal job 503 preempts it and waits for room for its record.
  // The frame of job 504 queues behind it, job 502 sends none.
  task automatic test_preempt_accept_held();
    int room_edge;
    int i;
    begin_test("preempting frame held behind a full completion queue");
    fill_cpl_queue(500);

    // Contexts held by loaded jobs
    set_dec(1'b0);
    put_desc(2, 0, 0, 500);
    put_desc(2, 1, 0, 501);
    send_frame(0, 0);
    send_frame(1, 0);
    cycles(100);
    check(stat.ctx_busy == 2'b11 && act_index(1) >= 0 && dec_log.size() == 0,
          "contexts not held by loaded jobs");

    // Preempting head frame and two waiting jobs
    put_desc(1, 3, 0, 503);
    send_frame(3, 0);
    put_desc(1, 4, 0, 504);
    send_frame(4, 0);
    put_desc(1, 2, 0, 502);
    hold_answer(3, room_edge);

    // Decoder started once the head frame is answered
    for (int t = 0; t < 1000 && act_index(3) < 0; t++) @(negedge clk_i);
    set_dec(1'b1);
    wait_cpl(9, 2000);
    expect_cpl(501, ST_PREEMPTED, 1);
    expect_cpl(500, ST_OK, 0);
    expect_cpl(503, ST_OK, 3);
    expect_cpl(504, ST_OK, 4);
    for (int k = 0; k < 4 && k < cpl_log.size(); k++) begin
      check(cpl_log[k].tag == 32'(512 + k), $sformatf("record %0d tag %0d", k, cpl_log[k].tag));
    end
    wait_idle();
    cycles(10);
    expect_answer(3, FRM_ACCEPT, 501, room_edge);
    i = act_index(3);
    if (i >= 0) check(!act_log[i].ctx_off && act_log[i].ctx, "frame of slot 3 not in context 1");
    expect_taken_in_time(4);
    expect_missing_after_hold(502, 2);
    end_test();
  endtask

  // ===========================================================================
  // Frames of jobs whose own timeout record waits
  // ===========================================================================

  function automatic int count_cpl(input int tag);
    int n;
    n = 0;
    foreach (cpl_log[i]) if (cpl_log[i].tag == 32'(tag)) n++;
    return n;
  endfunction

  // The job times out while the queue is full, so its record waits
  task automatic wait_own_expiry(input int slot, input int tag);
    int wait_count;
    wait_count = 0;
    while (!u_dut.u_table.job_expired[slot] && wait_count < HoldTimeout + 200) begin
      @(negedge clk_i);
      wait_count++;
    end
    check(u_dut.u_table.job_expired[slot] && !u_dut.push_ready, $sformatf(
          "record of tag %0d not waiting", tag));
  endtask

  // Waits for the frame of the slot at the stream head and checks that the
  // job's own record waits there, behind a full queue
  task automatic wait_own_head(input int slot, input int tag, output int head_edge);
    for (int t = 0; t < 1000 && !(frm_head_valid && int'(frm_slot) == slot); t++) begin
      @(negedge clk_i);
    end
    head_edge = int'(cycle);
    check(frm_head_valid && int'(frm_slot) == slot, $sformatf(
          "frame of slot %0d never at the head", slot));
    check(u_dut.u_table.head_pending && !u_dut.push_ready && cpl_log.size() == 0, $sformatf(
          "record of tag %0d not waiting when its frame reached the head", tag));
  endtask

  // The answer to the frame of the slot waits for room behind the full
  // queue, with the job's own record waiting, for HoldCycles. The timer of
  // the watched job must not move meanwhile. Room is given after that.
  task automatic hold_own_answer(input int slot, input int watch, output int room_edge);
    int                   held;
    logic [TIMEOUT_W-1:0] watch_wait;
    for (int t = 0; t < 1000 && !answer_held(slot); t++) @(negedge clk_i);
    check(answer_held(slot), $sformatf("answer to the frame of slot %0d never waits for room", slot
          ));
    watch_wait = u_dut.u_table.job_wait_q[watch];
    held       = 0;
    repeat (HoldCycles) begin
      @(negedge clk_i);
      if (answer_held(slot) && u_dut.u_table.head_pending) held++;
    end
    check(held == HoldCycles, $sformatf(
          "answer to the frame of slot %0d held with its own record %0d of %0d cycles",
          slot,
          held,
          HoldCycles
          ));
    check(u_dut.u_table.job_wait_q[watch] == watch_wait, $sformatf(
          "timer of slot %0d moved from %0d to %0d while the answer waited",
          watch,
          watch_wait,
          u_dut.u_table.job_wait_q[watch]
          ));
    auto_consume = 1'b1;
    room_edge    = int'(cycle);
  endtask

  // Invalid job 606 times out while the queue is full, and its frame then
  // reaches the stream head. The frame is dropped at once and not counted,
  // and the waiting record completes the job. Job 607 sends its frame right
  // behind and takes it. Room is given only after the timeout of 607 would
  // have fallen.
  task automatic test_late_invalid_frame();
    int late_expired_edge;
    int late_head_edge;
    int answer_delay;
    int room_edge;
    int answers;
    int i;
    int order             [6] = '{612, 613, 614, 615, 606, 607};
    begin_test("late frame of a timed-out invalid job");
    fill_cpl_queue(600);

    // Invalid job timed out without its frame
    put_desc(1, 6, 0, 606, .cap(0));
    wait_own_expiry(6, 606);
    late_expired_edge = int'(cycle);

    // Late frame, and a valid job with its frame right behind
    entry_edge[7]     = -1;
    put_desc(1, 7, 0, 607);
    wait_entry(7);
    check(entry_edge[7] >= 0, "tag 607 not taken");
    send_frame(6, 0);
    send_frame(7, 0);
    wait_own_head(6, 606, late_head_edge);
    check(late_head_edge > late_expired_edge, $sformatf(
          "frame of slot 6 at the head at edge %0d, its job expired at edge %0d",
          late_head_edge,
          late_expired_edge
          ));

    // Answered in its first cycle at the head
    answer_delay = 0;
    while (!frm_act_valid && answer_delay < 2 * HoldTimeout) begin
      @(negedge clk_i);
      answer_delay++;
    end
    check(answer_delay == 1 && frm_act.act == FRM_DROP && int'(frm_slot) == 6, $sformatf(
          "frame of slot 6 answered %0d cycles after it reached the head, expected a drop after 1",
          answer_delay
          ));

    // Room only after the timeout of 607 would have fallen
    while (int'(cycle) < entry_edge[7] + 2 * HoldTimeout) @(negedge clk_i);
    i = act_index(7);
    check(cpl_log.size() == 0 && i >= 0, "frame of slot 7 not answered before the room");
    if (i >= 0) begin
      check(act_log[i].act == FRM_ACCEPT, $sformatf(
            "frame of slot 7 answered %s", act_log[i].act.name()));
    end
    auto_consume = 1'b1;
    room_edge    = int'(cycle);

    // One record for 606, and 607 decoded
    wait_cpl(6, 2000);
    wait_idle();
    cycles(10);
    expect_cpl(606, ST_DESC_INVALID, 6);
    expect_cpl(607, ST_OK, 7);
    check(count_cpl(606) == 1, "tag 606 not completed exactly once");
    check(cpl_log.size() == 6, $sformatf("%0d records, expected 6", cpl_log.size()));
    for (int k = 0; k < 6 && k < cpl_log.size(); k++) begin
      check(cpl_log[k].tag == 32'(order[k]), $sformatf(
            "record %0d tag %0d, expected %0d", k, cpl_log[k].tag, order[k]));
    end
    check(cpl_at(606) >= room_edge, "record of tag 606 before the room");
    check(drops_seen == 0 && u_csr.cnt_drops_q == 0, $sformatf(
          "%0d frames counted as drops, CNT_DROPS %0d", drops_seen, u_csr.cnt_drops_q));
    answers = 0;
    foreach (act_slot_log[k]) if (act_slot_log[k] == 6) answers++;
    check(answers == 1, $sformatf("frame of slot 6 answered %0d times", answers));
    end_test();
  endtask

  // Without HARQ. Jobs 700 and 701 are decoded and hold both contexts,
  // because their packets wait for room. Normal job 703 times out while the
  // queue is full, and its frame reaches the stream head while urgent job
  // 704 awaits its frame. The PREEMPTED drop takes the place of the waiting
  // FRAME_MISSING record.
  task automatic test_own_record_drop();
    int head_edge;
    int room_edge;
    begin_test("preempted drop of a timed-out job");
    fill_cpl_queue(700);

    hold_decoded_contexts(700);

    // Normal job timed out, urgent job waiting, then the late frame
    put_desc(1, 3, 0, 703);
    wait_own_expiry(3, 703);
    entry_edge[4] = -1;
    put_desc(0, 4, 0, 704);
    wait_entry(4);
    cycles(4);
    check(entry_edge[4] >= 0 && u_dut.u_table.urgent_waiting[4], "tag 704 not waiting as urgent");
    send_frame(3, 0);
    send_frame(4, 0);
    wait_own_head(3, 703, head_edge);
    hold_own_answer(3, 4, room_edge);

    // Records and answers after the room
    wait_cpl(8, 2000);
    wait_idle();
    cycles(10);
    expect_cpl(703, ST_PREEMPTED, 3);
    expect_cpl(700, ST_OK, 0);
    expect_cpl(701, ST_OK, 1);
    expect_cpl(704, ST_OK, 4);
    check(count_cpl(703) == 1, "tag 703 not completed exactly once");
    check(cpl_log.size() == 8, $sformatf("%0d records, expected 8", cpl_log.size()));
    for (int k = 0; k < 5 && k < cpl_log.size(); k++) begin
      check(cpl_log[k].tag == 32'(k < 4 ? 712 + k : 703), $sformatf(
            "record %0d tag %0d", k, cpl_log[k].tag));
    end
    expect_answer(3, FRM_DROP, 703, room_edge);
    expect_taken_in_time(4);
    end_test();
  endtask

  // Without HARQ. Jobs 700 and 701 are decoded and hold both contexts, and
  // normal job 703 times out while the queue is full. Its frame then waits
  // at the stream head for a context, with no urgent job waiting. Once room
  // is given the FRAME_MISSING record enters, and the frame, which has waited
  // longer than the frame timeout, is dropped and counted at once.
  task automatic test_own_record_ctx_wait();
    int head_edge;
    int room_edge;
    int record_edge;
    int held;
    int i;
    begin_test("frame of a timed-out job waiting for a context");
    fill_cpl_queue(700);

    hold_decoded_contexts(700);

    // Timed-out job, then its late frame
    put_desc(1, 3, 0, 703);
    wait_own_expiry(3, 703);
    send_frame(3, 0);
    wait_own_head(3, 703, head_edge);
    held = 0;
    repeat (HoldCycles) begin
      @(negedge clk_i);
      if (frm_head_valid && int'(frm_slot) == 3 && u_dut.u_table.ctx_wait &&
          u_dut.u_table.head_pending) begin
        held++;
      end
    end
    check(
      held == HoldCycles, $sformatf(
      "frame of slot 3 waited for a context with its own record %0d of %0d cycles", held, HoldCycles
      ));
    auto_consume = 1'b1;
    room_edge    = int'(cycle);

    // Record, then the drop of the frame for no job
    wait_cpl(7, 4000);
    wait_idle();
    cycles(10);
    expect_cpl(703, ST_FRAME_MISSING, 3);
    expect_cpl(700, ST_OK, 0);
    expect_cpl(701, ST_OK, 1);
    check(count_cpl(703) == 1, "tag 703 not completed exactly once");
    record_edge = cpl_at(703);
    i           = act_index(3);
    check(i >= 0, "frame of slot 3 never answered");
    if (i >= 0) begin
      check(
        act_log[i].act == FRM_DROP && act_edge_log[i] >= room_edge &&
            act_edge_log[i] <= record_edge + 4,
        $sformatf(
        "frame of slot 3 answered %s at edge %0d, its job's record at edge %0d",
        act_log[i].act.name(),
        act_edge_log[i],
        record_edge
        ));
    end
    check(drops_seen == 1 && u_csr.cnt_drops_q == 1, $sformatf(
          "%0d frames counted as drops, CNT_DROPS %0d, expected 1", drops_seen, u_csr.cnt_drops_q));
    end_test();
  endtask

  // Without HARQ. Jobs 800 and 801 are loaded with the decoder stopped, and
  // the decode of 800 is offered, so only 801 can be preempted. Urgent job
  // 804 times out while the queue is full, and its frame then preempts 801
  // in place of the waiting FRAME_MISSING record. Job 805 sends no frame.
  task automatic test_own_record_preempt();
    int head_edge;
    int room_edge;
    int i;
    begin_test("preempting frame of a timed-out urgent job");
    fill_cpl_queue(800);

    // Contexts held by loaded jobs
    set_dec(1'b0);
    put_desc(2, 0, 0, 800);
    put_desc(2, 1, 0, 801);
    send_frame(0, 0);
    send_frame(1, 0);
    cycles(100);
    check(stat.ctx_busy == 2'b11 && act_index(1) >= 0 && dec_log.size() == 0,
          "contexts not held by loaded jobs");

    // Urgent job timed out, a job without a frame, then the late frame
    put_desc(0, 4, 0, 804);
    wait_own_expiry(4, 804);
    entry_edge[5] = -1;
    put_desc(1, 5, 0, 805);
    wait_entry(5);
    check(entry_edge[5] >= 0, "tag 805 not taken");
    send_frame(4, 0);
    wait_own_head(4, 804, head_edge);
    hold_own_answer(4, 5, room_edge);

    // Decoder started once the head frame is answered
    for (int t = 0; t < 1000 && act_index(4) < 0; t++) @(negedge clk_i);
    set_dec(1'b1);
    wait_cpl(8, 2000);
    wait_idle();
    cycles(10);
    expect_cpl(801, ST_PREEMPTED, 1);
    expect_cpl(800, ST_OK, 0);
    expect_cpl(804, ST_OK, 4);
    expect_cpl(805, ST_FRAME_MISSING, 5);
    check(count_cpl(804) == 1, "tag 804 not completed exactly once");
    check(cpl_log.size() == 8, $sformatf("%0d records, expected 8", cpl_log.size()));
    for (int k = 0; k < 5 && k < cpl_log.size(); k++) begin
      check(cpl_log[k].tag == 32'(k < 4 ? 812 + k : 801), $sformatf(
            "record %0d tag %0d", k, cpl_log[k].tag));
    end
    expect_answer(4, FRM_ACCEPT, 801, room_edge);
    i = act_index(4);
    if (i >= 0) check(!act_log[i].ctx_off && act_log[i].ctx, "frame of slot 4 not in context 1");
    check(4 inside {dec_log}, "urgent job 804 not decoded");
    expect_missing_after_hold(805, 5);
    end_test();
  endtask

  // A code table write meets the validation of a descriptor naming the same
  // entry. The doorbell is moved one cycle per trial until both fall on one
  // edge.
  int ct_hit_edge = -1;

  always @(posedge clk_i) begin
    if (rst_ni && use_codetab && u_dut.u_fetch.new_valid_q && u_dut.u_fetch.new_q.code == '0 &&
        u_codetab.state_q == 3'd1 && u_codetab.req_hdr && u_codetab.req_q.write &&
        u_codetab.req_code == '0) begin
      ct_hit_edge = cycle + 1;
    end
  end

  task automatic load_tiny_code();
    lite_write(16'h4000, 32'h0104_0800);
    lite_write(16'h4100, 32'h0000_8100);
    lite_write(16'h4104, 32'h0000_8200);
    lite_write(16'h4108, 32'h0000_8300);
    lite_write(16'h410C, 32'h0000_8100);
    lite_write(16'h4004, 32'h0000_0001);
  endtask

  task automatic test_code_write_validation();
    logic [1:0] resp;
    int         hits;
    int         early;
    int         late;
    begin_test("code write and validation in one cycle");
    hits  = 0;
    early = 0;
    late  = 0;
    for (int shift = -8; shift <= 8; shift++) begin
      do_reset();
      use_codetab = 1'b1;
      ready_pct   = 100;
      set_timeout(40);
      load_tiny_code();
      check(ct_valid[0], "tiny code committed");
      enable();
      ct_hit_edge = -1;
      fork
        begin
          if (shift > 0) cycles(shift);
          lite_write_resp(16'h4000, 32'h0104_0800, resp);
        end
        begin
          if (shift < 0) cycles(-shift);
          put_desc(1, 0, 0, 300 + shift + 8, .e(32));
        end
      join
      wait_cpl(1, 400);
      if (cpl_log.size() == 1) begin
        if (ct_hit_edge >= 0) begin
          // The validation saw the committed entry and locked it
          hits++;
          check(resp == 2'b10, "write in the validation cycle gets SLVERR");
          check(cpl_log[0].status == ST_FRAME_MISSING, $sformatf(
                "validation saw status %0d", cpl_log[0].status));
          check(ct_valid[0], "entry still valid");
        end else if (resp == 2'b00) begin
          early++;
          check(cpl_log[0].status == ST_DESC_INVALID && !ct_valid[0], "write ahead of validation");
        end else begin
          late++;
          check(cpl_log[0].status == ST_FRAME_MISSING && ct_valid[0], "write after validation");
        end
      end
      wait_idle();
    end
    $display("code write trials: %0d on the validation edge, %0d before it, %0d after it", hits,
             early, late);
    check(hits > 0, "no trial put both on one edge");
    check(early > 0 && late > 0, $sformatf("trials before %0d, after %0d", early, late));
    use_codetab = 1'b0;
    ready_pct   = 70;
    end_test();
  endtask

  // A doorbell lands on the edge at which the fetch of its ring starts, and
  // on an edge at which the empty ring could have been fetched
  task automatic test_doorbell_fetch();
    logic [AXI_ADDR_W-1:0] entry_addr;
    int                    wait_count;
    bit                    same_edge;
    begin_test("doorbell and fetch in one cycle");
    do_reset();
    ready_pct = 100;
    enable();
    cycles(4);
    for (int i = 0; i < 3; i++) begin
      mem[RING_BASE_ADDR[1][31:4]+28'(i)] = desc_word(1 + i, 0, 400 + i);
    end

    // Tail 0 to 1, then 1 to 2 on the edge at which the read of entry 0 starts
    @(posedge clk_i);
    cfg.desc_tail[1] <= 16'd1;
    wait_count = 0;
    same_edge  = 1'b0;
    forever begin
      @(posedge clk_i);
      if (u_dut.u_fetch.rd_start && u_dut.u_fetch.rd_ring == 2'd1) begin
        cfg.desc_tail[1] <= 16'd2;
        same_edge = 1'b1;
        break;
      end
      if (wait_count == 20) break;
      wait_count++;
    end
    check(same_edge, "fetch and doorbell not on one edge");
    @(negedge clk_i);
    check(m_axi_arvalid && m_axi_araddr == RING_BASE_ADDR[1], "read of entry 0 first");
    cycles(30);
    check(stat.desc_head[1] == 2, "both descriptors fetched");
    check(ar_log.size() == 2 && ar_log[1] == RING_BASE_ADDR[1] + 16, "entry 1 read once, after");

    // The ring is empty, so a doorbell on this edge is seen one edge later
    @(posedge clk_i);
    same_edge = !u_dut.u_fetch.rd_busy_q && u_dut.u_fetch.run && !u_dut.u_fetch.buf_valid_q[1];
    cfg.desc_tail[1] <= 16'd3;
    check(same_edge, "fetch unit idle at the doorbell edge");
    check(!u_dut.u_fetch.rd_start, "fetch started on the old tail");
    @(posedge clk_i);
    check(u_dut.u_fetch.rd_start && u_dut.u_fetch.rd_ring == 2'd1, "fetch one edge after");
    cycles(30);
    check(stat.desc_head[1] == 3 && ar_log.size() == 3, "third descriptor fetched");

    for (int i = 0; i < 3; i++) send_frame(1 + i, 0);
    wait_cpl(3);
    for (int i = 0; i < 3; i++) expect_cpl(400 + i, ST_OK, 1 + i);
    ready_pct = 70;
    wait_idle();
    end_test();
  endtask

  task automatic test_ring_reset();
    begin_test("ring reset");
    do_reset();
    put_desc(1, 1, 0, 1);
    enable();
    send_frame(1, 0);
    wait_cpl(1);
    @(negedge clk_i);
    cfg.enable = 1'b0;
    put_desc(1, 2, 0, 2);
    cycles(40);
    check(stat.desc_head[1] == 1, "no fetch while disabled");
    pulse_ring_reset(1);
    pulse_ring_reset(3);
    check(stat.desc_head[1] == 0 && stat.cpl_tail == 0, "pointers reset");
    put_desc(1, 3, 0, 3);
    enable();
    send_frame(3, 0);
    wait_cpl(2);
    expect_cpl(3, ST_OK);
    check(find_cpl(2) < 0, "descriptor behind the reset not fetched");
    check(mem_read(RING_BASE_ADDR[3]) == AXI_DATA_W'(cpl_log[1]), "record at entry 0");
    wait_idle();
    end_test();
  endtask

  task automatic test_reset_mid_job();
    begin_test("reset in mid-job");
    do_reset();
    dec_time = 100;
    enable();
    put_desc(0, 1, 0, 1);
    put_desc(1, 2, 0, 2);
    put_desc(2, 3, 0, 3);
    send_frame(1, 0);
    send_frame(2, 0);
    cycles(70);
    check(dec_log.size() == 1, "decode running");
    do_reset();
    check(reset_violations == 0, "outputs low in reset");
    check(stat.idle && stat.desc_head == '0 && stat.cpl_tail == 0 && !stat.halted,
          "state abandoned");
    check(stat.ctx_busy == '0, "contexts free");
    enable();
    put_desc(1, 1, 0, 9);
    send_frame(1, 0);
    wait_cpl(1);
    expect_cpl(9, ST_OK);
    check(cpl_log.size() == 1, "only the new job completes");
    wait_idle();
    end_test();
  endtask

  task automatic test_random_traffic();
    int tag;
    int expected;
    begin_test("random traffic under backpressure");
    do_reset();
    set_timeout(2000);
    ready_pct = 40;
    dec_time  = 15;
    enable();
    tag      = 1000;
    expected = 0;
    for (int round = 0; round < 6; round++) begin
      for (int s = 0; s < 8; s++) begin
        int ring;
        ring = $urandom_range(2);
        put_desc(ring, s, round, tag);
        tag++;
        expected++;
      end
      for (int s = 0; s < 8; s++) send_frame(s, round, $urandom_range(1, 6));
      wait_cpl(expected, 8000);
    end
    check(cpl_log.size() == expected, "every job completes once");
    for (int i = 0; i < cpl_log.size(); i++) begin
      check(cpl_log[i].status == ST_OK || (!HAS_HARQ && cpl_log[i].status == ST_PREEMPTED),
            $sformatf("tag %0d status %0d", cpl_log[i].tag, cpl_log[i].status));
      for (int j = i + 1; j < cpl_log.size(); j++) begin
        check(cpl_log[i].tag != cpl_log[j].tag, "no duplicate record");
      end
    end
    ready_pct = 70;
    wait_idle();
    end_test();
  endtask

  // ===========================================================================
  // Counter carry and saturation
  // ===========================================================================

  localparam logic [LAT_W-1:0] LatMax = '1;
  localparam logic [TIMEOUT_W-1:0] WaitMax = '1;
  localparam int LatHalf = LAT_W / 2;
  localparam int WaitHalf = TIMEOUT_W / 2;
  localparam int LongHold = 66000;

  int drop_cycle = -1;

  always @(posedge clk_i) begin
    if (rst_ni && evt.drop) drop_cycle = int'(cycle);
  end

  function automatic logic [LAT_W-1:0] lat_sat(input longint value);
    return value > longint'(LatMax) ? LatMax : LAT_W'(value);
  endfunction

  // Presets are deposited at a falling edge with force and release in one
  // step, so the count goes on from the preset at the next edge. A counter
  // must be counting, one step a cycle, when it is preset, so the preset
  // stands for a longer wait of the same job. The returned shift is added
  // to the latency measured here. The preset tasks are static, because a
  // force may not name an automatic variable.
  task preset_enc_lat(input logic [LAT_W-1:0] value, output longint shift);
    logic [LAT_W-1:0] previous;
    @(negedge clk_i);
    previous = u_dut.u_table.u_enc.enc_lat_q;
    @(negedge clk_i);
    check(u_dut.u_table.u_enc.enc_lat_q == previous + 1'b1, "encoder latency not counting");
    shift = longint'(value) - longint'(u_dut.u_table.u_enc.enc_lat_q);
    force u_dut.u_table.u_enc.enc_lat_q = value;
    force u_dut.u_table.u_enc.enc_lat_low_full_q = &value[LatHalf-1:0];
    force u_dut.u_table.u_enc.enc_lat_high_full_q = &value[LAT_W-1:LatHalf];
    release u_dut.u_table.u_enc.enc_lat_q;
    release u_dut.u_table.u_enc.enc_lat_low_full_q;
    release u_dut.u_table.u_enc.enc_lat_high_full_q;
  endtask

  task preset_ctx_lat(input int ctx, input logic [LAT_W-1:0] value, output longint shift);
    logic [NUM_CTX-1:0][LAT_W-1:0] lat;
    logic [NUM_CTX-1:0]            low_full;
    logic [NUM_CTX-1:0]            high_full;
    logic [  LAT_W-1:0]            previous;
    @(negedge clk_i);
    previous = u_dut.u_table.u_ctx.ctx_lat_q[ctx];
    @(negedge clk_i);
    check(u_dut.u_table.u_ctx.ctx_lat_q[ctx] == previous + 1'b1, "decode latency not counting");
    lat            = u_dut.u_table.u_ctx.ctx_lat_q;
    low_full       = u_dut.u_table.u_ctx.ctx_lat_low_full_q;
    high_full      = u_dut.u_table.u_ctx.ctx_lat_high_full_q;
    shift          = longint'(value) - longint'(lat[ctx]);
    lat[ctx]       = value;
    low_full[ctx]  = &value[LatHalf-1:0];
    high_full[ctx] = &value[LAT_W-1:LatHalf];
    force u_dut.u_table.u_ctx.ctx_lat_q = lat;
    force u_dut.u_table.u_ctx.ctx_lat_low_full_q = low_full;
    force u_dut.u_table.u_ctx.ctx_lat_high_full_q = high_full;
    release u_dut.u_table.u_ctx.ctx_lat_q;
    release u_dut.u_table.u_ctx.ctx_lat_low_full_q;
    release u_dut.u_table.u_ctx.ctx_lat_high_full_q;
  endtask

  task preset_job_wait(input int slot, input logic [TIMEOUT_W-1:0] value);
    logic [NUM_SLOTS-1:0][TIMEOUT_W-1:0] count;
    logic [NUM_SLOTS-1:0]                low_full;
    logic [NUM_SLOTS-1:0]                high_full;
    logic [TIMEOUT_W-1:0]                previous;
    @(negedge clk_i);
    previous = u_dut.u_table.job_wait_q[slot];
    @(negedge clk_i);
    check(u_dut.u_table.job_wait_q[slot] == previous + 1'b1, $sformatf(
          "frame-missing timer of slot %0d not counting", slot));
    count           = u_dut.u_table.job_wait_q;
    low_full        = u_dut.u_table.job_wait_low_full_q;
    high_full       = u_dut.u_table.job_wait_high_full_q;
    count[slot]     = value;
    low_full[slot]  = &value[WaitHalf-1:0];
    high_full[slot] = &value[TIMEOUT_W-1:WaitHalf];
    force u_dut.u_table.job_wait_q = count;
    force u_dut.u_table.job_wait_low_full_q = low_full;
    force u_dut.u_table.job_wait_high_full_q = high_full;
    release u_dut.u_table.job_wait_q;
    release u_dut.u_table.job_wait_low_full_q;
    release u_dut.u_table.job_wait_high_full_q;
  endtask

  task preset_head_wait(input logic [TIMEOUT_W-1:0] value);
    logic [TIMEOUT_W-1:0] previous;
    @(negedge clk_i);
    previous = u_dut.u_table.head_wait_q;
    @(negedge clk_i);
    check(u_dut.u_table.head_wait_q == previous + 1'b1, "head timer not counting");
    force u_dut.u_table.head_wait_q = value;
    force u_dut.u_table.head_wait_low_full_q = &value[WaitHalf-1:0];
    force u_dut.u_table.head_wait_high_full_q = &value[TIMEOUT_W-1:WaitHalf];
    release u_dut.u_table.head_wait_q;
    release u_dut.u_table.head_wait_low_full_q;
    release u_dut.u_table.head_wait_high_full_q;
  endtask

  function automatic int cpl_at(input int tag);
    int i;
    i = find_cpl(tag);
    return i >= 0 ? cpl_cycle[i] : -1;
  endfunction

  function automatic logic [LAT_W-1:0] cpl_latency(input int tag);
    int i;
    i = find_cpl(tag);
    return i >= 0 ? cpl_log[i].latency : '0;
  endfunction

  // A decode job and, where built, an encode job whose output is held past
  // the carry of the latency count into its upper half
  task automatic test_latency_carry();
    longint worst;
    begin_test("latency counts across the carry into their upper half");
    do_reset();
    set_timeout(0);
    set_dec(1'b0);
    enable();
    code_enc_ok[0] = 1'b1;
    enc_ready      = 1'b0;
    put_desc(1, 1, 0, 11);
    if (HAS_ENC) put_desc(1, 8, 0, 18, .encode(1'b1));
    send_frame(1, 0);
    if (HAS_ENC) send_frame(8, 0);
    cycles(LongHold);
    set_dec(1'b1);
    enc_ready = 1'b1;
    wait_cpl(HAS_ENC ? 2 : 1, 400);
    cycles(8);

    expect_cpl(11, ST_OK, 1);
    check(cpl_latency(11) == LAT_W'(lat_expect[1]), $sformatf(
          "decode latency %0d, expected %0d", cpl_latency(11), lat_expect[1]));
    check(lat_expect[1] > 1 << LatHalf, "decode latency past its lower half");
    worst = lat_expect[1];
    if (HAS_ENC) begin
      expect_cpl(18, ST_OK, 8);
      check(cpl_latency(18) == LAT_W'(lat_expect[8]), $sformatf(
            "encode latency %0d, expected %0d", cpl_latency(18), lat_expect[8]));
      check(lat_expect[8] > 1 << LatHalf, "encode latency past its lower half");
      if (lat_expect[8] > worst) worst = lat_expect[8];
    end
    check(u_csr.cnt_lat_max_q == lat_sat(worst), "CNT_LAT_MAX");
    code_enc_ok = '0;
    wait_idle();
    end_test();
  endtask

  task automatic latency_top_case(input logic [LAT_W-1:0] preset, input int hold, input int tag);
    longint dec_shift;
    longint enc_shift;
    longint dec_want;
    longint enc_want;
    int     records;
    records  = cpl_log.size();
    enc_want = 0;
    set_dec(1'b0);
    enc_ready = 1'b0;
    put_desc(1, 1, tag % 16, tag);
    if (HAS_ENC) put_desc(1, 8, tag % 16, tag + 1, .encode(1'b1));
    send_frame(1, tag % 16);
    if (HAS_ENC) send_frame(8, tag % 16);
    cycles(80);
    preset_ctx_lat(0, preset, dec_shift);
    if (HAS_ENC) preset_enc_lat(preset, enc_shift);
    cycles(hold);
    set_dec(1'b1);
    enc_ready = 1'b1;
    wait_cpl(records + (HAS_ENC ? 2 : 1), 400);
    cycles(8);

    dec_want = longint'(lat_expect[1]) + dec_shift;
    expect_cpl(tag, ST_OK, 1);
    check(cpl_latency(tag) == lat_sat(dec_want), $sformatf(
          "decode latency 0x%08h, expected 0x%08h", cpl_latency(tag), lat_sat(dec_want)));
    if (HAS_ENC) begin
      enc_want = longint'(lat_expect[8]) + enc_shift;
      expect_cpl(tag + 1, ST_OK, 8);
      check(cpl_latency(tag + 1) == lat_sat(enc_want), $sformatf(
            "encode latency 0x%08h, expected 0x%08h", cpl_latency(tag + 1), lat_sat(enc_want)));
    end
    check(u_csr.cnt_lat_max_q == lat_sat(dec_want > enc_want ? dec_want : enc_want), $sformatf(
          "CNT_LAT_MAX 0x%08h", u_csr.cnt_lat_max_q));
    wait_idle();
  endtask

  // The first case stops between the carry into the all-ones upper half and
  // the top, the second runs past the top
  task automatic test_latency_saturation();
    begin_test("latency counts at and past saturation, from a preset");
    do_reset();
    set_timeout(0);
    enable();
    code_enc_ok[0] = 1'b1;
    latency_top_case(32'hFFFE_FF00, 300, 32);
    check(cpl_latency(32) > 32'hFFFF_0000 && cpl_latency(32) < LatMax,
          "first case ends between the carry and the top");
    latency_top_case(32'hFFFF_FF00, 400, 48);
    check(cpl_latency(48) == LatMax, "second case saturated");
    code_enc_ok = '0;
    end_test();
  endtask

  // Each cycle of timeout must delay the expiry by exactly one cycle, on
  // both sides of the carry into the upper half. The subordinate answers at
  // once, so every run takes the same path.
  task automatic timer_run(input int timeout, output int missing_at, output int drop_at);
    int start;
    do_reset();
    ready_pct  = 100;
    drop_cycle = -1;
    set_timeout(timeout);
    enable();
    start = int'(cycle);
    put_desc(1, 5, 0, 50);
    send_frame(7, 0);
    wait_cpl(1, timeout + 200);
    cycles(4);

    expect_cpl(50, ST_FRAME_MISSING, 5);
    missing_at = cpl_at(50) - start;
    drop_at    = drop_cycle - start;
    check(missing_at >= timeout && missing_at < timeout + 100, $sformatf(
          "frame missing after %0d cycles at timeout %0d", missing_at, timeout));
    check(drop_cycle >= 0 && drop_at >= timeout && drop_at < timeout + 100, $sformatf(
          "frame dropped after %0d cycles at timeout %0d", drop_at, timeout));
    ready_pct = 70;
  endtask

  task automatic test_timer_carry();
    int timeouts  [4] = '{100, 4095, 4096, 4097};
    int missing_at[4];
    int drop_at   [4];
    begin_test("frame timers across the carry into their upper half");
    foreach (timeouts[i]) timer_run(timeouts[i], missing_at[i], drop_at[i]);
    for (int i = 1; i < 4; i++) begin
      check(missing_at[i] - missing_at[0] == timeouts[i] - timeouts[0], $sformatf(
            "frame missing after %0d cycles at timeout %0d, after %0d at timeout %0d",
            missing_at[i],
            timeouts[i],
            missing_at[0],
            timeouts[0]
            ));
      check(drop_at[i] - drop_at[0] == timeouts[i] - timeouts[0], $sformatf(
            "frame dropped after %0d cycles at timeout %0d, after %0d at timeout %0d",
            drop_at[i],
            timeouts[i],
            drop_at[0],
            timeouts[0]
            ));
    end
    wait_idle();
    end_test();
  endtask

  // With the timeout off both timers run on and must hold at the top, so a
  // timeout written later finds that the wait has passed it
  task automatic test_timer_saturation();
    int preset_at;
    begin_test("frame timers at and past saturation, from a preset");
    do_reset();
    set_timeout(0);
    drop_cycle = -1;
    enable();
    put_desc(1, 5, 0, 50);
    put_desc(1, 6, 0, 60);
    send_frame(7, 0);
    cycles(80);
    preset_job_wait(5, WaitMax - 24'd63);
    preset_head_wait(WaitMax - 24'd63);
    cycles(300);
    check(cpl_log.size() == 0 && drop_cycle < 0, "nothing expires with the timeout off");
    set_timeout(int'(WaitMax));
    cycles(20);
    expect_cpl(50, ST_FRAME_MISSING, 5);
    check(drop_cycle >= 0 && frame_q.size() == 0, "waiting frame dropped once the timeout is set");
    check(find_cpl(60) < 0, "job without a preset still waits");

    // Timers that reach the top with the timeout at its largest value
    send_frame(7, 1);
    cycles(40);
    drop_cycle = -1;
    preset_job_wait(6, WaitMax - 24'd15);
    preset_head_wait(WaitMax - 24'd15);
    preset_at = int'(cycle);
    wait_cpl(2, 100);
    cycles(4);
    expect_cpl(60, ST_FRAME_MISSING, 6);
    check(cpl_at(60) - preset_at >= 15, $sformatf(
          "job expired %0d cycles after a preset 15 below the top", cpl_at(60) - preset_at));
    check(drop_cycle - preset_at >= 15 && drop_cycle - preset_at < 60, $sformatf(
          "frame dropped %0d cycles after a preset 15 below the top", drop_cycle - preset_at));
    wait_idle();
    end_test();
  endtask

  // The wait of a process is preset while its job is ready in the process
  // and both contexts are held, which stands for a longer wait of the same
  // job. The returned shift is added to the latency measured here.
  task preset_proc_wait(input int proc, input logic [LAT_W-1:0] value, output longint shift);
    logic [NUM_PROC-1:0][LAT_W-1:0] count;
    logic [NUM_PROC-1:0]            low_full;
    logic [NUM_PROC-1:0]            high_full;
    logic [   LAT_W-1:0]            previous;
    @(negedge clk_i);
    previous = u_dut.u_table.u_ctx.proc_wait_q[proc];
    @(negedge clk_i);
    check(u_dut.u_table.u_ctx.proc_wait_q[proc] == previous + 1'b1, $sformatf(
          "wait of process %0d not counting", proc));
    check(stat.harq_ready[proc], $sformatf("job of process %0d not ready at the preset", proc));
    shift           = longint'(value) - longint'(u_dut.u_table.u_ctx.proc_wait_q[proc]);
    count           = u_dut.u_table.u_ctx.proc_wait_q;
    low_full        = u_dut.u_table.u_ctx.proc_wait_low_full_q;
    high_full       = u_dut.u_table.u_ctx.proc_wait_high_full_q;
    count[proc]     = value;
    low_full[proc]  = &value[LatHalf-1:0];
    high_full[proc] = &value[LAT_W-1:LatHalf];
    force u_dut.u_table.u_ctx.proc_wait_q = count;
    force u_dut.u_table.u_ctx.proc_wait_low_full_q = low_full;
    force u_dut.u_table.u_ctx.proc_wait_high_full_q = high_full;
    release u_dut.u_table.u_ctx.proc_wait_q;
    release u_dut.u_table.u_ctx.proc_wait_low_full_q;
    release u_dut.u_table.u_ctx.proc_wait_high_full_q;
  endtask

  // One job waits in its process while both contexts are held. Its wait is
  // preset and held for some cycles, then the job is loaded and decoded.
  task automatic harq_wait_case(input logic [LAT_W-1:0] preset, input int hold, input int tag);
    longint shift;
    longint want;
    int     records;
    records = cpl_log.size();
    set_dec(1'b0);
    put_desc(1, 1, tag % 16, tag + 1);
    put_desc(1, 2, tag % 16, tag + 2);
    send_frame(1, tag % 16);
    send_frame(2, tag % 16);
    cycles(60);
    put_desc(1, 3, tag % 16, tag);
    cycles(30);
    send_frame(3, tag % 16);
    cycles(40);
    check(stat.harq_ready == 8'b0000_1000, "job ready in its process");
    preset_proc_wait(3, preset, shift);
    cycles(hold);
    set_dec(1'b1);
    wait_cpl(records + 3, 2000);
    cycles(8);

    want = longint'(lat_expect[3]) + shift;
    expect_cpl(tag, ST_OK, 3);
    check(load_log.size() > 0 && load_log[load_log.size()-1] == 3, "job loaded from its process");
    check(cpl_latency(tag) == lat_sat(want), $sformatf(
          "latency of the reloaded job 0x%08h, expected 0x%08h", cpl_latency(tag), lat_sat(want)));
    wait_idle();
  endtask

  // The first case carries into the upper half during the wait, the second
  // stops between the carry into the all-ones upper half and the top, and
  // the third waits past the top
  task automatic test_harq_wait_saturation();
    begin_test("HARQ load wait across its carry and at saturation, from a preset");
    do_reset();
    set_timeout(0);
    enable();
    harq_wait_case(32'h0000_FF00, 600, 32);
    check(cpl_latency(32) > 32'h0001_0000, "first case past the carry");
    harq_wait_case(32'hFFFE_FF00, 300, 48);
    check(cpl_latency(48) > 32'hFFFF_0000 && cpl_latency(48) < LatMax,
          "second case ends between the carry and the top");
    harq_wait_case(32'hFFFF_FE00, 600, 64);
    check(cpl_latency(64) == LatMax, "third case saturated");
    end_test();
  endtask

  // ===========================================================================
  // Last beats that waited in the skid register
  // ===========================================================================

  // The stand-in reports each last beat as if it had waited the given number
  // of cycles in the intake's skid register. Every latency is expected from
  // the port edge, held at the top.
  task automatic expect_port_latency(input int tag, input int slot);
    logic [LAT_W-1:0] got;
    logic [LAT_W-1:0] want;
    got  = cpl_latency(tag);
    want = lat_sat(lat_expect[slot]);
    check(got == want, $sformatf("tag %0d latency 0x%08h, port 0x%08h", tag, got, want));
  endtask

  task automatic skid_round(input longint ctx_wait, input longint proc_wait, input longint enc_wait,
                            input int tag);
    int records;
    int acts;
    records = cpl_log.size();
    acts    = act_log.size();
    set_dec(1'b0);
    enc_ready = 1'b0;
    put_desc(1, 1, tag % 16, tag + 1);
    put_desc(1, 2, tag % 16, tag + 2);
    if (HAS_HARQ) put_desc(1, 3, tag % 16, tag + 3);
    if (HAS_ENC) put_desc(1, 8, tag % 16, tag + 8, .encode(1'b1));
    send_frame(1, tag % 16, 4, 1'b0, ctx_wait);
    send_frame(2, tag % 16, 1, 1'b0, ctx_wait + 1);
    cycles(60);
    if (HAS_HARQ) send_frame(3, tag % 16, 4, 1'b0, proc_wait);
    if (HAS_ENC) send_frame(8, tag % 16, 1, 1'b0, enc_wait);
    cycles(60);
    check(act_log.size() == acts + 2 + (HAS_HARQ ? 1 : 0) + (HAS_ENC ? 1 : 0), "every frame taken");
    if (HAS_HARQ && act_log.size() > acts + 2) begin
      check(act_log[acts+2].ctx_off, "third decode frame into its process only");
    end
    set_dec(1'b1);
    enc_ready = 1'b1;
    wait_cpl(records + 2 + (HAS_HARQ ? 1 : 0) + (HAS_ENC ? 1 : 0), 4000);
    cycles(8);

    expect_cpl(tag + 1, ST_OK, 1);
    expect_cpl(tag + 2, ST_OK, 2);
    expect_port_latency(tag + 1, 1);
    expect_port_latency(tag + 2, 2);
    if (HAS_HARQ) begin
      expect_cpl(tag + 3, ST_OK, 3);
      expect_port_latency(tag + 3, 3);
      check(load_log.size() > 0 && load_log[load_log.size()-1] == 3, "job loaded from its process");
    end
    if (HAS_ENC) begin
      expect_cpl(tag + 8, ST_OK, 8);
      expect_port_latency(tag + 8, 8);
    end
    wait_idle();
  endtask

  // Short waits, waits whose report or process wait fills the lower half of
  // the count, and waits at and past the top
  task automatic test_skid_wait();
    begin_test("latency and HARQ wait from the port edge of a last beat that waited");
    do_reset();
    set_timeout(0);
    enable();
    code_enc_ok[0] = 1'b1;
    skid_round(1, 65533, 500, 32);
    check(lat_expect[1] > 20 && cpl_latency(33) == LAT_W'(lat_expect[1]), "short wait counted");
    skid_round(65534, 65534, 65534, 48);
    check(cpl_latency(49) > 32'h0001_0000 && cpl_latency(50) > 32'h0001_0000,
          "decode latencies past the carry");
    if (HAS_HARQ) check(cpl_latency(51) > 32'h0001_0000, "HARQ wait past the carry");
    if (HAS_ENC) check(cpl_latency(56) > 32'h0001_0000, "encode latency past the carry");
    skid_round(longint'(LatMax) - 2, longint'(LatMax) - 3, longint'(LatMax) + 100, 64);
    check(cpl_latency(65) == LatMax && cpl_latency(66) == LatMax, "decode latencies saturated");
    if (HAS_HARQ) check(cpl_latency(67) == LatMax, "HARQ wait saturated");
    if (HAS_ENC) check(cpl_latency(72) == LatMax, "encode latency saturated");
    check(u_csr.cnt_lat_max_q == LatMax, "CNT_LAT_MAX saturated");
    code_enc_ok = '0;
    end_test();
  endtask

  // ===========================================================================
  // Completion order, fetch order and a halt at a record write
  // ===========================================================================

  // The ports do not show the depth of the internal completion queue, so it
  // is taken from the DEPTH parameter of erw_jobq_cpl
  localparam int CplQueueDepth = 4;

  // Section 11 order of jobs that complete in one cycle, after the job
  // answered at the stream head, which these cases do not have. A length
  // error of a frame written into its process only is not in that list and
  // is put last.
  localparam int RankCtx0 = 0;
  localparam int RankCtx1 = 1;
  localparam int RankEnc = 2;
  localparam int RankTimeout = 3;
  localparam int RankProcess = 4;

  typedef struct {
    int edge_n;
    int rank;
    int slot;
  } found_t;

  found_t                  done_found                 [        $];
  int                      found_edge                 [NUM_SLOTS];
  int                      start_edge                 [        $];
  int                      start_slot                 [        $];
  int                      aw_rise_log                [        $];
  int                      b_okay_log                 [        $];
  int                      head_move_log              [        $];
  int                      frame_slot_q               [        $];
  int                      frame_rank_q               [        $];
  int                      rd_late = 0;
  bit                      ar_taken_prev;
  bit                      awvalid_prev;
  bit                      shorten_after_start = 1'b0;
  logic   [RING_PTR_W-1:0] cpl_head_prev;

  // Port events by edge, numbered as the cycle count after the edge. A job
  // completes at the edge that takes the end report of its packet or frame.
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      frame_slot_q.delete();
      frame_rank_q.delete();
    end else begin
      if (frm_act_valid && frm_act.act == FRM_ACCEPT) begin
        frame_slot_q.push_back(int'(frm_slot));
        if (frm_act.enc) frame_rank_q.push_back(RankEnc);
        else if (frm_act.ctx_off) frame_rank_q.push_back(RankProcess);
        else frame_rank_q.push_back(frm_act.ctx ? RankCtx1 : RankCtx0);
      end
      if (frm_done_valid && frame_slot_q.size() > 0) begin
        int slot;
        int rank;
        slot = frame_slot_q.pop_front();
        rank = frame_rank_q.pop_front();
        if (frm_done.len_err) begin
          found_edge[slot] = int'(cycle) + 1;
          done_found.push_back('{int'(cycle) + 1, rank, slot});
        end
      end
      if (out_done_valid) begin
        int rank;
        rank = out_done.slot[SLOT_W-1] ? RankEnc : out_done.ctx ? RankCtx1 : RankCtx0;
        found_edge[out_done.slot] = int'(cycle) + 1;
        done_found.push_back('{int'(cycle) + 1, rank, int'(out_done.slot)});
      end

      // A nonblocking update keeps the packet taken at this edge long
      if (out_cmd_valid && out_cmd_ready) begin
        start_edge.push_back(int'(cycle) + 1);
        start_slot.push_back(int'(out_cmd.slot));
        if (shorten_after_start) begin
          shorten_after_start = 1'b0;
          out_time <= 2;
        end
      end

      if (m_axi_awvalid && !awvalid_prev) aw_rise_log.push_back(int'(cycle));
      if (m_axi_bvalid && m_axi_bready && m_axi_bresp == 2'b00) begin
        b_okay_log.push_back(int'(cycle) + 1);
      end
      if (cfg_dut.cpl_head != cpl_head_prev) head_move_log.push_back(int'(cycle) + 1);
      if (ar_taken_prev && !m_axi_rvalid) rd_late++;
    end
    ar_taken_prev <= m_axi_arvalid && m_axi_arready;
    awvalid_prev  <= m_axi_awvalid;
    cpl_head_prev <= cfg_dut.cpl_head;
  end

  task automatic clear_port_logs();
    done_found.delete();
    start_edge.delete();
    start_slot.delete();
    aw_rise_log.delete();
    b_okay_log.delete();
    head_move_log.delete();
    rd_late = 0;
    foreach (found_edge[s]) found_edge[s] = -1;
    foreach (entry_edge[s]) entry_edge[s] = -1;
  endtask

  function automatic int count_below(ref int edges[$], input int limit);
    int n;
    n = 0;
    foreach (edges[i]) if (edges[i] < limit) n++;
    return n;
  endfunction

  function automatic string int_list(ref int values[$]);
    string text;
    text = "";
    foreach (values[i]) text = {text, i == 0 ? "" : " ", $sformatf("%0d", values[i])};
    return text;
  endfunction

  function automatic bit same_list(ref int a[$], ref int b[$]);
    if (a.size() != b.size()) return 1'b0;
    foreach (a[i]) if (a[i] != b[i]) return 1'b0;
    return 1'b1;
  endfunction

  task automatic wait_found(input int slot, input int limit = 400);
    int t;
    t = 0;
    while (found_edge[slot] < 0 && t < limit) begin
      @(negedge clk_i);
      t++;
    end
  endtask

  task automatic wait_entry(input int slot, input int limit = 100);
    int t;
    t = 0;
    while (entry_edge[slot] < 0 && t < limit) begin
      @(negedge clk_i);
      t++;
    end
  endtask

  // At each packet start after the watch edge, the records owed are those
  // found and not yet started as a write. A write whose AWVALID rises one
  // edge after the start counts as started. A packet still open holds no
  // room, because its job has not completed.
  task automatic check_packet_room(input string round, input int watch_edge,
                                   input int owed_at_watch, input int starts);
    int checked;
    checked = 0;
    foreach (start_edge[i]) begin
      int owed;
      int open;
      if (start_edge[i] < watch_edge) continue;
      owed = owed_at_watch;
      foreach (done_found[j]) begin
        if (done_found[j].edge_n >= watch_edge && done_found[j].edge_n < start_edge[i]) owed++;
      end
      foreach (aw_rise_log[j]) begin
        if (aw_rise_log[j] >= watch_edge && aw_rise_log[j] <= start_edge[i] + 1) owed--;
      end
      open = 0;
      for (int j = 0; j < i; j++) begin
        if (found_edge[start_slot[j]] >= start_edge[i]) open++;
      end
      checked++;
      check(owed + 1 <= CplQueueDepth, $sformatf(
            "%s: packet of slot %0d started at edge %0d, %0d records owed, %0d packet open",
            round,
            start_slot[i],
            start_edge[i],
            owed,
            open
            ));
    end
    check(checked == starts, $sformatf("%s: %0d of %0d packet starts", round, checked, starts));
  endtask

  // Records in completion order (tags 500 + slot). Decode job Y (slot 1)
  // ends its packet from context 1, then encode job E (slot 8), then decode
  // job X (slot 0) from context 0, while the ring of four entries is full,
  // four records wait in the queue and software frees one entry every
  // OrderFreeGap cycles. The round with errors adds frame-missing job T
  // (slot 5), which expires during the packet of Y, and where HARQ is built
  // length error P (slot 4) of a frame written into its process only, found
  // before the first free.
  localparam int OrderTimeout = 40;
  localparam int OrderFreeGap = 40;

  task automatic order_round(input bit with_errors);
    int     fill_slots    [6] = '{10, 11, 12, 13, 14, 15};
    int     expected_tags [$];
    int     seen_tags     [$];
    found_t order         [$];
    int     errors;
    int     jobs;
    int     x_frame;
    int     t_found;
    int     watch_edge;
    int     owed_at_watch;
    int     wait_count;
    string  round;
    round  = with_errors ? "round with errors" : "round of packets";
    errors = with_errors ? 1 + int'(HAS_HARQ) : 0;
    jobs   = 2 + int'(HAS_ENC) + errors;
    do_reset();
    clear_port_logs();
    ready_pct = 100;
    set_timeout(0);
    set_dec(1'b0);
    @(negedge clk_i);
    cfg.ring_size[3] = 16'd4;
    auto_consume     = 1'b0;
    cfg.cpl_head     = '0;
    code_enc_ok[0]   = 1'b1;
    enc_ready        = 1'b0;
    dec_time         = 30;
    out_time         = 2;
    enable();

    // V holds context 0 so that Y takes context 1
    put_desc(1, 6, 0, 506);
    put_desc(1, 1, 0, 501);
    if (HAS_ENC) put_desc(1, 8, 0, 508, .encode(1'b1));
    foreach (fill_slots[i]) put_desc(1, fill_slots[i], 0, 500 + fill_slots[i]);
    send_frame(6, 0);
    send_frame(1, 0);
    if (HAS_ENC) send_frame(8, 0);
    wait_count = 0;
    while (act_log.size() < 2 + int'(HAS_ENC) && wait_count < 400) begin
      @(negedge clk_i);
      wait_count++;
    end
    check(act_log.size() == 2 + int'(HAS_ENC), $sformatf("%s: frames not taken", round));
    if (act_log.size() >= 2) begin
      check(!act_log[0].ctx_off && !act_log[0].ctx && !act_log[1].ctx_off && act_log[1].ctx,
            $sformatf("%s: V and Y not in contexts 0 and 1", round));
    end
    if (HAS_ENC && act_log.size() >= 3) begin
      check(act_log[2].enc, $sformatf("%s: E not taken by the encoder", round));
    end

    // V decoded and written
    set_dec(1'b1);
    wait_decodes(1);
    set_dec(1'b0);
    wait_cpl(1);

    // Fill jobs time out in one cycle, two records to the ring, four queued
    set_timeout(4);
    cycles(10);
    set_timeout(0);
    cycles(20);
    check(cpl_log.size() == 3 && stat.cpl_tail == 3, $sformatf(
          "%s: %0d records, tail %0d after the fill", round, cpl_log.size(), stat.cpl_tail));

    // X into context 0
    x_frame = act_log.size();
    put_desc(1, 0, 0, 500);
    send_frame(0, 0);
    cycles(40);
    check(act_log.size() > x_frame && !act_log[x_frame].ctx_off && !act_log[x_frame].ctx, $sformatf(
          "%s: X not in context 0", round));

    // P into its process only
    if (with_errors && HAS_HARQ) begin
      put_desc(1, 4, 0, 504);
      send_frame(4, 0, 4, 1'b1);
      wait_found(4);
      check(act_log.size() == x_frame + 2 && act_log[x_frame+1].ctx_off, $sformatf(
            "%s: P not into its process only", round));
    end

    // Y decoded, E ready, X decoded
    set_dec(1'b1);
    wait_decodes(2);
    cycles(dec_time + 4);
    enc_ready = 1'b1;
    wait_decodes(3);
    cycles(dec_time + 20);
    check(dec_log.size() == 3 && dec_log[1] == 1 && dec_log[2] == 0, $sformatf(
          "%s: Y and X not decoded in turn", round));
    check(
      cpl_log.size() == 3 && out_log.size() == 1, $sformatf(
      "%s: %0d records, %0d packets before the first free", round, cpl_log.size(), out_log.size()));

    // T, timed so that the first free can start the long packet of Y ahead
    // of its expiry. The timeout stays set, because T is complete once it
    // has expired.
    t_found = -1;
    if (with_errors) begin
      set_timeout(OrderTimeout);
      put_desc(1, 5, 0, 505);
      wait_entry(5);
      check(entry_edge[5] >= 0, $sformatf("%s: T not taken", round));
      t_found = entry_edge[5] + OrderTimeout;
      while (int'(cycle) < t_found - 11) @(negedge clk_i);
      out_time            = 24;
      shorten_after_start = 1'b1;
    end

    // Free one entry at a time
    watch_edge    = int'(cycle) + 1;
    owed_at_watch = 7 + int'(with_errors && HAS_HARQ) - aw_rise_log.size();
    repeat (10) begin
      @(negedge clk_i);
      cfg.cpl_head = (cfg.cpl_head + 1'b1) % 4;
      cycles(OrderFreeGap);
    end
    @(negedge clk_i);
    auto_consume = 1'b1;
    wait_cpl(7 + jobs, 2000);
    cycles(20);

    // Records against the completion order
    if (with_errors) order.push_back('{t_found, RankTimeout, 5});
    foreach (done_found[i]) begin
      if (done_found[i].slot inside {0, 1, 4, 8}) order.push_back(done_found[i]);
    end
    order.sort(f) with (f.edge_n * 128 + f.rank * 16 + f.slot);
    expected_tags = {506};
    foreach (fill_slots[i]) expected_tags.push_back(500 + fill_slots[i]);
    foreach (order[i]) expected_tags.push_back(500 + order[i].slot);
    foreach (cpl_log[i]) seen_tags.push_back(int'(cpl_log[i].tag));
    check(same_list(seen_tags, expected_tags), $sformatf(
          "%s: records %s, expected %s", round, int_list(seen_tags), int_list(expected_tags)));
    expect_cpl(501, ST_OK, 1);
    expect_cpl(500, ST_OK, 0);
    if (HAS_ENC) expect_cpl(508, ST_OK, 8);
    if (with_errors) expect_cpl(505, ST_FRAME_MISSING, 5);
    if (with_errors && HAS_HARQ) expect_cpl(504, ST_FRAME_LENGTH, 4);

    // Reached: each job completed after the fill and before a free that
    // came ahead of its record, and nothing else completed near T
    check(order.size() == jobs, $sformatf("%s: %0d of %0d jobs done", round, order.size(), jobs));
    foreach (order[i]) begin
      int written;
      int frees;
      written = cpl_at(500 + order[i].slot);
      frees = count_below(head_move_log, written) - count_below(head_move_log, order[i].edge_n + 1);
      check(written > 0 && frees > 0, $sformatf(
            "%s: slot %0d found at edge %0d, no free before its record",
            round,
            order[i].slot,
            order[i].edge_n
            ));
    end
    if (with_errors) begin
      foreach (done_found[i]) begin
        check(done_found[i].edge_n < t_found - 4 || done_found[i].edge_n > t_found + 12, $sformatf(
              "%s: slot %0d found at edge %0d, beside the expiry of T",
              round,
              done_found[i].slot,
              done_found[i].edge_n
              ));
      end
    end

    check_packet_room(round, watch_edge, owed_at_watch, 2 + int'(HAS_ENC));

    code_enc_ok         = '0;
    enc_ready           = 1'b1;
    dec_time            = 20;
    out_time            = 6;
    ready_pct           = 70;
    shorten_after_start = 1'b0;
    wait_idle();
  endtask

  task automatic test_cpl_order_full_ring();
    begin_test("records in completion order behind a full completion ring");
    order_round(1'b0);
    order_round(1'b1);
    end_test();
  endtask

  // Descriptor reads in ring priority. Fetching is off while the rings get
  // their descriptors, all for free slots, and memory answers each read in
  // one cycle. Tags are 700 + slot.
  task automatic fetch_order_run(input int counts[NUM_RINGS], input string what);
    int seen [$];
    int want [$];
    int slot;
    do_reset();
    clear_port_logs();
    ready_pct      = 100;
    code_enc_ok[0] = 1'b1;
    slot           = 0;
    for (int r = 0; r < NUM_RINGS; r++) begin
      for (int i = 0; i < counts[r]; i++) begin
        put_desc(r, slot, 0, 700 + slot, .encode(slot >= 8));
        want.push_back(r);
        slot++;
      end
    end
    cycles(10);
    check(ar_log.size() == 0 && stat.desc_head == '0 && stat.idle, $sformatf(
          "%s: read or entry before fetching was enabled", what));
    enable();
    cycles(20 * want.size());
    foreach (ar_log[i]) begin
      for (int r = 0; r < NUM_RINGS; r++) begin
        if (ar_log[i][31:16] == RING_BASE_ADDR[r][31:16]) seen.push_back(r);
      end
    end
    check(same_list(seen, want), $sformatf(
          "%s: reads from rings %s, expected %s", what, int_list(seen), int_list(want)));
    check(entry_log.size() == want.size(), $sformatf(
          "%s: %0d of %0d descriptors taken", what, entry_log.size(), want.size()));
    check(ar_log.size() == want.size() && rd_late == 0, $sformatf(
          "%s: %0d reads, %0d answered later than one cycle", what, ar_log.size(), rd_late));
    set_timeout(10);
    wait_cpl(want.size(), 1000);
    code_enc_ok = '0;
    ready_pct   = 70;
    wait_idle();
  endtask

  task automatic test_fetch_ring_order();
    begin_test("descriptor reads in ring priority");
    fetch_order_run('{5, 5, 5}, "five on each ring");
    fetch_order_run('{2, 1, 0}, "two urgent and one normal");
    end_test();
  endtask

  // Read error at the edge that raises a record write. Decode job J (slot 1,
  // tag 801) ends its packet while the read of K's descriptor (slot 2, tag
  // 802) waits for its data beat, which is answered DECERR. The beat is
  // released one cycle later per trial until it is taken at the edge that
  // raises AWVALID for the record of J. That write completes, counts and
  // moves the completion tail, and K is read again after the clear.
  task automatic test_read_error_at_record();
    int hits;
    int read_edge;
    int wait_count;
    int reads;
    begin_test("descriptor read error on the edge that raises a record write");
    hits = 0;
    for (int lag = 1; lag <= 8 && hits == 0; lag++) begin
      do_reset();
      clear_port_logs();
      ready_pct = 100;
      enable();
      put_desc(1, 1, 0, 801);
      send_frame(1, 0);
      wait_entry(1);

      // Read of K held open
      rd_hold     = 1'b1;
      rd_err_resp = 2'b11;
      rd_err_next = 1'b1;
      rd_err_edge = -1;
      put_desc(1, 2, 0, 802);
      wait_count = 0;
      while (!out_done_valid && wait_count < 200) begin
        @(negedge clk_i);
        wait_count++;
      end
      check(out_done_valid && rd_pending.size() == 1 && !m_axi_rvalid, $sformatf(
            "lag %0d: read of K not open at the end of the packet of J", lag));

      // Data beat taken lag edges after the end report
      repeat (lag - 1) @(negedge clk_i);
      rd_hold    = 1'b0;
      wait_count = 0;
      while (rd_err_edge < 0 && wait_count < 40) begin
        @(negedge clk_i);
        wait_count++;
      end
      cycles(8);
      read_edge = rd_err_edge;
      if (verbose) begin
        $display("lag %0d: read error at edge %0d, AWVALID rises at %s", lag, read_edge, int_list(
                 aw_rise_log));
      end
      if (read_edge < 0 || aw_rise_log.size() == 0 || aw_rise_log[0] != read_edge) continue;

      hits++;
      cycles(40);
      check(cpl_log.size() == 1 && b_okay_log.size() == 1, $sformatf(
            "%0d records, %0d OKAY responses after the halt", cpl_log.size(), b_okay_log.size()));
      expect_cpl(801, ST_OK, 1);
      check(
        stat.cpl_tail == 1 && u_csr.cnt_frames_q == 1, $sformatf(
        "completion tail %0d, CNT_FRAMES %0d after the record", stat.cpl_tail, u_csr.cnt_frames_q));
      check(stat.halted && stat.fatal_info == 8'b0011_0010, $sformatf(
            "HALTED %b, FATAL_INFO %b", stat.halted, stat.fatal_info));
      reads = ar_log.size();
      pulse_fatal_clear();
      send_frame(2, 0);
      wait_cpl(2);
      expect_cpl(802, ST_OK, 2);
      check(ar_log.size() == reads + 1 && ar_log[reads] == RING_BASE_ADDR[1] + 16,
            "K not read again after the clear");
      wait_idle();
    end
    check(hits == 1, "no trial took the read error at the edge that raised AWVALID");
    rd_err_resp = 2'b10;
    ready_pct   = 70;
    end_test();
  endtask

  // The reset falls after time 0 so that the unit's release register sees an
  // edge, whatever value it starts with
  initial begin
    rst_ni = 1'b1;
    #0.5 rst_ni = 1'b0;
    cfg           = '0;
    code_valid    = '0;
    code_hdr      = '0;
    code_valid[0] = 1'b1;
    code_hdr[0]   = '{q32: 1'b0, z: 8'd16, nb: 6'd8, mb: 3'd2};
    code_valid[1] = 1'b1;
    code_hdr[1]   = '{q32: 1'b1, z: 8'd16, nb: 6'd8, mb: 3'd2};
    code_valid[2] = 1'b0;
    code_hdr[2]   = '{q32: 1'b0, z: 8'd16, nb: 6'd8, mb: 3'd2};
    code_enc_ok   = '0;
    enc_ready     = 1'b1;

    verbose       = $test$plusargs("verbose");

    // A known RTL fault, run on its own so that the rest stays in the suite
    if ($test$plusargs("ready_edge")) begin
      if (HAS_HARQ) test_urgent_ready_at_frame_end();
      $display("%0d passed, %0d failed", passed, failed);
      if (failed != 0) $error("job queue unit test failed");
      $finish;
    end

    test_basic();
    test_priority();
    test_slot_busy();
    test_sequence();
    test_timeouts();
    test_frame_missing_paused();
    test_invalid();
    test_frame_length();
    test_preempt();
    test_urgent_wait();
    test_enc_slot();
    test_rule_sets();
    test_rule_set_encode();
    test_rule_records();
    if (HAS_HARQ) begin
      test_harq_ready();
      test_harq_reserve();
      test_harq_preempt();
      test_harq_other_z();
      test_urgent_with_frame();
      test_ready_behind_frame();
    end
    test_cpl_full();
    test_cpl_small_ring();
    test_axi_error();
    test_record_error();
    test_read_error();
    test_cpl_same_cycle();
    test_invalid_answer_held();
    test_late_invalid_frame();
    if (!HAS_HARQ) begin
      test_preempt_drop_held();
      test_preempt_accept_held();
      test_own_record_drop();
      test_own_record_preempt();
      test_own_record_ctx_wait();
    end
    test_code_write_validation();
    test_doorbell_fetch();
    test_ring_reset();
    test_reset_mid_job();
    test_random_traffic();
    test_timer_carry();
    test_timer_saturation();
    test_latency_carry();
    test_latency_saturation();
    if (HAS_HARQ) test_harq_wait_saturation();
    test_skid_wait();
    test_fetch_ring_order();
    test_cpl_order_full_ring();

    begin_test("no AXI attribute or lock error");
    check(attr_errors == 0, "AXI attributes");
    check(lock_errors == 0, "entry lock");
    check(acct_errors == 0, "descriptor taken into a slot with an open job");
    end_test();

    // Without HARQ a frame never goes to a process and no job waits ready
    begin_test("context claims reached");
    for (int k = 0; k < CLAIM_KINDS; k++) begin
      if (HAS_HARQ || k inside {CLAIM_FRAME_FREE, CLAIM_FRAME_PREEMPT}) begin
        $display("claim %s: %0d", CLAIM_NAME[k], claim_seen[k]);
        check(claim_seen[k] > 0, $sformatf("claim %s never made", CLAIM_NAME[k]));
      end
    end
    end_test();

    // Last, so that an assertion of the unit that stops the run here leaves
    // every other result in the log
    test_read_error_at_record();

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("job queue unit test failed");
    $finish;
  end

  initial begin
    #2000000;
    $display("%0d passed, %0d failed", passed, failed + 1);
    $error("timeout");
    $finish;
  end

endmodule
