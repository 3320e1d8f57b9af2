// =============================================================================
// tb_src.sv : demapper model driving the LLR stream
// =============================================================================

module tb_src
  import tb_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  output logic         tvalid_o,
  input  logic         tready_i,
  output logic [511:0] tdata_o,
  output logic [  7:0] tuser_o,
  output logic         tlast_o
);

  // Initialized here, because random initial state also reaches the testbench
  beat_t           current;
  bit              offered = 1'b0;
  bit              in_frame = 1'b0;
  bit              ended;
  longint unsigned start_cycle;
  longint          second_cycle;

  // Drop the rest of a partly sent frame, because the block takes the next
  // beat after a reset as the first beat of a new frame.
  task automatic abandon_frame();
    int dropped;
    dropped = 0;
    if (in_frame) begin
      if (offered) dropped++;
      if (!(offered && current.frame_end)) begin
        while (src_beats.size() > 0) begin
          beat_t beat;
          beat = src_beats.pop_front();
          dropped++;
          if (beat.frame_end) break;
        end
      end
      frames_sent++;
      info($sformatf("reset abandons the input frame, %0d beats not sent", dropped));
    end else if (offered) begin
      src_beats.push_front(current);
    end
    in_frame = 1'b0;
    offered  = 1'b0;
  endtask

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abandon_frame();
      tvalid_o <= 1'b0;
      tdata_o  <= '0;
      tuser_o  <= '0;
      tlast_o  <= 1'b0;
    end else begin
      ended = 1'b0;
      if (offered && tready_i) begin
        beats_sent++;
        if (!in_frame) begin
          start_cycle  = cycle;
          second_cycle = -1;
        end else if (second_cycle < 0) begin
          second_cycle = longint'(cycle);
        end
        in_frame = !current.frame_end;
        ended    = current.frame_end;
        if (current.frame_end) begin
          frames_sent++;
          frame_end_tuser.push_back(current.tuser);
          frame_end_cycle.push_back(cycle);
          frame_start_cycle.push_back(start_cycle);
          frame_second_cycle.push_back(second_cycle);
          cover_frame_end(current.tuser);
        end
      end

      if (!offered || tready_i) begin
        offered = 1'b0;
        if (src_beats.size() > 0 && !input_held() && chance(
            (ended && border_percent >= 0) ? border_percent : gaps_percent
          )) begin
          if (ended) begin
            border_prev.push_back(current.tuser);
            border_next.push_back(src_beats[0].tuser);
          end
          current = src_beats.pop_front();
          offered = 1'b1;
          tvalid_o <= 1'b1;
          tdata_o  <= current.data;
          tuser_o  <= current.tuser;
          tlast_o  <= current.tlast;
        end else begin
          tvalid_o <= 1'b0;
          tdata_o  <= 'x;
          tuser_o  <= 'x;
          tlast_o  <= 1'bx;
        end
      end
    end
  end

endmodule
