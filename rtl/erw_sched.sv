// =============================================================================
// erw_sched.sv : layered schedule and hazard scoreboard
// =============================================================================

`include "erw_assert.svh"

module erw_sched
  import erw_pkg::*;
#(
  parameter int unsigned NumCols  = MAX_COLS,
  parameter int unsigned NumWords = BANK_WORDS
) (
  input logic clk_i,
  input logic arst_ni,

  input  logic      dec_cmd_valid_i,
  output logic      dec_cmd_ready_o,
  input  dec_cmd_t  dec_cmd_i,
  output logic      dec_done_valid_o,
  output dec_done_t dec_done_o,

  output logic                   row_rd_valid_o,
  input  logic                   row_rd_ready_i,
  output logic      [CODE_W-1:0] row_rd_code_o,
  output logic      [ ROW_W-1:0] row_rd_row_o,
  input  code_row_t              row_rd_data_i,

  output dec_issue_t iss_o,
  output cnu_ctl_t   cnu_ctl_o,
  output cnu32_ctl_t cnu32_ctl_o,
  output dec_wb_t    wb_o,

  input logic [LANES-1:0] cnu_valid_i,
  input logic [LANES-1:0] cnu_sat_i,
  input logic [LANES-1:0] cnu_changed_i,
  input logic [LANES-1:0] cnu32_valid_i,
  input logic [LANES-1:0] cnu32_sat_i,
  input logic [LANES-1:0] cnu32_changed_i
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
  // Types
  // ===========================================================================

  localparam int NumTags = 2;

  // The pipe is as long as the deeper datapath. A GF(4) group leaves it at
  // DEC4_WB, a GF(32) beat at Wb32, and the minimum build folds Wb32 onto
  // DEC4_WB so that no GF(32) stage is built.
  localparam int Wb32 = HAS_GF32 ? DEC32_WB : DEC4_WB;
  localparam int Rd32 = HAS_GF32 ? APP_RD_LAT32 : APP_RD_LAT;
  localparam int PipeLast = Wb32;
  localparam int AddrLast = DEC4_WB;

  // Cycles from the write stage of a group until its flags reach the write
  // squash. The flag registers take one and feed the stop of the next write
  // select.
  localparam int FlagLag = 1;

  typedef logic [NumWords-1:0] word_oh_t;
  typedef logic [LANES-1:0] lane_mask_t;
  typedef lane_mask_t [NumWords-1:0] col_mask_t;

  typedef enum logic [1:0] {
    FRONT_IDLE,
    FRONT_LOAD,
    FRONT_START,
    FRONT_RUN
  } front_e;

  // One issued group or GF(32) beat on its way to the write stage. Its
  // addresses travel beside it up to stage AddrLast.
  typedef struct packed {
    logic                ctx;
    logic                q32;
    logic [BEAT_W-1:0]   beat;
    logic [GROUP_W-1:0]  group;
    logic                first_iter;
    logic [OFFSET_W-1:0] offset;
    logic                tag;
    logic                last_iter;
    logic                check;
    logic                nc2;
    logic                slot;
  } stage_t;

  // Symbols of one column read by a group: lanes rot..7 of the first word and
  // lanes 0..rot-1 of the next word, wrapping at the column's last word
  function automatic col_mask_t read_mask(input logic [WORD_W-1:0] word,
                                          input logic [LANE_W-1:0] rot,
                                          input logic [WORD_W-1:0] last_word);
    col_mask_t               mask;
    logic       [WORD_W-1:0] pair;
    lane_mask_t              hi;
    pair = (word == last_word) ? '0 : word + WORD_W'(1);
    hi   = lane_mask_t'('1) << rot;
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

  front_e                    front_q;
  logic                      ready_q;
  logic                      ready_d;
  logic                      front_idle_d;
  logic                      row_rd_valid_q;
  logic                      row_rd_valid_d;
  logic                      cmd_fire;

  logic                      job_tag_q;
  logic                      job_ctx_q;
  logic       [  CODE_W-1:0] job_code_q;
  logic                      job_q32_q;
  logic       [   ROW_W-1:0] job_last_row_q;
  logic       [  WORD_W-1:0] job_last_word_q;
  word_oh_t                  job_last_oh_q;
  logic       [MAX_COLS-1:0] job_col_limit_q;
  logic                      job_nc2_q;
  logic       [  ITER_W-1:0] job_cap_q;
  logic       [OFFSET_W-1:0] job_offset_q;
  logic                      job_qhold_q;
  logic                      last_q32_q;

  logic       [   ROW_W-1:0] req_row_q;
  logic                      req_done_q;
  logic                      rsp_valid_q;
  logic       [   ROW_W-1:0] rsp_row_q;
  logic                      row_fire;
  code_row_t  [MAX_ROWS-1:0] rows_q;
  code_row_t                 rsp_row;

  logic                      cand_valid_q;
  logic       [   ROW_W-1:0] cand_layer_q;
  logic       [  WORD_W-1:0] cand_index_q;
  logic       [  ITER_W-1:0] cand_iter_q;
  logic                      cand_check_q;
  logic       [ GROUP_W-1:0] cand_group_q;
  app_addr_t                 cand_addr_q;
  word_oh_t   [ NumCols-1:0] cand_word_oh_q;
  word_oh_t   [ NumCols-1:0] cand_pair_oh_q;
  lane_mask_t [ NumCols-1:0] cand_lane_hi_q;
  logic                      cand_last_group;
  logic                      cand_last_layer;
  logic                      cand_last_iter;
  logic                      cand_final;

  logic       [   ROW_W-1:0] next_layer;
  code_row_t                 start_row;
  logic                      load_start;
  app_addr_t                 start_addr;
  word_oh_t   [ NumCols-1:0] start_word_oh;
  word_oh_t   [ NumCols-1:0] start_pair_oh;
  lane_mask_t [ NumCols-1:0] start_lane_hi;
  app_addr_t                 step_addr;
  word_oh_t   [ NumCols-1:0] step_word_oh;
  word_oh_t   [ NumCols-1:0] step_pair_oh;

  col_mask_t  [ NumCols-1:0] pend_q;
  col_mask_t  [ NumCols-1:0] cand_mask;
  col_mask_t  [ NumCols-1:0] clear_mask;
  logic                      hazard;
  logic                      pipe_busy;
  logic                      qhold;
  logic                      front_stop;
  logic                      fire;

  logic       [  PipeLast:0] pipe_valid_q;
  stage_t     [  PipeLast:0] pipe_q;
  app_addr_t  [  AddrLast:0] pipe_addr_q;
  logic       [  PipeLast:0] pipe_q32;
  logic       [  PipeLast:0] pipe_live;
  logic                      slot_q;
  stage_t                    issue;
  app_addr_t                 issue_addr;
  logic                      issue_valid;
  logic                      follow;
  stage_t                    follow_stage;
  app_addr_t                 clear32_addr;
  app_addr_t                 wb32_addr;
  logic                      wb4_next;
  logic                      wb32_next;
  stage_t                    wb_next;
  app_addr_t                 wb_next_addr;
  logic                      wb4_sel_q;
  logic                      wb32_sel_q;
  logic                      wb_stop_q;
  logic                      wb_valid_q;
  stage_t                    wb_stage_q;
  app_addr_t                 wb_addr_q;
  logic                      wb_group_end;
  logic                      wb_tag;
  logic                      wb_last_iter;
  logic                      wb_check;
  logic       [ NumTags-1:0] pipe_tag_busy;

  logic                      wb_live;
  logic                      bubble;
  logic       [ NumTags-1:0] term_ruled;
  logic       [ NumTags-1:0] term_stop;
  logic       [ NumTags-1:0] term_stop_next;
  logic       [ NumTags-1:0] term_mute;
  logic       [ NumTags-1:0] term_mute_next;
  logic       [ NumTags-1:0] term_restart;
  logic       [ NumTags-1:0] term_busy;
  logic       [ NumTags-1:0] term_release;
  logic                      restart;
  logic                      wb_drop_next;

  // ===========================================================================
  // Job intake
  // ===========================================================================

  // Ready rises one cycle after reset and only while the front is idle and
  // the tag that the next job will use has reported its previous job. It is
  // formed from the next state of both and leaves from a flop.
  assign front_idle_d = (front_q == FRONT_IDLE && !cmd_fire)
                     || (front_q == FRONT_RUN && (front_stop || (fire && cand_final)));
  assign ready_d = !cmd_fire && front_idle_d
                && !(term_busy[!job_tag_q] && !term_release[!job_tag_q]);

  assign dec_cmd_ready_o = ready_q;
  assign cmd_fire = dec_cmd_valid_i && dec_cmd_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q     <= 1'b0;
      job_tag_q   <= 1'b0;
      job_qhold_q <= 1'b0;
      last_q32_q  <= 1'b0;
    end else begin
      ready_q <= ready_d;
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

  // The request is formed from the next front state and request count
  always_comb begin
    logic load_next;
    logic done_next;
    load_next = (front_q == FRONT_IDLE && cmd_fire) || (front_q == FRONT_LOAD
              && !(rsp_valid_q && rsp_row_q == job_last_row_q));
    done_next = req_done_q || (row_fire && req_row_q == job_last_row_q);
    if (front_q == FRONT_IDLE && cmd_fire) done_next = 1'b0;
    row_rd_valid_d = load_next && !done_next;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_rd_valid_q <= 1'b0;
    end else begin
      row_rd_valid_q <= row_rd_valid_d;
    end
  end

  assign row_rd_valid_o = row_rd_valid_q;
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
  assign cand_last_iter = cand_last_group && cand_last_layer;
  assign cand_final = cand_last_iter && cand_check_q;

  assign load_start = (front_q == FRONT_START);
  assign next_layer = (load_start || restart || cand_last_layer) ? '0 : cand_layer_q + ROW_W'(1);

  // An and-or select over the loaded rows keeps the read inside the array for
  // every value of the 3-bit layer.
  always_comb begin
    start_row = '0;
    for (int l = 0; l < MAX_ROWS; l++) begin
      start_row = start_row | ((next_layer == ROW_W'(l)) ? rows_q[l] : '0);
    end
  end

  // First group of a layer
  always_comb begin
    start_addr           = '0;
    start_addr.last_word = job_last_word_q;
    start_word_oh        = '0;
    start_pair_oh        = '0;
    start_lane_hi        = '0;
    for (int j = 0; j < int'(NumCols); j++) begin
      logic [WORD_W-1:0] word;
      word                 = start_row[j].shift[Z_W-1:LANE_W];
      start_addr.col_en[j] = start_row[j].present;
      start_addr.word[j]   = word;
      start_addr.rot[j]    = start_row[j].shift[LANE_W-1:0];
      start_addr.coef[j]   = start_row[j].coef;
      start_word_oh[j]     = word_decode(word);
      start_pair_oh[j]     = word_oh_t'(word_decode(word) << 1);
      if (word == job_last_word_q) start_pair_oh[j] = word_oh_t'(1);
      if (!start_row[j].present) begin
        start_word_oh[j] = '0;
        start_pair_oh[j] = '0;
      end
      start_lane_hi[j] = lane_mask_t'('1) << start_row[j].shift[LANE_W-1:0];
    end
  end

  // Following group of the same layer: every word steps by one with wrap
  always_comb begin
    step_addr    = cand_addr_q;
    step_word_oh = cand_word_oh_q;
    step_pair_oh = cand_pair_oh_q;
    for (int j = 0; j < int'(NumCols); j++) begin
      logic wrap;
      logic pair_wrap;
      wrap              = |(cand_word_oh_q[j] & job_last_oh_q);
      pair_wrap         = |(cand_pair_oh_q[j] & job_last_oh_q);
      step_addr.word[j] = wrap ? '0 : cand_addr_q.word[j] + WORD_W'(1);
      step_word_oh[j]   = wrap ? word_oh_t'(1) : word_oh_t'(cand_word_oh_q[j] << 1);
      step_pair_oh[j]   = pair_wrap ? word_oh_t'(1) : word_oh_t'(cand_pair_oh_q[j] << 1);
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

  // A rule stop with a changed decision restarts the front at the first
  // group in the check-only pass. The iteration count is no longer read.
  always_ff @(posedge clk_i) begin
    if (load_start || restart) begin
      cand_layer_q   <= '0;
      cand_index_q   <= '0;
      cand_check_q   <= restart;
      cand_group_q   <= '0;
      cand_addr_q    <= start_addr;
      cand_word_oh_q <= start_word_oh;
      cand_pair_oh_q <= start_pair_oh;
      cand_lane_hi_q <= start_lane_hi;
      if (load_start) cand_iter_q <= ITER_W'(1);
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
  // read disjoint symbols, so only older passes can hold a group back. The
  // word one-hots of an absent column are zero, which keeps the column
  // enables off the hazard path. A group of the check-only pass writes
  // nothing, so it sets no bits and clears none, and waits only for the
  // writes of the last iteration.
  always_comb begin
    hazard = 1'b0;
    for (int j = 0; j < int'(NumCols); j++) begin
      for (int w = 0; w < int'(NumWords); w++) begin
        cand_mask[j][w] = '0;
        if (cand_word_oh_q[j][w]) begin
          cand_mask[j][w] = cand_mask[j][w] | cand_lane_hi_q[j];
        end
        if (cand_pair_oh_q[j][w]) begin
          cand_mask[j][w] = cand_mask[j][w] | ~cand_lane_hi_q[j];
        end
        hazard = hazard | (|(pend_q[j][w] & cand_mask[j][w]));
      end
    end
  end

  // A GF(32) group holds its bits from beat 0 until beat 0 reaches the stage
  // before its write. Its later beats read and write their columns the same
  // number of cycles later, so no beat of a following group can overtake one.
  // The clear is selected a cycle early and registered with its column
  // enables already gated, so the pending bits are cleared from flops.
  app_addr_t                clear_next;
  app_addr_t                clear_addr_q;
  logic      [MAX_COLS-1:0] clear_en_q;

  always_comb begin
    clear_next = pipe_addr_q[DEC4_WB-2];
    if (!pipe_valid_q[DEC4_WB-2] || pipe_q32[DEC4_WB-2] || pipe_q[DEC4_WB-2].check) begin
      clear_next.col_en = '0;
    end
    if (pipe_valid_q[Wb32-2] && pipe_q32[Wb32-2] && pipe_q[Wb32-2].beat == '0) begin
      clear_next = clear32_addr;
      if (pipe_q[Wb32-2].check) clear_next.col_en = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_en_q <= '0;
    end else begin
      clear_en_q <= clear_next.col_en;
    end
  end

  always_ff @(posedge clk_i) begin
    clear_addr_q <= clear_next;
  end

  always_comb begin
    for (int j = 0; j < int'(NumCols); j++) begin
      clear_mask[j] = '0;
      if (clear_en_q[j]) begin
        clear_mask[j] =
          read_mask(clear_addr_q.word[j], clear_addr_q.rot[j], clear_addr_q.last_word);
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
        pend_q[j] <= (pend_q[j] & ~clear_mask[j]) | ((fire && !cand_check_q) ? cand_mask[j] : '0);
      end
    end
  end

  // ===========================================================================
  // Issue
  // ===========================================================================

  // Stages ahead of their own write, by the depth of the entry's datapath
  always_comb begin
    for (int s = 0; s <= PipeLast; s++) begin
      pipe_q32[s]  = HAS_GF32 && pipe_q[s].q32;
      pipe_live[s] = pipe_valid_q[s] && (pipe_q32[s] ? (s < Wb32) : (s < DEC4_WB));
    end
  end

  // Beats 1 to 3 of a GF(32) group follow beat 0 in the next cycles whatever
  // the scoreboard, the stop or a new job say, so no group is ever split.
  assign follow = pipe_valid_q[0] && pipe_q32[0] && (pipe_q[0].beat != BEAT_W'(BEATS32 - 1));

  always_comb begin
    follow_stage      = pipe_q[0];
    follow_stage.beat = pipe_q[0].beat + BEAT_W'(1);
  end

  // The iteration flags are counted FlagLag cycles after the write stage,
  // so the first group of an iteration issues at least FlagLag + 1 cycles
  // after the last group of the previous one. Its writes then always see the
  // stop. The rules are decided a cycle later, so a job with a rule on waits
  // one cycle more, except before the check-only pass, which writes nothing.
  always_comb begin
    bubble = 1'b0;
    for (int s = 0; s <= FlagLag; s++) begin
      if (s < FlagLag || (term_ruled[job_tag_q] && !cand_check_q)) begin
        bubble = bubble || (pipe_valid_q[s] && pipe_q[s].last_iter
               && (!pipe_q32[s] || pipe_q[s].beat == BEAT_W'(BEATS32 - 1)));
      end
    end
  end

  // A job whose q differs from the previous job's waits until every write of
  // that job has retired, because the datapaths differ in depth.
  assign pipe_busy = |pipe_live;
  assign qhold = job_qhold_q && pipe_busy;
  assign front_stop = (front_q == FRONT_RUN) && term_stop[job_tag_q];
  assign restart = (front_q == FRONT_RUN) && term_restart[job_tag_q];
  assign fire = cand_valid_q && !front_stop && !restart && !qhold && !hazard && !follow && !bubble;
  assign issue_valid = fire || follow;

  always_comb begin
    issue            = '0;
    issue.ctx        = job_ctx_q;
    issue.q32        = job_q32_q;
    issue.group      = cand_group_q;
    issue.first_iter = (cand_iter_q == ITER_W'(1)) && !cand_check_q;
    issue.offset     = job_offset_q;
    issue.tag        = job_tag_q;
    issue.last_iter  = cand_last_iter;
    issue.check      = cand_check_q;
    issue.nc2        = job_nc2_q;
    issue.slot       = slot_q;
    issue_addr       = cand_addr_q;
    if (follow) begin
      issue      = follow_stage;
      issue_addr = pipe_addr_q[0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pipe_valid_q <= '0;
      slot_q       <= 1'b0;
    end else begin
      pipe_valid_q <= {pipe_valid_q[PipeLast-1:0], issue_valid};
      if (fire && job_q32_q) slot_q <= !slot_q;
    end
  end

  always_ff @(posedge clk_i) begin
    pipe_q[0]      <= issue;
    pipe_addr_q[0] <= issue_addr;
    for (int s = 1; s <= PipeLast; s++) pipe_q[s] <= pipe_q[s-1];
    for (int s = 1; s <= AddrLast; s++) pipe_addr_q[s] <= pipe_addr_q[s-1];
  end

  always_comb begin
    iss_o.valid      = pipe_valid_q[0];
    iss_o.ctx        = pipe_q[0].ctx;
    iss_o.q32        = pipe_q[0].q32;
    iss_o.beat       = pipe_q[0].beat;
    iss_o.addr       = pipe_addr_q[0];
    iss_o.group      = pipe_q[0].group;
    iss_o.first_iter = pipe_q[0].first_iter;
    iss_o.offset     = pipe_q[0].offset;
  end

  // ===========================================================================
  // GF(32) group addresses
  // ===========================================================================

  // Past stage AddrLast a GF(32) group keeps one copy of its addresses, taken
  // as its beat 0 leaves that stage, in the slot that alternates by group.
  // Groups issue at least four cycles apart, so beat 0 of the group after
  // next arrives no earlier than the cycle in which beat 0 of this group
  // enters the write stage. The write stage holds the addresses of beat 0
  // for the later beats.
  if (HAS_GF32) begin : g_group_addr
    app_addr_t [1:0] group_addr_q;
    logic            fill;

    assign fill = pipe_valid_q[AddrLast] && pipe_q32[AddrLast] && pipe_q[AddrLast].beat == '0;

    always_ff @(posedge clk_i) begin
      if (fill) group_addr_q[pipe_q[AddrLast].slot] <= pipe_addr_q[AddrLast];
    end

    assign clear32_addr = group_addr_q[pipe_q[Wb32-2].slot];
    assign wb32_addr = (pipe_q[Wb32-1].beat == '0) ? group_addr_q[pipe_q[Wb32-1].slot] : wb_addr_q;
  end else begin : g_no_group_addr
    assign clear32_addr = '0;
    assign wb32_addr    = '0;
  end

  // ===========================================================================
  // CNU control
  // ===========================================================================

  erw_sched_cnu u_cnu (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .rd4_valid_i  (pipe_valid_q[APP_RD_LAT-1] && !pipe_q32[APP_RD_LAT-1]),
    .rd4_col_en_i (pipe_addr_q[APP_RD_LAT-1].col_en),
    .rd4_nc2_i    (pipe_q[APP_RD_LAT-1].nc2),
    .rd4_offset_i (pipe_q[APP_RD_LAT-1].offset),
    .rd32_valid_i (pipe_valid_q[Rd32-1] && pipe_q32[Rd32-1]),
    .rd32_beat_i  (pipe_q[Rd32-1].beat),
    .rd32_addr_i  (pipe_addr_q[Rd32-1]),
    .rd32_nc2_i   (pipe_q[Rd32-1].nc2),
    .rd32_offset_i(pipe_q[Rd32-1].offset),
    .cnu_ctl_o    (cnu_ctl_o),
    .cnu32_ctl_o  (cnu32_ctl_o)
  );

  // ===========================================================================
  // Write stage
  // ===========================================================================

  // The write stage is selected a cycle early and registered, so the write
  // port and the APP enables behind it start at flops. Its stop bit is the
  // next value of the tag's stop, or of its mute for a group outside the
  // check-only pass.
  assign wb4_next = pipe_valid_q[DEC4_WB-1] && !pipe_q32[DEC4_WB-1];
  assign wb32_next = pipe_valid_q[Wb32-1] && pipe_q32[Wb32-1];
  assign wb_next = wb32_next ? pipe_q[Wb32-1] : pipe_q[DEC4_WB-1];
  assign wb_next_addr = wb32_next ? wb32_addr : pipe_addr_q[DEC4_WB-1];
  assign wb_drop_next = term_stop_next[wb_next.tag] || (term_mute_next[wb_next.tag] && !wb_next.check);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb4_sel_q  <= 1'b0;
      wb32_sel_q <= 1'b0;
      wb_valid_q <= 1'b0;
    end else begin
      wb4_sel_q  <= wb4_next;
      wb32_sel_q <= wb32_next;
      wb_valid_q <= (wb4_next || wb32_next) && !wb_drop_next && !wb_next.check;
    end
  end

  always_ff @(posedge clk_i) begin
    wb_stage_q <= wb_next;
    wb_addr_q  <= wb_next_addr;
    wb_stop_q  <= wb_drop_next;
  end

  assign wb_tag       = wb_stage_q.tag;
  assign wb_last_iter = wb_stage_q.last_iter;
  assign wb_check     = wb_stage_q.check;
  assign wb_live      = (wb4_sel_q || wb32_sel_q) && !wb_stop_q;

  // The flags of a GF(32) check come with its last beat
  assign wb_group_end = wb_live && (!wb32_sel_q || wb_stage_q.beat == BEAT_W'(BEATS32 - 1));

  // Writes of the check-only pass, which holds no scoreboard bits, and of
  // groups issued after the stop, whose bits cleared a cycle earlier, are
  // dropped here.
  assign wb_o.valid   = wb_valid_q;
  assign wb_o.ctx     = wb_stage_q.ctx;
  assign wb_o.q32     = wb_stage_q.q32;
  assign wb_o.beat    = wb_stage_q.beat;
  assign wb_o.addr    = wb_addr_q;
  assign wb_o.group   = wb_stage_q.group;

  // Fields that the write and the scoreboard clear do not need
  logic unused_stage;
  assign unused_stage = ^{
    wb_stage_q.nc2,
    wb_stage_q.first_iter,
    wb_stage_q.offset,
    wb_stage_q.slot,
    clear_addr_q.col_en,
    clear_addr_q.coef
  };

  // ===========================================================================
  // Termination
  // ===========================================================================

  always_comb begin
    for (int t = 0; t < NumTags; t++) begin
      pipe_tag_busy[t] = 1'b0;
      for (int s = 0; s <= PipeLast; s++) begin
        pipe_tag_busy[t] = pipe_tag_busy[t] || (pipe_live[s] && pipe_q[s].tag == 1'(t));
      end
    end
  end

  erw_sched_term #(
    .NumTags(NumTags)
  ) u_term (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .cmd_fire_i      (cmd_fire),
    .next_tag_i      (!job_tag_q),
    .dec_cmd_i       (dec_cmd_i),
    .wb_group_end_i  (wb_group_end),
    .wb_tag_i        (wb_tag),
    .wb_last_iter_i  (wb_last_iter),
    .wb_check_i      (wb_check),
    .wb_q32_i        (wb32_sel_q),
    .cnu_sat_i       (cnu_sat_i),
    .cnu_changed_i   (cnu_changed_i),
    .cnu32_sat_i     (cnu32_sat_i),
    .cnu32_changed_i (cnu32_changed_i),
    .pipe_busy_i     (pipe_tag_busy),
    .ruled_o         (term_ruled),
    .stop_o          (term_stop),
    .stop_next_o     (term_stop_next),
    .mute_o          (term_mute),
    .mute_next_o     (term_mute_next),
    .restart_o       (term_restart),
    .busy_o          (term_busy),
    .release_o       (term_release),
    .dec_done_valid_o(dec_done_valid_o),
    .dec_done_o      (dec_done_o)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic cmd_legal;

  assign cmd_legal = (dec_cmd_i.cap != '0) && (dec_cmd_i.hdr.mb != '0)
                  && (dec_cmd_i.hdr.mb <= ROW_W'(MAX_ROWS)) && (dec_cmd_i.hdr.z != '0)
                  && (dec_cmd_i.hdr.z[LANE_W-1:0] == '0) && (dec_cmd_i.hdr.z <= Z_W'(MAX_Z))
                  && (!dec_cmd_i.hdr.q32 || (HAS_GF32 && dec_cmd_i.hdr.z <= Z_W'(MAX_Z32)));
`endif

  `ERW_ASSERT_HANDSHAKE(a_row_rd_code, row_rd_valid_o, row_rd_ready_i, row_rd_code_o)
  `ERW_ASSERT_HANDSHAKE(a_row_rd_row, row_rd_valid_o, row_rd_ready_i, row_rd_row_o)
  `ERW_ASSERT(a_cmd_legal, cmd_fire |-> cmd_legal)
  `ERW_ASSERT(a_fire_clean, fire |-> !hazard)
  `ERW_ASSERT(a_cnu_in_step, cnu_valid_i == {LANES{wb4_sel_q}})
  `ERW_ASSERT(a_cnu32_in_step, cnu32_valid_i == {LANES{wb32_sel_q}})
  `ERW_ASSERT(a_one_write_stage, !(wb4_sel_q && wb32_sel_q))
  `ERW_ASSERT(a_follow_clean, follow |-> !fire)

  // When the last group of an iteration is in the write stage, no later
  // group of the same job may be within FlagLag stages of the write select,
  // or its write would pass before the stop. In a job with a rule on, no
  // later writing group may be within FlagLag + 1 stages, or its write would
  // pass before the rule decision. Every write after the stop or the rule is
  // squashed.
