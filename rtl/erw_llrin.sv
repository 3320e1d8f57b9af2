// =============================================================================
// erw_llrin.sv : LLR stream intake and rate recovery
// =============================================================================

`include "erw_assert.svh"

module erw_llrin
  import erw_pkg::*;
(
  input logic clk_i,
  input logic arst_ni,

  input  logic                  s_axis_tvalid_i,
  output logic                  s_axis_tready_o,
  input  logic [LLR_DATA_W-1:0] s_axis_tdata_i,
  input  logic [   TUSER_W-1:0] s_axis_tuser_i,
  input  logic                  s_axis_tlast_i,

  output logic                   frm_head_valid_o,
  output logic      [SLOT_W-1:0] frm_slot_o,
  output logic      [ SEQ_W-1:0] frm_seq_o,
  input  logic                   frm_act_valid_i,
  input  frm_act_t               frm_act_i,
  output logic                   frm_last_o,
  output logic      [ LAT_W-1:0] frm_last_lat_o,
  output logic                   frm_done_valid_o,
  output frm_done_t              frm_done_o,

  output logic [1:0]                        ld_valid_o,
  output logic                              ld_ctx_o,
  output logic                              ld_q32_o,
  output logic [1:0][ COL_W-1:0]            ld_bank_o,
  output logic [1:0][WORD_W-1:0]            ld_word_o,
  output logic [1:0][ LANES-1:0]            ld_lane_en_o,
  output logic [1:0][ LANES-1:0][SYM_W-1:0] ld_data_o,

  output logic [1:0]                        lr_valid_o,
  output logic                              lr_ctx_o,
  output logic [1:0][ COL_W-1:0]            lr_bank_o,
  output logic [1:0][WORD_W-1:0]            lr_word_o,
  input  logic [1:0][ LANES-1:0][SYM_W-1:0] lr_data_i,

  output logic [           1:0]                  hw_valid_o,
  input  logic [           1:0]                  hw_ready_i,
  output logic [    PROC_W-1:0]                  hw_proc_o,
  output logic                                   hw_q32_o,
  output logic [           1:0][HARQ_ROW_AW-1:0] hw_row_o,
  output logic [           1:0][      LANES-1:0] hw_lane_en_o,
  output logic [           1:0][      LANES-1:0] hw_add_o,
  output logic [           1:0][ HARQ_ROW_W-1:0] hw_data_o,
  input  logic [           1:0]                  hc_valid_i,
  input  logic [           1:0][      LANES-1:0] hc_lane_en_i,
  input  logic [           1:0][ HARQ_ROW_W-1:0] hc_data_i,
  output logic                                   enc_start_o,
  output logic                                   enc_valid_o,
  input  logic                                   enc_ready_i,
  output logic [LLR_DATA_W-1:0]                  enc_data_o,
  output logic                                   enc_last_o,
  input  logic                                   enc_done_i,
  input  logic                                   enc_len_err_i
);

  localparam int BEAT_SYMS = SYMS_PER_BEAT4;
  localparam int RING_DEPTH = 2 * BEAT_SYMS;
  localparam int RING_W = $clog2(RING_DEPTH);
  localparam int CNT_W = RING_W + 1;
  localparam int LEN_W = 5;

  // At q = 32 the same ring flops hold four 256-bit symbols
  localparam int RING32_DEPTH = RING_DEPTH * SYM4_W / SYM32_W;
  localparam int RING32_W = $clog2(RING32_DEPTH);

  logic rst_ni;

  erw_rst_sync #(
    .STAGES(1)
  ) u_rst (
    .clk_i (clk_i),
    .rst_ni(arst_ni),
    .rst_no(rst_ni)
  );

  typedef enum logic [2:0] {
    ST_HEAD,
    ST_RUN,
    ST_DRAIN,
    ST_END,
    ST_DROP,
    ST_ENC
  } state_e;

  // ===========================================================================
  // Input skid buffer
  // ===========================================================================

  // The port ready is a flop. A beat that arrives while the intake cannot
  // take it waits in the skid register, and ready falls for the next cycle.
  logic                  in_valid;
  logic                  in_ready;
  logic [LLR_DATA_W-1:0] in_data;
  logic                  in_last;
  logic                  tready_q;
  logic                  skid_valid_q;
  logic                  skid_valid_d;
  logic [LLR_DATA_W-1:0] skid_data_q;
  logic                  skid_last_q;
  logic                  port_beat;
  logic                  tready_d;

  assign port_beat    = s_axis_tvalid_i && tready_q;
  assign in_valid     = skid_valid_q || port_beat;
  assign in_data      = skid_valid_q ? skid_data_q : s_axis_tdata_i;
  assign in_last      = skid_valid_q ? skid_last_q : s_axis_tlast_i;

  assign skid_valid_d = skid_valid_q ? !in_ready : (port_beat && !in_ready);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skid_valid_q <= 1'b0;
      tready_q     <= 1'b0;
    end else begin
      skid_valid_q <= skid_valid_d;
      tready_q     <= tready_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!skid_valid_q && port_beat) begin
      skid_data_q <= s_axis_tdata_i;
      skid_last_q <= s_axis_tlast_i;
    end
  end

  assign s_axis_tready_o = tready_q;

  // Latency of the skid beat from the port edge that took it, counted like
  // the job queue's latency. It reads 2 in the first cycle of the wait,
  // because a beat that leaves at the next edge is reported in the cycle
  // after that, and the job queue's count takes the value at the end of the
  // report.
  logic [LAT_W-1:0] skid_lat_q;
  logic             skid_lat_low_full_q;
  logic             skid_lat_high_full_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skid_lat_q           <= '0;
      skid_lat_low_full_q  <= 1'b0;
      skid_lat_high_full_q <= 1'b0;
    end else if (!skid_valid_q) begin
      skid_lat_q           <= LAT_W'(2);
      skid_lat_low_full_q  <= 1'b0;
      skid_lat_high_full_q <= 1'b0;
    end else begin
      {skid_lat_q, skid_lat_low_full_q, skid_lat_high_full_q} <=
        lat_step(skid_lat_q, skid_lat_low_full_q, skid_lat_high_full_q);
    end
  end

  // ===========================================================================
  // Frame control
  // ===========================================================================

  state_e                    state_q;
  state_e                    state_d;
  logic                      head_valid_q;
  logic      [   SLOT_W-1:0] slot_q;
  logic      [    SEQ_W-1:0] seq_q;
  logic                      ctx_q;
  logic                      q32_q;
  logic                      combine_q;
  logic                      ctx_off_q;
  logic      [      E_W-1:0] beat_syms;
  logic      [      E_W-1:0] in_rem_q;
  logic                      in_open_q;
  logic                      done_valid_q;
  frm_done_t                 done_q;

  logic                      act_take;
  logic                      beat;
  logic                      beat_last_exp;
  logic                      len_early;
  logic                      len_missing;
  logic                      hold_load;
  logic                      walk_busy;
  logic                      walk_fill;
  logic                      walk_start;
  logic                      pipe_empty;
  logic                      run_done;
  logic                      end_done;
  logic                      drop_done;
  logic                      enc_frame;

  logic                      enc_open_q;
  logic                      enc_valid_q;
  logic                      enc_beat;
  logic                      last_q;
  logic                      enc_start_q;

  logic                      hold_valid_q;
  logic      [    LEN_W-1:0] hold_cnt_q;
  sym4_t     [BEAT_SYMS-1:0] hold_sym_q;
  logic                      hold_push;

  assign beat_syms     = q32_q ? E_W'(SYMS_PER_BEAT32) : E_W'(BEAT_SYMS);

  assign act_take      = (state_q == ST_HEAD) && head_valid_q && frm_act_valid_i;
  assign beat          = in_valid && in_ready;
  assign beat_last_exp = in_rem_q <= beat_syms;
  assign len_early     = beat && (state_q == ST_RUN) && in_last && !beat_last_exp;
  assign len_missing   = beat && (state_q == ST_RUN) && !in_last && beat_last_exp;
  assign hold_load     = beat && (state_q == ST_RUN) && !len_early && !len_missing;
  assign run_done      = (state_q == ST_RUN) && !in_open_q && !walk_busy && pipe_empty;
  assign end_done      = (state_q == ST_END) && !walk_busy && pipe_empty;
  assign drop_done     = (state_q == ST_DROP) && beat && in_last;

  assign enc_frame     = HAS_ENC && frm_act_i.enc;
  assign walk_start    = act_take && frm_act_i.act == FRM_ACCEPT && !enc_frame;

  // The port opens at the answer and closes at the beat with TLAST, so the
  // first beat waits at the port while its head is answered, and the head
  // is read from the port's TUSER. The beat that completes E symbols of a
  // decode frame is held at the port until the walker has issued the
  // frame's fill, so that no fill is left after the last beat. The symbols
  // still due are counted at the port, because a beat may wait in the skid
  // register. A frame reaches the head no earlier than the second edge
  // after reset.
  logic           port_live_q;
  logic           port_open_q;
  logic           port_open_d;
  logic [E_W-1:0] port_rem_q;
  logic           port_last;
  logic           port_last2;
  logic           act_last;
  logic           last_hold;

  assign act_last    = frm_act_i.e <= ((HAS_GF32 && frm_act_i.hdr.q32) ?
                                       E_W'(SYMS_PER_BEAT32) : E_W'(BEAT_SYMS));
  assign port_last = port_rem_q <= beat_syms;
  assign port_last2 = port_rem_q <= (beat_syms << 1);
  assign port_open_d = act_take || (port_open_q && !(port_beat && s_axis_tlast_i));
  assign last_hold   = act_take ? (walk_start && act_last) :
                                  (walk_fill && (port_beat ? port_last2 : port_last));
  assign tready_d = port_open_d && !skid_valid_d && !last_hold;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_live_q <= 1'b0;
      port_open_q <= 1'b0;
      port_rem_q  <= '0;
    end else begin
      port_live_q <= 1'b1;
      port_open_q <= port_open_d;
      if (act_take) begin
        port_rem_q <= frm_act_i.e;
      end else if (port_beat) begin
        port_rem_q <= port_last ? '0 : port_rem_q - beat_syms;
      end
    end
  end

  always_comb begin
    unique case (state_q)
      ST_RUN:   in_ready = in_open_q && (!hold_valid_q || hold_push);
      ST_DRAIN: in_ready = 1'b1;
      ST_DROP:  in_ready = 1'b1;
      ST_ENC:   in_ready = enc_open_q && (!enc_valid_q || enc_ready_i);
      default:  in_ready = 1'b0;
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
        if (beat && in_last) begin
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
      q32_q        <= 1'b0;
      combine_q    <= 1'b0;
      ctx_off_q    <= 1'b0;
      in_rem_q     <= '0;
    end else begin
      state_q      <= state_d;
      head_valid_q <= port_live_q && (state_q == ST_HEAD) && s_axis_tvalid_i && !act_take;
      if (state_q == ST_HEAD && !head_valid_q) begin
        slot_q <= s_axis_tuser_i[SLOT_W-1:0];
        seq_q  <= s_axis_tuser_i[SLOT_W+:SEQ_W];
      end
      if (act_take) begin
        ctx_q     <= frm_act_i.ctx;
        q32_q     <= HAS_GF32 && frm_act_i.hdr.q32;
        combine_q <= HAS_HARQ && frm_act_i.combine;
        ctx_off_q <= HAS_HARQ && frm_act_i.ctx_off;
        in_rem_q  <= frm_act_i.e;
        in_open_q <= frm_act_i.act == FRM_ACCEPT;
      end else if (hold_load) begin
        in_rem_q  <= beat_last_exp ? '0 : in_rem_q - beat_syms;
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

  // The last beat is reported the cycle after the intake takes it, so that
  // neither the stream valid nor the encoder ready runs through to the job
  // queue. The report carries the frame latency at its own end, counted from
  // the port edge that took the beat, which is 1 for a beat taken straight
  // from the port.
  logic             last_take;
  logic [LAT_W-1:0] last_lat_q;

  assign last_take = beat && in_last && (state_q inside {ST_RUN, ST_DRAIN, ST_ENC});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_q     <= 1'b0;
      last_lat_q <= '0;
    end else begin
      last_q <= last_take;
      if (last_take) begin
        last_lat_q <= skid_valid_q ? skid_lat_q : LAT_W'(1);
      end
    end
  end

  assign frm_head_valid_o = head_valid_q;
  assign frm_slot_o       = slot_q;
  assign frm_seq_o        = seq_q;
  assign frm_last_o       = last_q;
  assign frm_last_lat_o   = last_lat_q;
  assign frm_done_valid_o = done_valid_q;
  assign frm_done_o       = done_q;

  // ===========================================================================
  // Held beat
  // ===========================================================================

  // The count takes each pop a cycle after its issue, from pop_q, so that
  // the walker's issue decision starts from flops. The ring holds
  // count_q - pop_q symbols. A push may still fill the entries popped in the
  // same cycle, because a walk that leaves the ring at an odd lane would
  // otherwise hold every second beat.
  logic [CNT_W-1:0] count_q;
  logic [CNT_W-1:0] pop_q;
  logic [CNT_W-1:0] ring_used;
  logic [  CNT_W:0] ring_after;
  logic [LEN_W-1:0] pop_len;
  logic             fits32;

  assign ring_used  = count_q - pop_q;
  assign ring_after = (CNT_W + 1)'(ring_used) - (CNT_W + 1)'(pop_len) + (CNT_W + 1)'(hold_cnt_q);
  assign fits32     = ring_after <= (CNT_W + 1)'(RING32_DEPTH);
  assign hold_push  = hold_valid_q && (!q32_q || fits32) && ring_after <= (CNT_W + 1)'(RING_DEPTH);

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

  // The beat is held as it came, without its minimum taken off. Both update
  // pipelines subtract the minimum of the nine-bit sum of stored and incoming
  // costs, which removes that offset exactly, and the beat path stays short.
  always_ff @(posedge clk_i) begin
    if (hold_load) begin
      hold_cnt_q <= beat_last_exp ? LEN_W'(in_rem_q) : LEN_W'(beat_syms);
      hold_sym_q <= in_data;
    end
  end

  // ===========================================================================
  // Symbol ring
  // ===========================================================================

  logic  [RING_DEPTH-1:0][SYM4_W-1:0] ring_q;
  logic  [    RING_W-1:0]             ring_head_q;
  logic  [    RING_W-1:0]             ring_tail_q;
  logic  [    RING_W-1:0]             window_base;
  sym4_t [   2*LANES-1:0]             window;

  logic                               walk_issue;
  logic                               walk_new;
  logic                               walk_add;
  logic                               walk_sure;
  logic  [    LANE_W-1:0]             walk_lane;
  logic  [     LEN_W-1:0]             walk_len;
  logic  [           1:0]             walk_word_en;
  logic  [           1:0][ COL_W-1:0] walk_bank;
  logic  [           1:0][WORD_W-1:0] walk_word;
  logic                               walk_stall;
  logic                               harq_bypass;

  assign pop_len = (walk_issue && walk_new) ? walk_len : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_head_q <= '0;
      ring_tail_q <= '0;
      count_q     <= '0;
      pop_q       <= '0;
    end else if (act_take) begin
      ring_head_q <= '0;
      ring_tail_q <= '0;
      count_q     <= '0;
      pop_q       <= '0;
    end else begin
      ring_head_q <= ring_head_q + RING_W'(pop_len);
      ring_tail_q <= hold_push ? ring_tail_q + RING_W'(hold_cnt_q) : ring_tail_q;
      count_q     <= ring_used + (hold_push ? CNT_W'(hold_cnt_q) : '0);
      pop_q       <= CNT_W'(pop_len);
    end
  end

  // A GF(32) entry spans eight GF(4) entries of the same flops
  localparam int SPAN32 = SYM32_W / SYM4_W;

  always_ff @(posedge clk_i) begin
    if (HAS_GF32 && q32_q) begin
      for (int j = 0; j < RING32_DEPTH; j++) begin
        logic [RING32_W-1:0] offset;
        offset = RING32_W'(j) - ring_tail_q[RING32_W-1:0];
        if (hold_push && LEN_W'(offset) < hold_cnt_q) begin
          ring_q[j*SPAN32+:SPAN32] <= hold_sym_q[offset[0]*SPAN32+:SPAN32];
        end
      end
    end else begin
      for (int j = 0; j < RING_DEPTH; j++) begin
        logic [RING_W-1:0] offset;
        offset = RING_W'(j) - ring_tail_q;
        if (hold_push && LEN_W'(offset) < hold_cnt_q) begin
          ring_q[j] <= hold_sym_q[offset[RING_W-2:0]];
        end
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

  // The two GF(32) symbols at the head
  logic [SYMS_PER_BEAT32-1:0][SYM32_W-1:0] window32;

  always_comb begin
    for (int i = 0; i < SYMS_PER_BEAT32; i++) begin
      logic [RING32_W-1:0] entry;
      entry       = ring_head_q[RING32_W-1:0] + RING32_W'(i);
      window32[i] = ring_q[int'(entry)*SPAN32+:SPAN32];
    end
  end

  // ===========================================================================
  // Walker and update pipeline
  // ===========================================================================

  erw_llrin_walk u_walk (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .start_i  (walk_start),
    .act_i    (frm_act_i),
    .abort_i  (state_q == ST_DRAIN || state_q == ST_END),
    .stall_i  (walk_stall),
    .avail_i  (ring_used),
    .busy_o   (walk_busy),
    .fill_o   (walk_fill),
    .issue_o  (walk_issue),
    .new_o    (walk_new),
    .add_o    (walk_add),
    .sure_o   (walk_sure),
    .lane_o   (walk_lane),
    .len_o    (walk_len),
    .word_en_o(walk_word_en),
    .bank_o   (walk_bank),
    .word_o   (walk_word)
  );

  // ===========================================================================
  // Read stage
  // ===========================================================================

  // Each issue is registered before the context read, so the read address
  // leaves a flop. The symbols popped from the ring travel with it, and the
  // ring entries they came from can be refilled in the next cycle.
  logic                              rd_issue_q;
  logic                              rd_new_q;
  logic                              rd_add_q;
  logic                              rd_sure_q;
  logic [    LANE_W-1:0]             rd_lane_q;
  logic [     LEN_W-1:0]             rd_len_q;
  logic [           1:0]             rd_read_q;
  logic [           1:0][ COL_W-1:0] rd_bank_q;
  logic [           1:0][WORD_W-1:0] rd_word_q;
  logic [LLR_DATA_W-1:0]             rd_sym_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_issue_q <= 1'b0;
      rd_read_q  <= '0;
    end else begin
      rd_issue_q <= walk_issue;
      rd_read_q  <= (walk_issue && walk_add && harq_bypass) ? walk_word_en : 2'b00;
    end
  end

  always_ff @(posedge clk_i) begin
    if (walk_issue) begin
      rd_new_q  <= walk_new;
      rd_add_q  <= walk_add && harq_bypass;
      rd_sure_q <= walk_sure;
      rd_lane_q <= walk_lane;
      rd_len_q  <= walk_len;
      rd_bank_q <= walk_bank;
      rd_word_q <= walk_word;
      rd_sym_q  <= (HAS_GF32 && q32_q) ? LLR_DATA_W'(window32) : LLR_DATA_W'(window);
    end
  end

  // ===========================================================================
  // Read data wait
  // ===========================================================================

  // Each chunk waits LR_RD_LAT cycles for its context words, which are then
  // registered before any arithmetic, so that lr_data_i has the border's
  // half period to itself.
  typedef struct packed {
    logic                   new_sym;
    logic                   add;
    logic                   sure;
    logic [LANE_W-1:0]      lane;
    logic [LEN_W-1:0]       len;
    logic [1:0][COL_W-1:0]  bank;
    logic [1:0][WORD_W-1:0] word;
    logic [LLR_DATA_W-1:0]  sym;
  } chunk_t;

  logic   [LR_RD_LAT-1:0]                       wait_issue_q;
  chunk_t [LR_RD_LAT-1:0]                       wait_chunk_q;
  chunk_t                                       up_chunk;
  logic                                         up_issue;
  logic   [          1:0][LANES-1:0][SYM_W-1:0] lr_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_issue_q <= '0;
    end else begin
      wait_issue_q[0] <= rd_issue_q;
      for (int d = 1; d < LR_RD_LAT; d++) begin
        wait_issue_q[d] <= wait_issue_q[d-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_issue_q) begin
      wait_chunk_q[0] <= {
        rd_new_q, rd_add_q, rd_sure_q, rd_lane_q, rd_len_q, rd_bank_q, rd_word_q, rd_sym_q
      };
    end
    for (int d = 1; d < LR_RD_LAT; d++) begin
      if (wait_issue_q[d-1]) begin
        wait_chunk_q[d] <= wait_chunk_q[d-1];
      end
    end
    if (wait_issue_q[LR_RD_LAT-1]) begin
      lr_data_q <= lr_data_i;
    end
  end

  assign up_issue = wait_issue_q[LR_RD_LAT-1];
  assign up_chunk = wait_chunk_q[LR_RD_LAT-1];

  logic                              upd4_empty;
  logic [1:0]                        upd4_valid;
  logic [1:0][ COL_W-1:0]            upd4_bank;
  logic [1:0][WORD_W-1:0]            upd4_word;
  logic [1:0][ LANES-1:0]            upd4_lane_en;
  logic [1:0][ LANES-1:0][SYM_W-1:0] upd4_data;
  logic                              upd32_empty;
  logic [1:0]                        upd32_valid;
  logic [1:0][ COL_W-1:0]            upd32_bank;
  logic [1:0][WORD_W-1:0]            upd32_word;
  logic [1:0][ LANES-1:0]            upd32_lane_en;
  logic [1:0][ LANES-1:0][SYM_W-1:0] upd32_data;

  erw_llrin_upd u_upd (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .issue_i     (up_issue && !q32_q),
    .new_i       (up_chunk.new_sym),
    .add_i       (up_chunk.add),
    .sure_i      (up_chunk.sure),
    .lane_i      (up_chunk.lane),
    .len_i       (up_chunk.len),
    .bank_i      (up_chunk.bank),
    .word_i      (up_chunk.word),
    .sym_i       (up_chunk.sym),
    .lr_data_i   (lr_data_q),
    .empty_o     (upd4_empty),
    .ld_valid_o  (upd4_valid),
    .ld_bank_o   (upd4_bank),
    .ld_word_o   (upd4_word),
    .ld_lane_en_o(upd4_lane_en),
    .ld_data_o   (upd4_data)
  );

  if (HAS_GF32) begin : g_upd32
    erw_llrin_upd32 u_upd32 (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .issue_i     (up_issue && q32_q),
      .new_i       (up_chunk.new_sym),
      .add_i       (up_chunk.add),
      .sure_i      (up_chunk.sure),
      .lane_i      (up_chunk.lane),
      .len_i       (up_chunk.len),
      .bank_i      (up_chunk.bank),
      .word_i      (up_chunk.word),
      .sym_i       (up_chunk.sym),
      .lr_data_i   (lr_data_q),
      .empty_o     (upd32_empty),
      .ld_valid_o  (upd32_valid),
      .ld_bank_o   (upd32_bank),
      .ld_word_o   (upd32_word),
      .ld_lane_en_o(upd32_lane_en),
      .ld_data_o   (upd32_data)
    );
  end else begin : g_no_upd32
    assign upd32_empty   = 1'b1;
    assign upd32_valid   = '0;
    assign upd32_bank    = '0;
    assign upd32_word    = '0;
    assign upd32_lane_en = '0;
    assign upd32_data    = '0;
  end

  // Only one of the two pipelines runs in a frame, and a frame starts only
  // after the previous one has drained
  logic [1:0]                        up_valid;
  logic [1:0][ COL_W-1:0]            up_bank;
  logic [1:0][WORD_W-1:0]            up_word;
  logic [1:0][ LANES-1:0]            up_lane_en;
  logic [1:0][ LANES-1:0][SYM_W-1:0] up_data;
  logic                              harq_empty;
  logic [1:0]                        ld_valid_d;
  logic [1:0][ COL_W-1:0]            ld_bank_d;
  logic [1:0][WORD_W-1:0]            ld_word_d;
  logic [1:0][ LANES-1:0]            ld_lane_en_d;
  logic [1:0][ LANES-1:0][SYM_W-1:0] ld_data_d;
  logic [1:0]                        ld_valid_q;
  logic [1:0][ COL_W-1:0]            ld_bank_q;
  logic [1:0][WORD_W-1:0]            ld_word_q;
  logic [1:0][ LANES-1:0]            ld_lane_en_q;
  logic [1:0][ LANES-1:0][SYM_W-1:0] ld_data_q;

  assign up_valid = upd4_valid | upd32_valid;
  assign up_bank = q32_q ? upd32_bank : upd4_bank;
  assign up_word = q32_q ? upd32_word : upd4_word;
  assign up_lane_en = q32_q ? upd32_lane_en : upd4_lane_en;
  assign up_data = q32_q ? upd32_data : upd4_data;
  assign pipe_empty = !rd_issue_q && wait_issue_q == '0 && upd4_empty && upd32_empty &&
                      harq_empty && ld_valid_q == '0;
  assign ld_q32_o = q32_q;

  // ===========================================================================
  // HARQ process tap
  // ===========================================================================

  if (HAS_HARQ) begin : g_harq
    logic harq_full;

    // Repeats add in the process instead of reading the context back, so a
    // frame without a context can be taken. A first visit adds only when
    // combining, and a shortened position is always written as it is.
    erw_llrin_harq u_harq (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .q32_i       (q32_q),
      .bypass_i    (harq_bypass),
      .ctx_off_i   (ctx_off_q),
      .proc_i      (slot_q[PROC_W-1:0]),
      .issue_i     (walk_issue),
      .issue_add_i (walk_add || (combine_q && !walk_sure)),
      .full_o      (harq_full),
      .empty_o     (harq_empty),
      .up_valid_i  (up_valid),
      .up_bank_i   (up_bank),
      .up_word_i   (up_word),
      .up_lane_en_i(up_lane_en),
      .up_data_i   (up_data),
      .ld_valid_o  (ld_valid_d),
      .ld_bank_o   (ld_bank_d),
      .ld_word_o   (ld_word_d),
      .ld_lane_en_o(ld_lane_en_d),
      .ld_data_o   (ld_data_d),
      .w_valid_o   (hw_valid_o),
      .w_ready_i   (hw_ready_i),
      .w_proc_o    (hw_proc_o),
      .w_q32_o     (hw_q32_o),
      .w_row_o     (hw_row_o),
      .w_lane_en_o (hw_lane_en_o),
      .w_add_o     (hw_add_o),
      .w_data_o    (hw_data_o),
      .c_valid_i   (hc_valid_i),
      .c_lane_en_i (hc_lane_en_i),
      .c_data_i    (hc_data_i)
    );

    assign harq_bypass = slot_q[SLOT_W-1];
    assign walk_stall  = harq_full;
  end else begin : g_no_harq
    assign harq_empty   = 1'b1;
    assign harq_bypass  = 1'b1;
    assign walk_stall   = 1'b0;
    assign ld_valid_d   = up_valid;
    assign ld_bank_d    = up_bank;
    assign ld_word_d    = up_word;
    assign ld_lane_en_d = up_lane_en;
    assign ld_data_d    = up_data;
    assign hw_valid_o   = '0;
    assign hw_proc_o    = '0;
    assign hw_q32_o     = 1'b0;
    assign hw_row_o     = '0;
    assign hw_lane_en_o = '0;
    assign hw_add_o     = '0;
    assign hw_data_o    = '0;

    logic unused_harq;
    assign unused_harq = ^{hw_ready_i, hc_valid_i, hc_lane_en_i, hc_data_i, combine_q, ctx_off_q};
  end

  // ===========================================================================
  // Load write port
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ld_valid_q <= '0;
    end else begin
      ld_valid_q <= ld_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int w = 0; w < 2; w++) begin
      if (ld_valid_d[w]) begin
        ld_bank_q[w]    <= ld_bank_d[w];
        ld_word_q[w]    <= ld_word_d[w];
        ld_lane_en_q[w] <= ld_lane_en_d[w];
        ld_data_q[w]    <= ld_data_d[w];
      end
    end
  end

  assign ld_valid_o   = ld_valid_q;
  assign ld_bank_o    = ld_bank_q;
  assign ld_word_o    = ld_word_q;
  assign ld_lane_en_o = ld_lane_en_q;
  assign ld_data_o    = ld_data_q;
  assign ld_ctx_o     = ctx_q;
  assign lr_ctx_o     = ctx_q;
  assign lr_valid_o   = rd_read_q;
  assign lr_bank_o    = rd_bank_q;
  assign lr_word_o    = rd_word_q;

  // ===========================================================================
  // Encoder frames
  // ===========================================================================

  // The start leaves a cycle after the answer. The job queue holds frm_act
  // until the next frame head, so the encoder still reads this frame's code.
  // Beats pass through one register on their way to the encoder, and the
  // frame closes at its last beat.
  logic [LLR_DATA_W-1:0] enc_data_q;
  logic                  enc_last_q;

  assign enc_beat = (state_q == ST_ENC) && in_valid && in_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enc_start_q <= 1'b0;
      enc_open_q  <= 1'b0;
      enc_valid_q <= 1'b0;
    end else begin
      enc_start_q <= act_take && frm_act_i.act == FRM_ACCEPT && enc_frame;
      if (act_take) begin
        enc_open_q <= frm_act_i.act == FRM_ACCEPT && enc_frame;
      end else if (enc_beat && in_last) begin
        enc_open_q <= 1'b0;
      end
      if (enc_beat) begin
        enc_valid_q <= 1'b1;
      end else if (enc_ready_i) begin
        enc_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (enc_beat) begin
      enc_data_q <= in_data;
      enc_last_q <= in_last;
    end
  end

  assign enc_start_o = enc_start_q;
  assign enc_valid_o = enc_valid_q;
  assign enc_data_o  = enc_data_q;
  assign enc_last_o  = enc_last_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `ERW_ASSERT_HANDSHAKE(a_llr_hold, s_axis_tvalid_i, s_axis_tready_o, {
                        s_axis_tdata_i, s_axis_tuser_i, s_axis_tlast_i})
  `ERW_ASSERT(a_llr_beat_kept,
              (beat && state_q == ST_RUN) |-> (hold_load || len_early || len_missing))
  `ERW_ASSERT(a_llr_reg_free, hold_load |-> (!hold_valid_q || hold_push))
  `ERW_ASSERT_FIFO(a_llr_ring, hold_push, pop_len != '0,
                   (CNT_W + 1)'(ring_used) + (CNT_W + 1)'(hold_cnt_q) > (CNT_W + 1)'(RING_DEPTH),
                   ring_used == '0)
  `ERW_ASSERT(a_llr_ring_bound, ring_used <= CNT_W'(RING_DEPTH))
  `ERW_ASSERT(a_llr_ring_bound32, q32_q |-> ring_used <= CNT_W'(RING32_DEPTH))
  `ERW_ASSERT(a_llr_pop_counted, pop_q <= count_q)
  `ERW_ASSERT(a_llr_pop_bound, pop_q <= CNT_W'(BEAT_SYMS))
  `ERW_ASSERT(a_llr_skid_room, port_beat |-> !skid_valid_q)
  `ERW_ASSERT(a_llr_head_closed, state_q == ST_HEAD |-> !tready_q && !skid_valid_q)
  `ERW_ASSERT(a_llr_port_open, tready_q |-> port_open_q)
  `ERW_ASSERT(a_llr_last_after_fill, port_beat && port_last |-> !walk_fill)
  `ERW_ASSERT(a_llr_skid_lat_low_full, skid_lat_low_full_q == &skid_lat_q[LAT_HALF-1:0])
  `ERW_ASSERT(a_llr_skid_lat_high_full, skid_lat_high_full_q == &skid_lat_q[LAT_W-1:LAT_HALF])
  `ERW_ASSERT(a_llr_skid_lat_start, $rose(skid_valid_q) |-> skid_lat_q == LAT_W'(2))
  `ERW_ASSERT_KNOWN(a_llr_last_lat_known, frm_last_o, frm_last_lat_o)
  `ERW_ASSERT(a_llr_last_lat_min, frm_last_o |-> frm_last_lat_o != '0)
  `ERW_ASSERT(a_llr_last_lat_port, last_take && !skid_valid_q |=> frm_last_lat_o == LAT_W'(1))
  `ERW_ASSERT(a_llr_last_lat_skid, last_take && skid_valid_q |=> frm_last_lat_o > LAT_W'(1))
  `ERW_ASSERT(a_llr_ring_order, ring_tail_q == ring_head_q + ring_used[RING_W-1:0])
  `ERW_ASSERT_KNOWN(a_llr_ring_known, 1'b1, {hold_valid_q, count_q, pop_q, ring_head_q, ring_tail_q
                    })
  `ERW_ASSERT(a_llr_ring_pop, CNT_W'(pop_len) <= ring_used)
  `ERW_ASSERT(a_llr_write_in_frame,
              (ld_valid_o != '0) |-> (state_q inside {ST_RUN, ST_DRAIN, ST_END}))
  `ERW_ASSERT(a_llr_read_in_frame, (lr_valid_o != '0) |-> $past(state_q == ST_RUN))
  `ERW_ASSERT(a_llr_act_on_head, frm_act_valid_i |-> (state_q == ST_HEAD && head_valid_q))
  `ERW_ASSERT(a_llr_done_idle_walk, frm_done_valid_o |-> !walk_busy)
  `ERW_ASSERT(a_llr_enc_done, enc_done_i |-> state_q == ST_ENC)
  `ERW_ASSERT_HANDSHAKE(a_llr_enc_hold, enc_valid_o, enc_ready_i, {enc_data_o, enc_last_o})
  `ERW_ASSERT(a_llr_enc_start, enc_start_o |-> state_q == ST_ENC && !enc_valid_o)

endmodule
