// =============================================================================
// erw_sched.sv : layered schedule, hazard scoreboard and termination
// =============================================================================

`include "erw_assert.svh"

module erw_sched
  import erw_pkg::*;
#(
  parameter int unsigned NumCols  = MAX_COLS,
  parameter int unsigned NumWords = BANK_WORDS
) (
  input  logic              clk_i,
  input  logic              rst_ni,

  input  logic              dec_cmd_valid_i,
  output logic              dec_cmd_ready_o,
  input  dec_cmd_t          dec_cmd_i,
  output logic              dec_done_valid_o,
  output dec_done_t         dec_done_o,

  output logic              row_rd_valid_o,
  input  logic              row_rd_ready_i,
  output logic [CODE_W-1:0] row_rd_code_o,
  output logic [ROW_W-1:0]  row_rd_row_o,
  input  code_row_t         row_rd_data_i,

  output dec_issue_t        iss_o,
  output cnu_ctl_t          cnu_ctl_o,
  output dec_wb_t           wb_o,

  input  logic [LANES-1:0]  cnu_valid_i,
  input  logic [LANES-1:0]  cnu_sat_i,
  input  logic [LANES-1:0]  cnu_changed_i
);

  // ===========================================================================
  // Types
  // ===========================================================================

  localparam int NumTags = 2;

  typedef logic [NumWords-1:0] word_oh_t;
  typedef logic [LANES-1:0] lane_mask_t;
  typedef lane_mask_t [NumWords-1:0] col_mask_t;

  typedef enum logic [1:0] {
    FRONT_IDLE,
    FRONT_LOAD,
    FRONT_START,
    FRONT_RUN
  } front_e;

  // One issued group on its way to the write stage
  typedef struct packed {
    dec_issue_t iss;
    logic       tag;
    logic       last_iter;
    logic       check;
    logic       nc2;
  } stage_t;

  // Symbols of one column read by a group: lanes rot..7 of the first word and
  // lanes 0..rot-1 of the next word, wrapping at the column's last word
  function automatic col_mask_t read_mask(input logic [WORD_W-1:0] word,
                                          input logic [LANE_W-1:0] rot,
                                          input logic [WORD_W-1:0] last_word);
    col_mask_t mask;
    logic [WORD_W-1:0] pair;
    lane_mask_t hi;
    pair = (word == last_word) ? '0 : word + WORD_W'(1);
    hi = lane_mask_t'('1) << rot;
    for (int w = 0; w < int'(NumWords); w++) begin
      mask[w] = '0;
      if (word == WORD_W'(w)) mask[w] = mask[w] | hi;
      if (pair == WORD_W'(w)) mask[w] = mask[w] | ~hi;
    end
    return mask;
  endfunction

  function automatic word_oh_t word_decode(input logic [WORD_W-1:0] word);
    word_oh_t oh;
    for (int w = 0; w < int'(NumWords); w++) oh[w] = (word == WORD_W'(w));
    return oh;
  endfunction

  // ===========================================================================
  // Declarations
  // ===========================================================================

  front_e                  front_q;
  logic                    ready_en_q;
  logic                    cmd_fire;

  logic                    job_tag_q;
  logic                    job_ctx_q;
  logic [CODE_W-1:0]       job_code_q;
  logic                    job_q32_q;
  logic [ROW_W-1:0]        job_last_row_q;
  logic [WORD_W-1:0]       job_last_word_q;
  word_oh_t                job_last_oh_q;
  logic [MAX_COLS-1:0]     job_col_limit_q;
  logic                    job_nc2_q;
  logic [ITER_W-1:0]       job_cap_q;
  logic [OFFSET_W-1:0]     job_offset_q;
  logic                    job_qhold_q;
  logic                    last_q32_q;

  logic [ROW_W-1:0]        req_row_q;
  logic                    req_done_q;
  logic                    rsp_valid_q;
  logic [ROW_W-1:0]        rsp_row_q;
  logic                    row_fire;
  code_row_t [MAX_ROWS-1:0] rows_q;
  code_row_t               rsp_row;

  logic                    cand_valid_q;
  logic [ROW_W-1:0]        cand_layer_q;
  logic [WORD_W-1:0]       cand_index_q;
  logic [ITER_W-1:0]       cand_iter_q;
  logic                    cand_check_q;
  logic [GROUP_W-1:0]      cand_group_q;
  app_addr_t               cand_addr_q;
  word_oh_t [NumCols-1:0]  cand_word_oh_q;
  word_oh_t [NumCols-1:0]  cand_pair_oh_q;
  lane_mask_t [NumCols-1:0] cand_lane_hi_q;
  logic                    cand_last_group;
  logic                    cand_last_layer;
  logic                    cand_last_iter;
  logic                    cand_final;

  logic [ROW_W-1:0]        next_layer;
  code_row_t               start_row;
  logic                    load_start;
  app_addr_t               start_addr;
  word_oh_t [NumCols-1:0]  start_word_oh;
  word_oh_t [NumCols-1:0]  start_pair_oh;
  lane_mask_t [NumCols-1:0] start_lane_hi;
  app_addr_t               step_addr;
  word_oh_t [NumCols-1:0]  step_word_oh;
  word_oh_t [NumCols-1:0]  step_pair_oh;

  col_mask_t [NumCols-1:0] pend_q;
  col_mask_t [NumCols-1:0] cand_mask;
  col_mask_t [NumCols-1:0] clear_mask;
  logic                    hazard;
  logic                    pipe_busy;
  logic                    qhold;
  logic                    front_stop;
  logic                    fire;

  logic [DEC4_WB:0]        pipe_valid_q;
  stage_t [DEC4_WB:0]      pipe_q;
  stage_t                  issue;
  logic                    wb_tag;
  logic                    wb_last_iter;
  logic                    wb_check;
  logic [NumTags-1:0]      tag_in_flight;

  logic [NumTags-1:0]      acct_busy_q;
  logic [NumTags-1:0]      acct_stop_q;
  logic [NumTags-1:0]      acct_ok_q;
  logic [NumTags-1:0]      acct_sat_q;
  logic [NumTags-1:0]      acct_chg_q;
  logic [NumTags-1:0]      acct_ctx_q;
  logic [NumTags-1:0]      acct_et_dis_q;
  logic [NumTags-1:0][SLOT_W-1:0] acct_slot_q;
  logic [NumTags-1:0][ITER_W-1:0] acct_cap_q;
  logic [NumTags-1:0][ITER_W-1:0] acct_iter_q;
  logic                    wb_live;
  logic                    grp_sat;
  logic                    grp_chg;
  logic                    iter_sat;
  logic                    iter_chg;
  logic [NumTags-1:0]      done_ready;
  logic                    done_pick;

  // ===========================================================================
  // Job intake
  // ===========================================================================

  // Ready rises one cycle after reset and only while the tag that the next
  // job will use has reported its previous job.
  assign dec_cmd_ready_o = ready_en_q && (front_q == FRONT_IDLE) && !acct_busy_q[!job_tag_q];
  assign cmd_fire = dec_cmd_valid_i && dec_cmd_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_en_q  <= 1'b0;
      job_tag_q   <= 1'b0;
      job_qhold_q <= 1'b0;
      last_q32_q  <= 1'b0;
    end else begin
      ready_en_q <= 1'b1;
      if (cmd_fire) begin
        job_tag_q   <= !job_tag_q;
        job_qhold_q <= (dec_cmd_i.hdr.q32 != last_q32_q);
        last_q32_q  <= dec_cmd_i.hdr.q32;
      end else if (fire) begin
        job_qhold_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (cmd_fire) begin
      job_ctx_q       <= dec_cmd_i.ctx;
      job_code_q      <= dec_cmd_i.code;
      job_q32_q       <= dec_cmd_i.hdr.q32;
      job_last_row_q  <= dec_cmd_i.hdr.mb - ROW_W'(1);
      job_last_word_q <= WORD_W'((dec_cmd_i.hdr.z >> LANE_W) - Z_W'(1));
      job_last_oh_q   <= word_decode(WORD_W'((dec_cmd_i.hdr.z >> LANE_W) - Z_W'(1)));
      job_nc2_q       <= dec_cmd_i.nc2;
      job_cap_q       <= dec_cmd_i.cap;
      job_offset_q    <= dec_cmd_i.offset;
      for (int j = 0; j < MAX_COLS; j++) begin
        job_col_limit_q[j] <= (j < int'(NumCols)) && (6'(j) < dec_cmd_i.hdr.nb);
      end
    end
  end

  // ===========================================================================
  // Row load
  // ===========================================================================

  assign row_rd_valid_o = (front_q == FRONT_LOAD) && !req_done_q;
  assign row_rd_code_o  = job_code_q;
  assign row_rd_row_o   = req_row_q;
  assign row_fire       = row_rd_valid_o && row_rd_ready_i;

  always_comb begin
    rsp_row = row_rd_data_i;
    for (int j = 0; j < MAX_COLS; j++) begin
      rsp_row[j].present = row_rd_data_i[j].present && job_col_limit_q[j];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      front_q     <= FRONT_IDLE;
      req_row_q   <= '0;
      req_done_q  <= 1'b0;
      rsp_valid_q <= 1'b0;
      rsp_row_q   <= '0;
    end else begin
      rsp_valid_q <= row_fire;
      if (row_fire) begin
        rsp_row_q <= req_row_q;
        req_row_q <= req_row_q + ROW_W'(1);
        if (req_row_q == job_last_row_q) req_done_q <= 1'b1;
      end
      unique case (front_q)
        FRONT_IDLE: begin
          if (cmd_fire) begin
            front_q    <= FRONT_LOAD;
            req_row_q  <= '0;
            req_done_q <= 1'b0;
          end
        end
        FRONT_LOAD: begin
          if (rsp_valid_q && rsp_row_q == job_last_row_q) front_q <= FRONT_START;
        end
        FRONT_START: begin
          front_q <= FRONT_RUN;
        end
        FRONT_RUN: begin
          if (front_stop || (fire && cand_final)) front_q <= FRONT_IDLE;
        end
        default: front_q <= FRONT_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (rsp_valid_q) rows_q[rsp_row_q] <= rsp_row;
  end

  // ===========================================================================
  // Next group, formed a cycle ahead
  // ===========================================================================

  assign cand_last_group = (cand_index_q == job_last_word_q);
  assign cand_last_layer = (cand_layer_q == job_last_row_q);
  assign cand_last_iter  = cand_last_group && cand_last_layer;
  assign cand_final      = cand_last_iter && cand_check_q;

  assign load_start = (front_q == FRONT_START);
  assign next_layer = (load_start || cand_last_layer) ? '0 : cand_layer_q + ROW_W'(1);
  assign start_row  = rows_q[next_layer];

  // First group of a layer
  always_comb begin
    start_addr = '0;
    start_addr.last_word = job_last_word_q;
    start_word_oh = '0;
    start_pair_oh = '0;
    start_lane_hi = '0;
    for (int j = 0; j < int'(NumCols); j++) begin
      logic [WORD_W-1:0] word;
      word = start_row[j].shift[Z_W-1:LANE_W];
      start_addr.col_en[j] = start_row[j].present;
      start_addr.word[j]   = word;
      start_addr.rot[j]    = start_row[j].shift[LANE_W-1:0];
      start_addr.coef[j]   = start_row[j].coef;
      start_word_oh[j]     = word_decode(word);
      start_pair_oh[j]     = word_oh_t'(word_decode(word) << 1);
      if (word == job_last_word_q) start_pair_oh[j] = word_oh_t'(1);
      start_lane_hi[j] = lane_mask_t'('1) << start_row[j].shift[LANE_W-1:0];
    end
  end

  // Following group of the same layer: every word steps by one with wrap
  always_comb begin
    step_addr = cand_addr_q;
    step_word_oh = cand_word_oh_q;
    step_pair_oh = cand_pair_oh_q;
    for (int j = 0; j < int'(NumCols); j++) begin
      logic wrap;
      logic pair_wrap;
      wrap = |(cand_word_oh_q[j] & job_last_oh_q);
      pair_wrap = |(cand_pair_oh_q[j] & job_last_oh_q);
      step_addr.word[j] = wrap ? '0 : cand_addr_q.word[j] + WORD_W'(1);
      step_word_oh[j] = wrap ? word_oh_t'(1) : word_oh_t'(cand_word_oh_q[j] << 1);
      step_pair_oh[j] = pair_wrap ? word_oh_t'(1) : word_oh_t'(cand_pair_oh_q[j] << 1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_valid_q <= 1'b0;
    end else if (load_start) begin
      cand_valid_q <= 1'b1;
    end else if (front_stop || (fire && cand_final)) begin
      cand_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_start) begin
      cand_layer_q   <= '0;
      cand_index_q   <= '0;
      cand_iter_q    <= ITER_W'(1);
      cand_check_q   <= 1'b0;
      cand_group_q   <= '0;
      cand_addr_q    <= start_addr;
      cand_word_oh_q <= start_word_oh;
      cand_pair_oh_q <= start_pair_oh;
      cand_lane_hi_q <= start_lane_hi;
    end else if (fire && !cand_last_group) begin
      cand_index_q   <= cand_index_q + WORD_W'(1);
      cand_group_q   <= cand_group_q + GROUP_W'(1);
      cand_addr_q    <= step_addr;
      cand_word_oh_q <= step_word_oh;
      cand_pair_oh_q <= step_pair_oh;
    end else if (fire) begin
      cand_layer_q   <= next_layer;
      cand_index_q   <= '0;
      cand_group_q   <= cand_last_layer ? '0 : cand_group_q + GROUP_W'(1);
      cand_addr_q    <= start_addr;
      cand_word_oh_q <= start_word_oh;
      cand_pair_oh_q <= start_pair_oh;
      cand_lane_hi_q <= start_lane_hi;
      if (cand_last_layer) begin
        if (cand_iter_q == job_cap_q) cand_check_q <= 1'b1;
        else cand_iter_q <= cand_iter_q + ITER_W'(1);
      end
    end
  end

  // ===========================================================================
  // Scoreboard
  // ===========================================================================

  // One pending bit per symbol, set when its group issues and cleared so that
  // a group issuing DEC4_DEPTH cycles later passes. Groups of one layer pass
  // read disjoint symbols, so only older passes can hold a group back.
  always_comb begin
    hazard = 1'b0;
    for (int j = 0; j < int'(NumCols); j++) begin
      for (int w = 0; w < int'(NumWords); w++) begin
        cand_mask[j][w] = '0;
        if (cand_addr_q.col_en[j] && cand_word_oh_q[j][w]) begin
          cand_mask[j][w] = cand_mask[j][w] | cand_lane_hi_q[j];
        end
        if (cand_addr_q.col_en[j] && cand_pair_oh_q[j][w]) begin
          cand_mask[j][w] = cand_mask[j][w] | ~cand_lane_hi_q[j];
        end
        hazard = hazard | (|(pend_q[j][w] & cand_mask[j][w]));
      end
    end
  end

  always_comb begin
    for (int j = 0; j < int'(NumCols); j++) begin
      clear_mask[j] = '0;
      if (pipe_valid_q[DEC4_WB-1] && pipe_q[DEC4_WB-1].iss.addr.col_en[j]) begin
        clear_mask[j] = read_mask(
          pipe_q[DEC4_WB-1].iss.addr.word[j],
          pipe_q[DEC4_WB-1].iss.addr.rot[j],
          pipe_q[DEC4_WB-1].iss.addr.last_word
        );
      end
    end
  end

  // A set never meets a clear of the same bit, because the set needs the
  // bit free.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_q <= '0;
    end else begin
      for (int j = 0; j < int'(NumCols); j++) begin
        pend_q[j] <= (pend_q[j] & ~clear_mask[j]) | (fire ? cand_mask[j] : '0);
      end
    end
  end

  // ===========================================================================
  // Issue
  // ===========================================================================

  // A job whose q differs from the previous job's waits for an empty pipe,
  // because the datapaths differ in depth and share the C2V store.
  assign pipe_busy  = |pipe_valid_q[DEC4_WB-1:0];
  assign qhold      = job_qhold_q && pipe_busy;
  assign front_stop = (front_q == FRONT_RUN) && acct_stop_q[job_tag_q];
  assign fire       = cand_valid_q && !front_stop && !qhold && !hazard;

  always_comb begin
    issue                = '0;
    issue.iss.valid      = 1'b1;
    issue.iss.ctx        = job_ctx_q;
    issue.iss.q32        = job_q32_q;
    issue.iss.addr       = cand_addr_q;
    issue.iss.group      = cand_group_q;
    issue.iss.first_iter = (cand_iter_q == ITER_W'(1)) && !cand_check_q;
    issue.iss.offset     = job_offset_q;
    issue.tag            = job_tag_q;
    issue.last_iter      = cand_last_iter;
    issue.check          = cand_check_q;
    issue.nc2            = job_nc2_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pipe_valid_q <= '0;
    end else begin
      pipe_valid_q <= {pipe_valid_q[DEC4_WB-1:0], fire};
    end
  end

  always_ff @(posedge clk_i) begin
    pipe_q[0] <= issue;
    for (int s = 1; s <= DEC4_WB; s++) pipe_q[s] <= pipe_q[s-1];
  end

  always_comb begin
    iss_o       = pipe_q[0].iss;
    iss_o.valid = pipe_valid_q[0];
  end

  assign cnu_ctl_o.valid  = pipe_valid_q[APP_RD_LAT];
  assign cnu_ctl_o.col_en = pipe_q[APP_RD_LAT].iss.addr.col_en;
  assign cnu_ctl_o.nc2    = pipe_q[APP_RD_LAT].nc2;
  assign cnu_ctl_o.offset = pipe_q[APP_RD_LAT].iss.offset;

  assign wb_tag       = pipe_q[DEC4_WB].tag;
  assign wb_last_iter = pipe_q[DEC4_WB].last_iter;
  assign wb_check     = pipe_q[DEC4_WB].check;
  assign wb_live      = pipe_valid_q[DEC4_WB] && !acct_stop_q[wb_tag];

  // Writes of the check-only pass and of groups issued after the stop are
  // dropped here, their scoreboard bits having cleared a cycle earlier.
  assign wb_o.valid = wb_live && !wb_check;
  assign wb_o.ctx   = pipe_q[DEC4_WB].iss.ctx;
  assign wb_o.q32   = pipe_q[DEC4_WB].iss.q32;
  assign wb_o.beat  = pipe_q[DEC4_WB].iss.beat;
  assign wb_o.addr  = pipe_q[DEC4_WB].iss.addr;
  assign wb_o.group = pipe_q[DEC4_WB].iss.group;

  // ===========================================================================
  // Termination
  // ===========================================================================

  assign grp_sat  = &cnu_sat_i;
  assign grp_chg  = |cnu_changed_i;
  assign iter_sat = acct_sat_q[wb_tag] && grp_sat;
  assign iter_chg = acct_chg_q[wb_tag] || grp_chg;

  always_comb begin
    for (int t = 0; t < NumTags; t++) begin
      tag_in_flight[t] = 1'b0;
      for (int s = 0; s < DEC4_WB; s++) begin
        tag_in_flight[t] = tag_in_flight[t] || (pipe_valid_q[s] && pipe_q[s].tag == 1'(t));
      end
      done_ready[t] = acct_busy_q[t] && acct_stop_q[t] && !tag_in_flight[t];
    end
  end

  // The older job reports first
  assign done_pick = done_ready[!job_tag_q] ? !job_tag_q : job_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acct_busy_q      <= '0;
      acct_stop_q      <= '0;
      acct_ok_q        <= '0;
      acct_sat_q       <= '0;
      acct_chg_q       <= '0;
      acct_iter_q      <= '0;
      dec_done_valid_o <= 1'b0;
      dec_done_o       <= '0;
    end else begin
      dec_done_valid_o <= 1'b0;

      // Iteration flags at the write stage
      if (wb_live) begin
        acct_sat_q[wb_tag] <= iter_sat;
        acct_chg_q[wb_tag] <= iter_chg;
        if (wb_last_iter) begin
          acct_sat_q[wb_tag] <= 1'b1;
          acct_chg_q[wb_tag] <= 1'b0;
          if (wb_check) begin
            acct_stop_q[wb_tag] <= 1'b1;
            acct_ok_q[wb_tag]   <= iter_sat;
          end else if (!acct_et_dis_q[wb_tag] && iter_sat && !iter_chg) begin
            acct_stop_q[wb_tag] <= 1'b1;
            acct_ok_q[wb_tag]   <= 1'b1;
          end else if (acct_iter_q[wb_tag] == acct_cap_q[wb_tag]) begin
            acct_stop_q[wb_tag] <= !iter_chg;
            acct_ok_q[wb_tag]   <= iter_sat;
          end else begin
            acct_iter_q[wb_tag] <= acct_iter_q[wb_tag] + ITER_W'(1);
          end
        end
      end

      // Completion after the last write of the job, squashed ones included
      if (done_ready[done_pick]) begin
        acct_busy_q[done_pick] <= 1'b0;
        dec_done_valid_o       <= 1'b1;
        dec_done_o.ctx         <= acct_ctx_q[done_pick];
        dec_done_o.slot        <= acct_slot_q[done_pick];
        dec_done_o.iters       <= acct_iter_q[done_pick];
        dec_done_o.ok          <= acct_ok_q[done_pick];
      end

      // New job on the other tag
      if (cmd_fire) begin
        acct_busy_q[!job_tag_q] <= 1'b1;
        acct_stop_q[!job_tag_q] <= 1'b0;
        acct_ok_q[!job_tag_q]   <= 1'b0;
        acct_sat_q[!job_tag_q]  <= 1'b1;
        acct_chg_q[!job_tag_q]  <= 1'b0;
        acct_iter_q[!job_tag_q] <= ITER_W'(1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (cmd_fire) begin
      acct_ctx_q[!job_tag_q]    <= dec_cmd_i.ctx;
      acct_slot_q[!job_tag_q]   <= dec_cmd_i.slot;
      acct_cap_q[!job_tag_q]    <= dec_cmd_i.cap;
      acct_et_dis_q[!job_tag_q] <= dec_cmd_i.et_disable;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic cmd_legal;

  assign cmd_legal = (dec_cmd_i.cap != '0) && (dec_cmd_i.hdr.mb != '0)
                  && (dec_cmd_i.hdr.mb <= ROW_W'(MAX_ROWS)) && (dec_cmd_i.hdr.z != '0)
                  && (dec_cmd_i.hdr.z[LANE_W-1:0] == '0) && (dec_cmd_i.hdr.z <= Z_W'(MAX_Z));
`endif

  `ERW_ASSERT_HANDSHAKE(a_row_rd_code, row_rd_valid_o, row_rd_ready_i, row_rd_code_o)
  `ERW_ASSERT_HANDSHAKE(a_row_rd_row, row_rd_valid_o, row_rd_ready_i, row_rd_row_o)
  `ERW_ASSERT(a_cmd_legal, cmd_fire |-> cmd_legal)
  `ERW_ASSERT(a_fire_clean, fire |-> !hazard)
  `ERW_ASSERT(a_cnu_in_step, cnu_valid_i == {LANES{pipe_valid_q[DEC4_WB]}})
  `ERW_ASSERT(a_done_retired, dec_done_valid_o |-> !wb_o.valid || wb_o.ctx != dec_done_o.ctx)
  `ERW_ASSERT_KNOWN(a_iss_known, iss_o.valid, iss_o)
  `ERW_ASSERT_KNOWN(a_wb_known, wb_o.valid, wb_o)

  // Scoreboard invariants. The pending bits are exactly the reads of the
  // groups ahead of their write stage, and no two groups up to and including
  // the write stage share a symbol, which is the interlock property itself.
  // The interlock proof also takes them as induction lemmas.
