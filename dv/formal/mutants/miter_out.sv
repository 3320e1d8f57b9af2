// =============================================================================
// miter_out.sv : output unit against its mutant
// =============================================================================

module miter_out
  import erw_pkg::*;
(
  input logic                                clk_i,
  input logic                                rst_ni,
  input logic                                out_cmd_valid_i,
  input out_cmd_t                            out_cmd_i,
  input logic     [     MAX_Z-1:0][GF_W-1:0] dr_hd_i,
  input logic                                m_axis_tready_i,
  input logic                                enc_valid_i,
  input logic     [OUT_DATA_W-1:0]           enc_data_i,
  input logic                                enc_last_i
);

  // ===========================================================================
  // Original and mutant
  // ===========================================================================

  logic      [1:0]                 cmd_ready;
  logic      [1:0]                 done_valid;
  out_done_t [1:0]                 done;
  logic      [1:0]                 dr_valid;
  logic      [1:0]                 dr_ctx;
  logic      [1:0]                 dr_q32;
  logic      [1:0][     COL_W-1:0] dr_bank;
  logic      [1:0]                 tvalid;
  logic      [1:0][OUT_DATA_W-1:0] tdata;
  logic      [1:0][   TUSER_W-1:0] tuser;
  logic      [1:0]                 tlast;
  logic      [1:0]                 enc_ready;

  erw_out gold (
    .clk_i           (clk_i),
    .arst_ni         (rst_ni),
    .out_cmd_valid_i (out_cmd_valid_i),
    .out_cmd_ready_o (cmd_ready[0]),
    .out_cmd_i       (out_cmd_i),
    .out_done_valid_o(done_valid[0]),
    .out_done_o      (done[0]),
    .dr_valid_o      (dr_valid[0]),
    .dr_ctx_o        (dr_ctx[0]),
    .dr_q32_o        (dr_q32[0]),
    .dr_bank_o       (dr_bank[0]),
    .dr_hd_i         (dr_hd_i),
    .m_axis_tvalid_o (tvalid[0]),
    .m_axis_tready_i (m_axis_tready_i),
    .m_axis_tdata_o  (tdata[0]),
    .m_axis_tuser_o  (tuser[0]),
    .m_axis_tlast_o  (tlast[0]),
    .enc_valid_i     (enc_valid_i),
    .enc_ready_o     (enc_ready[0]),
    .enc_data_i      (enc_data_i),
    .enc_last_i      (enc_last_i)
  );

  erw_out_mutant mutant (
    .clk_i           (clk_i),
    .arst_ni         (rst_ni),
    .out_cmd_valid_i (out_cmd_valid_i),
    .out_cmd_ready_o (cmd_ready[1]),
    .out_cmd_i       (out_cmd_i),
    .out_done_valid_o(done_valid[1]),
    .out_done_o      (done[1]),
    .dr_valid_o      (dr_valid[1]),
    .dr_ctx_o        (dr_ctx[1]),
    .dr_q32_o        (dr_q32[1]),
    .dr_bank_o       (dr_bank[1]),
    .dr_hd_i         (dr_hd_i),
    .m_axis_tvalid_o (tvalid[1]),
    .m_axis_tready_i (m_axis_tready_i),
    .m_axis_tdata_o  (tdata[1]),
    .m_axis_tuser_o  (tuser[1]),
    .m_axis_tlast_o  (tlast[1]),
    .enc_valid_i     (enc_valid_i),
    .enc_ready_o     (enc_ready[1]),
    .enc_data_i      (enc_data_i),
    .enc_last_i      (enc_last_i)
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

  // Payloads are compared while their valid is asserted
  always_comb begin
    assert (cmd_ready[0] == cmd_ready[1]);
    assert (done_valid[0] == done_valid[1]);
    assert (dr_valid[0] == dr_valid[1]);
    assert (tvalid[0] == tvalid[1]);
    assert (enc_ready[0] == enc_ready[1]);
    assert (!done_valid[0] || done[0] == done[1]);
    assert (!dr_valid[0] || (dr_ctx[0] == dr_ctx[1] && dr_q32[0] == dr_q32[1] &&
                            dr_bank[0] == dr_bank[1]));
    assert (!tvalid[0] || (tdata[0] == tdata[1] && tuser[0] == tuser[1] && tlast[0] == tlast[1]));
  end

  // ===========================================================================
  // State
  // ===========================================================================

  // The context register differs only until the first command is taken.
  // OS_INIT and OS_IDLE are the first two state codes, and until then no
  // read and no encoded beat can be in flight.
  always_comb begin
    `include "match.svh"
    assert (gold.ctx_q == mutant.ctx_q ||
            (3'(gold.state_q) <= 3'd1 && gold.fifo_cnt_q == '0 && !gold.done_valid_q &&
             gold.rd_valid_q == '0 && gold.flight_q == '0 && !gold.enc_open_q &&
             !gold.enc_ready_q && (!gold.cmd_ready_q || 3'(gold.state_q) == 3'd1)));
  end

  // ===========================================================================
  // Reachability
  // ===========================================================================

  // A decode result and an encoded codeword (OS_ENC is state code 4)
  always_comb begin
    if (!init_q) begin
      cover (done_valid[0] && done[0].ctx);
      cover (tvalid[0] && tlast[0] && 3'(gold.state_q) == 3'd4);
    end
  end

endmodule
