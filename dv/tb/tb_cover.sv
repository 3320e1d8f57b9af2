// =============================================================================
// tb_cover.sv : cover points of the top-level cases
// =============================================================================

module tb_cover
  import tb_pkg::*;
(
  input logic clk_i,
  input logic rst_ni
);

  logic [COVER_COUNT-1:0] event_q;
  int                     seen    [COVER_COUNT];

  // Events counted by the checks become one-cycle pulses. Hits are counted
  // here rather than in the cover action, which Verilator does not run.
  always @(posedge clk_i) begin
    for (int i = 0; i < COVER_COUNT; i++) begin
      if (rst_ni && event_q[i]) cover_hits[i]++;
      if (i == COVER_CPL_RING_FULL) begin
        event_q[i] <= ring_size[3] >= 16'd2 && next_index(3, ring_tail[3]) == ring_head[3];
      end else begin
        event_q[i] <= cover_events[i] != seen[i];
        seen[i] = cover_events[i];
      end
    end
  end

  // ===========================================================================
  // Cover properties
  // ===========================================================================

  `define TB_COVER(name, index) \
  name : cover property (@(posedge clk_i) disable iff (!rst_ni) event_q[index]);

  `TB_COVER(cover_status_ok, COVER_STATUS_OK)
  `TB_COVER(cover_status_decode_fail, COVER_STATUS_DECODE_FAIL)
  `TB_COVER(cover_status_desc_invalid, COVER_STATUS_DESC_INVALID)
  `TB_COVER(cover_status_frame_length, COVER_STATUS_FRAME_LENGTH)
  `TB_COVER(cover_status_frame_missing, COVER_STATUS_FRAME_MISSING)
  `TB_COVER(cover_status_preempted, COVER_STATUS_PREEMPTED)
  `TB_COVER(cover_urgent_first, COVER_URGENT_FIRST)
  `TB_COVER(cover_harq_reload, COVER_HARQ_RELOAD)
  `TB_COVER(cover_cpl_ring_full, COVER_CPL_RING_FULL)
  `TB_COVER(cover_q_switch, COVER_Q_SWITCH)
  `TB_COVER(cover_shared_output, COVER_SHARED_OUTPUT)
  `TB_COVER(cover_shared_input, COVER_SHARED_INPUT)
  `TB_COVER(cover_shared_row_read, COVER_SHARED_ROW_READ)
  `TB_COVER(cover_status_stop_stall, COVER_STATUS_STOP_STALL)
  `TB_COVER(cover_status_stop_threshold, COVER_STATUS_STOP_THRESHOLD)
  `TB_COVER(cover_status_stop_frozen, COVER_STATUS_STOP_FROZEN)
  `TB_COVER(cover_rule_stall, COVER_RULE_STALL)
  `TB_COVER(cover_rule_threshold, COVER_RULE_THRESHOLD)
  `TB_COVER(cover_rule_frozen, COVER_RULE_FROZEN)
  `TB_COVER(cover_rule_check_pass_ok, COVER_RULE_CHECK_PASS_OK)
  `TB_COVER(cover_rule_check_pass_fail, COVER_RULE_CHECK_PASS_FAIL)
  `TB_COVER(cover_success_over_rule, COVER_SUCCESS_OVER_RULE)
  `TB_COVER(cover_cap_over_rule, COVER_CAP_OVER_RULE)
  `TB_COVER(cover_rules_at_once, COVER_RULES_AT_ONCE)
  `TB_COVER(cover_rule_u_zero, COVER_RULE_U_ZERO)

  `undef TB_COVER

endmodule
