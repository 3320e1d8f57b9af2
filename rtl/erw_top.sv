// =============================================================================
// erw_top.sv : Erwin-LDPC codec top level
// =============================================================================

`include "erw_assert.svh"

module erw_top
  import erw_pkg::*;
(
  input logic clk_i,
  // The port reset clears the synchronizer and also gates the port assertions
  /* verilator lint_off SYNCASYNCNET */
  input logic rst_ni,
  /* verilator lint_on SYNCASYNCNET */

  // ---------------------------------------------------------------------------
  // AXI4-Lite subordinate
  // ---------------------------------------------------------------------------
  input  logic                   s_axil_awvalid_i,
  output logic                   s_axil_awready_o,
  input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr_i,
  input  logic [            2:0] s_axil_awprot_i,
  input  logic                   s_axil_wvalid_i,
  output logic                   s_axil_wready_o,
  input  logic [AXIL_DATA_W-1:0] s_axil_wdata_i,
  input  logic [            3:0] s_axil_wstrb_i,
  output logic                   s_axil_bvalid_o,
  input  logic                   s_axil_bready_i,
  output logic [            1:0] s_axil_bresp_o,
  input  logic                   s_axil_arvalid_i,
  output logic                   s_axil_arready_o,
  input  logic [AXIL_ADDR_W-1:0] s_axil_araddr_i,
  input  logic [            2:0] s_axil_arprot_i,
  output logic                   s_axil_rvalid_o,
  input  logic                   s_axil_rready_i,
  output logic [AXIL_DATA_W-1:0] s_axil_rdata_o,
  output logic [            1:0] s_axil_rresp_o,

  // ---------------------------------------------------------------------------
  // AXI4 manager
  // ---------------------------------------------------------------------------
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

  // ---------------------------------------------------------------------------
  // LLR stream in
  // ---------------------------------------------------------------------------
  input  logic                  s_axis_tvalid_i,
  output logic                  s_axis_tready_o,
  input  logic [LLR_DATA_W-1:0] s_axis_tdata_i,
  input  logic [   TUSER_W-1:0] s_axis_tuser_i,
  input  logic                  s_axis_tlast_i,

  // ---------------------------------------------------------------------------
  // Bit stream out
  // ---------------------------------------------------------------------------
  output logic                  m_axis_tvalid_o,
  input  logic                  m_axis_tready_i,
  output logic [OUT_DATA_W-1:0] m_axis_tdata_o,
  output logic [   TUSER_W-1:0] m_axis_tuser_o,
  output logic                  m_axis_tlast_o,

  output logic irq_o
);

  // ===========================================================================
  // Reset
  // ===========================================================================

  logic rst_n;

  erw_rst_sync u_rst_sync (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .rst_no(rst_n)
  );

  // ===========================================================================
  // Internal buses
  // ===========================================================================

  csr_cfg_t                                                 csr_cfg;
  jobq_stat_t                                               jobq_stat;
  jobq_stat_t                                               csr_stat;
  logic       [   NUM_PROC-1:0]                             unused_stat;
  jobq_evt_t                                                jobq_evt;

  logic                                                     ct_req_valid;
  logic                                                     ct_req_ready;
  ct_req_t                                                  ct_req;
  logic                                                     ct_rsp_valid;
  ct_rsp_t                                                  ct_rsp;
  logic                                                     ct_refused;
  logic       [  NUM_CODES-1:0]                             code_lock;
  logic       [  NUM_CODES-1:0]                             code_valid;
  code_hdr_t  [  NUM_CODES-1:0]                             code_hdr;

  logic                                                     sched_row_valid;
  logic                                                     sched_row_ready;
  logic       [     CODE_W-1:0]                             sched_row_code;
  logic       [      ROW_W-1:0]                             sched_row_row;
  code_row_t                                                sched_row_data;

  logic       [  NUM_CODES-1:0]                             code_enc_ok;
  logic                                                     enc_row_valid;
  logic                                                     enc_row_ready;
  logic       [     CODE_W-1:0]                             enc_row_code;
  logic       [      ROW_W-1:0]                             enc_row_row;
  code_row_t                                                enc_row_data;

  logic                                                     enc_start;
  logic                                                     enc_in_valid;
  logic                                                     enc_in_ready;
  logic       [ LLR_DATA_W-1:0]                             enc_in_data;
  logic                                                     enc_in_last;
  logic                                                     enc_frame_done;
  logic                                                     enc_frame_len_err;
  logic                                                     enc_ready;
  logic                                                     enc_out_valid;
  logic                                                     enc_out_ready;
  logic       [ OUT_DATA_W-1:0]                             enc_out_data;
  logic                                                     enc_out_last;

  logic                                                     frm_head_valid;
  logic       [     SLOT_W-1:0]                             frm_slot;
  logic       [      SEQ_W-1:0]                             frm_seq;
  logic                                                     frm_act_valid;
  frm_act_t                                                 frm_act;
  logic                                                     frm_last;
  logic       [      LAT_W-1:0]                             frm_last_lat;
  logic                                                     frm_done_valid;
  frm_done_t                                                frm_done;

  logic                                                     dec_cmd_valid;
  logic                                                     dec_cmd_ready;
  dec_cmd_t                                                 dec_cmd;
  logic                                                     dec_done_valid;
  dec_done_t                                                dec_done;

  logic                                                     out_cmd_valid;
  logic                                                     out_cmd_ready;
  out_cmd_t                                                 out_cmd;
  logic                                                     out_done_valid;
  out_done_t                                                out_done;

  logic       [            1:0]                             ld_valid;
  logic                                                     ld_ctx;
  logic                                                     ld_q32;
  logic       [            1:0][      COL_W-1:0]            ld_bank;
  logic       [            1:0][     WORD_W-1:0]            ld_word;
  logic       [            1:0][      LANES-1:0]            ld_lane_en;
  logic       [            1:0][      LANES-1:0][SYM_W-1:0] ld_data;
  logic       [            1:0]                             lr_valid;
  logic                                                     lr_ctx;
  logic       [            1:0][      COL_W-1:0]            lr_bank;
  logic       [            1:0][     WORD_W-1:0]            lr_word;
  logic       [            1:0][      LANES-1:0][SYM_W-1:0] lr_data;

  logic                                                     dr_valid;
  logic                                                     dr_ctx;
  logic                                                     dr_q32;
  logic       [      COL_W-1:0]                             dr_bank;
  logic       [      MAX_Z-1:0][       GF_W-1:0]            dr_hd;

  dec_issue_t                                               iss;
  cnu_ctl_t                                                 cnu_ctl;
  dec_wb_t                                                  wb;
  cnu_app4_t  [      LANES-1:0]                             app_rd;
  cnu_c2v4_t  [      LANES-1:0]                             c2v_rd;
  cnu_app4_t  [      LANES-1:0]                             app_new;
  cnu_app32_t [      LANES-1:0]                             app_rd32;
  cnu_app32_t [      LANES-1:0]                             app_new32;
  c2v_rec4_t  [      LANES-1:0]                             rec_new;
  logic       [      LANES-1:0]                             cnu_valid;
  logic       [      LANES-1:0]                             cnu_sat;
  logic       [      LANES-1:0]                             cnu_changed;

  cnu32_ctl_t                                               cnu32_ctl;
  cnu_c2v32_t [      LANES-1:0]                             c2v32_rd;
  c2v_rec32_t [      LANES-1:0]                             rec32_new;
  logic       [      LANES-1:0]                             cnu32_valid;
  logic       [      LANES-1:0]                             cnu32_sat;
  logic       [      LANES-1:0]                             cnu32_changed;

  logic       [            1:0]                             hw_valid;
  logic       [            1:0]                             hw_ready;
  logic       [     PROC_W-1:0]                             hw_proc;
  logic                                                     hw_q32;
  logic       [            1:0][HARQ_ROW_AW-1:0]            hw_row;
  logic       [            1:0][      LANES-1:0]            hw_lane_en;
  logic       [            1:0][      LANES-1:0]            hw_add;
  logic       [            1:0][ HARQ_ROW_W-1:0]            hw_data;
  logic       [            1:0]                             hc_valid;
  logic       [            1:0][      LANES-1:0]            hc_lane_en;
  logic       [            1:0][ HARQ_ROW_W-1:0]            hc_data;
  logic       [   NUM_PROC-1:0]                             harq_valid;
  logic       [   NUM_PROC-1:0]                             harq_q32;
  logic       [   NUM_PROC-1:0][        Z_W-1:0]            harq_z;
  logic       [   NUM_PROC-1:0][      POS_W-1:0]            harq_n;
  logic                                                     harq_end;
  logic       [     PROC_W-1:0]                             harq_end_proc;
  logic                                                     harq_end_ok;
  logic                                                     harq_end_q32;
  logic       [        Z_W-1:0]                             harq_end_z;
  logic       [      POS_W-1:0]                             harq_end_n;
  logic                                                     hl_start;
  logic       [     PROC_W-1:0]                             hl_proc;
  logic       [  HARQ_ROW_AW:0]                             hl_rows;
  logic                                                     hl_ctx;
  logic                                                     hl_q32;
  logic                                                     hl_done;
  logic                                                     hl_valid;
  logic       [HARQ_ROW_AW-1:0]                             hl_row;
  logic       [HARQ_MACROS-1:0]                             hl_row_en;
  logic       [HARQ_MACROS-1:0][ HARQ_ROW_W-1:0]            hl_data;

  // ===========================================================================
  // Registers and code table
  // ===========================================================================

  // The process valid bits go to the registers from the HARQ unit, which
  // keeps the job queue free of a path from input to output
  assign csr_stat.desc_head  = jobq_stat.desc_head;
  assign csr_stat.cpl_tail   = jobq_stat.cpl_tail;
  assign csr_stat.halted     = jobq_stat.halted;
  assign csr_stat.idle       = jobq_stat.idle;
  assign csr_stat.ctx_busy   = jobq_stat.ctx_busy;
  assign csr_stat.err_info   = jobq_stat.err_info;
  assign csr_stat.fatal_info = jobq_stat.fatal_info;
  assign csr_stat.slot_live  = jobq_stat.slot_live;
  assign csr_stat.harq_valid = harq_valid;
  assign csr_stat.harq_ready = jobq_stat.harq_ready;
  assign unused_stat         = jobq_stat.harq_valid;

  erw_csr u_csr (
    .clk_i           (clk_i),
    .arst_ni         (rst_n),
    .s_axil_awvalid_i(s_axil_awvalid_i),
    .s_axil_awready_o(s_axil_awready_o),
    .s_axil_awaddr_i (s_axil_awaddr_i),
    .s_axil_awprot_i (s_axil_awprot_i),
    .s_axil_wvalid_i (s_axil_wvalid_i),
    .s_axil_wready_o (s_axil_wready_o),
    .s_axil_wdata_i  (s_axil_wdata_i),
    .s_axil_wstrb_i  (s_axil_wstrb_i),
    .s_axil_bvalid_o (s_axil_bvalid_o),
    .s_axil_bready_i (s_axil_bready_i),
    .s_axil_bresp_o  (s_axil_bresp_o),
    .s_axil_arvalid_i(s_axil_arvalid_i),
    .s_axil_arready_o(s_axil_arready_o),
    .s_axil_araddr_i (s_axil_araddr_i),
    .s_axil_arprot_i (s_axil_arprot_i),
    .s_axil_rvalid_o (s_axil_rvalid_o),
    .s_axil_rready_i (s_axil_rready_i),
    .s_axil_rdata_o  (s_axil_rdata_o),
    .s_axil_rresp_o  (s_axil_rresp_o),
    .cfg_o           (csr_cfg),
    .stat_i          (csr_stat),
    .evt_i           (jobq_evt),
    .ct_refused_i    (ct_refused),
    .ct_req_valid_o  (ct_req_valid),
    .ct_req_ready_i  (ct_req_ready),
    .ct_req_o        (ct_req),
    .ct_rsp_valid_i  (ct_rsp_valid),
    .ct_rsp_i        (ct_rsp),
    .irq_o           (irq_o)
  );

  erw_codetab u_codetab (
    .clk_i            (clk_i),
    .arst_ni          (rst_n),
    .ct_req_valid_i   (ct_req_valid),
    .ct_req_ready_o   (ct_req_ready),
    .ct_req_i         (ct_req),
    .ct_rsp_valid_o   (ct_rsp_valid),
    .ct_rsp_o         (ct_rsp),
    .refused_o        (ct_refused),
    .lock_i           (code_lock),
    .valid_o          (code_valid),
    .hdr_o            (code_hdr),
    .enc_ok_o         (code_enc_ok),
    .sched_row_valid_i(sched_row_valid),
    .sched_row_ready_o(sched_row_ready),
    .sched_row_code_i (sched_row_code),
    .sched_row_row_i  (sched_row_row),
    .sched_row_data_o (sched_row_data),
    .enc_row_valid_i  (enc_row_valid),
    .enc_row_ready_o  (enc_row_ready),
    .enc_row_code_i   (enc_row_code),
    .enc_row_row_i    (enc_row_row),
    .enc_row_data_o   (enc_row_data)
  );

  // ===========================================================================
  // Jobs
  // ===========================================================================

  erw_jobq u_jobq (
    .clk_i           (clk_i),
    .arst_ni         (rst_n),
    .m_axi_awvalid_o (m_axi_awvalid_o),
    .m_axi_awready_i (m_axi_awready_i),
    .m_axi_awid_o    (m_axi_awid_o),
    .m_axi_awaddr_o  (m_axi_awaddr_o),
    .m_axi_awlen_o   (m_axi_awlen_o),
    .m_axi_awsize_o  (m_axi_awsize_o),
    .m_axi_awburst_o (m_axi_awburst_o),
    .m_axi_awcache_o (m_axi_awcache_o),
    .m_axi_awprot_o  (m_axi_awprot_o),
    .m_axi_wvalid_o  (m_axi_wvalid_o),
    .m_axi_wready_i  (m_axi_wready_i),
    .m_axi_wdata_o   (m_axi_wdata_o),
    .m_axi_wstrb_o   (m_axi_wstrb_o),
    .m_axi_wlast_o   (m_axi_wlast_o),
    .m_axi_bvalid_i  (m_axi_bvalid_i),
    .m_axi_bready_o  (m_axi_bready_o),
    .m_axi_bid_i     (m_axi_bid_i),
    .m_axi_bresp_i   (m_axi_bresp_i),
    .m_axi_arvalid_o (m_axi_arvalid_o),
    .m_axi_arready_i (m_axi_arready_i),
    .m_axi_arid_o    (m_axi_arid_o),
    .m_axi_araddr_o  (m_axi_araddr_o),
    .m_axi_arlen_o   (m_axi_arlen_o),
    .m_axi_arsize_o  (m_axi_arsize_o),
    .m_axi_arburst_o (m_axi_arburst_o),
    .m_axi_arcache_o (m_axi_arcache_o),
    .m_axi_arprot_o  (m_axi_arprot_o),
    .m_axi_rvalid_i  (m_axi_rvalid_i),
    .m_axi_rready_o  (m_axi_rready_o),
    .m_axi_rid_i     (m_axi_rid_i),
    .m_axi_rdata_i   (m_axi_rdata_i),
    .m_axi_rresp_i   (m_axi_rresp_i),
    .m_axi_rlast_i   (m_axi_rlast_i),
    .cfg_i           (csr_cfg),
    .stat_o          (jobq_stat),
    .evt_o           (jobq_evt),
    .code_valid_i    (code_valid),
    .code_hdr_i      (code_hdr),
    .code_enc_ok_i   (code_enc_ok),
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
    .harq_valid_i    (harq_valid),
    .harq_q32_i      (harq_q32),
    .harq_z_i        (harq_z),
    .harq_n_i        (harq_n),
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
  // Intake
  // ===========================================================================

  erw_llrin u_llrin (
    .clk_i           (clk_i),
    .arst_ni         (rst_n),
    .s_axis_tvalid_i (s_axis_tvalid_i),
    .s_axis_tready_o (s_axis_tready_o),
    .s_axis_tdata_i  (s_axis_tdata_i),
    .s_axis_tuser_i  (s_axis_tuser_i),
    .s_axis_tlast_i  (s_axis_tlast_i),
    .frm_head_valid_o(frm_head_valid),
    .frm_slot_o      (frm_slot),
    .frm_seq_o       (frm_seq),
    .frm_act_valid_i (frm_act_valid),
    .frm_act_i       (frm_act),
    .frm_last_o      (frm_last),
    .frm_last_lat_o  (frm_last_lat),
    .frm_done_valid_o(frm_done_valid),
    .frm_done_o      (frm_done),
    .ld_valid_o      (ld_valid),
    .ld_ctx_o        (ld_ctx),
    .ld_q32_o        (ld_q32),
    .ld_bank_o       (ld_bank),
    .ld_word_o       (ld_word),
    .ld_lane_en_o    (ld_lane_en),
    .ld_data_o       (ld_data),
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
    .enc_start_o     (enc_start),
    .enc_valid_o     (enc_in_valid),
    .enc_ready_i     (enc_in_ready),
    .enc_data_o      (enc_in_data),
    .enc_last_o      (enc_in_last),
    .enc_done_i      (enc_frame_done),
    .enc_len_err_i   (enc_frame_len_err)
  );

  // ===========================================================================
  // HARQ processes
  // ===========================================================================

  // Load groups are eight rows, so the row base has no low bits
  logic [2:0] unused_hl_row;
  assign unused_hl_row = hl_row[2:0];

  if (HAS_HARQ) begin : g_harq
    logic [1:0][HARQ_ROW_AW-1:0] hc_row;
    logic                        hl_busy;

    erw_harq u_harq (
      .clk_i      (clk_i),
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
      .c_row_o    (hc_row),
      .c_lane_en_o(hc_lane_en),
      .c_data_o   (hc_data),
      .ld_start_i (hl_start),
      .ld_proc_i  (hl_proc),
      .ld_rows_i  (hl_rows),
      .ld_busy_o  (hl_busy),
      .ld_done_o  (hl_done),
      .hl_valid_o (hl_valid),
      .hl_row_o   (hl_row),
      .hl_row_en_o(hl_row_en),
      .hl_data_o  (hl_data),
      .frm_end_i  (harq_end),
      .frm_proc_i (harq_end_proc),
      .frm_ok_i   (harq_end_ok),
      .frm_q32_i  (harq_end_q32),
      .frm_z_i    (harq_end_z),
      .frm_n_i    (harq_end_n),
      .clear_i    (csr_cfg.harq_clear),
      .valid_o    (harq_valid),
      .q32_o      (harq_q32),
      .z_o        (harq_z),
      .n_o        (harq_n)
    );

    logic [$bits(hc_row):0] unused_load;
    assign unused_load = {hc_row, hl_busy};
  end else begin : g_no_harq
    assign hw_ready   = '0;
    assign hc_valid   = '0;
    assign hc_lane_en = '0;
    assign hc_data    = '0;
    assign harq_valid = '0;
    assign harq_q32   = '0;
    assign harq_z     = '0;
    assign harq_n     = '0;
    assign hl_done    = 1'b0;
    assign hl_valid   = 1'b0;
    assign hl_row     = '0;
    assign hl_row_en  = '0;
    assign hl_data    = '0;

    logic [                 $bits({hw_valid, hw_proc, hw_q32, hw_row})-1:0] unused_write;
    logic [                       $bits({hw_lane_en, hw_add, hw_data})-1:0] unused_write_data;
    logic [$bits({harq_end, harq_end_proc, harq_end_ok, harq_end_q32})-1:0] unused_end;
    logic [                            $bits({harq_end_z, harq_end_n})-1:0] unused_end_size;
    logic [                        $bits({hl_start, hl_proc, hl_rows})-1:0] unused_load;

    assign unused_write      = {hw_valid, hw_proc, hw_q32, hw_row};
    assign unused_write_data = {hw_lane_en, hw_add, hw_data};
    assign unused_end        = {harq_end, harq_end_proc, harq_end_ok, harq_end_q32};
    assign unused_end_size   = {harq_end_z, harq_end_n};
    assign unused_load       = {hl_start, hl_proc, hl_rows};
  end

  // ===========================================================================
  // Decode core
  // ===========================================================================

  erw_sched u_sched (
    .clk_i           (clk_i),
    .arst_ni         (rst_n),
    .dec_cmd_valid_i (dec_cmd_valid),
    .dec_cmd_ready_o (dec_cmd_ready),
    .dec_cmd_i       (dec_cmd),
    .dec_done_valid_o(dec_done_valid),
    .dec_done_o      (dec_done),
    .row_rd_valid_o  (sched_row_valid),
    .row_rd_ready_i  (sched_row_ready),
    .row_rd_code_o   (sched_row_code),
    .row_rd_row_o    (sched_row_row),
    .row_rd_data_i   (sched_row_data),
    .iss_o           (iss),
    .cnu_ctl_o       (cnu_ctl),
    .cnu32_ctl_o     (cnu32_ctl),
    .wb_o            (wb),
    .cnu_valid_i     (cnu_valid),
    .cnu_sat_i       (cnu_sat),
    .cnu_changed_i   (cnu_changed),
    .cnu32_valid_i   (cnu32_valid),
    .cnu32_sat_i     (cnu32_sat),
    .cnu32_changed_i (cnu32_changed)
  );

  erw_qmem u_qmem (
    .clk_i       (clk_i),
    .arst_ni     (rst_n),
    .iss_i       (iss),
    .rd_app_o    (app_rd),
    .wb_i        (wb),
    .wb_app_i    (app_new),
    .rd_app32_o  (app_rd32),
    .wb_app32_i  (app_new32),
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
    .hl_group_i  (hl_row[HARQ_ROW_AW-1:3]),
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

  erw_c2v u_c2v (
    .clk_i     (clk_i),
    .arst_ni   (rst_n),
    .iss_i     (iss),
    .rd_c2v_o  (c2v_rd),
    .rd_c2v32_o(c2v32_rd),
    .wb_i      (wb),
    .wb_rec_i  (rec_new),
    .wb_rec32_i(rec32_new)
  );

  for (genvar lane = 0; lane < LANES; lane++) begin : g_cnu
    erw_cnu u_cnu (
      .clk_i      (clk_i),
      .arst_ni    (rst_n),
      .ctl_i      (cnu_ctl),
      .app_i      (app_rd[lane]),
      .c2v_i      (c2v_rd[lane]),
      .out_valid_o(cnu_valid[lane]),
      .app_o      (app_new[lane]),
      .rec_o      (rec_new[lane]),
      .sat_o      (cnu_sat[lane]),
      .changed_o  (cnu_changed[lane])
    );
  end

  // ===========================================================================
  // GF(32) check-node units
  // ===========================================================================

  if (HAS_GF32) begin : g_gf32
    logic [LANES-1:0][BEAT_W-1:0] cnu32_beat;

    for (genvar lane = 0; lane < LANES; lane++) begin : g_cnu32
      erw_cnu32 u_cnu32 (
        .clk_i      (clk_i),
        .arst_ni    (rst_n),
        .ctl_i      (cnu32_ctl),
        .app_i      (app_rd32[lane]),
        .c2v_i      (c2v32_rd[lane]),
        .out_valid_o(cnu32_valid[lane]),
        .out_beat_o (cnu32_beat[lane]),
        .app_o      (app_new32[lane]),
        .rec_o      (rec32_new[lane]),
        .sat_o      (cnu32_sat[lane]),
        .changed_o  (cnu32_changed[lane])
      );
    end

`ifndef SYNTHESIS
    // Every unit leaves with the beat that the write stage carries
    a_cnu32_beat :
    assert property (@(posedge clk_i) disable iff (!rst_n)
        |cnu32_valid |-> cnu32_beat == {LANES{wb.beat}})
    else $error("%m: GF(32) check-node beat out of step");
