// =============================================================================
// jobq_formal.sv : job queue proof harness, accounting, HARQ and urgent wait
// =============================================================================

module jobq_formal
  import erw_pkg::*;
(
  input logic clk_i,

  input logic [NUM_RINGS:0][1:0] size_sel_i,
  input logic [        1:0]      timeout_sel_i,

  input logic                  m_axi_awready_i,
  input logic                  m_axi_wready_i,
  input logic                  m_axi_bvalid_i,
  input logic                  m_axi_arready_i,
  input logic                  m_axi_rvalid_i,
  input logic [AXI_DATA_W-1:0] m_axi_rdata_i,

  input logic                                  enable_i,
  input logic [  OFFSET_W-1:0]                 offset_i,
  input logic [ NUM_RINGS-1:0][RING_PTR_W-1:0] desc_tail_i,
  input logic [RING_PTR_W-1:0]                 cpl_head_i,
  input logic [   NUM_RINGS:0]                 ring_reset_i,
  input logic                                  fatal_clear_i,

  input logic      [NUM_CODES-1:0] code_valid_i,
  input code_hdr_t [NUM_CODES-1:0] code_hdr_i,
  input logic      [NUM_CODES-1:0] code_enc_ok_i,
  input logic                      enc_ready_i,

  input logic                     frm_head_valid_i,
  input logic      [  SLOT_W-1:0] frm_slot_i,
  input logic      [   SEQ_W-1:0] frm_seq_i,
  input logic                     frm_last_i,
  input logic      [   LAT_W-1:0] frm_last_lat_i,
  input logic                     frm_done_valid_i,
  input frm_done_t                frm_done_i,
  input logic                     dec_cmd_ready_i,
  input logic                     dec_done_valid_i,
  input dec_done_t                dec_done_i,
  input logic                     out_cmd_ready_i,
  input logic                     out_done_valid_i,
  input out_done_t                out_done_i,
  input logic      [NUM_PROC-1:0] harq_valid_i,
  input logic      [NUM_PROC-1:0] harq_clear_i,
  input logic                     hl_done_i
);

  // ===========================================================================
  // Reset in the first cycle only
  // ===========================================================================

  // The unit releases its reset one cycle after its port, so the harness
  // starts its own records one cycle later too
  logic reset_q = 1'b1;
  logic init_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk_i) begin
    reset_q <= 1'b0;
    init_q  <= reset_q;
  end

  assign rst_n = !reset_q;

  always_comb begin
    assert (init_q == !u_dut.rst_ni);
    assert (!reset_q || init_q);
  end

  // ===========================================================================
  // Design under proof
  // ===========================================================================

  logic                                   awvalid;
  logic       [  AXI_ID_W-1:0]            awid;
  logic       [AXI_ADDR_W-1:0]            awaddr;
  logic       [           7:0]            awlen;
  logic       [           2:0]            awsize;
  logic       [           1:0]            awburst;
  logic       [           3:0]            awcache;
  logic       [           2:0]            awprot;
  logic                                   wvalid;
  logic       [AXI_DATA_W-1:0]            wdata;
  logic       [AXI_STRB_W-1:0]            wstrb;
  logic                                   wlast;
  logic                                   bready;
  logic                                   arvalid;
  logic       [  AXI_ID_W-1:0]            arid;
  logic       [AXI_ADDR_W-1:0]            araddr;
  logic       [           7:0]            arlen;
  logic       [           2:0]            arsize;
  logic       [           1:0]            arburst;
  logic       [           3:0]            arcache;
  logic       [           2:0]            arprot;
  logic                                   rready;
  csr_cfg_t                               cfg;
  jobq_stat_t                             stat;
  jobq_evt_t                              evt;
  logic       [ NUM_CODES-1:0]            code_lock;
  logic                                   frm_act_valid;
  frm_act_t                               frm_act;
  logic                                   dec_cmd_valid;
  dec_cmd_t                               dec_cmd;
  logic                                   out_cmd_valid;
  out_cmd_t                               out_cmd;
  logic                                   hl_start;
  logic       [    PROC_W-1:0]            hl_proc;
  logic                                   hl_ctx;
  logic                                   harq_end;
  logic       [    PROC_W-1:0]            harq_end_proc;
  logic                                   harq_end_ok;
  logic                                   harq_end_q32;
  logic       [       Z_W-1:0]            harq_end_z;
  logic       [     POS_W-1:0]            harq_end_n;
  logic       [  NUM_PROC-1:0]            proc_valid;
  logic       [  NUM_PROC-1:0]            proc_q32;
  logic       [  NUM_PROC-1:0]            harq_clear;
  logic       [  NUM_PROC-1:0][  Z_W-1:0] proc_z;
  logic       [  NUM_PROC-1:0][POS_W-1:0] proc_n;

  erw_jobq u_dut (
    .clk_i           (clk_i),
    .arst_ni         (rst_n),
    .m_axi_awvalid_o (awvalid),
    .m_axi_awready_i (m_axi_awready_i),
    .m_axi_awid_o    (awid),
    .m_axi_awaddr_o  (awaddr),
    .m_axi_awlen_o   (awlen),
    .m_axi_awsize_o  (awsize),
    .m_axi_awburst_o (awburst),
    .m_axi_awcache_o (awcache),
    .m_axi_awprot_o  (awprot),
    .m_axi_wvalid_o  (wvalid),
    .m_axi_wready_i  (m_axi_wready_i),
    .m_axi_wdata_o   (wdata),
    .m_axi_wstrb_o   (wstrb),
    .m_axi_wlast_o   (wlast),
    .m_axi_bvalid_i  (m_axi_bvalid_i),
    .m_axi_bready_o  (bready),
    .m_axi_bid_i     ('0),
    .m_axi_bresp_i   (2'b00),
    .m_axi_arvalid_o (arvalid),
    .m_axi_arready_i (m_axi_arready_i),
    .m_axi_arid_o    (arid),
    .m_axi_araddr_o  (araddr),
    .m_axi_arlen_o   (arlen),
    .m_axi_arsize_o  (arsize),
    .m_axi_arburst_o (arburst),
    .m_axi_arcache_o (arcache),
    .m_axi_arprot_o  (arprot),
    .m_axi_rvalid_i  (m_axi_rvalid_i),
    .m_axi_rready_o  (rready),
    .m_axi_rid_i     ('0),
    .m_axi_rdata_i   (m_axi_rdata_i),
    .m_axi_rresp_i   (2'b00),
    .m_axi_rlast_i   (1'b1),
    .cfg_i           (cfg),
    .stat_o          (stat),
    .evt_o           (evt),
    .code_valid_i    (code_valid_i),
    .code_hdr_i      (code_hdr_i),
    .code_enc_ok_i   (code_enc_ok_i),
    .code_lock_o     (code_lock),
    .frm_head_valid_i(frm_head_valid_i),
    .frm_slot_i      (frm_slot_i),
    .frm_seq_i       (frm_seq_i),
    .frm_act_valid_o (frm_act_valid),
    .frm_act_o       (frm_act),
    .frm_last_i      (frm_last_i),
    .frm_last_lat_i  (frm_last_lat_i),
    .frm_done_valid_i(frm_done_valid_i),
    .frm_done_i      (frm_done_i),
    .dec_cmd_valid_o (dec_cmd_valid),
    .dec_cmd_ready_i (dec_cmd_ready_i),
    .dec_cmd_o       (dec_cmd),
    .dec_done_valid_i(dec_done_valid_i),
    .dec_done_i      (dec_done_i),
    .out_cmd_valid_o (out_cmd_valid),
    .out_cmd_ready_i (out_cmd_ready_i),
    .out_cmd_o       (out_cmd),
    .out_done_valid_i(out_done_valid_i),
    .out_done_i      (out_done_i),
    .harq_valid_i    (proc_valid),
    .harq_q32_i      (proc_q32),
    .harq_z_i        (proc_z),
    .harq_n_i        (proc_n),
    .hl_start_o      (hl_start),
    .hl_proc_o       (hl_proc),
    .hl_rows_o       (),
    .hl_ctx_o        (hl_ctx),
    .hl_q32_o        (),
    .hl_done_i       (hl_done_i),
    .harq_end_o      (harq_end),
    .harq_end_proc_o (harq_end_proc),
    .harq_end_ok_o   (harq_end_ok),
    .harq_end_q32_o  (harq_end_q32),
    .harq_end_z_o    (harq_end_z),
    .harq_end_n_o    (harq_end_n),
    .enc_ready_i     (enc_ready_i)
  );

  // ===========================================================================
  // Environment
  // ===========================================================================

  // Ring sizes and timeout are held from the first cycle. They are inputs
  // with a hold assumption, because the reader ties a variable marked
  // anyconst to an undefined constant.
  logic [NUM_RINGS:0][1:0] size_sel;
  logic [        1:0]      timeout_sel;
  logic [NUM_RINGS:0][1:0] size_sel_q;
  logic [        1:0]      timeout_sel_q;

  assign size_sel    = size_sel_i;
  assign timeout_sel = timeout_sel_i;

  always_ff @(posedge clk_i) begin
    size_sel_q    <= size_sel_i;
    timeout_sel_q <= timeout_sel_i;
  end

  always_comb begin
    if (!init_q) assume (size_sel_i == size_sel_q && timeout_sel_i == timeout_sel_q);
  end

  // Small rings in separate windows, short frame timeout
  always_comb begin
    cfg               = '0;
    cfg.enable        = enable_i;
    cfg.offset        = offset_i;
    cfg.frame_timeout = TIMEOUT_W'(timeout_sel);
    for (int r = 0; r <= NUM_RINGS; r++) begin
      cfg.ring_base[r] = AXI_ADDR_W'(32'h100 * (r + 1));
      cfg.ring_size[r] = RING_PTR_W'(2 + size_sel[r]);
    end
`ifdef JOBQ_CPL
    cfg.ring_size[NUM_RINGS] = RING_PTR_W'(size_sel[NUM_RINGS]);
`endif
    cfg.desc_tail   = desc_tail_i;
    cfg.cpl_head    = cpl_head_i;
    cfg.ring_reset  = ring_reset_i;
    cfg.fatal_clear = fatal_clear_i;
    cfg.harq_clear  = harq_clear;
  end

  always_comb begin
    assume (size_sel[0] != 2'd3 && size_sel[1] != 2'd3 && size_sel[2] != 2'd3);
    assume (desc_tail_i[0] < cfg.ring_size[0]);
    assume (desc_tail_i[1] < cfg.ring_size[1]);
    assume (desc_tail_i[2] < cfg.ring_size[2]);
`ifndef JOBQ_CPL
    assume (size_sel[3] != 2'd3);
    assume (cpl_head_i < cfg.ring_size[3]);
`endif
  end

  // Responses only to requests; one request of each kind is open at a time
  logic rd_open_q;
  logic aw_done_q;
  logic w_done_q;

  always_ff @(posedge clk_i) begin
    if (init_q) begin
      rd_open_q <= 1'b0;
      aw_done_q <= 1'b0;
      w_done_q  <= 1'b0;
    end else begin
      if (arvalid && m_axi_arready_i) rd_open_q <= 1'b1;
      if (m_axi_rvalid_i && rready) rd_open_q <= 1'b0;
      if (awvalid && m_axi_awready_i) aw_done_q <= 1'b1;
      if (wvalid && m_axi_wready_i) w_done_q <= 1'b1;
      if (m_axi_bvalid_i && bready) begin
        aw_done_q <= 1'b0;
        w_done_q  <= 1'b0;
      end
    end
  end

`ifdef JOBQ_FEW_SLOTS
  always_comb assume (!u_dut.new_valid || u_dut.new_desc.slot < 4'd4);
`endif

  always_comb begin
    assume (!m_axi_rvalid_i || rd_open_q);
    assume (!m_axi_bvalid_i || (aw_done_q && w_done_q));
  end

  // The frame head holds until it is answered; reports name a loading context.
  // As in the intake, one accepted frame is open at a time and the next head
  // is offered only after its end is reported.
  logic               head_wait_q;
  logic [ SLOT_W-1:0] head_slot_q;
  logic [  SEQ_W-1:0] head_seq_q;
  logic [NUM_CTX-1:0] loading_q;
  logic               open_frame_q;
  logic               open_proc_q;
  logic               open_ctx_q;
  logic               open_enc_q;
  logic               loader_q;

  always_ff @(posedge clk_i) begin
    head_wait_q <= !init_q && frm_head_valid_i && !frm_act_valid;
    head_slot_q <= frm_slot_i;
    head_seq_q  <= frm_seq_i;
    if (init_q) begin
      open_frame_q <= 1'b0;
      open_proc_q  <= 1'b0;
      open_ctx_q   <= 1'b0;
      open_enc_q   <= 1'b0;
      loader_q     <= 1'b0;
    end else begin
      if (frm_done_valid_i) begin
        open_frame_q <= 1'b0;
      end
      if (frm_act_valid && frm_act.act == FRM_ACCEPT) begin
        open_frame_q <= 1'b1;
        open_proc_q  <= frm_act.ctx_off;
        open_ctx_q   <= frm_act.ctx;
        open_enc_q   <= frm_act.enc;
      end
      if (hl_start) begin
        loader_q <= 1'b1;
      end else if (hl_done_i) begin
        loader_q <= 1'b0;
      end
    end
  end

  always_comb begin
    if (head_wait_q) begin
      assume (frm_head_valid_i && frm_slot_i == head_slot_q && frm_seq_i == head_seq_q);
    end
    assume (!frm_head_valid_i || !open_frame_q || head_wait_q);
    assume (!frm_last_i || open_frame_q);
    assume (!frm_last_i || frm_last_lat_i != '0);
    if (frm_done_valid_i) begin
      assume (!frm_done_i.dropped && open_frame_q && frm_done_i.enc == open_enc_q);
      assume (frm_done_i.enc ? u_dut.u_table.u_enc.enc_state_q == 3'd1 :
              (open_proc_q || (frm_done_i.ctx == open_ctx_q && loading_q[frm_done_i.ctx])));
    end
    assume (!hl_done_i || (loader_q && !hl_start));
  end

  // ===========================================================================
  // Job accounting
  // ===========================================================================

  logic   [NUM_SLOTS-1:0]       open_q;
  logic   [NUM_SLOTS-1:0][31:0] open_tag_q;
  class_e [NUM_SLOTS-1:0]       open_class_q;
  cpl_t                         wr_rec_q;
  logic                         entry;
  desc_t                        entry_desc;
  class_e                       entry_class;
  logic                         record;

  assign entry       = u_dut.new_valid;
  assign entry_desc  = u_dut.new_desc;
  assign entry_class = u_dut.new_class;
  assign record      = m_axi_bvalid_i && bready;

  always_ff @(posedge clk_i) begin
    if (init_q) begin
      open_q <= '0;
    end else begin
      if (entry) begin
        open_q[entry_desc.slot]       <= 1'b1;
        open_tag_q[entry_desc.slot]   <= entry_desc.tag;
        open_class_q[entry_desc.slot] <= entry_class;
      end
      if (record) begin
        open_q[wr_rec_q.slot] <= 1'b0;
      end
    end
    if (wvalid && m_axi_wready_i) begin
      wr_rec_q <= cpl_t'(wdata);
    end
  end

  // ===========================================================================
  // Completion ring
  // ===========================================================================

  // Software consumes records only, so its head moves forward and never
  // passes the tail. A ring below two entries keeps its head at 0, because a
  // head write not below the size is refused.
  logic [RING_PTR_W-1:0] cpl_size;
  logic [RING_PTR_W-1:0] cpl_tail_q;
  logic [RING_PTR_W-1:0] cpl_head_q;
  logic [RING_PTR_W-1:0] cpl_tail_next;
  logic                  cpl_full;

  function automatic logic [RING_PTR_W-1:0] ring_distance(input logic [RING_PTR_W-1:0] from,
                                                          input logic [RING_PTR_W-1:0] to,
                                                          input logic [RING_PTR_W-1:0] size);
    return to >= from ? to - from : to + size - from;
  endfunction

  assign cpl_size      = cfg.ring_size[NUM_RINGS];
  assign cpl_tail_next = cpl_tail_q + 1'b1 == cpl_size ? '0 : cpl_tail_q + 1'b1;
  assign cpl_full      = cpl_size < 2 || cpl_tail_next == cpl_head_i;

  always_ff @(posedge clk_i) begin
    if (init_q) begin
      cpl_tail_q <= '0;
      cpl_head_q <= '0;
    end else begin
      cpl_head_q <= cpl_head_i;
      if (record) cpl_tail_q <= cpl_tail_next;
    end
  end

`ifdef JOBQ_CPL
  always_comb begin
    assume (!ring_reset_i[NUM_RINGS]);
    if (init_q || cpl_size < 2) begin
      assume (cpl_head_i == '0);
    end else begin
      assume (cpl_head_i < cpl_size);
      assume (ring_distance(
        cpl_head_q, cpl_head_i, cpl_size
      ) <= ring_distance(
        cpl_head_q, cpl_tail_q, cpl_size
      ));
    end
  end

  // The tail of the ring writer is the entry of the next record, its size and
  // head registers follow the settings one cycle late (the size is 0 only
  // before the first write), a record in flight was taken while the ring had
  // room, and the writer offers each
  // channel of its record until the channel is taken. No ring reset meets a
  // record write, because the completion ring is never reset here.
  logic inv_ring;

  always_comb begin
    inv_ring = u_dut.u_cpl.tail_o == cpl_tail_q && !u_dut.u_cpl.wr_reset_q;
    inv_ring &= u_dut.cpl_head_q == cpl_head_q && !u_dut.cpl_reset_q;
    inv_ring &= u_dut.cpl_size_q == cpl_size ||
                (u_dut.cpl_size_q == '0 && cpl_tail_q == '0 && u_dut.u_cpl.wr_state_q == 2'd0);
    inv_ring &= !(awvalid && aw_done_q) && !(wvalid && w_done_q);
    case (u_dut.u_cpl.wr_state_q)
      2'd0:    inv_ring &= !awvalid && !wvalid && !aw_done_q && !w_done_q;
      2'd1:    inv_ring &= (awvalid || aw_done_q) && (wvalid || w_done_q);
      default: inv_ring &= !awvalid && !wvalid && aw_done_q && w_done_q;
    endcase
    if (cpl_size < 2) begin
      inv_ring &= cpl_tail_q == '0 && cpl_head_q == '0 && u_dut.u_cpl.wr_state_q == 2'd0;
    end else begin
      inv_ring &= cpl_tail_q < cpl_size && cpl_head_q < cpl_size;
      if (u_dut.u_cpl.wr_state_q != 2'd0) inv_ring &= cpl_tail_next != cpl_head_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!init_q) begin
      assert (inv_ring);

      // No record is written into a ring of size 0 or 1 or into a full ring,
      // and a record goes to the entry at the tail
      if (awvalid || wvalid) begin
        assert (!cpl_full);
      end
      if (awvalid) begin
        assert (awaddr == cfg.ring_base[NUM_RINGS] + AXI_ADDR_W'({cpl_tail_q, 4'h0}));
      end
    end
  end
`endif

  // ===========================================================================
  // HARQ start vectors
  // ===========================================================================

  // The processes record what the job queue reports at each frame end, as
  // the HARQ store does, and a clear is passed on only for a slot without a
  // job. The harness keeps the code and combine bit of each job from its
  // entry. The code table is held from the first cycle, which the lock of an
  // entry in use allows, because the descriptor check reads the header after
  // the entry.
  localparam int MaxN4 = 3888;
  localparam int MaxN32 = 1024;

  code_hdr_t [NUM_SLOTS-1:0]             job_hdr_q;
  logic      [NUM_SLOTS-1:0]             job_combine_q;
  logic      [NUM_SLOTS-1:0]             job_reset_q;
  logic      [NUM_SLOTS-1:0]             job_taken_q;
  logic      [NUM_SLOTS-1:0][CODE_W-1:0] job_code_q;
  code_hdr_t [NUM_CODES-1:0]             code_hdr_q;
  logic      [ NUM_PROC-1:0]             store_valid_q;
  logic      [ NUM_PROC-1:0]             store_q32_q;
  logic      [ NUM_PROC-1:0][   Z_W-1:0] store_z_q;
  logic      [ NUM_PROC-1:0][ POS_W-1:0] store_n_q;
  logic                                  frame_accept;
  code_hdr_t                             frame_hdr;
  logic      [         13:0]             frame_n;
  logic                                  frame_match;
  logic                                  frame_combine;
  logic      [   PROC_W-1:0]             frame_proc;

  function automatic logic [13:0] code_length(input code_hdr_t hdr);
    return 14'(hdr.nb) * 14'(hdr.z);
  endfunction

`ifdef JOBQ_COMBINE
  assign harq_clear = harq_clear_i & ~open_q[NUM_PROC-1:0];
  assign proc_valid = store_valid_q;
  assign proc_q32   = store_q32_q;
  assign proc_z     = store_z_q;
  assign proc_n     = store_n_q;
`else
  assign harq_clear = '0;
  assign proc_valid = harq_valid_i;
  assign proc_q32   = '0;
  assign proc_z     = '0;
  assign proc_n     = '0;
`endif

  assign frame_accept = frm_act_valid && frm_act.act == FRM_ACCEPT && !frm_act.enc;
  assign frame_proc = frm_slot_i[PROC_W-1:0];
  assign frame_hdr = job_hdr_q[frm_slot_i];
  assign frame_n = code_length(frame_hdr);
  assign frame_match   = store_valid_q[frame_proc] && store_q32_q[frame_proc] == frame_hdr.q32 &&
                         store_z_q[frame_proc] == frame_hdr.z &&
                         14'(store_n_q[frame_proc]) == frame_n;
  assign frame_combine = job_combine_q[frm_slot_i] && frame_match;

  always_ff @(posedge clk_i) begin
    code_hdr_q <= code_hdr_i;
    if (init_q) begin
      store_valid_q <= '0;
    end else begin
      store_valid_q <= store_valid_q & ~harq_clear;
      if (harq_end) begin
        store_valid_q[harq_end_proc] <= harq_end_ok;
        if (harq_end_ok) begin
          store_q32_q[harq_end_proc] <= harq_end_q32;
          store_z_q[harq_end_proc]   <= harq_end_z;
          store_n_q[harq_end_proc]   <= harq_end_n;
        end
      end
    end
    if (entry) begin
      job_hdr_q[entry_desc.slot]     <= code_hdr_i[entry_desc.code];
      job_code_q[entry_desc.slot]    <= entry_desc.code;
      job_combine_q[entry_desc.slot] <= entry_desc.harq_combine;
      job_reset_q[entry_desc.slot]   <= 1'b0;
      job_taken_q[entry_desc.slot]   <= 1'b0;
    end
    if (frame_accept) begin
      job_reset_q[frm_slot_i] <= job_combine_q[frm_slot_i] && !frame_match;
      job_taken_q[frm_slot_i] <= 1'b1;
    end
  end

  // Every open job holds the header, combine bit and harq_reset bit the
  // harness keeps for it, and so does every record on its way out. A frame
  // end is reported to the store one cycle after the intake reports it.
  logic              inv_start;
  logic              inv_report;
  logic              inv_frame;
  logic              inv_check;
  logic              inv_job;
  logic              inv_record;
  logic [SLOT_W-1:0] frame_slot_q;
  logic              end_q;
  logic [SLOT_W-1:0] end_slot_q;
  logic              end_ok_q;

  always_ff @(posedge clk_i) begin
    if (frm_act_valid && frm_act.act == FRM_ACCEPT) frame_slot_q <= frm_slot_i;
    end_q      <= !init_q && frm_done_valid_i && !frm_done_i.enc;
    end_slot_q <= frame_slot_q;
    end_ok_q   <= !frm_done_i.len_err;
  end

  always_comb begin
    logic taken;
    inv_report = harq_end == end_q;
    inv_frame  = 1'b1;
    inv_check  = 1'b1;
    inv_job    = 1'b1;
    inv_record = 1'b1;
    if (end_q) begin
      inv_report &= harq_end_proc == end_slot_q[PROC_W-1:0] && harq_end_ok == end_ok_q &&
                    open_q[end_slot_q] && job_taken_q[end_slot_q] && !end_slot_q[SLOT_W-1];
    end
    if (u_dut.u_table.accept && !u_dut.u_table.head_enc) begin
      inv_frame &= open_q[frm_slot_i] && !job_taken_q[frm_slot_i];
    end
    if (frame_accept) begin
      inv_frame &= open_q[frm_slot_i] && !frm_slot_i[SLOT_W-1] && !job_taken_q[frm_slot_i];
      if (frm_act.ctx_off) begin
        inv_frame &= u_dut.u_table.u_ctx.recv_slot_q == frm_slot_i;
      end else begin
        inv_frame &= u_dut.u_table.u_ctx.ctx_slot_q[frm_act.ctx] == frm_slot_i;
      end
    end
    if (open_frame_q && !open_enc_q) begin
      inv_frame &= open_q[frame_slot_q] && !frame_slot_q[SLOT_W-1] && job_taken_q[frame_slot_q];
      if (open_proc_q) begin
        inv_frame &= u_dut.u_table.u_ctx.recv_slot_q == frame_slot_q;
      end else begin
        inv_frame &= u_dut.u_table.u_ctx.ctx_slot_q[open_ctx_q] == frame_slot_q;
      end
    end

    // The descriptor check reads the header and length of a job after its
    // entry
    if (u_dut.u_fetch.s1_valid_q) begin
      inv_check &= u_dut.u_fetch.s1_hdr_q == job_hdr_q[u_dut.u_fetch.s1_slot_q];
    end
    if (u_dut.u_fetch.s2_valid_q) begin
      inv_check &= u_dut.u_fetch.s2_n_q == code_length(job_hdr_q[u_dut.u_fetch.s2_slot_q]);
    end
    if (u_dut.u_table.u_enc.enc_state_q != 3'd0) begin
      inv_job &= !job_taken_q[u_dut.u_table.u_enc.enc_slot_q] &&
                 !job_reset_q[u_dut.u_table.u_enc.enc_slot_q];
    end
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (s >= NUM_PROC) inv_job &= !u_dut.u_table.job_harq_reset_q[s];
      if (open_q[s]) begin
        inv_job &= u_dut.u_table.job_code_q[s] == job_code_q[s] &&
                   job_hdr_q[s] == code_hdr_i[job_code_q[s]] &&
                   u_dut.u_table.job_hdr_q[s] == job_hdr_q[s] &&
                   u_dut.u_table.job_combine_q[s] == job_combine_q[s];
        if (u_dut.u_table.job_state_q[s] != 3'd1) begin
          inv_job &= 14'(u_dut.u_table.job_n_q[s]) == code_length(job_hdr_q[s]);
        end

        // A job whose frame was taken waits for no frame, and a job held in
        // a context or its process, or failed on its frame's length there,
        // took its frame
        taken = job_taken_q[s] || (frame_accept && frm_slot_i == 4'(s));
        if (taken) begin
          inv_job &= s < NUM_PROC && !(u_dut.u_table.job_state_q[s] inside {3'd1, 3'd2});
        end
        if (s < NUM_PROC && u_dut.u_table.job_state_q[s] inside {3'd3, 3'd5, 3'd6, 3'd7}) begin
          inv_job &= taken;
        end
        // The job table takes the bit of an accepted frame one cycle ahead
        if (frame_accept && frm_slot_i == 4'(s)) begin
          inv_job &= u_dut.u_table.job_harq_reset_q[s] == (job_combine_q[s] && !frame_match);
        end else if (job_taken_q[s]) begin
          inv_job &= u_dut.u_table.job_harq_reset_q[s] == job_reset_q[s];
        end else begin
          // The job table keeps the bit of the slot's last job until a frame
          // is accepted, and no record of a job without a frame carries it
          inv_job &= !job_reset_q[s];
        end
      end
    end
    // A context keeps the status of its last job after it is freed, and a
    // claim from a process does not write it
    for (int c = 0; c < NUM_CTX; c++) begin
      inv_record &= u_dut.u_table.u_ctx.ctx_status_q[c] inside
                    {ST_OK, ST_DECODE_FAIL, ST_STOP_STALL, ST_STOP_THRESHOLD, ST_STOP_FROZEN,
                     ST_FRAME_LENGTH};
    end
    for (int i = 0; i < 4; i++) begin
      if (2'(i - u_dut.u_cpl.fifo_rd_q) < u_dut.u_cpl.fifo_count_q) begin
        inv_record &= u_dut.u_cpl.fifo_q[i].harq_reset == job_reset_q[u_dut.u_cpl.fifo_q[i].slot];
      end
    end
    if (u_dut.u_cpl.wr_state_q != 2'd0) begin
      inv_record &= u_dut.u_cpl.rec_q.harq_reset == job_reset_q[u_dut.u_cpl.rec_q.slot];
    end
    if (u_dut.u_cpl.wr_state_q == 2'd2 ||
        (u_dut.u_cpl.wr_state_q == 2'd1 && !u_dut.u_cpl.w_valid_q)) begin
      inv_record &= wr_rec_q.harq_reset == u_dut.u_cpl.rec_q.harq_reset;
    end
    inv_start = inv_report && inv_frame && inv_check && inv_job && inv_record;
  end

`ifdef JOBQ_COMBINE
  always_comb begin
    for (int c = 0; c < NUM_CODES; c++) begin
      assume (code_hdr_i[c].q32 ? code_length(
        code_hdr_i[c]
      ) <= 14'(MaxN32) : code_length(
        code_hdr_i[c]
      ) <= 14'(MaxN4));
      if (!init_q) assume (code_hdr_i[c] == code_hdr_q[c]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!init_q) begin
      assert (inv_start);

      // A frame combines exactly when its descriptor asks for it and the
      // process is valid with the q, Z and N of the frame's code
      if (frame_accept) begin
        assert (frm_act.combine == frame_combine);
      end

      // A frame end records the q, Z and N of the frame's code
      if (harq_end && harq_end_ok) begin
        assert (open_q[{1'b0, harq_end_proc}]);
        assert (harq_end_q32 == job_hdr_q[{1'b0, harq_end_proc}].q32);
        assert (harq_end_z == job_hdr_q[{1'b0, harq_end_proc}].z);
        assert (14'(harq_end_n) == code_length(job_hdr_q[{1'b0, harq_end_proc}]));
      end

      // harq_reset is set exactly for an accepted combining frame that
      // found no matching process
      if (record) begin
        assert (wr_rec_q.harq_reset == job_reset_q[wr_rec_q.slot]);
      end
    end
  end
`endif

  // ===========================================================================
  // Inductive strengthening
  // ===========================================================================

  // Every job state is held by exactly one carrier: the check pipeline, a
  // context, the completion queue or the ring writer. Together with the
  // accounting below this makes the proof close by induction.
  localparam int Depth = 4;

  logic                 inv_queue;
  logic                 inv_writer;
  logic [NUM_SLOTS-1:0] inv_pipe;
  logic [NUM_SLOTS-1:0] inv_ctx;
  logic [NUM_SLOTS-1:0] inv_cpl;
  logic [NUM_SLOTS-1:0] inv_open;
  logic [NUM_SLOTS-1:0] inv_harq;
  logic                 inv_load;
  logic                 inv_rule;
  logic                 inv;
  logic                 hl_ctx_q;
  logic                 act_open;
  logic                 eff_open;
  logic                 eff_proc;
  logic                 eff_enc;
  logic                 eff_ctx;

  always_ff @(posedge clk_i) begin
    if (hl_start) hl_ctx_q <= hl_ctx;
  end

  always_comb begin
    int         in_pipe;
    int         in_ctx;
    int         in_cpl;
    logic [2:0] state;

    inv_queue = u_dut.u_cpl.fifo_count_q <= 3'(Depth) &&
                u_dut.u_cpl.fifo_wr_q == 2'(u_dut.u_cpl.fifo_rd_q + 2'(u_dut.u_cpl.fifo_count_q));
    inv_writer = u_dut.u_cpl.wr_state_q != 2'd3 && !u_dut.halted_q;
    inv_queue &= !u_dut.u_table.u_enc.out_cmd_valid_q || (u_dut.u_table.u_enc.out_cmd_q.enc ?
                 u_dut.u_table.u_enc.enc_state_q == 3'd2 :
                 u_dut.u_table.u_ctx.ctx_state_q[u_dut.u_table.u_enc.out_cmd_q.ctx] == 4'd4);
    inv_queue &= u_dut.u_table.u_enc.enc_state_q <= 3'd4;
    inv_queue &= !u_dut.u_fetch.new_valid_q ||
                 u_dut.u_table.job_state_q[u_dut.u_fetch.new_q.slot] == 3'd0;
    inv_queue &= u_dut.u_table.u_enc.enc_status_q != ST_PREEMPTED;

    // Frame, reservation and load bookkeeping agree with the environment. An
    // accepted frame counts as open from its answer, one cycle before the
    // environment sees it.
    act_open = frm_act_valid && frm_act.act == FRM_ACCEPT;
    eff_open = open_frame_q || act_open;
    eff_proc = act_open ? frm_act.ctx_off : open_proc_q;
    eff_enc = act_open ? frm_act.enc : open_enc_q;
    eff_ctx = act_open ? frm_act.ctx : open_ctx_q;
    inv_load = u_dut.u_table.u_ctx.recv_proc_q == (eff_open && eff_proc) &&
               !(open_frame_q && act_open) && !(open_frame_q && head_wait_q) &&
               (!eff_open || eff_proc || eff_enc || u_dut.u_table.u_ctx.ctx_state_q[eff_ctx] == 4'd1) &&
               (!open_frame_q || open_proc_q || open_enc_q || loading_q[open_ctx_q]) &&
               !(eff_proc && eff_enc) &&
               (!u_dut.u_table.u_ctx.recv_resv_q || u_dut.u_table.u_ctx.recv_proc_q) &&
               u_dut.u_table.u_ctx.load_busy_q == (loader_q || u_dut.u_table.u_ctx.hl_start_q) &&
               !(loader_q && u_dut.u_table.u_ctx.hl_start_q) &&
               (!u_dut.u_table.u_ctx.load_busy_q ||
                u_dut.u_table.u_ctx.ctx_state_q[u_dut.u_table.u_ctx.load_ctx_q] == 4'd8) &&
               (!loader_q || hl_ctx_q == u_dut.u_table.u_ctx.load_ctx_q);
    for (int c = 0; c < NUM_CTX; c++) begin
      // A reserved context belongs to the open urgent frame, a filling one to
      // a bound job, and a loading one to the open frame
      if (u_dut.u_table.u_ctx.ctx_state_q[c] == 4'd7) begin
        inv_load &= u_dut.u_table.u_ctx.recv_resv_q &&
                    u_dut.u_table.u_ctx.ctx_slot_q[c] == u_dut.u_table.u_ctx.recv_slot_q;
      end
      if (u_dut.u_table.u_ctx.ctx_state_q[c] == 4'd8) begin
        inv_load &= u_dut.u_table.job_state_q[u_dut.u_table.u_ctx.ctx_slot_q[c]] == 3'd3;
      end
      if (u_dut.u_table.u_ctx.ctx_state_q[c] == 4'd1) begin
        inv_load &= eff_open && !eff_proc && !eff_enc && eff_ctx == 1'(c);
      end
      inv_load &= u_dut.u_table.u_ctx.ctx_state_q[c] <= 4'd8;
      inv_load &= u_dut.u_table.u_ctx.ctx_status_q[c] != ST_PREEMPTED;
    end
    if (u_dut.u_table.u_ctx.recv_resv_q) begin
      inv_load &= u_dut.u_table.u_ctx.ctx_state_q[0] == 4'd7 || u_dut.u_table.u_ctx.ctx_state_q[1] == 4'd7;
    end
    if (u_dut.u_cpl.wr_state_q == 2'd2 ||
        (u_dut.u_cpl.wr_state_q == 2'd1 && !u_dut.u_cpl.w_valid_q)) begin
      inv_writer &= wr_rec_q.slot == u_dut.u_cpl.rec_q.slot;
      inv_writer &= wr_rec_q.tag == u_dut.u_cpl.rec_q.tag;
    end

    for (int s = 0; s < NUM_SLOTS; s++) begin
      state      = u_dut.u_table.job_state_q[s];
      in_pipe    = 0;
      in_ctx     = 0;
      in_cpl     = 0;
      inv_cpl[s] = 1'b1;
      if (u_dut.u_fetch.s1_valid_q && u_dut.u_fetch.s1_slot_q == 4'(s)) in_pipe++;
      if (u_dut.u_fetch.s2_valid_q && u_dut.u_fetch.s2_slot_q == 4'(s)) in_pipe++;
      for (int c = 0; c < NUM_CTX; c++) begin
        if (u_dut.u_table.u_ctx.ctx_state_q[c] != 4'd0 && u_dut.u_table.u_ctx.ctx_slot_q[c] == 4'(s)) begin
          in_ctx++;
        end
      end
      if (u_dut.u_table.u_enc.enc_state_q != 3'd0 && u_dut.u_table.u_enc.enc_slot_q == 4'(s))
        in_ctx++;
      for (int i = 0; i < Depth; i++) begin
        if (2'(i - u_dut.u_cpl.fifo_rd_q) < u_dut.u_cpl.fifo_count_q &&
            u_dut.u_cpl.fifo_q[i].slot == 4'(s)) begin
          in_cpl++;
          inv_cpl[s] &= u_dut.u_cpl.fifo_q[i].tag == u_dut.u_table.job_tag_q[s];
        end
      end
      if (u_dut.u_cpl.wr_state_q != 2'd0 && u_dut.u_cpl.rec_q.slot == 4'(s)) begin
        in_cpl++;
        inv_cpl[s] &= u_dut.u_cpl.rec_q.tag == u_dut.u_table.job_tag_q[s];
      end
      inv_pipe[s] = in_pipe == int'(state == 3'd1);
      // A job writing its process only holds a context when it reserved one
      if (state == 3'd5) begin
        inv_ctx[s] = in_ctx == int'(u_dut.u_table.u_ctx.recv_resv_q);
      end else begin
        inv_ctx[s] = in_ctx == int'(state == 3'd3);
      end
      inv_harq[s] = (state == 3'd5) == (u_dut.u_table.u_ctx.recv_proc_q &&
                                       u_dut.u_table.u_ctx.recv_slot_q == 4'(s)) &&
                    (s < NUM_PROC || !(state inside {3'd5, 3'd6}));
      inv_cpl[s] &= in_cpl == int'(state == 3'd4);
      inv_open[s] = open_q[s] == (state != 3'd0) &&
                    (!open_q[s] || open_tag_q[s] == u_dut.u_table.job_tag_q[s]);
    end

    // A rule stays only with the result of a decode, in a context and in
    // the records queued and written. A context that loads, fills, waits or
    // decodes holds none.
    inv_rule = 1'b1;
    for (int c = 0; c < NUM_CTX; c++) begin
      if (u_dut.u_table.u_ctx.ctx_rule_q[c] != RULE_NONE) begin
        inv_rule &= u_dut.u_table.u_ctx.ctx_status_q[c] inside
                    {ST_OK, ST_STOP_STALL, ST_STOP_THRESHOLD, ST_STOP_FROZEN};
      end
      if (u_dut.u_table.u_ctx.ctx_state_q[c] inside {4'd1, 4'd2, 4'd3, 4'd8}) begin
        inv_rule &= u_dut.u_table.u_ctx.ctx_rule_q[c] == RULE_NONE;
      end
    end
    for (int i = 0; i < 4; i++) begin
      if (2'(i - u_dut.u_cpl.fifo_rd_q) < u_dut.u_cpl.fifo_count_q &&
          u_dut.u_cpl.fifo_q[i].rule != RULE_NONE) begin
        inv_rule &= u_dut.u_cpl.fifo_q[i].status inside
                    {ST_OK, ST_STOP_STALL, ST_STOP_THRESHOLD, ST_STOP_FROZEN};
      end
    end
    if (u_dut.u_cpl.wr_state_q != 2'd0 && u_dut.u_cpl.rec_q.rule != RULE_NONE) begin
      inv_rule &= u_dut.u_cpl.rec_q.status inside
                  {ST_OK, ST_STOP_STALL, ST_STOP_THRESHOLD, ST_STOP_FROZEN};
    end

    inv = inv_queue && inv_writer && &inv_pipe && &inv_ctx && &inv_cpl && &inv_open && &inv_harq &&
          inv_load && inv_rule;
  end

`ifdef JOBQ_ACCOUNT
  always_ff @(posedge clk_i) begin
    if (!init_q) assert (inv);
  end

  always_ff @(posedge clk_i) begin
    if (!init_q) begin
      // A descriptor enters only into a slot without an open job
      if (entry) begin
        assert (!open_q[entry_desc.slot]);
      end

      // Every record belongs to exactly one open job
      if (record) begin
        assert (open_q[wr_rec_q.slot]);
`ifdef JOBQ_TAG
        assert (wr_rec_q.tag == open_tag_q[wr_rec_q.slot]);
`endif
      end

      // An open job is held in the job table until its record
      for (int s = 0; s < NUM_SLOTS; s++) begin
        assert (open_q[s] == (u_dut.u_table.job_state_q[s] != 3'd0));
      end
    end
  end
`endif

  // ===========================================================================
  // Urgent wait
  // ===========================================================================

  logic [NUM_CTX-1:0] urgent_q;
  logic [NUM_CTX-1:0] loaded_q;
  logic [NUM_CTX-1:0] started_q;
  logic [NUM_CTX-1:0] urgent_ready;
  logic [NUM_CTX-1:0] passed_q;
  logic               accept;
  logic               dec_fire;

  assign accept = frm_act_valid && frm_act.act == FRM_ACCEPT && !frm_act.ctx_off && !frm_act.enc;
  logic start_ctx;

  // A decode counts as started when its command is offered, because an
  // offered context is never preempted and its command is held until taken
  assign dec_fire  = u_dut.u_table.u_ctx.dec_offer;
  assign start_ctx = u_dut.u_table.u_ctx.dec_ctx;

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_urgent
    assign urgent_ready[c] = urgent_q[c] && loaded_q[c] && !started_q[c];
  end

  always_ff @(posedge clk_i) begin
    if (init_q) begin
      urgent_q  <= '0;
      loaded_q  <= '0;
      started_q <= '0;
      loading_q <= '0;
      passed_q  <= '0;
    end else begin
      if (frm_done_valid_i && !open_proc_q && !frm_done_i.enc) begin
        loading_q[frm_done_i.ctx] <= 1'b0;
        loaded_q[frm_done_i.ctx]  <= !frm_done_i.len_err;
      end
      if (dec_fire) begin
        started_q[start_ctx] <= 1'b1;
        if (urgent_ready[!start_ctx]) begin
          passed_q[!start_ctx] <= 1'b1;
        end
      end
      if (hl_start) begin
        urgent_q[hl_ctx]  <= open_class_q[{1'b0, hl_proc}] == CLASS_URGENT;
        loaded_q[hl_ctx]  <= 1'b0;
        started_q[hl_ctx] <= 1'b0;
        passed_q[hl_ctx]  <= 1'b0;
      end
      if (hl_done_i) begin
        loaded_q[hl_ctx_q] <= 1'b1;
      end
      if (accept) begin
        urgent_q[frm_act.ctx]  <= open_class_q[frm_slot_i] == CLASS_URGENT;
        loaded_q[frm_act.ctx]  <= 1'b0;
        started_q[frm_act.ctx] <= 1'b0;
        loading_q[frm_act.ctx] <= 1'b1;
        passed_q[frm_act.ctx]  <= 1'b0;
      end
    end
  end

  // The urgent flags of a context are valid while its frame loads, while it
  // fills from its process and while it is ready, and a context is urgent
  // and ready exactly when the table holds it ready with an urgent job
  logic [NUM_CTX-1:0] tracked;
  logic [NUM_CTX-1:0] inv_urgent;
  logic               inv_class;

  // The class of a job is the one of its entry, every context, choice and
  // load names the job it belongs to, and no context holds an encode slot
  always_comb begin
    logic [SLOT_W-1:0] load_slot;
    inv_class = 1'b1;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (open_q[s]) inv_class &= open_class_q[s] == u_dut.u_table.job_class_q[s];
    end
    for (int c = 0; c < NUM_CTX; c++) begin
      if (u_dut.u_table.u_ctx.ctx_state_q[c] != 4'd0) begin
        inv_class &= u_dut.u_table.u_ctx.ctx_class_q[c] ==
                     u_dut.u_table.job_class_q[u_dut.u_table.u_ctx.ctx_slot_q[c]] &&
                     !u_dut.u_table.u_ctx.ctx_slot_q[c][SLOT_W-1];
      end
    end
    if (u_dut.u_table.sel_valid) begin
      inv_class &= u_dut.u_table.sel_class == u_dut.u_table.job_class_q[{1'b0, u_dut.u_table.sel_proc}];
    end
    load_slot = u_dut.u_table.u_ctx.ctx_slot_q[u_dut.u_table.u_ctx.load_ctx_q];
    if (u_dut.u_table.u_ctx.load_busy_q) begin
      inv_class &= !load_slot[SLOT_W-1] && u_dut.u_table.u_ctx.hl_proc_q == load_slot[PROC_W-1:0];
    end
    if (frm_act_valid && frm_act.act == FRM_ACCEPT) begin
      inv_class &= head_wait_q && frm_act.enc == head_slot_q[SLOT_W-1];
      if (!frm_act.ctx_off && !frm_act.enc) begin
        inv_class &= head_slot_q == u_dut.u_table.u_ctx.ctx_slot_q[frm_act.ctx];
      end
    end
  end

  always_comb begin
    logic state_ok;
    for (int c = 0; c < NUM_CTX; c++) begin
      tracked[c] = (u_dut.u_table.u_ctx.ctx_state_q[c] == 4'd1 && loading_q[c]) ||
                   (u_dut.u_table.u_ctx.ctx_state_q[c] == 4'd8 && loader_q && hl_ctx_q == 1'(c)) ||
                   u_dut.u_table.u_ctx.ctx_state_q[c] == 4'd2;
      inv_urgent[c] = !loading_q[c] || u_dut.u_table.u_ctx.ctx_state_q[c] == 4'd1;
      if (tracked[c]) begin
        inv_urgent[c] &= urgent_q[c] == (u_dut.u_table.u_ctx.ctx_class_q[c] == CLASS_URGENT) &&
                         !started_q[c] &&
                         loaded_q[c] == (u_dut.u_table.u_ctx.ctx_state_q[c] == 4'd2) &&
                         (loaded_q[c] || !passed_q[c]);
      end
      if (urgent_ready[c]) begin
        inv_urgent[c] &= u_dut.u_table.u_ctx.ctx_state_q[c] == 4'd2 &&
                         u_dut.u_table.u_ctx.ctx_class_q[c] == CLASS_URGENT;
      end
      // Once passed, the job is older than any job bound later to the
      // other context
      state_ok = u_dut.u_table.u_ctx.ctx_state_q[!c] inside {4'd1, 4'd2, 4'd7, 4'd8};
      if (passed_q[c] && urgent_ready[c] && state_ok) begin
        inv_urgent[c] &= u_dut.u_table.u_ctx.bind_older_q == 1'(c);
      end
    end
  end

`ifdef JOBQ_URGENT
  always_ff @(posedge clk_i) begin
    if (!init_q) begin
      assert (inv_class);
      assert (&inv_urgent);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!init_q) begin
      // At most one decode, of an earlier urgent job, starts ahead of a ready
      // urgent job, and a ready urgent job is never preempted
      if (dec_fire && urgent_ready[!start_ctx]) begin
        assert (urgent_ready[start_ctx]);
        assert (!passed_q[!start_ctx]);
      end
      if (accept) begin
        assert (!urgent_ready[frm_act.ctx]);
      end
      if (hl_start) begin
        assert (!urgent_ready[hl_ctx]);
      end

      // A ready urgent job in its process takes the next free context, or
      // else a context it may preempt, and a starting decode frame is given
      // a context only in a cycle where the ready job also takes one. Only an
      // urgent frame that reserves a context goes ahead of it.
      if (u_dut.u_table.sel_valid && u_dut.u_table.sel_class == CLASS_URGENT) begin
        if (|u_dut.u_table.u_ctx.ctx_free) begin
          assert (u_dut.u_table.u_ctx.claim_ready || u_dut.u_table.u_ctx.claim_resv);
        end else if (|u_dut.u_table.u_ctx.ready_victims) begin
          assert (u_dut.u_table.u_ctx.claim_preempt);
        end
        if (u_dut.u_table.decide && u_dut.u_table.head_act == 2'd1 &&
            !u_dut.u_table.head_proc_only && !u_dut.u_table.head_enc) begin
          assert (u_dut.u_table.u_ctx.claim_ready || u_dut.u_table.u_ctx.claim_preempt);
        end
      end
    end
  end
`endif

  // ===========================================================================
  // HARQ readiness and reload
  // ===========================================================================

  logic [NUM_PROC-1:0] ready_prev_q;
  logic [NUM_PROC-1:0] ready_now;
  logic                proc_done_q;
  logic [  SLOT_W-1:0] proc_slot_q;
  logic [NUM_PROC-1:0] filling;

  always_comb begin
    filling = '0;
    for (int p = 0; p < NUM_PROC; p++) begin
      ready_now[p] = u_dut.u_table.job_state_q[p] == 3'd6;
      for (int c = 0; c < NUM_CTX; c++) begin
        if (u_dut.u_table.u_ctx.ctx_state_q[c] == 4'd8 && u_dut.u_table.u_ctx.ctx_slot_q[c] == 4'(p)) begin
          filling[p] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    ready_prev_q <= init_q ? '0 : ready_now;
    proc_done_q  <= !init_q && frm_done_valid_i && open_proc_q && !frm_done_i.len_err;
    proc_slot_q  <= u_dut.u_table.u_ctx.recv_slot_q;
  end

`ifdef JOBQ_ACCOUNT
  always_ff @(posedge clk_i) begin
    if (!init_q) begin
      // PREEMPTED is never reported with HARQ built
      if (u_dut.push_valid) begin
        assert (u_dut.push.status != ST_PREEMPTED);
      end

      // A frame written into its process only leaves its job ready, or
      // loading into the context it reserved
      if (proc_done_q) begin
        assert (ready_now[proc_slot_q[PROC_W-1:0]] ||
                (u_dut.u_table.job_state_q[proc_slot_q] == 3'd3 &&
                 filling[proc_slot_q[PROC_W-1:0]]));
      end

      // A ready job leaves only to be loaded into a context
      for (int p = 0; p < NUM_PROC; p++) begin
        if (ready_prev_q[p] && !ready_now[p]) begin
          assert (u_dut.u_table.job_state_q[p] == 3'd3 && filling[p]);
        end
      end

      // Ready jobs are served urgent class first, a job that became ready at
      // the last edge included
      if (u_dut.u_table.u_ctx.claim_ready || u_dut.u_table.u_ctx.claim_preempt) begin
        for (int p = 0; p < NUM_PROC; p++) begin
          if (ready_now[p]) begin
            assert (u_dut.u_table.job_class_q[p] >= u_dut.u_table.sel_class);
          end
        end
      end

      // A decode frame given a free context passes no ready job of its own
      // or a higher class, and a frame below the urgent class never passes
      // a ready urgent job
      if (u_dut.u_table.accept && !u_dut.u_table.head_proc_only && !u_dut.u_table.head_enc) begin
        for (int p = 0; p < NUM_PROC; p++) begin
          if (ready_now[p] && !u_dut.u_table.head_preempt &&
              u_dut.u_table.job_class_q[p] <= u_dut.u_table.head_class) begin
            assert (u_dut.u_table.u_ctx.claim_ready);
          end
          if (ready_now[p] && u_dut.u_table.job_class_q[p] == CLASS_URGENT &&
              u_dut.u_table.head_class != CLASS_URGENT) begin
            assert (u_dut.u_table.u_ctx.claim_ready || u_dut.u_table.u_ctx.claim_preempt);
          end
        end
      end
    end
  end
`endif

  // ===========================================================================
  // Reachability
  // ===========================================================================

`ifdef JOBQ_COVER
  // The HARQ claims, the urgent load and the frame start beside an urgent
  // claim need more steps than the cover depth. The job queue unit test
  // reaches the claims and the load, not the frame start.
  always_ff @(posedge clk_i) begin
    if (!init_q) begin
      cover (record);
      cover (u_dut.u_table.accept && u_dut.u_table.head_enc);
      cover (u_dut.u_table.decide && u_dut.u_table.head_preempt);
      cover (dec_fire && urgent_q[start_ctx]);
    end
  end
`endif

endmodule
