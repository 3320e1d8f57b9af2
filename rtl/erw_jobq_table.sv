// =============================================================================
// erw_jobq_table.sv : job table, frame matching and decode contexts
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
  output logic      [NUM_CODES-1:0] code_lock_o,
  output logic                      idle_o,
  output logic      [  NUM_CTX-1:0] ctx_busy_o,
  output logic                      drop_o,

  input  logic                   frm_head_valid_i,
  input  logic      [SLOT_W-1:0] frm_slot_i,
  input  logic      [ SEQ_W-1:0] frm_seq_i,
  output logic                   frm_act_valid_o,
  output frm_act_t               frm_act_o,
  input  logic                   frm_last_i,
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
  input  logic              free_valid_i,
  input  logic [SLOT_W-1:0] free_slot_i,

  input  logic [ NUM_PROC-1:0]            harq_valid_i,
  input  logic [ NUM_PROC-1:0]            harq_q32_i,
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

  typedef enum logic [2:0] {
    ENC_FREE,
    ENC_LOAD,
    ENC_BUSY,
    ENC_OUTPUT,
    ENC_FINISH
  } enc_state_e;

  typedef enum logic [1:0] {
    HEAD_WAIT,
    HEAD_ACCEPT,
    HEAD_DROP
  } head_act_e;

  // ===========================================================================
  // Job table
  // ===========================================================================

  job_state_e [NUM_SLOTS-1:0]                job_state_q;
  logic       [NUM_SLOTS-1:0]                job_bad_q;
  class_e     [NUM_SLOTS-1:0]                job_class_q;
  logic       [NUM_SLOTS-1:0][         31:0] job_tag_q;
  logic       [NUM_SLOTS-1:0][    SEQ_W-1:0] job_seq_q;
  logic       [NUM_SLOTS-1:0][   CODE_W-1:0] job_code_q;
  code_hdr_t  [NUM_SLOTS-1:0]                job_hdr_q;
  logic       [NUM_SLOTS-1:0]                job_nc2_q;
  logic       [NUM_SLOTS-1:0][   ITER_W-1:0] job_cap_q;
  logic       [NUM_SLOTS-1:0]                job_et_disable_q;
  logic       [NUM_SLOTS-1:0][      E_W-1:0] job_e_q;
  logic       [NUM_SLOTS-1:0][         15:0] job_k0_q;
  logic       [NUM_SLOTS-1:0][         15:0] job_s_q;
  logic       [NUM_SLOTS-1:0][         15:0] job_p_q;
  logic       [NUM_SLOTS-1:0][TIMEOUT_W-1:0] job_wait_q;
  logic       [NUM_SLOTS-1:0]                job_combine_q;
  logic       [NUM_SLOTS-1:0][    POS_W-1:0] job_n_q;
  logic       [NUM_SLOTS-1:0]                job_harq_reset_q;
  logic       [ NUM_PROC-1:0][    LAT_W-1:0] job_last_q;

  // ===========================================================================
  // Contexts
  // ===========================================================================

  ctx_state_e [  NUM_CTX-1:0]                ctx_state_q;
  logic       [  NUM_CTX-1:0][   SLOT_W-1:0] ctx_slot_q;
  class_e     [  NUM_CTX-1:0]                ctx_class_q;
  status_e    [  NUM_CTX-1:0]                ctx_status_q;
  logic       [  NUM_CTX-1:0][   ITER_W-1:0] ctx_iters_q;
  logic       [  NUM_CTX-1:0][    LAT_W-1:0] ctx_lat_q;
  logic       [  NUM_CTX-1:0]                ctx_lat_run_q;
  logic                                      recv_proc_q;
  logic       [   SLOT_W-1:0]                recv_slot_q;
  logic                                      recv_resv_q;
  logic       [    LAT_W-1:0]                now_q;
  logic                                      load_busy_q;
  logic                                      load_ctx_q;
  logic                                      bind_older_q;
  logic                                      out_older_q;
  logic                                      recv_ctx_q;

  // ===========================================================================
  // Encoder
  // ===========================================================================

  enc_state_e                                enc_state_q;
  logic       [   SLOT_W-1:0]                enc_slot_q;
  status_e                                   enc_status_q;
  logic       [    LAT_W-1:0]                enc_lat_q;
  logic                                      enc_lat_run_q;
  logic                                      recv_enc_q;
  logic                                      enc_cand;
  logic                                      enc_cand_q;
  logic       [  NUM_CTX-1:0]                enc_older_q;
  logic       [  NUM_CTX-1:0]                enc_older_d;
  logic       [  NUM_CTX-1:0]                ctx_decoded_q;
  logic                                      enc_first;
  logic                                      head_enc;
  logic                                      enc_wait;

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
  logic       [  NUM_CTX-1:0]                ctx_free;
  logic       [  NUM_CTX-1:0]                preemptable;
  logic       [  NUM_CTX-1:0]                dispatch;
  logic                                      any_free;
  logic                                      any_preempt;
  logic                                      free_ctx;
  logic                                      victim_ctx;
  logic                                      ctx_wait;
  logic                                      head_expired;
  logic       [TIMEOUT_W-1:0]                head_wait_q;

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
  // Contexts claimed by HARQ jobs
  // ===========================================================================

  // A free context goes first to a reserving urgent frame, then to the first
  // ready job unless a frame of a higher class starts. A ready urgent job
  // without one preempts a loaded job of a lower class.
  logic                 sel_valid;
  logic   [ PROC_W-1:0] sel_proc;
  class_e               sel_class;
  logic   [NUM_CTX-1:0] ctx_loaded;
  logic   [NUM_CTX-1:0] ready_victims;
  logic                 head_start;
  logic                 claim_resv;
  logic                 claim_ready;
  logic                 claim_preempt;
  logic                 claim_ctx;
  logic   [NUM_CTX-1:0] claim_mask;
  logic                 ready_victim;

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

  assign head_start   = frm_head_valid_i && !frm_act_valid_o && head_matched && !head_bad;
  assign ready_victim = pick_victim(ready_victims, ctx_class_q, bind_older_q);

  if (HAS_HARQ) begin : g_claim
    assign claim_resv    = recv_proc_q && !recv_resv_q && |ctx_free &&
                           job_class_q[recv_slot_q] == CLASS_URGENT &&
                           !(frm_done_valid_i && !frm_done_i.dropped);
    assign claim_ready   = !claim_resv && sel_valid && |ctx_free &&
                           !(head_start && head_class < sel_class);
    assign claim_preempt = !claim_resv && sel_valid && !(|ctx_free) && sel_class == CLASS_URGENT &&
                           |ready_victims;
  end else begin : g_no_claim
    assign claim_resv    = 1'b0;
    assign claim_ready   = 1'b0;
    assign claim_preempt = 1'b0;

    logic unused_claim;
    assign unused_claim = ^{recv_proc_q, recv_resv_q, recv_slot_q, sel_valid, sel_proc, sel_class,
                            ready_victim, head_start};
  end

  assign claim_ctx  = claim_preempt ? ready_victim : !ctx_free[0];
  assign claim_mask = (claim_resv || claim_ready || claim_preempt) ? NUM_CTX'(1) << claim_ctx : '0;

  // A context handed to the decoder in this cycle cannot be preempted
  for (genvar c = 0; c < NUM_CTX; c++) begin : g_ctx_avail
    assign preemptable[c] = ctx_loaded[c] && ctx_class_q[c] > head_class && !claim_mask[c];
  end

  assign any_free    = |(ctx_free & ~claim_mask);
  assign any_preempt = |preemptable;
  assign free_ctx    = !(ctx_free[0] && !claim_mask[0]);
  assign victim_ctx  = pick_victim(preemptable, ctx_class_q, bind_older_q);

  // Encode frames wait for the encoder only, never for a context. With HARQ
  // built a decode frame never waits either. The match is formed per slot,
  // not through the head mux, because it gates every frame-missing timer.
  logic [NUM_SLOTS-1:0] slot_head;

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_slot_head
    assign slot_head[s] = frm_slot_i == SLOT_W'(s) && job_state_q[s] == JOB_WAIT &&
                          job_seq_q[s] == frm_seq_i && !job_bad_q[s];
  end

  assign head_enc = frm_slot_i[SLOT_W-1];
  assign enc_wait = frm_head_valid_i && |slot_head[NUM_SLOTS-1:NUM_SLOTS/2] &&
                    enc_state_q != ENC_FREE;
  assign ctx_wait = !HAS_HARQ && frm_head_valid_i && |slot_head[NUM_SLOTS/2-1:0] &&
                    !any_free && !any_preempt &&
                    !(head_class != CLASS_URGENT && |urgent_waiting);

  // A combining frame starts from its process only when the process holds
  // the same code size, otherwise from zero vectors with harq_reset set
  if (HAS_HARQ) begin : g_head_harq
    logic [PROC_W-1:0] head_proc;

    assign head_proc = frm_slot_i[PROC_W-1:0];
    assign head_harq = !frm_slot_i[SLOT_W-1] && job_combine_q[frm_slot_i];
    assign head_combine    = head_harq && harq_valid_i[head_proc] &&
                             harq_q32_i[head_proc] == job_hdr_q[frm_slot_i].q32 &&
                             harq_n_i[head_proc] == job_n_q[frm_slot_i];
    assign head_harq_reset = head_harq && !head_combine;
  end else begin : g_no_head_harq
    assign head_harq       = 1'b0;
    assign head_combine    = 1'b0;
    assign head_harq_reset = 1'b0;

    logic unused_harq;
    assign unused_harq = ^{harq_valid_i, harq_q32_i, harq_n_i, job_combine_q, job_n_q, head_harq};
  end

  assign head_expired = cfg_i.frame_timeout != '0 && head_wait_q >= cfg_i.frame_timeout;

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
        head_push = 1'b1;
      end else if (head_enc) begin
        if (HAS_ENC && enc_state_q == ENC_FREE) begin
          head_act = HEAD_ACCEPT;
        end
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
                  (!head_push || push_ready_i);

  // Unmatched frames age, frames that wait for a context do not
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_wait_q <= '0;
    end else if (!frm_head_valid_i || frm_act_valid_o) begin
      head_wait_q <= '0;
    end else if (!head_matched && head_wait_q != '1) begin
      head_wait_q <= head_wait_q + 1'b1;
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
  // Decode dispatch
  // ===========================================================================

  logic     [NUM_CTX-1:0] ctx_ready;
  logic     [NUM_CTX-1:0] ctx_urgent;
  logic     [NUM_CTX-1:0] ctx_decoding;
  logic                   dec_ctx;
  logic                   dec_offer;
  logic                   dec_valid_q;
  dec_cmd_t               dec_cmd_q;

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_dec
    assign ctx_ready[c]    = ctx_state_q[c] == CTX_READY;
    assign ctx_urgent[c]   = ctx_class_q[c] == CLASS_URGENT;
    assign ctx_decoding[c] = ctx_state_q[c] == CTX_DECODE;
    assign dispatch[c]     = dec_offer && dec_ctx == 1'(c);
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
      dec_cmd_q.code       <= job_code_q[ctx_slot_q[dec_ctx]];
      dec_cmd_q.hdr        <= job_hdr_q[ctx_slot_q[dec_ctx]];
      dec_cmd_q.nc2        <= job_nc2_q[ctx_slot_q[dec_ctx]];
      dec_cmd_q.cap        <= job_cap_q[ctx_slot_q[dec_ctx]];
      dec_cmd_q.et_disable <= job_et_disable_q[ctx_slot_q[dec_ctx]];
      dec_cmd_q.offset     <= cfg_i.offset;
    end else if (dec_cmd_ready_i) begin
      dec_valid_q <= 1'b0;
    end
  end

  assign dec_cmd_valid_o = dec_valid_q;
  assign dec_cmd_o       = dec_cmd_q;

  // ===========================================================================
  // Output dispatch
  // ===========================================================================

  logic                   out_cmd_valid_q;
  out_cmd_t               out_cmd_q;
  logic     [NUM_CTX-1:0] ctx_decoded;
  logic                   out_ctx;
  logic                   out_start;
  logic                   out_fire;

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_out
    assign ctx_decoded[c] = ctx_state_q[c] == CTX_DECODED;
  end

  assign out_ctx   = (&ctx_decoded) ? out_older_q : !ctx_decoded[0];
  assign out_start = !out_cmd_valid_q && (|ctx_decoded || enc_first) && push_ready_i;
  assign out_fire  = out_cmd_valid_q && out_cmd_ready_i;

  // The encoder goes ahead of a context only when it became ready in an
  // earlier cycle; in the same cycle the contexts go first
  assign enc_cand  = HAS_ENC && enc_state_q == ENC_BUSY && enc_ready_i;

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_enc_order
    assign enc_older_d[c] = (enc_cand && !enc_cand_q) ? !ctx_decoded[c] :
                            (ctx_decoded[c] && !ctx_decoded_q[c]) ? enc_cand_q :
                            enc_older_q[c];
  end

  assign enc_first = enc_cand && &(~ctx_decoded | enc_older_d);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enc_cand_q    <= 1'b0;
      enc_older_q   <= '0;
      ctx_decoded_q <= '0;
    end else begin
      enc_cand_q    <= enc_cand;
      enc_older_q   <= enc_older_d;
      ctx_decoded_q <= ctx_decoded;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_cmd_valid_q <= 1'b0;
      out_cmd_q       <= '0;
    end else begin
      if (out_start && enc_first) begin
        out_cmd_valid_q <= 1'b1;
        out_cmd_q.ctx   <= 1'b0;
        out_cmd_q.enc   <= 1'b1;
        out_cmd_q.slot  <= enc_slot_q;
        out_cmd_q.seq   <= job_seq_q[enc_slot_q];
        out_cmd_q.hdr   <= job_hdr_q[enc_slot_q];
        out_cmd_q.s     <= job_s_q[enc_slot_q];
      end else if (out_start) begin
        out_cmd_valid_q <= 1'b1;
        out_cmd_q.ctx   <= out_ctx;
        out_cmd_q.enc   <= 1'b0;
        out_cmd_q.slot  <= ctx_slot_q[out_ctx];
        out_cmd_q.seq   <= job_seq_q[ctx_slot_q[out_ctx]];
        out_cmd_q.hdr   <= job_hdr_q[ctx_slot_q[out_ctx]];
        out_cmd_q.s     <= job_s_q[ctx_slot_q[out_ctx]];
      end else if (out_fire) begin
        out_cmd_valid_q <= 1'b0;
      end
    end
  end

  assign out_cmd_valid_o = out_cmd_valid_q;
  assign out_cmd_o       = out_cmd_q;

  // ===========================================================================
  // Completions
  // ===========================================================================

  logic [  NUM_CTX-1:0] ctx_finish;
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

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_finish
    assign ctx_finish[c] = ctx_state_q[c] == CTX_FINISH;
  end

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_expired
    assign wait_over[s] = cfg_i.frame_timeout != '0 && job_wait_q[s] >= cfg_i.frame_timeout;
    assign job_expired[s] = (job_state_q[s] == JOB_WAIT && wait_over[s]) ||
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

  assign expired_any  = |job_expired;

  // One record per cycle: frame answer, then contexts, then timeouts
  assign push_head    = decide && head_push;
  assign push_ctx     = !push_head && |ctx_finish && push_ready_i;
  assign push_ctx_sel = !ctx_finish[0];
  assign push_enc     = !push_head && !push_ctx && enc_state_q == ENC_FINISH && push_ready_i;
  assign push_timeout = !decide && !push_ctx && !push_enc && expired_any && push_ready_i;

  always_comb begin
    push_slot = expired_slot;
    if (push_head) begin
      push_slot = head_preempt ? ctx_slot_q[head_ctx] : frm_slot_i;
    end else if (push_ctx) begin
      push_slot = ctx_slot_q[push_ctx_sel];
    end else if (push_enc) begin
      push_slot = enc_slot_q;
    end
  end

  always_comb begin
    push_o      = '0;
    push_o.tag  = job_tag_q[push_slot];
    push_o.slot = push_slot;
    push_o.seq  = job_seq_q[push_slot];
    if (push_head) begin
      push_o.status = head_status;
    end else if (push_ctx) begin
      push_o.status = ctx_status_q[push_ctx_sel];
      push_o.iters = ctx_iters_q[push_ctx_sel];
      push_o.unsat = ctx_status_q[push_ctx_sel] == ST_DECODE_FAIL;
      push_o.harq_reset = job_harq_reset_q[push_slot];
      push_o.latency = ctx_status_q[push_ctx_sel] inside {ST_OK, ST_DECODE_FAIL} ?
                       ctx_lat_q[push_ctx_sel] : '0;
    end else if (push_enc) begin
      push_o.status  = enc_status_q;
      push_o.latency = enc_status_q == ST_OK ? enc_lat_q : '0;
    end else if (job_state_q[push_slot] == JOB_FAILED) begin
      push_o.status     = ST_FRAME_LENGTH;
      push_o.harq_reset = job_harq_reset_q[push_slot];
    end else begin
      push_o.status = job_bad_q[push_slot] ? ST_DESC_INVALID : ST_FRAME_MISSING;
    end
  end

  assign push_valid_o = push_head || push_ctx || push_enc || push_timeout;

  // ===========================================================================
  // Job table update
  // ===========================================================================

  // ===========================================================================
  // HARQ jobs waiting for a context
  // ===========================================================================

  logic   [NUM_PROC-1:0] ready_now;
  logic   [NUM_PROC-1:0] ready_set;
  class_e [NUM_PROC-1:0] ready_class;
  logic                  resv_ctx;
  logic                  proc_end;
  logic   [  SLOT_W-1:0] head_victim_slot;
  logic   [  SLOT_W-1:0] claim_victim_slot;

  assign resv_ctx          = ctx_state_q[1] == CTX_RESERVE;
  assign proc_end          = frm_done_valid_i && !frm_done_i.dropped && recv_proc_q;
  assign head_victim_slot  = ctx_slot_q[head_ctx];
  assign claim_victim_slot = ctx_slot_q[claim_ctx];

  always_comb begin
    ready_set = '0;
    if (HAS_HARQ) begin
      if (proc_end && !frm_done_i.len_err && !recv_resv_q) begin
        ready_set[recv_slot_q[PROC_W-1:0]] = 1'b1;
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
      .sel_class_o(sel_class)
    );
  end else begin : g_no_ready
    assign sel_valid = 1'b0;
    assign sel_proc  = '0;
    assign sel_class = CLASS_URGENT;

    logic unused_ready;
    assign unused_ready = ^{ready_set, ready_class};
  end

  assign harq_ready_o = ready_now;

  // Frame-missing timers run only while the head frame is not held back for
  // a context, because only then could the block accept the missing frame.
  logic wait_run;

  assign wait_run = !ctx_wait && !enc_wait;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_state_q      <= {NUM_SLOTS{JOB_FREE}};
      job_bad_q        <= '0;
      job_class_q      <= {NUM_SLOTS{CLASS_URGENT}};
      job_tag_q        <= '0;
      job_seq_q        <= '0;
      job_code_q       <= '0;
      job_hdr_q        <= '0;
      job_nc2_q        <= '0;
      job_cap_q        <= '0;
      job_et_disable_q <= '0;
      job_e_q          <= '0;
      job_k0_q         <= '0;
      job_s_q          <= '0;
      job_p_q          <= '0;
      job_wait_q       <= '0;
      job_combine_q    <= '0;
      job_n_q          <= '0;
      job_harq_reset_q <= '0;
      job_last_q       <= '0;
    end else begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (job_state_q[s] == JOB_WAIT && wait_run && job_wait_q[s] != '1) begin
          job_wait_q[s] <= job_wait_q[s] + 1'b1;
        end
      end

      if (new_valid_i) begin
        job_state_q[new_desc_i.slot]      <= JOB_CHECK;
        job_class_q[new_desc_i.slot]      <= new_class_i;
        job_tag_q[new_desc_i.slot]        <= new_desc_i.tag;
        job_seq_q[new_desc_i.slot]        <= new_desc_i.seq;
        job_code_q[new_desc_i.slot]       <= new_desc_i.code;
        job_hdr_q[new_desc_i.slot]        <= new_hdr_i;
        job_nc2_q[new_desc_i.slot]        <= new_desc_i.nc == 2'd2;
        job_cap_q[new_desc_i.slot]        <= new_desc_i.cap;
        job_et_disable_q[new_desc_i.slot] <= new_desc_i.et_disable;
        job_e_q[new_desc_i.slot]          <= new_desc_i.e;
        job_k0_q[new_desc_i.slot]         <= new_desc_i.k0;
        job_s_q[new_desc_i.slot]          <= new_desc_i.s;
        job_p_q[new_desc_i.slot]          <= new_desc_i.p;
        job_combine_q[new_desc_i.slot]    <= HAS_HARQ && new_desc_i.harq_combine;
      end

      // N comes from the check pipeline, which has already multiplied it out
      if (chk_valid_i) begin
        job_state_q[chk_slot_i] <= JOB_WAIT;
        job_bad_q[chk_slot_i]   <= chk_bad_i;
        job_wait_q[chk_slot_i]  <= '0;
        job_n_q[chk_slot_i]     <= chk_n_i;
      end

      if (decide && head_act == HEAD_ACCEPT) begin
        job_state_q[frm_slot_i]      <= head_proc_only ? JOB_PROC : JOB_BOUND;
        job_harq_reset_q[frm_slot_i] <= head_harq_reset;
      end

      if (frm_last_i && !recv_slot_q[SLOT_W-1]) begin
        job_last_q[recv_slot_q[PROC_W-1:0]] <= now_q;
      end

      if (proc_end) begin
        if (frm_done_i.len_err) begin
          job_state_q[recv_slot_q] <= JOB_FAILED;
        end else begin
          job_state_q[recv_slot_q] <= recv_resv_q ? JOB_BOUND : JOB_READY;
        end
      end

      if (HAS_HARQ && decide && head_preempt) begin
        job_state_q[head_victim_slot] <= JOB_READY;
      end

      if (claim_preempt) begin
        job_state_q[claim_victim_slot] <= JOB_READY;
      end

      if (claim_ready || claim_preempt) begin
        job_state_q[{1'b0, sel_proc}] <= JOB_BOUND;
      end

      if (push_valid_o) begin
        job_state_q[push_slot] <= JOB_DONE;
      end

      if (free_valid_i) begin
        job_state_q[free_slot_i] <= JOB_FREE;
      end
    end
  end

  // ===========================================================================
  // Context update
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_state_q   <= {NUM_CTX{CTX_FREE}};
      ctx_slot_q    <= '0;
      ctx_class_q   <= {NUM_CTX{CLASS_URGENT}};
      ctx_status_q  <= {NUM_CTX{ST_OK}};
      ctx_iters_q   <= '0;
      ctx_lat_q     <= '0;
      ctx_lat_run_q <= '0;
      bind_older_q  <= 1'b0;
      out_older_q   <= 1'b0;
      recv_ctx_q    <= 1'b0;
      recv_proc_q   <= 1'b0;
      recv_slot_q   <= '0;
      recv_resv_q   <= 1'b0;
      now_q         <= '0;
    end else begin
      now_q <= now_q + 1'b1;

      for (int c = 0; c < NUM_CTX; c++) begin
        if (ctx_lat_run_q[c] && ctx_lat_q[c] != '1) begin
          ctx_lat_q[c] <= ctx_lat_q[c] + 1'b1;
        end
      end

      if (frm_last_i && !recv_proc_q && !recv_enc_q) begin
        ctx_lat_q[recv_ctx_q]     <= '0;
        ctx_lat_run_q[recv_ctx_q] <= 1'b1;
      end

      // Claims come first in the bind order of the cycle
      if (claim_resv) begin
        ctx_state_q[claim_ctx] <= CTX_RESERVE;
        ctx_slot_q[claim_ctx]  <= recv_slot_q;
        ctx_class_q[claim_ctx] <= CLASS_URGENT;
        recv_resv_q            <= 1'b1;
        bind_older_q           <= !claim_ctx;
      end

      if (claim_ready || claim_preempt) begin
        ctx_state_q[claim_ctx]   <= CTX_FILL;
        ctx_slot_q[claim_ctx]    <= {1'b0, sel_proc};
        ctx_class_q[claim_ctx]   <= sel_class;
        ctx_iters_q[claim_ctx]   <= '0;
        ctx_lat_q[claim_ctx]     <= now_q - job_last_q[sel_proc];
        ctx_lat_run_q[claim_ctx] <= 1'b1;
        bind_older_q             <= !claim_ctx;
      end

      if (proc_end) begin
        recv_proc_q <= 1'b0;
        recv_resv_q <= 1'b0;
        if (recv_resv_q) begin
          ctx_state_q[resv_ctx] <= frm_done_i.len_err ? CTX_FREE : CTX_FILL;
          if (!frm_done_i.len_err) begin
            ctx_iters_q[resv_ctx]   <= '0;
            ctx_lat_q[resv_ctx]     <= now_q - job_last_q[recv_slot_q[PROC_W-1:0]];
            ctx_lat_run_q[resv_ctx] <= 1'b1;
          end
        end
      end

      if (decide && head_act == HEAD_ACCEPT) begin
        recv_proc_q <= head_proc_only;
        recv_slot_q <= frm_slot_i;
        recv_resv_q <= 1'b0;
      end

      if (decide && head_act == HEAD_ACCEPT && !head_proc_only && !head_enc) begin
        ctx_state_q[head_ctx]   <= CTX_LOAD;
        ctx_slot_q[head_ctx]    <= frm_slot_i;
        ctx_class_q[head_ctx]   <= head_class;
        ctx_iters_q[head_ctx]   <= '0;
        ctx_lat_q[head_ctx]     <= '0;
        ctx_lat_run_q[head_ctx] <= 1'b0;
        bind_older_q            <= !head_ctx;
        recv_ctx_q              <= head_ctx;
      end

      // Reports on dropped frames carry no context and are ignored
      if (frm_done_valid_i && !frm_done_i.dropped && !recv_proc_q && !frm_done_i.enc &&
          ctx_state_q[frm_done_i.ctx] == CTX_LOAD) begin
        if (frm_done_i.len_err) begin
          ctx_state_q[frm_done_i.ctx]   <= CTX_FINISH;
          ctx_status_q[frm_done_i.ctx]  <= ST_FRAME_LENGTH;
          ctx_lat_q[frm_done_i.ctx]     <= '0;
          ctx_lat_run_q[frm_done_i.ctx] <= 1'b0;
        end else begin
          ctx_state_q[frm_done_i.ctx] <= CTX_READY;
        end
      end

      if (hl_done_i) begin
        ctx_state_q[load_ctx_q] <= CTX_READY;
      end

      if (dec_offer) begin
        ctx_state_q[dec_ctx] <= CTX_DECODE;
      end

      if (dec_done_valid_i && ctx_state_q[dec_done_i.ctx] == CTX_DECODE) begin
        ctx_state_q[dec_done_i.ctx] <= CTX_DECODED;
        ctx_iters_q[dec_done_i.ctx] <= dec_done_i.iters;
        ctx_status_q[dec_done_i.ctx] <= dec_done_i.ok ? ST_OK : ST_DECODE_FAIL;
        out_older_q <= ctx_decoded[!dec_done_i.ctx] ? !dec_done_i.ctx : dec_done_i.ctx;
      end

      if (out_fire && !out_cmd_q.enc) begin
        ctx_state_q[out_cmd_q.ctx] <= CTX_OUTPUT;
      end

      if (out_done_valid_i && !out_done_i.slot[SLOT_W-1] &&
          ctx_state_q[out_done_i.ctx] == CTX_OUTPUT) begin
        ctx_state_q[out_done_i.ctx]   <= CTX_FINISH;
        ctx_lat_run_q[out_done_i.ctx] <= 1'b0;
      end

      if (push_ctx) begin
        ctx_state_q[push_ctx_sel] <= CTX_FREE;
      end
    end
  end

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
  assign load_hdr  = job_hdr_q[ctx_slot_q[load_pick]];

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

  // ===========================================================================
  // Encoder update
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enc_state_q   <= ENC_FREE;
      enc_slot_q    <= '0;
      enc_status_q  <= ST_OK;
      enc_lat_q     <= '0;
      enc_lat_run_q <= 1'b0;
      recv_enc_q    <= 1'b0;
    end else begin
      if (enc_lat_run_q && enc_lat_q != '1) begin
        enc_lat_q <= enc_lat_q + 1'b1;
      end

      if (decide && head_act == HEAD_ACCEPT) begin
        recv_enc_q <= head_enc;
        if (head_enc) begin
          enc_state_q   <= ENC_LOAD;
          enc_slot_q    <= frm_slot_i;
          enc_status_q  <= ST_OK;
          enc_lat_q     <= '0;
          enc_lat_run_q <= 1'b0;
        end
      end

      if (frm_last_i && recv_enc_q) begin
        enc_lat_q     <= '0;
        enc_lat_run_q <= 1'b1;
      end

      if (frm_done_valid_i && !frm_done_i.dropped && frm_done_i.enc && enc_state_q == ENC_LOAD) begin
        if (frm_done_i.len_err) begin
          enc_state_q   <= ENC_FINISH;
          enc_status_q  <= ST_FRAME_LENGTH;
          enc_lat_q     <= '0;
          enc_lat_run_q <= 1'b0;
        end else begin
          enc_state_q <= ENC_BUSY;
        end
      end

      if (out_fire && out_cmd_q.enc) begin
        enc_state_q <= ENC_OUTPUT;
      end

      if (out_done_valid_i && out_done_i.slot[SLOT_W-1] && enc_state_q == ENC_OUTPUT) begin
        enc_state_q   <= ENC_FINISH;
        enc_lat_run_q <= 1'b0;
      end

      if (push_enc) begin
        enc_state_q <= ENC_FREE;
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
  logic [ POS_W-1:0] harq_end_n_q;
  logic [SLOT_W-1:0] done_slot;

  assign done_slot = recv_proc_q ? recv_slot_q : ctx_slot_q[frm_done_i.ctx];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      harq_end_q      <= 1'b0;
      harq_end_proc_q <= '0;
      harq_end_ok_q   <= 1'b0;
      harq_end_q32_q  <= 1'b0;
      harq_end_n_q    <= '0;
    end else begin
      harq_end_q <= HAS_HARQ && frm_done_valid_i && !frm_done_i.dropped && !frm_done_i.enc &&
                    (recv_proc_q || ctx_state_q[frm_done_i.ctx] == CTX_LOAD) &&
                    !done_slot[SLOT_W-1];
      if (frm_done_valid_i) begin
        harq_end_proc_q <= done_slot[PROC_W-1:0];
        harq_end_ok_q   <= !frm_done_i.len_err;
        harq_end_q32_q  <= job_hdr_q[done_slot].q32;
        harq_end_n_q    <= job_n_q[done_slot];
      end
    end
  end

  assign harq_end_o      = harq_end_q;
  assign harq_end_proc_o = harq_end_proc_q;
  assign harq_end_ok_o   = harq_end_ok_q;
  assign harq_end_q32_o  = harq_end_q32_q;
  assign harq_end_n_o    = harq_end_n_q;

  // ===========================================================================
  // Status
  // ===========================================================================

  always_comb begin
    code_lock_o = '0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      slot_free_o[s] = job_state_q[s] == JOB_FREE;
      if (job_state_q[s] != JOB_FREE) begin
        code_lock_o[job_code_q[s]] = 1'b1;
      end
    end
  end

  assign idle_o = &slot_free_o;

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_busy
    assign ctx_busy_o[c] = ctx_state_q[c] != CTX_FREE;
  end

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
        if (ctx_state_q[c] != CTX_FREE && ctx_slot_q[c] == SLOT_W'(s)) holders++;
      end
      if (enc_state_q != ENC_FREE && enc_slot_q == SLOT_W'(s)) holders++;
      // A job writing its process only may hold a reserved context
      if (job_state_q[s] == JOB_PROC) begin
        if (holders > 1) job_one_place = 1'b0;
      end else if (holders != int'(job_state_q[s] == JOB_BOUND)) begin
        job_one_place = 1'b0;
      end
    end
  end

  `ERW_ASSERT(
    a_ctx_one_owner,
    !(ctx_state_q[0] != CTX_FREE && ctx_state_q[1] != CTX_FREE && ctx_slot_q[0] == ctx_slot_q[1]))
  `ERW_ASSERT(a_job_one_place, job_one_place)
  `ERW_ASSERT(a_job_state_known, !$isunknown(job_state_q))
  `ERW_ASSERT(a_new_slot_free, new_valid_i |-> job_state_q[new_desc_i.slot] == JOB_FREE)
  `ERW_ASSERT(a_chk_in_check, chk_valid_i |-> job_state_q[chk_slot_i] == JOB_CHECK)
  `ERW_ASSERT(a_free_done, free_valid_i |-> job_state_q[free_slot_i] == JOB_DONE)
  `ERW_ASSERT(a_push_ready, push_valid_o |-> push_ready_i)
  `ERW_ASSERT(a_push_live,
              push_valid_o |-> job_state_q[push_slot] inside {JOB_WAIT, JOB_BOUND, JOB_FAILED})
  `ERW_ASSERT(
    a_frm_done_loading,
    frm_done_valid_i && !frm_done_i.dropped && !recv_proc_q |-> (frm_done_i.enc ? enc_state_q == ENC_LOAD : ctx_state_q[frm_done_i.ctx] == CTX_LOAD))
  `ERW_ASSERT(a_one_reserve, !(ctx_state_q[0] == CTX_RESERVE && ctx_state_q[1] == CTX_RESERVE))
  `ERW_ASSERT(a_reserve_proc, ctx_state_q[resv_ctx] == CTX_RESERVE |-> recv_proc_q && recv_resv_q)
  `ERW_ASSERT(a_load_done_fill, hl_done_i |-> load_busy_q && ctx_state_q[load_ctx_q] == CTX_FILL)
  if (HAS_HARQ) begin : g_harq_asserts
    `ERW_ASSERT(a_no_preempted_harq, push_valid_o |-> push_o.status != ST_PREEMPTED)
  end
  `ERW_ASSERT(a_dec_done_decoding, dec_done_valid_i |-> ctx_state_q[dec_done_i.ctx] == CTX_DECODE)
  `ERW_ASSERT(
    a_out_done_output,
    out_done_valid_i |-> (out_done_i.slot[SLOT_W-1] ? enc_state_q == ENC_OUTPUT : ctx_state_q[out_done_i.ctx] == CTX_OUTPUT))
  `ERW_ASSERT_HANDSHAKE(a_head_stable, frm_head_valid_i, frm_act_valid_o, {frm_slot_i, frm_seq_i})
  `ERW_ASSERT_HANDSHAKE(a_out_cmd_stable, out_cmd_valid_o, out_cmd_ready_i, out_cmd_o)
  `ERW_ASSERT_HANDSHAKE(a_dec_cmd_stable, dec_cmd_valid_o, dec_cmd_ready_i, dec_cmd_o)
  `ERW_ASSERT(a_dec_offer_alone, $rose(dec_cmd_valid_o) |-> $past(!(|ctx_decoding)))
  `ERW_ASSERT(a_dec_offered_decoding, dec_cmd_valid_o |-> ctx_state_q[dec_cmd_o.ctx] == CTX_DECODE)
  `ERW_ASSERT(a_dec_done_slot, dec_done_valid_i |-> dec_done_i.slot == ctx_slot_q[dec_done_i.ctx])
  `ERW_ASSERT(
    a_out_done_slot,
    out_done_valid_i |-> out_done_i.slot == (out_done_i.slot[SLOT_W-1] ? enc_slot_q : ctx_slot_q[out_done_i.ctx]))
  `ERW_ASSERT(a_act_on_head, frm_act_valid_o |-> frm_head_valid_i)
`endif

endmodule
