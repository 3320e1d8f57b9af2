// =============================================================================
// erw_codetab.sv : run-time code table with commit and lock
// =============================================================================

`include "erw_assert.svh"

module erw_codetab
  import erw_pkg::*;
(
  input logic clk_i,
  input logic arst_ni,

  input  logic    ct_req_valid_i,
  output logic    ct_req_ready_o,
  input  ct_req_t ct_req_i,
  output logic    ct_rsp_valid_o,
  output ct_rsp_t ct_rsp_o,
  output logic    refused_o,

  input  logic      [NUM_CODES-1:0] lock_i,
  output logic      [NUM_CODES-1:0] valid_o,
  output code_hdr_t [NUM_CODES-1:0] hdr_o,
  output logic      [NUM_CODES-1:0] enc_ok_o,

  input  logic                   sched_row_valid_i,
  output logic                   sched_row_ready_o,
  input  logic      [CODE_W-1:0] sched_row_code_i,
  input  logic      [ ROW_W-1:0] sched_row_row_i,
  output code_row_t              sched_row_data_o,

  input  logic                   enc_row_valid_i,
  output logic                   enc_row_ready_o,
  input  logic      [CODE_W-1:0] enc_row_code_i,
  input  logic      [ ROW_W-1:0] enc_row_row_i,
  output code_row_t              enc_row_data_o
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

  // ===========================================================================
  // Constants
  // ===========================================================================

  localparam int NUM_WORDS = NUM_CODES * MAX_ROWS;
  localparam int RAM_ADDR_W = $clog2(NUM_WORDS);
  localparam int ROW_BITS = $bits(code_row_t);
  localparam int ROW_SLOTS = 2 ** ROW_W;
  localparam int ENTRY_WORD_W = 8;
  localparam int NB_W = 6;
  localparam int Z8_W = Z_W - 3;
  localparam int NZ8_W = NB_W + Z8_W;

  // Limits of the code entry rules, N counted in units of eight symbols
  localparam logic [Z_W-1:0] Z_MAX4 = Z_W'(MAX_Z);
  localparam logic [Z_W-1:0] Z_MAX32 = Z_W'(MAX_Z32);
  localparam logic [NZ8_W-1:0] NZ8_MAX4 = NZ8_W'(MAX_N4 / 8);
  localparam logic [NZ8_W-1:0] NZ8_MAX32 = NZ8_W'(MAX_N32 / 8);
  localparam logic [NB_W-1:0] NB_MIN = 6'd2;
  localparam logic [NB_W-1:0] NB_MAX = NB_W'(MAX_COLS);
  localparam logic [GF_W-1:0] COEF_MAX4 = GF_W'(Q4 - 1);

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_DECODE,
    ST_BLK_READ,
    ST_BLK_DATA,
    ST_BLK_WRITE,
    ST_ROWS,
    ST_FINISH
  } state_e;

  // RAM word of block row l of entry c
  function automatic logic [RAM_ADDR_W-1:0] word_addr(input logic [CODE_W-1:0] code,
                                                      input logic [ROW_W-1:0] row);
    return RAM_ADDR_W'({code, 2'b00}) + RAM_ADDR_W'({code, 1'b0}) + RAM_ADDR_W'(row);
  endfunction

  // Rows 6 and 7 do not exist and read as never written
  function automatic logic row_is_written(input logic [NUM_CODES*MAX_ROWS-1:0] written,
                                          input logic [CODE_W-1:0] code,
                                          input logic [ROW_W-1:0] row);
    logic [ROW_SLOTS-1:0] rows;
    rows = ROW_SLOTS'(written[code*MAX_ROWS+:MAX_ROWS]);
    return rows[row];
  endfunction

  // Columns below nb
  function automatic logic [MAX_COLS-1:0] col_mask(input logic [NB_W-1:0] nb);
    logic [MAX_COLS-1:0] mask;
    for (int j = 0; j < MAX_COLS; j++) begin
      mask[j] = NB_W'(j) < nb;
    end
    return mask;
  endfunction

  // More than one bit set, as a balanced tree
  function automatic logic at_least_two(input logic [MAX_COLS-1:0] bits);
    logic [MAX_COLS-1:0] any_set;
    logic [MAX_COLS-1:0] two_set;
    any_set = bits;
    two_set = '0;
    for (int width = MAX_COLS / 2; width >= 1; width = width / 2) begin
      for (int i = 0; i < width; i++) begin
        two_set[i] = two_set[2*i] | two_set[2*i+1] | (any_set[2*i] & any_set[2*i+1]);
        any_set[i] = any_set[2*i] | any_set[2*i+1];
      end
    end
    return two_set[0];
  endfunction

  // ===========================================================================
  // Reset release
  // ===========================================================================

  logic active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // ===========================================================================
  // Request decode
  // ===========================================================================

  state_e                       state_q;
  ct_req_t                      req_q;
  logic                         req_fire;
  logic      [      CODE_W-1:0] req_code;
  logic      [ENTRY_WORD_W-1:0] req_word;
  logic                         req_hdr;
  logic                         req_cmd;
  logic                         req_blk;
  logic      [       ROW_W-1:0] req_row;
  logic      [       COL_W-1:0] req_col;
  logic                         req_locked;
  code_hdr_t                    req_hdr_val;

  assign ct_req_ready_o = active_q && state_q == ST_IDLE;
  assign req_fire       = ct_req_valid_i && ct_req_ready_o;

  // Word 64 + 32 l + j holds block (l, j), so l is the top three bits less two
  assign req_code       = req_q.addr[CT_ADDR_W-1-:CODE_W];
  assign req_word       = req_q.addr[ENTRY_WORD_W-1:0];
  assign req_hdr        = req_word == ENTRY_WORD_W'(CT_WORD_HDR);
  assign req_cmd        = req_word == ENTRY_WORD_W'(CT_WORD_CMD);
  assign req_blk        = req_word >= ENTRY_WORD_W'(CT_WORD_BLK);
  assign req_row        = req_word[ENTRY_WORD_W-1-:ROW_W] - ROW_W'(2);
  assign req_col        = req_word[COL_W-1:0];
  assign req_locked     = lock_i[req_code];

  always_comb begin
    req_hdr_val     = '0;
    req_hdr_val.q32 = req_q.wdata[0];
    req_hdr_val.z   = req_q.wdata[15:8];
    req_hdr_val.nb  = req_q.wdata[21:16];
    req_hdr_val.mb  = req_q.wdata[26:24];
  end

  // ===========================================================================
  // Entry state
  // ===========================================================================

  code_hdr_t [NUM_CODES-1:0] hdr_q;
  logic      [NUM_CODES-1:0] valid_q;
  logic      [NUM_CODES-1:0] refused_q;
  logic      [NUM_WORDS-1:0] written_q;
  code_hdr_t                 cur_hdr;

  assign cur_hdr = hdr_q[req_code];

  // ===========================================================================
  // Row port grant
  // ===========================================================================

  // The port is granted a cycle ahead, so both readies leave flops. The
  // scheduler keeps the port while it asks. The encoder gets it after a cycle
  // in which it asked and the scheduler did not, and keeps it up to its last
  // row. A scheduler request that arrives in a cycle granted to a waiting
  // encoder therefore waits one cycle. An encoder length error withdraws its
  // request, which leaves such a cycle unused.
  logic              sched_ready_q;
  logic              enc_grant_q;
  logic              enc_grant_d;
  logic              sched_fire;
  logic              enc_fire;
  logic              row_fire;
  logic [CODE_W-1:0] row_code;
  logic [ ROW_W-1:0] row_row;

  assign sched_fire = sched_row_valid_i && sched_ready_q;
  assign row_fire   = sched_fire || enc_fire;
  assign row_code   = enc_grant_q ? enc_row_code_i : sched_row_code_i;
  assign row_row    = enc_grant_q ? enc_row_row_i : sched_row_row_i;

  if (HAS_ENC) begin : g_enc_port
    logic enc_last;

    // The encoder reads its rows in order, so the grant ends at row mb - 1
    assign enc_fire = enc_row_valid_i && enc_grant_q;
    assign enc_last = enc_row_row_i + ROW_W'(1) == hdr_q[enc_row_code_i].mb;
    assign enc_grant_d = active_q && enc_row_valid_i && !sched_row_valid_i
        && !(enc_fire && enc_last);
  end else begin : g_no_enc_port
    logic [CODE_W+ROW_W:0] unused_enc_port;

    assign enc_fire        = 1'b0;
    assign enc_grant_d     = 1'b0;
    assign unused_enc_port = {enc_row_valid_i, enc_row_code_i, enc_row_row_i};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sched_ready_q <= 1'b0;
      enc_grant_q   <= 1'b0;
    end else begin
      sched_ready_q <= !enc_grant_d;
      enc_grant_q   <= enc_grant_d;
    end
  end

  assign sched_row_ready_o = sched_ready_q;
  assign enc_row_ready_o   = enc_grant_q;

  // ===========================================================================
  // RAM port
  // ===========================================================================

  logic                       win_read;
  logic                       win_write;
  logic                       ram_en;
  logic                       ram_we;
  logic      [RAM_ADDR_W-1:0] ram_addr;
  logic      [RAM_ADDR_W-1:0] win_addr;
  code_row_t                  ram_wdata;
  code_row_t                  ram_rdata;

  assign ram_en   = row_fire || win_read || win_write;
  assign ram_we   = !row_fire && win_write;
  assign ram_addr = row_fire ? word_addr(row_code, row_row) : win_addr;

  erw_ram_sp #(
    .DEPTH(NUM_WORDS),
    .WIDTH(ROW_BITS)
  ) u_rows (
    .clk_i  (clk_i),
    .en_i   (ram_en),
    .we_i   (ram_we),
    .addr_i (ram_addr),
    .wdata_i(ram_wdata),
    .rdata_o(ram_rdata)
  );

  // ===========================================================================
  // Row data
  // ===========================================================================

  logic                     row_fresh_q;
  logic      [MAX_COLS-1:0] row_keep_q;
  code_row_t                row_live;
  code_row_t                row_hold_q;
  code_row_t                row_data;
  logic                     row_written;

  assign row_written = row_is_written(written_q, row_code, row_row);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_fresh_q <= 1'b0;
      row_keep_q  <= '0;
    end else begin
      row_fresh_q <= row_fire;
      if (row_fire) begin
        row_keep_q <= row_written ? col_mask(hdr_q[row_code].nb) : '0;
      end
    end
  end

  // Blocks at or beyond nb are cleared so the row is usable as it is
  always_comb begin
    for (int j = 0; j < MAX_COLS; j++) begin
      row_live[j] = row_keep_q[j] ? ram_rdata[j] : '0;
    end
  end

  // Window accesses reuse the RAM output, so the last row is held aside
  always_ff @(posedge clk_i) begin
    if (row_fresh_q) begin
      row_hold_q <= row_live;
    end
  end

  assign row_data         = row_fresh_q ? row_live : row_hold_q;
  assign sched_row_data_o = row_data;
  assign enc_row_data_o   = row_data;

  // ===========================================================================
  // Commit checks
  // ===========================================================================

  logic      [   ROW_W-1:0] check_count_q;
  logic      [   ROW_W-1:0] issue_count_q;
  logic                     check_pending_q;
  logic                     check_written_q;
  logic      [MAX_COLS-1:0] check_keep_q;
  logic                     commit_ok_q;
  logic                     hdr_ok;
  logic      [   NZ8_W-1:0] nz8;
  logic                     row_ok;
  code_row_t                check_row;
  logic      [MAX_COLS-1:0] check_present;
  logic      [MAX_COLS-1:0] check_bad;

  // Header rules of the entry being committed
  always_comb begin
    nz8 = NZ8_W'(cur_hdr.nb) * NZ8_W'(cur_hdr.z[Z_W-1:3]);
    hdr_ok = (!cur_hdr.q32 || HAS_GF32)
        && cur_hdr.z[2:0] == '0
        && cur_hdr.z != '0
        && cur_hdr.z <= (cur_hdr.q32 ? Z_MAX32 : Z_MAX4)
        && cur_hdr.nb >= NB_MIN
        && cur_hdr.nb <= NB_MAX
        && cur_hdr.mb != '0
        && cur_hdr.mb <= ROW_W'(MAX_ROWS)
        && NB_W'(cur_hdr.mb) < cur_hdr.nb
        && nz8 <= (cur_hdr.q32 ? NZ8_MAX32 : NZ8_MAX4);
  end

  // Block rules of the row read in the previous cycle
  always_comb begin
    check_row = check_written_q ? ram_rdata : '0;
    for (int j = 0; j < MAX_COLS; j++) begin
      check_present[j] = check_row[j].present && check_keep_q[j];
      check_bad[j] = check_present[j]
          && (check_row[j].shift >= cur_hdr.z
              || check_row[j].coef == '0
              || (!cur_hdr.q32 && check_row[j].coef > COEF_MAX4));
    end
    row_ok = !(|check_bad) && at_least_two(check_present);
  end

  // ===========================================================================
  // Control
  // ===========================================================================

  logic                        blk_live;
  logic      [      ROW_W-1:0] win_row;
  code_row_t                   merged;
  code_row_t                   merge_q;
  logic                        rsp_valid_q;
  ct_rsp_t                     rsp_q;
  logic                        refused_pulse_q;
  code_blk_t                   rd_blk;
  logic      [AXIL_DATA_W-1:0] hdr_word;
  logic      [AXIL_DATA_W-1:0] blk_word;

  // Read words in the window layout
  assign rd_blk = ram_rdata[req_col];
  assign hdr_word = AXIL_DATA_W'({cur_hdr.mb, 2'b0, cur_hdr.nb, cur_hdr.z, 7'b0, cur_hdr.q32});
  assign blk_word = AXIL_DATA_W'({rd_blk.present, 2'b0, rd_blk.coef, rd_blk.shift});

  assign blk_live = row_is_written(written_q, req_code, win_row);
  assign win_read  = !row_fire
      && ((state_q == ST_BLK_READ)
          || (state_q == ST_ROWS && issue_count_q != cur_hdr.mb));
  assign win_write = !row_fire && state_q == ST_BLK_WRITE && !req_locked;
  assign win_row = state_q == ST_ROWS ? issue_count_q : req_row;
  assign win_addr = word_addr(req_code, win_row);

  // Block write merges into the stored row, or into zeros if it was never written
  always_comb begin
    merged                  = blk_live ? ram_rdata : '0;
    merged[req_col].present = req_q.wdata[15];
    merged[req_col].coef    = req_q.wdata[8+:GF_W];
    merged[req_col].shift   = req_q.wdata[Z_W-1:0];
  end

  // The merged row waits here for a cycle without a row read
  always_ff @(posedge clk_i) begin
    if (state_q == ST_BLK_DATA) begin
      merge_q <= merged;
    end
  end

  assign ram_wdata = merge_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= ST_IDLE;
      hdr_q           <= '0;
      valid_q         <= '0;
      refused_q       <= '0;
      written_q       <= '0;
      rsp_valid_q     <= 1'b0;
      rsp_q           <= '0;
      refused_pulse_q <= 1'b0;
      issue_count_q   <= '0;
      check_count_q   <= '0;
      check_pending_q <= 1'b0;
      check_written_q <= 1'b0;
      check_keep_q    <= '0;
      commit_ok_q     <= 1'b0;
    end else begin
      rsp_valid_q     <= 1'b0;
      refused_pulse_q <= 1'b0;
      check_pending_q <= win_read && state_q == ST_ROWS;

      unique case (state_q)
        ST_IDLE: begin
          if (req_fire) begin
            state_q <= ST_DECODE;
          end
        end

        ST_DECODE: begin
          rsp_q <= '0;
          if (req_hdr) begin
            state_q     <= ST_IDLE;
            rsp_valid_q <= 1'b1;
            if (!req_q.write) begin
              rsp_q.rdata <= hdr_word;
            end else if (req_locked) begin
              rsp_q.err <= 1'b1;
            end else begin
              hdr_q[req_code]     <= req_hdr_val;
              valid_q[req_code]   <= 1'b0;
              refused_q[req_code] <= 1'b0;
            end
          end else if (req_cmd) begin
            if (!req_q.write) begin
              state_q     <= ST_IDLE;
              rsp_valid_q <= 1'b1;
              rsp_q.rdata <= AXIL_DATA_W'({refused_q[req_code], req_locked, valid_q[req_code]});
            end else if (req_locked || !req_q.wdata[0]) begin
              state_q     <= ST_IDLE;
              rsp_valid_q <= 1'b1;
              rsp_q.err   <= req_locked;
            end else begin
              state_q       <= hdr_ok ? ST_ROWS : ST_FINISH;
              commit_ok_q   <= hdr_ok;
              issue_count_q <= '0;
              check_count_q <= '0;
              check_keep_q  <= col_mask(cur_hdr.nb);
            end
          end else if (req_blk) begin
            state_q <= ST_BLK_READ;
          end else begin
            state_q     <= ST_IDLE;
            rsp_valid_q <= 1'b1;
            rsp_q.err   <= 1'b1;
          end
        end

        ST_BLK_READ: begin
          if (win_read) begin
            state_q <= ST_BLK_DATA;
          end
        end

        ST_BLK_DATA: begin
          if (req_q.write) begin
            state_q <= ST_BLK_WRITE;
          end else begin
            state_q     <= ST_IDLE;
            rsp_valid_q <= 1'b1;
            if (blk_live) begin
              rsp_q.rdata <= blk_word;
            end
          end
        end

        // The lock is sampled in the cycle the row is written
        ST_BLK_WRITE: begin
          if (req_locked) begin
            state_q     <= ST_IDLE;
            rsp_valid_q <= 1'b1;
            rsp_q.err   <= 1'b1;
          end else if (win_write) begin
            state_q             <= ST_IDLE;
            rsp_valid_q         <= 1'b1;
            written_q[win_addr] <= 1'b1;
            valid_q[req_code]   <= 1'b0;
            refused_q[req_code] <= 1'b0;
          end
        end

        ST_ROWS: begin
          if (win_read) begin
            issue_count_q   <= issue_count_q + ROW_W'(1);
            check_written_q <= blk_live;
          end
          if (check_pending_q) begin
            check_count_q <= check_count_q + ROW_W'(1);
            if (!row_ok) begin
              commit_ok_q <= 1'b0;
            end
          end
          if (check_pending_q && check_count_q + ROW_W'(1) == cur_hdr.mb) begin
            state_q <= ST_FINISH;
          end
        end

        // The lock is sampled in the cycle the result is stored
        ST_FINISH: begin
          state_q     <= ST_IDLE;
          rsp_valid_q <= 1'b1;
          if (req_locked) begin
            rsp_q.err <= 1'b1;
          end else begin
            valid_q[req_code]   <= commit_ok_q;
            refused_q[req_code] <= !commit_ok_q;
            refused_pulse_q     <= !commit_ok_q;
          end
        end

        default: state_q <= ST_IDLE;
      endcase
    end
  end

  // ===========================================================================
  // Staircase check for encoding
  // ===========================================================================

  logic [NUM_CODES-1:0] enc_ok_q;

  if (HAS_ENC) begin : g_stair
    logic            stair_ok_q;
    logic            stair_ok;
    logic [NB_W-1:0] parity_first;
    logic [NB_W-1:0] stair_col;

    assign parity_first = cur_hdr.nb - NB_W'(cur_hdr.mb);
    assign stair_col    = parity_first + NB_W'(check_count_q);

    // Parity columns of row l: column l, and column l - 1 below row 0
    always_comb begin
      stair_ok = 1'b1;
      for (int j = 0; j < MAX_COLS; j++) begin
        if (NB_W'(j) >= parity_first && NB_W'(j) < cur_hdr.nb) begin
          if (check_present[j] != (NB_W'(j) == stair_col ||
                                   (check_count_q != '0 && NB_W'(j) + NB_W'(1) == stair_col))) begin
            stair_ok = 1'b0;
          end
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        enc_ok_q   <= '0;
        stair_ok_q <= 1'b0;
      end else begin
        if (state_q == ST_DECODE && req_cmd && req_q.write && !req_locked && req_q.wdata[0]) begin
          stair_ok_q <= 1'b1;
        end else if (state_q == ST_ROWS && check_pending_q && !stair_ok) begin
          stair_ok_q <= 1'b0;
        end
        if (state_q == ST_FINISH && !req_locked) begin
          enc_ok_q[req_code] <= commit_ok_q && stair_ok_q;
        end else if ((state_q == ST_DECODE && req_hdr && req_q.write && !req_locked) ||
                     (state_q == ST_BLK_WRITE && win_write)) begin
          enc_ok_q[req_code] <= 1'b0;
        end
      end
    end
  end else begin : g_no_stair
    assign enc_ok_q = '0;
  end

  always_ff @(posedge clk_i) begin
    if (req_fire) begin
      req_q <= ct_req_i;
    end
  end

  assign ct_rsp_valid_o = rsp_valid_q;
  assign ct_rsp_o       = rsp_q;
  assign refused_o      = refused_pulse_q;
  assign valid_o        = valid_q;
  assign hdr_o          = hdr_q;
  assign enc_ok_o       = enc_ok_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `ERW_ASSERT_HANDSHAKE(a_req_hs, ct_req_valid_i, ct_req_ready_o, ct_req_i)
  `ERW_ASSERT(a_rsp_in_flight, ct_rsp_valid_o |-> $past(state_q) != ST_IDLE)
  `ERW_ASSERT(a_locked_ram, ram_en && ram_we |-> !lock_i[req_code])
  `ERW_ASSERT_KNOWN(a_lock_known, 1'b1, lock_i)

  // Row ports
  `ERW_ASSERT(a_sched_row_in_range, sched_row_valid_i |-> sched_row_row_i < ROW_W'(MAX_ROWS))
  `ERW_ASSERT(a_enc_row_in_range, enc_row_valid_i |-> enc_row_row_i < ROW_W'(MAX_ROWS))
  `ERW_ASSERT_KNOWN(a_sched_row_req_known, 1'b1, sched_row_valid_i)
  `ERW_ASSERT_KNOWN(a_enc_row_req_known, 1'b1, enc_row_valid_i)
  `ERW_ASSERT_KNOWN(a_sched_row_addr_known, sched_row_valid_i, {sched_row_code_i, sched_row_row_i})
  `ERW_ASSERT_KNOWN(a_enc_row_addr_known, enc_row_valid_i, {enc_row_code_i, enc_row_row_i})
  `ERW_ASSERT(a_row_one_port, !(sched_fire && enc_fire))
  `ERW_ASSERT(a_row_grant, sched_ready_q == (active_q && !enc_grant_q))

  // A length error in the encoder may withdraw its request, so only the
  // code and row are checked while it waits
  `ERW_ASSERT(a_enc_row_hold, enc_row_valid_i && !enc_row_ready_o |=> !enc_row_valid_i || $stable
                              ({enc_row_code_i, enc_row_row_i}))

  for (genvar c = 0; c < NUM_CODES; c++) begin : g_lock_check
    `ERW_ASSERT(a_locked_hdr, lock_i[c] |=> $stable(hdr_q[c]))
    `ERW_ASSERT(a_locked_flags, lock_i[c] |=> $stable({valid_q[c], refused_q[c]}))
    `ERW_ASSERT(a_locked_rows, lock_i[c] |=> $stable(written_q[c*MAX_ROWS+:MAX_ROWS]))
  end

endmodule
