// =============================================================================
// erw_rf_1r1w.sv : one-read one-write register file wrapper
// =============================================================================

`include "erw_assert.svh"

module erw_rf_1r1w #(
  parameter  int DEPTH  = 64,
  parameter  int WIDTH  = 32,
  localparam int ADDR_W = $clog2(DEPTH)
) (
  input  logic              clk_i,
  input  logic              re_i,
  input  logic [ADDR_W-1:0] raddr_i,
  output logic [ WIDTH-1:0] rdata_o,
  input  logic              we_i,
  input  logic [ADDR_W-1:0] waddr_i,
  input  logic [ WIDTH-1:0] wdata_i
);

  // ===========================================================================
  // Macro choice
  // ===========================================================================

  // Arrays up to MAX_FLOP_BITS stay in flops. Larger ones are tiled from the
  // macro of least total area (Liberty area in 0.001 um2).
  localparam int MAX_FLOP_BITS = 4096;
  localparam int NUM_MACROS = 3;

  localparam int MACRO_WORDS[NUM_MACROS] = '{128, 64, 32};
  localparam int MACRO_BITS[NUM_MACROS] = '{64, 64, 46};
  localparam int MACRO_AREA[NUM_MACROS] = '{275188, 229324, 82413};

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
      if (re_i) begin
        rdata_o <= mem_q[raddr_i];
      end
      if (we_i) begin
        mem_q[waddr_i] <= wdata_i;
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

    logic [FULL_W-1:0]            full_raddr;
    logic [FULL_W-1:0]            full_waddr;
    logic [WORD_W-1:0]            word_raddr;
    logic [WORD_W-1:0]            word_waddr;
    logic [ ROW_W-1:0]            row_raddr;
    logic [ ROW_W-1:0]            row_waddr;
    logic [ PAD_W-1:0]            pad_wdata;
    logic [  ROWS-1:0][PAD_W-1:0] tile_rdata;
    logic [ WIDTH-1:0]            read_word;
    logic                         read_q;
    logic [ WIDTH-1:0]            hold_q;

    assign full_raddr = FULL_W'(raddr_i);
    assign full_waddr = FULL_W'(waddr_i);
    assign word_raddr = full_raddr[WORD_W-1:0];
    assign word_waddr = full_waddr[WORD_W-1:0];
    assign row_raddr  = ROWS > 1 ? full_raddr[FULL_W-1:WORD_W] : '0;
    assign row_waddr  = ROWS > 1 ? full_waddr[FULL_W-1:WORD_W] : '0;
    assign pad_wdata  = PAD_W'(wdata_i);

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic ren;
      logic wen;

      assign ren = re_i && (row_raddr == ROW_W'(row));
      assign wen = we_i && (row_waddr == ROW_W'(row));

      for (genvar col = 0; col < COLS; col++) begin : g_col
        logic [BITS-1:0] rd;

        assign tile_rdata[row][col*BITS+:BITS] = rd;

`ifdef ERW_RAM_MACROS
        if (MACRO == 0) begin : g_m
          fakeregfile_128x64 u_macro (
            .rclk     (clk_i),
            .ren_in   (ren),
            .raddr_in (word_raddr),
            .rdata_out(rd),
            .wclk     (clk_i),
            .wen_in   (wen),
            .waddr_in (word_waddr),
            .wdata_in (pad_wdata[col*BITS+:BITS]),
            .wmask_in ({BITS{1'b1}})
          );
        end else if (MACRO == 1) begin : g_m
          fakeregfile_64x64 u_macro (
            .rclk     (clk_i),
            .ren_in   (ren),
            .raddr_in (word_raddr),
            .rdata_out(rd),
            .wclk     (clk_i),
            .wen_in   (wen),
            .waddr_in (word_waddr),
            .wdata_in (pad_wdata[col*BITS+:BITS]),
            .wmask_in ({BITS{1'b1}})
          );
        end else begin : g_m
          fakeregfile_32x46 u_macro (
            .rclk     (clk_i),
            .ren_in   (ren),
            .raddr_in (word_raddr),
            .rdata_out(rd),
            .wclk     (clk_i),
            .wen_in   (wen),
            .waddr_in (word_waddr),
            .wdata_in (pad_wdata[col*BITS+:BITS]),
            .wmask_in ({BITS{1'b1}})
          );
        end
`else
        erw_regfile_model #(
          .WORDS(WORDS),
          .BITS (BITS)
        ) u_macro (
          .rclk     (clk_i),
          .ren_in   (ren),
          .raddr_in (word_raddr),
          .rdata_out(rd),
          .wclk     (clk_i),
          .wen_in   (wen),
          .waddr_in (word_waddr),
          .wdata_in (pad_wdata[col*BITS+:BITS]),
          .wmask_in ({BITS{1'b1}})
        );
`endif
      end
    end

    // =========================================================================
    // Read data
    // =========================================================================

    // The macros drive their outputs only after a read, while the wrapper
    // holds the last word read until the next read
    always_ff @(posedge clk_i) begin
      read_q <= re_i;
      hold_q <= rdata_o;
    end

    if (ROWS > 1) begin : g_read_mux
      logic [ROW_W-1:0] read_row_q;

      always_ff @(posedge clk_i) begin
        read_row_q <= row_raddr;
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

  // The flops return the old word on a read of the word being written, while
  // the macros leave it undefined, so no user may read a word as it is written
  `ERW_ASSERT(a_raddr_range, (1'b1 ##1 re_i) |-> int'(raddr_i) < DEPTH)
  `ERW_ASSERT(a_waddr_range, (1'b1 ##1 we_i) |-> int'(waddr_i) < DEPTH)
  `ERW_ASSERT(a_no_read_of_written_word, (1'b1 ##1 (re_i && we_i)) |-> raddr_i != waddr_i)
  `ERW_ASSERT_KNOWN(a_read_known, 1'b1 ##1 re_i, raddr_i)
  `ERW_ASSERT_KNOWN(a_write_known, 1'b1 ##1 we_i, waddr_i)
`endif

endmodule
