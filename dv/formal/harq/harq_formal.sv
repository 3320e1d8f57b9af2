// =============================================================================
// harq_formal.sv : HARQ combine proof, saturation without wrap
// =============================================================================

module harq_formal
  import erw_pkg::*;
#(
  parameter int Lane = 0
) (
  input logic                  clk_i,
  input logic                  valid_i,
  input logic [     LANES-1:0] add_i,
  input logic [HARQ_ROW_W-1:0] stored_i,
  input logic [HARQ_ROW_W-1:0] recv_i
);

  localparam int DEPTH = 4;

  // ===========================================================================
  // Reset in the first cycle only
  // ===========================================================================

  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  // ===========================================================================
  // Design under proof, GF(4) rows
  // ===========================================================================

  logic                  valid_o;
  logic [HARQ_ROW_W-1:0] row_o;

  erw_harq_comb u_dut (
    .clk_i   (clk_i),
    .rst_ni  (!init_q),
    .valid_i (valid_i),
    .q32_i   (1'b0),
    .add_i   (add_i),
    .stored_i(stored_i),
    .recv_i  (recv_i),
    .valid_o (valid_o),
    .row_o   (row_o)
  );

  // ===========================================================================
  // Expected row from full-precision sums
  // ===========================================================================

  function automatic logic [9:0] cost_of(input logic [SYM4_W-1:0] sym, input int a);
    logic [1:0] z;
    z = sym[1:0];
    if (a == int'(z)) return '0;
    return 10'(sym[8*int'(2'(a)^z)+:8]);
  endfunction

  logic [HARQ_ROW_W-1:0] expect_row;

  always_comb begin
    expect_row = recv_i;
    for (int l = 0; l < LANES; l++) begin
      logic [3:0][9:0] sum;
      logic [9:0]      low;
      logic [3:0][7:0] cost;
      logic [1:0]      z;
      low = 10'h3FF;
      for (int a = 0; a < Q4; a++) begin
        sum[a] = cost_of(stored_i[l*SYM4_W+:SYM4_W], a) + cost_of(recv_i[l*SYM4_W+:SYM4_W], a);
        if (sum[a] < low) low = sum[a];
      end
      for (int a = 0; a < Q4; a++) begin
        cost[a] = (sum[a] - low > 10'd255) ? 8'd255 : 8'(sum[a] - low);
      end
      z = 2'd3;
      for (int a = Q4 - 1; a >= 0; a--) begin
        if (cost[a] == '0) z = 2'(a);
      end
      if (add_i[l]) begin
        expect_row[l*SYM4_W+:SYM4_W] = '0;
        expect_row[l*SYM4_W+:2]      = z;
        for (int e = 1; e < Q4; e++) begin
          expect_row[l*SYM4_W+8*e+:8] = cost[2'(e)^z];
        end
      end
    end
  end

  logic [DEPTH-1:0]                 valid_q;
  logic [DEPTH-1:0][HARQ_ROW_W-1:0] expect_q;

  always_ff @(posedge clk_i) begin
    if (init_q) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[DEPTH-2:0], valid_i};
    end
    expect_q <= {expect_q[DEPTH-2:0], expect_row};
  end

  // Stored and received GF(4) symbols are normalized: byte 0 holds only z.
  // Lanes share one loop body, so one live lane per task keeps the proof
  // small, and the idle lanes must pass their zero rows through.
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      assume (stored_i[l*SYM4_W+2+:6] == '0);
      assume (recv_i[l*SYM4_W+2+:6] == '0);
      if (l != Lane) begin
        assume (stored_i[l*SYM4_W+:SYM4_W] == '0);
        assume (recv_i[l*SYM4_W+:SYM4_W] == '0);
        assume (!add_i[l]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!init_q) begin
      assert (valid_o == valid_q[DEPTH-1]);
      if (valid_o) assert (row_o == expect_q[DEPTH-1]);
    end
  end

endmodule
