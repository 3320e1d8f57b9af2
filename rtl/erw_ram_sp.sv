// =============================================================================
// erw_ram_sp.sv : single-port RAM wrapper
// =============================================================================

`include "erw_assert.svh"

module erw_ram_sp #(
  parameter  int DEPTH  = 64,
  parameter  int WIDTH  = 32,
  localparam int ADDR_W = $clog2(DEPTH)
) (
  input  logic              clk_i,
  input  logic              en_i,
  input  logic              we_i,
  input  logic [ADDR_W-1:0] addr_i,
  input  logic [ WIDTH-1:0] wdata_i,
  output logic [ WIDTH-1:0] rdata_o
);

  // ===========================================================================
  // Macro choice
  // ===========================================================================

  // Arrays up to MAX_FLOP_BITS stay in flops. Larger ones are tiled from the
  // macro of least total area (Liberty area in 0.001 um2).
  localparam int MAX_FLOP_BITS = 4096;
  localparam int NUM_MACROS = 6;

  localparam int MACRO_WORDS[NUM_MACROS] = '{128, 256, 64, 256, 2048, 256};
  localparam int MACRO_BITS[NUM_MACROS] = '{64, 32, 256, 256, 39, 128};
  localparam int MACRO_AREA[NUM_MACROS] = '{343985, 343985, 1517411, 2751883, 3353857, 1375941};

  function automatic int tiled_area(input int words, input int bits, input int area);
    return ((DEPTH + words - 1) / words) * ((WIDTH + bits - 1) / bits) * area;
  endfunction

  function automatic int best_macro();
    int best = 0;
    int best_area = tiled_area(MACRO_WORDS[0], MACRO_BITS[0], MACRO_AREA[0]);
    for (int macro = 1; macro < NUM_MACROS; macro++) begin
      int area = tiled_area(MACRO_WORDS[macro], MACRO_BITS[macro], MACRO_AREA[macro]);
      if (area < best_area) begin
        best      = macro;
        best_area = area;
      end
    end
    return best;
  endfunction

  if (DEPTH * WIDTH <= MAX_FLOP_BITS) begin : g_flops

    // =========================================================================
    // Flop array
    // =========================================================================

    logic [WIDTH-1:0] mem_q[DEPTH];

    always_ff @(posedge clk_i) begin
      if (en_i) begin
        if (we_i) begin
          mem_q[addr_i] <= wdata_i;
        end else begin
          rdata_o <= mem_q[addr_i];
        end
      end
    end

  end else begin : g_macros

    // =========================================================================
    // Macro tiles
    // =========================================================================

    localparam int MACRO = best_macro();
    localparam int WORDS = MACRO_WORDS[MACRO];
    localparam int BITS = MACRO_BITS[MACRO];
    localparam int WORD_W = $clog2(WORDS);
    localparam int ROWS = (DEPTH + WORDS - 1) / WORDS;
    localparam int COLS = (WIDTH + BITS - 1) / BITS;
    localparam int ROW_W = ROWS > 1 ? $clog2(ROWS) : 1;
    localparam int PAD_W = COLS * BITS;
    localparam int FULL_W = ROW_W + WORD_W;

    logic [FULL_W-1:0]            full_addr;
    logic [WORD_W-1:0]            word_addr;
    logic [ ROW_W-1:0]            row_addr;
    logic [ PAD_W-1:0]            pad_wdata;
    logic [  ROWS-1:0][PAD_W-1:0] tile_rdata;
    logic [ WIDTH-1:0]            read_word;
    logic                         read_q;
    logic [ WIDTH-1:0]            hold_q;

    assign full_addr = FULL_W'(addr_i);
    assign word_addr = full_addr[WORD_W-1:0];
    assign row_addr  = ROWS > 1 ? full_addr[FULL_W-1:WORD_W] : '0;
    assign pad_wdata = PAD_W'(wdata_i);

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic ce;

      assign ce = en_i && (row_addr == ROW_W'(row));

      for (genvar col = 0; col < COLS; col++) begin : g_col
        logic [BITS-1:0] rd;

        assign tile_rdata[row][col*BITS+:BITS] = rd;

`ifdef ERW_RAM_MACROS
        if (MACRO == 0) begin : g_m
          fakeram7_128x64 u_macro (
            .clk    (clk_i),
            .ce_in  (ce),
            .we_in  (we_i),
            .addr_in(word_addr),
            .wd_in  (pad_wdata[col*BITS+:BITS]),
            .rd_out (rd)
          );
        end else if (MACRO == 1) begin : g_m
          fakeram7_256x32 u_macro (
            .clk    (clk_i),
            .ce_in  (ce),
            .we_in  (we_i),
            .addr_in(word_addr),
            .wd_in  (pad_wdata[col*BITS+:BITS]),
            .rd_out (rd)
          );
        end else if (MACRO == 2) begin : g_m
          fakeram7_64x256 u_macro (
            .clk    (clk_i),
            .ce_in  (ce),
            .we_in  (we_i),
            .addr_in(word_addr),
            .wd_in  (pad_wdata[col*BITS+:BITS]),
            .rd_out (rd)
          );
        end else if (MACRO == 3) begin : g_m
          fakeram7_256x256 u_macro (
            .clk    (clk_i),
            .ce_in  (ce),
            .we_in  (we_i),
            .addr_in(word_addr),
            .wd_in  (pad_wdata[col*BITS+:BITS]),
            .rd_out (rd)
          );
        end else if (MACRO == 4) begin : g_m
          fakeram7_2048x39 u_macro (
            .clk    (clk_i),
            .ce_in  (ce),
            .we_in  (we_i),
            .addr_in(word_addr),
            .wd_in  (pad_wdata[col*BITS+:BITS]),
            .rd_out (rd)
          );
        end else begin : g_m
          fakeram_256x128 u_macro (
            .clk    (clk_i),
            .ce_in  (ce),
            .we_in  (we_i),
            .addr_in(word_addr),
            .wd_in  (pad_wdata[col*BITS+:BITS]),
            .rd_out (rd)
          );
        end
`else
        erw_sram_sp_model #(
          .WORDS(WORDS),
          .BITS (BITS)
        ) u_macro (
          .clk    (clk_i),
          .ce_in  (ce),
          .we_in  (we_i),
          .addr_in(word_addr),
          .wd_in  (pad_wdata[col*BITS+:BITS]),
          .rd_out (rd)
        );
`endif
      end
    end

    // =========================================================================
    // Read data
    // =========================================================================

    // The macros drive their outputs only after a read, while the wrapper
    // holds the last word read through writes and idle cycles
    always_ff @(posedge clk_i) begin
      read_q <= en_i && !we_i;
      hold_q <= rdata_o;
    end

    if (ROWS > 1) begin : g_read_mux
      logic [ROW_W-1:0] read_row_q;

      always_ff @(posedge clk_i) begin
        read_row_q <= row_addr;
      end

      assign read_word = tile_rdata[read_row_q][WIDTH-1:0];
    end else begin : g_read_one
      assign read_word = tile_rdata[0][WIDTH-1:0];
    end

    assign rdata_o = read_q ? read_word : hold_q;

  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // The wrapper has no reset. Its checks skip the first edge, at which the
  // user's registers can still hold their start-up state.
  logic rst_ni;

  assign rst_ni = 1'b1;

  `ERW_ASSERT(a_addr_range, (1'b1 ##1 en_i) |-> int'(addr_i) < DEPTH)
  `ERW_ASSERT_KNOWN(a_access_known, 1'b1 ##1 en_i, {we_i, addr_i})
`endif

endmodule