`else
    logic [LANES-1:0][BEAT_W-1:0] unused_beat;
    assign unused_beat = cnu32_beat;
`endif
  end else begin : g_no_gf32
    cnu32_ctl_t             unused_ctl32;
    cnu_app32_t [LANES-1:0] unused_app32;
    cnu_c2v32_t [LANES-1:0] unused_c2v32;

    assign cnu32_valid   = '0;
    assign cnu32_sat     = '0;
    assign cnu32_changed = '0;
    assign unused_ctl32  = cnu32_ctl;
    assign unused_app32  = app_rd32;
    assign unused_c2v32  = c2v32_rd;

    for (genvar lane = 0; lane < LANES; lane++) begin : g_tie
      for (genvar col = 0; col < COLS_PER_BEAT; col++) begin : g_col
        assign app_new32[lane][col] = '0;
      end
      assign rec32_new[lane] = '0;
    end
  end

  // ===========================================================================
  // Output
  // ===========================================================================

  erw_out u_out (
    .clk_i           (clk_i),
    .arst_ni         (rst_n),
    .out_cmd_valid_i (out_cmd_valid),
    .out_cmd_ready_o (out_cmd_ready),
    .out_cmd_i       (out_cmd),
    .out_done_valid_o(out_done_valid),
    .out_done_o      (out_done),
    .dr_valid_o      (dr_valid),
    .dr_ctx_o        (dr_ctx),
    .dr_q32_o        (dr_q32),
    .dr_bank_o       (dr_bank),
    .dr_hd_i         (dr_hd),
    .m_axis_tvalid_o (m_axis_tvalid_o),
    .m_axis_tready_i (m_axis_tready_i),
    .m_axis_tdata_o  (m_axis_tdata_o),
    .m_axis_tuser_o  (m_axis_tuser_o),
    .m_axis_tlast_o  (m_axis_tlast_o),
    .enc_valid_i     (enc_out_valid),
    .enc_ready_o     (enc_out_ready),
    .enc_data_i      (enc_out_data),
    .enc_last_i      (enc_out_last)
  );

  // ===========================================================================
  // Encoder
  // ===========================================================================

  if (HAS_ENC) begin : g_enc
    logic enc_idle;
    logic enc_done;

    erw_enc u_enc (
      .clk_i          (clk_i),
      .arst_ni        (rst_n),
      .start_valid_i  (enc_start),
      .start_code_i   (frm_act.code),
      .start_hdr_i    (frm_act.hdr),
      .start_s_i      (frm_act.s[POS_W:0]),
      .idle_o         (enc_idle),
      .in_valid_i     (enc_in_valid),
      .in_ready_o     (enc_in_ready),
      .in_data_i      (enc_in_data),
      .in_last_i      (enc_in_last),
      .frame_done_o   (enc_frame_done),
      .frame_len_err_o(enc_frame_len_err),
      .row_rd_valid_o (enc_row_valid),
      .row_rd_ready_i (enc_row_ready),
      .row_rd_code_o  (enc_row_code),
      .row_rd_row_o   (enc_row_row),
      .row_rd_data_i  (enc_row_data),
      .ready_o        (enc_ready),
      .out_valid_o    (enc_out_valid),
      .out_ready_i    (enc_out_ready),
      .out_data_o     (enc_out_data),
      .out_last_o     (enc_out_last),
      .done_o         (enc_done)
    );

