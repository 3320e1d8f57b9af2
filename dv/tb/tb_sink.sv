// =============================================================================
// tb_sink.sv : output stream sink with random backpressure
// =============================================================================

module tb_sink
  import tb_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input  logic         tvalid_i,
  output logic         tready_o,
  input  logic [255:0] tdata_i,
  input  logic [  7:0] tuser_i,
  input  logic         tlast_i
);

  logic            [255:0] beats        [$];
  logic            [  7:0] packet_tuser;
  longint unsigned         packet_start;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      if (beats.size() > 0) begin
        info($sformatf("reset abandons an output packet after %0d beats", beats.size()));
      end
      beats.delete();
      tready_o <= 1'b0;
    end else begin
      if (!tready_o) sink_low_cycle = cycle;
      if (tvalid_i && tready_o) begin
        if ($isunknown({tuser_i, tlast_i})) fail("output beat with unknown TUSER or TLAST");
        if (beats.size() > 0 && tuser_i != packet_tuser) begin
          fail($sformatf(
               "output TUSER changed from %02h to %02h inside a packet", packet_tuser, tuser_i));
        end
        if (beats.size() == 0) begin
          packet_tuser = tuser_i;
          packet_start = cycle;
        end
        beats.push_back(tdata_i);
        if (tlast_i) begin
          check_packet(packet_tuser, packet_start, beats);
          beats.delete();
        end
      end
      tready_o <= sink_force >= 0 ? sink_force[0] : chance(sink_percent);
    end
  end

endmodule
