// =============================================================================
// erw_qmem_hdsel.sv : hard-decision select over the bank tiles
// =============================================================================

`include "erw_assert.svh"

module erw_qmem_hdsel
  import erw_pkg::*;
#(
  parameter int SYMS = MAX_Z / 4
) (
  input logic clk_i,
  input logic arst_ni,

  input  logic                                    dr_valid_i,
  input  logic                                    dr_q32_i,
  input  logic [   COL_W-1:0]                     dr_bank_i,
  input  logic [MAX_COLS-1:0][SYMS-1:0][GF_W-1:0] tile_hd_i,
  output logic [    SYMS-1:0][GF_W-1:0]           dr_hd_o
);

  localparam int SLOT_BITS = $clog2(COLS_PER_BEAT);

  logic rst_ni;

  erw_rst_sync #(
    .STAGES(1)
  ) u_rst (
    .clk_i (clk_i),
    .rst_ni(arst_ni),
    .rst_no(rst_ni)
  );

  // ===========================================================================
  // Request register
  // ===========================================================================

  // GF(32) hard decisions sit in the quarter-0 tile of the bank's beat slot
  logic             dr_valid_q;
  logic [COL_W-1:0] dr_tile_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dr_valid_q <= 1'b0;
    end else begin
      dr_valid_q <= dr_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (dr_valid_i) begin
      dr_tile_q <= (HAS_GF32 && dr_q32_i) ? COL_W'(dr_bank_i[SLOT_BITS-1:0]) : dr_bank_i;
    end
  end

  // ===========================================================================
  // Select and output register
  // ===========================================================================

  logic [SYMS-1:0][GF_W-1:0] dr_hd_d;
  logic [SYMS-1:0][GF_W-1:0] dr_hd_q;

  always_comb begin
    dr_hd_d = '0;
    for (int tile = 0; tile < MAX_COLS; tile++) begin
      if (dr_tile_q == COL_W'(tile)) begin
        dr_hd_d = tile_hd_i[tile];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (dr_valid_q) begin
      dr_hd_q <= dr_hd_d;
    end
  end

  assign dr_hd_o = dr_hd_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `ERW_ASSERT_KNOWN(a_dr_known, dr_valid_i, {dr_q32_i, dr_bank_i})
  `ERW_ASSERT(a_dr_bank, dr_valid_i |-> int'(dr_bank_i) < MAX_COLS)

endmodule
