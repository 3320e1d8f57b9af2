// =============================================================================
// erw_csr.sv : AXI4-Lite registers, counters and interrupt
// =============================================================================

`include "erw_assert.svh"

module erw_csr
  import erw_pkg::*;
(
  input logic clk_i,
  input logic arst_ni,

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

  output csr_cfg_t   cfg_o,
  input  jobq_stat_t stat_i,
  input  jobq_evt_t  evt_i,
  input  logic       ct_refused_i,

  output logic    ct_req_valid_o,
  input  logic    ct_req_ready_i,
  output ct_req_t ct_req_o,
  input  logic    ct_rsp_valid_i,
  input  ct_rsp_t ct_rsp_i,

  output logic irq_o
);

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
  // Constants
  // ===========================================================================

  localparam int CNT_W = 32;
  localparam int NUM_RING_REGS = NUM_RINGS + 1;
  localparam int CPL_RING = NUM_RINGS;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  // Ring block 0x0040..0x007F and code window 0x4000..0x7FFF
  localparam logic [AXIL_ADDR_W-7:0] RING_PAGE = 10'h001;
  localparam logic [1:0] WIN_PAGE = 2'b01;

  localparam logic [1:0] RING_REG_BASE = 2'd0;
  localparam logic [1:0] RING_REG_SIZE = 2'd1;
  localparam logic [1:0] RING_REG_HEAD = 2'd2;
  localparam logic [1:0] RING_REG_TAIL = 2'd3;

  localparam int FATAL_INFO_W = 6;
  localparam logic [FATAL_INFO_W-1:0] FATAL_INFO_MASK = 6'h37;

  // ET_SET fields
  localparam int ET_STALL_LSB = 0;
  localparam int ET_STALL_W = 4;
  localparam int ET_FROZEN_LSB = 4;
  localparam int ET_FROZEN_W = 4;
  localparam int ET_ITER_LSB = 8;
  localparam int ET_COUNT_LSB = 16;

  localparam int CntHalf = CNT_W / 2;
  localparam logic [CntHalf-1:0] HalfNearFull = {{(CntHalf - 1) {1'b1}}, 1'b0};

  // Saturating count after a step, returned as {count, low top flag, high
  // full flag}. The low half carries only when its bits above the step are
  // all ones, which the registered low top flag holds, so the carry takes a
  // step-wide add. A carry into an all-ones high half saturates the count,
  // exactly as a full-width saturating add would.
  function automatic logic [CNT_W+1:0] sat_step(input logic [CNT_W-1:0] count, input logic low_top,
                                                input logic high_full,
                                                input logic [ITER_W-1:0] step);
    logic [   ITER_W:0] step_sum;
    logic               carry;
    logic [CntHalf-1:0] low_sum;
    logic [CntHalf-1:0] high;
    step_sum = {1'b0, count[ITER_W-1:0]} + {1'b0, step};
    carry    = low_top && step_sum[ITER_W];
    low_sum  = count[CntHalf-1:0] + CntHalf'(step);
    high     = count[CNT_W-1:CntHalf];
    if (carry && high_full) begin
      return '1;
    end else if (carry) begin
      return {high + 1'b1, low_sum, &low_sum[CntHalf-1:ITER_W], high == HalfNearFull};
    end
    return {high, low_sum, &low_sum[CntHalf-1:ITER_W], high_full};
  endfunction

  function automatic logic [AXIL_DATA_W-1:0] et_word(input et_rules_t rules);
    logic [AXIL_DATA_W-1:0] word;
    word                             = '0;
    word[ET_STALL_LSB+:ET_STALL_W]   = rules.stall_window;
    word[ET_FROZEN_LSB+:ET_FROZEN_W] = rules.frozen_count;
    word[ET_ITER_LSB+:ITER_W]        = rules.threshold_iter;
    word[ET_COUNT_LSB+:UNSAT_W]      = rules.threshold_count;
    return word;
  endfunction

  // ===========================================================================
  // Reset release
  // ===========================================================================

  logic active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // ===========================================================================
  // Write address and data capture
  // ===========================================================================

  logic                   aw_full_q;
  logic [AXIL_ADDR_W-1:0] aw_addr_q;
  logic                   w_full_q;
  logic [AXIL_DATA_W-1:0] w_data_q;
  logic                   b_valid_q;
  logic [            1:0] b_resp_q;
  logic                   aw_fire;
  logic                   w_fire;
  logic                   b_fire;

  assign s_axil_awready_o = active_q && !aw_full_q;
  assign s_axil_wready_o  = active_q && !w_full_q;
  assign aw_fire          = s_axil_awvalid_i && s_axil_awready_o;
  assign w_fire           = s_axil_wvalid_i && s_axil_wready_o;
  assign b_fire           = b_valid_q && s_axil_bready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_full_q <= 1'b0;
      w_full_q  <= 1'b0;
    end else begin
      if (aw_fire) begin
        aw_full_q <= 1'b1;
      end else if (b_fire) begin
        aw_full_q <= 1'b0;
      end
      if (w_fire) begin
        w_full_q <= 1'b1;
      end else if (b_fire) begin
        w_full_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (aw_fire) begin
      aw_addr_q <= s_axil_awaddr_i;
    end
    if (w_fire) begin
      w_data_q <= s_axil_wdata_i;
    end
  end

  // ===========================================================================
  // Read address capture
  // ===========================================================================

  logic                   ar_full_q;
  logic [AXIL_ADDR_W-1:0] ar_addr_q;
  logic                   r_valid_q;
  logic [            1:0] r_resp_q;
  logic [AXIL_DATA_W-1:0] r_data_q;
  logic                   ar_fire;
  logic                   r_fire;

  assign s_axil_arready_o = active_q && !ar_full_q;
  assign ar_fire          = s_axil_arvalid_i && s_axil_arready_o;
  assign r_fire           = r_valid_q && s_axil_rready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_full_q <= 1'b0;
    end else if (ar_fire) begin
      ar_full_q <= 1'b1;
    end else if (r_fire) begin
      ar_full_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ar_fire) begin
      ar_addr_q <= s_axil_araddr_i;
    end
  end

  // ===========================================================================
  // Request dispatch
  // ===========================================================================

  logic    ct_busy_q;
  logic    ct_write_q;
  logic    ct_req_valid_q;
  ct_req_t ct_req_q;
  logic    wr_win;
  logic    rd_win;
  logic    wr_pending;
  logic    rd_pending;
  logic    wr_reg_go;
  logic    rd_reg_go;
  logic    ct_wr_go;
  logic    ct_rd_go;

  assign wr_win     = aw_addr_q[AXIL_ADDR_W-1-:2] == WIN_PAGE;
  assign rd_win     = ar_addr_q[AXIL_ADDR_W-1-:2] == WIN_PAGE;
  assign wr_pending = aw_full_q && w_full_q && !b_valid_q && !(ct_busy_q && ct_write_q);
  assign rd_pending = ar_full_q && !r_valid_q && !(ct_busy_q && !ct_write_q);
  assign wr_reg_go  = wr_pending && !wr_win;
  assign rd_reg_go  = rd_pending && !rd_win;
  assign ct_wr_go   = wr_pending && wr_win && !ct_busy_q;
  assign ct_rd_go   = rd_pending && rd_win && !ct_busy_q && !ct_wr_go;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ct_busy_q      <= 1'b0;
      ct_write_q     <= 1'b0;
      ct_req_valid_q <= 1'b0;
    end else begin
      if (ct_wr_go || ct_rd_go) begin
        ct_busy_q      <= 1'b1;
        ct_write_q     <= ct_wr_go;
        ct_req_valid_q <= 1'b1;
      end else begin
        if (ct_req_valid_q && ct_req_ready_i) begin
          ct_req_valid_q <= 1'b0;
        end
        if (ct_rsp_valid_i) begin
          ct_busy_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (ct_wr_go) begin
      ct_req_q.write <= 1'b1;
      ct_req_q.addr  <= aw_addr_q[2+:CT_ADDR_W];
      ct_req_q.wdata <= w_data_q;
    end else if (ct_rd_go) begin
      ct_req_q.write <= 1'b0;
      ct_req_q.addr  <= ar_addr_q[2+:CT_ADDR_W];
      ct_req_q.wdata <= '0;
    end
  end

  assign ct_req_valid_o = ct_req_valid_q;
  assign ct_req_o       = ct_req_q;

  // ===========================================================================
  // Register write decode
  // ===========================================================================

  logic                          ctrl_enable_q;
  logic      [     OFFSET_W-1:0] offset_q;
  logic      [    TIMEOUT_W-1:0] frame_timeout_q;
  logic      [        IRQ_W-1:0] irq_status_q;
  logic      [        IRQ_W-1:0] irq_enable_q;
  logic      [   AXI_ADDR_W-1:4] ring_base_q        [NUM_RING_REGS];
  logic      [   RING_PTR_W-1:0] ring_size_q        [NUM_RING_REGS];
  logic      [   RING_PTR_W-1:0] sw_ptr_q           [NUM_RING_REGS];
  logic      [NUM_RING_REGS-1:0] ring_reset_q;
  logic                          fatal_clear_q;
  logic      [     NUM_PROC-1:0] harq_clear_q;

  logic      [  AXIL_ADDR_W-1:0] wr_addr;
  logic      [              1:0] wr_ring;
  logic      [              1:0] wr_field;
  logic                          wr_ring_page;
  logic                          wr_ptr_bad;
  logic                          wr_err;
  logic                          we_ctrl;
  logic                          we_offset;
  logic                          we_timeout;
  logic                          we_irq_status;
  logic                          we_irq_enable;
  logic                          we_ring_base;
  logic                          we_ring_size;
  logic                          we_ring_ptr;
  logic                          we_harq_clear;
  logic                          we_et_set;
  logic                          clr_frames;
  logic                          clr_iters;
  logic                          clr_fails;
  logic                          clr_lat_max;
  logic                          clr_drops;
  logic                          clr_errors;
  logic                          clr_stop_stall;
  logic                          clr_stop_threshold;
  logic                          clr_stop_frozen;

  // Early-termination rule sets
  et_rules_t [      ET_SETS-1:0] et_set_q;
  logic      [     ET_SET_W-1:0] wr_et_set;

  assign wr_addr      = {aw_addr_q[AXIL_ADDR_W-1:2], 2'b00};
  assign wr_ring      = aw_addr_q[5:4];
  assign wr_field     = aw_addr_q[3:2];
  assign wr_ring_page = aw_addr_q[AXIL_ADDR_W-1:6] == RING_PAGE;
  assign wr_ptr_bad   = w_data_q >= AXIL_DATA_W'(ring_size_q[wr_ring]);

  // ET_SET1 to ET_SET3 sit at 0x00B0, 0x00B4 and 0x00B8
  assign wr_et_set    = aw_addr_q[3:2];

  always_comb begin
    wr_err             = 1'b0;
    we_ctrl            = 1'b0;
    we_offset          = 1'b0;
    we_timeout         = 1'b0;
    we_irq_status      = 1'b0;
    we_irq_enable      = 1'b0;
    we_ring_base       = 1'b0;
    we_ring_size       = 1'b0;
    we_ring_ptr        = 1'b0;
    we_harq_clear      = 1'b0;
    we_et_set          = 1'b0;
    clr_frames         = 1'b0;
    clr_iters          = 1'b0;
    clr_fails          = 1'b0;
    clr_lat_max        = 1'b0;
    clr_drops          = 1'b0;
    clr_errors         = 1'b0;
    clr_stop_stall     = 1'b0;
    clr_stop_threshold = 1'b0;
    clr_stop_frozen    = 1'b0;

    if (wr_ring_page) begin
      unique case (wr_field)
        RING_REG_BASE: begin
          wr_err       = ctrl_enable_q;
          we_ring_base = !ctrl_enable_q;
        end
        RING_REG_SIZE: begin
          wr_err       = ctrl_enable_q;
          we_ring_size = !ctrl_enable_q;
        end
        RING_REG_HEAD: begin
          wr_err      = wr_ring != 2'(CPL_RING) || wr_ptr_bad;
          we_ring_ptr = !wr_err;
        end
        RING_REG_TAIL: begin
          wr_err      = wr_ring == 2'(CPL_RING) || wr_ptr_bad;
          we_ring_ptr = !wr_err;
        end
      endcase
    end else begin
      unique case (wr_addr)
        REG_CTRL:                              we_ctrl = 1'b1;
        REG_OFFSET:                            we_offset = 1'b1;
        REG_FRAME_TIMEOUT:                     we_timeout = 1'b1;
        REG_IRQ_STATUS:                        we_irq_status = 1'b1;
        REG_IRQ_ENABLE:                        we_irq_enable = 1'b1;
        // A process under a live job cannot be cleared
        REG_HARQ_CLEAR: begin
          wr_err        = HAS_HARQ && |(w_data_q[NUM_PROC-1:0] & stat_i.slot_live);
          we_harq_clear = HAS_HARQ && !wr_err;
        end
        REG_CNT_FRAMES:                        clr_frames = 1'b1;
        REG_CNT_ITERS:                         clr_iters = 1'b1;
        REG_CNT_FAILS:                         clr_fails = 1'b1;
        REG_CNT_LAT_MAX:                       clr_lat_max = 1'b1;
        REG_CNT_DROPS:                         clr_drops = 1'b1;
        REG_CNT_ERRORS:                        clr_errors = 1'b1;
        REG_CNT_STOP_STALL:                    clr_stop_stall = 1'b1;
        REG_CNT_STOP_THRESHOLD:                clr_stop_threshold = 1'b1;
        REG_CNT_STOP_FROZEN:                   clr_stop_frozen = 1'b1;
        REG_ET_SET1, REG_ET_SET2, REG_ET_SET3: we_et_set = 1'b1;
        default:                               wr_err = 1'b1;
      endcase
    end
  end

  // ===========================================================================
  // Configuration registers
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_enable_q   <= 1'b0;
      offset_q        <= OFFSET_RESET;
      frame_timeout_q <= TIMEOUT_RESET;
      irq_enable_q    <= '0;
      ring_reset_q    <= '0;
      fatal_clear_q   <= 1'b0;
      harq_clear_q    <= '0;
      et_set_q        <= '0;
      for (int r = 0; r < NUM_RING_REGS; r++) begin
        ring_base_q[r] <= '0;
        ring_size_q[r] <= '0;
        sw_ptr_q[r]    <= '0;
      end
    end else begin
      ring_reset_q  <= '0;
      fatal_clear_q <= wr_reg_go && we_irq_status && w_data_q[IRQ_FATAL];
      harq_clear_q  <= (wr_reg_go && we_harq_clear) ? w_data_q[NUM_PROC-1:0] : '0;

      if (wr_reg_go) begin
        if (we_ctrl) begin
          ctrl_enable_q <= w_data_q[0];
        end
        if (we_offset) begin
          offset_q <= w_data_q[OFFSET_W-1:0];
        end
        if (we_timeout) begin
          frame_timeout_q <= w_data_q[TIMEOUT_W-1:0];
        end
        if (we_irq_enable) begin
          irq_enable_q <= w_data_q[IRQ_W-1:0];
        end
        if (we_ring_base) begin
          ring_base_q[wr_ring] <= w_data_q[AXI_ADDR_W-1:4];
        end
        if (we_et_set) begin
          et_set_q[wr_et_set].stall_window    <= w_data_q[ET_STALL_LSB+:ET_STALL_W];
          et_set_q[wr_et_set].frozen_count    <= w_data_q[ET_FROZEN_LSB+:ET_FROZEN_W];
          et_set_q[wr_et_set].threshold_iter  <= w_data_q[ET_ITER_LSB+:ITER_W];
          et_set_q[wr_et_set].threshold_count <= w_data_q[ET_COUNT_LSB+:UNSAT_W];
        end

        // A new size empties the ring
        if (we_ring_size) begin
          ring_size_q[wr_ring]  <= w_data_q[RING_PTR_W-1:0];
          ring_reset_q[wr_ring] <= 1'b1;
          sw_ptr_q[wr_ring]     <= '0;
        end

        if (we_ring_ptr) begin
          sw_ptr_q[wr_ring] <= w_data_q[RING_PTR_W-1:0];
        end
      end
    end
  end

  always_comb begin
    cfg_o.enable        = ctrl_enable_q;
    cfg_o.offset        = offset_q;
    cfg_o.frame_timeout = frame_timeout_q;
    cfg_o.cpl_head      = sw_ptr_q[CPL_RING];
    cfg_o.ring_reset    = ring_reset_q;
    cfg_o.fatal_clear   = fatal_clear_q;
    cfg_o.harq_clear    = harq_clear_q;
    cfg_o.et_sets       = et_set_q;
    for (int r = 0; r < NUM_RING_REGS; r++) begin
      cfg_o.ring_base[r] = {ring_base_q[r], 4'b0000};
      cfg_o.ring_size[r] = ring_size_q[r];
    end
    for (int r = 0; r < NUM_RINGS; r++) begin
      cfg_o.desc_tail[r] = sw_ptr_q[r];
    end
  end

  // ===========================================================================
  // Events, counters and interrupt
  // ===========================================================================

  // The event record is registered before the counter adders for timing
  jobq_evt_t             evt_q;
  logic      [CNT_W-1:0] cnt_frames_q;
  logic      [CNT_W-1:0] cnt_iters_q;
  logic      [CNT_W-1:0] cnt_fails_q;
  logic      [CNT_W-1:0] cnt_lat_max_q;
  logic      [CNT_W-1:0] cnt_drops_q;
  logic      [CNT_W-1:0] cnt_errors_q;
  logic      [CNT_W-1:0] cnt_stop_stall_q;
  logic      [CNT_W-1:0] cnt_stop_threshold_q;
  logic      [CNT_W-1:0] cnt_stop_frozen_q;
  logic                  cnt_frames_top_q;
  logic                  cnt_frames_full_q;
  logic                  cnt_iters_top_q;
  logic                  cnt_iters_full_q;
  logic                  cnt_fails_top_q;
  logic                  cnt_fails_full_q;
  logic                  cnt_drops_top_q;
  logic                  cnt_drops_full_q;
  logic                  cnt_errors_top_q;
  logic                  cnt_errors_full_q;
  logic                  cnt_stop_stall_top_q;
  logic                  cnt_stop_stall_full_q;
  logic                  cnt_stop_threshold_top_q;
  logic                  cnt_stop_threshold_full_q;
  logic                  cnt_stop_frozen_top_q;
  logic                  cnt_stop_frozen_full_q;
  logic                  lat_above;
  logic      [IRQ_W-1:0] irq_set;
  logic      [IRQ_W-1:0] irq_clear;
  logic                  irq_q;
  logic                  decoded;
  logic                  stop_stall;
  logic                  stop_threshold;
  logic                  stop_frozen;

  assign decoded        = evt_q.cpl && evt_q.decoded;

  // Rule counts follow the record's rule field, also under status OK
  assign stop_stall     = evt_q.cpl && evt_q.rule == RULE_STALL;
  assign stop_threshold = evt_q.cpl && evt_q.rule == RULE_THRESHOLD;
  assign stop_frozen    = evt_q.cpl && evt_q.rule == RULE_FROZEN;

  // Worst latency compare, by halves
  logic lat_high_above;
  logic lat_high_equal;
  logic lat_low_above;

  assign lat_high_above = evt_q.latency[CNT_W-1:CntHalf] > cnt_lat_max_q[CNT_W-1:CntHalf];
  assign lat_high_equal = evt_q.latency[CNT_W-1:CntHalf] == cnt_lat_max_q[CNT_W-1:CntHalf];
  assign lat_low_above  = evt_q.latency[CntHalf-1:0] > cnt_lat_max_q[CntHalf-1:0];
  assign lat_above      = lat_high_above || (lat_high_equal && lat_low_above);

  always_comb begin
    irq_set            = '0;
    irq_set[IRQ_CPL]   = evt_q.cpl;
    irq_set[IRQ_ERR]   = evt_q.err;
    irq_set[IRQ_FAIL]  = evt_q.fail;
    irq_set[IRQ_DROP]  = evt_q.drop;
    irq_set[IRQ_FATAL] = evt_q.fatal;
    irq_set[IRQ_CODE]  = ct_refused_i;
    irq_clear          = (wr_reg_go && we_irq_status) ? w_data_q[IRQ_W-1:0] : '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_q                                                 <= '0;
      cnt_frames_q                                          <= '0;
      cnt_iters_q                                           <= '0;
      cnt_fails_q                                           <= '0;
      cnt_lat_max_q                                         <= '0;
      cnt_drops_q                                           <= '0;
      cnt_errors_q                                          <= '0;
      {cnt_frames_top_q, cnt_frames_full_q}                 <= '0;
      {cnt_iters_top_q, cnt_iters_full_q}                   <= '0;
      {cnt_fails_top_q, cnt_fails_full_q}                   <= '0;
      {cnt_drops_top_q, cnt_drops_full_q}                   <= '0;
      {cnt_errors_top_q, cnt_errors_full_q}                 <= '0;
      irq_status_q                                          <= '0;
      irq_q                                                 <= 1'b0;

      cnt_stop_stall_q                                      <= '0;
      cnt_stop_threshold_q                                  <= '0;
      cnt_stop_frozen_q                                     <= '0;
      {cnt_stop_stall_top_q, cnt_stop_stall_full_q}         <= '0;
      {cnt_stop_threshold_top_q, cnt_stop_threshold_full_q} <= '0;
      {cnt_stop_frozen_top_q, cnt_stop_frozen_full_q}       <= '0;
    end else begin
      evt_q        <= evt_i;
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
      irq_q        <= |(irq_status_q & irq_enable_q);

      // A clear in the cycle of an increment wins
      if (wr_reg_go && clr_frames) begin
        {cnt_frames_q, cnt_frames_top_q, cnt_frames_full_q} <= '0;
      end else if (decoded) begin
        {cnt_frames_q, cnt_frames_top_q, cnt_frames_full_q} <=
          sat_step(cnt_frames_q, cnt_frames_top_q, cnt_frames_full_q, ITER_W'(1));
      end
      if (wr_reg_go && clr_iters) begin
        {cnt_iters_q, cnt_iters_top_q, cnt_iters_full_q} <= '0;
      end else if (decoded) begin
        {cnt_iters_q, cnt_iters_top_q, cnt_iters_full_q} <=
          sat_step(cnt_iters_q, cnt_iters_top_q, cnt_iters_full_q, evt_q.iters);
      end
      if (wr_reg_go && clr_fails) begin
        {cnt_fails_q, cnt_fails_top_q, cnt_fails_full_q} <= '0;
      end else if (evt_q.fail) begin
        {cnt_fails_q, cnt_fails_top_q, cnt_fails_full_q} <=
          sat_step(cnt_fails_q, cnt_fails_top_q, cnt_fails_full_q, ITER_W'(1));
      end
      if (wr_reg_go && clr_lat_max) begin
        cnt_lat_max_q <= '0;
      end else if (evt_q.cpl && lat_above) begin
        cnt_lat_max_q <= evt_q.latency;
      end
      if (wr_reg_go && clr_drops) begin
        {cnt_drops_q, cnt_drops_top_q, cnt_drops_full_q} <= '0;
      end else if (evt_q.drop) begin
        {cnt_drops_q, cnt_drops_top_q, cnt_drops_full_q} <=
          sat_step(cnt_drops_q, cnt_drops_top_q, cnt_drops_full_q, ITER_W'(1));
      end
      if (wr_reg_go && clr_errors) begin
        {cnt_errors_q, cnt_errors_top_q, cnt_errors_full_q} <= '0;
      end else if (evt_q.err) begin
        {cnt_errors_q, cnt_errors_top_q, cnt_errors_full_q} <=
          sat_step(cnt_errors_q, cnt_errors_top_q, cnt_errors_full_q, ITER_W'(1));
      end

      // Early-termination rules
      if (wr_reg_go && clr_stop_stall) begin
        {cnt_stop_stall_q, cnt_stop_stall_top_q, cnt_stop_stall_full_q} <= '0;
      end else if (stop_stall) begin
        {cnt_stop_stall_q, cnt_stop_stall_top_q, cnt_stop_stall_full_q} <=
          sat_step(cnt_stop_stall_q, cnt_stop_stall_top_q, cnt_stop_stall_full_q, ITER_W'(1));
      end
      if (wr_reg_go && clr_stop_threshold) begin
        {cnt_stop_threshold_q, cnt_stop_threshold_top_q, cnt_stop_threshold_full_q} <= '0;
      end else if (stop_threshold) begin
        {cnt_stop_threshold_q, cnt_stop_threshold_top_q, cnt_stop_threshold_full_q} <= sat_step(
          cnt_stop_threshold_q, cnt_stop_threshold_top_q, cnt_stop_threshold_full_q, ITER_W'(1));
      end
      if (wr_reg_go && clr_stop_frozen) begin
        {cnt_stop_frozen_q, cnt_stop_frozen_top_q, cnt_stop_frozen_full_q} <= '0;
      end else if (stop_frozen) begin
        {cnt_stop_frozen_q, cnt_stop_frozen_top_q, cnt_stop_frozen_full_q} <=
          sat_step(cnt_stop_frozen_q, cnt_stop_frozen_top_q, cnt_stop_frozen_full_q, ITER_W'(1));
      end
    end
  end

  assign irq_o = irq_q;

  // ===========================================================================
  // Register read mux
  // ===========================================================================

  logic [AXIL_ADDR_W-1:0] rd_addr;
  logic [            1:0] rd_ring;
  logic [            1:0] rd_field;
  logic [AXIL_DATA_W-1:0] rd_data;
  logic                   rd_err;
  logic [ RING_PTR_W-1:0] ring_head[NUM_RING_REGS];
  logic [ RING_PTR_W-1:0] ring_tail[NUM_RING_REGS];

  assign rd_addr  = {ar_addr_q[AXIL_ADDR_W-1:2], 2'b00};
  assign rd_ring  = ar_addr_q[5:4];
  assign rd_field = ar_addr_q[3:2];

  // Software writes the tails of the descriptor rings and the completion head
  always_comb begin
    for (int r = 0; r < NUM_RINGS; r++) begin
      ring_head[r] = stat_i.desc_head[r];
      ring_tail[r] = sw_ptr_q[r];
    end
    ring_head[CPL_RING] = sw_ptr_q[CPL_RING];
    ring_tail[CPL_RING] = stat_i.cpl_tail;
  end

  always_comb begin
    rd_data = '0;
    rd_err  = 1'b0;

    if (ar_addr_q[AXIL_ADDR_W-1:6] == RING_PAGE) begin
      unique case (rd_field)
        RING_REG_BASE: rd_data = {ring_base_q[rd_ring], 4'b0000};
        RING_REG_SIZE: rd_data = AXIL_DATA_W'(ring_size_q[rd_ring]);
        RING_REG_HEAD: rd_data = AXIL_DATA_W'(ring_head[rd_ring]);
        RING_REG_TAIL: rd_data = AXIL_DATA_W'(ring_tail[rd_ring]);
      endcase
    end else begin
      unique case (rd_addr)
        REG_ID: rd_data = {ID_MAGIC, ID_VERSION, 13'b0, HAS_ENC, HAS_HARQ, HAS_GF32};
        REG_CTRL: rd_data = AXIL_DATA_W'(ctrl_enable_q);
        REG_STATUS: rd_data = AXIL_DATA_W'({stat_i.ctx_busy, stat_i.idle, stat_i.halted});
        REG_OFFSET: rd_data = AXIL_DATA_W'(offset_q);
        REG_FRAME_TIMEOUT: rd_data = AXIL_DATA_W'(frame_timeout_q);
        REG_IRQ_STATUS: rd_data = AXIL_DATA_W'(irq_status_q);
        REG_IRQ_ENABLE: rd_data = AXIL_DATA_W'(irq_enable_q);
        REG_ERR_INFO: rd_data = AXIL_DATA_W'(stat_i.err_info);
        REG_FATAL_INFO:
        rd_data = AXIL_DATA_W'(stat_i.fatal_info[FATAL_INFO_W-1:0] & FATAL_INFO_MASK);
        REG_HARQ_STATUS:
        rd_data = HAS_HARQ ? AXIL_DATA_W'({stat_i.harq_ready, stat_i.harq_valid}) : '0;
        REG_HARQ_CLEAR: rd_data = '0;
        REG_CNT_FRAMES: rd_data = cnt_frames_q;
        REG_CNT_ITERS: rd_data = cnt_iters_q;
        REG_CNT_FAILS: rd_data = cnt_fails_q;
        REG_CNT_LAT_MAX: rd_data = cnt_lat_max_q;
        REG_CNT_DROPS: rd_data = cnt_drops_q;
        REG_CNT_ERRORS: rd_data = cnt_errors_q;
        REG_CNT_STOP_STALL: rd_data = cnt_stop_stall_q;
        REG_CNT_STOP_THRESHOLD: rd_data = cnt_stop_threshold_q;
        REG_CNT_STOP_FROZEN: rd_data = cnt_stop_frozen_q;
        REG_ET_SET1: rd_data = et_word(et_set_q[0]);
        REG_ET_SET2: rd_data = et_word(et_set_q[1]);
        REG_ET_SET3: rd_data = et_word(et_set_q[2]);
        default: rd_err = 1'b1;
      endcase
    end
  end

  // ===========================================================================
  // Responses
  // ===========================================================================

  logic ct_rsp_wr;
  logic ct_rsp_rd;

  assign ct_rsp_wr = ct_rsp_valid_i && ct_write_q;
  assign ct_rsp_rd = ct_rsp_valid_i && !ct_write_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
      b_resp_q  <= RESP_OKAY;
      r_valid_q <= 1'b0;
      r_resp_q  <= RESP_OKAY;
      r_data_q  <= '0;
    end else begin
      if (wr_reg_go) begin
        b_valid_q <= 1'b1;
        b_resp_q  <= wr_err ? RESP_SLVERR : RESP_OKAY;
      end else if (ct_rsp_wr) begin
        b_valid_q <= 1'b1;
        b_resp_q  <= ct_rsp_i.err ? RESP_SLVERR : RESP_OKAY;
      end else if (b_fire) begin
        b_valid_q <= 1'b0;
      end

      // Unmapped reads return zero
      if (rd_reg_go) begin
        r_valid_q <= 1'b1;
        r_resp_q  <= rd_err ? RESP_SLVERR : RESP_OKAY;
        r_data_q  <= rd_data;
      end else if (ct_rsp_rd) begin
        r_valid_q <= 1'b1;
        r_resp_q  <= ct_rsp_i.err ? RESP_SLVERR : RESP_OKAY;
        r_data_q  <= ct_rsp_i.err ? '0 : ct_rsp_i.rdata;
      end else if (r_fire) begin
        r_valid_q <= 1'b0;
      end
    end
  end

  assign s_axil_bvalid_o = b_valid_q;
  assign s_axil_bresp_o  = b_resp_q;
  assign s_axil_rvalid_o = r_valid_q;
  assign s_axil_rresp_o  = r_resp_q;
  assign s_axil_rdata_o  = r_data_q;

  // ===========================================================================
  // Unused inputs
  // ===========================================================================

  logic unused;
  assign unused = ^{s_axil_awprot_i, s_axil_arprot_i, s_axil_wstrb_i, aw_addr_q[1:0],
                    ar_addr_q[1:0], stat_i.fatal_info[7:FATAL_INFO_W]};

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `ERW_ASSERT_HANDSHAKE(a_aw_hs, s_axil_awvalid_i, s_axil_awready_o, s_axil_awaddr_i)
  `ERW_ASSERT_HANDSHAKE(a_w_hs, s_axil_wvalid_i, s_axil_wready_o, s_axil_wdata_i)
  `ERW_ASSERT_HANDSHAKE(a_ar_hs, s_axil_arvalid_i, s_axil_arready_o, s_axil_araddr_i)
  `ERW_ASSERT_HANDSHAKE(a_b_hs, s_axil_bvalid_o, s_axil_bready_i, s_axil_bresp_o)
  `ERW_ASSERT_HANDSHAKE(a_r_hs, s_axil_rvalid_o, s_axil_rready_i, {s_axil_rresp_o, s_axil_rdata_o})
  `ERW_ASSERT_HANDSHAKE(a_ct_req_hs, ct_req_valid_o, ct_req_ready_i, ct_req_o)
  `ERW_ASSERT(a_ct_rsp_owned, ct_rsp_valid_i |-> ct_busy_q && !ct_req_valid_q)
  `ERW_ASSERT(a_b_once, b_valid_q |-> aw_full_q && w_full_q)
  `ERW_ASSERT(a_r_once, r_valid_q |-> ar_full_q)
  `ERW_ASSERT(a_irq_level, irq_o == $past(|(irq_status_q & irq_enable_q)))
  `ERW_ASSERT(a_irq_set_wins, |irq_set |=> (irq_status_q & $past(irq_set)) == $past(irq_set))
  `ERW_ASSERT_KNOWN(a_evt_known, 1'b1, {evt_i.cpl, evt_i.err, evt_i.fail, evt_i.drop, evt_i.fatal})
  `ERW_ASSERT_KNOWN(a_rsp_known, ct_rsp_valid_i, ct_rsp_i)
  `ERW_ASSERT(a_frames_top, cnt_frames_top_q == &cnt_frames_q[CntHalf-1:ITER_W])
  `ERW_ASSERT(a_frames_full, cnt_frames_full_q == &cnt_frames_q[CNT_W-1:CntHalf])
  `ERW_ASSERT(a_iters_top, cnt_iters_top_q == &cnt_iters_q[CntHalf-1:ITER_W])
  `ERW_ASSERT(a_iters_full, cnt_iters_full_q == &cnt_iters_q[CNT_W-1:CntHalf])
  `ERW_ASSERT(a_fails_top, cnt_fails_top_q == &cnt_fails_q[CntHalf-1:ITER_W])
  `ERW_ASSERT(a_fails_full, cnt_fails_full_q == &cnt_fails_q[CNT_W-1:CntHalf])
  `ERW_ASSERT(a_drops_top, cnt_drops_top_q == &cnt_drops_q[CntHalf-1:ITER_W])
  `ERW_ASSERT(a_drops_full, cnt_drops_full_q == &cnt_drops_q[CNT_W-1:CntHalf])
  `ERW_ASSERT(a_errors_top, cnt_errors_top_q == &cnt_errors_q[CntHalf-1:ITER_W])
  `ERW_ASSERT(a_errors_full, cnt_errors_full_q == &cnt_errors_q[CNT_W-1:CntHalf])
  `ERW_ASSERT(a_stop_stall_top, cnt_stop_stall_top_q == &cnt_stop_stall_q[CntHalf-1:ITER_W])
  `ERW_ASSERT(a_stop_stall_full, cnt_stop_stall_full_q == &cnt_stop_stall_q[CNT_W-1:CntHalf])
  `ERW_ASSERT(a_stop_threshold_top,
              cnt_stop_threshold_top_q == &cnt_stop_threshold_q[CntHalf-1:ITER_W])
  `ERW_ASSERT(a_stop_threshold_full,
              cnt_stop_threshold_full_q == &cnt_stop_threshold_q[CNT_W-1:CntHalf])
  `ERW_ASSERT(a_stop_frozen_top, cnt_stop_frozen_top_q == &cnt_stop_frozen_q[CntHalf-1:ITER_W])
  `ERW_ASSERT(a_stop_frozen_full, cnt_stop_frozen_full_q == &cnt_stop_frozen_q[CNT_W-1:CntHalf])
  `ERW_ASSERT_KNOWN(a_evt_rule_known, 1'b1, evt_i.rule)
  `ERW_ASSERT(a_rule_on_record, evt_i.rule != RULE_NONE |-> evt_i.cpl && evt_i.decoded)

endmodule
