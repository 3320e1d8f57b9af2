// =============================================================================
// llrin_sva.sv : intake symbol accounting check in simulation
// =============================================================================

`include "erw_assert.svh"

module llrin_sva
  import erw_pkg::*;
#(
  parameter int CountW = 6,
  parameter int LenW   = 5
) (
  input logic              clk_i,
  input logic              rst_ni,
  input logic              q32_i,
  input logic              in_frame_i,
  input logic              act_take_i,
  input logic [   E_W-1:0] act_e_i,
  input logic              take_i,
  input logic              take_last_i,
  input logic [   E_W-1:0] in_rem_i,
  input logic              in_open_i,
  input logic [  LenW-1:0] pop_len_i,
  input logic [CountW-1:0] count_i,
  input logic              hold_valid_i,
  input logic [  LenW-1:0] hold_cnt_i,
  input logic              walk_busy_i,
  input logic [   E_W-1:0] walk_left_i,
  input logic              chunk_new_i,
  input logic [  LenW-1:0] chunk_len_i,
  input logic              run_done_i
);

  localparam int BEAT_SYMS = SYMS_PER_BEAT4;
  localparam int BEAT32_SYMS = LLR_DATA_W / SYM32_W;

  // ===========================================================================
  // Symbols taken and handed on in the current frame
  // ===========================================================================

  logic [E_W-1:0] take_cnt;
  logic [E_W-1:0] held;
  logic [E_W-1:0] taken_q;
  logic [E_W-1:0] used_q;
  logic [E_W-1:0] e_q;

  // The walker's registered chunk is not yet counted as used
  logic [E_W-1:0] chunk;

  assign chunk    = chunk_new_i ? E_W'(chunk_len_i) : '0;
  assign take_cnt = take_last_i ? in_rem_i : E_W'(q32_i ? BEAT32_SYMS : BEAT_SYMS);
  assign held     = E_W'(count_i) + (hold_valid_i ? E_W'(hold_cnt_i) : '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q <= '0;
      used_q  <= '0;
      e_q     <= '0;
    end else if (act_take_i) begin
      taken_q <= '0;
      used_q  <= '0;
      e_q     <= act_e_i;
    end else begin
      taken_q <= taken_q + (take_i ? take_cnt : '0);
      used_q  <= used_q + E_W'(pop_len_i);
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  // Every symbol taken is handed on once and in order, and a frame that ends
  // cleanly took and handed on exactly E symbols
  `ERW_ASSERT(a_llr_conserve, in_frame_i |-> taken_q == used_q + held)
  `ERW_ASSERT(a_llr_frame_total, run_done_i |-> taken_q == e_q && used_q == e_q)
  `ERW_ASSERT(a_llr_in_total, in_frame_i && in_open_i |-> taken_q + in_rem_i == e_q)
  `ERW_ASSERT(a_llr_walk_total, in_frame_i && walk_busy_i |-> used_q + walk_left_i + chunk == e_q)

endmodule

bind erw_llrin llrin_sva #(
  .CountW(CNT_W),
  .LenW  (LEN_W)
) u_llrin_sva (
  .clk_i       (clk_i),
  .rst_ni      (rst_ni),
  .q32_i       (q32_q),
  .in_frame_i  (state_q == ST_RUN),
  .act_take_i  (act_take),
  .act_e_i     (frm_act_i.e),
  .take_i      (hold_load),
  .take_last_i (beat_last_exp),
  .in_rem_i    (in_rem_q),
  .in_open_i   (in_open_q),
  .pop_len_i   (pop_len),
  .count_i     (ring_used),
  .hold_valid_i(hold_valid_q),
  .hold_cnt_i  (hold_cnt_q),
  .walk_busy_i (walk_busy),
  .walk_left_i (u_walk.data_left_q),
  .chunk_new_i (u_walk.chunk_valid_q && u_walk.chunk_new_q),
  .chunk_len_i (u_walk.chunk_len_q),
  .run_done_i  (run_done)
);
