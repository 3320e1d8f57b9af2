// =============================================================================
// tb.sv : top-level testbench executing a .stim test case
// =============================================================================

module tb;
  import erw_pkg::*;
  import tb_pkg::*;

  localparam int WATCHDOG_DEFAULT = 2000000;
  localparam int IMPLICIT_RESET = 10;
  localparam int END_GRACE = 200;

`ifdef ERW_MIN_BUILD
  localparam string BUILD_NAME = "min";
`else
  localparam string BUILD_NAME = "default";
`endif

  // ===========================================================================
  // Clock, reset and block ports
  // ===========================================================================

  logic                   clk;
  logic                   rst_n;

  logic                   s_axil_awvalid;
  logic                   s_axil_awready;
  logic [AXIL_ADDR_W-1:0] s_axil_awaddr;
  logic [            2:0] s_axil_awprot;
  logic                   s_axil_wvalid;
  logic                   s_axil_wready;
  logic [AXIL_DATA_W-1:0] s_axil_wdata;
  logic [            3:0] s_axil_wstrb;
  logic                   s_axil_bvalid;
  logic                   s_axil_bready;
  logic [            1:0] s_axil_bresp;
  logic                   s_axil_arvalid;
  logic                   s_axil_arready;
  logic [AXIL_ADDR_W-1:0] s_axil_araddr;
  logic [            2:0] s_axil_arprot;
  logic                   s_axil_rvalid;
  logic                   s_axil_rready;
  logic [AXIL_DATA_W-1:0] s_axil_rdata;
  logic [            1:0] s_axil_rresp;

  logic                   m_axi_awvalid;
  logic                   m_axi_awready;
  logic [   AXI_ID_W-1:0] m_axi_awid;
  logic [ AXI_ADDR_W-1:0] m_axi_awaddr;
  logic [            7:0] m_axi_awlen;
  logic [            2:0] m_axi_awsize;
  logic [            1:0] m_axi_awburst;
  logic [            3:0] m_axi_awcache;
  logic [            2:0] m_axi_awprot;
  logic                   m_axi_wvalid;
  logic                   m_axi_wready;
  logic [ AXI_DATA_W-1:0] m_axi_wdata;
  logic [ AXI_STRB_W-1:0] m_axi_wstrb;
  logic                   m_axi_wlast;
  logic                   m_axi_bvalid;
  logic                   m_axi_bready;
  logic [   AXI_ID_W-1:0] m_axi_bid;
  logic [            1:0] m_axi_bresp;
  logic                   m_axi_arvalid;
  logic                   m_axi_arready;
  logic [   AXI_ID_W-1:0] m_axi_arid;
  logic [ AXI_ADDR_W-1:0] m_axi_araddr;
  logic [            7:0] m_axi_arlen;
  logic [            2:0] m_axi_arsize;
  logic [            1:0] m_axi_arburst;
  logic [            3:0] m_axi_arcache;
  logic [            2:0] m_axi_arprot;
  logic                   m_axi_rvalid;
  logic                   m_axi_rready;
  logic [   AXI_ID_W-1:0] m_axi_rid;
  logic [ AXI_DATA_W-1:0] m_axi_rdata;
  logic [            1:0] m_axi_rresp;
  logic                   m_axi_rlast;

  logic                   s_axis_tvalid;
  logic                   s_axis_tready;
  logic [ LLR_DATA_W-1:0] s_axis_tdata;
  logic [    TUSER_W-1:0] s_axis_tuser;
  logic                   s_axis_tlast;

  logic                   m_axis_tvalid;
  logic                   m_axis_tready;
  logic [ OUT_DATA_W-1:0] m_axis_tdata;
  logic [    TUSER_W-1:0] m_axis_tuser;
  logic                   m_axis_tlast;

  logic                   irq;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Cycle count moves on the falling edge so every model reads one value
  always @(negedge clk) cycle++;

  // ===========================================================================
  // Block under test
  // ===========================================================================

  erw_top u_dut (
    .clk_i           (clk),
    .rst_ni          (rst_n),
    .s_axil_awvalid_i(s_axil_awvalid),
    .s_axil_awready_o(s_axil_awready),
    .s_axil_awaddr_i (s_axil_awaddr),
    .s_axil_awprot_i (s_axil_awprot),
    .s_axil_wvalid_i (s_axil_wvalid),
    .s_axil_wready_o (s_axil_wready),
    .s_axil_wdata_i  (s_axil_wdata),
    .s_axil_wstrb_i  (s_axil_wstrb),
    .s_axil_bvalid_o (s_axil_bvalid),
    .s_axil_bready_i (s_axil_bready),
    .s_axil_bresp_o  (s_axil_bresp),
    .s_axil_arvalid_i(s_axil_arvalid),
    .s_axil_arready_o(s_axil_arready),
    .s_axil_araddr_i (s_axil_araddr),
    .s_axil_arprot_i (s_axil_arprot),
    .s_axil_rvalid_o (s_axil_rvalid),
    .s_axil_rready_i (s_axil_rready),
    .s_axil_rdata_o  (s_axil_rdata),
    .s_axil_rresp_o  (s_axil_rresp),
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
    .m_axi_bid_i     (m_axi_bid),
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
    .m_axi_rid_i     (m_axi_rid),
    .m_axi_rdata_i   (m_axi_rdata),
    .m_axi_rresp_i   (m_axi_rresp),
    .m_axi_rlast_i   (m_axi_rlast),
    .s_axis_tvalid_i (s_axis_tvalid),
    .s_axis_tready_o (s_axis_tready),
    .s_axis_tdata_i  (s_axis_tdata),
    .s_axis_tuser_i  (s_axis_tuser),
    .s_axis_tlast_i  (s_axis_tlast),
    .m_axis_tvalid_o (m_axis_tvalid),
    .m_axis_tready_i (m_axis_tready),
    .m_axis_tdata_o  (m_axis_tdata),
    .m_axis_tuser_o  (m_axis_tuser),
    .m_axis_tlast_o  (m_axis_tlast),
    .irq_o           (irq)
  );

  // ===========================================================================
  // Models and assertions
  // ===========================================================================

  tb_mem u_mem (
    .clk_i    (clk),
    .rst_ni   (rst_n),
    .awvalid_i(m_axi_awvalid),
    .awready_o(m_axi_awready),
    .awid_i   (m_axi_awid),
    .awaddr_i (m_axi_awaddr),
    .awlen_i  (m_axi_awlen),
    .awsize_i (m_axi_awsize),
    .awburst_i(m_axi_awburst),
    .awcache_i(m_axi_awcache),
    .awprot_i (m_axi_awprot),
    .wvalid_i (m_axi_wvalid),
    .wready_o (m_axi_wready),
    .wdata_i  (m_axi_wdata),
    .wstrb_i  (m_axi_wstrb),
    .wlast_i  (m_axi_wlast),
    .bvalid_o (m_axi_bvalid),
    .bready_i (m_axi_bready),
    .bid_o    (m_axi_bid),
    .bresp_o  (m_axi_bresp),
    .arvalid_i(m_axi_arvalid),
    .arready_o(m_axi_arready),
    .arid_i   (m_axi_arid),
    .araddr_i (m_axi_araddr),
    .arlen_i  (m_axi_arlen),
    .arsize_i (m_axi_arsize),
    .arburst_i(m_axi_arburst),
    .arcache_i(m_axi_arcache),
    .arprot_i (m_axi_arprot),
    .rvalid_o (m_axi_rvalid),
    .rready_i (m_axi_rready),
    .rid_o    (m_axi_rid),
    .rdata_o  (m_axi_rdata),
    .rresp_o  (m_axi_rresp),
    .rlast_o  (m_axi_rlast)
  );

  tb_src u_src (
    .clk_i   (clk),
    .rst_ni  (rst_n),
    .tvalid_o(s_axis_tvalid),
    .tready_i(s_axis_tready),
    .tdata_o (s_axis_tdata),
    .tuser_o (s_axis_tuser),
    .tlast_o (s_axis_tlast)
  );

  tb_sink u_sink (
    .clk_i   (clk),
    .rst_ni  (rst_n),
    .tvalid_i(m_axis_tvalid),
    .tready_o(m_axis_tready),
    .tdata_i (m_axis_tdata),
    .tuser_i (m_axis_tuser),
    .tlast_i (m_axis_tlast)
  );

  tb_sva u_sva (
    .clk_i(clk),
    .rst_ni(rst_n),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_awaddr(s_axil_awaddr),
    .s_axil_awprot(s_axil_awprot),
    .s_axil_wvalid(s_axil_wvalid),
    .s_axil_wready(s_axil_wready),
    .s_axil_wdata(s_axil_wdata),
    .s_axil_wstrb(s_axil_wstrb),
    .s_axil_bvalid(s_axil_bvalid),
    .s_axil_bready(s_axil_bready),
    .s_axil_bresp(s_axil_bresp),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_araddr(s_axil_araddr),
    .s_axil_arprot(s_axil_arprot),
    .s_axil_rvalid(s_axil_rvalid),
    .s_axil_rready(s_axil_rready),
    .s_axil_rdata(s_axil_rdata),
    .s_axil_rresp(s_axil_rresp),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_aw({
      m_axi_awid,
      m_axi_awaddr,
      m_axi_awlen,
      m_axi_awsize,
      m_axi_awburst,
      m_axi_awcache,
      m_axi_awprot
    }),
    .m_axi_wvalid(m_axi_wvalid),
    .m_axi_wready(m_axi_wready),
    .m_axi_w({m_axi_wdata, m_axi_wstrb, m_axi_wlast}),
    .m_axi_bvalid(m_axi_bvalid),
    .m_axi_bready(m_axi_bready),
    .m_axi_b({m_axi_bid, m_axi_bresp}),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_ar({
      m_axi_arid,
      m_axi_araddr,
      m_axi_arlen,
      m_axi_arsize,
      m_axi_arburst,
      m_axi_arcache,
      m_axi_arprot
    }),
    .m_axi_rvalid(m_axi_rvalid),
    .m_axi_rready(m_axi_rready),
    .m_axi_r({m_axi_rid, m_axi_rdata, m_axi_rresp, m_axi_rlast}),
    .s_axis_tvalid(s_axis_tvalid),
    .s_axis_tready(s_axis_tready),
    .s_axis_beat({s_axis_tdata, s_axis_tuser, s_axis_tlast}),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_beat({m_axis_tdata, m_axis_tuser, m_axis_tlast}),
    .irq_o(irq)
  );

  tb_cpl u_cpl (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_awaddr (s_axil_awaddr),
    .s_axil_wvalid (s_axil_wvalid),
    .s_axil_wready (s_axil_wready),
    .s_axil_wdata  (s_axil_wdata),
    .s_axil_bvalid (s_axil_bvalid),
    .s_axil_bready (s_axil_bready),
    .s_axil_bresp  (s_axil_bresp),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_araddr (s_axil_araddr),
    .s_axil_rvalid (s_axil_rvalid),
    .s_axil_rready (s_axil_rready),
    .s_axil_rdata  (s_axil_rdata),
    .s_axil_rresp  (s_axil_rresp),
    .m_axi_arvalid (m_axi_arvalid),
    .m_axi_arready (m_axi_arready),
    .m_axi_rvalid  (m_axi_rvalid),
    .m_axi_rready  (m_axi_rready),
    .m_axi_rresp   (m_axi_rresp),
    .m_axi_bvalid  (m_axi_bvalid),
    .m_axi_bready  (m_axi_bready),
    .m_axi_bresp   (m_axi_bresp),
    .irq_o         (irq)
  );

  tb_cover u_cover (
    .clk_i (clk),
    .rst_ni(rst_n)
  );

  // ===========================================================================
  // Probes of the top's wires
  // ===========================================================================

  // A netlist keeps none of these wires, so its runs leave the probes out
  // and fail a case that asks for a load count
`ifndef ERW_NETLIST
  // Decode in progress, by context
  bit [1:0] decoding;

  always @(posedge clk) begin
    if (!rst_n) begin
      decoding = '0;
      foreach (decodes[i]) if (decodes[i].done == 0) decodes[i].done = cycle;
    end else begin
      if (u_dut.hl_start) note_load(4'(u_dut.hl_proc), u_dut.hl_ctx, decoding[!u_dut.hl_ctx]);
      if (u_dut.dec_done_valid) begin
        decoding[u_dut.dec_done.ctx] = 1'b0;
        note_decode_done(u_dut.dec_done.ctx);
      end
      if (u_dut.dec_cmd_valid && u_dut.dec_cmd_ready) begin
        decoding[u_dut.dec_cmd.ctx] = 1'b1;
        note_decode(4'(u_dut.dec_cmd.slot), u_dut.dec_cmd.ctx);
      end
      if (u_dut.sched_row_valid && u_dut.enc_row_valid) cover_events[COVER_SHARED_ROW_READ]++;
    end
  end
`endif

  // ===========================================================================
  // Completion order
  // ===========================================================================

  always @(posedge clk) if (rst_n) note_order_edge();
  always @(posedge clk) if (rst_n && s_axis_tvalid && !s_axis_tready) note_stream_held();

  // Counts that expect_held asks for
  int held_expected = -1;
  int behind_expected    [3];

  // ===========================================================================
  // Frames that reach the stream head after a timeout
  // ===========================================================================

  // Edges after its last beat by which the intake has ended any frame, more
  // than every frame-end bound of section 9
  localparam int HEAD_IDLE = 600;

  // The frame of a tracked job is the first with its TUSER whose first beat
  // is offered after the job's read data beat. It reaches the stream head at
  // the first edge that samples TVALID high with that beat, provided the last
  // beat of the frame before was taken at least HEAD_IDLE edges earlier.
  typedef struct {
    longint reach;
    longint idle;
    longint expired;
    longint last;
  } head_track_t;

  head_track_t        head_tracks           [logic [31:0]];
  bit                 track_in_frame = 1'b0;
  longint             track_frame_end = -1;

  logic        [31:0] late_head_tag         [$];
  logic        [31:0] end_head_tag          [$];
  int                 end_head_bound        [$];
  logic        [31:0] past_head_tag         [$];
  logic        [31:0] past_head_other       [$];
  int                 past_head_margin      [$];

  function automatic void track_head(input logic [31:0] tag);
    if (head_tracks.exists(tag)) return;
    head_tracks[tag] = '{reach: -1, idle: -1, expired: -1, last: -1};
  endfunction

  always @(posedge clk) begin
    longint idle;
    if (!rst_n) begin
      track_in_frame = 1'b0;
    end else begin
      idle = track_frame_end < 0 ? longint'(cycle) : longint'(cycle) - track_frame_end;
      if (s_axis_tvalid && !track_in_frame) begin
        foreach (head_tracks[tag]) begin
          if (head_tracks[tag].reach >= 0 || !entry_data_cycle.exists(tag)) continue;
          if (!jobs_by_tag.exists(tag) || s_axis_tuser != jobs_by_tag[tag].tuser) continue;
          if (cycle > entry_data_cycle[tag]) begin
            head_tracks[tag].reach   = longint'(cycle);
            head_tracks[tag].idle    = idle;
            head_tracks[tag].expired = timers.exists(tag) ? timers[tag].expired : -1;
          end
        end
      end
      if (s_axis_tvalid && s_axis_tready) begin
        track_in_frame = !s_axis_tlast;
        if (s_axis_tlast) begin
          track_frame_end = longint'(cycle);
          foreach (head_tracks[tag]) begin
            if (head_tracks[tag].reach >= 0 && head_tracks[tag].last < 0) begin
              head_tracks[tag].last = longint'(cycle);
            end
          end
        end
      end
    end
  end

  // Frame of a tracked job that reached the head with the stream idle, and
  // the edge of its job's read data beat. FRAME_TIMEOUT must be non-zero and
  // not written from 8 edges before that beat on.
  function automatic bit tracked_head(input string command, input logic [31:0] tag,
                                      output head_track_t track, output longint data);
    data = -1;
    if (!head_tracks.exists(tag) || !entry_data_cycle.exists(tag)) begin
      fail($sformatf("%s: no descriptor read for tag %0h", command, tag));
      return 1'b0;
    end
    track = head_tracks[tag];
    data  = longint'(entry_data_cycle[tag]);
    info($sformatf(
         "tag %0h read data at edge %0d, frame at the stream head from edge %0d, %0d edges after the frame before, last beat taken at %0d",
         tag,
         data,
         track.reach,
         track.idle,
         track.last
         ));
    if (track.reach < 0) begin
      fail($sformatf("%s: the frame of tag %0h never reached the stream head", command, tag));
      return 1'b0;
    end
    if (track.idle < HEAD_IDLE) begin
      fail($sformatf(
           "%s: the frame of tag %0h was offered %0d edges after the frame before, fewer than %0d",
           command,
           tag,
           track.idle,
           HEAD_IDLE
           ));
      return 1'b0;
    end
    if (entry_held[tag] != "") begin
      fail($sformatf(
           "%s: the descriptor of tag %0h may not be taken at edge %0d, %s",
           command,
           tag,
           data + 1,
           entry_held[tag]
           ));
      return 1'b0;
    end
    if (frame_timeout == 0 || longint'(timeout_written) + 8 >= data) begin
      fail($sformatf(
           "%s: FRAME_TIMEOUT is 0 or was written from 8 edges before the read data beat of tag %0h",
           command,
           tag
           ));
      return 1'b0;
    end
    return 1'b1;
  endfunction

  // The job's timer ran out before its frame reached the head, and its
  // record was still held back by a full completion ring there
  function automatic void check_late_head(input logic [31:0] tag);
    head_track_t track;
    longint      data;
    longint      record;
    int          index;
    if (!tracked_head("head_after_timeout", tag, track, data)) return;
    index  = find_tag(tag);
    record = index >= 0 ? exps[index].rec_cycle : -1;
    if (record >= 0 && record <= track.reach) begin
      fail($sformatf(
           "head_after_timeout: the record of tag %0h was written at edge %0d, before its frame reached the stream head at edge %0d",
           tag,
           record,
           track.reach
           ));
    end else if (track.expired < 0) begin
      fail($sformatf(
           "head_after_timeout: the timer of tag %0h had not run out when its frame reached the stream head at edge %0d",
           tag,
           track.reach
           ));
    end else if (track.reach <= track.expired + TIMER_SLACK) begin
      fail($sformatf(
           "head_after_timeout: the frame of tag %0h reached the stream head at edge %0d, its timer runs out at edge %0d",
           tag,
           track.reach,
           track.expired + TIMER_SLACK
           ));
    end else if (!ring_full_at(track.reach)) begin
      fail($sformatf(
           "head_after_timeout: the completion ring was not full at edge %0d, when the frame of tag %0h reached the stream head",
           track.reach,
           tag
           ));
    end
  endfunction

  function automatic void check_end_head(input logic [31:0] tag, input int bound);
    head_track_t track;
    longint      data;
    if (!tracked_head("head_end_within", tag, track, data)) return;
    if (track.last < 0 || track.last > track.reach + longint'(bound)) begin
      fail($sformatf(
           "head_end_within: last beat of tag %0h taken at edge %0d, expected by edge %0d, %0d after the frame reached the stream head",
           tag,
           track.last,
           track.reach + longint'(bound),
           bound
           ));
    end
  endfunction

  // A timer of job other that ran through the wait of the frame at the head
  // would have run out at D + FRAME_TIMEOUT + 4, with D its read data beat
  function automatic void check_past_head(input logic [31:0] tag, input logic [31:0] other,
                                          input int margin);
    head_track_t track;
    longint      data;
    longint      other_data;
    longint      expiry;
    if (!tracked_head("head_wait_past", tag, track, data)) return;
    if (!entry_data_cycle.exists(other)) begin
      fail($sformatf("head_wait_past: no descriptor read for tag %0h", other));
      return;
    end
    other_data = longint'(entry_data_cycle[other]);
    if (entry_held[other] != "" || longint'(timeout_written) + 8 >= other_data) begin
      fail($sformatf(
           "head_wait_past: the descriptor of tag %0h may not be taken at the edge after its read data beat, or FRAME_TIMEOUT was written from 8 edges before it",
           other
           ));
      return;
    end
    expiry = other_data + longint'(frame_timeout) + 4;
    info($sformatf("tag %0h timer runs out at edge %0d when it runs throughout", other, expiry));
    if (track.reach >= expiry || track.last < expiry + longint'(margin)) begin
      fail($sformatf(
           "head_wait_past: the frame of tag %0h was at the stream head from edge %0d to its last beat at %0d, not from before edge %0d to %0d or after",
           tag,
           track.reach,
           track.last,
           expiry,
           expiry + longint'(margin)
           ));
    end
  endfunction

  // ===========================================================================
  // Result
  // ===========================================================================

  // The calling process stops here, because statements after $finish still run
  task automatic finish_test();
    if (errors == 0) begin
      $display("PASS %s", test_name);
      $finish;
    end else begin
      $display("FAIL %s: %s", test_name, first_error);
      $fatal(1, "%0d errors", errors);
    end
    forever @(posedge clk);
  endtask

  longint unsigned watchdog;
  string           current_command;
  int              stim_fd;
  int              line_no;

  always @(posedge clk) begin
    if (cycle > watchdog) begin
      fail($sformatf(
           "watchdog after %0d cycles in line %0d (%s), %s, %0d input beats queued%s",
           watchdog,
           line_no,
           current_command,
           missing_list(),
           src_beats.size(),
           s_axis_tvalid ? ", input stream waiting for ready" : ""
           ));
      finish_test();
    end
    if (errors >= MAX_ERRORS) begin
      $display("INFO stopping after %0d errors", errors);
      finish_test();
    end
  end

  // ===========================================================================
  // AXI4-Lite driver
  // ===========================================================================

  bit read_busy = 1'b0;
  bit reset_done;

  task automatic axil_write(input logic [15:0] addr, input logic [31:0] data,
                            output logic [1:0] resp, input logic [3:0] strobe = 4'hF);
    int          aw_wait;
    int          w_wait;
    bit          aw_done;
    bit          w_done;
    logic [ 2:0] prot;
    logic [31:0] base    [4];
    logic [15:0] size    [4];
    logic [15:0] head    [4];
    logic [15:0] tail    [4];
    logic [31:0] base_set[4];
    logic [15:0] size_set[4];
    logic [15:0] head_set[4];
    logic [15:0] tail_set[4];
    logic [31:0] hdr_old;

    // Address first, data first or both at once
    aw_wait = 0;
    w_wait  = 0;
    case ($urandom_range(
      3, 0
    ))
      2:       w_wait = $urandom_range(2, 1);
      3:       aw_wait = $urandom_range(2, 1);
      default: ;
    endcase
    aw_done = 1'b0;
    w_done  = 1'b0;
    prot    = 3'($urandom);
    while (!(aw_done && w_done)) begin
      if (!aw_done && aw_wait == 0) begin
        s_axil_awvalid <= 1'b1;
        s_axil_awaddr  <= addr;
        s_axil_awprot  <= prot;
      end
      if (!w_done && w_wait == 0) begin
        s_axil_wvalid <= 1'b1;
        s_axil_wdata  <= data;
        s_axil_wstrb  <= strobe;
      end
      @(posedge clk);
      if (s_axil_bvalid)
        fail($sformatf("AXI-Lite write response before address and data (%04h)", addr));
      if (s_axil_awvalid && s_axil_awready) begin
        aw_done = 1'b1;
        s_axil_awvalid <= 1'b0;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        w_done = 1'b1;
        s_axil_wvalid <= 1'b0;
      end
      if (aw_wait > 0) aw_wait--;
      if (w_wait > 0) w_wait--;
    end

    // Ring pointers follow the write once the block has taken it. If it is
    // refused, only the pointers that the write itself set go back, because
    // records and descriptor reads may move the others before the response.
    base    = ring_base;
    size    = ring_size;
    head    = ring_head;
    tail    = ring_tail;
    hdr_old = code_hdr[addr[13:10]];
    note_register_write(addr, data);
    base_set = ring_base;
    size_set = ring_size;
    head_set = ring_head;
    tail_set = ring_tail;

    // Response with random ready
    forever begin
      s_axil_bready <= chance(70);
      @(posedge clk);
      if (s_axil_bvalid && s_axil_bready) break;
    end
    resp = s_axil_bresp;
    s_axil_bready <= 1'b0;
    if (resp != 2'b00) begin
      if (addr >= 16'h4000 && addr[9:0] == 10'h000) code_hdr[addr[13:10]] = hdr_old;
      for (int r = 0; r < 4; r++) begin
        if (base_set[r] != base[r]) ring_base[r] = base[r];
        if (size_set[r] != size[r]) ring_size[r] = size[r];
        if (head_set[r] != head[r]) ring_head[r] = head[r];
        if (tail_set[r] != tail[r]) ring_tail[r] = tail[r];
      end
    end
  endtask

  task automatic axil_read(input logic [15:0] addr, output logic [31:0] data,
                           output logic [1:0] resp);
    while (read_busy) @(posedge clk);
    read_busy = 1'b1;
    s_axil_arvalid <= 1'b1;
    s_axil_araddr  <= addr;
    s_axil_arprot  <= 3'($urandom);
    forever begin
      @(posedge clk);
      if (s_axil_rvalid) fail($sformatf("AXI-Lite read data before the address (%04h)", addr));
      if (s_axil_arready) break;
    end
    s_axil_arvalid <= 1'b0;
    forever begin
      s_axil_rready <= chance(70);
      @(posedge clk);
      if (s_axil_rvalid && s_axil_rready) break;
    end
    data = s_axil_rdata;
    resp = s_axil_rresp;
    s_axil_rready <= 1'b0;
    read_busy = 1'b0;
  endtask

  // ===========================================================================
  // Record write lined up with a descriptor read error
  // ===========================================================================

  localparam int MEET_IDLE = 0;
  localparam int MEET_ARMED = 1;
  localparam int MEET_DONE = 2;
  localparam int MEET_WAIT = 64;

  int record_offset = -1;
  int meet_state = MEET_IDLE;

  // Called at an edge at which the held sink is offered the last beat of a
  // packet. The sink takes it two edges later, and the edge that raises the
  // AWVALID of its record is returned. The release goes in at falling edges,
  // because the sink draws its ready at the rising edge.
  task automatic release_packet(input int read_offset, output longint unsigned taken,
                                output longint unsigned raised, output bit ok);
    logic [7:0] tuser;
    int         records;
    tuser  = m_axis_tuser;
    taken  = cycle + 2;
    raised = 0;
    ok     = 1'b1;
    @(negedge clk);
    sink_force = 1;
    if (read_offset > 0) begin
      r_release_edge = taken + longint'(read_offset) - 1;
      r_release_set  = 1'b1;
    end
    @(posedge clk);
    @(negedge clk);
    sink_force = 0;
    @(posedge clk);
    records = records_seen;
    if (!(m_axis_tvalid && m_axis_tready && m_axis_tlast) || cycle != taken) begin
      fail($sformatf(
           "line %0d: last beat of packet %02h not taken at edge %0d", line_no, tuser, taken));
      ok = 1'b0;
    end
    if (m_axi_awvalid) begin
      fail($sformatf("line %0d: a record write is open at edge %0d", line_no, taken));
      ok = 1'b0;
    end
    for (int i = 0; i < MEET_WAIT && raised == 0; i++) begin
      @(posedge clk);
      if (m_axi_awvalid) raised = cycle - 1;
    end
    for (int i = 0; i < MEET_WAIT && records_seen == records; i++) @(posedge clk);
    if (raised == 0 || records_seen == records || last_record_tuser != tuser) begin
      fail($sformatf(
           "line %0d: no record for packet %02h raised after edge %0d (AWVALID at %0d, %0d records)",
           line_no,
           tuser,
           taken,
           raised,
           records_seen - records
           ));
      ok = 1'b0;
    end
    sink_force = -1;
  endtask

  // The sink is held until it is offered the last beat of a packet, and
  // the edge from that beat to the AWVALID of the record is measured
  task automatic calibrate_record();
    longint unsigned taken;
    longint unsigned raised;
    bit              ok;
    sink_force = 0;
    do @(posedge clk); while (!(m_axis_tvalid && m_axis_tlast));
    release_packet(0, taken, raised, ok);
    if (ok) begin
      record_offset = int'(raised - taken);
      info($sformatf(
           "record AWVALID raised at edge %0d, %0d edges after the last beat was taken at edge %0d",
           raised,
           record_offset,
           taken
           ));
    end
  endtask

  // Armed by meet_read_error. The next descriptor read armed to fail is held
  // until the sink is offered the last beat of a packet, and its data beat
  // is then answered so that it is taken at the edge that raises the AWVALID
  // of that packet's record.
  task automatic meet_read();
    longint unsigned taken;
    longint unsigned raised;
    longint unsigned planned;
    int              answered;
    bit              ok;
    answered = read_errors_answered;
    release_packet(record_offset, taken, raised, ok);
    planned = taken + longint'(record_offset);
    for (int i = 0; i < MEET_WAIT && read_errors_answered == answered; i++) @(posedge clk);
    meet_state = MEET_DONE;
    if (!ok) return;
    if (read_errors_answered == answered) begin
      fail($sformatf("meet_read_error: no descriptor read error taken after edge %0d", taken));
      return;
    end
    info($sformatf(
         "last output beat taken at edge %0d, record AWVALID raised at edge %0d, read error taken at edge %0d",
         taken,
         raised,
         last_read_error_edge
         ));
    if (raised != planned || last_read_error_edge != planned) begin
      fail($sformatf(
           "meet_read_error: record AWVALID raised at edge %0d and read error taken at edge %0d, both planned at %0d",
           raised,
           last_read_error_edge,
           planned
           ));
    end
  endtask

  initial begin
    forever begin
      @(posedge clk);
      if (meet_state == MEET_ARMED && rst_n && m_axis_tvalid && m_axis_tlast && read_err_due) begin
        meet_read();
      end
    end
  end

  // ===========================================================================
  // Completion probe
  // ===========================================================================

  localparam int PROBE_OTHERS = 13;
  localparam logic [15:0] PROBE_REGS[PROBE_OTHERS+1] = '{
    16'h007C,
    REG_IRQ_STATUS,
    REG_CNT_FRAMES,
    REG_CNT_ITERS,
    REG_CNT_ERRORS,
    REG_ERR_INFO,
    REG_CNT_LAT_MAX,
    REG_STATUS,
    REG_FATAL_INFO,
    REG_CNT_FAILS,
    REG_CNT_STOP_STALL,
    REG_CNT_STOP_THRESHOLD,
    REG_CNT_STOP_FROZEN,
    REG_HARQ_STATUS
  };

  // A record whose write will be refused is probed on the halt registers
  localparam logic [15:0] HALT_REGS[3] = '{REG_STATUS, REG_FATAL_INFO, REG_IRQ_STATUS};

  int probe_turn = 0;
  int halt_turn = 0;

  // Reads with RREADY held high, so that reads follow at a fixed period
  task automatic probe_read(input logic [15:0] addr, output longint unsigned raised, output bit ok);
    s_axil_arvalid <= 1'b1;
    s_axil_araddr  <= addr;
    s_axil_arprot  <= '0;
    do @(posedge clk); while (rst_n && !s_axil_arready);
    s_axil_arvalid <= 1'b0;

    // RREADY rises a cycle after the previous read's fell, because Verilator
    // keeps the first of two nonblocking writes in one time step from a task.
    s_axil_rready  <= 1'b1;
    do @(posedge clk); while (rst_n && !(s_axil_rvalid && s_axil_rready));
    s_axil_rready <= 1'b0;
    raised = cycle - 1;
    ok     = rst_n;
  endtask

  function automatic logic [15:0] probe_other(input int step);
    return PROBE_REGS[1+(probe_turn+step)%PROBE_OTHERS];
  endfunction

  // Edge at which the memory answers, so that the focus register is read at
  // the last edge before the change shows or at the first edge after
  function automatic longint unsigned release_edge(input longint unsigned first,
                                                   input longint unsigned second,
                                                   input bit show_new, output int steps);
    int period;
    period = int'(second - first);
    steps  = (period >= 5) ? 1 : (5 + period - 1) / period;
    return second + longint'(steps * period) - (show_new ? 4 : 3);
  endfunction

  // Reads around the write response of the next record. The memory answers
  // it so that the focus register is read at the last edge before the record
  // shows, or at the first edge after, in turn.
  task automatic probe_record();
    longint unsigned        first;
    longint unsigned        second;
    longint unsigned        raised;
    logic            [15:0] focus;
    bit                     show_new;
    bit                     ok;
    int                     answered;
    int                     steps;
    int                     turn;

    read_busy = 1'b1;
    answered  = records_answered;
    if (error_armed(records_pending[0].addr)) begin
      focus    = HALT_REGS[halt_turn%3];
      show_new = (halt_turn + halt_turn / 3) % 2 == 1;
      halt_turn++;
    end else begin
      turn     = probe_turn / 2;
      focus    = probe_turn[0] ? PROBE_REGS[1+turn%PROBE_OTHERS] : PROBE_REGS[0];
      show_new = probe_turn[0] ? (turn + turn / PROBE_OTHERS) % 2 == 1 : probe_turn[1];
      probe_turn++;
    end

    probe_read(focus, first, ok);
    if (ok) probe_read(probe_other(1), second, ok);
    if (ok && records_answered == answered) begin
      b_release_edge   = release_edge(first, second, show_new, steps);
      b_release_record = b_presented + 1;
      for (int i = 1; ok && i <= steps; i++) begin
        probe_read(i == steps ? focus : probe_other(i + 1), raised, ok);
      end
    end
    for (int i = 0; ok && (records_answered == answered || cycle < last_answer_edge + 5); i++) begin
      probe_read(probe_other(i + 5), raised, ok);
    end
    read_busy = 1'b0;
  endtask

  // Halt registers around a descriptor read armed to fail, lined up with its
  // read data beat as for a record
  task automatic probe_read_error();
    longint unsigned        first;
    longint unsigned        second;
    longint unsigned        raised;
    logic            [15:0] focus;
    bit                     show_new;
    bit                     ok;
    int                     answered;
    int                     steps;

    read_busy = 1'b1;
    answered  = read_errors_answered;
    focus     = HALT_REGS[halt_turn%3];
    show_new  = (halt_turn + halt_turn / 3) % 2 == 1;
    halt_turn++;

    probe_read(focus, first, ok);
    if (ok) probe_read(HALT_REGS[halt_turn%3], second, ok);
    if (ok && read_errors_answered == answered && read_err_waiting) begin
      r_release_edge = release_edge(first, second, show_new, steps);
      r_release_set  = 1'b1;
      for (int i = 1; ok && i <= steps; i++) begin
        probe_read(i == steps ? focus : HALT_REGS[(halt_turn+i)%3], raised, ok);
      end
    end
    for (
      int i = 0; ok && (read_errors_answered == answered || cycle < last_read_error_edge + 5); i++
    ) begin
      probe_read(HALT_REGS[(halt_turn+i+1)%3], raised, ok);
    end
    read_busy = 1'b0;
  endtask

  // HARQ_STATUS after each frame, for the reload cover point
  task automatic probe_harq();
    longint unsigned raised;
    bit              ok;
    read_busy   = 1'b1;
    frame_ended = 1'b0;
    repeat (2) @(posedge clk);
    probe_read(REG_HARQ_STATUS, raised, ok);
    read_busy = 1'b0;
  endtask

  initial begin
    forever begin
      @(posedge clk);
      if (rst_n && reset_done && !read_busy && records_pending.size() > 0) probe_record();
      else if (rst_n && reset_done && !read_busy && read_err_waiting && meet_state != MEET_ARMED)
        probe_read_error();
      else if (rst_n && reset_done && !read_busy && frame_ended) probe_harq();
    end
  end

  // ===========================================================================
  // Register writes lined up with a completion
  // ===========================================================================

  logic [1:0] cond_resp;
  int         cond_okay;
  int         cond_slverr;
  int         meet_lo;
  int         meet_hi;

  // Address and data offered together with BREADY high, so that a write
  // driven at a given edge always lands the same number of edges later
  task automatic drive_write(input logic [15:0] addr, input logic [31:0] data,
                             output longint unsigned taken, output logic [1:0] resp);
    bit          aw_done;
    bit          w_done;
    logic [31:0] hdr_old;
    s_axil_awvalid <= 1'b1;
    s_axil_awaddr  <= addr;
    s_axil_awprot  <= '0;
    s_axil_wvalid  <= 1'b1;
    s_axil_wdata   <= data;
    s_axil_wstrb   <= 4'hF;
    aw_done = 1'b0;
    w_done  = 1'b0;
    while (!(aw_done && w_done)) begin
      @(posedge clk);
      if (s_axil_awready) begin
        aw_done = 1'b1;
        s_axil_awvalid <= 1'b0;
      end
      if (s_axil_wready) begin
        w_done = 1'b1;
        s_axil_wvalid <= 1'b0;
      end
    end
    taken   = cycle;
    hdr_old = code_hdr[addr[13:10]];
    note_register_write(addr, data);
    s_axil_bready <= 1'b1;
    do @(posedge clk); while (!(s_axil_bvalid && s_axil_bready));
    resp = s_axil_bresp;
    s_axil_bready <= 1'b0;
    if (resp != 2'b00 && addr >= 16'h4000 && addr[9:0] == 10'h000) code_hdr[addr[13:10]] = hdr_old;
  endtask

  // Hold the write response of the next record until released
  task automatic hold_next_record();
    while (read_busy) @(posedge clk);
    read_busy        = 1'b1;
    b_release_record = b_presented + 1;
    b_release_edge   = '1;
  endtask

  // Edge at which a write driven at edge 0 changes the register: from the
  // fall of irq_o for IRQ_STATUS, else from reads around the write.
  task automatic calibrate_write(input logic [15:0] addr, input logic [31:0] data, input int phase);
    longint unsigned        driven;
    longint unsigned        taken;
    longint unsigned        raised;
    longint unsigned        last_old;
    longint unsigned        first_new;
    logic            [31:0] value;
    logic            [ 1:0] resp;
    bit                     ok;
    int                     lo;
    int                     hi;

    while (read_busy) @(posedge clk);
    read_busy = 1'b1;
    if (addr == REG_IRQ_STATUS) begin
      if (irq !== 1'b1)
        fail($sformatf("line %0d: irq_o low before the calibration write", line_no));
      @(posedge clk);
      driven = cycle;
      fork
        drive_write(addr, data, taken, resp);
        begin
          first_new = 0;
          for (int i = 0; i < 64 && first_new == 0; i++) begin
            @(posedge clk);
            if (irq === 1'b0) first_new = cycle;
          end
        end
      join
      if (first_new == 0) fail($sformatf("line %0d: irq_o did not fall after the clear", line_no));
      lo = int'(first_new - 2 - driven);
      hi = lo;
    end else begin
      last_old  = 0;
      first_new = 0;
      probe_read(addr, raised, ok);
      driven = cycle + longint'(phase);
      fork
        begin
          repeat (phase) @(posedge clk);
          drive_write(addr, data, taken, resp);
        end
        for (int i = 0; i < 12; i++) begin
          probe_read(addr, raised, ok);
          if (s_axil_rdata != 0) last_old = raised;
          else if (first_new == 0) first_new = raised;
        end
      join
      if (last_old < driven || first_new <= last_old) begin
        fail($sformatf(
             "line %0d: calibration reads of %04h did not see it clear (last old %0d, first new %0d, driven %0d)",
             line_no,
             addr,
             last_old,
             first_new,
             driven
             ));
      end
      lo = int'(last_old - driven);
      hi = int'(first_new - 1 - driven);
    end
    if (resp != 2'b00) fail($sformatf("line %0d: calibration write answered %0d", line_no, resp));
    meet_lo = (lo > meet_lo) ? lo : meet_lo;
    meet_hi = (hi < meet_hi) ? hi : meet_hi;
    info($sformatf(
         "write to %04h changes it %0d to %0d edges after it is driven, now %0d to %0d",
         addr,
         lo,
         hi,
         meet_lo,
         meet_hi
         ));
    read_busy = 1'b0;
  endtask

  // The held record shows at edge T + 2; the write is driven so that it
  // changes the register at that same edge.
  task automatic meet_write(input logic [15:0] addr, input logic [31:0] data);
    longint unsigned       answer;
    longint unsigned       driven;
    longint unsigned       taken;
    logic            [1:0] resp;
    int                    answered;

    if (meet_lo != meet_hi) begin
      fail($sformatf(
           "line %0d: write to %04h not lined up, its latency is %0d to %0d edges",
           line_no,
           addr,
           meet_lo,
           meet_hi
           ));
    end
    while (records_pending.size() == 0) @(posedge clk);
    repeat (8) @(posedge clk);
    answered       = records_answered;
    answer         = cycle + longint'(meet_lo) + 4;
    driven         = answer + 2 - longint'(meet_lo);
    b_release_edge = answer - 1;
    while (cycle < driven) @(posedge clk);
    drive_write(addr, data, taken, resp);
    while (records_answered == answered) @(posedge clk);
    if (last_answer_edge != answer) begin
      fail($sformatf(
           "line %0d: record answered at edge %0d, planned %0d, so the write did not meet it",
           line_no,
           last_answer_edge,
           answer
           ));
    end
    info($sformatf(
         "write to %04h driven at edge %0d meets the record answered at edge %0d",
         addr,
         driven,
         last_answer_edge
         ));
    read_busy = 1'b0;
  endtask

  // ===========================================================================
  // Reset
  // ===========================================================================

  localparam int FIRST_TRANSFER_EDGE = 5;
  localparam int FIRST_TRANSFER_WAIT = 32;

  // Edge n after rst_n rises is the one at which cycle reads release_cycle + n
  longint unsigned release_cycle = 0;

  task automatic apply_reset(input int cycles);
    @(posedge clk);
    rst_n <= 1'b0;
    read_busy = 1'b0;
    s_axil_awvalid <= 1'b0;
    s_axil_wvalid  <= 1'b0;
    s_axil_bready  <= 1'b0;
    s_axil_arvalid <= 1'b0;
    s_axil_rready  <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
    release_cycle = cycle;
    reset_done    = 1'b1;
    rings_reset();
    order_reset();
    sink_force = -1;
    meet_state = MEET_IDLE;
  endtask

  // A write, a read and one input beat, each offered first at the fifth edge
  // after the reset ends. The write and the read are taken at that edge. The
  // frame reaches the stream head there, because the intake waits at the
  // head from the reset on, and its beat waits for the frame's answer.
  task automatic first_edge_access(input logic [15:0] write_addr, input logic [31:0] write_data,
                                   input logic [15:0] read_addr, input logic [31:0] read_data,
                                   input logic [31:0] read_mask, input beat_t beat);
    longint unsigned        offer_edge;
    longint unsigned        aw_edge;
    longint unsigned        w_edge;
    longint unsigned        ar_edge;
    longint unsigned        beat_edge;
    longint unsigned        b_edge;
    longint unsigned        r_edge;
    logic            [ 1:0] write_resp;
    logic            [ 1:0] read_resp;
    logic            [31:0] data;
    int                     gaps;

    // Directly behind a reset, whose release is still pending in this time
    // step, with an idle input stream
    if (!(reset_done && cycle == release_cycle)) begin
      fail($sformatf("line %0d: first_edge not directly after a reset", line_no));
      return;
    end
    if (src_beats.size() > 0 || s_axis_tvalid) begin
      fail($sformatf("line %0d: first_edge with input beats still queued", line_no));
      return;
    end
    read_busy  = 1'b1;
    offer_edge = release_cycle + FIRST_TRANSFER_EDGE;

    // The source takes the beat at the fourth edge and offers it from then
    // on. It goes in at the falling edge before, because a beat queued at the
    // rising edge itself races the source.
    while (cycle < offer_edge - 2) @(posedge clk);
    @(negedge clk);
    gaps         = gaps_percent;
    gaps_percent = 100;
    src_beats.push_back(beat);
    frames_queued++;

    // Valids driven behind the fourth edge
    @(posedge clk);
    if (s_axil_awvalid || s_axil_wvalid || s_axil_arvalid || s_axis_tvalid) begin
      fail($sformatf("line %0d: a valid is high before the fifth edge", line_no));
    end
    s_axil_awvalid <= 1'b1;
    s_axil_awaddr  <= write_addr;
    s_axil_awprot  <= '0;
    s_axil_wvalid  <= 1'b1;
    s_axil_wdata   <= write_data;
    s_axil_wstrb   <= 4'hF;
    s_axil_arvalid <= 1'b1;
    s_axil_araddr  <= read_addr;
    s_axil_arprot  <= '0;
    s_axil_bready  <= 1'b1;
    s_axil_rready  <= 1'b1;

    // Handshakes and responses
    aw_edge   = 0;
    w_edge    = 0;
    ar_edge   = 0;
    beat_edge = 0;
    b_edge    = 0;
    r_edge    = 0;
    for (int i = 0; i < FIRST_TRANSFER_WAIT && rst_n && (b_edge == 0 || r_edge == 0); i++) begin
      @(posedge clk);
      if (i == 0) begin
        gaps_percent = gaps;
        if (cycle != offer_edge) begin
          fail($sformatf(
               "line %0d: first_edge offered at edge %0d, planned %0d", line_no, cycle, offer_edge
               ));
        end
        if (!(s_axil_awvalid && s_axil_wvalid && s_axil_arvalid && s_axis_tvalid)) begin
          fail($sformatf(
               "line %0d: not every transfer offered at the fifth edge (aw %0d w %0d ar %0d tvalid %0d)",
               line_no,
               s_axil_awvalid,
               s_axil_wvalid,
               s_axil_arvalid,
               s_axis_tvalid
               ));
        end
      end
      if (s_axil_bvalid && b_edge == 0 && (aw_edge == 0 || w_edge == 0)) begin
        fail($sformatf("line %0d: write response before address and data", line_no));
      end
      if (s_axil_rvalid && r_edge == 0 && ar_edge == 0) begin
        fail($sformatf("line %0d: read data before the address", line_no));
      end
      if (aw_edge == 0 && s_axil_awvalid && s_axil_awready) begin
        aw_edge = cycle;
        s_axil_awvalid <= 1'b0;
      end
      if (w_edge == 0 && s_axil_wvalid && s_axil_wready) begin
        w_edge = cycle;
        s_axil_wvalid <= 1'b0;
      end
      if (ar_edge == 0 && s_axil_arvalid && s_axil_arready) begin
        ar_edge = cycle;
        s_axil_arvalid <= 1'b0;
      end
      if (beat_edge == 0 && s_axis_tvalid && s_axis_tready) beat_edge = cycle;
      if (b_edge == 0 && s_axil_bvalid && s_axil_bready) begin
        b_edge     = cycle;
        write_resp = s_axil_bresp;
        s_axil_bready <= 1'b0;
      end
      if (r_edge == 0 && s_axil_rvalid && s_axil_rready) begin
        r_edge    = cycle;
        read_resp = s_axil_rresp;
        data      = s_axil_rdata;
        s_axil_rready <= 1'b0;
      end
    end
    gaps_percent = gaps;
    s_axil_awvalid <= 1'b0;
    s_axil_wvalid  <= 1'b0;
    s_axil_arvalid <= 1'b0;
    s_axil_bready  <= 1'b0;
    s_axil_rready  <= 1'b0;
    read_busy = 1'b0;
    if (aw_edge != 0 && w_edge != 0) note_register_write(write_addr, write_data);

    // The register transfers taken at the fifth edge and answered, and the
    // frame at the stream head from that edge with its beat not yet taken
    info($sformatf(
         "reset ended at edge %0d, transfers offered at %0d, taken at aw %0d w %0d ar %0d, beat taken at %0d (0 while it waits)",
         release_cycle,
         offer_edge,
         aw_edge,
         w_edge,
         ar_edge,
         beat_edge
         ));
    if (aw_edge != offer_edge || w_edge != offer_edge || ar_edge != offer_edge) begin
      fail($sformatf(
           "line %0d: transfers offered at the fifth edge after the reset (%0d) taken at aw %0d w %0d ar %0d",
           line_no,
           offer_edge,
           aw_edge,
           w_edge,
           ar_edge
           ));
    end
    if (beat_edge == offer_edge) begin
      fail($sformatf(
           "line %0d: input beat taken at the fifth edge after the reset (%0d), at which its frame only reaches the stream head",
           line_no,
           offer_edge
           ));
    end
    if (port_frames.size() != 1 || port_frames[0].head_lo != longint'(offer_edge) ||
        port_frames[0].head_hi != longint'(offer_edge)) begin
      fail($sformatf(
           "testbench: the frame offered at the fifth edge after the reset (%0d) is not placed at the stream head there",
           offer_edge
           ));
    end
    if (b_edge == 0 || r_edge == 0) begin
      fail($sformatf(
           "line %0d: no write or read response within %0d cycles (write %0d read %0d)",
           line_no,
           FIRST_TRANSFER_WAIT,
           b_edge,
           r_edge
           ));
      return;
    end
    if (write_resp != 2'b00) begin
      fail($sformatf(
           "line %0d: write %04h = %08h at the fifth edge answered %0d",
           line_no,
           write_addr,
           write_data,
           write_resp
           ));
    end
    if (read_resp != 2'b00 || (data & read_mask) != read_data) begin
      fail($sformatf(
           "line %0d: read %04h at the fifth edge gave %08h resp %0d, expected %08h mask %08h",
           line_no,
           read_addr,
           data,
           read_resp,
           read_data,
           read_mask
           ));
    end
  endtask

  // ===========================================================================
  // Test case
  // ===========================================================================

  string stim_path;

  // Next line that holds a command or data, empty at the end of the file
  function automatic string next_line();
    string text;
    string word;
    while (!$feof(
      stim_fd
    )) begin
      text = "";
      if ($fgets(text, stim_fd) == 0) break;
      line_no++;
      word = "";
      if ($sscanf(text, "%s", word) < 1 || word.len() == 0) continue;
      if (word.substr(0, 0) == "#") continue;
      return text;
    end
    return "";
  endfunction

  function automatic string base_name(input string path);
    int start;
    int stop;
    start = 0;
    stop  = path.len();
    for (int i = 0; i < path.len(); i++) begin
      if (path.substr(i, i) == "/") start = i + 1;
    end
    for (int i = path.len() - 1; i > start; i--) begin
      if (path.substr(i, i) == ".") begin
        stop = i;
        break;
      end
    end
    return path.substr(start, stop - 1);
  endfunction

  function automatic void bad_line(input string text);
    fail($sformatf("line %0d malformed: %s", line_no, text));
  endfunction

  // Measurements are taken at the end of the test
  logic  [31:0] measure_tag       [$];
  string        measure_label     [$];
  logic  [31:0] tput_first        [$];
  logic  [31:0] tput_last         [$];
  string        tput_label        [$];
  int           tput_bound        [$];
  logic  [31:0] diff_first        [$];
  logic  [31:0] diff_last         [$];
  int           diff_divisor      [$];
  string        diff_label        [$];
  int           diff_bound        [$];
  logic  [31:0] bound_tag         [$];
  int           bound_cycles      [$];
  logic  [31:0] hold_tag          [$];
  int           hold_cycles       [$];
  logic  [31:0] load_tag          [$];
  int           load_count        [$];
  int           load_beside       [$];
  string        wait_label        [$];
  logic  [31:0] wait_tag          [$];
  logic  [31:0] wait_busy         [$];
  int           wait_bound        [$];
  logic  [ 7:0] adjacent_prev     [$];
  logic  [ 7:0] adjacent_next     [$];
  logic  [31:0] enc_tag           [$];
  string        enc_label         [$];
  int           enc_bound         [$];
  logic  [31:0] pairs_first       [$];
  logic  [31:0] pairs_last        [$];
  string        pairs_label       [$];
  int           pairs_bound       [$];
  logic  [31:0] after_first       [$];
  logic  [31:0] after_next        [$];
  int           after_checked = 0;
  int           drops_expected;

  // The port count runs from the edge that takes the last input beat to the
  // edge that takes the last output beat. The record marks the end one cycle
  // after that edge, so its field is one more.
  function automatic void check_latency_bound(input logic [31:0] tag, input int bound);
    int index;
    index = find_tag(tag);
    if (index < 0 || !exps[index].pkt_seen || exps[index].latency < 0 || !exps[index].rec_seen) begin
      fail($sformatf("latency_bound: no frame, packet and record for tag %0h", tag));
      return;
    end
    info($sformatf(
         "tag %0h latency %0d cycles from the last input beat to the last output beat, record field %0d, bound %0d",
         tag,
         exps[index].latency,
         exps[index].rec_latency,
         bound
         ));
    if (exps[index].latency > bound) begin
      fail($sformatf(
           "tag %0h latency %0d cycles from the last input beat to the last output beat, bound %0d",
           tag,
           exps[index].latency,
           bound
           ));
    end
  endfunction

  function automatic void check_hold(input logic [31:0] tag, input int cycles);
    int index;
    index = find_tag(tag);
    if (index < 0 || !exps[index].pkt_seen || exps[index].latency < 0) begin
      fail($sformatf("expect_hold: no frame and packet for tag %0h", tag));
      return;
    end
    info($sformatf(
         "tag %0h last input beat held %0d cycles before the edge that took it and %0d after",
         tag,
         exps[index].held_before,
         exps[index].held_after
         ));
    if (exps[index].held_before + exps[index].held_after < cycles) begin
      fail($sformatf(
           "tag %0h last input beat held %0d + %0d cycles, expected at least %0d",
           tag,
           exps[index].held_before,
           exps[index].held_after,
           cycles
           ));
    end
  endfunction

  function automatic void check_loads(input logic [31:0] tag, input int count, input int beside);
    int seen;
    int next_to;
    seen    = loads_seen.exists(tag) ? loads_seen[tag] : 0;
    next_to = loads_beside.exists(tag) ? loads_beside[tag] : 0;
    info($sformatf("tag %0h: %0d process loads, %0d beside a decode", tag, seen, next_to));
    if (seen != count) begin
      fail($sformatf(
           "expect_load: tag %0h loaded from its HARQ process %0d times, expected %0d",
           tag,
           seen,
           count
           ));
    end else if (next_to < beside) begin
      fail($sformatf(
           "expect_load: tag %0h loaded %0d times while the other context decoded, expected %0d",
           tag,
           next_to,
           beside
           ));
    end
  endfunction

  // The wait runs from the edge that takes the job's last input beat, where
  // its job becomes ready in its process, to the edge at which the scheduler
  // takes its decode command. The busy job must decode at the first edge and
  // be the last decode taken before the job's own.
  function automatic void check_wait(input string label, input logic [31:0] tag,
                                     input logic [31:0] busy, input int bound);
    int              own;
    int              other;
    longint unsigned waited;
    own   = find_decode(tag);
    other = find_decode(busy);
    if (own < 0 || other < 0) begin
      fail($sformatf("urgent_wait %s: no decode start seen for tag %0h or %0h", label, tag, busy));
      return;
    end
    waited = decodes[own].start - decodes[own].frame_end;
    $display("MEASURE %s %0d", label, waited);
    info($sformatf(
         "tag %0h last input beat at %0d, decode at %0d, tag %0h decodes from %0d to %0d",
         tag,
         decodes[own].frame_end,
         decodes[own].start,
         busy,
         decodes[other].start,
         decodes[other].done
         ));
    if (decodes[other].start > decodes[own].frame_end ||
        (decodes[other].done != 0 && decodes[other].done <= decodes[own].frame_end)) begin
      fail(
        $sformatf(
        "urgent_wait %s: tag %0h not decoding at the last input beat of tag %0h", label, busy, tag
        ));
    end
    if (other != own - 1) begin
      fail($sformatf(
           "urgent_wait %s: %0d decodes taken between tag %0h and tag %0h",
           label,
           own - other - 1,
           busy,
           tag
           ));
    end
    if (waited > longint'(bound)) begin
      fail($sformatf(
           "urgent_wait %s: tag %0h waited %0d cycles from its last input beat, bound %0d",
           label,
           tag,
           waited,
           bound
           ));
    end
  endfunction

  // Every frame between the two jobs, taken from the end of one packet to the
  // end of the next in packet order, must fit the bound
  function automatic void check_tput_bound(input string label, input int first, input int last,
                                           input int bound);
    longint unsigned ends    [$];
    longint unsigned longest;
    longest = 0;
    for (int i = first; i <= last; i++) begin
      if (!exps[i].pkt_seen) begin
        fail($sformatf("measure_tput %s: no packet for tag %0h", label, exps[i].tag));
        return;
      end
      ends.push_back(exps[i].pkt_cycle);
    end
    ends.sort();
    for (int i = 1; i < ends.size(); i++) begin
      if (ends[i] - ends[i-1] > longest) longest = ends[i] - ends[i-1];
    end
    info($sformatf("%s: longest frame %0d cycles, bound %0d", label, longest, bound));
    if (longest > longint'(bound)) begin
      fail($sformatf(
           "%s: a frame took %0d cycles between packet ends, bound %0d", label, longest, bound));
    end
  endfunction

  // Each border is used once, so a pair named twice must have met twice
  function automatic void check_adjacent(input logic [7:0] prev, input logic [7:0] next);
    for (int i = 0; i < border_prev.size(); i++) begin
      if (border_prev[i] == prev && border_next[i] == next) begin
        border_prev.delete(i);
        border_next.delete(i);
        return;
      end
    end
    fail($sformatf(
         "adjacent: the first beat of frame %02h was not offered at the edge after the last beat of frame %02h",
         next,
         prev
         ));
  endfunction

  // A job is in flight at an edge from the edge at which its frame reaches
  // the stream head until its record. A job whose frame is not known counts
  // as in flight until its record, because its frame may have started
  // before the edge.
  function automatic bit in_flight(input int index, input longint edge_cycle);
    if (exps[index].rec_seen && exps[index].rec_cycle >= 0 &&
        exps[index].rec_cycle <= edge_cycle) begin
      return 1'b0;
    end
    return exps[index].in_head < 0 || exps[index].in_head < edge_cycle;
  endfunction

  // To the edge that takes the last output beat, from the edge at which the
  // frame reaches the stream head or from the third edge after the
  // descriptor's read data beat when that is later. The descriptor must have
  // met the conditions under which it is taken at the edge after that beat.
  // The job must be alone, so the intake waits at the head and the frame
  // reaches it at the first edge that samples its first beat valid. The
  // frame must be offered without gaps and the sink ready from that edge on.
  function automatic void check_enc_time(input string label, input logic [31:0] tag,
                                         input int bound);
    int     index;
    longint entry;
    longint start;
    longint taken;
    index = find_tag(tag);
    if (index < 0 || !exps[index].pkt_seen || exps[index].in_head < 0) begin
      fail($sformatf("measure_enc %s: no frame and packet for tag %0h", label, tag));
      return;
    end
    if (!entry_data_cycle.exists(tag)) begin
      fail($sformatf("measure_enc %s: no descriptor read for tag %0h", label, tag));
      return;
    end
    entry = longint'(entry_data_cycle[tag]) + 1;
    start = exps[index].in_head > entry + 2 ? exps[index].in_head : entry + 2;
    taken = longint'(exps[index].pkt_cycle) - start;
    $display("MEASURE %s %0d bound %0d", label, taken, bound);
    info($sformatf(
         "%s: tag %0h descriptor taken at %0d, frame at the stream head at %0d, first input beat at %0d, last output beat at %0d",
         label,
         tag,
         entry,
         exps[index].in_head,
         exps[index].in_cycle,
         exps[index].pkt_cycle
         ));

    // Condition of the count
    if (entry_held[tag] != "") begin
      fail($sformatf(
           "measure_enc %s: the descriptor of tag %0h may not be taken at edge %0d, %s",
           label,
           tag,
           entry,
           entry_held[tag]
           ));
    end
    foreach (exps[i]) begin
      if (i != index && in_flight(i, exps[index].in_head)) begin
        fail($sformatf(
             "measure_enc %s: tag %0h in flight when the frame of tag %0h reaches the stream head (edge %0d)",
             label,
             exps[i].tag,
             tag,
             exps[index].in_head
             ));
      end
    end
    if (exps[index].in_gaps > 0) begin
      fail($sformatf(
           "measure_enc %s: the frame of tag %0h has %0d edges without a beat offered",
           label,
           tag,
           exps[index].in_gaps
           ));
    end
    if (longint'(exps[index].pkt_sink_low) > exps[index].in_head) begin
      fail($sformatf(
           "measure_enc %s: sink not ready at edge %0d, inside the count of tag %0h",
           label,
           exps[index].pkt_sink_low,
           tag
           ));
    end

    if (taken > longint'(bound)) begin
      fail($sformatf(
           "measure_enc %s: tag %0h took %0d cycles from edge %0d to its last output beat, bound %0d",
           label,
           tag,
           taken,
           start,
           bound
           ));
    end
  endfunction

  // Consecutive jobs from a to b, each packet the next on the stream. Each
  // frame after the first must be waiting at the stream head when the packet
  // before it ends, its first beat offered before that edge, and both
  // streams must be ready from the edge at which the earlier frame reaches
  // the stream head on.
  function automatic void check_enc_pairs(input string label, input logic [31:0] first_tag,
                                          input logic [31:0] last_tag, input int bound);
    int     first;
    int     last;
    longint apart;
    longint longest;
    first = find_tag(first_tag);
    last  = find_tag(last_tag);
    if (first < 0 || last <= first) begin
      fail(
        $sformatf(
        "measure_enc_pairs %s: tags %0h and %0h not two jobs in order", label, first_tag, last_tag
        ));
      return;
    end
    for (int i = first; i <= last; i++) begin
      if (!exps[i].pkt_seen || exps[i].in_head < 0) begin
        fail($sformatf("measure_enc_pairs %s: no frame and packet for tag %0h", label, exps[i].tag
             ));
        return;
      end
    end

    longest = 0;
    for (int i = first + 1; i <= last; i++) begin
      apart = longint'(exps[i].pkt_cycle) - longint'(exps[i-1].pkt_cycle);
      if (apart > longest) longest = apart;
      info($sformatf(
           "%s: tag %0h first beat offered at %0d and taken at %0d, last output beat at %0d, %0d cycles after tag %0h",
           label,
           exps[i].tag,
           exps[i].in_offer_cycle,
           exps[i].in_cycle,
           exps[i].pkt_cycle,
           apart,
           exps[i-1].tag
           ));

      // Condition of the pair
      if (exps[i].pkt_index != exps[i-1].pkt_index + 1) begin
        fail($sformatf(
             "measure_enc_pairs %s: the packet of tag %0h is not the next after that of tag %0h",
             label,
             exps[i].tag,
             exps[i-1].tag
             ));
      end
      if (exps[i].in_offer_cycle >= longint'(exps[i-1].pkt_cycle)) begin
        fail($sformatf(
             "measure_enc_pairs %s: first beat of tag %0h offered from edge %0d, not waiting at edge %0d that took the last output beat of tag %0h",
             label,
             exps[i].tag,
             exps[i].in_offer_cycle,
             exps[i-1].pkt_cycle,
             exps[i-1].tag
             ));
      end
      if (exps[i].in_gaps > 0 || exps[i-1].in_gaps > 0) begin
        fail($sformatf(
             "measure_enc_pairs %s: the frames of tags %0h and %0h have %0d and %0d edges without a beat offered",
             label,
             exps[i-1].tag,
             exps[i].tag,
             exps[i-1].in_gaps,
             exps[i].in_gaps
             ));
      end
      if (longint'(exps[i].pkt_sink_low) > exps[i-1].in_head) begin
        fail($sformatf(
             "measure_enc_pairs %s: sink not ready at edge %0d, between the edge at which the frame of tag %0h reaches the stream head and the last output beat of tag %0h",
             label,
             exps[i].pkt_sink_low,
             exps[i-1].tag,
             exps[i].tag
             ));
      end
    end

    $display("MEASURE %s %0d bound %0d", label, longest, bound);
    if (longest > longint'(bound)) begin
      fail($sformatf(
           "measure_enc_pairs %s: packet ends %0d cycles apart, bound %0d", label, longest, bound));
    end
  endfunction

  // No beat of a frame is taken before the block answers it, so an encode
  // frame that waits for the encoder has its first beat taken after the
  // packet before it ends
  function automatic void check_after(input logic [31:0] first, input logic [31:0] next);
    int a;
    int b;
    a = find_tag(first);
    b = find_tag(next);
    if (a < 0 || b < 0 || !exps[a].pkt_seen || !exps[b].pkt_seen || exps[b].in_cycle < 0) begin
      fail($sformatf("frame_after: no packets and frame for tags %0h and %0h", first, next));
    end else if (exps[b].in_cycle <= longint'(exps[a].pkt_cycle)) begin
      fail($sformatf(
           "frame_after: first beat of tag %0h taken at edge %0d, the last output beat of tag %0h at edge %0d",
           next,
           exps[b].in_cycle,
           first,
           exps[a].pkt_cycle
           ));
    end else begin
      after_checked++;
      info($sformatf(
           "tag %0h first beat %0d edges after the last output beat of tag %0h",
           next,
           exps[b].in_cycle - longint'(exps[a].pkt_cycle),
           first
           ));
    end
  endfunction

  // ===========================================================================
  // Frames waiting at the stream head
  // ===========================================================================

  logic   [31:0] head_wait_tag    [$];
  int            head_wait_margin [$];
  logic   [31:0] end_within_tag   [$];
  int            end_within_bound [$];
  int            end_within_mark  [$];
  int            end_within_count [$];
  longint        end_within_given [$];
  longint        end_within_anchor[$];

  // Write response of the k-th record answered after each frame_end_within
  always @(posedge clk) begin
    foreach (end_within_mark[i]) begin
      if (end_within_anchor[i] == -1 &&
          records_answered >= end_within_mark[i] + end_within_count[i]) begin
        if (records_answered == end_within_mark[i] + end_within_count[i]) begin
          end_within_anchor[i] = longint'(last_answer_edge);
        end else begin
          end_within_anchor[i] = -2;
        end
      end
    end
  end

  // Frame of a job, answered by the end of the test
  function automatic int head_frame(input string command, input logic [31:0] tag,
                                    output longint data);
    int frame;
    data = -1;
    if (!jobs_by_tag.exists(tag) || !entry_data_cycle.exists(tag)) begin
      fail($sformatf("%s: no descriptor read for tag %0h", command, tag));
      return -1;
    end
    data  = longint'(entry_data_cycle[tag]);
    frame = job_frame(jobs_by_tag[tag], data);
    if (frame < 0 || port_frames[frame].first < 0) begin
      fail($sformatf("%s: no frame answered for tag %0h", command, tag));
      return -1;
    end
    return frame;
  endfunction

  // The timer of a job taken at the edge after its read data beat D reaches
  // the frame timeout at D + FRAME_TIMEOUT + 4 when it runs throughout
  function automatic void check_head_wait(input logic [31:0] tag, input int margin);
    longint data;
    longint expiry;
    longint head;
    longint first;
    int     frame;
    frame = head_frame("head_wait", tag, data);
    if (frame < 0) return;
    if (entry_held[tag] != "") begin
      fail($sformatf(
           "head_wait: the descriptor of tag %0h may not be taken at edge %0d, %s",
           tag,
           data + 1,
           entry_held[tag]
           ));
      return;
    end
    if (frame_timeout == 0 || longint'(timeout_written) + 8 >= data) begin
      fail($sformatf(
           "head_wait: FRAME_TIMEOUT is 0 or was written from 8 edges before the read data beat of tag %0h",
           tag
           ));
      return;
    end
    head   = head_latest(frame);
    first  = beat_edge(frame, 1);
    expiry = data + longint'(frame_timeout) + 4;
    info($sformatf(
         "tag %0h read data at edge %0d, timer would expire at %0d, frame at the stream head by %0d, first beat taken at %0d",
         tag,
         data,
         expiry,
         head,
         first
         ));
    if (head > expiry || first < expiry + longint'(margin)) begin
      fail($sformatf(
           "head_wait: frame of tag %0h at the stream head from edge %0d with its first beat taken at %0d, not from edge %0d or before to %0d or after",
           tag,
           head,
           first,
           expiry,
           expiry + longint'(margin)
           ));
    end
  endfunction

  function automatic void check_end_within(input logic [31:0] tag, input int count, input int bound,
                                           input longint given, input longint anchor);
    longint data;
    longint last;
    int     frame;
    frame = head_frame("frame_end_within", tag, data);
    if (frame < 0) return;
    if (!port_frames[frame].ended) begin
      fail($sformatf("frame_end_within: the frame of tag %0h has not ended", tag));
      return;
    end
    last = beat_edge(frame, port_frames[frame].beats);
    info($sformatf(
         "tag %0h last frame beat taken at edge %0d, command at %0d, record %0d after it answered at %0d, bound %0d",
         tag,
         last,
         given,
         count,
         anchor,
         bound
         ));
    if (anchor == -1) begin
      fail($sformatf(
           "frame_end_within: fewer than %0d records answered after the command at edge %0d",
           count,
           given
           ));
    end else if (anchor < 0) begin
      fail($sformatf(
           "frame_end_within: several records answered in one step after the command at edge %0d",
           given
           ));
    end else if (last <= given || last > anchor + longint'(bound)) begin
      fail($sformatf(
           "frame_end_within: last beat of tag %0h taken at edge %0d, expected after edge %0d and by %0d",
           tag,
           last,
           given,
           anchor + longint'(bound)
           ));
    end
  endfunction

  task automatic end_of_test();
    logic [31:0] data;
    logic [ 1:0] resp;

    while (!(src_beats.size() == 0 && !s_axis_tvalid && all_done())) @(posedge clk);
    repeat (END_GRACE) @(posedge clk);
    foreach (exps[i]) begin
      if (exps[i].nbeats > 0 && !exps[i].pkt_seen) begin
        fail($sformatf("no output packet for tag %0h", exps[i].tag));
      end
    end

    if (drops_expected >= 0) begin
      axil_read(REG_CNT_DROPS, data, resp);
      if (resp != 2'b00 || data != drops_expected) begin
        fail($sformatf("CNT_DROPS %0d (resp %0d), expected %0d", data, resp, drops_expected));
      end
    end

    foreach (measure_tag[i]) begin
      int index;
      index = find_tag(measure_tag[i]);
      if (index < 0 || !exps[index].pkt_seen || exps[index].latency < 0) begin
        fail($sformatf(
             "measure %s: no frame and packet for tag %0h", measure_label[i], measure_tag[i]));
      end else begin
        $display("MEASURE %s %0d", measure_label[i], exps[index].latency);
      end
    end
    foreach (tput_first[i]) begin
      int first;
      int last;
      first = find_tag(tput_first[i]);
      last  = find_tag(tput_last[i]);
      if (first < 0 || last <= first || !exps[first].pkt_seen || !exps[last].pkt_seen) begin
        fail($sformatf(
             "measure_tput %s: tags %0h and %0h not two delivered jobs in order",
             tput_label[i],
             tput_first[i],
             tput_last[i]
             ));
      end else begin
        $display("MEASURE %s %0.1f", tput_label[i],
                 real'(exps[last].pkt_cycle - exps[first].pkt_cycle) / real'(last - first));
        if (tput_bound[i] > 0) check_tput_bound(tput_label[i], first, last, tput_bound[i]);
      end
    end
    foreach (diff_first[i]) begin
      int first;
      int last;
      first = find_tag(diff_first[i]);
      last  = find_tag(diff_last[i]);
      if (first < 0 || last < 0 || !exps[first].pkt_seen || !exps[last].pkt_seen ||
          exps[first].latency < 0 || exps[last].latency < 0) begin
        fail($sformatf(
             "measure_diff %s: no frame and packet for tags %0h and %0h",
             diff_label[i],
             diff_first[i],
             diff_last[i]
             ));
      end else begin
        real difference;
        difference = real'(exps[last].latency - exps[first].latency) / real'(diff_divisor[i]);
        $display("MEASURE %s %0.1f", diff_label[i], difference);
        if (diff_bound[i] > 0 && difference > real'(diff_bound[i])) begin
          fail($sformatf("%s: %0.1f cycles, bound %0d", diff_label[i], difference, diff_bound[i]));
        end
      end
    end
    foreach (bound_tag[i]) check_latency_bound(bound_tag[i], bound_cycles[i]);
    foreach (hold_tag[i]) check_hold(hold_tag[i], hold_cycles[i]);
    foreach (after_wait_tag[i]) begin
      check_after_wait(after_wait_tag[i], after_wait_job[i], after_wait_cycles[i]);
    end
    foreach (load_tag[i]) check_loads(load_tag[i], load_count[i], load_beside[i]);
    foreach (wait_tag[i]) check_wait(wait_label[i], wait_tag[i], wait_busy[i], wait_bound[i]);
    info($sformatf("%0d frames met the frame before at the border", border_prev.size()));
    foreach (adjacent_prev[i]) check_adjacent(adjacent_prev[i], adjacent_next[i]);
    foreach (enc_tag[i]) check_enc_time(enc_label[i], enc_tag[i], enc_bound[i]);
    foreach (pairs_first[i]) begin
      check_enc_pairs(pairs_label[i], pairs_first[i], pairs_last[i], pairs_bound[i]);
    end
    foreach (after_first[i]) check_after(after_first[i], after_next[i]);
    foreach (head_wait_tag[i]) check_head_wait(head_wait_tag[i], head_wait_margin[i]);
    foreach (end_within_tag[i]) begin
      check_end_within(end_within_tag[i], end_within_count[i], end_within_bound[i],
                       end_within_given[i], end_within_anchor[i]);
    end
    if (read_order_seen.size() < read_order_expected.size()) begin
      fail($sformatf(
           "fetch_order: %0d descriptor reads seen, %0d expected (rings read %s, expected %s)",
           read_order_seen.size(),
           read_order_expected.size(),
           ring_list(
             read_order_seen
           ),
           ring_list(
             read_order_expected
           )
           ));
    end
    if (meet_state == MEET_ARMED) begin
      fail("meet_read_error: the sink was never offered a last beat with a read error waiting");
    end
    info($sformatf(
         "%0d completions without output placed before their record, %0d held while the completion ring was full, behind a decode still waiting: %0d decode, %0d encode, %0d error",
         placed_count,
         held_count,
         behind_count[DONE_DECODE],
         behind_count[DONE_ENCODE],
         behind_count[DONE_ERROR]
         ));
    info($sformatf("%0d records checked against a frame at the stream head", head_checked));
    info($sformatf(
         "%0d first beats taken, %0d of them at an edge at which their frame could not yet be answered, %0d frames for no job checked against the frame timeout",
         heads_taken,
         heads_early,
         no_job_checked
         ));
    info($sformatf(
         "%0d last beats by E checked against the fill, %0d offered before the fill could end, %0d taken before it",
         fill_checked,
         fill_held,
         fill_early
         ));
    if (held_expected >= 0 && (held_count < held_expected ||
                               behind_count[DONE_DECODE] < behind_expected[DONE_DECODE] ||
                               behind_count[DONE_ENCODE] < behind_expected[DONE_ENCODE] ||
                               behind_count[DONE_ERROR] < behind_expected[DONE_ERROR])) begin
      fail($sformatf(
           "expect_held: %0d held, behind a decode %0d decode, %0d encode, %0d error, expected at least %0d, %0d, %0d, %0d",
           held_count,
           behind_count[DONE_DECODE],
           behind_count[DONE_ENCODE],
           behind_count[DONE_ERROR],
           held_expected,
           behind_expected[DONE_DECODE],
           behind_expected[DONE_ENCODE],
           behind_expected[DONE_ERROR]
           ));
    end
    if (after_first.size() > 0 && after_checked == 0) begin
      fail("frame_after: no frame was checked");
    end
    foreach (late_head_tag[i]) check_late_head(late_head_tag[i]);
    foreach (end_head_tag[i]) check_end_head(end_head_tag[i], end_head_bound[i]);
    foreach (past_head_tag[i]) begin
      check_past_head(past_head_tag[i], past_head_other[i], past_head_margin[i]);
    end
    info($sformatf(
         "%0d records, %0d packets, %0d frames sent, %0d descriptor reads",
         records_seen,
         packets_seen,
         frames_sent,
         mem_reads
         ));
    for (int i = 0; i < COVER_COUNT; i++) $display("COVER %s %0d", COVER_NAMES[i], cover_hits[i]);
    info($sformatf(
         "completion timing: %0d register reads checked, %0d on the edge a record shows or the one before",
         cpl_reads_checked,
         cpl_edge_reads
         ));
    finish_test();
  endtask

  // Lines up to the matching else or endif
  function automatic void skip_block();
    string text;
    string word;
    int    depth;
    depth = 0;
    forever begin
      text = next_line();
      if (text == "") return;
      void'($sscanf(text, "%s", word));
      if (word == "if_resp") depth++;
      else if (word == "endif" && depth == 0) return;
      else if (word == "endif") depth--;
      else if (word == "else" && depth == 0) return;
    end
  endfunction

  task automatic run_command(input string text);
    string        word;
    string        label;
    logic  [31:0] a;
    logic  [31:0] b;
    logic  [31:0] c;
    logic  [31:0] d;
    logic  [31:0] data;
    logic  [ 1:0] resp;
    int           n;
    int           count;

    void'($sscanf(text, "%s", word));
    current_command = word;
    if (!reset_done && word != "reset" && word != "only" && word != "watchdog") begin
      apply_reset(IMPLICIT_RESET);
    end

    case (word)
      "reset": begin
        if ($sscanf(text, "%s %d", word, n) != 2) bad_line(text);
        else apply_reset(n);
      end

      "first_edge": begin
        logic  [511:0] value;
        string         beat_text;
        beat_t         beat;
        logic  [ 31:0] tuser;
        if ($sscanf(text, "%s %h %h %h %h %h %h", word, a, b, c, d, data, tuser) != 7) begin
          bad_line(text);
        end else begin
          beat_text = next_line();
          if ($sscanf(beat_text, "%h %h", n, value) != 2) bad_line(beat_text);
          else begin
            beat.tuser     = tuser[7:0];
            beat.tlast     = n[0];
            beat.frame_end = 1'b1;
            beat.data      = value;
            first_edge_access(16'(a), b, 16'(c), d, data, beat);
          end
        end
      end

      "wr": begin
        if ($sscanf(text, "%s %h %h %h", word, a, b, c) != 4) bad_line(text);
        else begin
          axil_write(16'(a), b, resp);
          if (resp != c[1:0]) begin
            fail($sformatf(
                 "line %0d: write %04h = %08h answered %0d, expected %0d", line_no, a, b, resp, c));
          end
        end
      end

      "wrs": begin
        if ($sscanf(text, "%s %h %h %h %h", word, a, b, d, c) != 5) bad_line(text);
        else begin
          axil_write(16'(a), b, resp, d[3:0]);
          if (resp != c[1:0]) begin
            fail($sformatf(
                 "line %0d: write %04h = %08h strobes %01h answered %0d, expected %0d",
                 line_no,
                 a,
                 b,
                 d[3:0],
                 resp,
                 c
                 ));
          end
        end
      end

      "rd": begin
        if ($sscanf(text, "%s %h %h %h %h", word, a, b, c, d) != 5) bad_line(text);
        else begin
          axil_read(16'(a), data, resp);
          if (resp != d[1:0] || (data & c) != b) begin
            fail($sformatf(
                 "line %0d: read %04h gave %08h resp %0d, expected %08h mask %08h resp %0d",
                 line_no,
                 a,
                 data,
                 resp,
                 b,
                 c,
                 d
                 ));
          end
        end
      end

      "mem": begin
        logic [127:0] value;
        if ($sscanf(text, "%s %h %h", word, a, value) != 3) bad_line(text);
        else memory[a[31:4]] = value;
      end

      "frame": begin
        if ($sscanf(text, "%s %h %h", word, a, count) != 3) bad_line(text);
        else begin
          for (int i = 0; i < count; i++) begin
            string         beat_text;
            logic  [511:0] value;
            beat_t         beat;
            beat_text = next_line();
            if ($sscanf(beat_text, "%h %h", b, value) != 2) bad_line(beat_text);
            beat.tuser     = a[7:0];
            beat.tlast     = b[0];
            beat.frame_end = (i == count - 1);
            beat.data      = value;
            src_beats.push_back(beat);
          end
          frames_queued++;
        end
      end

      "expect": begin
        expect_t        entry;
        logic    [31:0] harq;
        logic    [31:0] slot;
        logic    [31:0] seq;
        logic    [31:0] rule;
        logic    [31:0] u_last;
        // A scan past the end of the line does not return the count of the
        // fields read, so the shorter forms are scanned again
        harq = 0;
        rule = 0;
        u_last = 0;
        n = $sscanf(
          text,
          "%s %h %h %h %h %h %h %h %h %h %h",
          word,
          a,
          b,
          c,
          d,
          slot,
          seq,
          count,
          harq,
          rule,
          u_last
        );
        if (n != 11) begin
          rule = 0;
          u_last = 0;
          n = $sscanf(text, "%s %h %h %h %h %h %h %h %h", word, a, b, c, d, slot, seq, count, harq);
        end
        if (n != 9 && n != 11) begin
          harq = 0;
          n    = $sscanf(text, "%s %h %h %h %h %h %h %h", word, a, b, c, d, slot, seq, count);
        end
        if (n != 8 && n != 9 && n != 11) bad_line(text);
        else begin
          if (find_tag(a) >= 0) fail($sformatf("line %0d: tag %0h expected twice", line_no, a));
          entry.tag            = a;
          entry.status         = b[7:0];
          entry.iters          = c[4:0];
          entry.unsat          = d[0];
          entry.harq_reset     = harq[0];
          entry.rule           = rule[1:0];
          entry.u_last         = u_last[9:0];
          entry.et_events      = '0;
          entry.slot           = slot[3:0];
          entry.seq            = seq[3:0];
          entry.nbeats         = count;
          entry.first_beat     = exp_beats.size();
          entry.rec_seen       = 1'b0;
          entry.pkt_seen       = 1'b0;
          entry.pkt_cycle      = 0;
          entry.pkt_index      = 0;
          entry.pkt_sink_low   = 0;
          entry.latency        = -1;
          entry.in_offer_cycle = -1;
          entry.in_head        = -1;
          entry.in_cycle       = -1;
          entry.in_gaps        = 0;
          entry.rec_latency    = -1;
          entry.rec_cycle      = -1;
          entry.held_before    = 0;
          entry.held_after     = 0;
          for (int i = 0; i < count; i++) begin
            logic  [255:0] value;
            string         beat_text;
            beat_text = next_line();
            if ($sscanf(beat_text, "%h", value) != 1) bad_line(beat_text);
            exp_beats.push_back(value);
          end
          exps.push_back(entry);
        end
      end

      "et_cover": begin
        if ($sscanf(text, "%s %h %h", word, a, b) != 3) bad_line(text);
        else begin
          n = find_tag(a);
          if (n < 0) fail($sformatf("line %0d: et_cover of tag %0h without expect", line_no, a));
          else exps[n].et_events = b[7:0];
        end
      end

      "expect_discard": begin
        if ($sscanf(text, "%s %h", word, a) != 2) bad_line(text);
        else begin
          n = find_tag(a);
          if (n < 0)
            fail($sformatf("line %0d: expect_discard of tag %0h without expect", line_no, a));
          else exps[n].rec_seen = 1'b1;
        end
      end

      "expect_drop": begin
        if ($sscanf(text, "%s %d", word, n) != 2) bad_line(text);
        else drops_expected = n;
      end

      "wait_cpl": begin
        if ($sscanf(text, "%s %d", word, n) != 2) bad_line(text);
        else begin
          while (records_seen < n) @(posedge clk);
        end
      end

      "wait_input": begin
        if ($sscanf(text, "%s %d", word, n) != 2) bad_line(text);
        else begin
          count = beats_sent + n;
          while (beats_sent < count) @(posedge clk);
        end
      end

      "watchdog": begin
        if ($sscanf(text, "%s %d", word, n) != 2 || n <= 0) bad_line(text);
        else watchdog = cycle + longint'(n);
      end

      "wait": begin
        if ($sscanf(text, "%s %d", word, n) != 2) bad_line(text);
        else repeat (n) @(posedge clk);
      end

      "sink": begin
        if ($sscanf(text, "%s %d", word, n) != 2) bad_line(text);
        else sink_percent = n;
      end

      "gaps": begin
        if ($sscanf(text, "%s %d", word, n) != 2) bad_line(text);
        else gaps_percent = n;
      end

      "mem_lat": begin
        if ($sscanf(text, "%s %d %d", word, n, count) != 3 || count < n || n < 0) bad_line(text);
        else begin
          mem_lat_min = n;
          mem_lat_max = count;
        end
      end

      "mem_err": begin
        if ($sscanf(text, "%s %h %h", word, a, b) != 3) bad_line(text);
        else begin
          err_line.push_back(a[31:4]);
          err_resp.push_back(b[1:0]);
        end
      end

      "measure": begin
        if ($sscanf(text, "%s %h %s", word, a, label) != 3) bad_line(text);
        else begin
          measure_tag.push_back(a);
          measure_label.push_back(label);
        end
      end

      "measure_tput": begin
        // A line without the optional bound is read a second time, because
        // under Verilator its count is not four
        count = $sscanf(text, "%s %s %h %h %d", word, label, a, b, n);
        if (count != 5) begin
          n     = 0;
          count = ($sscanf(text, "%s %s %h %h", word, label, a, b) == 4) ? 4 : 0;
        end else if (n <= 0) begin
          count = 0;
        end
        if (count == 0) bad_line(text);
        else begin
          tput_label.push_back(label);
          tput_first.push_back(a);
          tput_last.push_back(b);
          tput_bound.push_back(count == 5 ? n : 0);
        end
      end

      "measure_diff": begin
        // As for measure_tput, a line without the bound is read again
        count = $sscanf(text, "%s %s %h %h %d %d", word, label, a, b, n, d);
        if (count != 6) begin
          d     = 0;
          count = ($sscanf(text, "%s %s %h %h %d", word, label, a, b, n) == 5) ? 5 : 0;
        end else if (int'(d) <= 0) begin
          count = 0;
        end
        if (count == 0 || n <= 0) bad_line(text);
        else begin
          diff_label.push_back(label);
          diff_first.push_back(a);
          diff_last.push_back(b);
          diff_divisor.push_back(n);
          diff_bound.push_back(int'(d));
        end
      end

      "border_gaps": begin
        if ($sscanf(text, "%s %d", word, n) != 2) bad_line(text);
        else border_percent = n;
      end

      "adjacent": begin
        if ($sscanf(text, "%s %h %h", word, a, b) != 3) bad_line(text);
        else begin
          adjacent_prev.push_back(a[7:0]);
          adjacent_next.push_back(b[7:0]);
        end
      end

      "measure_enc": begin
        if ($sscanf(text, "%s %s %h %d", word, label, a, n) != 4 || n <= 0) bad_line(text);
        else begin
          enc_label.push_back(label);
          enc_tag.push_back(a);
          enc_bound.push_back(n);
        end
      end

      "measure_enc_pairs": begin
        if ($sscanf(text, "%s %s %h %h %d", word, label, a, b, n) != 5 || n <= 0) bad_line(text);
        else begin
          pairs_label.push_back(label);
          pairs_first.push_back(a);
          pairs_last.push_back(b);
          pairs_bound.push_back(n);
        end
      end

      "frame_after": begin
        if ($sscanf(text, "%s %h %h", word, a, b) != 3) bad_line(text);
        else begin
          after_first.push_back(a);
          after_next.push_back(b);
        end
      end

      "head_wait": begin
        if ($sscanf(text, "%s %h %d", word, a, n) != 3 || n < 0) bad_line(text);
        else begin
          head_wait_tag.push_back(a);
          head_wait_margin.push_back(n);
        end
      end

      "frame_end_within": begin
        if ($sscanf(text, "%s %h %d %d", word, a, count, n) != 4 || count <= 0 || n <= 0) begin
          bad_line(text);
        end else begin
          end_within_tag.push_back(a);
          end_within_count.push_back(count);
          end_within_bound.push_back(n);
          end_within_mark.push_back(records_answered);
          end_within_given.push_back(longint'(cycle));
          end_within_anchor.push_back(-1);
        end
      end

      "latency_bound": begin
        if ($sscanf(text, "%s %h %d", word, a, n) != 3 || n <= 0) bad_line(text);
        else begin
          bound_tag.push_back(a);
          bound_cycles.push_back(n);
        end
      end

      "expect_hold": begin
        if ($sscanf(text, "%s %h %d", word, a, n) != 3 || n <= 0) bad_line(text);
        else begin
          hold_tag.push_back(a);
          hold_cycles.push_back(n);
        end
      end

      "head_wait_after": begin
        if ($sscanf(text, "%s %h %h %d", word, a, b, n) != 4 || n <= 0) bad_line(text);
        else begin
          after_wait_tag.push_back(a);
          after_wait_job.push_back(b);
          after_wait_cycles.push_back(n);
        end
      end

      "expect_load": begin
        if ($sscanf(text, "%s %h %d %d", word, a, n, count) != 4 || count > n) bad_line(text);
        else begin
`ifdef ERW_NETLIST
          fail("expect_load needs the wires of the top, which a netlist does not keep");
`else
          load_tag.push_back(a);
          load_count.push_back(n);
          load_beside.push_back(count);
`endif
        end
      end

      "urgent_wait": begin
        if ($sscanf(text, "%s %s %h %h %d", word, label, a, b, n) != 5 || n <= 0) bad_line(text);
        else begin
`ifdef ERW_NETLIST
          fail("urgent_wait needs the wires of the top, which a netlist does not keep");
`else
          wait_label.push_back(label);
          wait_tag.push_back(a);
          wait_busy.push_back(b);
          wait_bound.push_back(n);
`endif
        end
      end

      "wait_decode": begin
        if ($sscanf(text, "%s %h", word, a) != 2) bad_line(text);
        else begin
`ifdef ERW_NETLIST
          fail("wait_decode needs the wires of the top, which a netlist does not keep");
`else
          while (find_decode(a) < 0) @(posedge clk);
`endif
        end
      end

      "hold_input": begin
        if ($sscanf(text, "%s %d", word, n) != 2 || n < 0) bad_line(text);
        else input_limit = beats_sent + n;
      end

      "release_input": input_limit = -1;

      "wait_read": begin
        if ($sscanf(text, "%s %d", word, n) != 2) bad_line(text);
        else begin
          while (mem_reads < n) @(posedge clk);
        end
      end

      "wait_fetch": begin
        if ($sscanf(text, "%s %d", word, n) != 2) bad_line(text);
        else begin
          while (desc_fetched < n) @(posedge clk);
        end
      end

      "wr_cond": begin
        longint unsigned taken;
        if ($sscanf(text, "%s %h %h", word, a, b) != 3) bad_line(text);
        else begin
          drive_write(16'(a), b, taken, cond_resp);
          info($sformatf("write %04h = %08h taken at edge %0d answered %0d", a, b, taken, cond_resp
               ));
          if (cond_resp == 2'b00) begin
            if (cond_slverr > 0) begin
              fail($sformatf("line %0d: write %04h taken after a later one was refused", line_no, a
                   ));
            end
            cond_okay++;
          end else cond_slverr++;
        end
      end

      "cond_check": begin
        if ($sscanf(text, "%s %d %d", word, n, count) != 3) bad_line(text);
        else if (cond_okay < n || cond_slverr < count) begin
          fail($sformatf(
               "line %0d: %0d writes taken and %0d refused, expected at least %0d and %0d",
               line_no,
               cond_okay,
               cond_slverr,
               n,
               count
               ));
        end
      end

      "if_resp": begin
        if ($sscanf(text, "%s %h", word, a) != 2) bad_line(text);
        else if (cond_resp != a[1:0]) skip_block();
      end

      "else": skip_block();

      "endif": ;

      "calibrate": begin
        if ($sscanf(text, "%s %h %h %d", word, a, b, n) != 4) bad_line(text);
        else calibrate_write(16'(a), b, n);
      end

      "hold_record": hold_next_record();

      "halt_with_read": begin
        halt_with_read       = 1'b1;
        halt_with_read_since = cycle;
      end

      "meet": begin
        if ($sscanf(text, "%s %h %h", word, a, b) != 3) bad_line(text);
        else meet_write(16'(a), b);
      end

      "irq_hold": begin
        if ($sscanf(text, "%s %h %d", word, a, n) != 3) bad_line(text);
        else begin
          for (int i = 0; i < n; i++) begin
            @(posedge clk);
            if (irq !== a[0]) begin
              fail($sformatf(
                   "line %0d: irq_o %0d at edge %0d, expected %0d for %0d edges",
                   line_no,
                   irq,
                   cycle,
                   a[0],
                   n
                   ));
              break;
            end
          end
        end
      end

      "order": in_order = 1'b1;

      "mem_ready": begin
        if ($sscanf(text, "%s %d", word, n) != 2 || n < 0 || n > 100) bad_line(text);
        else mem_ready_percent = n;
      end

      "fetch_order": begin
        int start;
        read_order_expected.delete();
        read_order_seen.delete();
        read_order_failed = 1'b0;
        start             = 0;
        while (start < text.len() && (text[start] == " " || text[start] == "\t")) start++;
        for (int i = start + word.len(); i < text.len(); i++) begin
          if (text[i] >= "0" && text[i] <= "2") read_order_expected.push_back(int'(text[i] - "0"));
          else if (text[i] != " " && text[i] != "\t" && text[i] != "\n" && text[i] != "\r") begin
            read_order_expected.delete();
            break;
          end
        end
        if (read_order_expected.size() == 0) bad_line(text);
      end

      "calibrate_record": calibrate_record();

      "meet_read_error": begin
        if (record_offset <= 0) begin
          fail($sformatf("line %0d: meet_read_error without a calibrate_record before", line_no));
        end else begin
          meet_state     = MEET_ARMED;
          sink_force     = 0;
          r_release_set  = 1'b1;
          r_release_edge = '1;
        end
      end

      "expect_held": begin
        if ($sscanf(text, "%s %d %d %d %d", word, a, b, c, d) != 5) bad_line(text);
        else begin
          held_expected                = int'(a);
          behind_expected[DONE_DECODE] = int'(b);
          behind_expected[DONE_ENCODE] = int'(c);
          behind_expected[DONE_ERROR]  = int'(d);
        end
      end

      "head_after_timeout": begin
        if ($sscanf(text, "%s %h", word, a) != 2) bad_line(text);
        else begin
          track_head(a);
          late_head_tag.push_back(a);
        end
      end

      "head_end_within": begin
        if ($sscanf(text, "%s %h %d", word, a, n) != 3 || n <= 0) bad_line(text);
        else begin
          track_head(a);
          end_head_tag.push_back(a);
          end_head_bound.push_back(n);
        end
      end

      "head_wait_past": begin
        if ($sscanf(text, "%s %h %h %d", word, a, b, n) != 4 || n <= 0) bad_line(text);
        else begin
          track_head(a);
          past_head_tag.push_back(a);
          past_head_other.push_back(b);
          past_head_margin.push_back(n);
        end
      end

      "irq": begin
        if ($sscanf(text, "%s %h", word, a) != 2) bad_line(text);
        else begin
          repeat (2) @(posedge clk);
          if (irq !== a[0])
            fail($sformatf("line %0d: irq_o %0d, expected %0d", line_no, irq, a[0]));
        end
      end

      "check_cpl": begin
        if ($sscanf(text, "%s %d", word, n) != 2) bad_line(text);
        else if (records_seen != n) begin
          fail($sformatf(
               "line %0d: %0d completion records written, expected %0d", line_no, records_seen, n));
        end
      end

      "only": begin
        if ($sscanf(text, "%s %s", word, label) != 2) bad_line(text);
        else if (label != BUILD_NAME) begin
          $display("SKIP %s: %s build only", test_name, label);
          $finish;
          forever @(posedge clk);
        end
      end

      "end": end_of_test();

      default: fail($sformatf("line %0d: unknown command %s", line_no, word));
    endcase
  endtask

  // A unit's own reset register sees no falling edge when the block's reset
  // starts low, and then takes the reset at the first clock edge only. The
  // block's assertions are off until that edge is past, because they sample
  // the register's start value at that edge. Verilator turns off every
  // assertion here, whatever the scope, which only covers the first cycle.
  initial begin
    $assertoff(0, u_dut);
    @(posedge clk);
    @(negedge clk);
    $asserton(0, u_dut);
  end

  initial begin
    string text;
    int    seed;

    rst_n          = 1'b1;
    s_axil_awvalid = 1'b0;
    s_axil_awaddr  = '0;
    s_axil_awprot  = '0;
    s_axil_wvalid  = 1'b0;
    s_axil_wdata   = '0;
    s_axil_wstrb   = '0;
    s_axil_bready  = 1'b0;
    s_axil_arvalid = 1'b0;
    s_axil_araddr  = '0;
    s_axil_arprot  = '0;
    s_axil_rready  = 1'b0;
    drops_expected = -1;
    cond_okay      = 0;
    cond_slverr    = 0;
    cond_resp      = 2'b00;
    meet_lo        = -1000;
    meet_hi        = 1000;
    rings_reset();
    reset_done = 1'b0;
    line_no    = 0;

    // Reset falls after time zero, so every process of the block sees the edge
    #1 rst_n = 1'b0;

    if (!$value$plusargs("watchdog=%d", watchdog)) watchdog = WATCHDOG_DEFAULT;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    if (!$value$plusargs("stim=%s", stim_path)) begin
      test_name = "tb";
      fail("no +stim=PATH given");
      finish_test();
    end
    test_name = base_name(stim_path);
    stim_fd   = $fopen(stim_path, "r");
    if (stim_fd == 0) begin
      fail($sformatf("cannot open %s", stim_path));
      finish_test();
    end

    forever begin
      text = next_line();
      if (text == "") begin
        fail("test case ends without an end command");
        finish_test();
      end
      run_command(text);
    end
  end

endmodule
