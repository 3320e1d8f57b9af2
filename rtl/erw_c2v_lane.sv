// =============================================================================
// erw_c2v_lane.sv : C2V record tile of one check-node lane
// =============================================================================

`include "erw_assert.svh"

module erw_c2v_lane
  import erw_pkg::*;
(
  input logic clk_i,
  input logic arst_ni,

  input  logic                      iss_valid_i,
  input  logic                      iss_q32_i,
  input  logic       [  BEAT_W-1:0] iss_beat_i,
  input  logic       [ GROUP_W-1:0] iss_group_i,
  input  logic                      iss_first_i,
  input  logic       [OFFSET_W-1:0] iss_offset_i,
  output cnu_c2v4_t                 rd_c2v_o,
  output cnu_c2v32_t                rd_c2v32_o,

  input logic                     wb_valid_i,
  input logic                     wb_q32_i,
  input logic       [ BEAT_W-1:0] wb_beat_i,
  input logic       [GROUP_W-1:0] wb_group_i,
  input c2v_rec4_t                wb_rec_i,
  input c2v_rec32_t               wb_rec32_i
);

  if (APP_RD_LAT != 3) begin : g_latency_check
    $error("erw_c2v_lane has a GF(4) read latency of 3, APP_RD_LAT is %0d", APP_RD_LAT);
  end

  if (C2V_RD_LAT32 != 4) begin : g_latency32_check
    $error("erw_c2v_lane has a GF(32) read latency of 4, C2V_RD_LAT32 is %0d", C2V_RD_LAT32);
  end

  // ===========================================================================
  // Reset
  // ===========================================================================

  logic rst_ni;

  erw_rst_sync #(
    .STAGES(1)
  ) u_rst (
    .clk_i (clk_i),
    .rst_ni(arst_ni),
    .rst_no(rst_ni)
  );

  // ===========================================================================
  // Input registers
  // ===========================================================================

  // Every strobe and the record write are registered here, so that the fan
  // out to the register files starts inside the tile
  logic                     iss_valid_q;
  logic                     iss_q32_q;
  logic      [  BEAT_W-1:0] iss_beat_q;
  logic      [ GROUP_W-1:0] iss_group_q;
  logic                     iss_first_q;
  logic      [OFFSET_W-1:0] iss_offset_q;
  logic                     wb_valid_q;
  logic                     wb_q32_q;
  logic      [  BEAT_W-1:0] wb_beat_q;
  logic      [ GROUP_W-1:0] wb_group_q;
  c2v_rec4_t                wb_rec_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      iss_valid_q <= 1'b0;
      wb_valid_q  <= 1'b0;
    end else begin
      iss_valid_q <= iss_valid_i;
      wb_valid_q  <= wb_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    iss_q32_q    <= iss_q32_i;
    iss_beat_q   <= iss_beat_i;
    iss_group_q  <= iss_group_i;
    iss_first_q  <= iss_first_i;
    iss_offset_q <= iss_offset_i;
    wb_q32_q     <= wb_q32_i;
    wb_beat_q    <= wb_beat_i;
    wb_group_q   <= wb_group_i;
    wb_rec_q     <= wb_rec_i;
  end

  // ===========================================================================
  // Read stage
  // ===========================================================================

  logic                valid_q;
  logic                q32_q;
  logic [  BEAT_W-1:0] beat_q;
  logic                first_q;
  logic [OFFSET_W-1:0] offset_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= iss_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    q32_q    <= iss_q32_q;
    beat_q   <= iss_beat_q;
    first_q  <= iss_first_q;
    offset_q <= iss_offset_q;
  end

  // ===========================================================================
  // GF(4) record store
  // ===========================================================================

  c2v_rec4_t rd_rec;

  erw_rf_1r1w #(
    .DEPTH(MAX_GROUPS),
    .WIDTH(C2V_REC4_W)
  ) u_store (
    .clk_i  (clk_i),
    .re_i   (iss_valid_q && !iss_q32_q),
    .raddr_i(iss_group_q),
    .rdata_o(rd_rec),
    .we_i   (wb_valid_q && !wb_q32_q),
    .waddr_i(wb_group_q),
    .wdata_i(wb_rec_q)
  );

  // ===========================================================================
  // GF(4) regeneration
  // ===========================================================================

  // The store's output is used in the cycle it appears, which pays for the
  // input registers and keeps the latency at APP_RD_LAT
  cnu_c2v4_t c2v_old;

  always_comb begin
    for (int p = 0; p < MAX_COLS; p++) begin
      c2v_old[p] = first_q ? '0 : c2v_regen4(rd_rec, COL_W'(p), offset_q);
    end
  end

  always_ff @(posedge clk_i) begin
    rd_c2v_o <= c2v_old;
  end

  // ===========================================================================
  // GF(32) record store
  // ===========================================================================

  if (HAS_GF32) begin : g_gf32
    localparam int GROUPS32 = MAX_ROWS * (MAX_Z32 / LANES);
    localparam int GROUP32_W = $clog2(GROUPS32);

    typedef logic [Q32-1:0][C2V_W-1:0] c2v32_vec_t;

    // A record is read whole at its group's beat 0 and written whole at the
    // write of beat 0
    logic                       rd_en;
    logic                       wr_en;
    logic       [GROUP32_W-1:0] rd_addr;
    logic       [GROUP32_W-1:0] wr_addr;
    c2v_rec32_t                 wb_rec32_q;
    c2v_rec32_t                 rd_rec32;

    always_ff @(posedge clk_i) begin
      wb_rec32_q <= wb_rec32_i;
    end

    assign rd_en   = iss_valid_q && iss_q32_q && iss_beat_q == '0;
    assign wr_en   = wb_valid_q && wb_q32_q && wb_beat_q == '0;
    assign rd_addr = GROUP32_W'(iss_group_q);
    assign wr_addr = GROUP32_W'(wb_group_q);

    // A lane holds 24 records, and every register file has at least 32 rows,
    // so a quarter of the rows stay unused. The width of a whole-record read
    // sets the macro count.
    erw_rf_1r1w #(
      .DEPTH(GROUPS32),
      .WIDTH(C2V_REC32_W)
    ) u_store32 (
      .clk_i  (clk_i),
      .re_i   (rd_en),
      .raddr_i(rd_addr),
      .rdata_o(rd_rec32),
      .we_i   (wr_en),
      .waddr_i(wr_addr),
      .wdata_i(wb_rec32_q)
    );

    // =========================================================================
    // GF(32) select and offset
    // =========================================================================

    // Beats 1 to 3 regenerate from the word that beat 0 read. The store keeps
    // it on its output until its next read, which the next group's beat 0
    // makes four cycles later at the earliest, after beat 3 has used it.
    logic [COLS_PER_BEAT-1:0][   Q32-1:0][C2V_W-1:0] delta_q;
    logic [COLS_PER_BEAT-1:0][GF32_W-1:0]            base_q;
    logic                                            valid32_q;
    logic                                            first32_q;

    always_ff @(posedge clk_i) begin
      for (int k = 0; k < COLS_PER_BEAT; k++) begin
        logic [COL_W-1:0] col;
        col = {beat_q, LANE_W'(k)};
        base_q[k]     <= rd_rec32.beta ^ rd_rec32.zp[col];
        delta_q[k][0] <= '0;
        for (int e = 1; e < Q32; e++) begin
          logic [C2V_W-1:0] dv;
          dv = c2v_select(rd_rec32.row[e-1], col);
          delta_q[k][e] <= (dv > offset_q) ? dv - offset_q : '0;
        end
      end
      first32_q <= first_q;
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid32_q <= 1'b0;
      end else begin
        valid32_q <= valid_q && q32_q;
      end
    end

    // =========================================================================
    // GF(32) normal domain
    // =========================================================================

    // Element a takes delta row a xor beta xor z_p
    cnu_c2v32_t c2v32_old;

    always_comb begin
      for (int k = 0; k < COLS_PER_BEAT; k++) begin
        c2v32_vec_t vec;
        for (int a = 0; a < Q32; a++) begin
          vec[a] = delta_q[k][GF32_W'(a)^base_q[k]];
        end
        c2v32_old[k] = first32_q ? '0 : vec;
      end
    end

    always_ff @(posedge clk_i) begin
      rd_c2v32_o <= c2v32_old;
    end

    // =========================================================================
    // GF(32) assertions
    // =========================================================================

    logic out32_valid_q;
    logic out32_first_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        out32_valid_q <= 1'b0;
      end else begin
        out32_valid_q <= valid32_q;
      end
    end

    always_ff @(posedge clk_i) begin
      out32_first_q <= first32_q;
    end

    `ERW_ASSERT(a_rd32_range, (1'b1 ##1 rd_en) |-> iss_group_q < GROUP_W'(GROUPS32))
    `ERW_ASSERT(a_wr32_range, (1'b1 ##1 wr_en) |-> wb_group_q < GROUP_W'(GROUPS32))
    `ERW_ASSERT(a_rw32_apart, (1'b1 ##1 (rd_en && wr_en)) |-> rd_addr != wr_addr)
    `ERW_ASSERT_KNOWN(a_wr32_known, 1'b1 ##1 wr_en, wb_rec32_q)
    `ERW_ASSERT(a_rec32_held, (1'b1 ##1 (valid_q && q32_q && beat_q != '0)) |-> $stable(rd_rec32))
    `ERW_ASSERT_KNOWN(a_out32_known, 1'b1 ##1 out32_valid_q, rd_c2v32_o)
    `ERW_ASSERT(a_first32_zero, (1'b1 ##1 (out32_valid_q && out32_first_q)) |-> rd_c2v32_o == '0)
  end else begin : g_no_gf32
    logic unused_gf32;

    assign rd_c2v32_o  = '0;
    assign unused_gf32 = ^{wb_rec32_i, wb_beat_q, beat_q, q32_q};
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  logic out_valid_q;
  logic out_first_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= valid_q && !q32_q;
    end
  end

  always_ff @(posedge clk_i) begin
    out_first_q <= first_q;
  end

  // Every check of the tile skips the first clock edge. When arst_ni is low
  // from time zero, the reset register sees no falling edge and can start
  // released in simulation until that edge, while the other registers hold
  // their start-up state.
  `ERW_ASSERT_KNOWN(a_iss_valid_known, 1'b1 ##1 1'b1, iss_valid_i)
  `ERW_ASSERT_KNOWN(a_wb_valid_known, 1'b1 ##1 1'b1, wb_valid_i)
  `ERW_ASSERT_KNOWN(a_iss_known, 1'b1 ##1 iss_valid_i, {iss_q32_i, iss_beat_i, iss_group_i,
                                                        iss_first_i, iss_offset_i})
  `ERW_ASSERT_KNOWN(a_wb_known, 1'b1 ##1 wb_valid_i, {wb_q32_i, wb_beat_i, wb_group_i})
  `ERW_ASSERT_KNOWN(a_wb_rec_known, 1'b1 ##1 (wb_valid_i && !wb_q32_i), wb_rec_i)
  `ERW_ASSERT(a_iss_group_range, (1'b1 ##1 iss_valid_i) |-> iss_group_i < GROUP_W'(MAX_GROUPS))
  `ERW_ASSERT(a_wb_group_range, (1'b1 ##1 wb_valid_i) |-> wb_group_i < GROUP_W'(MAX_GROUPS))
  `ERW_ASSERT(
    a_no_read_write_hit,
    (1'b1 ##1 (iss_valid_i && !iss_q32_i && wb_valid_i && !wb_q32_i)) |-> iss_group_i != wb_group_i)
  `ERW_ASSERT_KNOWN(a_rec_known, 1'b1 ##1 (valid_q && !q32_q && !first_q), rd_rec)
  `ERW_ASSERT_KNOWN(a_out_known, 1'b1 ##1 out_valid_q, rd_c2v_o)
  `ERW_ASSERT(a_first_zero, (1'b1 ##1 (out_valid_q && out_first_q)) |-> rd_c2v_o == '0)

endmodule
