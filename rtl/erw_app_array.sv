// =============================================================================
// erw_app_array.sv : APP register array of one context
// =============================================================================

`include "erw_assert.svh"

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
  logic [LANES-1:0][APP_SLOT_W-1:0]                            mem_q   [MAX_COLS][ROWS];

  // ===========================================================================
  // Row hits and cell data of the word writes
  // ===========================================================================

  logic [      1:0][      ROWS-1:0]                            ld_row;
  logic [      1:0][    GROUPS-1:0][LANES-1:0][APP_SLOT_W-1:0] ld_cell;

  if (HAS_GF32) begin : g_load32
    always_comb begin
      for (int port = 0; port < 2; port++) begin
        for (int row = 0; row < ROWS; row++) begin
          ld_row[port][row] = ld_q32_i ? (ld_word_i[port] == WORD_W'(row % WORDS32))
                                       : (ld_word_i[port] == WORD_W'(row));
        end
        for (int group = 0; group < GROUPS; group++) begin
          for (int slot = 0; slot < LANES; slot++) begin
            ld_cell[port][group][slot] =
                ld_data_i[port][slot][APP_SLOT_W*(ld_q32_i ? group : 0)+:APP_SLOT_W];
          end
        end
      end
    end
  end else begin : g_load4
    always_comb begin
      for (int port = 0; port < 2; port++) begin
        for (int row = 0; row < ROWS; row++) begin
          ld_row[port][row] = ld_word_i[port] == WORD_W'(row);
        end
        for (int group = 0; group < GROUPS; group++) begin
          for (int slot = 0; slot < LANES; slot++) begin
            ld_cell[port][group][slot] = ld_data_i[port][slot][APP_SLOT_W-1:0];
          end
        end
      end
    end

    logic unused_q32;
    assign unused_q32 = ^{ld_q32_i, wr_q32_i};
  end

  if (!HAS_HARQ) begin : g_no_load
    logic unused_load;
    assign unused_load = ^{hl_valid_i, hl_q32_i, hl_group_i, hl_row_en_i, hl_data_i};
  end

  // ===========================================================================
  // Writes, one bank at a time
  // ===========================================================================

  // Word writes and the decode write never meet on one context, and the two
  // word writes never share a symbol. A bank is updated a whole row at a time
  // and only in a cycle that aims a write source at it, because the
  // simulation model of a per-cell update is too large to compile.
  for (genvar bank = 0; bank < MAX_COLS; bank++) begin : g_bank
    logic [1:0] ld_hit;
    logic       bank_write;

    always_comb begin
      for (int port = 0; port < 2; port++) begin
        ld_hit[port] = ld_valid_i[port] && ld_bank_i[port] == COL_W'(bank);
      end
    end

    assign bank_write = (|ld_hit) || (HAS_HARQ && hl_valid_i) || wr_en_i[bank];

    always_ff @(posedge clk_i) begin
      if (bank_write) begin
        for (int row = 0; row < ROWS; row++) begin
          logic [ LANES-1:0][APP_SLOT_W-1:0] row_value;
          logic [ LANES-1:0]                 row_write;
          logic [ LANES-1:0]                 hl_hit;
          logic [ LANES-1:0][APP_SLOT_W-1:0] hl_cell;
          logic                              wr_q32;
          logic [WORD_W-1:0]                 wr_word;
          int                                wr_chunk;
          int                                word_row;

          // Process load of this row
          hl_hit   = '0;
          hl_cell  = '0;
          word_row = bank * BANK_WORDS + row;
          if (HAS_HARQ && HAS_GF32 && hl_q32_i) begin
            for (int slot = 0; slot < LANES; slot++) begin
              hl_hit[slot]  = hl_valid_i && hl_row_en_i[slot] &&
                  hl_group_i == HARQ_GROUP_W'(bank * WORDS32 + row % WORDS32);
              hl_cell[slot] = hl_data_i[slot][APP_SLOT_W*(row/WORDS32)+:APP_SLOT_W];
            end
          end else if (HAS_HARQ && row < BANK_WORDS) begin
            for (int slot = 0; slot < LANES; slot++) begin
              hl_hit[slot]  = hl_valid_i && hl_row_en_i[word_row%HARQ_MACROS] &&
                  hl_group_i == HARQ_GROUP_W'(word_row / HARQ_MACROS);
              hl_cell[slot] = hl_data_i[word_row%HARQ_MACROS][APP_SLOT_W*slot+:APP_SLOT_W];
            end
          end

          // Cells by write priority
          wr_q32    = HAS_GF32 && wr_q32_i[bank];
          wr_word   = wr_q32 ? WORD_W'(row % WORDS32) : WORD_W'(row);
          wr_chunk  = wr_q32 ? row / WORDS32 : 0;
          row_value = mem_q[bank][row];
          row_write = '0;
          for (int slot = 0; slot < LANES; slot++) begin
            row_write[slot] = 1'b1;
            if (ld_hit[1] && ld_lane_en_i[1][slot] && ld_row[1][row]) begin
              row_value[slot] = ld_cell[1][row/WORDS32][slot];
            end else if (ld_hit[0] && ld_lane_en_i[0][slot] && ld_row[0][row]) begin
              row_value[slot] = ld_cell[0][row/WORDS32][slot];
            end else if (hl_hit[slot]) begin
              row_value[slot] = hl_cell[slot];
            end else if (wr_en_i[bank] && wr_word_i[bank][slot] == wr_word) begin
              row_value[slot] = wr_data_i[bank][slot][APP_SLOT_W*wr_chunk+:APP_SLOT_W];
            end else begin
              row_write[slot] = 1'b0;
            end
          end

          if (|row_write) begin
            mem_q[bank][row] <= row_value;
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

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // The array has no reset. Its checks skip the first edge, at which the
  // registers that drive it can still hold their start-up state.
  logic                rst_ni;
  logic [MAX_COLS-1:0] wr_in_range;
  logic                ld_same_word;

  assign rst_ni = 1'b1;
  assign ld_same_word = &ld_valid_i && ld_bank_i[0] == ld_bank_i[1] && ld_word_i[0] == ld_word_i[1];

  // Word range of a write
  always_comb begin
    for (int bank = 0; bank < MAX_COLS; bank++) begin
      wr_in_range[bank] = 1'b1;
      for (int slot = 0; slot < LANES; slot++) begin
        if (HAS_GF32 && wr_q32_i[bank]) begin
          wr_in_range[bank] &= int'(wr_word_i[bank][slot]) < WORDS32;
        end else begin
          wr_in_range[bank] &= int'(wr_word_i[bank][slot]) < BANK_WORDS;
        end
      end
    end
  end

  // Write sources
  `ERW_ASSERT(a_load_decode_apart, (1'b1 ##1 (|ld_valid_i)) |-> !(|wr_en_i))
  `ERW_ASSERT(a_loads_disjoint,
              (1'b1 ##1 ld_same_word) |-> (ld_lane_en_i[0] & ld_lane_en_i[1]) == '0)

  // Write ranges
  for (genvar port = 0; port < 2; port++) begin : g_ld_checks
    `ERW_ASSERT(a_ld_range,
                (1'b1 ##1 ld_valid_i[port]) |-> int'(ld_bank_i[port]) < MAX_COLS &&
                int'(ld_word_i[port]) < (HAS_GF32 && ld_q32_i ? WORDS32 : BANK_WORDS))
  end

  for (genvar bank = 0; bank < MAX_COLS; bank++) begin : g_wr_checks
    `ERW_ASSERT(a_wr_range, (1'b1 ##1 wr_en_i[bank]) |-> wr_in_range[bank])
  end

  if (HAS_HARQ) begin : g_hl_checks
    `ERW_ASSERT(a_hl_range,
                (1'b1 ##1 hl_valid_i) |-> int'(hl_group_i) <
                (HAS_GF32 && hl_q32_i ? MAX_COLS * WORDS32 : MAX_COLS * BANK_WORDS / HARQ_MACROS))
  end

  // The read ports carry no valid, and an idle one may hold any address, such
  // as the decode read words of erw_qmem, which have no reset, before the
  // first issue. Their range is therefore not checked here.
`endif

endmodule
