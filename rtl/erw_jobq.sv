// =============================================================================
// erw_jobq.sv : descriptor rings, job table, contexts and completions
// =============================================================================

`include "erw_assert.svh"

module erw_jobq
  import erw_pkg::*;
(
  input logic clk_i,
  input logic arst_ni,

  output logic                  m_axi_awvalid_o,
  input  logic                  m_axi_awready_i,
  output logic [  AXI_ID_W-1:0] m_axi_awid_o,
  output logic [AXI_ADDR_W-1:0] m_axi_awaddr_o,
  output logic [           7:0] m_axi_awlen_o,
  output logic [           2:0] m_axi_awsize_o,
  output logic [           1:0] m_axi_awburst_o,
  output logic [           3:0] m_axi_awcache_o,
  output logic [           2:0] m_axi_awprot_o,
  output logic                  m_axi_wvalid_o,
  input  logic                  m_axi_wready_i,
  output logic [AXI_DATA_W-1:0] m_axi_wdata_o,
  output logic [AXI_STRB_W-1:0] m_axi_wstrb_o,
  output logic                  m_axi_wlast_o,
  input  logic                  m_axi_bvalid_i,
  output logic                  m_axi_bready_o,
  input  logic [  AXI_ID_W-1:0] m_axi_bid_i,
  input  logic [           1:0] m_axi_bresp_i,
  output logic                  m_axi_arvalid_o,
  input  logic                  m_axi_arready_i,
  output logic [  AXI_ID_W-1:0] m_axi_arid_o,
  output logic [AXI_ADDR_W-1:0] m_axi_araddr_o,
  output logic [           7:0] m_axi_arlen_o,
  output logic [           2:0] m_axi_arsize_o,
  output logic [           1:0] m_axi_arburst_o,
  output logic [           3:0] m_axi_arcache_o,
  output logic [           2:0] m_axi_arprot_o,
  input  logic                  m_axi_rvalid_i,
  output logic                  m_axi_rready_o,
  input  logic [  AXI_ID_W-1:0] m_axi_rid_i,
  input  logic [AXI_DATA_W-1:0] m_axi_rdata_i,
  input  logic [           1:0] m_axi_rresp_i,
  input  logic                  m_axi_rlast_i,

  input  csr_cfg_t   cfg_i,
  output jobq_stat_t stat_o,
  output jobq_evt_t  evt_o,

  input  logic      [NUM_CODES-1:0] code_valid_i,
  input  code_hdr_t [NUM_CODES-1:0] code_hdr_i,
  input  logic      [NUM_CODES-1:0] code_enc_ok_i,
  output logic      [NUM_CODES-1:0] code_lock_o,

  input  logic                   frm_head_valid_i,
  input  logic      [SLOT_W-1:0] frm_slot_i,
  input  logic      [ SEQ_W-1:0] frm_seq_i,
  output logic                   frm_act_valid_o,
  output frm_act_t               frm_act_o,
  input  logic                   frm_last_i,
  input  logic      [ LAT_W-1:0] frm_last_lat_i,
  input  logic                   frm_done_valid_i,
  input  frm_done_t              frm_done_i,

  output logic      dec_cmd_valid_o,
  input  logic      dec_cmd_ready_i,
  output dec_cmd_t  dec_cmd_o,
  input  logic      dec_done_valid_i,
  input  dec_done_t dec_done_i,

  output logic      out_cmd_valid_o,
  input  logic      out_cmd_ready_i,
  output out_cmd_t  out_cmd_o,
  input  logic      out_done_valid_i,
  input  out_done_t out_done_i,

  input  logic [ NUM_PROC-1:0]            harq_valid_i,
  input  logic [ NUM_PROC-1:0]            harq_q32_i,
  input  logic [ NUM_PROC-1:0][  Z_W-1:0] harq_z_i,
  input  logic [ NUM_PROC-1:0][POS_W-1:0] harq_n_i,
  output logic                            hl_start_o,
  output logic [   PROC_W-1:0]            hl_proc_o,
  output logic [HARQ_ROW_AW:0]            hl_rows_o,
  output logic                            hl_ctx_o,
  output logic                            hl_q32_o,
  input  logic                            hl_done_i,
  output logic                            harq_end_o,
  output logic [   PROC_W-1:0]            harq_end_proc_o,
  output logic                            harq_end_ok_o,
  output logic                            harq_end_q32_o,
  output logic [      Z_W-1:0]            harq_end_z_o,
  output logic [    POS_W-1:0]            harq_end_n_o,
  input  logic                            enc_ready_i
);

  localparam logic [1:0] RespOkay = 2'b00;

  // ===========================================================================
  // Reset release
  // ===========================================================================

  logic rst_ni;

  erw_rst_sync #(
    .STAGES(1)
  ) u_rst (
    .clk_i (clk_i),
    .rst_ni(arst_ni),
    .rst_no(rst_ni)
  );

  // ===========================================================================
  // Fixed AXI attributes
  // ===========================================================================

  assign m_axi_awid_o    = '0;
  assign m_axi_awlen_o   = '0;
  assign m_axi_awsize_o  = 3'd4;
  assign m_axi_awburst_o = 2'b01;
  assign m_axi_awcache_o = 4'b0011;
  assign m_axi_awprot_o  = '0;
  assign m_axi_wstrb_o   = '1;
  assign m_axi_wlast_o   = 1'b1;
  assign m_axi_arid_o    = '0;
  assign m_axi_arlen_o   = '0;
  assign m_axi_arsize_o  = 3'd4;
  assign m_axi_arburst_o = 2'b01;
  assign m_axi_arcache_o = 4'b0011;
  assign m_axi_arprot_o  = '0;

  // Responses come in order from one ID, so IDs and RLAST carry nothing
  logic unused_axi;
  assign unused_axi = ^{m_axi_bid_i, m_axi_rid_i, m_axi_rlast_i};

  // ===========================================================================
  // Units
  // ===========================================================================

  logic                                       halted_q;
  logic      [ NUM_RINGS-1:0][RING_PTR_W-1:0] desc_head;
  logic                                       rd_err;
  logic      [           1:0]                 rd_err_ring;
  logic      [           1:0]                 rd_err_resp;
  logic      [ NUM_CODES-1:0]                 entry_lock_next;
  logic      [ NUM_CODES-1:0]                 table_lock_next;
  logic      [ NUM_SLOTS-1:0]                 slot_free;
  logic      [  NUM_PROC-1:0]                 slot_live;
  logic                                       new_valid;
  desc_t                                      new_desc;
  class_e                                     new_class;
  code_hdr_t                                  new_hdr;
  logic                                       chk_valid;
  logic      [    SLOT_W-1:0]                 chk_slot;
  logic      [     POS_W-1:0]                 chk_n;
  logic                                       chk_bad;
  logic                                       idle;
  logic      [   NUM_CTX-1:0]                 ctx_busy;
  logic                                       drop;
  logic                                       push_valid;
  cpl_t                                       push;
  logic                                       push_ready;
  logic      [      SLOT_W:0]                 push_free;
  logic                                       free_valid;
  logic      [    SLOT_W-1:0]                 free_slot;
  logic      [RING_PTR_W-1:0]                 cpl_tail;
  logic                                       wr_err;
  logic      [           1:0]                 wr_err_resp;
  logic                                       written;
  cpl_t                                       written_rec;

  erw_jobq_fetch u_fetch (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .ar_valid_o      (m_axi_arvalid_o),
    .ar_ready_i      (m_axi_arready_i),
    .ar_addr_o       (m_axi_araddr_o),
    .r_valid_i       (m_axi_rvalid_i),
    .r_ready_o       (m_axi_rready_o),
    .r_data_i        (m_axi_rdata_i),
    .r_resp_i        (m_axi_rresp_i),
    .cfg_i           (cfg_i),
    .halted_i        (halted_q),
    .head_o          (desc_head),
    .rd_err_o        (rd_err),
    .rd_err_ring_o   (rd_err_ring),
    .rd_err_resp_o   (rd_err_resp),
    .code_valid_i    (code_valid_i),
    .code_hdr_i      (code_hdr_i),
    .code_enc_ok_i   (code_enc_ok_i),
    .code_lock_next_o(entry_lock_next),
    .slot_free_i     (slot_free),
    .new_valid_o     (new_valid),
    .new_desc_o      (new_desc),
    .new_class_o     (new_class),
    .new_hdr_o       (new_hdr),
    .chk_valid_o     (chk_valid),
    .chk_slot_o      (chk_slot),
    .chk_bad_o       (chk_bad),
    .chk_n_o         (chk_n)
  );

  logic     [ NUM_PROC-1:0] harq_ready;

  // Frame timeout, registered so that the wait compares start from a flop.
  // A new timeout takes effect one cycle after its register write.
  csr_cfg_t                 table_cfg;
  logic     [TIMEOUT_W-1:0] timeout_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timeout_q <= TIMEOUT_RESET;
    end else begin
      timeout_q <= cfg_i.frame_timeout;
    end
  end

  always_comb begin
    table_cfg               = cfg_i;
    table_cfg.frame_timeout = timeout_q;
  end

  erw_jobq_table u_table (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .cfg_i           (table_cfg),
    .new_valid_i     (new_valid),
    .new_desc_i      (new_desc),
    .new_class_i     (new_class),
    .new_hdr_i       (new_hdr),
    .chk_valid_i     (chk_valid),
    .chk_slot_i      (chk_slot),
    .chk_bad_i       (chk_bad),
    .chk_n_i         (chk_n),
    .slot_free_o     (slot_free),
    .slot_live_o     (slot_live),
    .code_lock_next_o(table_lock_next),
    .idle_o          (idle),
    .ctx_busy_o      (ctx_busy),
    .drop_o          (drop),
    .frm_head_valid_i(frm_head_valid_i),
    .frm_slot_i      (frm_slot_i),
    .frm_seq_i       (frm_seq_i),
    .frm_act_valid_o (frm_act_valid_o),
    .frm_act_o       (frm_act_o),
    .frm_last_i      (frm_last_i),
    .frm_last_lat_i  (frm_last_lat_i),
    .frm_done_valid_i(frm_done_valid_i),
    .frm_done_i      (frm_done_i),
    .dec_cmd_valid_o (dec_cmd_valid_o),
    .dec_cmd_ready_i (dec_cmd_ready_i),
    .dec_cmd_o       (dec_cmd_o),
    .dec_done_valid_i(dec_done_valid_i),
    .dec_done_i      (dec_done_i),
    .out_cmd_valid_o (out_cmd_valid_o),
    .out_cmd_ready_i (out_cmd_ready_i),
    .out_cmd_o       (out_cmd_o),
    .out_done_valid_i(out_done_valid_i),
    .out_done_i      (out_done_i),
    .enc_ready_i     (enc_ready_i),
    .push_valid_o    (push_valid),
    .push_o          (push),
    .push_ready_i    (push_ready),
    .push_free_i     (push_free),
    .free_valid_i    (free_valid),
    .free_slot_i     (free_slot),
    .harq_valid_i    (harq_valid_i),
    .harq_q32_i      (harq_q32_i),
    .harq_z_i        (harq_z_i),
    .harq_n_i        (harq_n_i),
    .harq_ready_o    (harq_ready),
    .hl_start_o      (hl_start_o),
    .hl_proc_o       (hl_proc_o),
    .hl_rows_o       (hl_rows_o),
    .hl_ctx_o        (hl_ctx_o),
    .hl_q32_o        (hl_q32_o),
    .hl_done_i       (hl_done_i),
    .harq_end_o      (harq_end_o),
    .harq_end_proc_o (harq_end_proc_o),
    .harq_end_ok_o   (harq_end_ok_o),
    .harq_end_q32_o  (harq_end_q32_o),
    .harq_end_z_o    (harq_end_z_o),
    .harq_end_n_o    (harq_end_n_o)
  );

  // ===========================================================================
  // Completion ring settings
  // ===========================================================================

  // The record writer takes the size, head and ring reset from registers, so
  // its full test starts at a flop. The reset is also used as it arrives, to
  // hold back a record write in the cycle when the registered size and head
  // are still those of the old ring.
  csr_cfg_t                  cpl_cfg;
  logic     [RING_PTR_W-1:0] cpl_size_q;
  logic     [RING_PTR_W-1:0] cpl_head_q;
  logic                      cpl_reset_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_size_q  <= '0;
      cpl_head_q  <= '0;
      cpl_reset_q <= 1'b0;
    end else begin
      cpl_size_q  <= cfg_i.ring_size[NUM_RINGS];
      cpl_head_q  <= cfg_i.cpl_head;
      cpl_reset_q <= cfg_i.ring_reset[NUM_RINGS];
    end
  end

  always_comb begin
    cpl_cfg                       = cfg_i;
    cpl_cfg.ring_size[NUM_RINGS]  = cpl_size_q;
    cpl_cfg.cpl_head              = cpl_head_q;
    cpl_cfg.ring_reset[NUM_RINGS] = cpl_reset_q;
  end

  erw_jobq_cpl u_cpl (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .push_valid_i (push_valid),
    .push_i       (push),
    .push_ready_o (push_ready),
    .push_free_o  (push_free),
    .aw_valid_o   (m_axi_awvalid_o),
    .aw_ready_i   (m_axi_awready_i),
    .aw_addr_o    (m_axi_awaddr_o),
    .w_valid_o    (m_axi_wvalid_o),
    .w_ready_i    (m_axi_wready_i),
    .w_data_o     (m_axi_wdata_o),
    .b_valid_i    (m_axi_bvalid_i),
    .b_ready_o    (m_axi_bready_o),
    .b_resp_i     (m_axi_bresp_i),
    .cfg_i        (cpl_cfg),
    .ring_reset_i (cfg_i.ring_reset[NUM_RINGS]),
    .halted_i     (halted_q),
    .tail_o       (cpl_tail),
    .wr_err_o     (wr_err),
    .wr_err_resp_o(wr_err_resp),
    .free_valid_o (free_valid),
    .free_slot_o  (free_slot),
    .written_o    (written),
    .written_rec_o(written_rec)
  );

  logic [NUM_CODES-1:0] code_lock_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      code_lock_q <= '0;
    end else begin
      code_lock_q <= entry_lock_next | table_lock_next;
    end
  end

  assign code_lock_o = code_lock_q;

  // ===========================================================================
  // Halt on AXI error
  // ===========================================================================

  logic       fatal;
  logic [7:0] fatal_info;

  assign fatal = (rd_err || wr_err) && !halted_q;

  always_comb begin
    if (wr_err) begin
      fatal_info = {2'b00, wr_err_resp, 1'b0, 2'(NUM_RINGS), 1'b1};
    end else begin
      fatal_info = {2'b00, rd_err_resp, 1'b0, rd_err_ring, 1'b0};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      halted_q <= 1'b0;
    end else if (fatal) begin
      halted_q <= 1'b1;
    end else if (cfg_i.fatal_clear) begin
      halted_q <= 1'b0;
    end
  end

  // The rings stop at once, but software sees the halt two edges after the
  // error response, with IRQ_STATUS.FATAL. A clear shows at once.
  logic            halted_shown_q;
  logic [1:0]      halted_late_q;
  logic [1:0]      fatal_late_q;
  logic [1:0][7:0] fatal_info_late_q;
  logic [7:0]      fatal_info_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      halted_shown_q    <= 1'b0;
      halted_late_q     <= '0;
      fatal_late_q      <= '0;
      fatal_info_late_q <= '0;
      fatal_info_q      <= '0;
    end else begin
      halted_shown_q <= (fatal || (halted_q && !cfg_i.fatal_clear)) && halted_late_q[0] && halted_q;
      halted_late_q <= {halted_late_q[0] && halted_q, halted_q};
      fatal_late_q <= {fatal_late_q[0], fatal};
      fatal_info_late_q <= {fatal_info_late_q[0], fatal_info};
      if (fatal_late_q[1]) begin
        fatal_info_q <= fatal_info_late_q[1];
      end
    end
  end

  // ===========================================================================
  // Status and events
  // ===========================================================================

  logic      [15:0] err_info_q;
  jobq_evt_t        evt_q;
  logic             rec_error;
  logic             rec_failed;
  logic             rec_decoded;

  // A decode stopped by a rule fails like DECODE_FAIL and is no error
  assign rec_error = written_rec.status inside {ST_DESC_INVALID, ST_FRAME_LENGTH,
                                                ST_FRAME_MISSING, ST_PREEMPTED};
  assign rec_failed = written_rec.status inside {ST_DECODE_FAIL, ST_STOP_STALL,
                                                 ST_STOP_THRESHOLD, ST_STOP_FROZEN};
  assign rec_decoded = written_rec.status == ST_OK || rec_failed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_info_q <= '0;
      evt_q      <= '0;
    end else begin
      evt_q         <= '0;
      evt_q.cpl     <= written;
      evt_q.err     <= written && rec_error;
      evt_q.fail    <= written && rec_failed;
      evt_q.drop    <= drop;
      evt_q.fatal   <= fatal;
      evt_q.decoded <= written && rec_decoded;
      evt_q.rule    <= written ? written_rec.rule : RULE_NONE;
      if (written && rec_decoded) begin
        evt_q.iters   <= written_rec.iters;
        evt_q.latency <= written_rec.latency;
      end
      if (written && rec_error) begin
        err_info_q <= {written_rec.seq, written_rec.slot, written_rec.status};
      end
    end
  end

  assign evt_o = evt_q;

  logic unused_rec;
  assign unused_rec = ^{written_rec.tag, written_rec.rsvd0, written_rec.rsvd1, written_rec.rsvd3,
                        written_rec.harq_reset, written_rec.unsat, written_rec.u_last};

  // Tail, idle and error info are delayed to change at the edge where the
  // counters and IRQ_STATUS change, two edges after the write response.
  logic [1:0][RING_PTR_W-1:0] cpl_tail_q;
  logic [1:0]                 idle_q;
  logic [1:0][          15:0] err_info_late_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_tail_q      <= '0;
      idle_q          <= '1;
      err_info_late_q <= '0;
    end else begin
      cpl_tail_q      <= cfg_i.ring_reset[NUM_RINGS] ? '0 : {cpl_tail_q[0], cpl_tail};
      idle_q          <= {idle_q[0], idle};
      err_info_late_q <= {err_info_late_q[0], err_info_q};
    end
  end

  always_comb begin
    stat_o            = '0;
    stat_o.desc_head  = desc_head;
    stat_o.cpl_tail   = cpl_tail_q[1];
    stat_o.halted     = halted_shown_q;
    stat_o.idle       = idle_q[1];
    stat_o.ctx_busy   = ctx_busy;
    stat_o.err_info   = err_info_late_q[1];
    stat_o.fatal_info = fatal_info_q;
    stat_o.slot_live  = slot_live;
    // The HARQ_STATUS valid bits reach the registers from the HARQ unit itself
    stat_o.harq_valid = '0;
    stat_o.harq_ready = HAS_HARQ ? harq_ready : '0;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `ERW_ASSERT_HANDSHAKE(a_awaddr_stable, m_axi_awvalid_o, m_axi_awready_i, m_axi_awaddr_o)
  `ERW_ASSERT_HANDSHAKE(a_wdata_stable, m_axi_wvalid_o, m_axi_wready_i, m_axi_wdata_o)
  `ERW_ASSERT_HANDSHAKE(a_araddr_stable, m_axi_arvalid_o, m_axi_arready_i, m_axi_araddr_o)
  `ERW_ASSERT(a_lock_live, !idle |-> |code_lock_o)
  `ERW_ASSERT(a_halt_shown_state, stat_o.halted == (halted_q && halted_late_q[1]))
  `ERW_ASSERT(a_halt_shown, fatal_late_q[1] && halted_q && !cfg_i.fatal_clear |=> stat_o.halted)
  `ERW_ASSERT(a_halt_late, $rose(stat_o.halted) |-> $past(fatal_late_q[1]))
  `ERW_ASSERT(a_fatal_resp, fatal |-> (rd_err ? rd_err_resp : wr_err_resp) != RespOkay)
  `ERW_ASSERT(a_rule_decoded, written && written_rec.rule != RULE_NONE |-> rec_decoded)

endmodule
