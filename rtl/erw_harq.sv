// =============================================================================
// erw_harq.sv : HARQ process buffers, combine and context load
// =============================================================================

`include "erw_assert.svh"

module erw_harq
  import erw_pkg::*;
(
  input logic clk_i,
  input logic arst_ni,

  input  logic [       1:0]                  w_valid_i,
  output logic [       1:0]                  w_ready_o,
  input  logic [PROC_W-1:0]                  w_proc_i,
  input  logic                               w_q32_i,
  input  logic [       1:0][HARQ_ROW_AW-1:0] w_row_i,
  input  logic [       1:0][      LANES-1:0] w_lane_en_i,
  input  logic [       1:0][      LANES-1:0] w_add_i,
  input  logic [       1:0][ HARQ_ROW_W-1:0] w_data_i,

  output logic [1:0]                  c_valid_o,
  output logic [1:0][HARQ_ROW_AW-1:0] c_row_o,
  output logic [1:0][      LANES-1:0] c_lane_en_o,
  output logic [1:0][ HARQ_ROW_W-1:0] c_data_o,

  input  logic                                   ld_start_i,
  input  logic [     PROC_W-1:0]                 ld_proc_i,
  input  logic [  HARQ_ROW_AW:0]                 ld_rows_i,
  output logic                                   ld_busy_o,
  output logic                                   ld_done_o,
  output logic                                   hl_valid_o,
  output logic [HARQ_ROW_AW-1:0]                 hl_row_o,
  output logic [HARQ_MACROS-1:0]                 hl_row_en_o,
  output logic [HARQ_MACROS-1:0][HARQ_ROW_W-1:0] hl_data_o,

  input  logic                           frm_end_i,
  input  logic [  PROC_W-1:0]            frm_proc_i,
  input  logic                           frm_ok_i,
  input  logic                           frm_q32_i,
  input  logic [     Z_W-1:0]            frm_z_i,
  input  logic [   POS_W-1:0]            frm_n_i,
  input  logic [NUM_PROC-1:0]            clear_i,
  output logic [NUM_PROC-1:0]            valid_o,
  output logic [NUM_PROC-1:0]            q32_o,
  output logic [NUM_PROC-1:0][  Z_W-1:0] z_o,
  output logic [NUM_PROC-1:0][POS_W-1:0] n_o
);

  // ===========================================================================
  // Reset release
  // ===========================================================================

  logic rst_ni;

  erw_rst_sync #(
    .STAGES(1)
  ) u_rst (
    .clk_i (clk_i),
    .rst_ni(arst_ni),
    .rst_no(rst_ni)
  );

  // Taken in cycle 0, read in cycle 1 from the address register of the macro
  // group, stored row back in cycle 2 through the read select of the group,
  // four combine stages, write in cycle WR_LAT. A row in flight is read again
  // only for other lanes, and its later write takes those lanes from the
  // newest write of the row. Port 1 never passes port 0, so rows are written
  // in port order.
  localparam int WR_LAT = HARQ_CTX_LAT - 1;
  localparam int RD_STAGE = 2;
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
  // Write pipelines
  // ===========================================================================

  wr_op_t [1:0][  WR_LAT:1]                 op_q;
  logic   [1:0][RD_STAGE:1][HARQ_ROW_W-1:0] recv_q;
  logic   [1:0]                             accept;
  logic   [1:0]                             row_busy;
  logic   [1:0]                             macro_busy;
  wr_op_t [1:0]                             wr_op;
  logic                                     pair_clash;

  assign wr_op[0] = op_q[0][WR_LAT];
  assign wr_op[1] = op_q[1][WR_LAT];

  // The combine stages carry their own copy of the mode and add mask
  logic unused_op;
  assign unused_op = ^{wr_op[0].q32, wr_op[0].add, wr_op[1].q32, wr_op[1].add};

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      row_busy[k]   = 1'b0;
      macro_busy[k] = 1'b0;
      for (int j = 0; j < 2; j++) begin
        for (int d = 1; d < WR_LAT; d++) begin
          if (op_q[j][d].valid && op_q[j][d].row == w_row_i[k] &&
              (w_q32_i || (op_q[j][d].lane_en & w_lane_en_i[k]) != '0)) begin
            row_busy[k] = 1'b1;
          end
        end
        if (op_q[j][WR_LAT-1].valid &&
            op_q[j][WR_LAT-1].row[MSEL_W-1:0] == w_row_i[k][MSEL_W-1:0]) begin
          macro_busy[k] = 1'b1;
        end
      end
    end
  end

  assign pair_clash = w_row_i[1][MSEL_W-1:0] == w_row_i[0][MSEL_W-1:0];
  assign w_ready_o[0] = !row_busy[0] && !macro_busy[0];
  assign w_ready_o[1] = !row_busy[1] && !macro_busy[1] && (!w_valid_i[0] || accept[0]) &&
                        !(w_valid_i[0] && pair_clash);
  assign accept = w_valid_i & w_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_q <= '0;
    end else begin
      for (int k = 0; k < 2; k++) begin
        op_q[k][1].valid   <= accept[k];
        op_q[k][1].proc    <= w_proc_i;
        op_q[k][1].q32     <= w_q32_i;
        op_q[k][1].row     <= w_row_i[k];
        op_q[k][1].lane_en <= w_lane_en_i[k];
        op_q[k][1].add     <= w_add_i[k];
        for (int d = 2; d <= WR_LAT; d++) begin
          op_q[k][d] <= op_q[k][d-1];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < 2; k++) begin
      if (accept[k]) begin
        recv_q[k][1] <= w_data_i[k];
      end
      if (op_q[k][1].valid) begin
        recv_q[k][2] <= recv_q[k][1];
      end
    end
  end

  // ===========================================================================
  // Recent writes
  // ===========================================================================

  logic [       1:0][HARQ_ROW_W-1:0]                  comb_row;
  logic [       1:0]                                  comb_valid;
  logic [WR_LAT-2:0][           1:0]                  hist_valid_q;
  logic [WR_LAT-2:0][           1:0][HARQ_ROW_AW-1:0] hist_row_q;
  logic [WR_LAT-1:0][           1:0][ HARQ_ROW_W-1:0] hist_data_q;
  logic [       1:0][    WR_LAT-1:0][            1:0] pick_d;
  logic [       1:0][    WR_LAT-1:0][            1:0] pick_q;
  logic [       1:0][HARQ_ROW_W-1:0]                  wr_data;

  // The newest earlier write of a row is picked a cycle ahead, against the
  // entries that the history will hold when the write reaches its last stage.
  // This keeps the row compares off the path to the combine output.
  always_comb begin
    for (int k = 0; k < 2; k++) begin
      logic found;
      found     = 1'b0;
      pick_d[k] = '0;
      for (int j = 1; j >= 0; j--) begin
        if (!found && comb_valid[j] && wr_op[j].row == op_q[k][WR_LAT-1].row) begin
          pick_d[k][0][j] = 1'b1;
          found           = 1'b1;
        end
      end
      for (int d = 1; d < WR_LAT; d++) begin
        for (int j = 1; j >= 0; j--) begin
          if (!found && hist_valid_q[d-1][j] && hist_row_q[d-1][j] == op_q[k][WR_LAT-1].row) begin
            pick_d[k][d][j] = 1'b1;
            found           = 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hist_valid_q <= '0;
      hist_row_q   <= '0;
      pick_q       <= '0;
    end else begin
      hist_valid_q <= {hist_valid_q[WR_LAT-3:0], comb_valid};
      hist_row_q   <= {hist_row_q[WR_LAT-3:0], wr_op[1].row, wr_op[0].row};
      pick_q       <= pick_d;
    end
  end

  // Lanes outside a GF(4) write come from the newest earlier write of the row
  always_comb begin
    for (int k = 0; k < 2; k++) begin
      logic [HARQ_ROW_W-1:0] newest;
      newest = pick_q[k] == '0 ? comb_row[k] : '0;
      for (int d = 0; d < WR_LAT; d++) begin
        for (int j = 0; j < 2; j++) begin
          newest |= {HARQ_ROW_W{pick_q[k][d][j]}} & hist_data_q[d][j];
        end
      end
      wr_data[k] = comb_row[k];
      if (!wr_op[k].q32) begin
        for (int l = 0; l < LANES; l++) begin
          if (!wr_op[k].lane_en[l]) wr_data[k][l*SYM4_W+:SYM4_W] = newest[l*SYM4_W+:SYM4_W];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    hist_data_q <= {hist_data_q[WR_LAT-2:0], wr_data[1], wr_data[0]};
  end

  // ===========================================================================
  // Process macros
  // ===========================================================================

  // Every group of macros (one process, one row select) takes its enable,
  // write select and address from registers of its own, so that no input
  // and no single register fans out to all macros. The requests are formed
  // a cycle ahead: a taken write is read in the next cycle, and the write
  // and load of the next cycle come from the stage before and from the next
  // load state. The read data leaves the group gated by a select register
  // of each port and of the load, set in the cycle of the read, so the rows
  // are merged by an OR of the data alone.
  logic                                                                    ld_read;
  logic                                                                    ld_busy_d;
  logic [HARQ_MACRO_AW-1:0]                                                ld_group_q;
  logic [HARQ_MACRO_AW-1:0]                                                ld_group_d;
  logic [       PROC_W-1:0]                                                ld_proc_q;
  logic [       PROC_W-1:0]                                                ld_proc_d;
  logic [              1:0][NUM_PROC-1:0][HARQ_MACROS-1:0][HARQ_ROW_W-1:0] rd_gated;
  logic [  HARQ_MACROS-1:0][NUM_PROC-1:0]                                  ld_sel;
  logic [  HARQ_MACROS-1:0][NUM_PROC-1:0][ HARQ_ROW_W-1:0]                 ld_gated;

  for (genvar p = 0; p < NUM_PROC; p++) begin : g_proc
    for (genvar m = 0; m < HARQ_MACROS; m++) begin : g_macro
      logic [              1:0] wr_hit;
      logic [              1:0] rd_hit;
      logic [              1:0] rd_sel_d;
      logic [              1:0] rd_sel_q;
      logic                     ld_hit;
      logic                     ld_sel_q;
      logic                     en_q;
      logic                     we_q;
      logic                     wsel_q;
      logic [HARQ_MACRO_AW-1:0] addr_q;
      logic [HARQ_MACRO_AW-1:0] addr_d;
      logic [   HARQ_ROW_W-1:0] wdata;
      logic [   HARQ_ROW_W-1:0] rdata;

      for (genvar k = 0; k < 2; k++) begin : g_port
        assign wr_hit[k] = op_q[k][WR_LAT-1].valid && op_q[k][WR_LAT-1].proc == PROC_W'(p) &&
                           op_q[k][WR_LAT-1].row[MSEL_W-1:0] == MSEL_W'(m);
        assign rd_hit[k] = accept[k] && w_proc_i == PROC_W'(p) &&
                           w_row_i[k][MSEL_W-1:0] == MSEL_W'(m);
        assign rd_sel_d[k] = op_q[k][RD_STAGE-1].valid &&
                             op_q[k][RD_STAGE-1].proc == PROC_W'(p) &&
                             op_q[k][RD_STAGE-1].row[MSEL_W-1:0] == MSEL_W'(m);
        assign rd_gated[k][p][m] = {HARQ_ROW_W{rd_sel_q[k]}} & rdata;

        `ERW_ASSERT(a_select_in_step,
                    rd_sel_q[k] == (op_q[k][RD_STAGE].valid &&
                                    op_q[k][RD_STAGE].proc == PROC_W'(p) &&
                                    op_q[k][RD_STAGE].row[MSEL_W-1:0] == MSEL_W'(m)))
      end

      assign ld_sel[m][p]   = ld_sel_q;
      assign ld_gated[m][p] = {HARQ_ROW_W{ld_sel_q}} & rdata;

      assign ld_hit         = ld_busy_d && ld_proc_d == PROC_W'(p);

      always_comb begin
        if (wr_hit[0]) begin
          addr_d = op_q[0][WR_LAT-1].row[HARQ_ROW_AW-1:MSEL_W];
        end else if (wr_hit[1]) begin
          addr_d = op_q[1][WR_LAT-1].row[HARQ_ROW_AW-1:MSEL_W];
        end else if (rd_hit[0]) begin
          addr_d = w_row_i[0][HARQ_ROW_AW-1:MSEL_W];
        end else if (rd_hit[1]) begin
          addr_d = w_row_i[1][HARQ_ROW_AW-1:MSEL_W];
        end else begin
          addr_d = ld_group_d;
        end
      end

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          en_q     <= 1'b0;
          we_q     <= 1'b0;
          rd_sel_q <= '0;
          ld_sel_q <= 1'b0;
        end else begin
          en_q     <= |wr_hit || |rd_hit || ld_hit;
          we_q     <= |wr_hit;
          rd_sel_q <= rd_sel_d;
          ld_sel_q <= ld_read && ld_proc_q == PROC_W'(p);
        end
      end

      always_ff @(posedge clk_i) begin
        wsel_q <= wr_hit[1];
        addr_q <= addr_d;
      end

      assign wdata = wsel_q ? wr_data[1] : wr_data[0];

      erw_ram_sp #(
        .DEPTH(HARQ_ROWS / HARQ_MACROS),
        .WIDTH(HARQ_ROW_W)
      ) u_ram (
        .clk_i  (clk_i),
        .en_i   (en_q),
        .we_i   (we_q),
        .addr_i (addr_q),
        .wdata_i(wdata),
        .rdata_o(rdata)
      );

      `ERW_ASSERT(a_one_access, $onehot0({wr_hit, rd_hit, ld_hit}))
      `ERW_ASSERT(a_write_in_step,
                  we_q == (comb_valid[0] && wr_op[0].proc == PROC_W'(p) &&
                                            wr_op[0].row[MSEL_W-1:0] == MSEL_W'(m) ||
                                            comb_valid[1] && wr_op[1].proc == PROC_W'(p) &&
                                            wr_op[1].row[MSEL_W-1:0] == MSEL_W'(m)))
    end
  end

  // ===========================================================================
  // Combine
  // ===========================================================================

  for (genvar k = 0; k < 2; k++) begin : g_comb
    logic   [HARQ_ROW_W-1:0] stored;
    logic   [HARQ_ROW_W-1:0] recv_merged;
    logic   [     LANES-1:0] add_merged;
    wr_op_t                  op;

    assign op = op_q[k][RD_STAGE];

    // The read selects of the macro groups stand for the process and row
    logic unused_sel;
    assign unused_sel = ^{op.proc, op.row};

    // Per bit, so that the OR is a balanced tree
    always_comb begin
      for (int b = 0; b < HARQ_ROW_W; b++) begin
        logic [NUM_PROC-1:0][HARQ_MACROS-1:0] column;
        for (int p = 0; p < NUM_PROC; p++) begin
          for (int m = 0; m < HARQ_MACROS; m++) begin
            column[p][m] = rd_gated[k][p][m][b];
          end
        end
        stored[b] = |column;
      end
    end

    // Lanes outside the write keep the stored symbol
    always_comb begin
      recv_merged = recv_q[k][RD_STAGE];
      add_merged  = op.add & op.lane_en;
      if (op.q32) begin
        if (!op.lane_en[0]) recv_merged = stored;
        add_merged = {{(LANES - 1) {1'b0}}, add_merged[0]};
      end else begin
        for (int l = 0; l < LANES; l++) begin
          if (!op.lane_en[l]) recv_merged[l*SYM4_W+:SYM4_W] = stored[l*SYM4_W+:SYM4_W];
        end
      end
    end

    erw_harq_comb u_comb (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (op.valid),
      .q32_i   (op.q32),
      .add_i   (add_merged),
      .stored_i(stored),
      .recv_i  (recv_merged),
      .valid_o (comb_valid[k]),
      .row_o   (comb_row[k])
    );

  end

  // Combined rows leave through a register toward the intake
  logic [1:0]                  c_valid_q;
  logic [1:0][HARQ_ROW_AW-1:0] c_row_q;
  logic [1:0][      LANES-1:0] c_lane_en_q;
  logic [1:0][ HARQ_ROW_W-1:0] c_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c_valid_q <= '0;
    end else begin
      c_valid_q <= comb_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < 2; k++) begin
      if (comb_valid[k]) begin
        c_row_q[k]     <= wr_op[k].row;
        c_lane_en_q[k] <= wr_op[k].lane_en;
        c_data_q[k]    <= wr_data[k];
      end
    end
  end

  assign c_valid_o   = c_valid_q;
  assign c_row_o     = c_row_q;
  assign c_lane_en_o = c_lane_en_q;
  assign c_data_o    = c_data_q;

  // ===========================================================================
  // Context load
  // ===========================================================================

  logic                   ld_busy_q;
  logic [  HARQ_ROW_AW:0] ld_rows_q;
  logic [  HARQ_ROW_AW:0] ld_next;
  logic                   ld_last;
  logic                   hl_valid_q;
  logic                   hl_last_q;
  logic [HARQ_ROW_AW-1:0] hl_row_q;
  logic [HARQ_MACROS-1:0] hl_row_en_q;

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
    end else begin
      hl_valid_q <= ld_read;
      hl_last_q  <= ld_read && ld_last;
      if (ld_read) begin
        hl_row_q <= {ld_group_q, MSEL_W'(0)};
        for (int m = 0; m < HARQ_MACROS; m++) begin
          hl_row_en_q[m] <= (HARQ_ROW_AW + 1)'({ld_group_q, MSEL_W'(m)}) < ld_rows_q;
        end
      end
      ld_busy_q  <= ld_busy_d;
      ld_group_q <= ld_group_d;
      ld_proc_q  <= ld_proc_d;
      if (ld_start_i && !ld_busy_q) begin
        ld_rows_q <= ld_rows_i;
      end
    end
  end

  // The macro groups take the next load state into their own registers
  always_comb begin
    ld_busy_d  = ld_busy_q;
    ld_group_d = ld_group_q;
    ld_proc_d  = ld_proc_q;
    if (ld_start_i && !ld_busy_q) begin
      ld_busy_d  = ld_rows_i != '0;
      ld_group_d = '0;
      ld_proc_d  = ld_proc_i;
    end else if (ld_read) begin
      ld_busy_d  = !ld_last;
      ld_group_d = ld_group_q + 1'b1;
    end
  end

  // The load leaves through one more register stage, because the macro
  // output and the OR over the processes take most of the period before the
  // APP memory's own half
  logic                                   hl_out_valid_q;
  logic                                   hl_busy_q;
  logic                                   hl_out_last_q;
  logic [HARQ_ROW_AW-1:0]                 hl_out_row_q;
  logic [HARQ_MACROS-1:0]                 hl_out_row_en_q;
  logic [HARQ_MACROS-1:0][HARQ_ROW_W-1:0] hl_out_data_q;
  logic [HARQ_MACROS-1:0][HARQ_ROW_W-1:0] ld_row;

  always_comb begin
    for (int m = 0; m < HARQ_MACROS; m++) begin
      ld_row[m] = '0;
      for (int p = 0; p < NUM_PROC; p++) begin
        ld_row[m] |= ld_gated[m][p];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hl_out_valid_q  <= 1'b0;
      hl_busy_q       <= 1'b0;
      hl_out_last_q   <= 1'b0;
      hl_out_row_q    <= '0;
      hl_out_row_en_q <= '0;
    end else begin
      hl_out_valid_q  <= hl_valid_q;
      hl_busy_q       <= ld_busy_d || ld_busy_q || hl_valid_q;
      hl_out_last_q   <= hl_last_q;
      hl_out_row_q    <= hl_row_q;
      hl_out_row_en_q <= hl_row_en_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (hl_valid_q) begin
      hl_out_data_q <= ld_row;
    end
  end

  assign ld_busy_o   = hl_busy_q;
  assign ld_done_o   = hl_out_last_q;
  assign hl_valid_o  = hl_out_valid_q;
  assign hl_row_o    = hl_out_row_q;
  assign hl_row_en_o = hl_out_row_en_q;
  assign hl_data_o   = hl_out_data_q;

  // ===========================================================================
  // Process state
  // ===========================================================================

  logic [NUM_PROC-1:0]            valid_q;
  logic [NUM_PROC-1:0]            q32_q;
  logic [NUM_PROC-1:0][  Z_W-1:0] z_q;
  logic [NUM_PROC-1:0][POS_W-1:0] n_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      q32_q   <= '0;
      z_q     <= '0;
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
        z_q[frm_proc_i]   <= frm_z_i;
        n_q[frm_proc_i]   <= frm_n_i;
      end
    end
  end

  assign valid_o = valid_q;
  assign q32_o   = q32_q;
  assign z_o     = z_q;
  assign n_o     = n_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  for (genvar k = 0; k < 2; k++) begin : g_port_assert
    `ERW_ASSERT(a_write_lanes, accept[k] && w_q32_i |-> w_lane_en_i[k][LANES-1:1] == '0)
    `ERW_ASSERT(a_load_other_proc, ld_busy_d && accept[k] |-> w_proc_i != ld_proc_d)
    `ERW_ASSERT(a_comb_in_order, comb_valid[k] == wr_op[k].valid)
    `ERW_ASSERT(a_pick_one, $onehot0(pick_q[k]))
    `ERW_ASSERT_HANDSHAKE(a_w_hold, w_valid_i[k], w_ready_o[k], {
                          w_proc_i, w_q32_i, w_row_i[k], w_lane_en_i[k], w_add_i[k], w_data_i[k]})
  end

  for (genvar m = 0; m < HARQ_MACROS; m++) begin : g_load_assert
    `ERW_ASSERT(a_load_select, $onehot0(ld_sel[m]) && (|ld_sel[m]) == hl_valid_q)
  end

  `ERW_ASSERT(a_start_idle, ld_start_i |-> !ld_busy_q)
  `ERW_ASSERT(a_busy_in_step, hl_busy_q == (ld_busy_q || hl_valid_q || hl_out_valid_q))
  `ERW_ASSERT(a_ports_apart, &accept |-> w_row_i[0][MSEL_W-1:0] != w_row_i[1][MSEL_W-1:0])

endmodule
