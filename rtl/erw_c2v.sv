// =============================================================================
// erw_c2v.sv : C2V record store, eight lane tiles
// =============================================================================

module erw_c2v
  import erw_pkg::*;
(
  input logic clk_i,
  input logic arst_ni,

  input  dec_issue_t             iss_i,
  output cnu_c2v4_t  [LANES-1:0] rd_c2v_o,
  output cnu_c2v32_t [LANES-1:0] rd_c2v32_o,

  input dec_wb_t                wb_i,
  input c2v_rec4_t  [LANES-1:0] wb_rec_i,
  input c2v_rec32_t [LANES-1:0] wb_rec32_i
);

  // ===========================================================================
  // Lane tiles
  // ===========================================================================

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    erw_c2v_lane u_lane (
      .clk_i       (clk_i),
      .arst_ni     (arst_ni),
      .iss_valid_i (iss_i.valid),
      .iss_q32_i   (iss_i.q32),
      .iss_beat_i  (iss_i.beat),
      .iss_group_i (iss_i.group),
      .iss_first_i (iss_i.first_iter),
      .iss_offset_i(iss_i.offset),
      .rd_c2v_o    (rd_c2v_o[lane]),
      .rd_c2v32_o  (rd_c2v32_o[lane]),
      .wb_valid_i  (wb_i.valid),
      .wb_q32_i    (wb_i.q32),
      .wb_beat_i   (wb_i.beat),
      .wb_group_i  (wb_i.group),
      .wb_rec_i    (wb_rec_i[lane]),
      .wb_rec32_i  (wb_rec32_i[lane])
    );
  end

  // The tiles take neither the context nor the APP addresses
  logic unused_fields;

  assign unused_fields = ^{iss_i.ctx, iss_i.addr, wb_i.ctx, wb_i.addr};

endmodule
