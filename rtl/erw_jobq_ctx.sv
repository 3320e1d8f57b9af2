// =============================================================================
// erw_jobq_ctx.sv : decode contexts, HARQ binding and loads
// =============================================================================

`include "erw_assert.svh"

module erw_jobq_ctx
  import erw_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input logic      [OFFSET_W-1:0] offset_i,
  input et_rules_t [ ET_SETS-1:0] et_sets_i,

  input class_e    [NUM_SLOTS-1:0]               job_class_i,
  input logic      [NUM_SLOTS-1:0][  CODE_W-1:0] job_code_i,
  input code_hdr_t [NUM_SLOTS-1:0]               job_hdr_i,
  input logic      [NUM_SLOTS-1:0]               job_nc2_i,
  input logic      [NUM_SLOTS-1:0][  ITER_W-1:0] job_cap_i,
  input logic      [NUM_SLOTS-1:0]               job_et_disable_i,
  input logic      [NUM_SLOTS-1:0][ET_SET_W-1:0] job_et_set_i,
  input logic      [NUM_SLOTS-1:0][   POS_W-1:0] job_n_i,

  input logic                head_start_i,
  input class_e              head_class_i,
  input logic                accept_i,
  input logic                head_proc_only_i,
  input logic                head_enc_i,
  input logic                head_ctx_i,
  input logic   [SLOT_W-1:0] head_slot_i,
  input logic                push_ctx_i,
  input logic                push_ctx_sel_i,
  input logic                recv_enc_i,
  input logic                sel_valid_i,
  input logic   [PROC_W-1:0] sel_proc_i,
  input class_e              sel_class_i,

  output logic                               any_free_o,
  output logic                               any_preempt_o,
  output logic                               free_ctx_o,
  output logic                               victim_ctx_o,
  output logic                               claim_ready_o,
  output logic                               claim_preempt_o,
  output logic                               claim_ctx_o,
  output logic                               recv_proc_o,
  output logic                               recv_resv_o,
  output logic    [ SLOT_W-1:0]              recv_slot_o,
  output logic                               proc_end_o,
  output logic    [NUM_CTX-1:0]              ctx_busy_o,
  output logic    [NUM_CTX-1:0]              ctx_decoding_o,
  output logic    [NUM_CTX-1:0]              ctx_decoded_o,
  output logic    [NUM_CTX-1:0]              ctx_finish_o,
  output logic    [NUM_CTX-1:0][ SLOT_W-1:0] ctx_slot_o,
  output status_e [NUM_CTX-1:0]              ctx_status_o,
  output logic    [NUM_CTX-1:0][ ITER_W-1:0] ctx_iters_o,
  output rule_e   [NUM_CTX-1:0]              ctx_rule_o,
  output logic    [NUM_CTX-1:0][UNSAT_W-1:0] ctx_u_last_o,
  output logic    [NUM_CTX-1:0][  LAT_W-1:0] ctx_lat_o,

  input logic                  frm_last_i,
  input logic      [LAT_W-1:0] frm_last_lat_i,
  input logic                  frm_done_valid_i,
  input frm_done_t             frm_done_i,

  output logic      dec_cmd_valid_o,
  input  logic      dec_cmd_ready_i,
  output dec_cmd_t  dec_cmd_o,
  input  logic      dec_done_valid_i,
  input  dec_done_t dec_done_i,

  input logic      out_fire_i,
  input logic      out_cmd_enc_i,
  input logic      out_cmd_ctx_i,
  input logic      out_done_valid_i,
  input out_done_t out_done_i,

  output logic                 hl_start_o,
  output logic [   PROC_W-1:0] hl_proc_o,
  output logic [HARQ_ROW_AW:0] hl_rows_o,
  output logic                 hl_ctx_o,
  output logic                 hl_q32_o,
  input  logic                 hl_done_i,
  output logic                 harq_end_o,
  output logic [   PROC_W-1:0] harq_end_proc_o,
  output logic                 harq_end_ok_o,
  output logic                 harq_end_q32_o,
  output logic [      Z_W-1:0] harq_end_z_o,
  output logic [    POS_W-1:0] harq_end_n_o
);

  typedef enum logic [3:0] {
    CTX_FREE,
    CTX_LOAD,
    CTX_READY,
    CTX_DECODE,
    CTX_DECODED,
    CTX_OUTPUT,
    CTX_FINISH,
    CTX_RESERVE,
    CTX_FILL
  } ctx_state_e;

  // A decode that ends without success carries the status of the rule that
  // stopped it, or DECODE_FAIL at the cap. A success after a rule stays OK.
  function automatic status_e decode_status(input logic ok, input rule_e rule);
    if (ok) return ST_OK;
    unique case (rule)
      RULE_STALL:     return ST_STOP_STALL;
      RULE_THRESHOLD: return ST_STOP_THRESHOLD;
      RULE_FROZEN:    return ST_STOP_FROZEN;
      default:        return ST_DECODE_FAIL;
    endcase
  endfunction

  // ===========================================================================
  // Contexts
  // ===========================================================================

  ctx_state_e [ NUM_CTX-1:0]              ctx_state_q;
  ctx_state_e [ NUM_CTX-1:0]              ctx_state_d;
  logic       [ NUM_CTX-1:0][ SLOT_W-1:0] ctx_slot_q;
  class_e     [ NUM_CTX-1:0]              ctx_class_q;
  status_e    [ NUM_CTX-1:0]              ctx_status_q;
  logic       [ NUM_CTX-1:0][ ITER_W-1:0] ctx_iters_q;
  rule_e      [ NUM_CTX-1:0]              ctx_rule_q;
  logic       [ NUM_CTX-1:0][UNSAT_W-1:0] ctx_u_last_q;
  logic       [ NUM_CTX-1:0][  LAT_W-1:0] ctx_lat_q;
  logic       [ NUM_CTX-1:0]              ctx_lat_run_q;
  logic       [ NUM_CTX-1:0]              ctx_lat_low_full_q;
  logic       [ NUM_CTX-1:0]              ctx_lat_high_full_q;
  logic       [ NUM_CTX-1:0]              ctx_lat_load_q;
  logic       [NUM_PROC-1:0][  LAT_W-1:0] proc_wait_q;
  logic       [NUM_PROC-1:0]              proc_wait_low_full_q;
  logic       [NUM_PROC-1:0]              proc_wait_high_full_q;
  logic                                   recv_proc_q;
  logic       [  SLOT_W-1:0]              recv_slot_q;
  logic                                   recv_resv_q;
  logic                                   load_busy_q;
  logic                                   load_ctx_q;
  logic                                   bind_older_q;
  logic                                   recv_ctx_q;
  logic       [ NUM_CTX-1:0]              ctx_free;
  logic       [ NUM_CTX-1:0]              preemptable;
  logic       [ NUM_CTX-1:0]              dispatch;

  // ===========================================================================
  // Contexts claimed by HARQ jobs
  // ===========================================================================

  // A free context goes first to a reserving urgent frame, then to the first
  // ready job unless a frame of a higher class starts. A ready urgent job
  // without one preempts a loaded job of a lower class.
  logic       [ NUM_CTX-1:0]              ctx_loaded;
  logic       [ NUM_CTX-1:0]              ready_victims;
  logic                                   claim_resv;
  logic                                   claim_ready;
  logic                                   claim_preempt;
  logic                                   claim_ctx;
  logic       [ NUM_CTX-1:0]              claim_mask;
  logic                                   ready_victim;
  logic                                   resv_ctx;
  logic                                   proc_end;

  function automatic logic pick_victim(input logic [NUM_CTX-1:0] cand,
                                       input class_e [NUM_CTX-1:0] cls, input logic older);
    if (&cand) begin
      if (cls[0] != cls[1]) return cls[1] > cls[0];
      return !older;
    end
    return !cand[0];
  endfunction

  // With HARQ built a preempted job returns to its process, so an encode
  // slot, which has none, is never preempted
  for (genvar c = 0; c < NUM_CTX; c++) begin : g_ctx_free
    assign ctx_free[c] = ctx_state_q[c] == CTX_FREE;
    assign ctx_loaded[c]    = ctx_state_q[c] == CTX_READY && !dispatch[c] &&
                              !(HAS_HARQ && ctx_slot_q[c][SLOT_W-1]);
    assign ready_victims[c] = ctx_loaded[c] && ctx_class_q[c] != CLASS_URGENT;
  end

  assign ready_victim = pick_victim(ready_victims, ctx_class_q, bind_older_q);

  if (HAS_HARQ) begin : g_claim
    assign claim_resv    = recv_proc_q && !recv_resv_q && |ctx_free &&
                           job_class_i[recv_slot_q] == CLASS_URGENT &&
                           !(frm_done_valid_i && !frm_done_i.dropped);
    assign claim_ready   = !claim_resv && sel_valid_i && |ctx_free &&
                           !(head_start_i && head_class_i < sel_class_i);
    assign claim_preempt = !claim_resv && sel_valid_i && !(|ctx_free) &&
                           sel_class_i == CLASS_URGENT && |ready_victims;
  end else begin : g_no_claim
    assign claim_resv    = 1'b0;
    assign claim_ready   = 1'b0;
    assign claim_preempt = 1'b0;

    logic unused_claim;
    assign unused_claim = ^{recv_proc_q, recv_resv_q, recv_slot_q, sel_valid_i, sel_proc_i,
                            sel_class_i, ready_victim, head_start_i, job_class_i};
  end

  assign claim_ctx  = claim_preempt ? ready_victim : !ctx_free[0];
  assign claim_mask = (claim_resv || claim_ready || claim_preempt) ? NUM_CTX'(1) << claim_ctx : '0;

  // A context handed to the decoder in this cycle cannot be preempted
  for (genvar c = 0; c < NUM_CTX; c++) begin : g_ctx_avail
    assign preemptable[c] = ctx_loaded[c] && ctx_class_q[c] > head_class_i && !claim_mask[c];
  end

  assign any_free_o      = |(ctx_free & ~claim_mask);
  assign any_preempt_o   = |preemptable;
  assign free_ctx_o      = !(ctx_free[0] && !claim_mask[0]);
  assign victim_ctx_o    = pick_victim(preemptable, ctx_class_q, bind_older_q);
  assign claim_ready_o   = claim_ready;
  assign claim_preempt_o = claim_preempt;
  assign claim_ctx_o     = claim_ctx;

  assign resv_ctx        = ctx_state_q[1] == CTX_RESERVE;
  assign proc_end        = frm_done_valid_i && !frm_done_i.dropped && recv_proc_q;

  // ===========================================================================
  // Decode dispatch
  // ===========================================================================

  logic      [NUM_CTX-1:0] ctx_ready;
  logic      [NUM_CTX-1:0] ctx_urgent;
  logic      [NUM_CTX-1:0] ctx_decoding;
  logic      [NUM_CTX-1:0] ctx_decoded;
  logic                    dec_ctx;
  logic                    dec_offer;
  logic                    dec_valid_q;
  dec_cmd_t                dec_cmd_q;
  et_rules_t [NUM_CTX-1:0] ctx_rules;

  // Set 0 names no rule, sets 1 to 3 are ET_SET1 to ET_SET3
  function automatic et_rules_t pick_rules(input et_rules_t [ET_SETS-1:0] sets,
                                           input logic [ET_SET_W-1:0] set);
    if (set == '0) return '0;
    return sets[set-1'b1];
  endfunction

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_dec
    assign ctx_ready[c]    = ctx_state_q[c] == CTX_READY;
    assign ctx_urgent[c]   = ctx_class_q[c] == CLASS_URGENT;
    assign ctx_decoding[c] = ctx_state_q[c] == CTX_DECODE;
    assign ctx_decoded[c]  = ctx_state_q[c] == CTX_DECODED;
    assign dispatch[c]     = dec_offer && dec_ctx == 1'(c);
    assign ctx_rules[c]    = pick_rules(et_sets_i, job_et_set_i[ctx_slot_q[c]]);
  end

  // Urgent first, then bind order
  always_comb begin
    dec_ctx = !ctx_ready[0];
    if (&ctx_ready) begin
      if (ctx_urgent[0] != ctx_urgent[1]) begin
        dec_ctx = ctx_urgent[1];
      end else begin
        dec_ctx = bind_older_q;
      end
    end
  end

  // A context leaves CTX_READY when its command is offered, so an offered job
  // is never preempted. The offer waits until no decode is in progress, which
  // keeps the urgent choice open for as long as the decoder is busy.
  assign dec_offer = !dec_valid_q && |ctx_ready && !(|ctx_decoding);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dec_valid_q <= 1'b0;
      dec_cmd_q   <= '0;
    end else if (dec_offer) begin
      dec_valid_q          <= 1'b1;
      dec_cmd_q.ctx        <= dec_ctx;
      dec_cmd_q.slot       <= ctx_slot_q[dec_ctx];
      dec_cmd_q.code       <= job_code_i[ctx_slot_q[dec_ctx]];
      dec_cmd_q.hdr        <= job_hdr_i[ctx_slot_q[dec_ctx]];
      dec_cmd_q.nc2        <= job_nc2_i[ctx_slot_q[dec_ctx]];
      dec_cmd_q.cap        <= job_cap_i[ctx_slot_q[dec_ctx]];
      dec_cmd_q.et_disable <= job_et_disable_i[ctx_slot_q[dec_ctx]];
      dec_cmd_q.offset     <= offset_i;
      dec_cmd_q.rules      <= ctx_rules[dec_ctx];
    end else if (dec_cmd_ready_i) begin
      dec_valid_q <= 1'b0;
    end
  end

  assign dec_cmd_valid_o = dec_valid_q;
  assign dec_cmd_o       = dec_cmd_q;

  // ===========================================================================
  // Context update
  // ===========================================================================

  // A context claimed for a job in its HARQ process takes the process's wait
  // count in the cycle after the claim and counts on from there

  // Context states, in the order of their updates within a cycle
  always_comb begin
    ctx_state_d = ctx_state_q;

    if (claim_resv) begin
      ctx_state_d[claim_ctx] = CTX_RESERVE;
    end

    if (claim_ready || claim_preempt) begin
      ctx_state_d[claim_ctx] = CTX_FILL;
    end

    if (proc_end && recv_resv_q) begin
      ctx_state_d[resv_ctx] = frm_done_i.len_err ? CTX_FREE : CTX_FILL;
    end

    if (accept_i && !head_proc_only_i && !head_enc_i) begin
      ctx_state_d[head_ctx_i] = CTX_LOAD;
    end

    if (frm_done_valid_i && !frm_done_i.dropped && !recv_proc_q && !frm_done_i.enc &&
        ctx_state_q[frm_done_i.ctx] == CTX_LOAD) begin
      ctx_state_d[frm_done_i.ctx] = frm_done_i.len_err ? CTX_FINISH : CTX_READY;
    end

    if (hl_done_i) begin
      ctx_state_d[load_ctx_q] = CTX_READY;
    end

    if (dec_offer) begin
      ctx_state_d[dec_ctx] = CTX_DECODE;
    end

    if (dec_done_valid_i && ctx_state_q[dec_done_i.ctx] == CTX_DECODE) begin
      ctx_state_d[dec_done_i.ctx] = CTX_DECODED;
    end

    if (out_fire_i && !out_cmd_enc_i) begin
      ctx_state_d[out_cmd_ctx_i] = CTX_OUTPUT;
    end

    if (out_done_valid_i && !out_done_i.slot[SLOT_W-1] &&
        ctx_state_q[out_done_i.ctx] == CTX_OUTPUT) begin
      ctx_state_d[out_done_i.ctx] = CTX_FINISH;
    end

    if (push_ctx_i) begin
      ctx_state_d[push_ctx_sel_i] = CTX_FREE;
    end
  end

  // Latency at the end of the last beat's report, and one count ahead of it
  // for the wait of a process. Both take their flags from the value.
  logic             last_lat_low_full;
  logic             last_lat_high_full;
  logic [LAT_W-1:0] last_wait;
  logic             last_wait_low_full;
  logic             last_wait_high_full;

  assign last_lat_low_full  = &frm_last_lat_i[LAT_HALF-1:0];
  assign last_lat_high_full = &frm_last_lat_i[LAT_W-1:LAT_HALF];

  always_comb begin
    {last_wait, last_wait_low_full, last_wait_high_full} =
      lat_step(frm_last_lat_i, last_lat_low_full, last_lat_high_full);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_state_q         <= {NUM_CTX{CTX_FREE}};
      ctx_slot_q          <= '0;
      ctx_class_q         <= {NUM_CTX{CLASS_URGENT}};
      ctx_status_q        <= {NUM_CTX{ST_OK}};
      ctx_iters_q         <= '0;
      ctx_rule_q          <= {NUM_CTX{RULE_NONE}};
      ctx_u_last_q        <= '0;
      ctx_lat_q           <= '0;
      ctx_lat_run_q       <= '0;
      ctx_lat_low_full_q  <= '0;
      ctx_lat_high_full_q <= '0;
      ctx_lat_load_q      <= '0;
      bind_older_q        <= 1'b0;
      recv_ctx_q          <= 1'b0;
      recv_proc_q         <= 1'b0;
      recv_slot_q         <= '0;
      recv_resv_q         <= 1'b0;
    end else begin
      ctx_state_q <= ctx_state_d;

      // Latency counts
      for (int c = 0; c < NUM_CTX; c++) begin
        ctx_lat_load_q[c] <= 1'b0;

        if (ctx_lat_load_q[c]) begin
          ctx_lat_q[c]           <= proc_wait_q[ctx_slot_q[c][PROC_W-1:0]];
          ctx_lat_low_full_q[c]  <= proc_wait_low_full_q[ctx_slot_q[c][PROC_W-1:0]];
          ctx_lat_high_full_q[c] <= proc_wait_high_full_q[ctx_slot_q[c][PROC_W-1:0]];
        end else if (ctx_lat_run_q[c]) begin
          {ctx_lat_q[c], ctx_lat_low_full_q[c], ctx_lat_high_full_q[c]} <=
            lat_step(ctx_lat_q[c], ctx_lat_low_full_q[c], ctx_lat_high_full_q[c]);
        end
      end

      // The last beat's report carries the latency at its end
      if (frm_last_i && !recv_proc_q && !recv_enc_i) begin
        ctx_lat_q[recv_ctx_q]           <= frm_last_lat_i;
        ctx_lat_low_full_q[recv_ctx_q]  <= last_lat_low_full;
        ctx_lat_high_full_q[recv_ctx_q] <= last_lat_high_full;
        ctx_lat_load_q[recv_ctx_q]      <= 1'b0;
        ctx_lat_run_q[recv_ctx_q]       <= 1'b1;
      end

      // Claims come first in the bind order of the cycle
      if (claim_resv) begin
        ctx_slot_q[claim_ctx]  <= recv_slot_q;
        ctx_class_q[claim_ctx] <= CLASS_URGENT;
        recv_resv_q            <= 1'b1;
        bind_older_q           <= !claim_ctx;
      end

      if (claim_ready || claim_preempt) begin
        ctx_slot_q[claim_ctx]     <= {1'b0, sel_proc_i};
        ctx_class_q[claim_ctx]    <= sel_class_i;
        ctx_iters_q[claim_ctx]    <= '0;
        ctx_rule_q[claim_ctx]     <= RULE_NONE;
        ctx_u_last_q[claim_ctx]   <= '0;
        ctx_lat_load_q[claim_ctx] <= 1'b1;
        ctx_lat_run_q[claim_ctx]  <= 1'b1;
        bind_older_q              <= !claim_ctx;
      end

      if (proc_end) begin
        recv_proc_q <= 1'b0;
        recv_resv_q <= 1'b0;
        if (recv_resv_q) begin
          if (!frm_done_i.len_err) begin
            ctx_iters_q[resv_ctx]    <= '0;
            ctx_rule_q[resv_ctx]     <= RULE_NONE;
            ctx_u_last_q[resv_ctx]   <= '0;
            ctx_lat_load_q[resv_ctx] <= 1'b1;
            ctx_lat_run_q[resv_ctx]  <= 1'b1;
          end
        end
      end

      if (accept_i) begin
        recv_proc_q <= head_proc_only_i;
        recv_slot_q <= head_slot_i;
        recv_resv_q <= 1'b0;
      end

      if (accept_i && !head_proc_only_i && !head_enc_i) begin
        ctx_slot_q[head_ctx_i]          <= head_slot_i;
        ctx_class_q[head_ctx_i]         <= head_class_i;
        ctx_iters_q[head_ctx_i]         <= '0;
        ctx_rule_q[head_ctx_i]          <= RULE_NONE;
        ctx_u_last_q[head_ctx_i]        <= '0;
        ctx_lat_q[head_ctx_i]           <= '0;
        ctx_lat_low_full_q[head_ctx_i]  <= 1'b0;
        ctx_lat_high_full_q[head_ctx_i] <= 1'b0;
        ctx_lat_load_q[head_ctx_i]      <= 1'b0;
        ctx_lat_run_q[head_ctx_i]       <= 1'b0;
        bind_older_q                    <= !head_ctx_i;
        recv_ctx_q                      <= head_ctx_i;
      end

      // Reports on dropped frames carry no context and are ignored
      if (frm_done_valid_i && !frm_done_i.dropped && !recv_proc_q && !frm_done_i.enc &&
          ctx_state_q[frm_done_i.ctx] == CTX_LOAD) begin
        if (frm_done_i.len_err) begin
          ctx_status_q[frm_done_i.ctx]        <= ST_FRAME_LENGTH;
          ctx_lat_q[frm_done_i.ctx]           <= '0;
          ctx_lat_low_full_q[frm_done_i.ctx]  <= 1'b0;
          ctx_lat_high_full_q[frm_done_i.ctx] <= 1'b0;
          ctx_lat_load_q[frm_done_i.ctx]      <= 1'b0;
          ctx_lat_run_q[frm_done_i.ctx]       <= 1'b0;
        end
      end

      if (dec_done_valid_i && ctx_state_q[dec_done_i.ctx] == CTX_DECODE) begin
        ctx_iters_q[dec_done_i.ctx]  <= dec_done_i.iters;
        ctx_status_q[dec_done_i.ctx] <= decode_status(dec_done_i.ok, dec_done_i.rule);
        ctx_rule_q[dec_done_i.ctx]   <= dec_done_i.rule;
        ctx_u_last_q[dec_done_i.ctx] <= dec_done_i.u_last;
      end

      if (out_done_valid_i && !out_done_i.slot[SLOT_W-1] &&
          ctx_state_q[out_done_i.ctx] == CTX_OUTPUT) begin
        ctx_lat_run_q[out_done_i.ctx] <= 1'b0;
      end
    end
  end

  // Wait of each decode slot from the last input beat of its frame, counted
  // like the latency. It starts one count ahead of the latency, because a
  // context takes it one cycle after the claim.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      proc_wait_q           <= '0;
      proc_wait_low_full_q  <= '0;
      proc_wait_high_full_q <= '0;
    end else begin
      for (int p = 0; p < NUM_PROC; p++) begin
        if (frm_last_i && !recv_slot_q[SLOT_W-1] && recv_slot_q[PROC_W-1:0] == PROC_W'(p)) begin
          proc_wait_q[p]           <= last_wait;
          proc_wait_low_full_q[p]  <= last_wait_low_full;
          proc_wait_high_full_q[p] <= last_wait_high_full;
        end else begin
          {proc_wait_q[p], proc_wait_low_full_q[p], proc_wait_high_full_q[p]} <=
            lat_step(proc_wait_q[p], proc_wait_low_full_q[p], proc_wait_high_full_q[p]);
        end
      end
    end
  end

  assign recv_proc_o = recv_proc_q;
  assign recv_resv_o = recv_resv_q;
  assign recv_slot_o = recv_slot_q;
  assign proc_end_o  = proc_end;

  // Busy flags also reach the register block, so they leave from a register
  logic [NUM_CTX-1:0] ctx_busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_busy_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        ctx_busy_q[c] <= ctx_state_d[c] != CTX_FREE;
      end
    end
  end

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_flags
    assign ctx_busy_o[c]   = ctx_busy_q[c];
    assign ctx_finish_o[c] = ctx_state_q[c] == CTX_FINISH;
  end

  assign ctx_decoding_o = ctx_decoding;
  assign ctx_decoded_o  = ctx_decoded;
  assign ctx_slot_o     = ctx_slot_q;
  assign ctx_status_o   = ctx_status_q;
  assign ctx_iters_o    = ctx_iters_q;
  assign ctx_rule_o     = ctx_rule_q;
  assign ctx_u_last_o   = ctx_u_last_q;
  assign ctx_lat_o      = ctx_lat_q;

  // ===========================================================================
  // Loads from the HARQ processes
  // ===========================================================================

  // One load at a time. A context claimed while another loads waits in
  // CTX_FILL for its turn.
  logic      [  NUM_CTX-1:0] fill_wait;
  logic                      load_go;
  logic                      load_pick;
  logic                      hl_start_q;
  logic      [   PROC_W-1:0] hl_proc_q;
  logic      [HARQ_ROW_AW:0] hl_rows_q;
  logic                      hl_q32_q;
  code_hdr_t                 load_hdr;

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_fill
    assign fill_wait[c] = ctx_state_q[c] == CTX_FILL && !(load_busy_q && load_ctx_q == 1'(c));
  end

  assign load_go   = HAS_HARQ && !load_busy_q && |fill_wait;
  assign load_pick = !fill_wait[0];
  assign load_hdr  = job_hdr_i[ctx_slot_q[load_pick]];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_busy_q <= 1'b0;
      load_ctx_q  <= 1'b0;
      hl_start_q  <= 1'b0;
      hl_proc_q   <= '0;
      hl_rows_q   <= '0;
      hl_q32_q    <= 1'b0;
    end else begin
      hl_start_q <= load_go;
      if (load_go) begin
        load_busy_q <= 1'b1;
        load_ctx_q <= load_pick;
        hl_proc_q <= ctx_slot_q[load_pick][PROC_W-1:0];
        hl_q32_q <= HAS_GF32 && load_hdr.q32;
        hl_rows_q   <= (HAS_GF32 && load_hdr.q32) ?
                       (HARQ_ROW_AW + 1)'(load_hdr.nb) * (HARQ_ROW_AW + 1)'(MAX_Z32) :
                       (HARQ_ROW_AW + 1)'(load_hdr.nb) * (HARQ_ROW_AW + 1)'(BANK_WORDS);
      end else if (hl_done_i) begin
        load_busy_q <= 1'b0;
      end
    end
  end

  assign hl_start_o = hl_start_q;
  assign hl_proc_o  = hl_proc_q;
  assign hl_rows_o  = hl_rows_q;
  assign hl_ctx_o   = load_ctx_q;
  assign hl_q32_o   = hl_q32_q;

  logic unused_load_hdr;
  assign unused_load_hdr = ^{load_hdr.z, load_hdr.mb};

  // ===========================================================================
  // HARQ process state
  // ===========================================================================

  // A frame written into a context has also been written into its process
  logic              harq_end_q;
  logic [PROC_W-1:0] harq_end_proc_q;
  logic              harq_end_ok_q;
  logic              harq_end_q32_q;
  logic [   Z_W-1:0] harq_end_z_q;
  logic [ POS_W-1:0] harq_end_n_q;
  logic [SLOT_W-1:0] done_slot;

  assign done_slot = recv_proc_q ? recv_slot_q : ctx_slot_q[frm_done_i.ctx];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      harq_end_q      <= 1'b0;
      harq_end_proc_q <= '0;
      harq_end_ok_q   <= 1'b0;
      harq_end_q32_q  <= 1'b0;
      harq_end_z_q    <= '0;
      harq_end_n_q    <= '0;
    end else begin
      harq_end_q <= HAS_HARQ && frm_done_valid_i && !frm_done_i.dropped && !frm_done_i.enc &&
                    (recv_proc_q || ctx_state_q[frm_done_i.ctx] == CTX_LOAD) &&
                    !done_slot[SLOT_W-1];
      if (frm_done_valid_i) begin
        harq_end_proc_q <= done_slot[PROC_W-1:0];
        harq_end_ok_q   <= !frm_done_i.len_err;
        harq_end_q32_q  <= job_hdr_i[done_slot].q32;
        harq_end_z_q    <= job_hdr_i[done_slot].z;
        harq_end_n_q    <= job_n_i[done_slot];
      end
    end
  end

  assign harq_end_o      = harq_end_q;
  assign harq_end_proc_o = harq_end_proc_q;
  assign harq_end_ok_o   = harq_end_ok_q;
  assign harq_end_q32_o  = harq_end_q32_q;
  assign harq_end_z_o    = harq_end_z_q;
  assign harq_end_n_o    = harq_end_n_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // A ready urgent job takes the next free context or a context it may
  // preempt, and a frame is given a context only along with it
  if (HAS_HARQ) begin : g_urgent_asserts
    `ERW_ASSERT(
      a_urgent_takes_free,
      sel_valid_i && sel_class_i == CLASS_URGENT && |ctx_free |-> claim_ready || claim_resv)
    `ERW_ASSERT(a_urgent_preempts,
                sel_valid_i && sel_class_i == CLASS_URGENT && !(|ctx_free) && |ready_victims |->
                claim_preempt)
    `ERW_ASSERT(a_urgent_with_frame,
                sel_valid_i && sel_class_i == CLASS_URGENT && accept_i && !head_proc_only_i &&
                !head_enc_i |-> claim_ready || claim_preempt)
  end

  `ERW_ASSERT(
    a_ctx_one_owner,
    !(ctx_state_q[0] != CTX_FREE && ctx_state_q[1] != CTX_FREE && ctx_slot_q[0] == ctx_slot_q[1]))
  `ERW_ASSERT(
    a_frm_done_loading,
    frm_done_valid_i && !frm_done_i.dropped && !recv_proc_q && !frm_done_i.enc |-> ctx_state_q[frm_done_i.ctx] == CTX_LOAD)
  `ERW_ASSERT_KNOWN(a_last_lat_known, frm_last_i, frm_last_lat_i)
  `ERW_ASSERT(a_last_lat_counted, frm_last_i |-> frm_last_lat_i != '0)
  `ERW_ASSERT(
    a_last_wait_ahead,
    frm_last_i |-> frm_last_lat_i == '1 ? last_wait == '1 : last_wait == frm_last_lat_i + 1'b1)
  for (genvar c = 0; c < NUM_CTX; c++) begin : g_lat_asserts
    `ERW_ASSERT(a_lat_low_full, ctx_lat_low_full_q[c] == &ctx_lat_q[c][LAT_HALF-1:0])
    `ERW_ASSERT(a_lat_high_full, ctx_lat_high_full_q[c] == &ctx_lat_q[c][LAT_W-1:LAT_HALF])
    `ERW_ASSERT(a_lat_load_fill, ctx_lat_load_q[c] |-> ctx_state_q[c] == CTX_FILL)
    `ERW_ASSERT(a_busy_state, ctx_busy_o[c] == (ctx_state_q[c] != CTX_FREE))
    `ERW_ASSERT(a_status_kind,
                ctx_status_q[c] inside {ST_OK, ST_DECODE_FAIL, ST_STOP_STALL, ST_STOP_THRESHOLD,
                                        ST_STOP_FROZEN, ST_FRAME_LENGTH})
    `ERW_ASSERT(a_rule_decoded,
                ctx_rule_q[c] != RULE_NONE |-> ctx_status_q[c] inside {ST_OK, ST_STOP_STALL,
                                                                       ST_STOP_THRESHOLD, ST_STOP_FROZEN})
  end
  for (genvar p = 0; p < NUM_PROC; p++) begin : g_wait_asserts
    `ERW_ASSERT(a_proc_wait_low_full, proc_wait_low_full_q[p] == &proc_wait_q[p][LAT_HALF-1:0])
    `ERW_ASSERT(a_proc_wait_high_full,
                proc_wait_high_full_q[p] == &proc_wait_q[p][LAT_W-1:LAT_HALF])
  end
  `ERW_ASSERT(a_one_reserve, !(ctx_state_q[0] == CTX_RESERVE && ctx_state_q[1] == CTX_RESERVE))
  `ERW_ASSERT(a_reserve_proc, ctx_state_q[resv_ctx] == CTX_RESERVE |-> recv_proc_q && recv_resv_q)
  `ERW_ASSERT(a_load_done_fill, hl_done_i |-> load_busy_q && ctx_state_q[load_ctx_q] == CTX_FILL)
  `ERW_ASSERT(a_dec_done_decoding, dec_done_valid_i |-> ctx_state_q[dec_done_i.ctx] == CTX_DECODE)
  `ERW_ASSERT(
    a_out_done_output,
    out_done_valid_i && !out_done_i.slot[SLOT_W-1] |-> ctx_state_q[out_done_i.ctx] == CTX_OUTPUT)
  `ERW_ASSERT_HANDSHAKE(a_dec_cmd_stable, dec_cmd_valid_o, dec_cmd_ready_i, dec_cmd_o)
  `ERW_ASSERT(a_dec_offer_alone, $rose(dec_cmd_valid_o) |-> $past(!(|ctx_decoding)))
  `ERW_ASSERT(a_dec_offered_decoding, dec_cmd_valid_o |-> ctx_state_q[dec_cmd_o.ctx] == CTX_DECODE)
  `ERW_ASSERT(a_dec_done_slot, dec_done_valid_i |-> dec_done_i.slot == ctx_slot_q[dec_done_i.ctx])
  `ERW_ASSERT(
    a_out_done_slot,
    out_done_valid_i && !out_done_i.slot[SLOT_W-1] |-> out_done_i.slot == ctx_slot_q[out_done_i.ctx])

endmodule