`ifndef SYNTHESIS
  logic flag_ahead;
  logic rule_ahead;

  always_comb begin
    flag_ahead = 1'b1;
    rule_ahead = 1'b1;
    for (int d = 1; d <= FlagLag + 1; d++) begin
      logic near4;
      logic near32;
      near4  = pipe_valid_q[DEC4_WB-d] && !pipe_q32[DEC4_WB-d] && pipe_q[DEC4_WB-d].tag == wb_tag;
      near32 = pipe_valid_q[Wb32-d] && pipe_q32[Wb32-d] && pipe_q[Wb32-d].tag == wb_tag;
      if (d <= FlagLag && (near4 || near32)) flag_ahead = 1'b0;
      if ((near4 && !pipe_q[DEC4_WB-d].check) || (near32 && !pipe_q[Wb32-d].check)) begin
        rule_ahead = 1'b0;
      end
    end
  end
`endif

  `ERW_ASSERT(a_flag_before_write, wb_group_end && wb_last_iter |-> flag_ahead)
  `ERW_ASSERT(a_rule_before_write,
              (wb_group_end && wb_last_iter && !wb_check && term_ruled[wb_tag]) |-> rule_ahead)
  `ERW_ASSERT(a_stop_squash, wb_o.valid |-> !term_stop[wb_tag])
  `ERW_ASSERT(a_rule_squash, wb_o.valid |-> !term_mute[wb_tag])

  // Ready never waits for valid: it is raised whenever the front is idle and
  // the next tag is free, and held until a command is taken. The request to
  // the code table is up exactly while rows are still to be asked for.
