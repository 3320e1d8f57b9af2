// =============================================================================
// fv_out.sv : output stream backpressure proof harness
// =============================================================================

module fv_out
  import erw_pkg::*;
(
  input logic                           clk_i,
  input logic                           rst_ni,
  input logic                           out_cmd_valid_i,
  input out_cmd_t                       out_cmd_i,
  input logic     [MAX_Z-1:0][GF_W-1:0] dr_hd_i,
  input logic                           m_axis_tready_i
);

  logic                       out_cmd_ready;
  logic                       out_done_valid;
  out_done_t                  out_done;
  logic                       dr_valid;
  logic                       dr_ctx;
  logic                       dr_q32;
  logic      [     COL_W-1:0] dr_bank;
  logic                       tvalid;
  logic      [OUT_DATA_W-1:0] tdata;
  logic      [   TUSER_W-1:0] tuser;
  logic                       tlast;

  erw_out u_out (
    .clk_i           (clk_i),
    .arst_ni         (rst_ni),
    .out_cmd_valid_i (out_cmd_valid_i),
    .out_cmd_ready_o (out_cmd_ready),
    .out_cmd_i       (out_cmd_i),
    .out_done_valid_o(out_done_valid),
    .out_done_o      (out_done),
    .dr_valid_o      (dr_valid),
    .dr_ctx_o        (dr_ctx),
    .dr_q32_o        (dr_q32),
    .dr_bank_o       (dr_bank),
    .dr_hd_i         (dr_hd_i),
    .m_axis_tvalid_o (tvalid),
    .m_axis_tready_i (m_axis_tready_i),
    .m_axis_tdata_o  (tdata),
    .m_axis_tuser_o  (tuser),
    .m_axis_tlast_o  (tlast),
    .enc_valid_i     (1'b0),
    .enc_ready_o     (),
    .enc_data_i      ('0),
    .enc_last_i      (1'b0)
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
  // Stream rules
  // ===========================================================================

  logic                        stall_q;
  logic [OUT_DATA_W+TUSER_W:0] held_q;
  logic [OUT_DATA_W+TUSER_W:0] payload;

  assign payload = {tdata, tuser, tlast};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stall_q <= 1'b0;
    end else begin
      stall_q <= tvalid && !m_axis_tready_i;
    end
  end

  always_ff @(posedge clk_i) begin
    held_q <= payload;
  end

  always_comb begin
    if (!rst_ni) begin
      p_reset_quiet : assert (!tvalid && !out_cmd_ready && !dr_valid && !out_done_valid);
    end else begin
      p_hold : assert (!stall_q || (tvalid && payload == held_q));

      // Inductive helpers on the output FIFO
      p_fifo_count : assert (u_out.fifo_cnt_q <= 3'd4);
      p_fifo_ptrs : assert (u_out.fifo_wr_q == u_out.fifo_rd_q + u_out.fifo_cnt_q[1:0]);
      p_fifo_valid : assert (tvalid == (u_out.fifo_cnt_q != 3'd0));
    end
  end

endmodule