`ifndef SYNTHESIS
  `define ERW_SCHED_INVARIANTS
`elsif FORMAL
  `define ERW_SCHED_INVARIANTS
`endif

`ifdef ERW_SCHED_INVARIANTS
  col_mask_t [DEC4_WB:0][NumCols-1:0]   flight_mask;
  col_mask_t [NumCols-1:0]              flight_union;
  col_mask_t [NumCols-1:0]              pend_expect;
  logic                                 flight_overlap;
  logic                                 flight_legal;
  logic                                 cand_consistent;
  logic                                 rows_legal;

  always_comb begin
    pend_expect    = '0;
    flight_overlap = 1'b0;
    flight_legal   = 1'b1;
    for (int s = 0; s <= DEC4_WB; s++) begin
      if (pipe_valid_q[s]) begin
        flight_legal = flight_legal && (pipe_q[s].iss.addr.last_word < WORD_W'(NumWords));
        for (int j = 0; j < int'(NumCols); j++) begin
          if (pipe_q[s].iss.addr.col_en[j]) begin
            flight_legal = flight_legal
                        && (pipe_q[s].iss.addr.word[j] <= pipe_q[s].iss.addr.last_word);
          end
        end
      end
    end
    // The write stage still counts as in flight for a read
    flight_union = '0;
    for (int s = 0; s <= DEC4_WB; s++) begin
      for (int j = 0; j < int'(NumCols); j++) begin
        flight_mask[s][j] = '0;
        if (pipe_valid_q[s] && pipe_q[s].iss.addr.col_en[j]) begin
          flight_mask[s][j] = read_mask(pipe_q[s].iss.addr.word[j], pipe_q[s].iss.addr.rot[j],
                                        pipe_q[s].iss.addr.last_word);
        end
        flight_overlap  = flight_overlap || (|(flight_union[j] & flight_mask[s][j]));
        flight_union[j] = flight_union[j] | flight_mask[s][j];
        if (s < DEC4_WB) pend_expect[j] = pend_expect[j] | flight_mask[s][j];
      end
    end
    cand_consistent = (job_last_word_q < WORD_W'(NumWords))
                   && (job_last_oh_q == word_decode(job_last_word_q))
                   && (cand_addr_q.last_word == job_last_word_q)
                   && (job_last_row_q < ROW_W'(MAX_ROWS))
                   && (cand_layer_q <= job_last_row_q);
    rows_legal = 1'b1;
    for (int l = 0; l < MAX_ROWS; l++) begin
      for (int j = 0; j < int'(NumCols); j++) begin
        if (ROW_W'(l) <= job_last_row_q && rows_q[l][j].present) begin
          rows_legal = rows_legal && (rows_q[l][j].shift[Z_W-1:LANE_W] <= job_last_word_q);
        end
      end
    end
    for (int j = 0; j < int'(NumCols); j++) begin
      logic [WORD_W-1:0] pair;
      lane_mask_t lane_hi;
      lane_hi = lane_mask_t'('1) << cand_addr_q.rot[j];
      pair = (cand_addr_q.word[j] == job_last_word_q) ? '0 : cand_addr_q.word[j] + WORD_W'(1);
      if (cand_addr_q.col_en[j]) begin
        cand_consistent = cand_consistent && (cand_addr_q.word[j] <= job_last_word_q);
        cand_consistent = cand_consistent
                       && (cand_word_oh_q[j] == word_decode(cand_addr_q.word[j]));
        cand_consistent = cand_consistent && (cand_pair_oh_q[j] == word_decode(pair));
        cand_consistent = cand_consistent && (cand_lane_hi_q[j] == lane_hi);
      end
    end
  end

`ifdef FORMAL
  a_pend_exact :
  assert property (@(posedge clk_i) !rst_ni || pend_q == pend_expect);
  a_flight_disjoint :
  assert property (@(posedge clk_i) !rst_ni || !flight_overlap);
  a_flight_legal :
  assert property (@(posedge clk_i) !rst_ni || flight_legal);
  a_cand_consistent :
  assert property (@(posedge clk_i) !rst_ni || !cand_valid_q || cand_consistent);
  a_rows_legal :
  assert property (@(posedge clk_i) !rst_ni || front_q != FRONT_RUN || rows_legal);
  a_cand_run :
  assert property (@(posedge clk_i) !rst_ni || !cand_valid_q || front_q == FRONT_RUN);
`else
  `ERW_ASSERT(a_pend_exact, pend_q == pend_expect)
  `ERW_ASSERT(a_flight_disjoint, !flight_overlap)
  `ERW_ASSERT(a_flight_legal, flight_legal)
  `ERW_ASSERT(a_cand_consistent, cand_valid_q |-> cand_consistent)
  `ERW_ASSERT(a_rows_legal, (front_q == FRONT_RUN) |-> rows_legal)
  `ERW_ASSERT(a_cand_run, cand_valid_q |-> (front_q == FRONT_RUN))
`endif
  `undef ERW_SCHED_INVARIANTS
`endif

endmodule
