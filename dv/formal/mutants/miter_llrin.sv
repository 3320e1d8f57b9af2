// =============================================================================
// miter_llrin.sv : LLR intake against its mutant
// =============================================================================

module miter_llrin
  import erw_pkg::*;
(
  input logic                                                 clk_i,
  input logic                                                 rst_ni,
  input logic                                                 s_axis_tvalid_i,
  input logic     [LLR_DATA_W-1:0]                            s_axis_tdata_i,
  input logic     [   TUSER_W-1:0]                            s_axis_tuser_i,
  input logic                                                 s_axis_tlast_i,
  input logic                                                 frm_act_valid_i,
  input frm_act_t                                             frm_act_i,
  input logic     [           1:0][     LANES-1:0][SYM_W-1:0] lr_data_i,
  input logic     [           1:0]                            hw_ready_i,
  input logic     [           1:0]                            hc_valid_i,
  input logic     [           1:0][     LANES-1:0]            hc_lane_en_i,
  input logic     [           1:0][HARQ_ROW_W-1:0]            hc_data_i,
  input logic                                                 enc_ready_i,
  input logic                                                 enc_done_i,
  input logic                                                 enc_len_err_i
);

  localparam int RING_DEPTH = 2 * SYMS_PER_BEAT4;
  localparam int SPAN32 = SYM32_W / SYM4_W;

  // ===========================================================================
  // Original and mutant
  // ===========================================================================

  logic      [1:0]                                             tready;
  logic      [1:0]                                             head_valid;
  logic      [1:0][    SLOT_W-1:0]                             slot;
  logic      [1:0][     SEQ_W-1:0]                             seq;
  logic      [1:0]                                             last;
  logic      [1:0]                                             done_valid;
  frm_done_t [1:0]                                             done;
  logic      [1:0][           1:0]                             ld_valid;
  logic      [1:0]                                             ld_ctx;
  logic      [1:0]                                             ld_q32;
  logic      [1:0][           1:0][      COL_W-1:0]            ld_bank;
  logic      [1:0][           1:0][     WORD_W-1:0]            ld_word;
  logic      [1:0][           1:0][      LANES-1:0]            ld_lane_en;
  logic      [1:0][           1:0][      LANES-1:0][SYM_W-1:0] ld_data;
  logic      [1:0][           1:0]                             lr_valid;
  logic      [1:0]                                             lr_ctx;
  logic      [1:0][           1:0][      COL_W-1:0]            lr_bank;
  logic      [1:0][           1:0][     WORD_W-1:0]            lr_word;
  logic      [1:0][           1:0]                             hw_valid;
  logic      [1:0][    PROC_W-1:0]                             hw_proc;
  logic      [1:0]                                             hw_q32;
  logic      [1:0][           1:0][HARQ_ROW_AW-1:0]            hw_row;
  logic      [1:0][           1:0][      LANES-1:0]            hw_lane_en;
  logic      [1:0][           1:0][      LANES-1:0]            hw_add;
  logic      [1:0][           1:0][ HARQ_ROW_W-1:0]            hw_data;
  logic      [1:0]                                             enc_start;
  logic      [1:0]                                             enc_valid;
  logic      [1:0][LLR_DATA_W-1:0]                             enc_data;
  logic      [1:0]                                             enc_last;

  erw_llrin gold (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .s_axis_tvalid_i (s_axis_tvalid_i),
    .s_axis_tready_o (tready[0]),
    .s_axis_tdata_i  (s_axis_tdata_i),
    .s_axis_tuser_i  (s_axis_tuser_i),
    .s_axis_tlast_i  (s_axis_tlast_i),
    .frm_head_valid_o(head_valid[0]),
    .frm_slot_o      (slot[0]),
    .frm_seq_o       (seq[0]),
    .frm_act_valid_i (frm_act_valid_i),
    .frm_act_i       (frm_act_i),
    .frm_last_o      (last[0]),
    .frm_done_valid_o(done_valid[0]),
    .frm_done_o      (done[0]),
    .ld_valid_o      (ld_valid[0]),
    .ld_ctx_o        (ld_ctx[0]),
    .ld_q32_o        (ld_q32[0]),
    .ld_bank_o       (ld_bank[0]),
    .ld_word_o       (ld_word[0]),
    .ld_lane_en_o    (ld_lane_en[0]),
    .ld_data_o       (ld_data[0]),
    .lr_valid_o      (lr_valid[0]),
    .lr_ctx_o        (lr_ctx[0]),
    .lr_bank_o       (lr_bank[0]),
    .lr_word_o       (lr_word[0]),
    .lr_data_i       (lr_data_i),
    .hw_valid_o      (hw_valid[0]),
    .hw_ready_i      (hw_ready_i),
    .hw_proc_o       (hw_proc[0]),
    .hw_q32_o        (hw_q32[0]),
    .hw_row_o        (hw_row[0]),
    .hw_lane_en_o    (hw_lane_en[0]),
    .hw_add_o        (hw_add[0]),
    .hw_data_o       (hw_data[0]),
    .hc_valid_i      (hc_valid_i),
    .hc_lane_en_i    (hc_lane_en_i),
    .hc_data_i       (hc_data_i),
    .enc_start_o     (enc_start[0]),
    .enc_valid_o     (enc_valid[0]),
    .enc_ready_i     (enc_ready_i),
    .enc_data_o      (enc_data[0]),
    .enc_last_o      (enc_last[0]),
    .enc_done_i      (enc_done_i),
    .enc_len_err_i   (enc_len_err_i)
  );

  erw_llrin_mutant mutant (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .s_axis_tvalid_i (s_axis_tvalid_i),
    .s_axis_tready_o (tready[1]),
    .s_axis_tdata_i  (s_axis_tdata_i),
    .s_axis_tuser_i  (s_axis_tuser_i),
    .s_axis_tlast_i  (s_axis_tlast_i),
    .frm_head_valid_o(head_valid[1]),
    .frm_slot_o      (slot[1]),
    .frm_seq_o       (seq[1]),
    .frm_act_valid_i (frm_act_valid_i),
    .frm_act_i       (frm_act_i),
    .frm_last_o      (last[1]),
    .frm_done_valid_o(done_valid[1]),
    .frm_done_o      (done[1]),
    .ld_valid_o      (ld_valid[1]),
    .ld_ctx_o        (ld_ctx[1]),
    .ld_q32_o        (ld_q32[1]),
    .ld_bank_o       (ld_bank[1]),
    .ld_word_o       (ld_word[1]),
    .ld_lane_en_o    (ld_lane_en[1]),
    .ld_data_o       (ld_data[1]),
    .lr_valid_o      (lr_valid[1]),
    .lr_ctx_o        (lr_ctx[1]),
    .lr_bank_o       (lr_bank[1]),
    .lr_word_o       (lr_word[1]),
    .lr_data_i       (lr_data_i),
    .hw_valid_o      (hw_valid[1]),
    .hw_ready_i      (hw_ready_i),
    .hw_proc_o       (hw_proc[1]),
    .hw_q32_o        (hw_q32[1]),
    .hw_row_o        (hw_row[1]),
    .hw_lane_en_o    (hw_lane_en[1]),
    .hw_add_o        (hw_add[1]),
    .hw_data_o       (hw_data[1]),
    .hc_valid_i      (hc_valid_i),
    .hc_lane_en_i    (hc_lane_en_i),
    .hc_data_i       (hc_data_i),
    .enc_start_o     (enc_start[1]),
    .enc_valid_o     (enc_valid[1]),
    .enc_ready_i     (enc_ready_i),
    .enc_data_o      (enc_data[1]),
    .enc_last_o      (enc_last[1]),
    .enc_done_i      (enc_done_i),
    .enc_len_err_i   (enc_len_err_i)
  );

  // ===========================================================================
  // Reset and start state
  // ===========================================================================

  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
      `include "couple.svh"
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  // Load and HARQ write data are compared on the enabled lanes of a valid
  // word, and a GF(32) HARQ row whole
  always_comb begin
    assert (tready[0] == tready[1]);
    assert (head_valid[0] == head_valid[1]);
    assert (slot[0] == slot[1]);
    assert (seq[0] == seq[1]);
    assert (last[0] == last[1]);
    assert (done_valid[0] == done_valid[1]);
    assert (done[0] == done[1]);
    assert (ld_valid[0] == ld_valid[1]);
    assert (ld_ctx[0] == ld_ctx[1]);
    assert (ld_q32[0] == ld_q32[1]);
    assert (ld_bank[0] == ld_bank[1]);
    assert (ld_word[0] == ld_word[1]);
    assert (ld_lane_en[0] == ld_lane_en[1]);
    assert (lr_valid[0] == lr_valid[1]);
    assert (lr_ctx[0] == lr_ctx[1]);
    assert (lr_bank[0] == lr_bank[1]);
    assert (lr_word[0] == lr_word[1]);
    assert (hw_valid[0] == hw_valid[1]);
    assert (hw_proc[0] == hw_proc[1]);
    assert (hw_q32[0] == hw_q32[1]);
    assert (hw_row[0] == hw_row[1]);
    assert (hw_lane_en[0] == hw_lane_en[1]);
    assert (hw_add[0] == hw_add[1]);
    assert (enc_start[0] == enc_start[1]);
    assert (enc_valid[0] == enc_valid[1]);
    assert (enc_data[0] == enc_data[1]);
    assert (enc_last[0] == enc_last[1]);
    for (int w = 0; w < 2; w++) begin
      assert (!hw_valid[0][w] || !hw_q32[0] || hw_data[0][w] == hw_data[1][w]);
      for (int l = 0; l < LANES; l++) begin
        assert (!(ld_valid[0][w] && ld_lane_en[0][w][l]) || ld_data[0][w][l] == ld_data[1][w][l]);
        assert (!(hw_valid[0][w] && hw_lane_en[0][w][l]) ||
                hw_data[0][w][l*SYM4_W+:SYM4_W] == hw_data[1][w][l*SYM4_W+:SYM4_W]);
      end
    end
  end

  // ===========================================================================
  // State before the first frame
  // ===========================================================================

  // The mutant holds a power-up beat and can push it into the ring, but the
  // first frame clears the hold, the count and both pointers. ST_HEAD is
  // state code 0.
  always_comb begin
    `include "match.svh"
    assert ((gold.hold_valid_q == mutant.hold_valid_q && gold.count_q == mutant.count_q &&
             gold.ring_tail_q == mutant.ring_tail_q) ||
            (3'(gold.state_q) == 3'd0 && !gold.hold_valid_q && !gold.q32_q &&
             gold.count_q == '0 && gold.ring_head_q == '0 && gold.ring_tail_q == '0 &&
             !gold.walk_busy));
  end

  // ===========================================================================
  // Ring
  // ===========================================================================

  // Entries may differ only outside the symbols held in the ring. The
  // distance from the head is taken in the ring's own width.
  always_comb begin
    assert (gold.count_q <= 6'(RING_DEPTH));
    assert (!gold.q32_q || gold.count_q <= 6'(RING_DEPTH / SPAN32));
    assert (gold.ring_tail_q == gold.ring_head_q + 5'(gold.count_q));
    for (int j = 0; j < RING_DEPTH; j++) begin
      logic [4:0] distance;
      logic [1:0] distance32;
      distance   = 5'(j) - gold.ring_head_q;
      distance32 = 2'(j / SPAN32) - gold.ring_head_q[1:0];
      assert (gold.ring_q[j] == mutant.ring_q[j] ||
              (gold.q32_q ? 6'(distance32) >= gold.count_q : 6'(distance) >= gold.count_q));
    end
  end

  // ===========================================================================
  // Read stage
  // ===========================================================================

  // The walker and the read stage work only inside a frame, and every stage
  // is empty outside ST_RUN, ST_DRAIN and ST_END, so q32_q holds while a
  // chunk is in flight. Symbols may differ only where the chunk carries no
  // new one.
  logic [2*LANES-1:0] rd_mask;
  logic               rd_used;

  assign rd_mask = chunk_mask(gold.rd_lane_q, gold.rd_len_q);
  assign rd_used = gold.rd_issue_q && gold.rd_new_q && !gold.rd_sure_q;

  always_comb begin
    assert (!gold.walk_busy || 3'(gold.state_q) inside {3'd1, 3'd2, 3'd3});
    assert (3'(gold.state_q) inside {3'd1, 3'd2, 3'd3} ||
            (!gold.rd_issue_q && gold.upd4_empty && gold.upd32_empty &&
             gold.g_harq.u_harq.count_q == '0));
    assert (gold.q32_q ? gold.upd4_empty : gold.upd32_empty);
    for (int s = 0; s < 2 * LANES; s++) begin
      assert (gold.rd_sym_q[s*SYM4_W+:SYM4_W] == mutant.rd_sym_q[s*SYM4_W+:SYM4_W] ||
              !(rd_used && !gold.q32_q && rd_mask[s]));
    end
    for (int i = 0; i < SYMS_PER_BEAT32; i++) begin
      assert (gold.rd_sym_q[i*SYM32_W+:SYM32_W] == mutant.rd_sym_q[i*SYM32_W+:SYM32_W] ||
              !(rd_used && gold.q32_q && rd_mask[4'(gold.rd_lane_q)+4'(i)]));
    end
  end

  // ===========================================================================
  // Update pipelines
  // ===========================================================================

  // Symbols may differ only in slots that carry no new symbol
  always_comb begin
    for (int s = 0; s < 2 * LANES; s++) begin
      assert (gold.u_upd.b_sym_q[s] == mutant.u_upd.b_sym_q[s] ||
              !(gold.u_upd.b_mask_q[s] && gold.u_upd.b_new_q && !gold.u_upd.b_sure_q));
      assert ((gold.u_upd.c_sum_q[s] == mutant.u_upd.c_sum_q[s] &&
               gold.u_upd.c_min_q[s] == mutant.u_upd.c_min_q[s]) || !gold.u_upd.c_mask_q[s]);
    end
    for (int w = 0; w < 2; w++) begin
      for (int l = 0; l < LANES; l++) begin
        assert (gold.u_upd.ld_data_o[w][l] == mutant.u_upd.ld_data_o[w][l] ||
                !gold.u_upd.ld_lane_en_o[w][l]);
      end
    end
  end

  // A GF(32) chunk takes a run of slots from its lane, so every enabled slot
  // but the first gets the second symbol. Power-up masks need not be runs,
  // but their stage then holds the same symbols in both copies.
  logic [2:0] run32;
  logic [2:0] same32;

  always_comb begin
    run32 = '1;
    same32 = {
      gold.g_upd32.u_upd32.d_sum_q == mutant.g_upd32.u_upd32.d_sum_q &&
              gold.g_upd32.u_upd32.d_min_q == mutant.g_upd32.u_upd32.d_min_q,
      gold.g_upd32.u_upd32.c_sum_q == mutant.g_upd32.u_upd32.c_sum_q,
      gold.g_upd32.u_upd32.b_sym_q == mutant.g_upd32.u_upd32.b_sym_q
    };
    for (int s = 0; s < 2 * LANES; s++) begin
      if (gold.g_upd32.u_upd32.b_mask_q[s] && 4'(s) != 4'(gold.g_upd32.u_upd32.b_lane_q) &&
          !(4'(s) > 4'(gold.g_upd32.u_upd32.b_lane_q) &&
            gold.g_upd32.u_upd32.b_mask_q[4'(gold.g_upd32.u_upd32.b_lane_q) + 4'd1])) begin
        run32[0] = 1'b0;
      end
      if (gold.g_upd32.u_upd32.c_mask_q[s] && 4'(s) != 4'(gold.g_upd32.u_upd32.c_lane_q) &&
          !(4'(s) > 4'(gold.g_upd32.u_upd32.c_lane_q) &&
            gold.g_upd32.u_upd32.c_mask_q[4'(gold.g_upd32.u_upd32.c_lane_q) + 4'd1])) begin
        run32[1] = 1'b0;
      end
      if (gold.g_upd32.u_upd32.d_mask_q[s] && 4'(s) != 4'(gold.g_upd32.u_upd32.d_lane_q) &&
          !(4'(s) > 4'(gold.g_upd32.u_upd32.d_lane_q) &&
            gold.g_upd32.u_upd32.d_mask_q[4'(gold.g_upd32.u_upd32.d_lane_q) + 4'd1])) begin
        run32[2] = 1'b0;
      end
    end
    for (int k = 0; k < 3; k++) begin
      assert (run32[k] || same32[k]);
    end
  end

  always_comb begin
    for (int i = 0; i < SYMS_PER_BEAT32; i++) begin
      assert (gold.g_upd32.u_upd32.b_sym_q[i] == mutant.g_upd32.u_upd32.b_sym_q[i] ||
              !(gold.g_upd32.u_upd32.b_mask_q[4'(gold.g_upd32.u_upd32.b_lane_q) + 4'(i)] &&
                gold.g_upd32.u_upd32.b_new_q && !gold.g_upd32.u_upd32.b_sure_q));
      assert (gold.g_upd32.u_upd32.c_sum_q[i] == mutant.g_upd32.u_upd32.c_sum_q[i] ||
              !gold.g_upd32.u_upd32.c_mask_q[4'(gold.g_upd32.u_upd32.c_lane_q) + 4'(i)]);
      assert ((gold.g_upd32.u_upd32.d_sum_q[i] == mutant.g_upd32.u_upd32.d_sum_q[i] &&
               gold.g_upd32.u_upd32.d_min_q[i] == mutant.g_upd32.u_upd32.d_min_q[i]) ||
              !gold.g_upd32.u_upd32.d_mask_q[4'(gold.g_upd32.u_upd32.d_lane_q) + 4'(i)]);
    end
    for (int w = 0; w < 2; w++) begin
      for (int l = 0; l < LANES; l++) begin
        assert (gold.g_upd32.u_upd32.ld_data_o[w][l] == mutant.g_upd32.u_upd32.ld_data_o[w][l] ||
                !gold.g_upd32.u_upd32.ld_lane_en_o[w][l]);
      end
    end
  end

  // A GF(32) chunk starts in the first word, so a second word is enabled from
  // its lane 0
  always_comb begin
    assert (!gold.g_upd32.u_upd32.b_valid_q ||
            gold.g_upd32.u_upd32.b_mask_q[2*LANES-1:LANES] == '0 ||
            gold.g_upd32.u_upd32.b_mask_q[LANES]);
    assert (!gold.g_upd32.u_upd32.c_valid_q ||
            gold.g_upd32.u_upd32.c_mask_q[2*LANES-1:LANES] == '0 ||
            gold.g_upd32.u_upd32.c_mask_q[LANES]);
    assert (!gold.g_upd32.u_upd32.d_valid_q ||
            gold.g_upd32.u_upd32.d_mask_q[2*LANES-1:LANES] == '0 ||
            gold.g_upd32.u_upd32.d_mask_q[LANES]);
    assert (!gold.g_upd32.u_upd32.ld_valid_q[1] || gold.g_upd32.u_upd32.ld_lane_en_o[1][0]);
    assert (!gold.g_upd32.u_upd32.ld_valid_q[0] || gold.g_upd32.u_upd32.ld_lane_en_o[0] != '0);
  end

  // ===========================================================================
  // HARQ write queue
  // ===========================================================================

  // Row data may differ only in lanes that are not written, and a GF(32) row
  // is written whole. Every other field is equal in every entry.
  localparam int QUEUE_DEPTH = 8;

  always_comb begin
    assert (gold.g_harq.u_harq.tail_q ==
            gold.g_harq.u_harq.head_q + gold.g_harq.u_harq.count_q[2:0]);
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      logic [2:0] distance;
      logic       live;
      distance = 3'(i) - gold.g_harq.u_harq.head_q;
      live     = 4'(distance) < gold.g_harq.u_harq.count_q;
      assert (gold.g_harq.u_harq.queue_q[i].add == mutant.g_harq.u_harq.queue_q[i].add);
      assert (gold.g_harq.u_harq.queue_q[i].row == mutant.g_harq.u_harq.queue_q[i].row);
      assert (gold.g_harq.u_harq.queue_q[i].lane_en == mutant.g_harq.u_harq.queue_q[i].lane_en);
      assert (gold.g_harq.u_harq.queue_q[i].bank == mutant.g_harq.u_harq.queue_q[i].bank);
      assert (gold.g_harq.u_harq.queue_q[i].word == mutant.g_harq.u_harq.queue_q[i].word);
      assert (gold.g_harq.u_harq.queue_q[i].ctx_en == mutant.g_harq.u_harq.queue_q[i].ctx_en);
      for (int k = 0; k < 2; k++) begin
        assert (!(live && gold.g_harq.u_harq.queue_valid_q[i][k] && gold.q32_q) ||
                gold.g_harq.u_harq.queue_q[i].data[k] == mutant.g_harq.u_harq.queue_q[i].data[k]);
        for (int l = 0; l < LANES; l++) begin
          assert (!(live && gold.g_harq.u_harq.queue_valid_q[i][k] &&
                    gold.g_harq.u_harq.queue_q[i].lane_en[k][l]) ||
                  gold.g_harq.u_harq.queue_q[i].data[k][l*SYM4_W+:SYM4_W] ==
                  mutant.g_harq.u_harq.queue_q[i].data[k][l*SYM4_W+:SYM4_W]);
        end
      end
    end
  end

  // ===========================================================================
  // Reachability
  // ===========================================================================

  // A GF(4) chunk that has passed the walker, the read stage and the update
  // pipeline, on its way to the HARQ process
  always_comb begin
    cover (gold.up_valid[0] && gold.up_lane_en[0][0] && !gold.q32_q && !gold.harq_bypass);
  end

endmodule
