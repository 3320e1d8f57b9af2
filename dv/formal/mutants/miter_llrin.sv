// =============================================================================
// miter_llrin.sv : LLR intake against its mutant
// =============================================================================

module miter_llrin
  import erw_pkg::*;
(
  input logic                                            clk_i,
  input logic                                            rst_ni,
  input logic                                            s_axis_tvalid_i,
  input logic     [LLR_DATA_W-1:0]                       s_axis_tdata_i,
  input logic     [   TUSER_W-1:0]                       s_axis_tuser_i,
  input logic                                            s_axis_tlast_i,
  input logic                                            frm_act_valid_i,
  input frm_act_t                                        frm_act_i,
  input logic     [           1:0][LANES-1:0][SYM_W-1:0] lr_data_i
);

  localparam int RING_DEPTH = 2 * SYMS_PER_BEAT4;
  localparam int SPAN32 = SYM32_W / SYM4_W;

  // ===========================================================================
  // Original and mutant
  // ===========================================================================

  logic      [1:0]                                    tready;
  logic      [1:0]                                    head_valid;
  logic      [1:0][SLOT_W-1:0]                        slot;
  logic      [1:0][ SEQ_W-1:0]                        seq;
  logic      [1:0]                                    last;
  logic      [1:0]                                    done_valid;
  frm_done_t [1:0]                                    done;
  logic      [1:0][       1:0]                        ld_valid;
  logic      [1:0]                                    ld_ctx;
  logic      [1:0]                                    ld_q32;
  logic      [1:0][       1:0][ COL_W-1:0]            ld_bank;
  logic      [1:0][       1:0][WORD_W-1:0]            ld_word;
  logic      [1:0][       1:0][ LANES-1:0]            ld_lane_en;
  logic      [1:0][       1:0][ LANES-1:0][SYM_W-1:0] ld_data;
  logic      [1:0][       1:0]                        lr_valid;
  logic      [1:0]                                    lr_ctx;
  logic      [1:0][       1:0][ COL_W-1:0]            lr_bank;
  logic      [1:0][       1:0][WORD_W-1:0]            lr_word;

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
    .lr_data_i       (lr_data_i)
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
    .lr_data_i       (lr_data_i)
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

  // Load data is compared on the enabled lanes of a valid word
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
    for (int w = 0; w < 2; w++) begin
      for (int l = 0; l < LANES; l++) begin
        assert (!(ld_valid[0][w] && ld_lane_en[0][w][l]) || ld_data[0][w][l] == ld_data[1][w][l]);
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

  // ===========================================================================
  // Reachability
  // ===========================================================================

  always_comb begin
    cover (ld_valid[0][0] && ld_lane_en[0][0][0]);
  end

endmodule
