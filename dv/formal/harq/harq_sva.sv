// =============================================================================
// harq_sva.sv : HARQ combine saturation check in simulation
// =============================================================================

`include "erw_assert.svh"

module harq_sva
  import erw_pkg::*;
(
  input logic                  clk_i,
  input logic                  rst_ni,
  input logic                  valid_i,
  input logic                  q32_i,
  input logic [     LANES-1:0] add_i,
  input logic [HARQ_ROW_W-1:0] stored_i,
  input logic [HARQ_ROW_W-1:0] recv_i,
  input logic                  valid_o,
  input logic [HARQ_ROW_W-1:0] row_o
);

  localparam int DEPTH = 4;
  localparam int WIDE_W = COST_W + 2;

  // ===========================================================================
  // Expected GF(4) row from full-precision sums
  // ===========================================================================

  function automatic logic [WIDE_W-1:0] cost_of(input logic [SYM4_W-1:0] sym, input int a);
    logic [GF4_W-1:0] z;
    z = sym[GF4_W-1:0];
    if (a == int'(z)) return '0;
    return WIDE_W'(sym[COST_W*int'(GF4_W'(a)^z)+:COST_W]);
  endfunction

  logic [HARQ_ROW_W-1:0] expect_row;

  always_comb begin
    expect_row = recv_i;
    for (int l = 0; l < LANES; l++) begin
      logic [    Q4-1:0][WIDE_W-1:0] sum;
      logic [    Q4-1:0][COST_W-1:0] cost;
      logic [WIDE_W-1:0]             low;
      logic [ GF4_W-1:0]             z;
      low = '1;
      for (int a = 0; a < Q4; a++) begin
        sum[a] = cost_of(stored_i[l*SYM4_W+:SYM4_W], a) + cost_of(recv_i[l*SYM4_W+:SYM4_W], a);
        if (sum[a] < low) low = sum[a];
      end
      for (int a = 0; a < Q4; a++) begin
        cost[a] = (sum[a] - low > WIDE_W'(COST_MAX)) ? COST_W'(COST_MAX) : COST_W'(sum[a] - low);
      end
      z = GF4_W'(Q4 - 1);
      for (int a = Q4 - 1; a >= 0; a--) begin
        if (cost[a] == '0) z = GF4_W'(a);
      end
      if (add_i[l]) begin
        expect_row[l*SYM4_W+:SYM4_W] = '0;
        expect_row[l*SYM4_W+:GF4_W]  = z;
        for (int e = 1; e < Q4; e++) begin
          expect_row[l*SYM4_W+COST_W*e+:COST_W] = cost[GF4_W'(e)^z];
        end
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  `ERW_ASSERT(a_harq_saturate, valid_i && !q32_i |-> ##DEPTH valid_o && row_o == $past(expect_row,
                                                                                       DEPTH))
  `ERW_ASSERT(a_harq_latency, valid_o |-> $past(valid_i, DEPTH))

endmodule

bind erw_harq_comb harq_sva u_harq_sva (.*);
