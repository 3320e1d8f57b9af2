// =============================================================================
// tb_reset.sv : known control outputs after reset, netlist
// =============================================================================

module tb_reset;
  import erw_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int RESET_CYCLES = 8;
  localparam int QUIET_CYCLES = 2;
  localparam int CHECK_CYCLES_DEFAULT = 2000;
  localparam int READ_CYCLE = 16;
  localparam int READ_TIMEOUT = 64;
  localparam logic [AXIL_ADDR_W-1:0] REG_STATUS_ADDR = 16'h0008;
  localparam logic [AXIL_DATA_W-1:0] STATUS_RESET = 32'h0000_0002;

  // ===========================================================================
  // Clock and block
  // ===========================================================================

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  logic                   s_axil_awready;
  logic                   s_axil_wready;
  logic                   s_axil_bvalid;
  logic [            1:0] s_axil_bresp;
  logic                   s_axil_arvalid;
  logic                   s_axil_arready;
  logic                   s_axil_rvalid;
  logic [AXIL_DATA_W-1:0] s_axil_rdata;
  logic [            1:0] s_axil_rresp;

  logic                   m_axi_awvalid;
  logic [   AXI_ID_W-1:0] m_axi_awid;
  logic [ AXI_ADDR_W-1:0] m_axi_awaddr;
  logic [            7:0] m_axi_awlen;
  logic [            2:0] m_axi_awsize;
  logic [            1:0] m_axi_awburst;
  logic [            3:0] m_axi_awcache;
  logic [            2:0] m_axi_awprot;
  logic                   m_axi_wvalid;
  logic [ AXI_DATA_W-1:0] m_axi_wdata;
  logic [ AXI_STRB_W-1:0] m_axi_wstrb;
  logic                   m_axi_wlast;
  logic                   m_axi_bready;
  logic                   m_axi_arvalid;
  logic [   AXI_ID_W-1:0] m_axi_arid;
  logic [ AXI_ADDR_W-1:0] m_axi_araddr;
  logic [            7:0] m_axi_arlen;
  logic [            2:0] m_axi_arsize;
  logic [            1:0] m_axi_arburst;
  logic [            3:0] m_axi_arcache;
  logic [            2:0] m_axi_arprot;
  logic                   m_axi_rready;

  logic                   s_axis_tready;
  logic                   m_axis_tvalid;
  logic [ OUT_DATA_W-1:0] m_axis_tdata;
  logic [    TUSER_W-1:0] m_axis_tuser;
  logic                   m_axis_tlast;
  logic                   irq;

  // Every input but the read address channel stays idle
  erw_top u_dut (
    .clk_i           (clk),
    .rst_ni          (rst_n),
    .s_axil_awvalid_i(1'b0),
    .s_axil_awready_o(s_axil_awready),
    .s_axil_awaddr_i ('0),
    .s_axil_awprot_i ('0),
    .s_axil_wvalid_i (1'b0),
    .s_axil_wready_o (s_axil_wready),
    .s_axil_wdata_i  ('0),
    .s_axil_wstrb_i  ('0),
    .s_axil_bvalid_o (s_axil_bvalid),
    .s_axil_bready_i (1'b1),
    .s_axil_bresp_o  (s_axil_bresp),
    .s_axil_arvalid_i(s_axil_arvalid),
    .s_axil_arready_o(s_axil_arready),
    .s_axil_araddr_i (REG_STATUS_ADDR),
    .s_axil_arprot_i ('0),
    .s_axil_rvalid_o (s_axil_rvalid),
    .s_axil_rready_i (1'b1),
    .s_axil_rdata_o  (s_axil_rdata),
    .s_axil_rresp_o  (s_axil_rresp),
    .m_axi_awvalid_o (m_axi_awvalid),
    .m_axi_awready_i (1'b1),
    .m_axi_awid_o    (m_axi_awid),
    .m_axi_awaddr_o  (m_axi_awaddr),
    .m_axi_awlen_o   (m_axi_awlen),
    .m_axi_awsize_o  (m_axi_awsize),
    .m_axi_awburst_o (m_axi_awburst),
    .m_axi_awcache_o (m_axi_awcache),
    .m_axi_awprot_o  (m_axi_awprot),
    .m_axi_wvalid_o  (m_axi_wvalid),
    .m_axi_wready_i  (1'b1),
    .m_axi_wdata_o   (m_axi_wdata),
    .m_axi_wstrb_o   (m_axi_wstrb),
    .m_axi_wlast_o   (m_axi_wlast),
    .m_axi_bvalid_i  (1'b0),
    .m_axi_bready_o  (m_axi_bready),
    .m_axi_bid_i     ('0),
    .m_axi_bresp_i   ('0),
    .m_axi_arvalid_o (m_axi_arvalid),
    .m_axi_arready_i (1'b1),
    .m_axi_arid_o    (m_axi_arid),
    .m_axi_araddr_o  (m_axi_araddr),
    .m_axi_arlen_o   (m_axi_arlen),
    .m_axi_arsize_o  (m_axi_arsize),
    .m_axi_arburst_o (m_axi_arburst),
    .m_axi_arcache_o (m_axi_arcache),
    .m_axi_arprot_o  (m_axi_arprot),
    .m_axi_rvalid_i  (1'b0),
    .m_axi_rready_o  (m_axi_rready),
    .m_axi_rid_i     ('0),
    .m_axi_rdata_i   ('0),
    .m_axi_rresp_i   ('0),
    .m_axi_rlast_i   (1'b0),
    .s_axis_tvalid_i (1'b0),
    .s_axis_tready_o (s_axis_tready),
    .s_axis_tdata_i  ('0),
    .s_axis_tuser_i  ('0),
    .s_axis_tlast_i  (1'b0),
    .m_axis_tvalid_o (m_axis_tvalid),
    .m_axis_tready_i (1'b1),
    .m_axis_tdata_o  (m_axis_tdata),
    .m_axis_tuser_o  (m_axis_tuser),
    .m_axis_tlast_o  (m_axis_tlast),
    .irq_o           (irq)
  );

  // ===========================================================================
  // Control outputs
  // ===========================================================================

  // Valids, readies, interrupt, WLAST, write strobes and both address
  // channels' fixed attributes. Addresses, data, responses and the stream's
  // TLAST and TUSER are payload and need to be known only under their valid.
  localparam int HANDSHAKE_W = 12;
  localparam int ATTRIBUTE_W = AXI_ID_W + 8 + 3 + 2 + 4 + 3;
  localparam int CONTROL_W = HANDSHAKE_W + 2 + AXI_STRB_W + 2 * ATTRIBUTE_W;

  logic [HANDSHAKE_W-1:0] handshakes;
  logic [  CONTROL_W-1:0] controls;

  assign handshakes = {
    s_axil_awready,
    s_axil_wready,
    s_axil_bvalid,
    s_axil_arready,
    s_axil_rvalid,
    m_axi_awvalid,
    m_axi_wvalid,
    m_axi_bready,
    m_axi_arvalid,
    m_axi_rready,
    s_axis_tready,
    m_axis_tvalid
  };

  assign controls = {
    handshakes,
    irq,
    m_axi_wlast,
    m_axi_wstrb,
    m_axi_awid,
    m_axi_awlen,
    m_axi_awsize,
    m_axi_awburst,
    m_axi_awcache,
    m_axi_awprot,
    m_axi_arid,
    m_axi_arlen,
    m_axi_arsize,
    m_axi_arburst,
    m_axi_arcache,
    m_axi_arprot
  };

  // ===========================================================================
  // Checks
  // ===========================================================================

  int errors = 0;
  int checked = 0;
  int check_cycles;

  task automatic error(input string text);
    errors++;
    if (errors <= 20) $display("ERROR %0t: %s", $time, text);
  endtask

  task automatic check_known(input string phase);
    checked++;
    if ($isunknown(controls)) begin
      error($sformatf("%s: control output unknown, controls %b", phase, controls));
    end
  endtask

  task automatic check_quiet(input string phase);
    if (handshakes !== '0 || irq !== 1'b0) begin
      error($sformatf(
            "%s: valid, ready or irq not low, handshakes %b irq %b", phase, handshakes, irq));
    end
  endtask

  // Outputs are sampled at falling edges, half a cycle after the rising edge
  // that changed them. The sample after release edge k is the value seen at
  // edge k + 1, so valids and readies must still be low after edge 1 for the
  // block to stay quiet through the second edge.
  initial begin
    logic read_taken;
    logic read_done;

    if (!$value$plusargs("cycles=%d", check_cycles)) check_cycles = CHECK_CYCLES_DEFAULT;
    if (check_cycles < READ_CYCLE + READ_TIMEOUT) begin
      $fatal(1, "FAIL netlist_reset: +cycles below %0d", READ_CYCLE + READ_TIMEOUT);
    end
    rst_n          = 1'b1;
    s_axil_arvalid = 1'b0;
    read_taken     = 1'b0;
    read_done      = 1'b0;

    // Reset falls one step after time zero, before the first rising edge
    #1 rst_n = 1'b0;
    repeat (RESET_CYCLES) begin
      @(negedge clk);
      check_known("in reset");
      check_quiet("in reset");
    end

    // Released at a falling edge
    rst_n = 1'b1;
    for (int cycle = 1; cycle <= check_cycles; cycle++) begin
      @(negedge clk);
      check_known($sformatf("cycle %0d after release", cycle));
      if (cycle < QUIET_CYCLES) check_quiet($sformatf("cycle %0d after release", cycle));

      // One register read, whose address is taken at the next rising edge
      // when ready is high now
      if (read_taken) s_axil_arvalid = 1'b0;
      if (cycle == READ_CYCLE) s_axil_arvalid = 1'b1;
      read_taken = s_axil_arvalid && s_axil_arready === 1'b1;
      if (s_axil_rvalid === 1'b1 && !read_done) begin
        read_done = 1'b1;
        if (s_axil_rresp !== 2'b00 || s_axil_rdata !== STATUS_RESET) begin
          error(
            $sformatf(
            "STATUS read %h response %b, expected %h OKAY", s_axil_rdata, s_axil_rresp, STATUS_RESET
            ));
        end
      end
      if (cycle == READ_CYCLE + READ_TIMEOUT && !read_done) error("STATUS read not answered");
    end

    $display("checked %0d samples of %0d control output bits", checked, $bits(controls));
    if (errors == 0 && checked == RESET_CYCLES + check_cycles) begin
      $display("PASS netlist_reset");
      $finish;
    end
    $display("FAIL netlist_reset: %0d errors", errors);
    $fatal(1, "netlist_reset failed");
  end

endmodule
