// =============================================================================
// erw_llrin.sv : LLR stream intake and rate recovery
// =============================================================================

`include "erw_assert.svh"

module erw_llrin
  import erw_pkg::*;
(
  input  logic                              clk_i,
  input  logic                              rst_ni,

  input  logic                              s_axis_tvalid_i,
  output logic                              s_axis_tready_o,
  input  logic [LLR_DATA_W-1:0]             s_axis_tdata_i,
  input  logic [TUSER_W-1:0]                s_axis_tuser_i,
  input  logic                              s_axis_tlast_i,

  output logic                              frm_head_valid_o,
  output logic [SLOT_W-1:0]                 frm_slot_o,
  output logic [SEQ_W-1:0]                  frm_seq_o,
  input  logic                              frm_act_valid_i,
  input  frm_act_t                          frm_act_i,
  output logic                              frm_last_o,
  output logic                              frm_done_valid_o,
  output frm_done_t                         frm_done_o,

  output logic [1:0]                        ld_valid_o,
  output logic                              ld_ctx_o,
  output logic [1:0][COL_W-1:0]             ld_bank_o,
  output logic [1:0][WORD_W-1:0]            ld_word_o,
  output logic [1:0][LANES-1:0]             ld_lane_en_o,
  output logic [1:0][LANES-1:0][SYM_W-1:0]  ld_data_o,

  output logic [1:0]                        lr_valid_o,
  output logic                              lr_ctx_o,
  output logic [1:0][COL_W-1:0]             lr_bank_o,
  output logic [1:0][WORD_W-1:0]            lr_word_o,
  input  logic [1:0][LANES-1:0][SYM_W-1:0]  lr_data_i,

  output logic                              enc_start_o,
  output logic                              enc_valid_o,
  input  logic                              enc_ready_i,
  output logic [LLR_DATA_W-1:0]             enc_data_o,
  output logic                              enc_last_o,
  input  logic                              enc_done_i,
  input  logic                              enc_len_err_i
);

  localparam int BEAT_SYMS  = SYMS_PER_BEAT4;
  localparam int RING_DEPTH = 2 * BEAT_SYMS;
  localparam int RING_W     = $clog2(RING_DEPTH);
  localparam int CNT_W      = RING_W + 1;
  localparam int LEN_W      = 5;

  typedef enum logic [2:0] {
    ST_HEAD,
    ST_RUN,
    ST_DRAIN,
    ST_END,
    ST_DROP,
    ST_ENC
  } state_e;

  function automatic sym4_t sym_norm(input sym4_t cost);
    cost_t m01;
    cost_t m23;
    cost_t m;
    sym4_t r;
    m01 = (cost[0] < cost[1]) ? cost[0] : cost[1];
    m23 = (cost[2] < cost[3]) ? cost[2] : cost[3];
    m   = (m01 < m23) ? m01 : m23;
    for (int a = 0; a < Q4; a++) begin
      r[a] = cost[a] - m;
    end
    return r;
  endfunction

  // ===========================================================================
  // Frame control
  // ===========================================================================

  state_e            state_q;
  state_e            state_d;
  logic              head_valid_q;
  logic [SLOT_W-1:0] slot_q;
  logic [SEQ_W-1:0]  seq_q;
  logic              ctx_q;
  logic [E_W-1:0]    in_rem_q;
  logic              in_open_q;
  logic              done_valid_q;
  frm_done_t         done_q;

  logic              act_take;
  logic              beat;
  logic              beat_last_exp;
  logic              len_early;
  logic              len_missing;
  logic              hold_load;
  logic              walk_busy;
  logic              pipe_empty;
  logic              run_done;
  logic              end_done;
  logic              drop_done;
  logic              enc_frame;

  logic                  hold_valid_q;
  logic [LEN_W-1:0]      hold_cnt_q;
  sym4_t [BEAT_SYMS-1:0] hold_sym_q;
  logic                  hold_push;

  assign act_take      = (state_q == ST_HEAD) && head_valid_q && frm_act_valid_i;
  assign beat          = s_axis_tvalid_i && s_axis_tready_o;
  assign beat_last_exp = in_rem_q <= E_W'(BEAT_SYMS);
  assign len_early     = beat && (state_q == ST_RUN) && s_axis_tlast_i && !beat_last_exp;
  assign len_missing   = beat && (state_q == ST_RUN) && !s_axis_tlast_i && beat_last_exp;
  assign hold_load     = beat && (state_q == ST_RUN) && !len_early && !len_missing;
  assign run_done      = (state_q == ST_RUN) && !in_open_q && !walk_busy && pipe_empty;
  assign end_done      = (state_q == ST_END) && !walk_busy && pipe_empty;
  assign drop_done     = (state_q == ST_DROP) && beat && s_axis_tlast_i;

  assign enc_frame     = HAS_ENC && frm_act_i.enc;

  always_comb begin
    unique case (state_q)
      ST_RUN:   s_axis_tready_o = in_open_q && (!hold_valid_q || hold_push);
      ST_DRAIN: s_axis_tready_o = 1'b1;
      ST_DROP:  s_axis_tready_o = 1'b1;
      ST_ENC:   s_axis_tready_o = enc_ready_i;
      default:  s_axis_tready_o = 1'b0;
    endcase
  end

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      ST_HEAD: begin
        if (act_take) begin
          state_d = (frm_act_i.act == FRM_DROP) ? ST_DROP : enc_frame ? ST_ENC : ST_RUN;
        end
      end
      ST_RUN: begin
        if (len_early) begin
          state_d = ST_END;
        end else if (len_missing) begin
          state_d = ST_DRAIN;
        end else if (run_done) begin
          state_d = ST_HEAD;
        end
      end
      ST_DRAIN: begin
        if (beat && s_axis_tlast_i) begin
          state_d = ST_END;
        end
      end
      ST_END: begin
        if (end_done) begin
          state_d = ST_HEAD;
        end
      end
      ST_ENC: begin
        if (enc_done_i) begin
          state_d = ST_HEAD;
        end
      end
      default: begin
        if (drop_done) begin
          state_d = ST_HEAD;
        end
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= ST_HEAD;
      head_valid_q <= 1'b0;
      in_open_q    <= 1'b0;
      done_valid_q <= 1'b0;
      done_q       <= '0;
      slot_q       <= '0;
      seq_q        <= '0;
      ctx_q        <= 1'b0;
      in_rem_q     <= '0;
    end else begin
      state_q      <= state_d;
      head_valid_q <= (state_q == ST_HEAD) && s_axis_tvalid_i && !act_take;
      if (state_q == ST_HEAD && !head_valid_q) begin
        slot_q <= s_axis_tuser_i[SLOT_W-1:0];
        seq_q  <= s_axis_tuser_i[SLOT_W+:SEQ_W];
      end
      if (act_take) begin
        ctx_q     <= frm_act_i.ctx;
        in_rem_q  <= frm_act_i.e;
        in_open_q <= frm_act_i.act == FRM_ACCEPT;
      end else if (hold_load) begin
        in_rem_q  <= beat_last_exp ? '0 : in_rem_q - E_W'(BEAT_SYMS);
        in_open_q <= !beat_last_exp;
      end else if (len_early || len_missing) begin
        in_open_q <= 1'b0;
      end
      done_valid_q <= run_done || end_done || drop_done || (state_q == ST_ENC && enc_done_i);
      if (run_done || end_done || drop_done) begin
        done_q.ctx     <= ctx_q;
        done_q.enc     <= 1'b0;
        done_q.dropped <= drop_done;
        done_q.len_err <= end_done;
      end else if (state_q == ST_ENC && enc_done_i) begin
        done_q.ctx     <= ctx_q;
        done_q.enc     <= 1'b1;
        done_q.dropped <= 1'b0;
        done_q.len_err <= enc_len_err_i;
      end
    end
  end

  assign frm_head_valid_o = head_valid_q;
  assign frm_slot_o       = slot_q;
  assign frm_seq_o        = seq_q;
  assign frm_last_o       = beat && s_axis_tlast_i &&
                            (state_q == ST_RUN || state_q == ST_DRAIN || state_q == ST_ENC);
  assign frm_done_valid_o = done_valid_q;
  assign frm_done_o       = done_q;

  // ===========================================================================
  // Held beat, normalized vectors
  // ===========================================================================

  logic [CNT_W-1:0] count_q;
  logic [LEN_W-1:0] pop_len;

  assign hold_push = hold_valid_q &&
                     ((CNT_W + 1)'(count_q) - (CNT_W + 1)'(pop_len) + (CNT_W + 1)'(hold_cnt_q) <=
                      (CNT_W + 1)'(RING_DEPTH));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_valid_q <= 1'b0;
    end else if (act_take) begin
      hold_valid_q <= 1'b0;
    end else if (hold_load) begin
      hold_valid_q <= 1'b1;
    end else if (hold_push) begin
      hold_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (hold_load) begin
      hold_cnt_q <= beat_last_exp ? LEN_W'(in_rem_q) : LEN_W'(BEAT_SYMS);
      for (int i = 0; i < BEAT_SYMS; i++) begin
        hold_sym_q[i] <= sym_norm(s_axis_tdata_i[i*SYM4_W+:SYM4_W]);
      end
    end
  end

  // ===========================================================================
  // Symbol ring
  // ===========================================================================

  logic [RING_DEPTH-1:0][SYM4_W-1:0] ring_q;
  logic [RING_W-1:0]                 ring_head_q;
  logic [RING_W-1:0]                 ring_tail_q;
  logic [RING_W-1:0]                 window_base;
  sym4_t [2*LANES-1:0]               window;

  logic              walk_issue;
  logic              walk_new;
  logic              walk_add;
  logic              walk_sure;
  logic [LANE_W-1:0] walk_lane;
  logic [LEN_W-1:0]  walk_len;
  logic [1:0]        walk_word_en;
  logic [1:0][COL_W-1:0]  walk_bank;
  logic [1:0][WORD_W-1:0] walk_word;

  assign pop_len = (walk_issue && walk_new) ? walk_len : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_head_q <= '0;
      ring_tail_q <= '0;
      count_q     <= '0;
    end else if (act_take) begin
      ring_head_q <= '0;
      ring_tail_q <= '0;
      count_q     <= '0;
    end else begin
      ring_head_q <= ring_head_q + RING_W'(pop_len);
      ring_tail_q <= hold_push ? ring_tail_q + RING_W'(hold_cnt_q) : ring_tail_q;
      count_q     <= count_q - CNT_W'(pop_len) + (hold_push ? CNT_W'(hold_cnt_q) : '0);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int j = 0; j < RING_DEPTH; j++) begin
      logic [RING_W-1:0] offset;
      offset = RING_W'(j) - ring_tail_q;
      if (hold_push && LEN_W'(offset) < hold_cnt_q) begin
        ring_q[j] <= hold_sym_q[offset[RING_W-2:0]];
      end
    end
  end

  // Symbols lined up with the lanes of the chunk's first word
  assign window_base = ring_head_q - RING_W'(walk_lane);

  always_comb begin
    for (int s = 0; s < 2 * LANES; s++) begin
      window[s] = ring_q[window_base+RING_W'(s)];
    end
  end

  // ===========================================================================
  // Walker and update pipeline
  // ===========================================================================

  erw_llrin_walk u_walk (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .start_i   (act_take && frm_act_i.act == FRM_ACCEPT && !enc_frame),
    .act_i     (frm_act_i),
    .abort_i   (state_q == ST_DRAIN || state_q == ST_END),
    .avail_i   (count_q),
    .busy_o    (walk_busy),
    .issue_o   (walk_issue),
    .new_o     (walk_new),
    .add_o     (walk_add),
    .sure_o    (walk_sure),
    .lane_o    (walk_lane),
    .len_o     (walk_len),
    .word_en_o (walk_word_en),
    .bank_o    (walk_bank),
    .word_o    (walk_word)
  );

  erw_llrin_upd u_upd (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .issue_i      (walk_issue),
    .new_i        (walk_new),
    .add_i        (walk_add),
    .sure_i       (walk_sure),
    .lane_i       (walk_lane),
    .len_i        (walk_len),
    .bank_i       (walk_bank),
    .word_i       (walk_word),
    .sym_i        (window),
    .lr_data_i    (lr_data_i),
    .empty_o      (pipe_empty),
    .ld_valid_o   (ld_valid_o),
    .ld_bank_o    (ld_bank_o),
    .ld_word_o    (ld_word_o),
    .ld_lane_en_o (ld_lane_en_o),
    .ld_data_o    (ld_data_o)
  );

  assign ld_ctx_o   = ctx_q;
  assign lr_ctx_o   = ctx_q;
  assign lr_valid_o = (walk_issue && walk_add) ? walk_word_en : 2'b00;
  assign lr_bank_o  = walk_bank;
  assign lr_word_o  = walk_word;

  // ===========================================================================
  // Encoder frames
  // ===========================================================================

  assign enc_start_o = act_take && frm_act_i.act == FRM_ACCEPT && enc_frame;
  assign enc_valid_o = s_axis_tvalid_i && state_q == ST_ENC;
  assign enc_data_o  = s_axis_tdata_i;
  assign enc_last_o  = s_axis_tlast_i;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `ERW_ASSERT_HANDSHAKE(a_llr_hold, s_axis_tvalid_i, s_axis_tready_o,
                        {s_axis_tdata_i, s_axis_tuser_i, s_axis_tlast_i})
  `ERW_ASSERT(a_llr_beat_kept,
              (beat && state_q == ST_RUN) |-> (hold_load || len_early || len_missing))
  `ERW_ASSERT(a_llr_reg_free, hold_load |-> (!hold_valid_q || hold_push))
  `ERW_ASSERT_FIFO(a_llr_ring, hold_push, pop_len != '0,
                   (CNT_W + 1)'(count_q) + (CNT_W + 1)'(hold_cnt_q) > (CNT_W + 1)'(RING_DEPTH),
                   count_q == '0)
  `ERW_ASSERT(a_llr_ring_bound, count_q <= CNT_W'(RING_DEPTH))
  `ERW_ASSERT(a_llr_ring_order, ring_tail_q == ring_head_q + count_q[RING_W-1:0])
  `ERW_ASSERT(a_llr_ring_pop, CNT_W'(pop_len) <= count_q)
  `ERW_ASSERT(a_llr_write_in_frame,
              (ld_valid_o != '0) |-> (state_q inside {ST_RUN, ST_DRAIN, ST_END}))
  `ERW_ASSERT(a_llr_read_in_frame, (lr_valid_o != '0) |-> (state_q == ST_RUN))
  `ERW_ASSERT(a_llr_act_on_head, frm_act_valid_i |-> (state_q == ST_HEAD && head_valid_q))
  `ERW_ASSERT(a_llr_done_idle_walk, frm_done_valid_o |-> !walk_busy)
  `ERW_ASSERT(a_llr_enc_done, enc_done_i |-> state_q == ST_ENC)

endmodule
