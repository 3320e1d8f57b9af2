// =============================================================================
// erw_harq.sv : HARQ process buffers, combine and context load
// =============================================================================

`include "erw_assert.svh"

module erw_harq
  import erw_pkg::*;
(
  input  logic                                      clk_i,
  input  logic                                      rst_ni,

  input  logic                                      w_valid_i,
  output logic                                      w_ready_o,
  input  logic [PROC_W-1:0]                         w_proc_i,
  input  logic                                      w_q32_i,
  input  logic [HARQ_ROW_AW-1:0]                    w_row_i,
  input  logic [LANES-1:0]                          w_lane_en_i,
  input  logic [LANES-1:0]                          w_add_i,
  input  logic [HARQ_ROW_W-1:0]                     w_data_i,

  output logic                                      c_valid_o,
  output logic [HARQ_ROW_AW-1:0]                    c_row_o,
  output logic [LANES-1:0]                          c_lane_en_o,
  output logic [HARQ_ROW_W-1:0]                     c_data_o,

  input  logic                                      ld_start_i,
  input  logic [PROC_W-1:0]                         ld_proc_i,
  input  logic [HARQ_ROW_AW:0]                      ld_rows_i,
  output logic                                      ld_busy_o,
  output logic                                      ld_done_o,
  output logic                                      hl_valid_o,
  output logic [HARQ_ROW_AW-1:0]                    hl_row_o,
  output logic [HARQ_MACROS-1:0]                    hl_row_en_o,
  output logic [HARQ_MACROS-1:0][HARQ_ROW_W-1:0]    hl_data_o,

  input  logic                                      frm_end_i,
  input  logic [PROC_W-1:0]                         frm_proc_i,
  input  logic                                      frm_ok_i,
  input  logic                                      frm_q32_i,
  input  logic [POS_W-1:0]                          frm_n_i,
  input  logic [NUM_PROC-1:0]                       clear_i,
  output logic [NUM_PROC-1:0]                       valid_o,
  output logic [NUM_PROC-1:0]                       q32_o,
  output logic [NUM_PROC-1:0][POS_W-1:0]            n_o
);

  // Read in cycle 0, stored row back in cycle 1, four combine stages, write
  // in cycle WR_LAT. A row in flight is not read again before its write.
  localparam int WR_LAT = 5;
  localparam int MSEL_W = $clog2(HARQ_MACROS);

  typedef struct packed {
    logic                   valid;
    logic [PROC_W-1:0]      proc;
    logic                   q32;
    logic [HARQ_ROW_AW-1:0] row;
    logic [LANES-1:0]       lane_en;
    logic [LANES-1:0]       add;
  } wr_op_t;

  // ===========================================================================
  // Write pipeline
  // ===========================================================================

  wr_op_t [WR_LAT:1]     op_q;
  logic [HARQ_ROW_W-1:0] recv_q;
  logic                  accept;
  logic                  row_busy;
  logic                  macro_busy;
  wr_op_t                wr_op;

  assign wr_op = op_q[WR_LAT];

  // The combine stages carry their own copy of the mode and add mask
  logic unused_op;
  assign unused_op = ^{wr_op.q32, wr_op.add};

  always_comb begin
    row_busy = 1'b0;
    for (int k = 1; k < WR_LAT; k++) begin
      if (op_q[k].valid && op_q[k].row == w_row_i) row_busy = 1'b1;
    end
  end

  assign macro_busy = wr_op.valid && wr_op.row[MSEL_W-1:0] == w_row_i[MSEL_W-1:0];
  assign w_ready_o  = !row_busy && !macro_busy;
  assign accept     = w_valid_i && w_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_q <= '0;
    end else begin
      op_q[1].valid   <= accept;
      op_q[1].proc    <= w_proc_i;
      op_q[1].q32     <= w_q32_i;
      op_q[1].row     <= w_row_i;
      op_q[1].lane_en <= w_lane_en_i;
      op_q[1].add     <= w_add_i;
      for (int k = 2; k <= WR_LAT; k++) begin
        op_q[k] <= op_q[k-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      recv_q <= w_data_i;
    end
  end

  // ===========================================================================
  // Process macros
  // ===========================================================================

  logic                                               ld_read;
  logic [HARQ_MACRO_AW-1:0]                           ld_group_q;
  logic [PROC_W-1:0]                                  ld_proc_q;
  logic [NUM_PROC-1:0][HARQ_MACROS-1:0][HARQ_ROW_W-1:0] rdata;
  logic [HARQ_ROW_W-1:0]                              comb_row;
  logic                                               comb_valid;

  for (genvar p = 0; p < NUM_PROC; p++) begin : g_proc
    for (genvar m = 0; m < HARQ_MACROS; m++) begin : g_macro
      logic                     wr_hit;
      logic                     rd_hit;
      logic                     ld_hit;
      logic                     en;
      logic [HARQ_MACRO_AW-1:0] addr;

      assign wr_hit = comb_valid && wr_op.proc == PROC_W'(p) &&
                      wr_op.row[MSEL_W-1:0] == MSEL_W'(m);
      assign rd_hit = accept && w_proc_i == PROC_W'(p) && w_row_i[MSEL_W-1:0] == MSEL_W'(m);
      assign ld_hit = ld_read && ld_proc_q == PROC_W'(p);
      assign en     = wr_hit || rd_hit || ld_hit;

      always_comb begin
        if (wr_hit) begin
          addr = wr_op.row[HARQ_ROW_AW-1:MSEL_W];
        end else if (rd_hit) begin
          addr = w_row_i[HARQ_ROW_AW-1:MSEL_W];
        end else begin
          addr = ld_group_q;
        end
      end

      erw_ram_sp #(
        .DEPTH (HARQ_ROWS / HARQ_MACROS),
        .WIDTH (HARQ_ROW_W)
      ) u_ram (
        .clk_i   (clk_i),
        .en_i    (en),
        .we_i    (wr_hit),
        .addr_i  (addr),
        .wdata_i (comb_row),
        .rdata_o (rdata[p][m])
      );

      `ERW_ASSERT(a_one_access, $onehot0({wr_hit, rd_hit, ld_hit}))
    end
  end

  // ===========================================================================
  // Combine
  // ===========================================================================

  logic [HARQ_ROW_W-1:0] stored;
  logic [HARQ_ROW_W-1:0] recv_merged;
  logic [LANES-1:0]      add_merged;

  assign stored = rdata[op_q[1].proc][op_q[1].row[MSEL_W-1:0]];

  // Lanes outside the write keep the stored symbol
  always_comb begin
    recv_merged = recv_q;
    add_merged  = op_q[1].add & op_q[1].lane_en;
    if (op_q[1].q32) begin
      if (!op_q[1].lane_en[0]) recv_merged = stored;
      add_merged = {{(LANES - 1) {1'b0}}, add_merged[0]};
    end else begin
      for (int l = 0; l < LANES; l++) begin
        if (!op_q[1].lane_en[l]) recv_merged[l*SYM4_W+:SYM4_W] = stored[l*SYM4_W+:SYM4_W];
      end
    end
  end

  erw_harq_comb u_comb (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .valid_i  (op_q[1].valid),
    .q32_i    (op_q[1].q32),
    .add_i    (add_merged),
    .stored_i (stored),
    .recv_i   (recv_merged),
    .valid_o  (comb_valid),
    .row_o    (comb_row)
  );

  assign c_valid_o   = comb_valid;
  assign c_row_o     = wr_op.row;
  assign c_lane_en_o = wr_op.lane_en;
  assign c_data_o    = comb_row;

  // ===========================================================================
  // Context load
  // ===========================================================================

  logic                     ld_busy_q;
  logic [HARQ_ROW_AW:0]     ld_rows_q;
  logic [HARQ_ROW_AW:0]     ld_next;
  logic                     ld_last;
  logic                     hl_valid_q;
  logic                     hl_last_q;
  logic [HARQ_ROW_AW-1:0]   hl_row_q;
  logic [HARQ_MACROS-1:0]   hl_row_en_q;
  logic [PROC_W-1:0]        hl_proc_q;

  assign ld_read = ld_busy_q;
  assign ld_next = (HARQ_ROW_AW + 1)'({ld_group_q, MSEL_W'(0)}) + (HARQ_ROW_AW + 1)'(HARQ_MACROS);
  assign ld_last = ld_next >= ld_rows_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ld_busy_q   <= 1'b0;
      ld_group_q  <= '0;
      ld_proc_q   <= '0;
      ld_rows_q   <= '0;
      hl_valid_q  <= 1'b0;
      hl_last_q   <= 1'b0;
      hl_row_q    <= '0;
      hl_row_en_q <= '0;
      hl_proc_q   <= '0;
    end else begin
      hl_valid_q <= ld_read;
      hl_last_q  <= ld_read && ld_last;
      if (ld_read) begin
        hl_row_q  <= {ld_group_q, MSEL_W'(0)};
        hl_proc_q <= ld_proc_q;
        for (int m = 0; m < HARQ_MACROS; m++) begin
          hl_row_en_q[m] <= (HARQ_ROW_AW + 1)'({ld_group_q, MSEL_W'(m)}) < ld_rows_q;
        end
      end
      if (ld_start_i && !ld_busy_q) begin
        ld_busy_q  <= ld_rows_i != '0;
        ld_group_q <= '0;
        ld_proc_q  <= ld_proc_i;
        ld_rows_q  <= ld_rows_i;
      end else if (ld_read) begin
        ld_busy_q  <= !ld_last;
        ld_group_q <= ld_group_q + 1'b1;
      end
    end
  end

  assign ld_busy_o   = ld_busy_q || hl_valid_q;
  assign ld_done_o   = hl_last_q;
  assign hl_valid_o  = hl_valid_q;
  assign hl_row_o    = hl_row_q;
  assign hl_row_en_o = hl_row_en_q;
  assign hl_data_o   = rdata[hl_proc_q];

  // ===========================================================================
  // Process state
  // ===========================================================================

  logic [NUM_PROC-1:0]            valid_q;
  logic [NUM_PROC-1:0]            q32_q;
  logic [NUM_PROC-1:0][POS_W-1:0] n_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      q32_q   <= '0;
      n_q     <= '0;
    end else begin
      for (int p = 0; p < NUM_PROC; p++) begin
        if (clear_i[p]) begin
          valid_q[p] <= 1'b0;
        end else if (frm_end_i && frm_proc_i == PROC_W'(p)) begin
          valid_q[p] <= frm_ok_i;
        end
      end
      if (frm_end_i) begin
        q32_q[frm_proc_i] <= frm_q32_i;
        n_q[frm_proc_i]   <= frm_n_i;
      end
    end
  end

  assign valid_o = valid_q;
  assign q32_o   = q32_q;
  assign n_o     = n_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `ERW_ASSERT(a_write_row_range, accept && w_q32_i |-> w_lane_en_i[LANES-1:1] == '0)
  `ERW_ASSERT(a_load_other_proc, ld_read && accept |-> w_proc_i != ld_proc_q)
  `ERW_ASSERT(a_start_idle, ld_start_i |-> !ld_busy_q)
  `ERW_ASSERT(a_comb_in_order, comb_valid == wr_op.valid)
  `ERW_ASSERT_HANDSHAKE(a_w_hold, w_valid_i, w_ready_o,
                        {w_proc_i, w_q32_i, w_row_i, w_lane_en_i, w_add_i, w_data_i})

endmodule
