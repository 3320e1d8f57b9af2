// =============================================================================
// erw_sched_fv.sv : interlock proof harness for the scheduler
// =============================================================================

module erw_sched_fv
  import erw_pkg::*;
#(
  parameter int unsigned NumCols  = 3,
  parameter int unsigned NumWords = 2,
  parameter bit          Q32      = 1'b0
) (
  input logic                  clk_i,
  input logic                  rst_ni,
  input logic                  dec_cmd_valid_i,
  input dec_cmd_t              dec_cmd_i,
  input logic                  row_rd_ready_i,
  input code_row_t             row_junk_i,
  input logic      [LANES-1:0] cnu_sat_i,
  input logic      [LANES-1:0] cnu_changed_i
);

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int NumCodes = 2;
  localparam int NumRows = 2;
  localparam int MaxSyms = NumWords * LANES;
  localparam int Depth = Q32 ? DEC32_WB : DEC4_WB;
  localparam int PipeStages = (HAS_GF32 ? DEC32_WB : DEC4_WB) + 1;

  // ===========================================================================
  // Device
  // ===========================================================================

  logic                    dec_cmd_ready;
  logic                    dec_done_valid;
  dec_done_t               dec_done;
  logic                    row_rd_valid;
  logic       [CODE_W-1:0] row_rd_code;
  logic       [ ROW_W-1:0] row_rd_row;
  code_row_t               row_rd_data;
  dec_issue_t              iss;
  cnu_ctl_t                cnu_ctl;
  cnu32_ctl_t              cnu32_ctl;
  dec_wb_t                 wb;
  logic       [ LANES-1:0] cnu_valid;
  logic       [ LANES-1:0] cnu32_valid;

  erw_sched #(
    .NumCols (NumCols),
    .NumWords(NumWords)
  ) u_dut (
    .clk_i           (clk_i),
    .arst_ni         (rst_ni),
    .dec_cmd_valid_i (dec_cmd_valid_i),
    .dec_cmd_ready_o (dec_cmd_ready),
    .dec_cmd_i       (dec_cmd_i),
    .dec_done_valid_o(dec_done_valid),
    .dec_done_o      (dec_done),
    .row_rd_valid_o  (row_rd_valid),
    .row_rd_ready_i  (row_rd_ready_i),
    .row_rd_code_o   (row_rd_code),
    .row_rd_row_o    (row_rd_row),
    .row_rd_data_i   (row_rd_data),
    .iss_o           (iss),
    .cnu_ctl_o       (cnu_ctl),
    .cnu32_ctl_o     (cnu32_ctl),
    .wb_o            (wb),
    .cnu_valid_i     (cnu_valid),
    .cnu_sat_i       (cnu_sat_i),
    .cnu_changed_i   (cnu_changed_i),
    .cnu32_valid_i   (cnu32_valid),
    .cnu32_sat_i     (cnu_sat_i),
    .cnu32_changed_i (cnu_changed_i)
  );

  // ===========================================================================
  // Codes: free values held for the whole run
  // ===========================================================================

  code_hdr_t [NumCodes-1:0]              code_hdr;
  code_row_t [NumCodes-1:0][NumRows-1:0] code_rows;

  always_ff @(posedge clk_i) begin
    code_hdr  <= code_hdr;
    code_rows <= code_rows;
  end

  always_comb begin
    for (int c = 0; c < NumCodes; c++) begin
      assume (code_hdr[c].q32 == Q32);
      assume (code_hdr[c].z == Z_W'(8) || code_hdr[c].z == Z_W'(NumWords * LANES));
      assume (code_hdr[c].mb >= ROW_W'(1) && code_hdr[c].mb <= ROW_W'(NumRows));
      assume (code_hdr[c].nb >= 6'd2 && code_hdr[c].nb <= 6'(NumCols));
      for (int l = 0; l < NumRows; l++) begin
        for (int j = 0; j < int'(NumCols); j++) begin
          assume (code_rows[c][l][j].shift < code_hdr[c].z);
          assume (code_rows[c][l][j].coef != '0);
        end
      end
    end
  end

  // ===========================================================================
  // Environment
  // ===========================================================================

  logic              start_q = 1'b1;
  logic              rsp_valid_q;
  logic [CODE_W-1:0] rsp_code_q;
  logic [ ROW_W-1:0] rsp_row_q;

  always_ff @(posedge clk_i) start_q <= 1'b0;

  always_comb begin
    assume (!start_q || !rst_ni);
    if (dec_cmd_valid_i) begin
      assume (dec_cmd_i.code < CODE_W'(NumCodes));
      assume (dec_cmd_i.hdr == code_hdr[dec_cmd_i.code[0]]);
      assume (dec_cmd_i.cap != '0);
    end
  end

  always_ff @(posedge clk_i) begin
    rsp_valid_q <= rst_ni && row_rd_valid && row_rd_ready_i;
    rsp_code_q  <= row_rd_code;
    rsp_row_q   <= row_rd_row;
  end

  assign row_rd_data = (rsp_valid_q && rsp_row_q < ROW_W'(NumRows))
                     ? code_rows[rsp_code_q[0]][rsp_row_q[0]] : row_junk_i;

  // ===========================================================================
  // Pending symbols, from the issue port alone
  // ===========================================================================

  // A symbol read by a group or GF(32) beat issued in cycle t is written in
  // cycle t + Depth, so a read before t + Depth + 1 sees stale data. The
  // model keeps the symbols read in each of the last Depth cycles. A GF(32)
  // beat reads only its own eight columns. A group of the check-only pass is
  // left out of the history, because it writes nothing, which a_write_in_step
  // checks. Its pass bit is taken from the issue stage of the device.
  typedef logic [NumCols-1:0][MaxSyms-1:0] sym_set_t;

  sym_set_t  [  Depth+1:1] read_hist_q;
  sym_set_t                in_flight;
  sym_set_t                reads;
  sym_set_t                writes;
  logic                    iss_check;
  logic      [NumCols-1:0] stale;
  logic      [NumCols-1:0] misplaced;
  logic      [ CODE_W-1:0] job_code_q;
  code_hdr_t               hdr;
  logic      [    Z_W-1:0] zmask;
  logic                    layer;
  logic                    index;
  logic                    bad_group;

  // Symbols of a group, from its own words and rotations. Z is 8 or 16 here,
  // so the modulo is a mask.
  function automatic sym_set_t group_syms(input logic valid, input app_addr_t addr,
                                          input logic [BEAT_W-1:0] beat);
    sym_set_t           syms;
    logic     [Z_W-1:0] mask;
    mask = (addr.last_word == '0) ? Z_W'(7) : Z_W'(15);
    syms = '0;
    for (int j = 0; j < int'(NumCols); j++) begin
      if (valid && addr.col_en[j] && (!Q32 || j / COLS_PER_BEAT == int'(beat))) begin
        for (int i = 0; i < LANES; i++) begin
          syms[j][(Z_W'(addr.word[j])*Z_W'(LANES)+Z_W'(addr.rot[j])+Z_W'(i))&mask] = 1'b1;
        end
      end
    end
    return syms;
  endfunction

  always_comb begin
    iss_check = u_dut.pipe_q[0].check;
    reads     = group_syms(iss.valid, iss.addr, iss.beat);
    writes    = group_syms(iss.valid && !iss_check, iss.addr, iss.beat);
    in_flight = '0;
    for (int m = 1; m <= Depth; m++) in_flight = in_flight | read_hist_q[m];
    stale = '0;
    for (int j = 0; j < int'(NumCols); j++) stale[j] = |(reads[j] & in_flight[j]);
  end

  // Beats 1 to 3 repeat the addresses of beat 0, which a_no_split checks,
  // because the next job can be taken while they issue
  always_comb begin
    hdr = code_hdr[job_code_q[0]];
    zmask = hdr.z - Z_W'(1);
    layer = (hdr.z == Z_W'(8)) ? iss.group[0] : iss.group[1];
    index = (hdr.z == Z_W'(8)) ? 1'b0 : iss.group[0];
    bad_group = iss.valid && iss.beat == '0 && (iss.group >= GROUP_W'(hdr.mb * (hdr.z >> LANE_W))
                              || iss.addr.last_word != WORD_W'((hdr.z >> LANE_W) - Z_W'(1)));
    for (int j = 0; j < int'(NumCols); j++) begin
      code_blk_t           blk;
      logic      [Z_W-1:0] start;
      blk = code_rows[job_code_q[0]][layer][j];
      start = (blk.shift + Z_W'(LANES * index)) & zmask;
      misplaced[j] = iss.valid && iss.beat == '0
        && (iss.addr.col_en[j] != (blk.present && j < int'(hdr.nb))
            || (iss.addr.col_en[j] && (iss.addr.word[j] != WORD_W'(start >> LANE_W)
                                       || iss.addr.rot[j] != start[LANE_W-1:0])));
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      read_hist_q <= '0;
    end else begin
      read_hist_q <= {read_hist_q[Depth:1], writes};
    end
  end

  always_ff @(posedge clk_i) begin
    if (dec_cmd_valid_i && dec_cmd_ready) job_code_q <= dec_cmd_i.code;
  end

  // ===========================================================================
  // Write stage, Depth cycles after the issue
  // ===========================================================================

  logic      [Depth:1]              hist_valid_q;
  logic      [Depth:1][GROUP_W-1:0] hist_group_q;
  logic      [Depth:1][NumCols-1:0] hist_en_q;
  logic      [Depth:1][ BEAT_W-1:0] hist_beat_q;
  logic      [Depth:1]              hist_check_q;
  logic                             wb_misplaced;
  logic                             any_out_valid;
  logic                             split;
  app_addr_t                        prev_addr_q;

  always_ff @(posedge clk_i) prev_addr_q <= iss.addr;

  assign any_out_valid = dec_cmd_ready || dec_done_valid || row_rd_valid || iss.valid
                      || cnu_ctl.valid || cnu32_ctl.valid || wb.valid;

  assign cnu_valid = Q32 ? '0 : {LANES{hist_valid_q[Depth]}};
  assign cnu32_valid = Q32 ? {LANES{hist_valid_q[Depth]}} : '0;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      hist_valid_q <= '0;
    end else begin
      hist_valid_q <= {hist_valid_q[Depth-1:1], iss.valid};
    end
    hist_group_q <= {hist_group_q[Depth-1:1], iss.group};
    hist_en_q    <= {hist_en_q[Depth-1:1], iss.addr.col_en[NumCols-1:0]};
    hist_beat_q  <= {hist_beat_q[Depth-1:1], iss.beat};
    hist_check_q <= {hist_check_q[Depth-1:1], iss_check};
  end

  assign wb_misplaced = wb.valid && (!hist_valid_q[Depth] || wb.group != hist_group_q[Depth]
                                     || wb.addr.col_en[NumCols-1:0] != hist_en_q[Depth]
                                     || wb.beat != hist_beat_q[Depth]
                                     || hist_check_q[Depth]);

  // Beats of a GF(32) group in consecutive cycles, in order
  assign split = Q32 ? (hist_valid_q[1] && hist_beat_q[1] != BEAT_W'(BEATS32 - 1)
                        && !(iss.valid && iss.beat == hist_beat_q[1] + BEAT_W'(1)
                             && iss.group == hist_group_q[1] && iss.addr == prev_addr_q))
                       || (iss.valid && iss.beat != '0
                           && !(hist_valid_q[1] && iss.beat == hist_beat_q[1] + BEAT_W'(1)))
                     : iss.valid && iss.beat != '0;

  // ===========================================================================
  // Induction lemmas on the device's job state
  // ===========================================================================

  // The job registers, the loaded rows and the next group agree with the code
  // the job was given. They hold in every reachable state and let k-induction
  // close over jobs of any length.
  code_hdr_t               job_hdr;
  logic      [    Z_W-1:0] job_zmask;
  logic                    job_ok;
  logic      [NumRows-1:0] row_ok;
  logic                    load_ok;
  logic                    rows_ok;
  logic                    cand_ok;
  logic                    hist_ok;
  logic                    beats_ok;

  // Every stage holds the job's field, and the beats of a GF(32) group sit in
  // consecutive stages with the same addresses and address slot
  always_comb begin
    beats_ok = 1'b1;
    for (int s = 0; s < PipeStages; s++) begin
      if (u_dut.pipe_valid_q[s]) begin
        beats_ok = beats_ok && (u_dut.pipe_q[s].q32 == Q32) && (Q32 || u_dut.pipe_q[s].beat == '0);
        if (s + 1 < PipeStages && u_dut.pipe_q[s].beat != '0) begin
          beats_ok = beats_ok && u_dut.pipe_valid_q[s+1]
                  && (u_dut.pipe_q[s+1].beat + BEAT_W'(1) == u_dut.pipe_q[s].beat)
                  && (u_dut.pipe_q[s+1].group == u_dut.pipe_q[s].group)
                  && (u_dut.flight_addr[s+1] == u_dut.flight_addr[s])
                  && (u_dut.pipe_q[s+1].slot == u_dut.pipe_q[s].slot)
                  && (u_dut.pipe_q[s+1].tag == u_dut.pipe_q[s].tag)
                  && (u_dut.pipe_q[s+1].check == u_dut.pipe_q[s].check);
        end
        if (s > 0 && u_dut.pipe_q[s].beat != BEAT_W'(BEATS32 - 1) && Q32) begin
          beats_ok = beats_ok && u_dut.pipe_valid_q[s-1]
                  && (u_dut.pipe_q[s-1].beat == u_dut.pipe_q[s].beat + BEAT_W'(1));
        end
      end
    end
  end

  // The read history is the read sets of the device's own pipeline stages
  always_comb begin
    hist_ok = 1'b1;
    hist_ok = !hist_valid_q[1] || prev_addr_q == u_dut.flight_addr[1];
    for (int m = 1; m <= Depth; m++) begin
      hist_ok = hist_ok &&
        (read_hist_q[m] == group_syms(u_dut.pipe_valid_q[m] && !u_dut.pipe_q[m].check,
                                      u_dut.flight_addr[m], u_dut.pipe_q[m].beat));
      hist_ok = hist_ok && (hist_valid_q[m] == u_dut.pipe_valid_q[m])
        && (!hist_valid_q[m] || (hist_group_q[m] == u_dut.pipe_q[m].group
                                 && hist_en_q[m] == u_dut.flight_addr[m].col_en[NumCols-1:0]
                                 && hist_beat_q[m] == u_dut.pipe_q[m].beat
                                 && hist_check_q[m] == u_dut.pipe_q[m].check
                                 && u_dut.pipe_q[m].q32 == Q32));
    end
  end

  always_comb begin
    job_hdr = code_hdr[u_dut.job_code_q[0]];
    job_zmask = job_hdr.z - Z_W'(1);
    job_ok = (u_dut.job_code_q == job_code_q) && (job_code_q < CODE_W'(NumCodes))
          && (u_dut.job_q32_q == Q32)
          && (u_dut.job_last_word_q == WORD_W'((job_hdr.z >> LANE_W) - Z_W'(1)))
          && (u_dut.job_last_row_q == job_hdr.mb - ROW_W'(1))
          && (u_dut.job_last_oh_q == NumWords'(1) << (job_hdr.z >> LANE_W) - Z_W'(1));
    for (int j = 0; j < int'(NumCols); j++) begin
      job_ok = job_ok && (u_dut.job_col_limit_q[j] == (j < int'(job_hdr.nb)));
    end

    for (int l = 0; l < NumRows; l++) begin
      row_ok[l] = 1'b1;
      for (int j = 0; j < int'(NumCols); j++) begin
        code_blk_t want;
        code_blk_t have;
        want = code_rows[u_dut.job_code_q[0]][l][j];
        have = u_dut.rows_q[l][j];
        row_ok[l] = row_ok[l] && (have.present == (want.present && j < int'(job_hdr.nb)))
          && (!have.present || (have.shift == want.shift && have.coef == want.coef));
      end
    end

    load_ok = (u_dut.req_row_q <= u_dut.job_last_row_q + ROW_W'(1))
           && (u_dut.req_done_q == (u_dut.req_row_q == u_dut.job_last_row_q + ROW_W'(1)))
           && (u_dut.rsp_valid_q == rsp_valid_q)
           && (!rsp_valid_q || (u_dut.rsp_row_q + ROW_W'(1) == u_dut.req_row_q
                                && rsp_row_q == u_dut.rsp_row_q && rsp_code_q == u_dut.job_code_q));
    for (int l = 0; l < NumRows; l++) begin
      if (ROW_W'(l) < u_dut.req_row_q) begin
        load_ok = load_ok && (row_ok[l] || (rsp_valid_q && rsp_row_q == ROW_W'(l)));
      end
    end

    rows_ok = 1'b1;
    for (int l = 0; l < NumRows; l++) begin
      if (ROW_W'(l) <= u_dut.job_last_row_q) rows_ok = rows_ok && row_ok[l];
    end

    cand_ok = (u_dut.cand_layer_q <= u_dut.job_last_row_q)
           && (u_dut.cand_index_q <= u_dut.job_last_word_q)
           && (u_dut.cand_group_q == ((job_hdr.z == Z_W'(8))
                                      ? GROUP_W'(u_dut.cand_layer_q)
                                      : GROUP_W'({u_dut.cand_layer_q, u_dut.cand_index_q[0]})));
    for (int j = 0; j < int'(NumCols); j++) begin
      code_blk_t           blk;
      logic      [Z_W-1:0] start;
      blk = u_dut.rows_q[u_dut.cand_layer_q[0]][j];
      start = (blk.shift + Z_W'(LANES) * Z_W'(u_dut.cand_index_q)) & job_zmask;
      cand_ok = cand_ok && (u_dut.cand_addr_q.col_en[j] == blk.present)
        && (!blk.present || (u_dut.cand_addr_q.word[j] == WORD_W'(start >> LANE_W)
                             && u_dut.cand_addr_q.rot[j] == start[LANE_W-1:0]
                             && u_dut.cand_addr_q.coef[j] == blk.coef));
    end
  end

  l_hist :
  assert property (@(posedge clk_i) !rst_ni || start_q || hist_ok);
  l_beats :
  assert property (@(posedge clk_i) !rst_ni || start_q || beats_ok);
  l_job :
  assert property (@(posedge clk_i) !rst_ni || start_q || u_dut.front_q == 2'd0 || job_ok);
  l_load :
  assert property (@(posedge clk_i) !rst_ni || start_q || u_dut.front_q != 2'd1 || load_ok);
  l_rows :
  assert property (@(posedge clk_i) !rst_ni || start_q || u_dut.front_q < 2'd2 || rows_ok);
  l_cand :
  assert property (@(posedge clk_i) !rst_ni || start_q || !u_dut.cand_valid_q || cand_ok);

  // ===========================================================================
  // Properties
  // ===========================================================================

  a_no_stale_read :
  assert property (@(posedge clk_i) !rst_ni || start_q || stale == '0);
  a_issue_address :
  assert property (@(posedge clk_i) !rst_ni || start_q || (misplaced == '0 && !bad_group));
  a_write_in_step :
  assert property (@(posedge clk_i) !rst_ni || start_q || !wb_misplaced);
  a_no_split :
  assert property (@(posedge clk_i) !rst_ni || start_q || !split);
  a_quiet_in_reset :
  assert property (@(posedge clk_i) rst_ni || start_q || !any_out_valid);

  // Reachability: reads at the minimum distance after the write, squashed
  // writes and completions
  logic cov_z8_mb1;
  logic cov_z16_mb2;

  assign cov_z8_mb1  = hdr.z == Z_W'(8) && hdr.mb == ROW_W'(1);
  assign cov_z16_mb2 = hdr.z == Z_W'(16) && hdr.mb == ROW_W'(2);

  c_tight_z8_mb1 :
  cover property (@(posedge clk_i) rst_ni && cov_z8_mb1 && iss.valid
    && !iss.first_iter && (reads & read_hist_q[Depth+1]) != '0);
  // The GF(32) configuration has Z = 8 only
  if (NumWords > 1) begin : g_cover_z16
    c_tight_z16_mb2 :
    cover property (@(posedge clk_i) rst_ni && cov_z16_mb2 && iss.valid
      && (reads & read_hist_q[Depth+1]) != '0);
  end
  c_squash :
  cover property (@(posedge clk_i) rst_ni && hist_valid_q[Depth] && !wb.valid);
  c_done :
  cover property (@(posedge clk_i) rst_ni && dec_done_valid);

endmodule
