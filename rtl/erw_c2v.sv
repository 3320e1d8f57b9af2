// =============================================================================
// erw_c2v.sv : compressed C2V record store and regeneration
// =============================================================================

`include "erw_assert.svh"

module erw_c2v
  import erw_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input  dec_issue_t             iss_i,
  output cnu_c2v4_t  [LANES-1:0] rd_c2v_o,

  input dec_wb_t               wb_i,
  input c2v_rec4_t [LANES-1:0] wb_rec_i
);

  localparam int WORD_BITS = LANES * C2V_REC4_W;

  if (APP_RD_LAT != 3) begin : g_latency_check
    $error("erw_c2v has a read latency of 3, APP_RD_LAT is %0d", APP_RD_LAT);
  end

  // ===========================================================================
  // Record store
  // ===========================================================================

  logic [WORD_BITS-1:0] rd_word;

  erw_rf_1r1w #(
      .DEPTH(MAX_GROUPS),
      .WIDTH(WORD_BITS)
  ) u_store (
    .clk_i  (clk_i),
    .re_i   (iss_i.valid),
    .raddr_i(iss_i.group),
    .rdata_o(rd_word),
    .we_i   (wb_i.valid),
    .waddr_i(wb_i.group),
    .wdata_i(wb_rec_i)
  );

  // ===========================================================================
  // Read pipeline
  // ===========================================================================

  logic [         2:1] valid_q;
  logic [         2:1] first_q;
  logic [OFFSET_W-1:0] offset_q[1:2];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[1], iss_i.valid};
    end
  end

  always_ff @(posedge clk_i) begin
    first_q     <= {first_q[1], iss_i.first_iter};
    offset_q[1] <= iss_i.offset;
    offset_q[2] <= offset_q[1];
  end

  // The store's output feeds a register first, so the regeneration below
  // starts from a flop and not from the macro's access time.
  c2v_rec4_t [LANES-1:0] rec_q;

  always_ff @(posedge clk_i) begin
    rec_q <= rd_word;
  end

  // ===========================================================================
  // Regeneration
  // ===========================================================================

  cnu_c2v4_t [LANES-1:0] c2v_old;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int p = 0; p < MAX_COLS; p++) begin
        c2v_old[lane][p] = first_q[2] ? '0 : c2v_regen4(rec_q[lane], COL_W'(p), offset_q[2]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    rd_c2v_o <= c2v_old;
  end

  // Only the group address and the valid bit matter here
  logic unused_fields;

  assign unused_fields = ^{iss_i.ctx, iss_i.q32, iss_i.beat, iss_i.addr, wb_i.ctx, wb_i.q32, wb_i.beat, wb_i.addr};

  // ===========================================================================
  // Assertions
  // ===========================================================================

  logic valid_out_q;
  logic first_out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_out_q <= '0;
    end else begin
      valid_out_q <= valid_q[2];
    end
  end

  always_ff @(posedge clk_i) begin
    first_out_q <= first_q[2];
  end

  `ERW_ASSERT_KNOWN(a_iss_valid_known, 1'b1, iss_i.valid)
  `ERW_ASSERT_KNOWN(a_wb_valid_known, 1'b1, wb_i.valid)
  `ERW_ASSERT_KNOWN(a_iss_known, iss_i.valid, {iss_i.group, iss_i.first_iter, iss_i.offset})
  `ERW_ASSERT_KNOWN(a_wb_known, wb_i.valid, {wb_i.group, wb_rec_i})
  `ERW_ASSERT(a_iss_group_range, iss_i.valid |-> iss_i.group < GROUP_W'(MAX_GROUPS))
  `ERW_ASSERT(a_wb_group_range, wb_i.valid |-> wb_i.group < GROUP_W'(MAX_GROUPS))
  `ERW_ASSERT(a_no_read_write_hit, (iss_i.valid && wb_i.valid) |-> iss_i.group != wb_i.group)
  `ERW_ASSERT_KNOWN(a_rec_known, valid_q[2] && !first_q[2], rec_q)
  `ERW_ASSERT_KNOWN(a_out_known, valid_out_q, rd_c2v_o)
  `ERW_ASSERT(a_first_zero, (valid_out_q && first_out_q) |-> rd_c2v_o == '0)

endmodule
