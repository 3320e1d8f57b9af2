// =============================================================================
// erw_qmem_rdsel.sv : word read select over the bank tiles
// =============================================================================

`include "erw_assert.svh"

module erw_qmem_rdsel
  import erw_pkg::*;
#(
  parameter int SLOTS = 2
) (
  input logic clk_i,
  input logic arst_ni,

  input logic ld_ctx_i,
  input logic ld_q32_i,

  input  logic                                           lr_valid_i,
  input  logic                                           lr_ctx_i,
  input  logic [   COL_W-1:0]                            lr_bank_i,
  input  logic [MAX_COLS-1:0][SLOTS-1:0][APP_PART_W-1:0] tile_data_i,
  output logic [   SLOTS-1:0][SYM_W-1:0]                 lr_data_o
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

  // The intake reads words of the context it loads, so the load mode of
  // that context is the mode of the read
  logic [NUM_CTX-1:0] ld_q32_q;
  logic               lr_valid_q;
  logic               lr_q32_q;
  logic [  COL_W-1:0] lr_bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ld_q32_q   <= '0;
      lr_valid_q <= 1'b0;
    end else begin
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        if (ld_ctx_i == 1'(ctx)) begin
          ld_q32_q[ctx] <= HAS_GF32 && ld_q32_i;
        end
      end
      lr_valid_q <= lr_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (lr_valid_i) begin
      lr_q32_q  <= ld_q32_q[lr_ctx_i];
      lr_bank_q <= lr_bank_i;
    end
  end

  // ===========================================================================
  // Select and output register
  // ===========================================================================

  // GF(4) takes the low cell of the bank's tile. GF(32) joins the quarters
  // of the tiles of the bank's beat slot, one per quarter.
  logic [SLOTS-1:0][SYM_W-1:0] lr_data_d;
  logic [SLOTS-1:0][SYM_W-1:0] lr_data_q;
  logic [SLOTS-1:0][SYM_W-1:0] lr_data4;

  always_comb begin
    lr_data4 = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      for (int bank = 0; bank < MAX_COLS; bank++) begin
        if (lr_bank_q == COL_W'(bank)) begin
          lr_data4[slot][APP_SLOT_W-1:0] = tile_data_i[bank][slot][APP_SLOT_W-1:0];
        end
      end
    end
  end

  if (HAS_GF32) begin : g_gf32
    logic [SLOTS-1:0][BEATS32-1:0][APP_PART_W-1:0] lr_data32;

    always_comb begin
      lr_data32 = '0;
      for (int slot = 0; slot < SLOTS; slot++) begin
        for (int quarter = 0; quarter < BEATS32; quarter++) begin
          for (int col = 0; col < COLS_PER_BEAT; col++) begin
            if (lr_bank_q[SLOT_BITS-1:0] == SLOT_BITS'(col)) begin
              lr_data32[slot][quarter] = tile_data_i[quarter*COLS_PER_BEAT+col][slot];
            end
          end
        end
      end
    end

    assign lr_data_d = lr_q32_q ? lr_data32 : lr_data4;
  end else begin : g_gf4
    assign lr_data_d = lr_data4;

    logic unused_part;
    assign unused_part = ^{lr_q32_q, tile_data_i};
  end

  always_ff @(posedge clk_i) begin
    if (lr_valid_q) begin
      lr_data_q <= lr_data_d;
    end
  end

  assign lr_data_o = lr_data_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `ERW_ASSERT_KNOWN(a_lr_known, lr_valid_i, {lr_ctx_i, lr_bank_i})
  `ERW_ASSERT(a_lr_bank, lr_valid_i |-> int'(lr_bank_i) < MAX_COLS)

endmodule
