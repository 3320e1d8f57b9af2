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

  // A write is issued from the skid register in cycle 0 and moves one stage
  // a cycle. Stage 1 sends its read to the region of its row, the region
  // returns the stored row in stage 4, and the merge of the regions reaches
  // the combine in stage RD_STAGE. The combined row of stage C_STAGE is
  // registered for the context output, and the row is sent to its region in
  // stage W_STAGE, or in the next stage when its write was deferred. A row in
  // flight is read again only for other lanes, and its later write takes
  // those lanes from the newest write of the row.
  //
  // The write is held back past the context output on purpose. A group
  // cannot read and write in one cycle, and a read meets the write issued
  // W_STAGE - 1 cycles before it. Streams of one or two rows a cycle meet
  // their own group least often at a distance of 10, and a write that still
  // meets a read moves to the next cycle.
  localparam int RD_STAGE = 5;
  localparam int COMB_STAGES = 4;
  localparam int C_STAGE = RD_STAGE + COMB_STAGES;
  localparam int W_STAGE = C_STAGE + 2;
  localparam int LAST_STAGE = W_STAGE + 1;
  localparam int FWD = W_STAGE - 1;
  localparam int MSEL_W = $clog2(HARQ_MACROS);

  // The skid cycle and the output register come on top of the stages
  if (HARQ_CTX_LAT != C_STAGE + 2) begin : g_bad_latency
    $error("HARQ_CTX_LAT does not match the store pipeline");
  end

  typedef struct packed {
    logic                   valid;
    logic                   late;
    logic [PROC_W-1:0]      proc;
    logic                   q32;
    logic [HARQ_ROW_AW-1:0] row;
    logic [LANES-1:0]       lane_en;
    logic [LANES-1:0]       add;
  } wr_op_t;

  // ===========================================================================
  // Skid register and issue
  // ===========================================================================

  logic [       1:0]                  is_valid;
  logic [       1:0]                  is_defer;
  logic [PROC_W-1:0]                  is_proc;
  logic                               is_q32;
  logic [       1:0][HARQ_ROW_AW-1:0] is_row;
  logic [       1:0][      LANES-1:0] is_lane_en;
  logic [       1:0][      LANES-1:0] is_add;
  logic [       1:0][ HARQ_ROW_W-1:0] is_data;

  erw_harq_skid #(
    .Span(W_STAGE)
  ) u_skid (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .w_valid_i   (w_valid_i),
    .w_ready_o   (w_ready_o),
    .w_proc_i    (w_proc_i),
    .w_q32_i     (w_q32_i),
    .w_row_i     (w_row_i),
    .w_lane_en_i (w_lane_en_i),
    .w_add_i     (w_add_i),
    .w_data_i    (w_data_i),
    .is_valid_o  (is_valid),
    .is_defer_o  (is_defer),
    .is_proc_o   (is_proc),
    .is_q32_o    (is_q32),
    .is_row_o    (is_row),
    .is_lane_en_o(is_lane_en),
    .is_add_o    (is_add),
    .is_data_o   (is_data)
  );

  // ===========================================================================
  // Write pipelines
  // ===========================================================================

  wr_op_t [1:0][LAST_STAGE:1]                 op_q;
  logic   [1:0][  RD_STAGE:1][HARQ_ROW_W-1:0] recv_q;
  wr_op_t [1:0]                               wr_op;

  assign wr_op[0] = op_q[0][C_STAGE];
  assign wr_op[1] = op_q[1][C_STAGE];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_q <= '0;
    end else begin
      for (int k = 0; k < 2; k++) begin
        op_q[k][1].valid   <= is_valid[k];
        op_q[k][1].late    <= 1'b0;
        op_q[k][1].proc    <= is_proc;
        op_q[k][1].q32     <= is_q32;
        op_q[k][1].row     <= is_row[k];
        op_q[k][1].lane_en <= is_lane_en[k];
        op_q[k][1].add     <= is_add[k];
        for (int d = 2; d <= LAST_STAGE; d++) begin
          op_q[k][d] <= op_q[k][d-1];
        end
        op_q[k][W_STAGE].late <= is_defer[k];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < 2; k++) begin
      if (is_valid[k]) begin
        recv_q[k][1] <= is_data[k];
      end
      for (int d = 2; d <= RD_STAGE; d++) begin
        if (op_q[k][d-1].valid) begin
          recv_q[k][d] <= recv_q[k][d-1];
        end
      end
    end
  end

  // ===========================================================================
  // Macro regions
  // ===========================================================================

  // Region m holds row select m of every process, so that a load gathers
  // each of its eight rows inside one region. Reads and writes reach the
  // regions from stage registers, and the read rows and loads come back
  // from registers of each region.
  logic [              1:0]                                       rd_valid;
  logic [              1:0][          PROC_W-1:0]                 rd_proc;
  logic [              1:0][     HARQ_ROW_AW-1:0]                 rd_row;
  logic [              3:0]                                       wr_valid;
  logic [              3:0][          PROC_W-1:0]                 wr_proc;
  logic [              3:0][     HARQ_ROW_AW-1:0]                 wr_row;
  logic [              3:0][      HARQ_ROW_W-1:0]                 wr_data;
  logic [              1:0][LAST_STAGE:C_STAGE+1][HARQ_ROW_W-1:0] wr_q;
  logic                                                           ld_busy_q;
  logic [HARQ_MACRO_AW-1:0]                                       ld_group_q;
  logic [       PROC_W-1:0]                                       ld_proc_q;
  logic [  HARQ_MACROS-1:0][                 1:0]                 region_port;
  logic [  HARQ_MACROS-1:0][      HARQ_ROW_W-1:0]                 region_row;
  logic [  HARQ_MACROS-1:0][      HARQ_ROW_W-1:0]                 region_load;

  for (genvar k = 0; k < 2; k++) begin : g_request
    assign rd_valid[k]   = op_q[k][1].valid;
    assign rd_proc[k]    = op_q[k][1].proc;
    assign rd_row[k]     = op_q[k][1].row;
    assign wr_valid[k]   = op_q[k][W_STAGE].valid && !op_q[k][W_STAGE].late;
    assign wr_proc[k]    = op_q[k][W_STAGE].proc;
    assign wr_row[k]     = op_q[k][W_STAGE].row;
    assign wr_data[k]    = wr_q[k][W_STAGE];
    assign wr_valid[k+2] = op_q[k][LAST_STAGE].valid && op_q[k][LAST_STAGE].late;
    assign wr_proc[k+2]  = op_q[k][LAST_STAGE].proc;
    assign wr_row[k+2]   = op_q[k][LAST_STAGE].row;
    assign wr_data[k+2]  = wr_q[k][LAST_STAGE];
  end

  for (genvar m = 0; m < HARQ_MACROS; m++) begin : g_region
    erw_harq_region #(
      .Region(m)
    ) u_region (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .rd_valid_i(rd_valid),
      .rd_proc_i (rd_proc),
      .rd_row_i  (rd_row),
      .wr_valid_i(wr_valid),
      .wr_proc_i (wr_proc),
      .wr_row_i  (wr_row),
      .wr_data_i (wr_data),
      .ld_valid_i(ld_busy_q),
      .ld_proc_i (ld_proc_q),
      .ld_group_i(ld_group_q),
      .rd_port_o (region_port[m]),
      .rd_data_o (region_row[m]),
      .ld_data_o (region_load[m])
    );
  end

  // The stored row of each port is merged from the region registers and
  // registered again before the combine
  logic [1:0][HARQ_ROW_W-1:0] merged;
  logic [1:0][HARQ_ROW_W-1:0] stored_q;

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      merged[k] = '0;
      for (int m = 0; m < HARQ_MACROS; m++) begin
        merged[k] |= {HARQ_ROW_W{region_port[m][k]}} & region_row[m];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    stored_q <= merged;
  end

  // ===========================================================================
  // Combine
  // ===========================================================================

  logic [1:0][HARQ_ROW_W-1:0] comb_row;
  logic [1:0]                 comb_valid;

  for (genvar k = 0; k < 2; k++) begin : g_comb
    logic   [HARQ_ROW_W-1:0] recv_merged;
    logic   [     LANES-1:0] add_merged;
    wr_op_t                  op;

    assign op = op_q[k][RD_STAGE];

    // The regions stand for the process and row of the read
    logic unused_sel;
    assign unused_sel = ^{op.late, op.proc, op.row};

    // Lanes outside the write keep the stored symbol
    always_comb begin
      recv_merged = recv_q[k][RD_STAGE];
      add_merged  = op.add & op.lane_en;
      if (op.q32) begin
        if (!op.lane_en[0]) recv_merged = stored_q[k];
        add_merged = {{(LANES - 1) {1'b0}}, add_merged[0]};
      end else begin
        for (int l = 0; l < LANES; l++) begin
          if (!op.lane_en[l]) recv_merged[l*SYM4_W+:SYM4_W] = stored_q[k][l*SYM4_W+:SYM4_W];
        end
      end
    end

    erw_harq_comb u_comb (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (op.valid),
      .q32_i   (op.q32),
      .add_i   (add_merged),
      .stored_i(stored_q[k]),
      .recv_i  (recv_merged),
      .valid_o (comb_valid[k]),
      .row_o   (comb_row[k])
    );
  end

  // ===========================================================================
  // Recent writes
  // ===========================================================================

  // A row read in cycle 3 after its issue misses the writes issued up to FWD
  // cycles before it, which reach the macro after that read
  logic [FWD-2:0][           1:0]                  hist_valid_q;
  logic [FWD-2:0][           1:0][     PROC_W-1:0] hist_proc_q;
  logic [FWD-2:0][           1:0][HARQ_ROW_AW-1:0] hist_row_q;
  logic [FWD-1:0][           1:0][ HARQ_ROW_W-1:0] hist_data_q;
  logic [    1:0][       FWD-1:0][            1:0] pick_d;
  logic [    1:0][       FWD-1:0][            1:0] pick_q;
  logic [    1:0][HARQ_ROW_W-1:0]                  comb_data;

  // The newest earlier write of a row is picked a cycle ahead, against the
  // entries that the history will hold when the write reaches its last stage.
  // This keeps the row compares off the path to the write register.
  always_comb begin
    for (int k = 0; k < 2; k++) begin
      logic                   found;
      logic [     PROC_W-1:0] next_proc;
      logic [HARQ_ROW_AW-1:0] next_row;
      next_proc = op_q[k][C_STAGE-1].proc;
      next_row  = op_q[k][C_STAGE-1].row;
      found     = 1'b0;
      pick_d[k] = '0;
      for (int j = 1; j >= 0; j--) begin
        if (!found && comb_valid[j] && wr_op[j].proc == next_proc && wr_op[j].row == next_row) begin
          pick_d[k][0][j] = 1'b1;
          found           = 1'b1;
        end
      end
      for (int d = 1; d < FWD; d++) begin
        for (int j = 1; j >= 0; j--) begin
          if (!found && hist_valid_q[d-1][j] && hist_proc_q[d-1][j] == next_proc &&
              hist_row_q[d-1][j] == next_row) begin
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
      hist_proc_q  <= '0;
      hist_row_q   <= '0;
      pick_q       <= '0;
    end else begin
      hist_valid_q <= {hist_valid_q[FWD-3:0], comb_valid};
      hist_proc_q  <= {hist_proc_q[FWD-3:0], wr_op[1].proc, wr_op[0].proc};
      hist_row_q   <= {hist_row_q[FWD-3:0], wr_op[1].row, wr_op[0].row};
      pick_q       <= pick_d;
    end
  end

  // Lanes outside a GF(4) write come from the newest earlier write of the row
  always_comb begin
    for (int k = 0; k < 2; k++) begin
      logic [HARQ_ROW_W-1:0] newest;
      newest = pick_q[k] == '0 ? comb_row[k] : '0;
      for (int d = 0; d < FWD; d++) begin
        for (int j = 0; j < 2; j++) begin
          newest |= {HARQ_ROW_W{pick_q[k][d][j]}} & hist_data_q[d][j];
        end
      end
      comb_data[k] = comb_row[k];
      if (!wr_op[k].q32) begin
        for (int l = 0; l < LANES; l++) begin
          if (!wr_op[k].lane_en[l]) comb_data[k][l*SYM4_W+:SYM4_W] = newest[l*SYM4_W+:SYM4_W];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    hist_data_q <= {hist_data_q[FWD-2:0], comb_data[1], comb_data[0]};
  end

  // ===========================================================================
  // Write register and context output
  // ===========================================================================

  // The first row register of each port drives the intake, and the regions
  // take the row from the register of its write stage
  logic [1:0]                  c_valid_q;
  logic [1:0][HARQ_ROW_AW-1:0] c_row_q;
  logic [1:0][      LANES-1:0] c_lane_en_q;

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
        c_row_q[k]         <= wr_op[k].row;
        c_lane_en_q[k]     <= wr_op[k].lane_en;
        wr_q[k][C_STAGE+1] <= comb_data[k];
      end
      for (int d = C_STAGE + 2; d <= LAST_STAGE; d++) begin
        if (op_q[k][d-1].valid) begin
          wr_q[k][d] <= wr_q[k][d-1];
        end
      end
    end
  end

  assign c_valid_o   = c_valid_q;
  assign c_row_o     = c_row_q;
  assign c_lane_en_o = c_lane_en_q;
  assign c_data_o    = {wr_q[1][C_STAGE+1], wr_q[0][C_STAGE+1]};

  // ===========================================================================
  // Context load
  // ===========================================================================

  // The load state is registered before it reaches the regions, and the
  // rows come back from the load registers of the regions three cycles
  // after each read request
  logic [    HARQ_ROW_AW:0] ld_rows_q;
  logic [    HARQ_ROW_AW:0] ld_next;
  logic                     ld_last;
  logic                     ld_busy_d;
  logic [HARQ_MACRO_AW-1:0] ld_group_d;
  logic [       PROC_W-1:0] ld_proc_d;

  assign ld_next = (HARQ_ROW_AW + 1)'({ld_group_q, MSEL_W'(0)}) + (HARQ_ROW_AW + 1)'(HARQ_MACROS);
  assign ld_last = ld_next >= ld_rows_q;

  always_comb begin
    ld_busy_d  = ld_busy_q;
    ld_group_d = ld_group_q;
    ld_proc_d  = ld_proc_q;
    if (ld_start_i && !ld_busy_q) begin
      ld_busy_d  = ld_rows_i != '0;
      ld_group_d = '0;
      ld_proc_d  = ld_proc_i;
    end else if (ld_busy_q) begin
      ld_busy_d  = !ld_last;
      ld_group_d = ld_group_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ld_busy_q  <= 1'b0;
      ld_group_q <= '0;
      ld_proc_q  <= '0;
      ld_rows_q  <= '0;
    end else begin
      ld_busy_q  <= ld_busy_d;
      ld_group_q <= ld_group_d;
      ld_proc_q  <= ld_proc_d;
      if (ld_start_i && !ld_busy_q) begin
        ld_rows_q <= ld_rows_i;
      end
    end
  end

  // Row number, row enables and last flag follow the rows in three stages
  localparam int LD_STAGES = 3;

  logic [  LD_STAGES-1:0]                  hl_valid_q;
  logic [  LD_STAGES-1:0]                  hl_last_q;
  logic [  LD_STAGES-1:0][HARQ_ROW_AW-1:0] hl_row_q;
  logic [  LD_STAGES-1:0][HARQ_MACROS-1:0] hl_row_en_q;
  logic                                    hl_busy_q;
  logic [HARQ_MACROS-1:0]                  row_en;

  always_comb begin
    for (int m = 0; m < HARQ_MACROS; m++) begin
      row_en[m] = (HARQ_ROW_AW + 1)'({ld_group_q, MSEL_W'(m)}) < ld_rows_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hl_valid_q  <= '0;
      hl_last_q   <= '0;
      hl_row_q    <= '0;
      hl_row_en_q <= '0;
      hl_busy_q   <= 1'b0;
    end else begin
      hl_valid_q <= {hl_valid_q[LD_STAGES-2:0], ld_busy_q};
      hl_last_q  <= {hl_last_q[LD_STAGES-2:0], ld_busy_q && ld_last};
      if (ld_busy_q) begin
        hl_row_q[0]    <= {ld_group_q, MSEL_W'(0)};
        hl_row_en_q[0] <= row_en;
      end
      for (int s = 1; s < LD_STAGES; s++) begin
        if (hl_valid_q[s-1]) begin
          hl_row_q[s]    <= hl_row_q[s-1];
          hl_row_en_q[s] <= hl_row_en_q[s-1];
        end
      end
      hl_busy_q <= ld_busy_d || ld_busy_q || |hl_valid_q[LD_STAGES-2:0];
    end
  end

  assign ld_busy_o   = hl_busy_q;
  assign ld_done_o   = hl_last_q[LD_STAGES-1];
  assign hl_valid_o  = hl_valid_q[LD_STAGES-1];
  assign hl_row_o    = hl_row_q[LD_STAGES-1];
  assign hl_row_en_o = hl_row_en_q[LD_STAGES-1];
  assign hl_data_o   = region_load;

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

  // The combine stages carry their own copy of the mode and add mask
  logic unused_op;
  assign unused_op = ^{wr_op[0].q32, wr_op[0].add, wr_op[1].q32, wr_op[1].add};

`ifndef SYNTHESIS
  for (genvar k = 0; k < 2; k++) begin : g_port_assert
    logic [   LAST_STAGE:2] shared;
    logic [   LAST_STAGE:1] load_clash;
    logic [HARQ_MACROS-1:0] region_hit;

    // A row is read only after every earlier write of a lane it shares with
    // the read, or of a GF(32) vector, has reached the macro
    for (genvar s = 2; s <= LAST_STAGE; s++) begin : g_stage
      logic [1:0] hit;
      for (genvar j = 0; j < 2; j++) begin : g_port
        assign hit[j] = op_q[j][s].valid && (s <= W_STAGE || op_q[j][s].late) &&
                        op_q[j][s].proc == op_q[k][1].proc && op_q[j][s].row == op_q[k][1].row &&
                        (op_q[k][1].q32 || op_q[j][s].q32 ||
                         (op_q[j][s].lane_en & op_q[k][1].lane_en) != '0);
      end
      assign shared[s] = |hit;
    end

    for (genvar s = 1; s <= LAST_STAGE; s++) begin : g_load
      assign load_clash[s] = op_q[k][s].valid && op_q[k][s].proc == ld_proc_q;
    end

    for (genvar m = 0; m < HARQ_MACROS; m++) begin : g_region
      assign region_hit[m] = region_port[m][k];
    end

    `ERW_ASSERT(a_read_after_write, op_q[k][1].valid |-> shared == '0)
    `ERW_ASSERT(a_load_other_proc, ld_busy_q |-> load_clash == '0)
    `ERW_ASSERT(a_region_in_step,
                region_hit == (op_q[k][RD_STAGE-1].valid ?
                               HARQ_MACROS'(1) << op_q[k][RD_STAGE-1].row[MSEL_W-1:0] : '0))
    `ERW_ASSERT(a_comb_in_order, comb_valid[k] == wr_op[k].valid)
    `ERW_ASSERT(a_pick_one, $onehot0(pick_q[k]))
  end
`endif

  `ERW_ASSERT(a_start_idle, ld_start_i |-> !ld_busy_q)
  `ERW_ASSERT(a_busy_in_step, hl_busy_q == (ld_busy_q || |hl_valid_q))
  `ERW_ASSERT(a_ports_apart, &rd_valid |-> rd_row[0][MSEL_W-1:0] != rd_row[1][MSEL_W-1:0])

endmodule