`ifndef SYNTHESIS
  logic ready_en_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_en_q <= 1'b0;
    end else begin
      ready_en_q <= 1'b1;
    end
  end
`endif

  `ERW_ASSERT(a_ready_free,
              (ready_en_q && front_q == FRONT_IDLE && !term_busy[!job_tag_q]) |-> dec_cmd_ready_o)
  `ERW_ASSERT(a_ready_exact, dec_cmd_ready_o |-> (front_q == FRONT_IDLE && !term_busy[!job_tag_q]))
  `ERW_ASSERT(a_row_rd_exact, row_rd_valid_o == (front_q == FRONT_LOAD && !req_done_q))
  `ERW_ASSERT(a_ready_held, (dec_cmd_ready_o && !dec_cmd_valid_i) |=> dec_cmd_ready_o)
  `ERW_ASSERT(a_done_retired, dec_done_valid_o |-> !wb_o.valid || wb_o.ctx != dec_done_o.ctx)
  `ERW_ASSERT_KNOWN(a_iss_known, iss_o.valid, iss_o)
  `ERW_ASSERT_KNOWN(a_wb_known, wb_o.valid, wb_o)

  // Scoreboard invariants. The pending bits are exactly the reads of the
  // writing groups ahead of their write stage, and no group up to and
  // including the write stage shares a symbol with an older writing group,
  // which is the interlock property itself. Groups of the check-only pass
  // write nothing and may share symbols with any younger group.
  // The interlock proof also takes them as induction lemmas.
`ifndef SYNTHESIS
  `define ERW_SCHED_INVARIANTS
`elsif FORMAL
  `define ERW_SCHED_INVARIANTS
`endif

