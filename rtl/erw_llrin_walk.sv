// =============================================================================
// erw_llrin_walk.sv : rate recovery position walker
// =============================================================================

`include "erw_assert.svh"

module erw_llrin_walk
  import erw_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input  logic           start_i,
  input  frm_act_t       act_i,
  input  logic           abort_i,
  input  logic           stall_i,
  input  logic     [5:0] avail_i,
  output logic           busy_o,
  output logic           fill_o,

  output logic                          issue_o,
  output logic                          new_o,
  output logic                          add_o,
  output logic                          sure_o,
  output logic [LANE_W-1:0]             lane_o,
  output logic [       4:0]             len_o,
  output logic [       1:0]             word_en_o,
  output logic [       1:0][ COL_W-1:0] bank_o,
  output logic [       1:0][WORD_W-1:0] word_o
);

  localparam int PW = POS_W + 1;
  localparam int LEN_W = 5;
  localparam int SLOTS = 2 * LANES;
  localparam int BEAT_SYMS = SYMS_PER_BEAT4;
  localparam int SUM_W = E_W + 2;
  // A GF(4) chunk leaves the load port LR_RD_LAT + 5 cycles after its issue
  // and a GF(32) chunk one cycle later. The APP memory registers a load write
  // once more before its cells, and one more cycle covers a memory that shows
  // a write to reads only a cycle later. Reads are issued one cycle after
  // the chunk, so the history is counted from issue.
  localparam int HIST = LR_RD_LAT + 7;

  typedef enum logic [1:0] {
    RG_PUNCT,
    RG_DATA1,
    RG_SHORT,
    RG_DATA2
  } region_e;

  typedef enum logic [1:0] {
    WK_IDLE,
    WK_SETUP,
    WK_RUN
  } wstate_e;

  typedef struct packed {
    logic [COL_W-1:0]  bank;
    logic [WORD_W-1:0] word;
  } waddr_t;

  localparam int NUM_BOUNDS = 4;

  typedef enum int {
    BD_REGION = 0,
    BD_CIRCLE = 1,
    BD_EXTRA  = 2,
    BD_BASE   = 3
  } bound_e;

  // ===========================================================================
  // Frame parameters
  // ===========================================================================

  wstate_e              state_q;
  logic    [       2:0] step_q;
  logic    [   Z_W-1:0] z_q;
  logic    [       5:0] nb_q;
  logic    [ ROW_W-1:0] mb_q;
  logic    [    PW-1:0] s_q;
  logic    [    PW-1:0] p_q;
  logic    [    PW-1:0] k0_q;
  logic    [ SUM_W-1:0] k0_end_q;
  logic    [    PW-1:0] n_q;
  logic    [    PW-1:0] km_q;
  logic    [    PW-1:0] data1_len_q;
  logic    [    PW-1:0] data2_len_q;
  logic    [WORD_W-1:0] word_last_q;
  logic    [ COL_W-1:0] km_bank_q;

  logic    [    PW-1:0] rem_n_q;
  logic    [    PW-1:0] rem_p_q;
  logic    [    PW-1:0] rem_s_q;
  logic    [ COL_W-2:0] quo_n_q;
  logic    [ COL_W-2:0] quo_p_q;
  logic    [ COL_W-2:0] quo_s_q;
  logic                 q32_q;
  logic                 unused_act;

  assign unused_act = ^{act_i.act, act_i.ctx, act_i.combine, act_i.ctx_off, act_i.enc, act_i.code};

  // ===========================================================================
  // Walk state
  // ===========================================================================

  region_e                                      region_q;
  logic                                         circle_q;
  logic                                         fill_regions_q;
  logic    [    PW-1:0]                         region_left_q;
  logic    [    PW-1:0]                         circle_left_q;
  logic    [   E_W-1:0]                         data_left_q;
  logic    [    PW-1:0]                         fill_left_q;
  waddr_t                                       pos_q;
  logic    [LANE_W-1:0]                         lane_q;
  waddr_t                                       pos_p_q;
  logic    [LANE_W-1:0]                         lane_p_q;
  waddr_t                                       pos_s_q;
  logic    [LANE_W-1:0]                         lane_s_q;
  waddr_t                                       pos_k_q;
  logic    [LANE_W-1:0]                         lane_k_q;
  region_e                                      region_k_q;
  logic    [    PW-1:0]                         left_k_q;

  // Chunk waiting for issue
  logic                                         chunk_valid_q;
  logic                                         chunk_new_q;
  logic                                         chunk_add_q;
  logic                                         chunk_sure_q;
  logic    [LANE_W-1:0]                         chunk_lane_q;
  logic    [ LEN_W-1:0]                         chunk_len_q;
  logic    [       1:0]                         chunk_word_en_q;
  logic    [ SLOTS-1:0]                         chunk_mask_q;
  logic    [       1:0][ COL_W-1:0]             chunk_bank_q;
  logic    [       1:0][WORD_W-1:0]             chunk_word_q;

  logic    [  HIST-1:0][       1:0][ LANES-1:0] hist_mask_q;
  logic    [  HIST-1:0][       1:0][ COL_W-1:0] hist_bank_q;
  logic    [  HIST-1:0][       1:0][WORD_W-1:0] hist_word_q;

  // ===========================================================================
  // Chunk selection
  // ===========================================================================

  function automatic waddr_t next_word(input waddr_t a, input logic [WORD_W-1:0] word_last);
    waddr_t r;
    if (a.word == word_last) begin
      r.bank = a.bank + COL_W'(1);
      r.word = '0;
    end else begin
      r.bank = a.bank;
      r.word = a.word + WORD_W'(1);
    end
    return r;
  endfunction

  function automatic logic [E_W-1:0] pick(input logic [NUM_BOUNDS-1:0] least,
                                          input logic [NUM_BOUNDS-1:0][E_W-1:0] bounds);
    logic [E_W-1:0] r;
    r = '0;
    for (int i = 0; i < NUM_BOUNDS; i++) begin
      r |= least[i] ? bounds[i] : '0;
    end
    return r;
  endfunction

  // A count less the chunk, as its difference to each bound beside the
  // compares, so that no subtract waits for the length
  function automatic logic [E_W-1:0] less_chunk(input logic [E_W-1:0] count,
                                                input logic [NUM_BOUNDS-1:0] least,
                                                input logic [NUM_BOUNDS-1:0][E_W-1:0] bounds);
    logic [E_W-1:0] r;
    r = '0;
    for (int i = 0; i < NUM_BOUNDS; i++) begin
      r |= least[i] ? count - bounds[i] : '0;
    end
    return r;
  endfunction

  waddr_t             addr0;
  waddr_t             addr1;
  waddr_t             addr2;
  logic               q32;
  logic               data_region;
  logic               filling;
  logic               take_new;
  logic   [LEN_W-1:0] len;
  logic   [LEN_W-1:0] end_lane;
  logic   [      1:0] word_en;
  logic               hazard;
  logic               issue;
  logic               advance;

  // The frame flag is tied low where GF(32) is left out, because its
  // register has no reset and would otherwise stay in the length path
  assign q32         = HAS_GF32 && q32_q;
  assign addr0       = pos_q;
  assign addr1       = next_word(addr0, word_last_q);
  assign addr2       = next_word(addr1, word_last_q);
  assign data_region = (region_q == RG_DATA1) || (region_q == RG_DATA2);
  assign filling     = data_region && (fill_left_q != '0);
  assign take_new    = data_region && (fill_left_q == '0) && (data_left_q != '0);

  // Bounds on the chunk: the room left in the beat, the region, the wrap and
  // the fill or the frame's data. All are compared side by side, and the
  // chunk takes the least, which keeps the compares off a chain of clips.
  logic [E_W-1:0] bound_base;
  logic [E_W-1:0] bound_region;
  logic [E_W-1:0] bound_circle;
  logic [E_W-1:0] bound_extra;
  logic           region_end;
  logic           circle_end;
  logic           extra_end;
  logic           data_end;

  assign bound_base = q32 ? E_W'(SYMS_PER_BEAT32) : E_W'(BEAT_SYMS) - E_W'(lane_q);
  assign bound_region = E_W'(region_left_q);
  assign bound_circle = (circle_q && !fill_regions_q) ? E_W'(circle_left_q) : '1;
  assign bound_extra = filling ? E_W'(fill_left_q) : take_new ? data_left_q : '1;

  assign region_end   = bound_region <= bound_base && bound_region <= bound_circle &&
                        bound_region <= bound_extra;
  assign circle_end   = bound_circle <= bound_base && bound_circle <= bound_region &&
                        bound_circle <= bound_extra;
  assign extra_end    = bound_extra <= bound_base && bound_extra <= bound_region &&
                        bound_extra <= bound_circle;
  assign data_end = take_new ? extra_end : data_left_q == '0;

  // One bound is taken as the least. Bounds that tie are equal, so the
  // order of the select does not matter.
  logic [NUM_BOUNDS-1:0]          least;
  logic [NUM_BOUNDS-1:0][E_W-1:0] bounds;

  assign bounds           = {bound_base, bound_extra, bound_circle, bound_region};
  assign least[BD_REGION] = region_end;
  assign least[BD_CIRCLE] = !region_end && circle_end;
  assign least[BD_EXTRA]  = !region_end && !circle_end && extra_end;
  assign least[BD_BASE]   = !region_end && !circle_end && !extra_end;
  assign len              = LEN_W'(pick(least, bounds));

  assign end_lane         = LEN_W'(lane_q) + len;
  assign word_en[0]       = 1'b1;
  assign word_en[1]       = end_lane > LEN_W'(LANES);

  // ===========================================================================
  // Chunk register and issue
  // ===========================================================================

  // Each chunk is registered before its issue, so that its length, words and
  // history compare leave flops and stay off the ring count. The walk runs
  // one chunk ahead and keeps the same rate.
  assign advance          = (state_q == WK_RUN) && !abort_i && (!chunk_valid_q || issue);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chunk_valid_q <= 1'b0;
    end else if (start_i || abort_i) begin
      chunk_valid_q <= 1'b0;
    end else if (advance) begin
      chunk_valid_q <= 1'b1;
    end else if (issue) begin
      chunk_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      chunk_new_q     <= take_new;
      chunk_add_q     <= !circle_q;
      chunk_sure_q    <= circle_q && (region_q == RG_SHORT);
      chunk_lane_q    <= lane_q;
      chunk_len_q     <= len;
      chunk_word_en_q <= word_en;
      chunk_mask_q    <= chunk_mask(lane_q, len);
      chunk_bank_q    <= {addr1.bank, addr0.bank};
      chunk_word_q    <= {addr1.word, addr0.word};
    end
  end

  // Lanes still in the update pipeline, which is one stage longer at q = 32.
  // Lanes are compared as well as words, because at q = 32 the next chunk
  // usually continues in the same word.
  always_comb begin
    hazard = 1'b0;
    for (int k = 0; k < HIST; k++) begin
      for (int i = 0; i < 2; i++) begin
        for (int j = 0; j < 2; j++) begin
          if ((k < HIST - 1 || q32) && (hist_mask_q[k][j] & chunk_mask_q[i*LANES+:LANES]) != '0 &&
              hist_bank_q[k][j] == chunk_bank_q[i] &&
              hist_word_q[k][j] == chunk_word_q[i]) begin
            hazard = 1'b1;
          end
        end
      end
    end
  end

  assign issue = chunk_valid_q && !abort_i && !stall_i &&
                 (!chunk_new_q || avail_i >= 6'(chunk_len_q)) && (!chunk_add_q || !hazard);

  assign busy_o = (state_q != WK_IDLE) || chunk_valid_q;

  // Setup, a fill region or unsent positions still to walk, or a fill chunk
  // not yet issued. Every chunk of frame data is a new chunk.
  assign fill_o = (state_q == WK_SETUP) ||
                  ((state_q == WK_RUN) && (fill_regions_q || fill_left_q != '0)) ||
                  (chunk_valid_q && !chunk_new_q);

  assign issue_o = issue;
  assign new_o = chunk_new_q;
  assign add_o = chunk_add_q;
  assign sure_o = chunk_sure_q;
  assign lane_o = chunk_lane_q;
  assign len_o = chunk_len_q;
  assign word_en_o = chunk_word_en_q;
  assign bank_o = chunk_bank_q;
  assign word_o = chunk_word_q;

  // ===========================================================================
  // Next walk state
  // ===========================================================================

  region_e              region_d;
  logic    [    PW-1:0] region_left_d;
  logic    [    PW-1:0] region_rest;
  logic    [    PW-1:0] circle_left_d;
  logic    [   E_W-1:0] data_left_d;
  logic    [    PW-1:0] fill_left_d;
  logic                 circle_d;
  logic                 fill_regions_d;
  waddr_t               pos_d;
  logic    [LANE_W-1:0] lane_d;

  logic    [    PW-1:0] circle_rest;
  logic    [   E_W-1:0] extra_rest;

  assign circle_rest = PW'(less_chunk(bound_circle, least, bounds));
  assign extra_rest  = less_chunk(bound_extra, least, bounds);

  always_comb begin
    region_rest    = PW'(less_chunk(bound_region, least, bounds));
    circle_left_d  = (circle_q && !fill_regions_q) ? circle_rest : circle_left_q;
    data_left_d    = take_new ? extra_rest : data_left_q;
    fill_left_d    = filling ? PW'(extra_rest) : fill_left_q;
    circle_d       = circle_q && (fill_regions_q || !circle_end);
    fill_regions_d = fill_regions_q;
    region_d       = region_q;
    region_left_d  = region_rest;

    if (end_lane[LEN_W-1]) begin
      pos_d  = addr2;
      lane_d = '0;
    end else if (end_lane[LANE_W]) begin
      pos_d  = addr1;
      lane_d = end_lane[LANE_W-1:0];
    end else begin
      pos_d  = addr0;
      lane_d = end_lane[LANE_W-1:0];
    end

    // Region change: the punctured region, the shortened region, then the
    // data regions in buffer order from the first data position
    if (region_end) begin
      if (fill_regions_q && region_q == RG_PUNCT && s_q != '0) begin
        region_d      = RG_SHORT;
        region_left_d = s_q;
        pos_d         = pos_s_q;
        lane_d        = lane_s_q;
      end else if (fill_regions_q) begin
        fill_regions_d = 1'b0;
        region_d       = region_k_q;
        region_left_d  = left_k_q;
        pos_d          = pos_k_q;
        lane_d         = lane_k_q;
      end else if (region_q == RG_DATA1 || data1_len_q == '0) begin
        region_d      = RG_DATA2;
        region_left_d = data2_len_q;
        pos_d.bank    = km_bank_q;
        pos_d.word    = '0;
        lane_d        = '0;
      end else begin
        region_d      = RG_DATA1;
        region_left_d = data1_len_q;
        pos_d         = pos_p_q;
        lane_d        = lane_p_q;
      end
    end
  end

  // ===========================================================================
  // Setup and walk registers
  // ===========================================================================

  logic    [PW-1:0] divisor;
  logic    [PW-1:0] rem_n_d;
  logic    [PW-1:0] rem_p_d;
  logic    [PW-1:0] rem_s_d;
  logic             fits_n;
  logic             fits_p;
  logic             fits_s;
  logic    [PW-1:0] start_n;
  region_e          start_region;
  logic    [PW-1:0] start_left;

  assign divisor = PW'(z_q) << (3'd7 - step_q);
  assign fits_n  = rem_n_q >= divisor;
  assign fits_p  = rem_p_q >= divisor;
  assign fits_s  = rem_s_q >= divisor;
  assign rem_n_d = fits_n ? rem_n_q - divisor : rem_n_q;
  assign rem_p_d = fits_p ? rem_p_q - divisor : rem_p_q;
  assign rem_s_d = fits_s ? rem_s_q - divisor : rem_s_q;

  // Unsent data positions L - E, and k0 + E - L
  logic [SUM_W-1:0] unsent;
  logic [SUM_W-1:0] k0_wrap;

  assign unsent  = SUM_W'(n_q) - SUM_W'(s_q) - SUM_W'(p_q) - SUM_W'(data_left_q);
  assign k0_wrap = k0_end_q + SUM_W'(s_q) + SUM_W'(p_q) - SUM_W'(n_q);

  // First data position: symbol k0, or the first unsent position when E < L
  always_comb begin
    if (k0_q < data1_len_q) begin
      start_n      = p_q + k0_q;
      start_region = RG_DATA1;
      start_left   = data1_len_q - k0_q;
    end else begin
      start_n      = p_q + k0_q + s_q;
      start_region = RG_DATA2;
      start_left   = data1_len_q + data2_len_q - k0_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= WK_IDLE;
      step_q  <= '0;
    end else if (start_i) begin
      state_q <= WK_SETUP;
      step_q  <= '0;
    end else if (abort_i) begin
      state_q <= WK_IDLE;
    end else if (state_q == WK_SETUP) begin
      step_q <= step_q + 3'd1;
      if (step_q == 3'd7) begin
        state_q <= WK_RUN;
      end
    end else if (advance && !circle_d && data_end) begin
      state_q <= WK_IDLE;
    end
  end

  // Setup: sizes and start regions, then the first data position, P and
  // Km - S are divided by Z in five restoring steps for bank, word and lane.
  // The punctured and shortened regions are walked first, so that no fill is
  // left for the frame's end.
  always_ff @(posedge clk_i) begin
    if (start_i) begin
      q32_q       <= HAS_GF32 && act_i.hdr.q32;
      z_q         <= act_i.hdr.z;
      nb_q        <= act_i.hdr.nb;
      mb_q        <= act_i.hdr.mb;
      s_q         <= PW'(act_i.s);
      p_q         <= PW'(act_i.p);
      k0_q        <= PW'(act_i.k0);
      data_left_q <= act_i.e;
    end else if (state_q == WK_SETUP) begin
      unique case (step_q)
        3'd0: begin
          n_q         <= PW'(nb_q) * PW'(z_q);
          km_q        <= PW'(nb_q - 6'(mb_q)) * PW'(z_q);
          km_bank_q   <= COL_W'(nb_q - 6'(mb_q));
          word_last_q <= WORD_W'(z_q >> 3) - WORD_W'(1);
          k0_end_q    <= SUM_W'(k0_q) + SUM_W'(data_left_q);
        end
        3'd1: begin
          data1_len_q <= km_q - s_q - p_q;
          data2_len_q <= n_q - km_q;
          // Frame shorter than its buffer
          if (!unsent[SUM_W-1] && unsent != '0) begin
            fill_left_q <= PW'(unsent);
            k0_q        <= k0_wrap[SUM_W-1] ? PW'(k0_end_q) : PW'(k0_wrap);
          end else begin
            fill_left_q <= '0;
          end
        end
        3'd2: begin
          circle_left_q  <= data1_len_q + data2_len_q;
          circle_q       <= 1'b1;
          fill_regions_q <= (p_q != '0) || (s_q != '0);
          rem_n_q        <= start_n;
          rem_p_q        <= p_q;
          rem_s_q        <= km_q - s_q;
          quo_n_q        <= '0;
          quo_p_q        <= '0;
          quo_s_q        <= '0;
          region_k_q     <= start_region;
          left_k_q       <= start_left;
          if (p_q != '0) begin
            region_q      <= RG_PUNCT;
            region_left_q <= p_q;
          end else if (s_q != '0) begin
            region_q      <= RG_SHORT;
            region_left_q <= s_q;
          end else begin
            region_q      <= start_region;
            region_left_q <= start_left;
          end
        end
        default: begin
          rem_n_q <= rem_n_d;
          rem_p_q <= rem_p_d;
          rem_s_q <= rem_s_d;
          quo_n_q <= {quo_n_q[COL_W-3:0], fits_n};
          quo_p_q <= {quo_p_q[COL_W-3:0], fits_p};
          quo_s_q <= {quo_s_q[COL_W-3:0], fits_s};
          if (step_q == 3'd7) begin
            pos_k_q.bank <= {quo_n_q, fits_n};
            pos_k_q.word <= WORD_W'(rem_n_d >> 3);
            lane_k_q     <= rem_n_d[LANE_W-1:0];
            pos_p_q.bank <= {quo_p_q, fits_p};
            pos_p_q.word <= WORD_W'(rem_p_d >> 3);
            lane_p_q     <= rem_p_d[LANE_W-1:0];
            pos_s_q.bank <= {quo_s_q, fits_s};
            pos_s_q.word <= WORD_W'(rem_s_d >> 3);
            lane_s_q     <= rem_s_d[LANE_W-1:0];
            if (p_q != '0) begin
              pos_q  <= '0;
              lane_q <= '0;
            end else if (s_q != '0) begin
              pos_q.bank <= {quo_s_q, fits_s};
              pos_q.word <= WORD_W'(rem_s_d >> 3);
              lane_q     <= rem_s_d[LANE_W-1:0];
            end else begin
              pos_q.bank <= {quo_n_q, fits_n};
              pos_q.word <= WORD_W'(rem_n_d >> 3);
              lane_q     <= rem_n_d[LANE_W-1:0];
            end
          end
        end
      endcase
    end else if (advance) begin
      region_q       <= region_d;
      region_left_q  <= region_left_d;
      circle_left_q  <= circle_left_d;
      data_left_q    <= data_left_d;
      fill_left_q    <= fill_left_d;
      circle_q       <= circle_d;
      fill_regions_q <= fill_regions_d;
      pos_q          <= pos_d;
      lane_q         <= lane_d;
    end
  end

  // Issued lanes, one entry per cycle until the write has landed
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hist_mask_q <= '0;
    end else begin
      hist_mask_q <= {hist_mask_q[HIST-2:0], issue ? chunk_mask_q : '0};
    end
  end

  always_ff @(posedge clk_i) begin
    hist_bank_q <= {hist_bank_q[HIST-2:0], bank_o};
    hist_word_q <= {hist_word_q[HIST-2:0], word_o};
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `ERW_ASSERT(a_walk_len_nonzero, advance |-> len != '0)
  `ERW_ASSERT(a_walk_region_rest, advance |-> region_rest == region_left_q - PW'(len))
  `ERW_ASSERT(a_walk_circle_rest,
              advance && circle_q && !fill_regions_q |-> circle_left_d == circle_left_q - PW'(len))
  `ERW_ASSERT(a_walk_data_rest, advance && take_new |-> data_left_d == data_left_q - E_W'(len))
  `ERW_ASSERT(a_walk_fill_rest, advance && filling |-> fill_left_d == fill_left_q - PW'(len))
  `ERW_ASSERT(a_walk_region_end, advance |-> region_end == (region_rest == '0))
  `ERW_ASSERT(a_walk_circle_end,
              advance && circle_q && !fill_regions_q |-> circle_end == (circle_left_d == '0))
  `ERW_ASSERT(a_walk_data_end, advance |-> data_end == (data_left_d == '0))
  `ERW_ASSERT(a_walk_two_words, advance |-> end_lane <= LEN_W'(BEAT_SYMS))
  `ERW_ASSERT(a_walk_in_code, issue |-> (6'(bank_o[0]) < nb_q))
  `ERW_ASSERT(a_walk_issue_chunk, issue |-> chunk_valid_q)
  `ERW_ASSERT(a_walk_chunk_kept,
              chunk_valid_q && !issue && !abort_i |=> chunk_valid_q && $stable
              ({chunk_new_q, chunk_add_q, chunk_lane_q, chunk_len_q, chunk_bank_q, chunk_word_q}))

endmodule
