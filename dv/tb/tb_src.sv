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
  longint unsigned offer_cycle = 0;
  longint unsigned beat_valid = 0;
  longint          head_cycle;
  longint unsigned start_cycle;
  int              gaps = 0;

  // Hold of the current beat and of the last frame end
  int              held = 0;
  bit              after_open = 1'b0;
  longint unsigned after_id;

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
    in_frame   = 1'b0;
    offered    = 1'b0;
    held       = 0;
    after_open = 1'b0;
  endtask

  function automatic void note_after_hold();
    if (!after_open) return;
    if (tready_i) begin
      after_open = 1'b0;
      return;
    end
    if (!offered) return;
    foreach (frame_ends[i]) begin
      if (frame_ends[i].id == after_id) frame_ends[i].held_after++;
    end
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abandon_frame();
      tvalid_o <= 1'b0;
      tdata_o  <= '0;
      tuser_o  <= '0;
      tlast_o  <= 1'b0;
    end else begin
      ended = 1'b0;
      note_after_hold();
      if (in_frame && !offered) gaps++;
      if (offered && !tready_i) held++;
      if (offered && tready_i) begin
        beats_sent++;
        note_port_beat(current.tuser, current.tlast, beat_valid);
        if (!in_frame) begin
          start_cycle = cycle;
          head_cycle  = port_frames[port_frames.size()-1].head_lo;
          gaps        = 0;
        end
        in_frame = !current.frame_end;
        ended    = current.frame_end;
        if (current.frame_end) begin
          frame_end_t entry;
          frames_sent++;
          entry.tuser       = current.tuser;
          entry.cycle       = cycle;
          entry.id          = frame_end_count++;
          entry.held_before = held;
          entry.held_after  = 0;
          entry.offer_cycle = offer_cycle;
          entry.head_cycle  = head_cycle;
          entry.start_cycle = start_cycle;
          entry.gaps        = gaps;
          frame_ends.push_back(entry);
          after_open = 1'b1;
          after_id   = entry.id;
          cover_frame_end(current.tuser);
        end
        held = 0;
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
          current    = src_beats.pop_front();
          offered    = 1'b1;
          beat_valid = cycle + 1;
          if (!in_frame) offer_cycle = cycle;
          if (!port_in_frame) note_head_offer(current.tuser);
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
