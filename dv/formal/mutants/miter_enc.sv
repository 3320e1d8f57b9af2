// =============================================================================
// miter_enc.sv : encoder against its mutant
// =============================================================================

module miter_enc
  import erw_pkg::*;
(
  input logic                       clk_i,
  input logic                       rst_ni,
  input logic                       start_valid_i,
  input logic      [    CODE_W-1:0] start_code_i,
  input code_hdr_t                  start_hdr_i,
  input logic      [       POS_W:0] start_s_i,
  input logic                       in_valid_i,
  input logic      [LLR_DATA_W-1:0] in_data_i,
  input logic                       in_last_i,
  input logic                       row_rd_ready_i,
  input code_row_t                  row_rd_data_i,
  input logic                       out_ready_i
);

  // ===========================================================================
  // Original and mutant
  // ===========================================================================

  logic [1:0]                 idle;
  logic [1:0]                 in_ready;
  logic [1:0]                 frame_done;
  logic [1:0]                 frame_len_err;
  logic [1:0]                 row_rd_valid;
  logic [1:0][    CODE_W-1:0] row_rd_code;
  logic [1:0][     ROW_W-1:0] row_rd_row;
  logic [1:0]                 ready;
  logic [1:0]                 out_valid;
  logic [1:0][OUT_DATA_W-1:0] out_data;
  logic [1:0]                 out_last;
  logic [1:0]                 done;

  erw_enc gold (
    .clk_i          (clk_i),
    .arst_ni        (rst_ni),
    .start_valid_i  (start_valid_i),
    .start_code_i   (start_code_i),
    .start_hdr_i    (start_hdr_i),
    .start_s_i      (start_s_i),
    .idle_o         (idle[0]),
    .in_valid_i     (in_valid_i),
    .in_ready_o     (in_ready[0]),
    .in_data_i      (in_data_i),
    .in_last_i      (in_last_i),
    .frame_done_o   (frame_done[0]),
    .frame_len_err_o(frame_len_err[0]),
    .row_rd_valid_o (row_rd_valid[0]),
    .row_rd_ready_i (row_rd_ready_i),
    .row_rd_code_o  (row_rd_code[0]),
    .row_rd_row_o   (row_rd_row[0]),
    .row_rd_data_i  (row_rd_data_i),
    .ready_o        (ready[0]),
    .out_valid_o    (out_valid[0]),
    .out_ready_i    (out_ready_i),
    .out_data_o     (out_data[0]),
    .out_last_o     (out_last[0]),
    .done_o         (done[0])
  );

  erw_enc_mutant mutant (
    .clk_i          (clk_i),
    .arst_ni        (rst_ni),
    .start_valid_i  (start_valid_i),
    .start_code_i   (start_code_i),
    .start_hdr_i    (start_hdr_i),
    .start_s_i      (start_s_i),
    .idle_o         (idle[1]),
    .in_valid_i     (in_valid_i),
    .in_ready_o     (in_ready[1]),
    .in_data_i      (in_data_i),
    .in_last_i      (in_last_i),
    .frame_done_o   (frame_done[1]),
    .frame_len_err_o(frame_len_err[1]),
    .row_rd_valid_o (row_rd_valid[1]),
    .row_rd_ready_i (row_rd_ready_i),
    .row_rd_code_o  (row_rd_code[1]),
    .row_rd_row_o   (row_rd_row[1]),
    .row_rd_data_i  (row_rd_data_i),
    .ready_o        (ready[1]),
    .out_valid_o    (out_valid[1]),
    .out_ready_i    (out_ready_i),
    .out_data_o     (out_data[1]),
    .out_last_o     (out_last[1]),
    .done_o         (done[1])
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

  // A committed code has 1 to MAX_ROWS block rows. Larger headers would read
  // the row tables past their last entry, which holds no value in either copy.
  always_comb begin
    if (idle[0] && start_valid_i) begin
      assume (start_hdr_i.mb != '0 && start_hdr_i.mb <= ROW_W'(MAX_ROWS));
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  // Every output, payloads included, is compared in every cycle
  always_comb begin
    assert (idle[0] == idle[1]);
    assert (in_ready[0] == in_ready[1]);
    assert (frame_done[0] == frame_done[1]);
    assert (frame_len_err[0] == frame_len_err[1]);
    assert (row_rd_valid[0] == row_rd_valid[1]);
    assert (row_rd_code[0] == row_rd_code[1]);
    assert (row_rd_row[0] == row_rd_row[1]);
    assert (ready[0] == ready[1]);
    assert (out_valid[0] == out_valid[1]);
    assert (out_data[0] == out_data[1]);
    assert (out_last[0] == out_last[1]);
    assert (done[0] == done[1]);
  end

  // ===========================================================================
  // State
  // ===========================================================================

  // State codes: ST_IDLE 0, ST_SETUP 1, ST_OUT 5
  logic [2:0] state;
  logic       job;
  logic       run;

  assign state = 3'(gold.state_q);
  assign job   = state != 3'd0;
  assign run   = job && state != 3'd1;

  // The read-pending flag may differ only in the idle state, which reset
  // holds and which clears the flag in the next cycle
  always_comb begin
    `include "match.svh"
    assert (gold.read_pend_q == mutant.read_pend_q || state == 3'd0);
  end

  // Row table indices stay below the block row count of the job. The
  // matched registers make these lemmas hold in the mutant as well. The
  // idle flag follows the state, because the header assumption reads it.
  always_comb begin
    assert (gold.idle_q == !job && gold.ready_q == (state == 3'd5));
    assert (!job || (gold.mb_q != '0 && gold.mb_q <= ROW_W'(MAX_ROWS)));
    assert (!run || gold.issue_row_q < gold.mb_q);
    assert (!job || gold.solve_q <= (ROW_W + 1)'(gold.mb_q) + 1'b1);
  end

  // ===========================================================================
  // Reachability
  // ===========================================================================

  // The mutant flag out of reset, a store read in use and a whole codeword
  // with information and parity chunks
  always_comb begin
    if (!init_q) begin
      cover (rst_ni && gold.read_pend_q != mutant.read_pend_q);
      cover (state == 3'd5 && gold.read_pend_q && gold.chunk_info);
      cover (done[0] && gold.info_cols_q == 6'd1 && gold.z_q != '0 && gold.beats_q != '0);
    end
  end

endmodule
