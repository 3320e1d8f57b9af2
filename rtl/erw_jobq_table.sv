// =============================================================================
// erw_jobq_table.sv : job table, frame answers and completions
// =============================================================================

`include "erw_assert.svh"

module erw_jobq_table
  import erw_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input csr_cfg_t cfg_i,

  input  logic                      new_valid_i,
  input  desc_t                     new_desc_i,
  input  class_e                    new_class_i,
  input  code_hdr_t                 new_hdr_i,
  input  logic                      chk_valid_i,
  input  logic      [   SLOT_W-1:0] chk_slot_i,
  input  logic                      chk_bad_i,
  input  logic      [    POS_W-1:0] chk_n_i,
  output logic      [NUM_SLOTS-1:0] slot_free_o,
  output logic      [ NUM_PROC-1:0] slot_live_o,
  output logic      [NUM_CODES-1:0] code_lock_next_o,
  output logic                      idle_o,
  output logic      [  NUM_CTX-1:0] ctx_busy_o,
  output logic                      drop_o,

  input  logic                   frm_head_valid_i,
  input  logic      [SLOT_W-1:0] frm_slot_i,
  input  logic      [ SEQ_W-1:0] frm_seq_i,
  output logic                   frm_act_valid_o,
  output frm_act_t               frm_act_o,
  input  logic                   frm_last_i,
  input  logic      [ LAT_W-1:0] frm_last_lat_i,
  input  logic                   frm_done_valid_i,
  input  frm_done_t              frm_done_i,

  output logic      dec_cmd_valid_o,
  input  logic      dec_cmd_ready_i,
  output dec_cmd_t  dec_cmd_o,
  input  logic      dec_done_valid_i,
  input  dec_done_t dec_done_i,

  output logic      out_cmd_valid_o,
  input  logic      out_cmd_ready_i,
  output out_cmd_t  out_cmd_o,
  input  logic      out_done_valid_i,
  input  out_done_t out_done_i,

  input logic enc_ready_i,

  output logic              push_valid_o,
  output cpl_t              push_o,
  input  logic              push_ready_i,
  input  logic [  SLOT_W:0] push_free_i,
  input  logic              free_valid_i,
  input  logic [SLOT_W-1:0] free_slot_i,

  input  logic [ NUM_PROC-1:0]            harq_valid_i,
  input  logic [ NUM_PROC-1:0]            harq_q32_i,
  input  logic [ NUM_PROC-1:0][  Z_W-1:0] harq_z_i,
  input  logic [ NUM_PROC-1:0][POS_W-1:0] harq_n_i,
  output logic [ NUM_PROC-1:0]            harq_ready_o,
  output logic                            hl_start_o,
  output logic [   PROC_W-1:0]            hl_proc_o,
  output logic [HARQ_ROW_AW:0]            hl_rows_o,
  output logic                            hl_ctx_o,
  output logic                            hl_q32_o,
  input  logic                            hl_done_i,
  output logic                            harq_end_o,
  output logic [   PROC_W-1:0]            harq_end_proc_o,
  output logic                            harq_end_ok_o,
  output logic                            harq_end_q32_o,
  output logic [      Z_W-1:0]            harq_end_z_o,
  output logic [    POS_W-1:0]            harq_end_n_o
);

  // A job holds its slot from entry until its record is written or dropped
  typedef enum logic [2:0] {
    JOB_FREE,
    JOB_CHECK,
    JOB_WAIT,
    JOB_BOUND,
    JOB_DONE,
    JOB_PROC,
    JOB_READY,
    JOB_FAILED
  } job_state_e;

  typedef enum logic [1:0] {
    HEAD_WAIT,
    HEAD_ACCEPT,
    HEAD_DROP
  } head_act_e;

  localparam int WaitHalf = TIMEOUT_W / 2;
  localparam logic [WaitHalf-1:0] HalfNearFull = {{(WaitHalf - 1) {1'b1}}, 1'b0};

  // ===========================================================================
  // Job table
  // ===========================================================================

  job_state_e [NUM_SLOTS-1:0]                job_state_q;
  job_state_e [NUM_SLOTS-1:0]                job_state_d;
  logic       [NUM_SLOTS-1:0]                job_bad_q;
  class_e     [NUM_SLOTS-1:0]                job_class_q;
  logic       [NUM_SLOTS-1:0][         31:0] job_tag_q;
  logic       [NUM_SLOTS-1:0][    SEQ_W-1:0] job_seq_q;
  logic       [NUM_SLOTS-1:0][   CODE_W-1:0] job_code_q;
  code_hdr_t  [NUM_SLOTS-1:0]                job_hdr_q;
  logic       [NUM_SLOTS-1:0]                job_nc2_q;
  logic       [NUM_SLOTS-1:0][   ITER_W-1:0] job_cap_q;
  logic       [NUM_SLOTS-1:0]                job_et_disable_q;
  logic       [NUM_SLOTS-1:0][ ET_SET_W-1:0] job_et_set_q;
  logic       [NUM_SLOTS-1:0][      E_W-1:0] job_e_q;
  logic       [NUM_SLOTS-1:0][         15:0] job_k0_q;
  logic       [NUM_SLOTS-1:0][         15:0] job_s_q;
  logic       [NUM_SLOTS-1:0][         15:0] job_p_q;
  logic       [NUM_SLOTS-1:0][TIMEOUT_W-1:0] job_wait_q;
  logic       [NUM_SLOTS-1:0]                job_wait_low_full_q;
  logic       [NUM_SLOTS-1:0]                job_wait_high_full_q;
  logic       [NUM_SLOTS-1:0]                job_combine_q;
  logic       [NUM_SLOTS-1:0][    POS_W-1:0] job_n_q;
  logic       [NUM_SLOTS-1:0]                job_harq_reset_q;

  // ===========================================================================
  // Frame at the stream head
  // ===========================================================================

  job_state_e                                head_state;
  class_e                                    head_class;
  logic       [    SEQ_W-1:0]                head_seq_gap;
  logic                                      head_matched;
  logic                                      head_older;
  logic                                      head_bad;
  logic       [NUM_SLOTS-1:0]                urgent_waiting;
  logic                                      any_free;
  logic                                      any_preempt;
  logic                                      free_ctx;
  logic                                      victim_ctx;
  logic                                      ctx_wait;
  logic                                      head_expired;
  logic       [TIMEOUT_W-1:0]                head_wait_q;
  logic                                      head_wait_low_full_q;
  logic                                      head_wait_high_full_q;

  head_act_e                                 head_act;
  logic                                      head_ctx;
  logic                                      head_preempt;
  status_e                                   head_status;
  logic                                      head_push;
  logic                                      head_drop_count;
  logic                                      decide;
  logic                                      head_harq;
  logic                                      head_proc_only;
  logic                                      head_combine;
  logic                                      head_harq_reset;

  assign head_state   = job_state_q[frm_slot_i];
  assign head_class   = job_class_q[frm_slot_i];
  assign head_bad     = job_bad_q[frm_slot_i];
  assign head_seq_gap = job_seq_q[frm_slot_i] - frm_seq_i;
  assign head_matched = head_state == JOB_WAIT && head_seq_gap == '0;
  assign head_older   = head_state == JOB_WAIT && head_seq_gap != '0 && !head_seq_gap[SEQ_W-1];

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_urgent
    assign urgent_waiting[s] = job_state_q[s] == JOB_WAIT && job_class_q[s] == CLASS_URGENT &&
                               !job_bad_q[s] && s < NUM_SLOTS / 2;
  end

  // ===========================================================================
  // Contexts and encoder
  // ===========================================================================

  logic                               sel_valid;
  logic    [ PROC_W-1:0]              sel_proc;
  class_e                             sel_class;
  logic                               ready_pend;
  logic                               choice_wait;
  logic                               head_start;
  logic                               accept;
  logic                               claim_ready;
  logic                               claim_preempt;
  logic                               claim_ctx;
  logic                               recv_proc;
  logic                               recv_resv;
  logic    [ SLOT_W-1:0]              recv_slot;
  logic                               proc_end;
  logic    [NUM_CTX-1:0]              ctx_busy;
  logic    [NUM_CTX-1:0]              ctx_decoding;
  logic    [NUM_CTX-1:0]              ctx_decoded;
  logic    [NUM_CTX-1:0]              ctx_finish;
  logic    [NUM_CTX-1:0][ SLOT_W-1:0] ctx_slot;
  status_e [NUM_CTX-1:0]              ctx_status;
  logic    [NUM_CTX-1:0][ ITER_W-1:0] ctx_iters;
  rule_e   [NUM_CTX-1:0]              ctx_rule;
  logic    [NUM_CTX-1:0][UNSAT_W-1:0] ctx_u_last;
  logic    [NUM_CTX-1:0][  LAT_W-1:0] ctx_lat;
  logic    [NUM_CTX-1:0]              ctx_decode_status;
  logic                               recv_enc;
  logic                               enc_free;
  logic                               enc_finish;
  logic    [ SLOT_W-1:0]              enc_slot;
  status_e                            enc_status;
  logic    [  LAT_W-1:0]              enc_lat;
  logic                               out_fire;
  logic                               head_enc;
  logic                               enc_take;
  logic                               enc_wait;
  logic                               ctx_full;
  logic                               ctx_choice;
  logic                               push_wait;
  logic                               head_pending;
  logic                               head_room;
  logic                               old_any;
  logic                               old_enc;
  logic                               out_room;

  assign head_start = frm_head_valid_i && !frm_act_valid_o && head_matched && !head_bad;

  // Encode frames wait for the encoder only, never for a context. With HARQ
  // built a decode frame waits only while the ready choice is withheld. The
  // match is formed per slot, not through the head mux, because it gates
  // every frame-missing timer.
  logic [NUM_SLOTS-1:0] slot_match;
  logic [NUM_SLOTS-1:0] slot_head;
  logic [NUM_SLOTS-1:0] slot_bad;
  logic [NUM_SLOTS-1:0] bad_pending;

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_slot_head
    assign slot_match[s] = frm_slot_i == SLOT_W'(s) && job_state_q[s] == JOB_WAIT &&
                           job_seq_q[s] == frm_seq_i;
    assign slot_head[s] = slot_match[s] && !job_bad_q[s];
  end

  // The next encode frame is taken in the cycle that writes the record of the
  // job before, and a head that pushes a record of its own is no encode frame
  assign head_enc = frm_slot_i[SLOT_W-1];
  assign enc_take = enc_free || (push_ready_i && (old_any ? old_enc : enc_finish && !(|ctx_finish)));
  assign enc_wait = frm_head_valid_i && |slot_head[NUM_SLOTS-1:NUM_SLOTS/2] && !enc_take;

  // Without HARQ a decode frame that finds no free context either waits for
  // one or answers with a PREEMPTED record, for its victim or for itself
  assign ctx_full = !HAS_HARQ && frm_head_valid_i && |slot_head[NUM_SLOTS/2-1:0] && !any_free;
  assign ctx_choice = any_preempt || (head_class != CLASS_URGENT && |urgent_waiting);
  assign ctx_wait = ctx_full && !ctx_choice;

  // An answer with a record waits for room, and all timers stop meanwhile
  assign push_wait = frm_head_valid_i && !frm_act_valid_o && !head_room &&
                     (|slot_bad || (ctx_full && ctx_choice));

  // A decode frame waits while the ready choice catches up with the ready set
  assign choice_wait = HAS_HARQ && ready_pend && frm_head_valid_i && |slot_head[NUM_SLOTS/2-1:0];

  // A combining frame starts from its process only when the process holds
  // the same code size, otherwise from zero vectors with harq_reset set
  if (HAS_HARQ) begin : g_head_harq
    logic [PROC_W-1:0] head_proc;

    assign head_proc = frm_slot_i[PROC_W-1:0];
    assign head_harq = !frm_slot_i[SLOT_W-1] && job_combine_q[frm_slot_i];
    assign head_combine    = head_harq && harq_valid_i[head_proc] &&
                             harq_q32_i[head_proc] == job_hdr_q[frm_slot_i].q32 &&
                             harq_z_i[head_proc] == job_hdr_q[frm_slot_i].z &&
                             harq_n_i[head_proc] == job_n_q[frm_slot_i];
    assign head_harq_reset = head_harq && !head_combine;
  end else begin : g_no_head_harq
    assign head_harq       = 1'b0;
    assign head_combine    = 1'b0;
    assign head_harq_reset = 1'b0;

    logic unused_harq;
    assign unused_harq = ^{harq_valid_i, harq_q32_i, harq_z_i, harq_n_i, job_combine_q, job_n_q,
                           head_harq};
  end

  // Timeout compares, by halves
  function automatic logic wait_reached(input logic [TIMEOUT_W-1:0] count,
                                        input logic [TIMEOUT_W-1:0] limit);
    logic high_above;
    logic high_equal;
    logic low_reached;
    high_above  = count[TIMEOUT_W-1:WaitHalf] > limit[TIMEOUT_W-1:WaitHalf];
    high_equal  = count[TIMEOUT_W-1:WaitHalf] == limit[TIMEOUT_W-1:WaitHalf];
    low_reached = count[WaitHalf-1:0] >= limit[WaitHalf-1:0];
    return limit != '0 && (high_above || (high_equal && low_reached));
  endfunction

  assign head_expired = wait_reached(head_wait_q, cfg_i.frame_timeout);

  always_comb begin
    head_act        = HEAD_WAIT;
    head_ctx        = free_ctx;
    head_preempt    = 1'b0;
    head_status     = ST_DESC_INVALID;
    head_push       = 1'b0;
    head_drop_count = 1'b0;
    head_proc_only  = 1'b0;
    if (head_matched) begin
      if (head_bad) begin
        head_act  = HEAD_DROP;
        head_push = !bad_pending[frm_slot_i];
      end else if (head_enc) begin
        if (HAS_ENC && enc_take) begin
          head_act = HEAD_ACCEPT;
        end
      end else if (HAS_HARQ && ready_pend) begin
        head_act = HEAD_WAIT;
      end else if (any_free) begin
        head_act = HEAD_ACCEPT;
      end else if (any_preempt) begin
        head_act     = HEAD_ACCEPT;
        head_ctx     = victim_ctx;
        head_preempt = 1'b1;
        head_status  = ST_PREEMPTED;
        head_push    = !HAS_HARQ;
      end else if (HAS_HARQ && !frm_slot_i[SLOT_W-1]) begin
        head_act       = HEAD_ACCEPT;
        head_proc_only = 1'b1;
      end else if (!HAS_HARQ && head_class != CLASS_URGENT && |urgent_waiting) begin
        head_act    = HEAD_DROP;
        head_status = ST_PREEMPTED;
        head_push   = 1'b1;
      end
    end else if (head_older || head_expired) begin
      head_act        = HEAD_DROP;
      head_drop_count = 1'b1;
    end
  end

  // One answer per frame head; the head changes only after the answer
  assign decide = frm_head_valid_i && !frm_act_valid_o && head_act != HEAD_WAIT &&
                  (!head_push || head_room);
  assign accept = decide && head_act == HEAD_ACCEPT;

  // Unmatched frames age, and so does the frame of a job whose own timeout
  // record waits, because that frame matches no job once the record enters
  // and its wait counts from its arrival. Other frames that wait for a
  // context do not age. The high half steps from a registered all-ones flag
  // of the low half, and the two flags together mark saturation.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_wait_q           <= '0;
      head_wait_low_full_q  <= 1'b0;
      head_wait_high_full_q <= 1'b0;
    end else if (!frm_head_valid_i || frm_act_valid_o) begin
      head_wait_q           <= '0;
      head_wait_low_full_q  <= 1'b0;
      head_wait_high_full_q <= 1'b0;
    end else if ((!head_matched || head_pending) &&
                 !(head_wait_low_full_q && head_wait_high_full_q)) begin
      head_wait_q[WaitHalf-1:0] <= head_wait_q[WaitHalf-1:0] + 1'b1;
      head_wait_low_full_q      <= head_wait_q[WaitHalf-1:0] == HalfNearFull;
      if (head_wait_low_full_q) begin
        head_wait_q[TIMEOUT_W-1:WaitHalf] <= head_wait_q[TIMEOUT_W-1:WaitHalf] + 1'b1;
        head_wait_high_full_q             <= head_wait_q[TIMEOUT_W-1:WaitHalf] == HalfNearFull;
      end
    end
  end

  // ===========================================================================
  // Answer to the frame head
  // ===========================================================================

  logic     frm_act_valid_q;
  frm_act_t frm_act_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frm_act_valid_q <= 1'b0;
      frm_act_q       <= '0;
    end else begin
      frm_act_valid_q <= decide;
      if (decide) begin
        frm_act_q.act     <= head_act == HEAD_ACCEPT ? FRM_ACCEPT : FRM_DROP;
        frm_act_q.ctx     <= head_ctx;
        frm_act_q.combine <= head_combine;
        frm_act_q.ctx_off <= head_proc_only;
        frm_act_q.hdr     <= job_hdr_q[frm_slot_i];
        frm_act_q.enc     <= head_enc;
        frm_act_q.code    <= job_code_q[frm_slot_i];
        frm_act_q.e       <= job_e_q[frm_slot_i];
        frm_act_q.k0      <= job_k0_q[frm_slot_i];
        frm_act_q.s       <= job_s_q[frm_slot_i];
        frm_act_q.p       <= job_p_q[frm_slot_i];
      end
    end
  end

  assign frm_act_valid_o = frm_act_valid_q;
  assign frm_act_o       = frm_act_q;

  logic drop_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_q <= 1'b0;
    end else begin
      drop_q <= decide && head_drop_count;
    end
  end

  assign drop_o = drop_q;

  // ===========================================================================
  // Completions
  // ===========================================================================

  logic [NUM_SLOTS-1:0] wait_over;
  logic [NUM_SLOTS-1:0] job_expired;
  logic                 expired_any;
  logic [   SLOT_W-1:0] expired_slot;
  logic                 push_head;
  logic                 push_ctx;
  logic                 push_ctx_sel;
  logic                 push_timeout;
  logic                 push_enc;
  logic [   SLOT_W-1:0] push_slot;

  // A job whose frame waited at the stream head at the last edge keeps its
  // frame, also when a lower FRAME_TIMEOUT is written meanwhile. The flag is
  // registered to keep the head match off the completion order logic.
  logic [NUM_SLOTS-1:0] head_held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_held_q <= '0;
    end else begin
      head_held_q <= frm_head_valid_i && !frm_act_valid_o ? slot_match : '0;
    end
  end

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_expired
    assign wait_over[s] = wait_reached(job_wait_q[s], cfg_i.frame_timeout);
    assign job_expired[s] = (job_state_q[s] == JOB_WAIT && wait_over[s] && !head_held_q[s]) ||
                            job_state_q[s] == JOB_FAILED;
  end

  always_comb begin
    expired_slot = '0;
    for (int s = NUM_SLOTS - 1; s >= 0; s--) begin
      if (job_expired[s]) begin
        expired_slot = SLOT_W'(s);
      end
    end
  end

  assign expired_any = |job_expired;

  // ===========================================================================
  // Completion order
  // ===========================================================================

  // A completion is found at the edge at which its context, the encoder or
  // the job table first holds it, and it waits there until its record is
  // pushed. A timed-out job stays found until its record is pushed or its
  // frame is taken. cpl_older_q orders the slots of waiting completions by
  // the edge at which they were found, and those found at one edge in the
  // order of the pushes below. One bit per pair of slots i < j is set when
  // slot i goes first.
  localparam int Pairs = NUM_SLOTS * (NUM_SLOTS - 1) / 2;

  logic [  NUM_CTX-1:0][NUM_SLOTS-1:0] ctx_pend;
  logic [NUM_SLOTS-1:0]                enc_pend;
  logic [NUM_SLOTS-1:0]                pend;
  logic [NUM_SLOTS-1:0]                pend_new;
  logic [NUM_SLOTS-1:0]                pend_old;
  logic [    Pairs-1:0]                cpl_older_q;
  logic [NUM_SLOTS-1:0]                first;
  logic [NUM_SLOTS-1:0]                second;
  logic [   SLOT_W-1:0]                first_slot;
  logic [   SLOT_W-1:0]                second_slot;
  logic [NUM_SLOTS-1:0]                pend_prev_q;
  logic [   SLOT_W-1:0]                old_slot_q;
  logic                                old_ok;
  logic [  NUM_CTX-1:0]                old_ctx;
  logic                                old_tab;
  logic                                push_pend;
  logic                                pend_ctx;
  logic                                pend_enc;
  logic [   SLOT_W-1:0]                pend_slot;
  logic [   SLOT_W-1:0]                head_slot;
  cpl_t                                pend_rec;
  cpl_t                                head_rec;
  logic [     SLOT_W:0]                pend_count;

  function automatic int pair(input int i, input int j);
    return i * NUM_SLOTS - i * (i + 1) / 2 + j - i - 1;
  endfunction

  function automatic logic older(input logic [Pairs-1:0] o, input int i, input int j);
    return i < j ? o[pair(i, j)] : !o[pair(j, i)];
  endfunction

  // Of two completions found at one edge, slot i goes before slot j
  function automatic logic new_before(input int i, input int j);
    return ctx_pend[0][i] || (ctx_pend[1][i] && !ctx_pend[0][j]) ||
           (enc_pend[i] && job_expired[j]) || (job_expired[i] && job_expired[j] && i < j);
  endfunction

  // Whether one and whether two of the bits are set, by a balanced tree
  function automatic logic [1:0] one_two(input logic [NUM_SLOTS-1:0] bits);
    logic [NUM_SLOTS-1:0] one;
    logic [NUM_SLOTS-1:0] two;
    one = bits;
    two = '0;
    for (int w = NUM_SLOTS / 2; w >= 1; w /= 2) begin
      for (int k = 0; k < w; k++) begin
        two[k] = two[2*k] || two[2*k+1] || (one[2*k] && one[2*k+1]);
        one[k] = one[2*k] || one[2*k+1];
      end
    end
    return {two[0], one[0]};
  endfunction

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_pend
    for (genvar c = 0; c < NUM_CTX; c++) begin : g_ctx
      assign ctx_pend[c][s] = ctx_finish[c] && ctx_slot[c] == SLOT_W'(s);
    end
    assign enc_pend[s] = enc_finish && enc_slot == SLOT_W'(s);
    assign pend[s]     = ctx_pend[0][s] || ctx_pend[1][s] || enc_pend[s] || job_expired[s] ||
                         (pend_prev_q[s] && job_state_q[s] == JOB_WAIT);
    assign pend_new[s] = pend[s] && !pend_prev_q[s];
    // The same as pend && pend_prev_q, without the timer compare
    assign pend_old[s] = pend_prev_q[s] && (ctx_pend[0][s] || ctx_pend[1][s] || enc_pend[s] ||
                                            job_state_q[s] inside {JOB_WAIT, JOB_FAILED});
  end

  // The head job's own record waits
  assign head_pending = |(slot_match & pend_prev_q);

  // A bad job whose record waits drops its frame without a record, and the
  // waiting record completes the job. The answer takes the flag through the
  // head mux, which is shorter than the slot match.
  assign bad_pending  = job_bad_q & pend_prev_q;

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_slot_bad
    assign slot_bad[s] = slot_match[s] && job_bad_q[s] && !pend_prev_q[s];
  end

  // The first and second waiting completion of this cycle, those found
  // earlier before those found at the last edge
  always_comb begin
    for (int i = 0; i < NUM_SLOTS; i++) begin
      logic [NUM_SLOTS-1:0] ahead;
      logic [          1:0] count;
      ahead = '0;
      for (int j = 0; j < NUM_SLOTS; j++) begin
        if (j != i) begin
          ahead[j] = pend_old[j] && (!pend_old[i] || older(cpl_older_q, j, i)) ||
            pend_new[j] && pend_new[i] && new_before(j, i);
        end
      end
      count     = one_two(ahead);
      first[i]  = pend[i] && !count[0];
      second[i] = pend[i] && count == 2'b01;
    end
    first_slot  = '0;
    second_slot = '0;
    for (int i = 0; i < NUM_SLOTS; i++) begin
      if (first[i]) first_slot |= SLOT_W'(i);
      if (second[i]) second_slot |= SLOT_W'(i);
    end
    pend_count = '0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      pend_count += (SLOT_W + 1)'(pend[s]);
    end
  end

  // A record of a waiting completion is always of the first one, so the
  // oldest of the next cycle is the second when a record is pushed now
  assign push_pend = push_ctx || push_enc || push_timeout;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_prev_q <= '0;
      cpl_older_q <= '0;
      old_slot_q  <= '0;
    end else begin
      pend_prev_q <= pend;
      old_slot_q  <= push_pend ? second_slot : first_slot;
      for (int i = 0; i < NUM_SLOTS; i++) begin
        for (int j = i + 1; j < NUM_SLOTS; j++) begin
          if (pend_new[i] && pend_new[j]) begin
            cpl_older_q[pair(i, j)] <= new_before(i, j);
          end else if (pend_new[j]) begin
            cpl_older_q[pair(i, j)] <= 1'b1;
          end else if (pend_new[i]) begin
            cpl_older_q[pair(i, j)] <= 1'b0;
          end
        end
      end
    end
  end

  // The oldest completion found before this cycle comes from registers. A
  // timed-out job chosen there may have had its frame answered at the last
  // edge; then nothing is pushed in this cycle.
  for (genvar c = 0; c < NUM_CTX; c++) begin : g_old_ctx
    assign old_ctx[c] = ctx_finish[c] && ctx_slot[c] == old_slot_q;
  end

  assign old_any = |pend_old;
  assign old_enc = enc_finish && enc_slot == old_slot_q;
  assign old_tab = !(|old_ctx) && !old_enc && job_state_q[old_slot_q] inside {JOB_WAIT, JOB_FAILED};
  assign old_ok = |old_ctx || old_enc || old_tab;

  // A packet starts only while the queue has room for its record besides the
  // completions that wait
  assign out_room = push_free_i > pend_count;

  // One record per cycle: the oldest completion that waits from an earlier
  // cycle, else the frame answer, then contexts, the encoder and timeouts.
  // The frame answer goes only when no completion of another job waits from
  // an earlier cycle, and it replaces the head job's own timeout record.
  // Only a matched head pushes, so the head slot stands for the head job.
  // With HARQ only a bad job's drop pushes, and only while its own record
  // does not wait, so old_any is enough there.
  if (HAS_HARQ) begin : g_head_room
    assign head_room = push_ready_i && !old_any;
  end else begin : g_head_room_own
    assign head_room = push_ready_i && !(|(pend_old & ~(NUM_SLOTS'(1) << frm_slot_i)));
  end

  // The record that waits to go first comes from registers, and the frame
  // answer takes its place late in the cycle
  assign pend_ctx = old_any ? |old_ctx : |ctx_finish;
  assign pend_enc = !pend_ctx && (old_any ? old_enc : enc_finish);
  assign pend_slot    = old_any ? old_slot_q : pend_ctx ? ctx_slot[push_ctx_sel] :
                        pend_enc ? enc_slot : expired_slot;
  assign head_slot = head_preempt ? ctx_slot[head_ctx] : frm_slot_i;

  assign push_head = decide && head_push;
  assign push_ctx = push_ready_i && pend_ctx && (old_any || !push_head);
  assign push_ctx_sel = old_any ? old_ctx[1] : !ctx_finish[0];
  assign push_enc = push_ready_i && pend_enc && (old_any || !push_head);
  assign push_timeout = !decide && push_ready_i && !pend_ctx && !pend_enc &&
                        (old_any ? old_tab : expired_any);
  assign push_slot = push_head ? head_slot : pend_slot;

  // Statuses of a decode that ran, whose output is delivered
  for (genvar c = 0; c < NUM_CTX; c++) begin : g_decode_status
    assign ctx_decode_status[c] = ctx_status[c] inside {ST_OK, ST_DECODE_FAIL, ST_STOP_STALL,
                                                        ST_STOP_THRESHOLD, ST_STOP_FROZEN};
  end

  always_comb begin
    pend_rec      = '0;
    pend_rec.tag  = job_tag_q[pend_slot];
    pend_rec.slot = pend_slot;
    pend_rec.seq  = job_seq_q[pend_slot];
    if (pend_ctx) begin
      pend_rec.status     = ctx_status[push_ctx_sel];
      pend_rec.iters      = ctx_iters[push_ctx_sel];
      pend_rec.unsat      = ctx_decode_status[push_ctx_sel] && ctx_status[push_ctx_sel] != ST_OK;
      pend_rec.harq_reset = job_harq_reset_q[pend_slot];
      pend_rec.rule       = ctx_rule[push_ctx_sel];
      pend_rec.u_last     = ctx_u_last[push_ctx_sel];
      pend_rec.latency    = ctx_decode_status[push_ctx_sel] ? ctx_lat[push_ctx_sel] : '0;
    end else if (pend_enc) begin
      pend_rec.status  = enc_status;
      pend_rec.latency = enc_status == ST_OK ? enc_lat : '0;
    end else if (job_state_q[pend_slot] == JOB_FAILED) begin
      pend_rec.status     = ST_FRAME_LENGTH;
      pend_rec.harq_reset = job_harq_reset_q[pend_slot];
    end else begin
      pend_rec.status = job_bad_q[pend_slot] ? ST_DESC_INVALID : ST_FRAME_MISSING;
    end
    head_rec        = '0;
    head_rec.tag    = job_tag_q[head_slot];
    head_rec.slot   = head_slot;
    head_rec.seq    = job_seq_q[head_slot];
    head_rec.status = head_status;
    push_o          = push_head ? head_rec : pend_rec;
  end

  assign push_valid_o = push_head || push_ctx || push_enc || push_timeout;

  // ===========================================================================
  // HARQ jobs waiting for a context
  // ===========================================================================

  logic   [NUM_PROC-1:0] ready_now;
  logic   [NUM_PROC-1:0] ready_set;
  class_e [NUM_PROC-1:0] ready_class;
  logic   [  SLOT_W-1:0] head_victim_slot;
  logic   [  SLOT_W-1:0] claim_victim_slot;

  assign head_victim_slot  = ctx_slot[head_ctx];
  assign claim_victim_slot = ctx_slot[claim_ctx];

  always_comb begin
    ready_set = '0;
    if (HAS_HARQ) begin
      if (proc_end && !frm_done_i.len_err && !recv_resv) begin
        ready_set[recv_slot[PROC_W-1:0]] = 1'b1;
      end
      if (decide && head_preempt) begin
        ready_set[head_victim_slot[PROC_W-1:0]] = 1'b1;
      end
      if (claim_preempt) begin
        ready_set[claim_victim_slot[PROC_W-1:0]] = 1'b1;
      end
    end
    for (int p = 0; p < NUM_PROC; p++) begin
      ready_now[p]   = job_state_q[p] == JOB_READY;
      ready_class[p] = job_class_q[p];
    end
  end

  if (HAS_HARQ) begin : g_ready
    erw_jobq_ready u_ready (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .ready_i    (ready_now),
      .set_i      (ready_set),
      .class_i    (ready_class),
      .hold_i     (claim_ready || claim_preempt),
      .sel_valid_o(sel_valid),
      .sel_proc_o (sel_proc),
      .sel_class_o(sel_class),
      .pend_o     (ready_pend)
    );
  end else begin : g_no_ready
    assign sel_valid  = 1'b0;
    assign sel_proc   = '0;
    assign sel_class  = CLASS_URGENT;
    assign ready_pend = 1'b0;

    logic unused_ready;
    assign unused_ready = ^{ready_set, ready_class};
  end


  // Frame-missing timers stop while the head frame waits for a context, for
  // the encoder or for room for the record of its answer, because no missing
  // frame can be taken before that answer goes.
  logic wait_run;

  assign wait_run = !ctx_wait && !enc_wait && !choice_wait && !push_wait;

  // Job states, in the order of their updates within a cycle
  always_comb begin
    job_state_d = job_state_q;

    if (new_valid_i) begin
      job_state_d[new_desc_i.slot] = JOB_CHECK;
    end

    if (chk_valid_i) begin
      job_state_d[chk_slot_i] = JOB_WAIT;
    end

    if (accept) begin
      job_state_d[frm_slot_i] = head_proc_only ? JOB_PROC : JOB_BOUND;
    end

    if (proc_end) begin
      if (frm_done_i.len_err) begin
        job_state_d[recv_slot] = JOB_FAILED;
      end else begin
        job_state_d[recv_slot] = recv_resv ? JOB_BOUND : JOB_READY;
      end
    end

    if (HAS_HARQ && decide && head_preempt) begin
      job_state_d[head_victim_slot] = JOB_READY;
    end

    if (claim_preempt) begin
      job_state_d[claim_victim_slot] = JOB_READY;
    end

    if (claim_ready || claim_preempt) begin
      job_state_d[{1'b0, sel_proc}] = JOB_BOUND;
    end

    if (push_valid_o) begin
      job_state_d[push_slot] = JOB_DONE;
    end

    if (free_valid_i) begin
      job_state_d[free_slot_i] = JOB_FREE;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_state_q          <= {NUM_SLOTS{JOB_FREE}};
      job_bad_q            <= '0;
      job_class_q          <= {NUM_SLOTS{CLASS_URGENT}};
      job_tag_q            <= '0;
      job_seq_q            <= '0;
      job_code_q           <= '0;
      job_hdr_q            <= '0;
      job_nc2_q            <= '0;
      job_cap_q            <= '0;
      job_et_disable_q     <= '0;
      job_et_set_q         <= '0;
      job_e_q              <= '0;
      job_k0_q             <= '0;
      job_s_q              <= '0;
      job_p_q              <= '0;
      job_wait_q           <= '0;
      job_wait_low_full_q  <= '0;
      job_wait_high_full_q <= '0;
      job_combine_q        <= '0;
      job_n_q              <= '0;
      job_harq_reset_q     <= '0;
    end else begin
      job_state_q <= job_state_d;

      // Frame-missing timers, split like the head timer
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (job_state_q[s] == JOB_WAIT && wait_run &&
            !(job_wait_low_full_q[s] && job_wait_high_full_q[s])) begin
          job_wait_q[s][WaitHalf-1:0] <= job_wait_q[s][WaitHalf-1:0] + 1'b1;
          job_wait_low_full_q[s]      <= job_wait_q[s][WaitHalf-1:0] == HalfNearFull;
          if (job_wait_low_full_q[s]) begin
            job_wait_q[s][TIMEOUT_W-1:WaitHalf] <= job_wait_q[s][TIMEOUT_W-1:WaitHalf] + 1'b1;
            job_wait_high_full_q[s] <= job_wait_q[s][TIMEOUT_W-1:WaitHalf] == HalfNearFull;
          end
        end
      end

      if (new_valid_i) begin
        job_class_q[new_desc_i.slot]      <= new_class_i;
        job_tag_q[new_desc_i.slot]        <= new_desc_i.tag;
        job_seq_q[new_desc_i.slot]        <= new_desc_i.seq;
        job_code_q[new_desc_i.slot]       <= new_desc_i.code;
        job_hdr_q[new_desc_i.slot]        <= new_hdr_i;
        job_nc2_q[new_desc_i.slot]        <= new_desc_i.nc == 2'd2;
        job_cap_q[new_desc_i.slot]        <= new_desc_i.cap;
        job_et_disable_q[new_desc_i.slot] <= new_desc_i.et_disable;
        job_et_set_q[new_desc_i.slot]     <= new_desc_i.et_set;
        job_e_q[new_desc_i.slot]          <= new_desc_i.e;
        job_k0_q[new_desc_i.slot]         <= new_desc_i.k0;
        job_s_q[new_desc_i.slot]          <= new_desc_i.s;
        job_p_q[new_desc_i.slot]          <= new_desc_i.p;
        job_combine_q[new_desc_i.slot]    <= HAS_HARQ && new_desc_i.harq_combine;
      end

      // N comes from the check pipeline, which has already multiplied it out
      if (chk_valid_i) begin
        job_bad_q[chk_slot_i]            <= chk_bad_i;
        job_wait_q[chk_slot_i]           <= '0;
        job_wait_low_full_q[chk_slot_i]  <= 1'b0;
        job_wait_high_full_q[chk_slot_i] <= 1'b0;
        job_n_q[chk_slot_i]              <= chk_n_i;
      end

      if (accept) begin
        job_harq_reset_q[frm_slot_i] <= head_harq_reset;
      end
    end
  end

  // ===========================================================================
  // Context and encoder units
  // ===========================================================================

  erw_jobq_ctx u_ctx (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .offset_i        (cfg_i.offset),
    .et_sets_i       (cfg_i.et_sets),
    .job_class_i     (job_class_q),
    .job_code_i      (job_code_q),
    .job_hdr_i       (job_hdr_q),
    .job_nc2_i       (job_nc2_q),
    .job_cap_i       (job_cap_q),
    .job_et_disable_i(job_et_disable_q),
    .job_et_set_i    (job_et_set_q),
    .job_n_i         (job_n_q),
    .head_start_i    (head_start),
    .head_class_i    (head_class),
    .accept_i        (accept),
    .head_proc_only_i(head_proc_only),
    .head_enc_i      (head_enc),
    .head_ctx_i      (head_ctx),
    .head_slot_i     (frm_slot_i),
    .push_ctx_i      (push_ctx),
    .push_ctx_sel_i  (push_ctx_sel),
    .recv_enc_i      (recv_enc),
    .sel_valid_i     (sel_valid),
    .sel_proc_i      (sel_proc),
    .sel_class_i     (sel_class),
    .any_free_o      (any_free),
    .any_preempt_o   (any_preempt),
    .free_ctx_o      (free_ctx),
    .victim_ctx_o    (victim_ctx),
    .claim_ready_o   (claim_ready),
    .claim_preempt_o (claim_preempt),
    .claim_ctx_o     (claim_ctx),
    .recv_proc_o     (recv_proc),
    .recv_resv_o     (recv_resv),
    .recv_slot_o     (recv_slot),
    .proc_end_o      (proc_end),
    .ctx_busy_o      (ctx_busy),
    .ctx_decoding_o  (ctx_decoding),
    .ctx_decoded_o   (ctx_decoded),
    .ctx_finish_o    (ctx_finish),
    .ctx_slot_o      (ctx_slot),
    .ctx_status_o    (ctx_status),
    .ctx_iters_o     (ctx_iters),
    .ctx_rule_o      (ctx_rule),
    .ctx_u_last_o    (ctx_u_last),
    .ctx_lat_o       (ctx_lat),
    .frm_last_i      (frm_last_i),
    .frm_last_lat_i  (frm_last_lat_i),
    .frm_done_valid_i(frm_done_valid_i),
    .frm_done_i      (frm_done_i),
    .dec_cmd_valid_o (dec_cmd_valid_o),
    .dec_cmd_ready_i (dec_cmd_ready_i),
    .dec_cmd_o       (dec_cmd_o),
    .dec_done_valid_i(dec_done_valid_i),
    .dec_done_i      (dec_done_i),
    .out_fire_i      (out_fire),
    .out_cmd_enc_i   (out_cmd_o.enc),
    .out_cmd_ctx_i   (out_cmd_o.ctx),
    .out_done_valid_i(out_done_valid_i),
    .out_done_i      (out_done_i),
    .hl_start_o      (hl_start_o),
    .hl_proc_o       (hl_proc_o),
    .hl_rows_o       (hl_rows_o),
    .hl_ctx_o        (hl_ctx_o),
    .hl_q32_o        (hl_q32_o),
    .hl_done_i       (hl_done_i),
    .harq_end_o      (harq_end_o),
    .harq_end_proc_o (harq_end_proc_o),
    .harq_end_ok_o   (harq_end_ok_o),
    .harq_end_q32_o  (harq_end_q32_o),
    .harq_end_z_o    (harq_end_z_o),
    .harq_end_n_o    (harq_end_n_o)
  );

  erw_jobq_enc u_enc (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .job_seq_i       (job_seq_q),
    .job_hdr_i       (job_hdr_q),
    .job_s_i         (job_s_q),
    .accept_i        (accept),
    .head_enc_i      (head_enc),
    .head_slot_i     (frm_slot_i),
    .push_enc_i      (push_enc),
    .out_room_i      (out_room),
    .recv_proc_i     (recv_proc),
    .recv_enc_o      (recv_enc),
    .enc_free_o      (enc_free),
    .enc_finish_o    (enc_finish),
    .enc_slot_o      (enc_slot),
    .enc_status_o    (enc_status),
    .enc_lat_o       (enc_lat),
    .ctx_decoding_i  (ctx_decoding),
    .ctx_decoded_i   (ctx_decoded),
    .ctx_slot_i      (ctx_slot),
    .frm_last_i      (frm_last_i),
    .frm_last_lat_i  (frm_last_lat_i),
    .frm_done_valid_i(frm_done_valid_i),
    .frm_done_i      (frm_done_i),
    .dec_done_valid_i(dec_done_valid_i),
    .dec_done_i      (dec_done_i),
    .enc_ready_i     (enc_ready_i),
    .out_cmd_valid_o (out_cmd_valid_o),
    .out_cmd_ready_i (out_cmd_ready_i),
    .out_cmd_o       (out_cmd_o),
    .out_fire_o      (out_fire),
    .out_done_valid_i(out_done_valid_i),
    .out_done_i      (out_done_i)
  );

  // ===========================================================================
  // Status
  // ===========================================================================

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_slot_free
    assign slot_free_o[s] = job_state_q[s] == JOB_FREE;
  end

  // The entries of the jobs in the table next cycle, for the border register
  // of the unit
  always_comb begin
    code_lock_next_o = '0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (job_state_d[s] != JOB_FREE) begin
        if (new_valid_i && new_desc_i.slot == SLOT_W'(s)) begin
          code_lock_next_o[new_desc_i.code] = 1'b1;
        end else begin
          code_lock_next_o[job_code_q[s]] = 1'b1;
        end
      end
    end
  end

  // Status bits leave from registers loaded with the next job states
  logic [NUM_PROC-1:0] slot_live_q;
  logic [NUM_PROC-1:0] harq_ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_live_q  <= '0;
      harq_ready_q <= '0;
    end else begin
      for (int p = 0; p < NUM_PROC; p++) begin
        slot_live_q[p]  <= job_state_d[p] != JOB_FREE;
        harq_ready_q[p] <= job_state_d[p] == JOB_READY;
      end
    end
  end

  assign slot_live_o  = slot_live_q;
  assign harq_ready_o = harq_ready_q;

  assign idle_o       = &slot_free_o;

  assign ctx_busy_o   = ctx_busy;

  // Settings of the other units and descriptor fields without a use here
  logic unused_table;
  assign unused_table = ^{cfg_i.enable, cfg_i.ring_base, cfg_i.ring_size, cfg_i.desc_tail,
                          cfg_i.cpl_head, cfg_i.ring_reset, cfg_i.fatal_clear, cfg_i.harq_clear,
                          new_desc_i.rsvd0, new_desc_i.rsvd1, new_desc_i.rsvd2,
                          new_desc_i.encode};

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // A job is checked, waiting, held by exactly one context, or done
  logic job_one_place;

  always_comb begin
    int holders;
    job_one_place = 1'b1;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      holders = 0;
      for (int c = 0; c < NUM_CTX; c++) begin
        if (ctx_busy[c] && ctx_slot[c] == SLOT_W'(s)) holders++;
      end
      if (!enc_free && enc_slot == SLOT_W'(s)) holders++;
      // A job writing its process only may hold a reserved context
      if (job_state_q[s] == JOB_PROC) begin
        if (holders > 1) job_one_place = 1'b0;
      end else if (holders != int'(job_state_q[s] == JOB_BOUND)) begin
        job_one_place = 1'b0;
      end
    end
  end

  `ERW_ASSERT(a_job_one_place, job_one_place)
  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_wait_asserts
    `ERW_ASSERT(a_wait_low_full, job_wait_low_full_q[s] == &job_wait_q[s][WaitHalf-1:0])
    `ERW_ASSERT(a_wait_high_full, job_wait_high_full_q[s] == &job_wait_q[s][TIMEOUT_W-1:WaitHalf])
  end
  `ERW_ASSERT(a_head_wait_low_full, head_wait_low_full_q == &head_wait_q[WaitHalf-1:0])
  `ERW_ASSERT(a_head_wait_high_full, head_wait_high_full_q == &head_wait_q[TIMEOUT_W-1:WaitHalf])
  `ERW_ASSERT(a_job_state_known, !$isunknown(job_state_q))
  `ERW_ASSERT(a_slot_live_state, slot_live_o == ~slot_free_o[NUM_PROC-1:0])
  `ERW_ASSERT(a_harq_ready_state, harq_ready_o == ready_now)
  `ERW_ASSERT(a_new_slot_free, new_valid_i |-> job_state_q[new_desc_i.slot] == JOB_FREE)
  `ERW_ASSERT(a_chk_in_check, chk_valid_i |-> job_state_q[chk_slot_i] == JOB_CHECK)
  `ERW_ASSERT(a_free_done, free_valid_i |-> job_state_q[free_slot_i] == JOB_DONE)
  `ERW_ASSERT(a_push_ready, push_valid_o |-> push_ready_i)
  `ERW_ASSERT(a_push_live,
              push_valid_o |-> job_state_q[push_slot] inside {JOB_WAIT, JOB_BOUND, JOB_FAILED})
  if (HAS_HARQ) begin : g_harq_asserts
    `ERW_ASSERT(a_no_preempted_harq, push_valid_o |-> push_o.status != ST_PREEMPTED)
  end
  `ERW_ASSERT_HANDSHAKE(a_head_stable, frm_head_valid_i, frm_act_valid_o, {frm_slot_i, frm_seq_i})
  `ERW_ASSERT(a_act_on_head, frm_act_valid_o |-> frm_head_valid_i)

  // Records enter in the order of completion: a record of a context, the
  // encoder or the job table is of a waiting completion, the oldest when one
  // waits from an earlier cycle, and a frame answer passes none of another job
  logic [NUM_SLOTS-1:0] oldest;

  always_comb begin
    for (int i = 0; i < NUM_SLOTS; i++) begin
      oldest[i] = pend_old[i];
      for (int j = 0; j < NUM_SLOTS; j++) begin
        if (j != i && pend_old[j] && older(cpl_older_q, j, i)) oldest[i] = 1'b0;
      end
    end
  end

  `ERW_ASSERT(a_cpl_one_oldest, $onehot0(oldest) && old_any == |oldest)
  `ERW_ASSERT(a_cpl_old_choice, old_any && old_ok |-> oldest[old_slot_q])
  `ERW_ASSERT(a_cpl_oldest, push_pend |-> pend[push_slot] && (!old_any || oldest[push_slot]))
  `ERW_ASSERT(a_cpl_head_alone, push_head |-> !push_pend && (pend_old & ~slot_match) == '0)
  `ERW_ASSERT(a_cpl_wait_count,
              pend_count <= (SLOT_W + 1)'(NUM_SLOTS) && (pend & slot_free_o) == '0)
  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_cpl_asserts
    `ERW_ASSERT(a_cpl_one_source, $onehot0(
                {ctx_pend[0][s], ctx_pend[1][s], enc_pend[s], job_expired[s]}))
  end

  // Timers stop in the cycles in which the head answer waits with a record,
  // and the head job keeps its count
  logic                 head_push_wait;
  logic [TIMEOUT_W-1:0] head_job_wait;

  assign head_push_wait = frm_head_valid_i && !frm_act_valid_o && head_push && !head_room;
  assign head_job_wait  = job_wait_q[frm_slot_i];

  `ERW_ASSERT(a_push_wait_exact, push_wait == head_push_wait)
  `ERW_ASSERT(a_push_wait_hold, head_push_wait |=> $stable(head_job_wait))

  // The head job's own waiting record never holds back the answer to its
  // frame, and a bad head job then drops its frame at once, uncounted
  logic head_open;
  logic other_old;

  assign head_open = frm_head_valid_i && !frm_act_valid_o && head_pending;
  assign other_old = |(pend_old & ~slot_match);

  `ERW_ASSERT(a_head_own_record,
              head_open && head_act != HEAD_WAIT && push_ready_i && !other_old |-> decide)
  `ERW_ASSERT(a_head_bad_at_once,
              head_open && head_bad |-> decide && !head_push && !head_drop_count)
`endif

endmodule
