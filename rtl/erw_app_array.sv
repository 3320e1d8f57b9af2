// =============================================================================
// erw_app_array.sv : APP register array of one context
// =============================================================================

module erw_app_array
  import erw_pkg::*;
(
  input logic clk_i,

  // ---------------------------------------------------------------------------
  // Decode read, one word per slot of every bank
  // ---------------------------------------------------------------------------
  input  logic [MAX_COLS-1:0][LANES-1:0][WORD_W-1:0] rd_word_i,
  output logic [MAX_COLS-1:0][LANES-1:0][ SYM_W-1:0] rd_data_o,

  // ---------------------------------------------------------------------------
  // Decode write, one word per slot of every bank
  // ---------------------------------------------------------------------------
  input logic [MAX_COLS-1:0]                        wr_q32_i,
  input logic [MAX_COLS-1:0]                        wr_en_i,
  input logic [MAX_COLS-1:0][LANES-1:0][WORD_W-1:0] wr_word_i,
  input logic [MAX_COLS-1:0][LANES-1:0][ SYM_W-1:0] wr_data_i,

  // ---------------------------------------------------------------------------
  // Word writes and reads
  // ---------------------------------------------------------------------------
  input logic [1:0]                        ld_valid_i,
  input logic                              ld_q32_i,
  input logic [1:0][ COL_W-1:0]            ld_bank_i,
  input logic [1:0][WORD_W-1:0]            ld_word_i,
  input logic [1:0][ LANES-1:0]            ld_lane_en_i,
  input logic [1:0][ LANES-1:0][SYM_W-1:0] ld_data_i,

  // ---------------------------------------------------------------------------
  // Load of eight HARQ process rows
  // ---------------------------------------------------------------------------
  input logic                                    hl_valid_i,
  input logic                                    hl_q32_i,
  input logic [HARQ_GROUP_W-1:0]                 hl_group_i,
  input logic [ HARQ_MACROS-1:0]                 hl_row_en_i,
  input logic [ HARQ_MACROS-1:0][HARQ_ROW_W-1:0] hl_data_i,

  input  logic [1:0][ COL_W-1:0]            lr_bank_i,
  input  logic [1:0][WORD_W-1:0]            lr_word_i,
  output logic [1:0][ LANES-1:0][SYM_W-1:0] lr_data_o,

  // ---------------------------------------------------------------------------
  // Hard decisions of one bank
  // ---------------------------------------------------------------------------
  input  logic [COL_W-1:0]           hd_bank_i,
  output logic [MAX_Z-1:0][GF_W-1:0] hd_o
);

  // A bank is ROWS rows of eight 32-bit cells. Row r is GF(4) word r and,
  // with GF(32) built, also chunk r / WORDS32 of GF(32) word r mod WORDS32,
  // so byte 0 of every symbol (its hard decision) sits where both fields
  // expect it.
  localparam int WORDS32 = MAX_Z32 / LANES;
  localparam int WORD32_W = $clog2(WORDS32);
  localparam int CHUNKS = SYM_W / APP_SLOT_W;
  localparam int ROWS = HAS_GF32 ? CHUNKS * WORDS32 : BANK_WORDS;
  localparam int GROUPS = ROWS / WORDS32;

  // Writes use constant indexes only, so synthesis builds flops and no memory
  logic [APP_SLOT_W-1:0]                                        mem_q   [MAX_COLS][ROWS][LANES];

  // ===========================================================================
  // Row hits and cell data of every write source
  // ===========================================================================

  logic [           1:0][ ROWS-1:0]                             ld_row;
  logic [           1:0][LANES-1:0][GROUPS-1:0][APP_SLOT_W-1:0] ld_cell;
  logic [  MAX_COLS-1:0][LANES-1:0][  ROWS-1:0]                 wr_row;
  logic [  MAX_COLS-1:0][LANES-1:0][GROUPS-1:0][APP_SLOT_W-1:0] wr_cell;

  if (HAS_GF32) begin : g_write32
    always_comb begin
      for (int row = 0; row < ROWS; row++) begin
        for (int port = 0; port < 2; port++) begin
          ld_row[port][row] = ld_q32_i ? (ld_word_i[port] == WORD_W'(row % WORDS32))
                                       : (ld_word_i[port] == WORD_W'(row));
        end
        for (int bank = 0; bank < MAX_COLS; bank++) begin
          for (int slot = 0; slot < LANES; slot++) begin
            wr_row[bank][slot][row] =
                wr_q32_i[bank] ? (wr_word_i[bank][slot] == WORD_W'(row % WORDS32))
                               : (wr_word_i[bank][slot] == WORD_W'(row));
          end
        end
      end
      for (int group = 0; group < GROUPS; group++) begin
        for (int slot = 0; slot < LANES; slot++) begin
          for (int port = 0; port < 2; port++) begin
            ld_cell[port][slot][group] =
                ld_data_i[port][slot][APP_SLOT_W*(ld_q32_i ? group : 0)+:APP_SLOT_W];
          end
          for (int bank = 0; bank < MAX_COLS; bank++) begin
            wr_cell[bank][slot][group] =
                wr_data_i[bank][slot][APP_SLOT_W*(wr_q32_i[bank] ? group : 0)+:APP_SLOT_W];
          end
        end
      end
    end
  end else begin : g_write4
    always_comb begin
      for (int row = 0; row < ROWS; row++) begin
        for (int port = 0; port < 2; port++) begin
          ld_row[port][row] = ld_word_i[port] == WORD_W'(row);
        end
        for (int bank = 0; bank < MAX_COLS; bank++) begin
          for (int slot = 0; slot < LANES; slot++) begin
            wr_row[bank][slot][row] = wr_word_i[bank][slot] == WORD_W'(row);
          end
        end
      end
      for (int group = 0; group < GROUPS; group++) begin
        for (int slot = 0; slot < LANES; slot++) begin
          for (int port = 0; port < 2; port++) begin
            ld_cell[port][slot][group] = ld_data_i[port][slot][APP_SLOT_W-1:0];
          end
          for (int bank = 0; bank < MAX_COLS; bank++) begin
            wr_cell[bank][slot][group] = wr_data_i[bank][slot][APP_SLOT_W-1:0];
          end
        end
      end
    end

    logic unused_q32;
    assign unused_q32 = ^{ld_q32_i, wr_q32_i};
  end

  // ===========================================================================
  // Process load hits
  // ===========================================================================

  // Every cell has one fixed row of the process, so a load group selects its
  // cells by one compare and no data is steered
  logic [MAX_COLS-1:0][ROWS-1:0][LANES-1:0]                 hl_hit;
  logic [MAX_COLS-1:0][ROWS-1:0][LANES-1:0][APP_SLOT_W-1:0] hl_cell;

  if (HAS_HARQ) begin : g_load
    always_comb begin
      for (int bank = 0; bank < MAX_COLS; bank++) begin
        for (int row = 0; row < ROWS; row++) begin
          for (int slot = 0; slot < LANES; slot++) begin
            int word_row;
            hl_hit[bank][row][slot]  = 1'b0;
            hl_cell[bank][row][slot] = '0;
            word_row                 = bank * BANK_WORDS + row;
            if (HAS_GF32 && hl_q32_i) begin
              hl_hit[bank][row][slot]  = hl_valid_i && hl_row_en_i[slot] &&
                  hl_group_i == HARQ_GROUP_W'(bank * WORDS32 + row % WORDS32);
              hl_cell[bank][row][slot] = hl_data_i[slot][APP_SLOT_W*(row/WORDS32)+:APP_SLOT_W];
            end else if (row < BANK_WORDS) begin
              hl_hit[bank][row][slot]  = hl_valid_i && hl_row_en_i[word_row%HARQ_MACROS] &&
                  hl_group_i == HARQ_GROUP_W'(word_row / HARQ_MACROS);
              hl_cell[bank][row][slot] =
                  hl_data_i[word_row%HARQ_MACROS][APP_SLOT_W*slot+:APP_SLOT_W];
            end
          end
        end
      end
    end
  end else begin : g_no_load
    always_comb begin
      for (int bank = 0; bank < MAX_COLS; bank++) begin
        for (int row = 0; row < ROWS; row++) begin
          hl_hit[bank][row]  = '0;
          hl_cell[bank][row] = '0;
        end
      end
    end

    logic unused_load;
    assign unused_load = ^{hl_valid_i, hl_q32_i, hl_group_i, hl_row_en_i, hl_data_i};
  end

  // ===========================================================================
  // Writes
  // ===========================================================================

  // Word writes and the decode write never meet on one context, and the two
  // word writes never share a symbol
  always_ff @(posedge clk_i) begin
    for (int bank = 0; bank < MAX_COLS; bank++) begin
      for (int row = 0; row < ROWS; row++) begin
        for (int slot = 0; slot < LANES; slot++) begin
          if (ld_valid_i[1] && ld_lane_en_i[1][slot] && ld_bank_i[1] == COL_W'(bank)
              && ld_row[1][row]) begin
            mem_q[bank][row][slot] <= ld_cell[1][slot][row/WORDS32];
          end else if (ld_valid_i[0] && ld_lane_en_i[0][slot] && ld_bank_i[0] == COL_W'(bank)
                       && ld_row[0][row]) begin
            mem_q[bank][row][slot] <= ld_cell[0][slot][row/WORDS32];
          end else if (hl_hit[bank][row][slot]) begin
            mem_q[bank][row][slot] <= hl_cell[bank][row][slot];
          end else if (wr_en_i[bank] && wr_row[bank][slot][row]) begin
            mem_q[bank][row][slot] <= wr_cell[bank][slot][row/WORDS32];
          end
        end
      end
    end
  end

  // ===========================================================================
  // Reads
  // ===========================================================================

  // Chunk 0 of a slot is the GF(4) word read. Addresses past the last row
  // read as zero, so simulation and netlist agree on them.
  always_comb begin
    for (int bank = 0; bank < MAX_COLS; bank++) begin
      for (int slot = 0; slot < LANES; slot++) begin
        rd_data_o[bank][slot] = '0;
        if (int'(rd_word_i[bank][slot]) < ROWS) begin
          rd_data_o[bank][slot][APP_SLOT_W-1:0] = mem_q[bank][rd_word_i[bank][slot]][slot];
        end
      end
    end
    for (int port = 0; port < 2; port++) begin
      for (int slot = 0; slot < LANES; slot++) begin
        lr_data_o[port][slot] = '0;
        if (int'(lr_word_i[port]) < ROWS) begin
          lr_data_o[port][slot][APP_SLOT_W-1:0] = mem_q[lr_bank_i[port]][lr_word_i[port]][slot];
        end
      end
    end
    for (int sym = 0; sym < MAX_Z; sym++) begin
      hd_o[sym] = mem_q[hd_bank_i][sym/LANES][sym%LANES][GF_W-1:0];
    end

    // Upper chunks of GF(32) words, defined only for GF(32) reads
    for (int chunk = 1; chunk < CHUNKS; chunk++) begin
      for (int slot = 0; slot < LANES; slot++) begin
        for (int bank = 0; bank < MAX_COLS; bank++) begin
          rd_data_o[bank][slot][APP_SLOT_W*chunk+:APP_SLOT_W] =
              mem_q[bank][WORDS32*chunk+int'(rd_word_i[bank][slot][WORD32_W-1:0])][slot];
        end
        for (int port = 0; port < 2; port++) begin
          lr_data_o[port][slot][APP_SLOT_W*chunk+:APP_SLOT_W] =
              mem_q[lr_bank_i[port]][WORDS32*chunk+int'(lr_word_i[port][WORD32_W-1:0])][slot];
        end
      end
    end
  end

endmodule
