// =============================================================================
// erw_sched_term.sv : decode stop, early-termination rules and completion
// =============================================================================

`include "erw_assert.svh"

module erw_sched_term
  import erw_pkg::*;
#(
  parameter int unsigned NumTags = 2
) (
  input logic clk_i,
  input logic rst_ni,

  input logic     cmd_fire_i,
  input logic     next_tag_i,
  input dec_cmd_t dec_cmd_i,

  input logic               wb_group_end_i,
  input logic               wb_tag_i,
  input logic               wb_last_iter_i,
  input logic               wb_check_i,
  input logic               wb_q32_i,
  input logic [  LANES-1:0] cnu_sat_i,
  input logic [  LANES-1:0] cnu_changed_i,
  input logic [  LANES-1:0] cnu32_sat_i,
  input logic [  LANES-1:0] cnu32_changed_i,
  input logic [NumTags-1:0] pipe_busy_i,

  output logic [NumTags-1:0] ruled_o,
  output logic [NumTags-1:0] stop_o,
  output logic [NumTags-1:0] stop_next_o,
  output logic [NumTags-1:0] mute_o,
  output logic [NumTags-1:0] mute_next_o,
  output logic [NumTags-1:0] restart_o,
  output logic [NumTags-1:0] busy_o,
  output logic [NumTags-1:0] release_o,

  output logic      dec_done_valid_o,
  output dec_done_t dec_done_o
);

  // ===========================================================================
  // Types
  // ===========================================================================

  localparam int MaxUnsat = MAX_ROWS * MAX_Z;
  localparam int RunW = 4;

  typedef logic [UNSAT_W-1:0] unsat_t;
  typedef logic [RunW-1:0] run_t;

  function automatic unsat_t unsat_count(input logic [LANES-1:0] sat);
    unsat_t count;
    count = '0;
    for (int l = 0; l < LANES; l++) count = count + UNSAT_W'(!sat[l]);
    return count;
  endfunction

  function automatic run_t run_step(input run_t run);
    return (run == '1) ? run : run + RunW'(1);
  endfunction

  // ===========================================================================
  // Declarations
  // ===========================================================================

  logic                                flag_valid_q;
  logic                                flag_tag_q;
  logic                                flag_last_q;
  logic                                flag_check_q;
  logic                                flag_q32_q;
  logic      [  LANES-1:0]             flag_sat4_q;
  logic      [  LANES-1:0]             flag_chg4_q;
  logic      [  LANES-1:0]             flag_sat32_q;
  logic      [  LANES-1:0]             flag_chg32_q;
  logic                                grp_sat;
  logic                                grp_chg;
  unsat_t                              grp_unsat;
  logic                                iter_sat;
  logic                                iter_chg;
  unsat_t                              iter_unsat;
  logic                                iter_end;
  logic                                iter_run;
  logic                                iter_open;
  logic                                iter_at_cap;
  logic                                end_check;
  logic                                end_clean;
  logic                                end_cap;
  logic                                stop_now;
  run_t                                flag_window;
  run_t                                flag_frozen;
  logic      [ ITER_W-1:0]             flag_thr_iter;
  logic                                stall_armed;
  logic                                thr_armed;
  logic                                frozen_fires;

  logic      [NumTags-1:0]             acct_busy_q;
  logic      [NumTags-1:0]             acct_stop_q;
  logic      [NumTags-1:0]             acct_mute_q;
  logic      [NumTags-1:0]             acct_ok_q;
  logic      [NumTags-1:0]             acct_sat_q;
  logic      [NumTags-1:0]             acct_chg_q;
  logic      [NumTags-1:0]             acct_ruled_q;
  logic      [NumTags-1:0]             acct_ctx_q;
  logic      [NumTags-1:0]             acct_et_dis_q;
  logic      [NumTags-1:0][SLOT_W-1:0] acct_slot_q;
  logic      [NumTags-1:0][ITER_W-1:0] acct_cap_q;
  logic      [NumTags-1:0][ITER_W-1:0] acct_iter_q;
  unsat_t    [NumTags-1:0]             acct_unsat_q;
  unsat_t    [NumTags-1:0]             acct_u_last_q;
  rule_e     [NumTags-1:0]             acct_rule_q;
  et_rules_t [NumTags-1:0]             acct_rules_q;
  unsat_t    [NumTags-1:0]             best_q;
  run_t      [NumTags-1:0]             since_q;
  run_t      [NumTags-1:0]             calm_q;
  logic      [NumTags-1:0]             restart_q;

  logic                                eval_valid_q;
  logic                                eval_open_q;
  logic                                eval_tag_q;
  unsat_t                              eval_unsat_q;
  logic                                eval_chg_q;
  logic      [ ITER_W-1:0]             eval_iter_q;
  logic                                eval_stall_q;
  logic                                eval_thr_q;
  logic                                eval_frozen_q;
  logic                                stall_fires;
  logic                                thr_fires;
  logic                                rule_fires;
  logic                                rule_stop;
  logic                                rule_pass;
  rule_e                               rule_name;

  logic      [NumTags-1:0]             stop_next;
  logic      [NumTags-1:0]             mute_next;
  logic      [NumTags-1:0]             tag_in_flight;
  logic      [NumTags-1:0]             done_ready;
  logic                                done_pick;

  // ===========================================================================
  // Group flags
  // ===========================================================================

  // They arrive late from the check nodes, so they are registered as they
  // come and reduced over the eight lanes after the flops
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flag_valid_q <= 1'b0;
    end else begin
      flag_valid_q <= wb_group_end_i;
    end
  end

  always_ff @(posedge clk_i) begin
    flag_tag_q   <= wb_tag_i;
    flag_last_q  <= wb_last_iter_i;
    flag_check_q <= wb_check_i;
    flag_q32_q   <= wb_q32_i;
    flag_sat4_q  <= cnu_sat_i;
    flag_chg4_q  <= cnu_changed_i;
    flag_sat32_q <= cnu32_sat_i;
    flag_chg32_q <= cnu32_changed_i;
  end

  assign grp_sat = flag_q32_q ? &flag_sat32_q : &flag_sat4_q;
  assign grp_chg = flag_q32_q ? |flag_chg32_q : |flag_chg4_q;
  assign grp_unsat = unsat_count(flag_q32_q ? flag_sat32_q : flag_sat4_q);
  assign iter_sat = acct_sat_q[flag_tag_q] && grp_sat;
  assign iter_chg = acct_chg_q[flag_tag_q] || grp_chg;
  assign iter_unsat = acct_unsat_q[flag_tag_q] + grp_unsat;

  // ===========================================================================
  // Stop at the end of an iteration
  // ===========================================================================

  assign iter_end = flag_valid_q && flag_last_q;
  assign iter_run = iter_end && !flag_check_q;
  assign iter_at_cap = (acct_iter_q[flag_tag_q] == acct_cap_q[flag_tag_q]);
  assign end_check = flag_check_q;
  assign end_clean = !acct_et_dis_q[flag_tag_q] && iter_sat && !iter_chg;
  assign end_cap = iter_at_cap && !iter_chg;
  assign stop_now = iter_end && (end_check || end_clean || end_cap);

  // Rules act below the cap and only with an unsatisfied check
  assign iter_open = iter_run && !iter_at_cap && !iter_sat;

  // ===========================================================================
  // Rule tests
  // ===========================================================================

  // The stall window holds when the lowest U so far last fell W or more
  // iterations ago, which is the same as no U of the window below the lowest
  // U before it. The lowest U starts above any count, so iteration 1 always
  // lowers it. Each test that needs no U of this iteration is made here, and
  // the rest one register later.
  assign flag_window = acct_rules_q[flag_tag_q].stall_window;
  assign flag_frozen = acct_rules_q[flag_tag_q].frozen_count;
  assign flag_thr_iter = acct_rules_q[flag_tag_q].threshold_iter;
  assign stall_armed = (flag_window != '0) && (since_q[flag_tag_q] >= flag_window - RunW'(1));
  assign thr_armed = (flag_thr_iter != '0) && (acct_iter_q[flag_tag_q] == flag_thr_iter);
  assign frozen_fires  = (flag_frozen != '0) && !iter_chg
                      && (calm_q[flag_tag_q] >= flag_frozen - RunW'(1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eval_valid_q <= 1'b0;
      eval_open_q  <= 1'b0;
    end else begin
      eval_valid_q <= iter_run;
      eval_open_q  <= iter_open;
    end
  end

  always_ff @(posedge clk_i) begin
    if (iter_run) begin
      eval_tag_q    <= flag_tag_q;
      eval_unsat_q  <= iter_unsat;
      eval_chg_q    <= iter_chg;
      eval_iter_q   <= acct_iter_q[flag_tag_q];
      eval_stall_q  <= stall_armed;
      eval_thr_q    <= thr_armed;
      eval_frozen_q <= frozen_fires;
    end
  end

  assign stall_fires = eval_stall_q && (eval_unsat_q >= best_q[eval_tag_q]);
  assign thr_fires   = eval_thr_q && (eval_unsat_q > acct_rules_q[eval_tag_q].threshold_count);
  assign rule_fires  = eval_open_q && (stall_fires || thr_fires || eval_frozen_q);
  assign rule_stop   = rule_fires && !eval_chg_q;
  assign rule_pass   = rule_fires && eval_chg_q;

  always_comb begin
    rule_name = RULE_FROZEN;
    if (thr_fires) rule_name = RULE_THRESHOLD;
    if (stall_fires) rule_name = RULE_STALL;
  end

  // ===========================================================================
  // Squash and restart
  // ===========================================================================

  // A stop squashes the writes and flags of the job's later groups. A rule
  // with a changed decision mutes the job instead: its writes are squashed
  // and only the flags of the check-only pass, which the front restarts,
  // are counted.
  always_comb begin
    for (int t = 0; t < NumTags; t++) begin
      stop_next[t] = acct_stop_q[t] || (stop_now && flag_tag_q == 1'(t))
                  || (rule_stop && eval_tag_q == 1'(t));
      mute_next[t] = acct_mute_q[t] || (rule_pass && eval_tag_q == 1'(t));
    end
  end

  assign stop_o      = acct_stop_q;
  assign stop_next_o = stop_next;
  assign mute_o      = acct_mute_q;
  assign mute_next_o = mute_next;
  assign restart_o   = restart_q;
  assign ruled_o     = acct_ruled_q;
  assign busy_o      = acct_busy_q;

  // ===========================================================================
  // Completion
  // ===========================================================================

  always_comb begin
    for (int t = 0; t < NumTags; t++) begin
      tag_in_flight[t] = pipe_busy_i[t] || (flag_valid_q && flag_tag_q == 1'(t));
      done_ready[t]    = acct_busy_q[t] && acct_stop_q[t] && !tag_in_flight[t];
    end
  end

  // The older job reports first
  assign done_pick = done_ready[next_tag_i] ? next_tag_i : !next_tag_i;

  always_comb begin
    for (int t = 0; t < NumTags; t++) release_o[t] = done_ready[done_pick] && done_pick == 1'(t);
  end

  // ===========================================================================
  // Job accounts
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acct_busy_q      <= '0;
      acct_stop_q      <= '0;
      acct_mute_q      <= '0;
      acct_ok_q        <= '0;
      acct_sat_q       <= '0;
      acct_chg_q       <= '0;
      acct_ruled_q     <= '0;
      acct_iter_q      <= '0;
      acct_unsat_q     <= '0;
      acct_u_last_q    <= '0;
      acct_rule_q      <= {NumTags{RULE_NONE}};
      best_q           <= '0;
      since_q          <= '0;
      calm_q           <= '0;
      restart_q        <= '0;
      dec_done_valid_o <= 1'b0;
      dec_done_o       <= '0;
    end else begin
      dec_done_valid_o <= 1'b0;
      for (int t = 0; t < NumTags; t++) begin
        acct_stop_q[t] <= stop_next[t] && !(cmd_fire_i && next_tag_i == 1'(t));
        acct_mute_q[t] <= mute_next[t] && !(cmd_fire_i && next_tag_i == 1'(t));
        restart_q[t]   <= rule_pass && eval_tag_q == 1'(t);
      end

      // Iteration flags, a cycle after the write stage. A clean iteration
      // has every check satisfied, so each stop reports its own flag.
      if (flag_valid_q) begin
        acct_sat_q[flag_tag_q]   <= iter_sat;
        acct_chg_q[flag_tag_q]   <= iter_chg;
        acct_unsat_q[flag_tag_q] <= iter_unsat;
      end
      if (iter_end) begin
        acct_sat_q[flag_tag_q]   <= 1'b1;
        acct_chg_q[flag_tag_q]   <= 1'b0;
        acct_unsat_q[flag_tag_q] <= '0;
      end
      if (iter_run) begin
        acct_u_last_q[flag_tag_q] <= iter_unsat;
        calm_q[flag_tag_q]        <= iter_chg ? '0 : run_step(calm_q[flag_tag_q]);
      end
      if (stop_now) begin
        acct_ok_q[flag_tag_q] <= iter_sat;
      end else if (iter_end && !iter_at_cap) begin
        acct_iter_q[flag_tag_q] <= acct_iter_q[flag_tag_q] + ITER_W'(1);
      end

      // Lowest U so far, a cycle later. The iteration count of a rule stop
      // goes back to the iteration that fired.
      if (eval_valid_q) begin
        if (eval_unsat_q < best_q[eval_tag_q]) begin
          best_q[eval_tag_q]  <= eval_unsat_q;
          since_q[eval_tag_q] <= '0;
        end else begin
          since_q[eval_tag_q] <= run_step(since_q[eval_tag_q]);
        end
      end
      if (rule_fires) begin
        acct_rule_q[eval_tag_q] <= rule_name;
        acct_iter_q[eval_tag_q] <= eval_iter_q;
      end

      // Completion after the last write of the job, squashed ones included
      if (done_ready[done_pick]) begin
        acct_busy_q[done_pick] <= 1'b0;
        dec_done_valid_o       <= 1'b1;
        dec_done_o.ctx         <= acct_ctx_q[done_pick];
        dec_done_o.slot        <= acct_slot_q[done_pick];
        dec_done_o.iters       <= acct_iter_q[done_pick];
        dec_done_o.ok          <= acct_ok_q[done_pick];
        dec_done_o.rule        <= acct_rule_q[done_pick];
        dec_done_o.u_last      <= acct_u_last_q[done_pick];
      end

      // New job on the next tag
      if (cmd_fire_i) begin
        acct_busy_q[next_tag_i] <= 1'b1;
        acct_ok_q[next_tag_i] <= 1'b0;
        acct_sat_q[next_tag_i] <= 1'b1;
        acct_chg_q[next_tag_i] <= 1'b0;
        acct_iter_q[next_tag_i] <= ITER_W'(1);
        acct_unsat_q[next_tag_i] <= '0;
        acct_u_last_q[next_tag_i] <= '0;
        acct_rule_q[next_tag_i] <= RULE_NONE;
        acct_ruled_q[next_tag_i]  <= (dec_cmd_i.rules.stall_window != '0)
                                  || (dec_cmd_i.rules.frozen_count != '0)
                                  || (dec_cmd_i.rules.threshold_iter != '0);
        best_q[next_tag_i] <= '1;
        since_q[next_tag_i] <= '0;
        calm_q[next_tag_i] <= '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (cmd_fire_i) begin
      acct_ctx_q[next_tag_i]    <= dec_cmd_i.ctx;
      acct_slot_q[next_tag_i]   <= dec_cmd_i.slot;
      acct_cap_q[next_tag_i]    <= dec_cmd_i.cap;
      acct_et_dis_q[next_tag_i] <= dec_cmd_i.et_disable;
      acct_rules_q[next_tag_i]  <= dec_cmd_i.rules;
    end
  end

  // Fields of the command that the scheduler keeps
  logic unused_cmd;
  assign unused_cmd = ^{dec_cmd_i.code, dec_cmd_i.hdr, dec_cmd_i.nc2, dec_cmd_i.offset};

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `ERW_ASSERT(a_flag_live, flag_valid_q |-> !acct_stop_q[flag_tag_q])
  `ERW_ASSERT(a_mute_flag, (flag_valid_q && !flag_check_q) |-> !acct_mute_q[flag_tag_q])
  `ERW_ASSERT(a_unsat_max, flag_valid_q |-> (iter_unsat <= UNSAT_W'(MaxUnsat)))
  `ERW_ASSERT(a_rule_below_cap, rule_fires |-> (eval_iter_q < acct_cap_q[eval_tag_q]))
  `ERW_ASSERT(
    a_rule_alone,
    rule_fires |-> !(flag_valid_q && flag_tag_q == eval_tag_q) && acct_ruled_q[eval_tag_q])

endmodule