`ifdef ERW_SCHED_INVARIANTS
  app_addr_t [ PipeLast:0]              flight_addr;
  logic      [ PipeLast:0]              addr_kept;
  col_mask_t [ PipeLast:0][NumCols-1:0] flight_mask;
  logic      [ PipeLast:0]              carrier;
  logic      [ PipeLast:0]              carrier_pending;
  col_mask_t [NumCols-1:0]              flight_union;
  col_mask_t [NumCols-1:0]              pend_expect;
  logic                                 flight_overlap;
  logic                                 flight_legal;
  logic                                 slot_legal;
  logic                                 cand_consistent;
  logic                                 rows_legal;

  // Addresses of every stage. Past stage AddrLast a GF(32) beat finds them
  // in its group's slot while beat 0 has not entered the write stage, and in
  // the write stage after that.
  for (genvar s = 0; s <= PipeLast; s++) begin : g_flight_addr
    if (s <= AddrLast) begin : g_own
      assign flight_addr[s] = pipe_addr_q[s];
      assign addr_kept[s]   = pipe_valid_q[s];
    end else begin : g_group
      assign flight_addr[s] = (s + int'(pipe_q[s].beat) < Wb32)
                            ? g_group_addr.group_addr_q[pipe_q[s].slot] : wb_addr_q;
      assign addr_kept[s] = pipe_valid_q[s] && pipe_q32[s];
    end
  end

  // Beat 0 of two GF(32) groups less than two groups apart belong to
  // consecutive groups, so their slots differ
  always_comb begin
    logic seen;
    slot_legal = 1'b1;
    seen       = 1'b0;
    for (int s = 0; s <= PipeLast; s++) begin
      if (pipe_valid_q[s] && pipe_q32[s] && pipe_q[s].beat == '0) begin
        if (!seen && s < 2 * BEATS32 - 1) slot_legal = slot_legal && (pipe_q[s].slot != slot_q);
        seen = 1'b1;
        for (int t = s + 1; t < s + 2 * BEATS32 && t <= PipeLast; t++) begin
          if (pipe_valid_q[t] && pipe_q32[t] && pipe_q[t].beat == '0) begin
            slot_legal = slot_legal && (pipe_q[t].slot != pipe_q[s].slot);
          end
        end
      end
    end
  end

  always_comb begin
    pend_expect    = '0;
    flight_overlap = 1'b0;
    flight_legal   = 1'b1;
    for (int s = 0; s <= PipeLast; s++) begin
      if (addr_kept[s]) begin
        flight_legal = flight_legal && (flight_addr[s].last_word < WORD_W'(NumWords));
        for (int j = 0; j < int'(NumCols); j++) begin
          if (flight_addr[s].col_en[j]) begin
            flight_legal = flight_legal && (flight_addr[s].word[j] <= flight_addr[s].last_word);
          end
        end
      end
    end
    // The write stage still counts as in flight for a read. A GF(32) group
    // counts once, by its beat 0, which carries every column of the row.
    flight_union = '0;
    for (int s = 0; s <= PipeLast; s++) begin
      // Kept to constant stage bounds where possible, because the interlock
      // proof takes far longer to close when the bounds depend on the entry
      carrier[s] = pipe_valid_q[s];
      if (HAS_GF32) begin
        carrier[s] = carrier[s] && (pipe_q32[s] ? (pipe_q[s].beat == '0) : (s <= DEC4_WB));
      end
      carrier_pending[s] = ((s < DEC4_WB) || (HAS_GF32 && s < Wb32 && pipe_q32[s]))
                        && !pipe_q[s].check;
      for (int j = 0; j < int'(NumCols); j++) begin
        flight_mask[s][j] = '0;
        if (carrier[s] && flight_addr[s].col_en[j]) begin
          flight_mask[s][j] =
            read_mask(flight_addr[s].word[j], flight_addr[s].rot[j], flight_addr[s].last_word);
        end
        if (!pipe_q[s].check) begin
          flight_overlap = flight_overlap || (|(flight_union[j] & flight_mask[s][j]));
        end
        flight_union[j] = flight_union[j] | flight_mask[s][j];
        if (carrier_pending[s]) pend_expect[j] = pend_expect[j] | flight_mask[s][j];
      end
    end
    cand_consistent = (job_last_word_q < WORD_W'(NumWords)) &&
      (job_last_oh_q == word_decode(job_last_word_q)) && (cand_addr_q.last_word == job_last_word_q)
      && (job_last_row_q < ROW_W'(MAX_ROWS)) && (cand_layer_q <= job_last_row_q);
    rows_legal = 1'b1;
    for (int l = 0; l < MAX_ROWS; l++) begin
      for (int j = 0; j < int'(NumCols); j++) begin
        if (ROW_W'(l) <= job_last_row_q && rows_q[l][j].present) begin
          rows_legal = rows_legal && (rows_q[l][j].shift[Z_W-1:LANE_W] <= job_last_word_q);
        end
      end
    end
    for (int j = 0; j < int'(NumCols); j++) begin
      logic       [WORD_W-1:0] pair;
      lane_mask_t              lane_hi;
      lane_hi = lane_mask_t'('1) << cand_addr_q.rot[j];
      pair    = (cand_addr_q.word[j] == job_last_word_q) ? '0 : cand_addr_q.word[j] + WORD_W'(1);
      if (cand_addr_q.col_en[j]) begin
        cand_consistent = cand_consistent && (cand_addr_q.word[j] <= job_last_word_q);
        cand_consistent = cand_consistent &&
          (cand_word_oh_q[j] == word_decode(cand_addr_q.word[j]));
        cand_consistent = cand_consistent && (cand_pair_oh_q[j] == word_decode(pair));
        cand_consistent = cand_consistent && (cand_lane_hi_q[j] == lane_hi);
      end else begin
        cand_consistent = cand_consistent && (cand_word_oh_q[j] == '0) && (cand_pair_oh_q[j] == '0);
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
  a_slot_legal :
  assert property (@(posedge clk_i) !rst_ni || slot_legal);
`else
  `ERW_ASSERT(a_pend_exact, pend_q == pend_expect)
  `ERW_ASSERT(a_flight_disjoint, !flight_overlap)
  `ERW_ASSERT(a_flight_legal, flight_legal)
  `ERW_ASSERT(a_cand_consistent, cand_valid_q |-> cand_consistent)
  `ERW_ASSERT(a_rows_legal, (front_q == FRONT_RUN) |-> rows_legal)
  `ERW_ASSERT(a_cand_run, cand_valid_q |-> (front_q == FRONT_RUN))
  `ERW_ASSERT(a_slot_legal, slot_legal)
`endif
  `undef ERW_SCHED_INVARIANTS
`endif

endmodule
