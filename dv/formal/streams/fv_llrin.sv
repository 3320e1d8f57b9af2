// =============================================================================
// fv_llrin.sv : input stream intake proof harness
// =============================================================================

module fv_llrin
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
  input logic     [           1:0][HARQ_ROW_W-1:0]            hc_data_i
);

  logic                                          tready;
  logic                                          head_valid;
  logic      [SLOT_W-1:0]                        head_slot;
  logic      [ SEQ_W-1:0]                        head_seq;
  logic                                          frm_last;
  logic      [ LAT_W-1:0]                        frm_last_lat;
  logic                                          done_valid;
  frm_done_t                                     done;
  logic      [       1:0]                        ld_valid;
  logic                                          ld_ctx;
  logic                                          ld_q32;
  logic      [       1:0][ COL_W-1:0]            ld_bank;
  logic      [       1:0][WORD_W-1:0]            ld_word;
  logic      [       1:0][ LANES-1:0]            ld_lane_en;
  logic      [       1:0][ LANES-1:0][SYM_W-1:0] ld_data;
  logic      [       1:0]                        lr_valid;
  logic                                          lr_ctx;
  logic      [       1:0][ COL_W-1:0]            lr_bank;
  logic      [       1:0][WORD_W-1:0]            lr_word;

  erw_llrin u_llrin (
    .clk_i           (clk_i),
    .arst_ni         (rst_ni),
    .s_axis_tvalid_i (s_axis_tvalid_i),
    .s_axis_tready_o (tready),
    .s_axis_tdata_i  (s_axis_tdata_i),
    .s_axis_tuser_i  (s_axis_tuser_i),
    .s_axis_tlast_i  (s_axis_tlast_i),
    .frm_head_valid_o(head_valid),
    .frm_slot_o      (head_slot),
    .frm_seq_o       (head_seq),
    .frm_act_valid_i (frm_act_valid_i),
    .frm_act_i       (frm_act_i),
    .frm_last_o      (frm_last),
    .frm_last_lat_o  (frm_last_lat),
    .frm_done_valid_o(done_valid),
    .frm_done_o      (done),
    .ld_valid_o      (ld_valid),
    .ld_ctx_o        (ld_ctx),
    .ld_q32_o        (ld_q32),
    .ld_bank_o       (ld_bank),
    .ld_word_o       (ld_word),
    .ld_lane_en_o    (ld_lane_en),
    .ld_data_o       (ld_data),
    .lr_valid_o      (lr_valid),
    .lr_ctx_o        (lr_ctx),
    .lr_bank_o       (lr_bank),
    .lr_word_o       (lr_word),
    .lr_data_i       (lr_data_i),
    .hw_valid_o      (),
    .hw_ready_i      (hw_ready_i),
    .hw_proc_o       (),
    .hw_q32_o        (),
    .hw_row_o        (),
    .hw_lane_en_o    (),
    .hw_add_o        (),
    .hw_data_o       (),
    .hc_valid_i      (hc_valid_i),
    .hc_lane_en_i    (hc_lane_en_i),
    .hc_data_i       (hc_data_i),
    .enc_start_o     (),
    .enc_valid_o     (),
    .enc_ready_i     (1'b0),
    .enc_data_o      (),
    .enc_last_o      (),
    .enc_done_i      (1'b0),
    .enc_len_err_i   (1'b0)
  );

  // ===========================================================================
  // Environment
  // ===========================================================================

  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end
  end

  // ===========================================================================
  // Symbol accounting
  // ===========================================================================

  localparam logic [5:0] RING_DEPTH = 6'd32;
  localparam logic [5:0] RING32_DEPTH = 6'd4;
  localparam logic [4:0] BEAT_SYMS = 5'd16;
  localparam logic [4:0] BEAT32_SYMS = 5'd2;

  logic [5:0] ring_depth;
  logic [4:0] beat_syms;

  assign ring_depth = u_llrin.q32_q ? RING32_DEPTH : RING_DEPTH;
  assign beat_syms  = u_llrin.q32_q ? BEAT32_SYMS : BEAT_SYMS;

  // Beats on the port and beats taken by the intake behind the skid register.
  // Symbols of the frame taken into the held beat and handed to the walker.
  // The intake states are compared by encoding (ST_HEAD 0, ST_RUN 1).
  logic           port_beat;
  logic           beat;
  logic           take;
  logic [    4:0] take_cnt;
  logic [E_W-1:0] taken_q;
  logic [E_W-1:0] used_q;
  logic [E_W-1:0] e_q;
  logic [E_W-1:0] held;
  logic           in_frame;
  logic [E_W-1:0] walk_chunk;

  assign port_beat = s_axis_tvalid_i && tready;
  assign beat = u_llrin.beat;
  assign take = u_llrin.hold_load;
  assign take_cnt = u_llrin.beat_last_exp ? 5'(u_llrin.in_rem_q) : beat_syms;
  assign held = E_W'(u_llrin.ring_used) + (u_llrin.hold_valid_q ? E_W'(u_llrin.hold_cnt_q) : '0);
  assign in_frame = u_llrin.state_q == 3'd1;
  assign walk_chunk = (u_llrin.u_walk.chunk_valid_q && u_llrin.u_walk.chunk_new_q) ?
                      E_W'(u_llrin.u_walk.chunk_len_q) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q <= '0;
      used_q  <= '0;
      e_q     <= '0;
    end else if (u_llrin.act_take) begin
      taken_q <= '0;
      used_q  <= '0;
      e_q     <= frm_act_i.e;
    end else begin
      taken_q <= taken_q + (take ? E_W'(take_cnt) : '0);
      used_q  <= used_q + E_W'(u_llrin.pop_len);
    end
  end

  // Cycles since the port edge that took the latest last beat, held at the
  // top. At the end of a last-beat report the job queue's latency must equal
  // it, whatever the beat waited in the skid register.
  logic [LAT_W-1:0] port_age_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_age_q <= '0;
    end else if (port_beat && s_axis_tlast_i) begin
      port_age_q <= LAT_W'(1);
    end else if (port_age_q != '1) begin
      port_age_q <= port_age_q + 1'b1;
    end
  end

  always_comb begin
    if (!rst_ni) begin
      p_reset_quiet :
      assert (!tready && !head_valid && !done_valid && ld_valid == '0 && lr_valid == '0);
    end else begin
      // The port ready is a register, and a port beat never overwrites the
      // skid register
      p_ready_flop : assert (tready == u_llrin.tready_q);
      p_skid_free : assert (!port_beat || !u_llrin.skid_valid_q);
      p_skid_ready : assert (!u_llrin.skid_valid_q || !tready);
      p_skid_kept : assert (!u_llrin.skid_valid_q || u_llrin.in_valid);

      // A beat is taken only while the intake can keep it, and is never overwritten
      p_take_room : assert (!take || !u_llrin.hold_valid_q || u_llrin.hold_push);
      p_beat_used :
      assert (!(beat && in_frame) || take || u_llrin.len_early || u_llrin.len_missing);
      p_no_take_idle : assert (!beat || u_llrin.state_q != 3'd0);

      // Every symbol taken is handed on exactly once and in order
      p_conserve : assert (!in_frame || taken_q == used_q + held);
      p_ring_room : assert (u_llrin.ring_used <= ring_depth);
      p_pop_counted : assert (u_llrin.pop_q <= u_llrin.count_q);
      p_ring_order : assert (u_llrin.ring_tail_q == u_llrin.ring_head_q + u_llrin.ring_used[4:0]);
      p_pop_held : assert (6'(u_llrin.pop_len) <= u_llrin.ring_used);
      p_push_room :
      assert (!u_llrin.hold_push || 7'(u_llrin.ring_used) - 7'(u_llrin.pop_len) +
                            7'(u_llrin.hold_cnt_q) <= 7'(ring_depth));
      p_hold_count : assert (!u_llrin.hold_valid_q || u_llrin.hold_cnt_q <= beat_syms);

      // A frame that ends cleanly took and handed on exactly E symbols
      p_frame_total : assert (!u_llrin.run_done || (taken_q == e_q && used_q == e_q));
      p_in_total : assert (!in_frame || !u_llrin.in_open_q || taken_q + u_llrin.in_rem_q == e_q);
      p_in_closed : assert (!in_frame || u_llrin.in_open_q || taken_q == e_q);
      p_walk_total :
      assert (!in_frame || !u_llrin.walk_busy || used_q + u_llrin.u_walk.data_left_q + walk_chunk == e_q);
      p_walk_idle : assert (!in_frame || u_llrin.walk_busy || used_q == e_q);
      p_walk_done :
      assert (!in_frame || u_llrin.u_walk.state_q != 2'd0 || u_llrin.u_walk.data_left_q == '0);
      p_chunk_run : assert (!u_llrin.u_walk.chunk_valid_q || u_llrin.u_walk.state_q != 2'd1);

      // The last beat's report carries its latency from the port edge
      p_last_lat : assert (!frm_last || frm_last_lat == port_age_q);
      p_skid_lat :
      assert (!u_llrin.skid_valid_q || !u_llrin.skid_last_q ||
              u_llrin.skid_lat_q == (port_age_q == '1 ? port_age_q : port_age_q + 1'b1));
      p_skid_lat_low : assert (u_llrin.skid_lat_low_full_q == &u_llrin.skid_lat_q[LAT_W/2-1:0]);
      p_skid_lat_high :
      assert (u_llrin.skid_lat_high_full_q == &u_llrin.skid_lat_q[LAT_W-1:LAT_W/2]);
    end
  end

endmodule
