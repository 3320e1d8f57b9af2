// =============================================================================
// erw_app_array.sv : APP register array of one bank and context
// =============================================================================

`include "erw_assert.svh"

module erw_app_array
  import erw_pkg::*;
#(
  parameter int BANK = 0
) (
  input logic clk_i,

  // ---------------------------------------------------------------------------
  // Decode read, two cells per slot
  // ---------------------------------------------------------------------------
  input  logic                             rd_valid_i,
  input  logic                             rd_q32_i,
  input  logic [LANES-1:0][ APP_ROW_W-1:0] rd_row_i,
  output logic [LANES-1:0][APP_PART_W-1:0] rd_data_o,

  // ---------------------------------------------------------------------------
  // Decode write
  // ---------------------------------------------------------------------------
  input logic                             wr_en_i,
  input logic                             wr_q32_i,
  input logic [LANES-1:0][ APP_ROW_W-1:0] wr_row_i,
  input logic [LANES-1:0][APP_PART_W-1:0] wr_data_i,

  // ---------------------------------------------------------------------------
  // Word writes
  // ---------------------------------------------------------------------------
  input logic [1:0]                             ld_valid_i,
  input logic                                   ld_q32_i,
  input logic [1:0][ COL_W-1:0]                 ld_bank_i,
  input logic [1:0][WORD_W-1:0]                 ld_word_i,
  input logic [1:0][ LANES-1:0]                 ld_lane_en_i,
  input logic [1:0][ LANES-1:0][APP_SLOT_W-1:0] ld_data_i,
  input logic [1:0][ LANES-1:0][APP_PART_W-1:0] ld_part_i,

  // ---------------------------------------------------------------------------
  // Process load of eight HARQ rows
  // ---------------------------------------------------------------------------
  input logic                                    hl_valid_i,
  input logic                                    hl_q32_i,
  input logic [HARQ_GROUP_W-1:0]                 hl_group_i,
  input logic [ HARQ_MACROS-1:0]                 hl_row_en_i,
  input logic [ HARQ_MACROS-1:0][HARQ_ROW_W-1:0] hl_data_i,

  // ---------------------------------------------------------------------------
  // Word reads and hard decisions
  // ---------------------------------------------------------------------------
  input  logic [1:0]                                lr_valid_i,
  input  logic                                      lr_q32_i,
  input  logic [1:0][APP_ROW_W-1:0]                 lr_row_i,
  output logic [1:0][    LANES-1:0][APP_PART_W-1:0] lr_data_o,

  output logic [MAX_Z-1:0][GF_W-1:0] hd_o
);

  // Row r holds GF(4) word r. With GF(32) built, row (h * BEATS32 + b) *
  // WORDS32 + w also holds chunk h of the symbols of GF(32) word w of the
  // bank's beat-b column, so the lower half carries byte 0 of every GF(32)
  // symbol where the GF(4) hard decisions sit.
  localparam int WORDS32 = APP_WORDS32;
  localparam int HALF_ROWS = APP_HALF_ROWS;
  localparam int ROWS = APP_ROWS;
  localparam int PART_W = APP_PART_W;
  localparam int QUARTER = BANK / COLS_PER_BEAT;
  localparam int SLOT = BANK % COLS_PER_BEAT;

  // Writes use constant indexes only, so synthesis builds flops and no memory
  logic [LANES-1:0][APP_SLOT_W-1:0] mem_q[ROWS];

  // ===========================================================================
  // Row write sources
  // ===========================================================================

  // Constant per row: the GF(32) column and word it holds, and the GF(4)
  // process row of its word
  function automatic int row_chunk(input int row);
    return row / HALF_ROWS;
  endfunction

  function automatic int row_column32(input int row);
    return (row % HALF_ROWS) / WORDS32 * COLS_PER_BEAT + SLOT;
  endfunction

  function automatic int row_word32(input int row);
    return row % WORDS32;
  endfunction

  logic [1:0] ld_hit;
  logic       bank_write;

  always_comb begin
    for (int port = 0; port < 2; port++) begin
      if (HAS_GF32 && ld_q32_i) begin
        ld_hit[port] = ld_valid_i[port] &&
          ld_bank_i[port][$clog2(COLS_PER_BEAT)-1:0] == $clog2(COLS_PER_BEAT)'(SLOT);
      end else begin
        ld_hit[port] = ld_valid_i[port] && ld_bank_i[port] == COL_W'(BANK);
      end
    end
  end

  assign bank_write = (|ld_hit) || (HAS_HARQ && hl_valid_i) || wr_en_i;

  // ===========================================================================
  // Writes, one row at a time
  // ===========================================================================

  // Word writes and the decode write never meet on one context, and the two
  // word writes never share a symbol. The bank is updated a whole row at a
  // time and only in a cycle that aims a write source at it, because the
  // simulation model of a per-cell update is too large to compile.
  always_ff @(posedge clk_i) begin
    if (bank_write) begin
      for (int row = 0; row < ROWS; row++) begin
        logic [LANES-1:0][APP_SLOT_W-1:0]                 row_value;
        logic [LANES-1:0]                                 row_write;
        logic [      1:0]                                 ld_row;
        logic [      1:0][     LANES-1:0][APP_SLOT_W-1:0] ld_cell;
        logic [LANES-1:0]                                 hl_hit;
        logic [LANES-1:0][APP_SLOT_W-1:0]                 hl_cell;
        logic [LANES-1:0]                                 wr_hit;
        logic [LANES-1:0][APP_SLOT_W-1:0]                 wr_cell;
        int                                               word_row;

        // Word writes
        for (int port = 0; port < 2; port++) begin
          if (HAS_GF32 && ld_q32_i) begin
            ld_row[port] = row < 2 * HALF_ROWS && ld_bank_i[port] == COL_W'(row_column32(row)) &&
              ld_word_i[port] == WORD_W'(row_word32(row));
            for (int slot = 0; slot < LANES; slot++) begin
              ld_cell[port][slot] =
                ld_part_i[port][slot][APP_SLOT_W*(row_chunk(row)%2)+:APP_SLOT_W];
            end
          end else begin
            ld_row[port]  = row < BANK_WORDS && ld_word_i[port] == WORD_W'(row);
            ld_cell[port] = ld_data_i[port];
          end
        end

        // Process load
        hl_hit   = '0;
        hl_cell  = '0;
        word_row = BANK * BANK_WORDS + row;
        if (HAS_HARQ && HAS_GF32 && hl_q32_i) begin
          if (row < 2 * HALF_ROWS) begin
            for (int slot = 0; slot < LANES; slot++) begin
              hl_hit[slot]  = hl_valid_i && hl_row_en_i[slot] &&
                  hl_group_i == HARQ_GROUP_W'(row_column32(row) * WORDS32 + row_word32(row));
              hl_cell[slot] =
                hl_data_i[slot][QUARTER*PART_W+APP_SLOT_W*(row_chunk(row)%2)+:APP_SLOT_W];
            end
          end
        end else if (HAS_HARQ && row < BANK_WORDS) begin
          for (int slot = 0; slot < LANES; slot++) begin
            hl_hit[slot]  = hl_valid_i && hl_row_en_i[word_row%HARQ_MACROS] &&
                hl_group_i == HARQ_GROUP_W'(word_row / HARQ_MACROS);
            hl_cell[slot] = hl_data_i[word_row%HARQ_MACROS][APP_SLOT_W*slot+:APP_SLOT_W];
          end
        end

        // Decode write, both halves of a GF(32) row
        for (int slot = 0; slot < LANES; slot++) begin
          if (HAS_GF32 && wr_q32_i) begin
            wr_hit[slot] = wr_en_i && row < 2 * HALF_ROWS &&
                wr_row_i[slot] == APP_ROW_W'(row % HALF_ROWS);
            wr_cell[slot] = wr_data_i[slot][APP_SLOT_W*(row_chunk(row)%2)+:APP_SLOT_W];
          end else begin
            wr_hit[slot]  = wr_en_i && wr_row_i[slot] == APP_ROW_W'(row);
            wr_cell[slot] = wr_data_i[slot][APP_SLOT_W-1:0];
          end
        end

        // Cells by write priority
        row_value = mem_q[row];
        row_write = '0;
        for (int slot = 0; slot < LANES; slot++) begin
          row_write[slot] = 1'b1;
          if (ld_hit[1] && ld_lane_en_i[1][slot] && ld_row[1]) begin
            row_value[slot] = ld_cell[1][slot];
          end else if (ld_hit[0] && ld_lane_en_i[0][slot] && ld_row[0]) begin
            row_value[slot] = ld_cell[0][slot];
          end else if (hl_hit[slot]) begin
            row_value[slot] = hl_cell[slot];
          end else if (wr_hit[slot]) begin
            row_value[slot] = wr_cell[slot];
          end else begin
            row_write[slot] = 1'b0;
          end
        end

        if (|row_write) begin
          mem_q[row] <= row_value;
        end
      end
    end
  end

  if (!HAS_HARQ) begin : g_no_load
    logic unused_load;
    assign unused_load = ^{hl_valid_i, hl_q32_i, hl_group_i, hl_row_en_i, hl_data_i};
  end

  if (!HAS_GF32) begin : g_no_gf32
    logic unused_gf32;
    assign unused_gf32 = ^{rd_q32_i, wr_q32_i, ld_q32_i, ld_part_i, lr_q32_i, wr_data_i};
  end

  // ===========================================================================
  // Reads
  // ===========================================================================

  // A read returns the cell of its row and, for GF(32), the cell of the
  // upper half. Rows past the last read as zero, so simulation and netlist
  // agree on them.
  function automatic logic [PART_W-1:0] read_cell(input logic [APP_ROW_W-1:0] row, input int slot);
    logic [PART_W-1:0] data;
    data = '0;
    if (int'(row) < ROWS) begin
      data[APP_SLOT_W-1:0] = mem_q[row][slot];
    end
    if (HAS_GF32 && int'(row) < HALF_ROWS) begin
      data[PART_W-1:APP_SLOT_W] = mem_q[int'(row)+HALF_ROWS][slot];
    end
    return data;
  endfunction

  always_comb begin
    for (int slot = 0; slot < LANES; slot++) begin
      rd_data_o[slot] = read_cell(rd_row_i[slot], slot);
      for (int port = 0; port < 2; port++) begin
        lr_data_o[port][slot] = read_cell(lr_row_i[port], slot);
      end
    end
    for (int sym = 0; sym < MAX_Z; sym++) begin
      hd_o[sym] = mem_q[sym/LANES][sym%LANES][GF_W-1:0];
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // The array has no reset. Its checks skip the first edge, at which the
  // registers that drive it can still hold their start-up state.
  logic rst_ni;
  logic ld_same_word;
  logic rd_in_range;
  logic wr_in_range;

  assign rst_ni = 1'b1;
  assign ld_same_word = &ld_valid_i && ld_bank_i[0] == ld_bank_i[1] && ld_word_i[0] == ld_word_i[1];

  // Row ranges of the decode ports
  always_comb begin
    rd_in_range = 1'b1;
    wr_in_range = 1'b1;
    for (int slot = 0; slot < LANES; slot++) begin
      rd_in_range &= int'(rd_row_i[slot]) < (HAS_GF32 && rd_q32_i ? HALF_ROWS : BANK_WORDS);
      wr_in_range &= int'(wr_row_i[slot]) < (HAS_GF32 && wr_q32_i ? HALF_ROWS : BANK_WORDS);
    end
  end

  // Write sources
  `ERW_ASSERT(a_load_decode_apart, (1'b1 ##1 (|ld_valid_i)) |-> !wr_en_i)
  `ERW_ASSERT(a_loads_disjoint,
              (1'b1 ##1 ld_same_word) |-> (ld_lane_en_i[0] & ld_lane_en_i[1]) == '0)

  // Write ranges
  for (genvar port = 0; port < 2; port++) begin : g_ld_checks
    `ERW_ASSERT(a_ld_range,
                (1'b1 ##1 ld_valid_i[port]) |-> int'(ld_bank_i[port]) < MAX_COLS &&
                int'(ld_word_i[port]) < (HAS_GF32 && ld_q32_i ? WORDS32 : BANK_WORDS))
  end

  `ERW_ASSERT(a_wr_range, (1'b1 ##1 wr_en_i) |-> wr_in_range)

  if (HAS_HARQ) begin : g_hl_checks
    `ERW_ASSERT(a_hl_range,
                (1'b1 ##1 hl_valid_i) |-> int'(hl_group_i) <
                (HAS_GF32 && hl_q32_i ? MAX_COLS * WORDS32 : MAX_COLS * BANK_WORDS / HARQ_MACROS))
  end

  // Read ranges
  `ERW_ASSERT(a_rd_range, (1'b1 ##1 rd_valid_i) |-> rd_in_range)

  for (genvar port = 0; port < 2; port++) begin : g_lr_checks
    `ERW_ASSERT(a_lr_range,
                (1'b1 ##1 lr_valid_i[port]) |->
                int'(lr_row_i[port]) < (HAS_GF32 && lr_q32_i ? HALF_ROWS : BANK_WORDS))
  end
`endif

endmodule