`ifndef SYNTHESIS
    a_enc_start_idle :
    assert property (@(posedge clk_i) disable iff (!rst_n) enc_start |-> enc_idle)
    else $error("%m: encoder started while busy");
    a_enc_done_sent :
    assert property (@(posedge clk_i) disable iff (!rst_n) enc_done |-> $past(
      enc_out_valid && enc_out_ready && enc_out_last
    ))
    else $error("%m: encoder done without its last beat");
`else
    logic [1:0] unused_enc_status;
    assign unused_enc_status = {enc_idle, enc_done};
`endif
  end else begin : g_no_enc
    assign enc_in_ready      = 1'b0;
    assign enc_frame_done    = 1'b0;
    assign enc_frame_len_err = 1'b0;
    assign enc_row_valid     = 1'b0;
    assign enc_row_code      = '0;
    assign enc_row_row       = '0;
    assign enc_ready         = 1'b0;
    assign enc_out_valid     = 1'b0;
    assign enc_out_data      = '0;
    assign enc_out_last      = 1'b0;

    // Encode frames never reach the encoder side of intake in this build
    logic [$bits({enc_start, enc_in_valid, enc_in_data, enc_in_last})-1:0] unused_enc_in;
    logic [       $bits({enc_row_ready, enc_row_data, enc_out_ready})-1:0] unused_enc_out;

    assign unused_enc_in  = {enc_start, enc_in_valid, enc_in_data, enc_in_last};
    assign unused_enc_out = {enc_row_ready, enc_row_data, enc_out_ready};
  end

  // ===========================================================================
  // Interface assertions
  // ===========================================================================

  // Block outputs held until taken
  `ERW_ASSERT_HANDSHAKE(a_axil_b_hold, s_axil_bvalid_o, s_axil_bready_i, s_axil_bresp_o)
  `ERW_ASSERT_HANDSHAKE(a_axil_r_hold, s_axil_rvalid_o, s_axil_rready_i, {s_axil_rdata_o,
                                                                          s_axil_rresp_o})
  `ERW_ASSERT_HANDSHAKE(a_axi_aw_hold, m_axi_awvalid_o, m_axi_awready_i, {
                        m_axi_awid_o, m_axi_awaddr_o, m_axi_awlen_o, m_axi_awsize_o,
                        m_axi_awburst_o, m_axi_awcache_o, m_axi_awprot_o})
  `ERW_ASSERT_HANDSHAKE(a_axi_w_hold, m_axi_wvalid_o, m_axi_wready_i, {
                        m_axi_wdata_o, m_axi_wstrb_o, m_axi_wlast_o})
  `ERW_ASSERT_HANDSHAKE(a_axi_ar_hold, m_axi_arvalid_o, m_axi_arready_i, {
                        m_axi_arid_o, m_axi_araddr_o, m_axi_arlen_o, m_axi_arsize_o,
                        m_axi_arburst_o, m_axi_arcache_o, m_axi_arprot_o})
  `ERW_ASSERT_HANDSHAKE(a_out_hold, m_axis_tvalid_o, m_axis_tready_i, {
                        m_axis_tdata_o, m_axis_tuser_o, m_axis_tlast_o})

  // Block inputs held until taken
  `ERW_ASSERT_HANDSHAKE(a_axil_aw_in_hold, s_axil_awvalid_i, s_axil_awready_o, {s_axil_awaddr_i,
                                                                                s_axil_awprot_i})
  `ERW_ASSERT_HANDSHAKE(a_axil_w_in_hold, s_axil_wvalid_i, s_axil_wready_o, {s_axil_wdata_i,
                                                                             s_axil_wstrb_i})
  `ERW_ASSERT_HANDSHAKE(a_axil_ar_in_hold, s_axil_arvalid_i, s_axil_arready_o, {s_axil_araddr_i,
                                                                                s_axil_arprot_i})
  `ERW_ASSERT_HANDSHAKE(a_axi_b_in_hold, m_axi_bvalid_i, m_axi_bready_o, {
                        m_axi_bid_i, m_axi_bresp_i})
  `ERW_ASSERT_HANDSHAKE(a_axi_r_in_hold, m_axi_rvalid_i, m_axi_rready_o, {
                        m_axi_rid_i, m_axi_rdata_i, m_axi_rresp_i, m_axi_rlast_i})
  `ERW_ASSERT_HANDSHAKE(a_llr_in_hold, s_axis_tvalid_i, s_axis_tready_o, {
                        s_axis_tdata_i, s_axis_tuser_i, s_axis_tlast_i})

  // Known control outputs
  `ERW_ASSERT_KNOWN(a_known_valid_ready, 1'b1, {
                    s_axil_awready_o, s_axil_wready_o, s_axil_bvalid_o, s_axil_arready_o,
                    s_axil_rvalid_o, m_axi_awvalid_o, m_axi_wvalid_o, m_axi_bready_o,
                    m_axi_arvalid_o, m_axi_rready_o, s_axis_tready_o, m_axis_tvalid_o, irq_o})
  `ERW_ASSERT_KNOWN(a_known_axil_b, s_axil_bvalid_o, s_axil_bresp_o)
  `ERW_ASSERT_KNOWN(a_known_axil_r, s_axil_rvalid_o, s_axil_rresp_o)
  `ERW_ASSERT_KNOWN(a_known_axi_aw, m_axi_awvalid_o, {m_axi_awid_o, m_axi_awaddr_o, m_axi_awlen_o,
                                                      m_axi_awsize_o, m_axi_awburst_o,
                                                      m_axi_awcache_o, m_axi_awprot_o})
  `ERW_ASSERT_KNOWN(a_known_axi_w, m_axi_wvalid_o, {m_axi_wstrb_o, m_axi_wlast_o})
  `ERW_ASSERT_KNOWN(a_known_axi_ar, m_axi_arvalid_o, {m_axi_arid_o, m_axi_araddr_o, m_axi_arlen_o,
                                                      m_axi_arsize_o, m_axi_arburst_o,
                                                      m_axi_arcache_o, m_axi_arprot_o})
  `ERW_ASSERT_KNOWN(a_known_out, m_axis_tvalid_o, {m_axis_tuser_o, m_axis_tlast_o})

`ifndef SYNTHESIS
  // No port offers or takes a transfer while the block is in reset. Only
  // resets after the first release are checked here, because a simulation
  // that starts in reset from a random state sees no falling edge and clears
  // the flops at the first clock; the testbench covers the power-on reset.
  bit reset_released;

  initial reset_released = 1'b0;

  always @(posedge rst_n) reset_released <= 1'b1;

  a_quiet_in_reset :
  assert property (@(posedge clk_i) reset_released && !rst_n |-> !(
      s_axil_awready_o || s_axil_wready_o || s_axil_bvalid_o || s_axil_arready_o
      || s_axil_rvalid_o || m_axi_awvalid_o || m_axi_wvalid_o || m_axi_bready_o
      || m_axi_arvalid_o || m_axi_rready_o || s_axis_tready_o || m_axis_tvalid_o))
  else $error("%m: a port is active in reset");
`endif

endmodule
