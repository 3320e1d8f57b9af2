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
  output cnu_c2v32_t [LANES-1:0] rd_c2v32_o,

  input dec_wb_t                wb_i,
  input c2v_rec4_t  [LANES-1:0] wb_rec_i,
  input c2v_rec32_t [LANES-1:0] wb_rec32_i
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
    .re_i   (iss_i.valid && !iss_i.q32),
    .raddr_i(iss_i.group),
    .rdata_o(rd_word),
    .we_i   (wb_i.valid && !wb_i.q32),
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
      valid_q <= {valid_q[1], iss_i.valid && !iss_i.q32};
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

  // ===========================================================================
  // GF(32) records
  // ===========================================================================

  // Beat 0 regenerates from the delta rows of all eight checks, so a group
  // is read whole at its beat 0 and written whole at the write of its beat
  // 0. Each bank holds four checks of every group.
  if (HAS_GF32) begin : g_gf32
    localparam int BANKS = 2;
    localparam int BANK_LANES = LANES / BANKS;
    localparam int BANK_BITS = BANK_LANES * C2V_REC32_W;
    localparam int GROUPS32 = MAX_ROWS * (MAX_Z32 / LANES);
    localparam int GROUP32_W = $clog2(GROUPS32);
    localparam int STAGES = 3;

    typedef logic [Q32-1:0][C2V_W-1:0] c2v32_vec_t;

    // Read and write strobes, beat 0 only
    logic                 rd_en;
    logic                 wr_en;
    logic [GROUP32_W-1:0] rd_addr;
    logic [GROUP32_W-1:0] wr_addr;

    assign rd_en   = iss_i.valid && iss_i.q32 && iss_i.beat == '0;
    assign wr_en   = wb_i.valid && wb_i.q32 && wb_i.beat == '0;
    assign rd_addr = GROUP32_W'(iss_i.group);
    assign wr_addr = GROUP32_W'(wb_i.group);

    c2v_rec32_t [LANES-1:0] rd_recs;

    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      erw_rf_1r1w #(
        .DEPTH(GROUPS32),
        .WIDTH(BANK_BITS)
      ) u_store32 (
        .clk_i  (clk_i),
        .re_i   (rd_en),
        .raddr_i(rd_addr),
        .rdata_o(rd_recs[bank*BANK_LANES+:BANK_LANES]),
        .we_i   (wr_en),
        .waddr_i(wr_addr),
        .wdata_i(wb_rec32_i[bank*BANK_LANES+:BANK_LANES])
      );
    end

    // Beat pipeline, stage s holds the beat issued s cycles ago
    logic [  STAGES:1]               beat_valid_q;
    logic [STAGES-1:1][  BEAT_W-1:0] beat_q;
    logic [  STAGES:1]               beat_first_q;
    logic [STAGES-1:1][OFFSET_W-1:0] beat_offset_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        beat_valid_q <= '0;
      end else begin
        beat_valid_q <= {beat_valid_q[STAGES-1:1], iss_i.valid && iss_i.q32};
      end
    end

    always_ff @(posedge clk_i) begin
      beat_q        <= {beat_q[STAGES-2:1], iss_i.beat};
      beat_first_q  <= {beat_first_q[STAGES-1:1], iss_i.first_iter};
      beat_offset_q <= {beat_offset_q[STAGES-2:1], iss_i.offset};
    end

    // Records held for the four beats of the group. The next group's beat 0
    // comes four cycles later at the earliest, after beat 3 has used them.
    c2v_rec32_t [LANES-1:0] recs_q;

    always_ff @(posedge clk_i) begin
      if (beat_valid_q[1] && beat_q[1] == '0) recs_q <= rd_recs;
    end

    // Stage A: select and offset for the beat's eight columns
    logic [LANES-1:0][COLS_PER_BEAT-1:0][   Q32-1:0][C2V_W-1:0] delta_q;
    logic [LANES-1:0][COLS_PER_BEAT-1:0][GF32_W-1:0]            base_q;

    always_ff @(posedge clk_i) begin
      for (int lane = 0; lane < LANES; lane++) begin
        for (int k = 0; k < COLS_PER_BEAT; k++) begin
          logic [COL_W-1:0] col;
          col = {beat_q[2], LANE_W'(k)};
          base_q[lane][k]     <= recs_q[lane].beta ^ recs_q[lane].zp[col];
          delta_q[lane][k][0] <= '0;
          for (int e = 1; e < Q32; e++) begin
            logic [C2V_W-1:0] dv;
            dv = c2v_select(recs_q[lane].row[e-1], col);
            delta_q[lane][k][e] <= (dv > beat_offset_q[2]) ? dv - beat_offset_q[2] : '0;
          end
        end
      end
    end

    // Stage B: normal domain, element a takes delta row a xor beta xor z_p
    cnu_c2v32_t [LANES-1:0] c2v32_old;

    always_comb begin
      for (int lane = 0; lane < LANES; lane++) begin
        for (int k = 0; k < COLS_PER_BEAT; k++) begin
          c2v32_vec_t vec;
          for (int a = 0; a < Q32; a++) begin
            vec[a] = delta_q[lane][k][GF32_W'(a)^base_q[lane][k]];
          end
          c2v32_old[lane][k] = beat_first_q[3] ? '0 : vec;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      rd_c2v32_o <= c2v32_old;
    end

    logic out_valid_q;
    logic out_first_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        out_valid_q <= 1'b0;
      end else begin
        out_valid_q <= beat_valid_q[STAGES];
      end
    end

    always_ff @(posedge clk_i) begin
      out_first_q <= beat_first_q[STAGES];
    end

    `ERW_ASSERT_KNOWN(a_out32_known, out_valid_q, rd_c2v32_o)
    `ERW_ASSERT(a_first32_zero, (out_valid_q && out_first_q) |-> !(|rd_c2v32_o))

    `ERW_ASSERT(a_rd32_range, rd_en |-> iss_i.group < GROUP_W'(GROUPS32))
    `ERW_ASSERT(a_wr32_range, wr_en |-> wb_i.group < GROUP_W'(GROUPS32))
    `ERW_ASSERT(a_rw32_apart, (rd_en && wr_en) |-> rd_addr != wr_addr)
    `ERW_ASSERT_KNOWN(a_wr32_known, wr_en, wb_rec32_i)
  end else begin : g_no_gf32
    logic unused_gf32;

    for (genvar lane = 0; lane < LANES; lane++) begin : g_tie
      assign rd_c2v32_o[lane] = '0;
    end

    assign unused_gf32 = ^wb_rec32_i;
  end

  // Only the group address, the valid bit and the GF(32) beat matter here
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
  `ERW_ASSERT_KNOWN(a_wb_known, wb_i.valid, wb_i.group)
  `ERW_ASSERT_KNOWN(a_wb_rec_known, wb_i.valid && !wb_i.q32, wb_rec_i)
  `ERW_ASSERT_KNOWN(a_iss_q_known, iss_i.valid, {iss_i.q32, iss_i.beat})
  `ERW_ASSERT_KNOWN(a_wb_q_known, wb_i.valid, {wb_i.q32, wb_i.beat})
  `ERW_ASSERT(a_iss_group_range, iss_i.valid |-> iss_i.group < GROUP_W'(MAX_GROUPS))
  `ERW_ASSERT(a_wb_group_range, wb_i.valid |-> wb_i.group < GROUP_W'(MAX_GROUPS))
  `ERW_ASSERT(a_no_read_write_hit,
              (iss_i.valid && !iss_i.q32 && wb_i.valid && !wb_i.q32) |-> iss_i.group != wb_i.group)
  `ERW_ASSERT_KNOWN(a_rec_known, valid_q[2] && !first_q[2], rec_q)
  `ERW_ASSERT_KNOWN(a_out_known, valid_out_q, rd_c2v_o)
  `ERW_ASSERT(a_first_zero, (valid_out_q && first_out_q) |-> rd_c2v_o == '0)

endmodule
