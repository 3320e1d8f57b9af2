// =============================================================================
// erw_app_array.sv : APP register array of one context
// =============================================================================

module erw_app_array
  import erw_pkg::*;
(
  input  logic                                      clk_i,

  // ---------------------------------------------------------------------------
  // Decode reads, words w and w2 of every bank
  // ---------------------------------------------------------------------------
  input  logic [MAX_COLS-1:0][WORD_W-1:0]           rd_word_i,
  input  logic [MAX_COLS-1:0][WORD_W-1:0]           rd_word2_i,
  output logic [MAX_COLS-1:0][LANES-1:0][SYM_W-1:0] rd_data_o,
  output logic [MAX_COLS-1:0][LANES-1:0][SYM_W-1:0] rd_data2_o,

  // ---------------------------------------------------------------------------
  // Decode write, one slot vector into words w and w2 of every bank
  // ---------------------------------------------------------------------------
  input  logic [MAX_COLS-1:0][WORD_W-1:0]           wr_word_i,
  input  logic [MAX_COLS-1:0][WORD_W-1:0]           wr_word2_i,
  input  logic [MAX_COLS-1:0][LANES-1:0]            wr_en_i,
  input  logic [MAX_COLS-1:0][LANES-1:0]            wr_en2_i,
  input  logic [MAX_COLS-1:0][LANES-1:0][SYM_W-1:0] wr_data_i,

  // ---------------------------------------------------------------------------
  // Word writes and reads
  // ---------------------------------------------------------------------------
  input  logic [1:0]                                ld_valid_i,
  input  logic [1:0][COL_W-1:0]                     ld_bank_i,
  input  logic [1:0][WORD_W-1:0]                    ld_word_i,
  input  logic [1:0][LANES-1:0]                     ld_lane_en_i,
  input  logic [1:0][LANES-1:0][SYM_W-1:0]          ld_data_i,

  input  logic [1:0][COL_W-1:0]                     lr_bank_i,
  input  logic [1:0][WORD_W-1:0]                    lr_word_i,
  output logic [1:0][LANES-1:0][SYM_W-1:0]          lr_data_o,

  // ---------------------------------------------------------------------------
  // Hard decisions of one bank
  // ---------------------------------------------------------------------------
  input  logic [COL_W-1:0]                          hd_bank_i,
  output logic [MAX_Z-1:0][GF_W-1:0]                hd_o
);

  // Writes use constant indexes only, so synthesis builds flops and no memory.
  // Only the GF(4) part of a slot is kept until the GF(32) datapath exists.
  logic [APP_SLOT_W-1:0] mem_q[MAX_COLS][BANK_WORDS][LANES];

  // ===========================================================================
  // Writes
  // ===========================================================================

  // Word writes and the decode write never meet on one context, and the two
  // word writes never share a symbol
  always_ff @(posedge clk_i) begin
    for (int bank = 0; bank < MAX_COLS; bank++) begin
      for (int word = 0; word < BANK_WORDS; word++) begin
        for (int slot = 0; slot < LANES; slot++) begin
          if (ld_valid_i[1] && ld_lane_en_i[1][slot] && ld_bank_i[1] == COL_W'(bank)
              && ld_word_i[1] == WORD_W'(word)) begin
            mem_q[bank][word][slot] <= ld_data_i[1][slot][APP_SLOT_W-1:0];
          end else if (ld_valid_i[0] && ld_lane_en_i[0][slot] && ld_bank_i[0] == COL_W'(bank)
                       && ld_word_i[0] == WORD_W'(word)) begin
            mem_q[bank][word][slot] <= ld_data_i[0][slot][APP_SLOT_W-1:0];
          end else if ((wr_en_i[bank][slot] && wr_word_i[bank] == WORD_W'(word))
                       || (wr_en2_i[bank][slot] && wr_word2_i[bank] == WORD_W'(word))) begin
            mem_q[bank][word][slot] <= wr_data_i[bank][slot][APP_SLOT_W-1:0];
          end
        end
      end
    end
  end

  // ===========================================================================
  // Reads
  // ===========================================================================

  // Addresses past the last word read as zero, so simulation and netlist
  // agree on them
  always_comb begin
    for (int bank = 0; bank < MAX_COLS; bank++) begin
      for (int slot = 0; slot < LANES; slot++) begin
        rd_data_o[bank][slot]  = (rd_word_i[bank] < WORD_W'(BANK_WORDS))
                                 ? SYM_W'(mem_q[bank][rd_word_i[bank]][slot]) : '0;
        rd_data2_o[bank][slot] = (rd_word2_i[bank] < WORD_W'(BANK_WORDS))
                                 ? SYM_W'(mem_q[bank][rd_word2_i[bank]][slot]) : '0;
      end
    end
    for (int port = 0; port < 2; port++) begin
      for (int slot = 0; slot < LANES; slot++) begin
        lr_data_o[port][slot] = (lr_word_i[port] < WORD_W'(BANK_WORDS))
                                ? SYM_W'(mem_q[lr_bank_i[port]][lr_word_i[port]][slot]) : '0;
      end
    end
    for (int sym = 0; sym < MAX_Z; sym++) begin
      hd_o[sym] = mem_q[hd_bank_i][sym/LANES][sym%LANES][GF_W-1:0];
    end
  end

endmodule
