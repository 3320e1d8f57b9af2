// =============================================================================
// tb_sva.sv : interface handshake and reset assertions
// =============================================================================

module tb_sva
  import tb_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // AXI4-Lite
  input logic        s_axil_awvalid,
  input logic        s_axil_awready,
  input logic [15:0] s_axil_awaddr,
  input logic [ 2:0] s_axil_awprot,
  input logic        s_axil_wvalid,
  input logic        s_axil_wready,
  input logic [31:0] s_axil_wdata,
  input logic [ 3:0] s_axil_wstrb,
  input logic        s_axil_bvalid,
  input logic        s_axil_bready,
  input logic [ 1:0] s_axil_bresp,
  input logic        s_axil_arvalid,
  input logic        s_axil_arready,
  input logic [15:0] s_axil_araddr,
  input logic [ 2:0] s_axil_arprot,
  input logic        s_axil_rvalid,
  input logic        s_axil_rready,
  input logic [31:0] s_axil_rdata,
  input logic [ 1:0] s_axil_rresp,

  // AXI4
  input logic         m_axi_awvalid,
  input logic         m_axi_awready,
  input logic [ 55:0] m_axi_aw,
  input logic         m_axi_wvalid,
  input logic         m_axi_wready,
  input logic [144:0] m_axi_w,
  input logic         m_axi_bvalid,
  input logic         m_axi_bready,
  input logic [  5:0] m_axi_b,
  input logic         m_axi_arvalid,
  input logic         m_axi_arready,
  input logic [ 55:0] m_axi_ar,
  input logic         m_axi_rvalid,
  input logic         m_axi_rready,
  input logic [134:0] m_axi_r,

  // Streams
  input logic         s_axis_tvalid,
  input logic         s_axis_tready,
  input logic [520:0] s_axis_beat,
  input logic         m_axis_tvalid,
  input logic         m_axis_tready,
  input logic [264:0] m_axis_beat,

  input logic irq_o
);

  // ===========================================================================
  // Reset window
  // ===========================================================================

  // Outputs hold any value until reset falls, which the testbench does one
  // time step after time zero. From a random start the block's internal reset
  // can already be low at time zero, so its flops see no falling edge and
  // clear at the first clock edge; the check starts behind that edge for the
  // power-on reset and at once for every later reset.
  logic       armed;
  logic [2:0] since_reset;
  logic       quiet;
  logic       ready_edge;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) since_reset <= '0;
    else if (since_reset != 3'd7) since_reset <= since_reset + 3'd1;
  end

  initial begin
    armed = 1'b0;
    @(negedge rst_ni);
    @(posedge clk_i);
    armed = 1'b1;
  end

  // Edge n after rst_ni rises samples since_reset at n - 1. The outputs are
  // sampled low up to the fourth edge, which raises the readies, and the
  // first transfer is taken at the fifth.
  assign quiet      = !rst_ni || since_reset < 3'd4;
  assign ready_edge = rst_ni && since_reset == 3'd4;

  reset_quiet :
  assert property (@(posedge clk_i) (armed && quiet) |->
    !(s_axil_awready || s_axil_wready || s_axil_bvalid || s_axil_arready || s_axil_rvalid ||
      m_axi_awvalid || m_axi_wvalid || m_axi_bready || m_axi_arvalid || m_axi_rready ||
      s_axis_tready || m_axis_tvalid))
  else
    fail($sformatf(
         "valid or ready output high in reset or the three cycles after (ready aw %0d w %0d ar %0d, bvalid %0d rvalid %0d, axi valid aw %0d w %0d ar %0d, bready %0d rready %0d, tready %0d, tvalid %0d)",
         $sampled(
           s_axil_awready
         ),
         $sampled(
           s_axil_wready
         ),
         $sampled(
           s_axil_arready
         ),
         $sampled(
           s_axil_bvalid
         ),
         $sampled(
           s_axil_rvalid
         ),
         $sampled(
           m_axi_awvalid
         ),
         $sampled(
           m_axi_wvalid
         ),
         $sampled(
           m_axi_arvalid
         ),
         $sampled(
           m_axi_bready
         ),
         $sampled(
           m_axi_rready
         ),
         $sampled(
           s_axis_tready
         ),
         $sampled(
           m_axis_tvalid
         )
         ));

  // The AXI4-Lite readies are checked at the fifth edge with no condition.
  // What may hold one low later, an open register access, needs a transfer
  // taken after the reset.
  reset_ready :
  assert property (@(posedge clk_i) (armed && ready_edge) |->
    (s_axil_awready && s_axil_wready && s_axil_arready))
  else
    fail($sformatf(
         "ready low at the fifth edge after reset (aw %0d w %0d ar %0d)",
         $sampled(
           s_axil_awready
         ),
         $sampled(
           s_axil_wready
         ),
         $sampled(
           s_axil_arready
         )
         ));

  // The intake waits at the stream head from the reset on and holds the
  // stream until it answers the first frame, which it does in the cycle
  // after that frame reaches the head at the earliest. The first edge after
  // the reset with the stream ready must therefore come after the fifth and
  // take an offered beat. Later edges are left to the port checks of the
  // testbench, so a block that is ready too early fails once per reset.
  logic stream_ready_seen;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) stream_ready_seen <= 1'b0;
    else if (s_axis_tready) stream_ready_seen <= 1'b1;
  end

  reset_stream_fifth :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (armed && !stream_ready_seen && ready_edge) |-> !s_axis_tready)
  else fail("s_axis_tready_o high at the fifth edge after reset, before any frame is answered");

  reset_stream_offer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (armed && !stream_ready_seen && !ready_edge && s_axis_tready) |-> s_axis_tvalid)
  else
    fail(
      "s_axis_tready_o high with no beat offered before the first frame after reset is answered");

  reset_irq :
  assert property (@(posedge clk_i) (armed && quiet) |-> !irq_o)
  else fail("irq_o high in reset or the three cycles after");

  // ===========================================================================
  // Handshakes
  // ===========================================================================

  `define TB_HANDSHAKE(name, valid, ready, payload) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) \
    ((valid) && !(ready)) |=> ((valid) && $stable(payload))) \
    else fail(`"name: valid dropped or payload changed before ready`");

  `TB_HANDSHAKE(axil_aw_hold, s_axil_awvalid, s_axil_awready, {s_axil_awaddr, s_axil_awprot})
  `TB_HANDSHAKE(axil_w_hold, s_axil_wvalid, s_axil_wready, {s_axil_wdata, s_axil_wstrb})
  `TB_HANDSHAKE(axil_b_hold, s_axil_bvalid, s_axil_bready, s_axil_bresp)
  `TB_HANDSHAKE(axil_ar_hold, s_axil_arvalid, s_axil_arready, {s_axil_araddr, s_axil_arprot})
  `TB_HANDSHAKE(axil_r_hold, s_axil_rvalid, s_axil_rready, {s_axil_rdata, s_axil_rresp})
  `TB_HANDSHAKE(axi_aw_hold, m_axi_awvalid, m_axi_awready, m_axi_aw)
  `TB_HANDSHAKE(axi_w_hold, m_axi_wvalid, m_axi_wready, m_axi_w)
  `TB_HANDSHAKE(axi_b_hold, m_axi_bvalid, m_axi_bready, m_axi_b)
  `TB_HANDSHAKE(axi_ar_hold, m_axi_arvalid, m_axi_arready, m_axi_ar)
  `TB_HANDSHAKE(axi_r_hold, m_axi_rvalid, m_axi_rready, m_axi_r)
  `TB_HANDSHAKE(llr_hold, s_axis_tvalid, s_axis_tready, s_axis_beat)
  `TB_HANDSHAKE(out_hold, m_axis_tvalid, m_axis_tready, m_axis_beat)

  `undef TB_HANDSHAKE

  // ===========================================================================
  // Known values from the block
  // ===========================================================================

  `define TB_KNOWN(name, enable, value) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) \
    (enable) |-> !$isunknown(value)) \
    else fail(`"name: unknown value`");

  `TB_KNOWN(known_controls, armed, {
            s_axil_awready, s_axil_wready, s_axil_bvalid, s_axil_arready, s_axil_rvalid,
            m_axi_awvalid, m_axi_wvalid, m_axi_bready, m_axi_arvalid, m_axi_rready, s_axis_tready,
            m_axis_tvalid, irq_o})
  `TB_KNOWN(known_axil_b, s_axil_bvalid, s_axil_bresp)
  `TB_KNOWN(known_axil_r, s_axil_rvalid, {s_axil_rdata, s_axil_rresp})
  `TB_KNOWN(known_axi_aw, m_axi_awvalid, m_axi_aw)
  `TB_KNOWN(known_axi_w, m_axi_wvalid, m_axi_w)
  `TB_KNOWN(known_axi_ar, m_axi_arvalid, m_axi_ar)
  `TB_KNOWN(known_out, m_axis_tvalid, m_axis_beat)

  `undef TB_KNOWN

endmodule
