// =============================================================================
// erw_cnu32.sv : GF(32) trellis EMS check-node unit
// =============================================================================

`include "erw_assert.svh"

module erw_cnu32
  import erw_pkg::*;
(
  input logic clk_i,
  input logic arst_ni,

  input cnu32_ctl_t ctl_i,
  input cnu_app32_t app_i,
  input cnu_c2v32_t c2v_i,

  output logic                    out_valid_o,
  output logic       [BEAT_W-1:0] out_beat_o,
  output cnu_app32_t              app_o,
  output c2v_rec32_t              rec_o,
  output logic                    sat_o,
  output logic                    changed_o
);

  logic rst_ni;

  erw_rst_sync #(
    .STAGES(1)
  ) u_rst (
    .clk_i (clk_i),
    .rst_ni(arst_ni),
    .rst_no(rst_ni)
  );

  // ===========================================================================
  // Local formats
  // ===========================================================================

  localparam int COLS = COLS_PER_BEAT;
  localparam int STAGES = 18;

  // Pipeline stage of a beat at each step. The APP is permuted into PERM and
  // meets its old C2V there. V8 is written in stage V8_WR, the row minima
  // enter the configuration at CFG, and the output update starts at UPD,
  // when the last row group of its check has been written.
  localparam int PERM = 2;
  localparam int V8_WR = 4;
  localparam int CFG = 5;
  localparam int ZP = 6;
  localparam int UPD = 15;
  localparam int REC = STAGES - 1;

  localparam int V8_DEPTH = 16;
  localparam int V8_PTR_W = $clog2(V8_DEPTH);
  localparam int V8_DELAY = UPD - V8_WR - 1;
  localparam int V8_W = COLS * (Q32 * COST_W + 2 * GF32_W);

  typedef logic [COLS-1:0][GF32_W-1:0] zcol_t;
  typedef logic [COLS-1:0][GF32_W-1:0] coef_t;
  typedef logic [COLS-1:0][Q32-1:0][COST_W-1:0] v8_beat_t;

  typedef struct packed {
    logic [BEAT_W-1:0]   beat;
    logic [COLS-1:0]     col_en;
    logic                nc2;
    logic [OFFSET_W-1:0] offset;
    logic                bank;
    logic [GF32_W-1:0]   synd;
  } beat_ctl_t;

  // A check record with its offset-clamped select values
  typedef struct packed {
    c2v_rec32_t                        rec;
    logic [ROWS32-1:0][2:0][C2V_W-1:0] clamp;
    logic                              sat;
  } bank_t;

  if (CNU32_LAT != STAGES) begin : g_latency_check
    $error("erw_cnu32 has %0d stages, CNU32_LAT is %0d", STAGES, CNU32_LAT);
  end

  // ===========================================================================
  // Control pipeline
  // ===========================================================================

  // Checks alternate between the two record banks
  logic                 in_bank_q;
  beat_ctl_t            ctl_in;
  beat_ctl_t            ctl_synd;
  logic      [STAGES:1] valid_q;
  beat_ctl_t            ctl_q     [1:STAGES];
  coef_t                coef_q    [ 1:V8_WR];
  zcol_t                zin_q     [ 2:V8_WR];

  always_comb begin
    ctl_in        = '0;
    ctl_in.beat   = ctl_i.beat;
    ctl_in.col_en = ctl_i.col_en;
    ctl_in.nc2    = ctl_i.nc2;
    ctl_in.offset = ctl_i.offset;
    ctl_in.bank   = in_bank_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_bank_q <= 1'b0;
      valid_q   <= '0;
    end else begin
      if (ctl_i.valid && ctl_i.beat == BEAT_W'(BEATS32 - 1)) begin
        in_bank_q <= ~in_bank_q;
      end
      valid_q <= {valid_q[STAGES-1:1], ctl_i.valid};
    end
  end

  // ===========================================================================
  // Input register and h permutation
  // ===========================================================================

  // The APP and its control are registered on entry, so that no logic of
  // this unit shares a cycle with the APP read of the memory. The old C2V
  // comes a cycle later and is registered beside the permuted APP.
  cnu_app32_t app_in_q;
  cnu_app32_t app_q;
  cnu_c2v32_t c2v_q;

  always_ff @(posedge clk_i) begin
    app_in_q <= app_i;
    c2v_q    <= c2v_i;
    for (int k = 0; k < COLS; k++) begin
      app_q[k] <= permute32(app_in_q[k], coef_q[1][k]);
    end
  end

  // The syndrome takes the permuted hard decisions. The changed flag compares
  // stored ones, which gives the same answer because h is never zero.
  always_comb begin
    ctl_synd      = ctl_q[PERM];
    ctl_synd.synd = '0;
    for (int k = 0; k < COLS; k++) begin
      if (ctl_q[PERM].col_en[k]) ctl_synd.synd ^= app_q[k][GF32_W-1:0];
    end
  end

  always_ff @(posedge clk_i) begin
    ctl_q[1]      <= ctl_in;
    ctl_q[PERM]   <= ctl_q[1];
    ctl_q[PERM+1] <= ctl_synd;
    for (int s = PERM + 2; s <= STAGES; s++) begin
      ctl_q[s] <= ctl_q[s-1];
    end
    coef_q[1] <= ctl_i.coef;
    for (int s = 2; s <= V8_WR; s++) begin
      coef_q[s] <= coef_q[s-1];
    end
    for (int k = 0; k < COLS; k++) begin
      zin_q[2][k] <= app_in_q[k][GF32_W-1:0];
    end
    for (int s = 3; s <= V8_WR; s++) begin
      zin_q[s] <= zin_q[s-1];
    end
  end

  // ===========================================================================
  // V2C, normalization and delta domain
  // ===========================================================================

  v8_beat_t                                   v8;
  zcol_t                                      zp;
  logic     [COLS-1:0][ROWS32-1:0][C2V_W-1:0] delta;

  erw_cnu32_v2c u_v2c (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .valid_i (valid_q[PERM]),
    .col_en_i(ctl_q[PERM].col_en),
    .app_i   (app_q),
    .c2v_i   (c2v_q),
    .v8_o    (v8),
    .zp_o    (zp),
    .delta_o (delta)
  );

  // ===========================================================================
  // V8 delay array
  // ===========================================================================

  // V8, the stored hard decisions and the coefficients wait for the record of
  // their check. A free-running pointer gives a fixed delay whatever the gaps
  // between checks.
  logic     [V8_PTR_W-1:0] v8_ptr_q;
  logic     [    V8_W-1:0] v8_rdata;
  v8_beat_t                v8_delayed;
  zcol_t                   zin_delayed;
  coef_t                   coef_delayed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      v8_ptr_q <= '0;
    end else begin
      v8_ptr_q <= v8_ptr_q + V8_PTR_W'(1);
    end
  end

  erw_rf_1r1w #(
    .DEPTH(V8_DEPTH),
    .WIDTH(V8_W)
  ) u_v8_delay (
    .clk_i  (clk_i),
    .re_i   (1'b1),
    .raddr_i(v8_ptr_q - V8_PTR_W'(V8_DELAY)),
    .rdata_o(v8_rdata),
    .we_i   (valid_q[V8_WR]),
    .waddr_i(v8_ptr_q),
    .wdata_i({coef_q[V8_WR], zin_q[V8_WR], v8})
  );

  assign {coef_delayed, zin_delayed, v8_delayed} = v8_rdata;

  // ===========================================================================
  // Row minima and configuration
  // ===========================================================================

  logic                                  copy;
  logic                                  copy_bank;
  logic                                  group_valid;
  logic                                  group_bank;
  logic     [BEAT_W-1:0]                 group;
  logic     [  COLS-1:0]                 row_we;
  c2v_row_t [  COLS-1:0]                 group_row;
  logic     [  COLS-1:0][2:0][C2V_W-1:0] group_clamp;

  erw_cnu32_cfg u_cfg (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .valid_i      (valid_q[CFG]),
    .beat_i       (ctl_q[CFG].beat),
    .bank_i       (ctl_q[CFG].bank),
    .col_en_i     (ctl_q[CFG].col_en),
    .nc2_i        (ctl_q[CFG].nc2),
    .offset_i     (ctl_q[CFG].offset),
    .delta_i      (delta),
    .copy_o       (copy),
    .copy_bank_o  (copy_bank),
    .group_valid_o(group_valid),
    .group_bank_o (group_bank),
    .group_o      (group),
    .row_we_o     (row_we),
    .row_o        (group_row),
    .clamp_o      (group_clamp)
  );

  // ===========================================================================
  // Hard decisions, beta and syndrome of the check
  // ===========================================================================

  // Collected one stage after the row minima, so that the last beat lands
  // in the cycle its configuration starts and is copied then.
  zcol_t                            zp_q;
  logic  [MAX_COLS-1:0][GF32_W-1:0] zp_acc_q;
  logic  [  GF32_W-1:0]             beta_acc_q;
  logic  [  GF32_W-1:0]             synd_acc_q;
  logic  [  GF32_W-1:0]             beat_beta;

  always_comb begin
    beat_beta = '0;
    for (int k = 0; k < COLS; k++) begin
      beat_beta ^= zp_q[k];
    end
  end

  always_ff @(posedge clk_i) begin
    zp_q <= zp;
    if (valid_q[ZP]) begin
      for (int k = 0; k < COLS; k++) begin
        zp_acc_q[COLS*ctl_q[ZP].beat+k] <= zp_q[k];
      end
      beta_acc_q <= beat_beta ^ ((ctl_q[ZP].beat == '0) ? '0 : beta_acc_q);
      synd_acc_q <= ctl_q[ZP].synd ^ ((ctl_q[ZP].beat == '0) ? '0 : synd_acc_q);
    end
  end

  // ===========================================================================
  // Record banks
  // ===========================================================================

  bank_t bank_q[2];

  always_ff @(posedge clk_i) begin
    if (copy) begin
      bank_q[copy_bank].rec.zp   <= zp_acc_q;
      bank_q[copy_bank].rec.beta <= beta_acc_q;
      bank_q[copy_bank].sat      <= (synd_acc_q == '0);
    end
    if (group_valid) begin
      for (int s = 0; s < COLS; s++) begin
        for (int g = 0; g < BEATS32; g++) begin
          if (row_we[s] && group == BEAT_W'(g) && COLS * g + s < ROWS32) begin
            bank_q[group_bank].rec.row[COLS*g+s] <= group_row[s];
            bank_q[group_bank].clamp[COLS*g+s]   <= group_clamp[s];
          end
        end
      end
    end
  end

  // ===========================================================================
  // Output update
  // ===========================================================================

  erw_cnu32_upd u_upd (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .valid_i  (valid_q[UPD]),
    .beat_i   (ctl_q[UPD].beat),
    .col_en_i (ctl_q[UPD].col_en),
    .coef_i   (coef_delayed),
    .zin_i    (zin_delayed),
    .v8_i     (v8_delayed),
    .row_i    (bank_q[ctl_q[UPD].bank].rec.row),
    .clamp_i  (bank_q[ctl_q[UPD].bank].clamp),
    .zp_i     (bank_q[ctl_q[UPD].bank].rec.zp[COLS*ctl_q[UPD].beat+:COLS]),
    .beta_i   (bank_q[ctl_q[UPD].bank].rec.beta),
    .app_o    (app_o),
    .changed_o(changed_o)
  );

  // The record and the syndrome flag are taken once, with beat 0, and then
  // held over the check, because the next check but one may refill the bank
  // before beat 3 leaves.
  always_ff @(posedge clk_i) begin
    if (valid_q[REC] && ctl_q[REC].beat == '0) begin
      rec_o <= bank_q[ctl_q[REC].bank].rec;
      sat_o <= bank_q[ctl_q[REC].bank].sat;
    end
  end

  assign out_valid_o = valid_q[STAGES];
  assign out_beat_o  = ctl_q[STAGES].beat;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `ERW_ASSERT_KNOWN(a_ctl_valid_known, 1'b1, ctl_i.valid)
  `ERW_ASSERT_KNOWN(a_ctl_known, ctl_i.valid, ctl_i)
  `ERW_ASSERT(a_beat_follows, ctl_i.valid && ctl_i.beat != '0 |-> $past(ctl_i.valid)
                              && ctl_i.beat == $past(ctl_i.beat) + BEAT_W'(1))
  `ERW_ASSERT(a_check_continues, ctl_i.valid && ctl_i.beat != BEAT_W'(BEATS32 - 1) |=> ctl_i.valid)
  `ERW_ASSERT(a_check_constant, ctl_i.valid && ctl_i.beat != '0 |-> ctl_i.nc2 == $past(ctl_i.nc2)
                                && ctl_i.offset == $past(ctl_i.offset))
  `ERW_ASSERT(a_valid_latency, ctl_i.valid |-> ##(STAGES) out_valid_o)
  `ERW_ASSERT(a_group_on_time, valid_q[UPD] && ctl_q[UPD].beat == '0 |-> $past
                               (group_valid && group == BEAT_W'(BEATS32 - 1)))
  `ERW_ASSERT_KNOWN(a_out_known, out_valid_o, {out_beat_o, rec_o.beta, sat_o, changed_o})

endmodule
