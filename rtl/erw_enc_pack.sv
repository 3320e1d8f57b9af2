// =============================================================================
// erw_enc_pack.sv : codeword bit packer for the output stream
// =============================================================================

`include "erw_assert.svh"

module erw_enc_pack
  import erw_pkg::*;
#(
  parameter  int CHUNK_W = LLR_DATA_W,
  localparam int LEN_W   = $clog2(CHUNK_W + 1)
) (
  input logic clk_i,
  input logic rst_ni,

  input  logic               clear_i,
  input  logic               chunk_valid_i,
  output logic               chunk_ready_o,
  input  logic [CHUNK_W-1:0] chunk_data_i,
  input  logic [  LEN_W-1:0] chunk_len_i,
  input  logic               chunk_last_i,

  output logic                  out_valid_o,
  input  logic                  out_ready_i,
  output logic [OUT_DATA_W-1:0] out_data_o,
  output logic                  out_last_o
);

  localparam int ACC_W = OUT_DATA_W + CHUNK_W;
  localparam int CNT_W = $clog2(ACC_W + 1);

  // ===========================================================================
  // Bit accumulator
  // ===========================================================================

  logic [     ACC_W-1:0] acc_q;
  logic [     CNT_W-1:0] count_q;
  logic                  ended_q;
  logic                  out_valid_q;
  logic                  out_last_q;
  logic [OUT_DATA_W-1:0] out_data_q;

  logic                  pop;
  logic                  pop_last;
  logic                  push;
  logic [     CNT_W-1:0] base;
  logic [     ACC_W-1:0] acc_shifted;
  logic [   CHUNK_W-1:0] chunk_masked;

  assign pop = (!out_valid_q || out_ready_i) &&
               ((count_q >= CNT_W'(OUT_DATA_W)) || (ended_q && count_q != '0));
  assign pop_last = ended_q && (count_q <= CNT_W'(OUT_DATA_W));

  always_comb begin
    base        = count_q;
    acc_shifted = acc_q;
    if (pop) begin
      base        = pop_last ? '0 : count_q - CNT_W'(OUT_DATA_W);
      acc_shifted = acc_q >> OUT_DATA_W;
    end
  end

  // A chunk lands at or below one beat, so every shift stays inside the accumulator
  assign chunk_ready_o = !ended_q && !clear_i && (base <= CNT_W'(OUT_DATA_W));
  assign push          = chunk_valid_i && chunk_ready_o;
  assign chunk_masked  = chunk_data_i & ~({CHUNK_W{1'b1}} << chunk_len_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q     <= '0;
      ended_q     <= 1'b0;
      out_valid_q <= 1'b0;
      out_last_q  <= 1'b0;
    end else if (clear_i) begin
      count_q     <= '0;
      ended_q     <= 1'b0;
      out_valid_q <= 1'b0;
      out_last_q  <= 1'b0;
    end else begin
      count_q <= base + (push ? CNT_W'(chunk_len_i) : '0);
      if (push && chunk_last_i) begin
        ended_q <= 1'b1;
      end else if (pop && pop_last) begin
        ended_q <= 1'b0;
      end
      if (pop) begin
        out_valid_q <= 1'b1;
        out_last_q  <= pop_last;
      end else if (out_ready_i) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  // Bits above the count stay zero, so the last beat comes out padded
  always_ff @(posedge clk_i) begin
    if (clear_i) begin
      acc_q <= '0;
    end else if (push) begin
      acc_q <= acc_shifted | (ACC_W'(chunk_masked) << base);
    end else begin
      acc_q <= acc_shifted;
    end
    if (pop) begin
      out_data_q <= acc_q[OUT_DATA_W-1:0];
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_data_o  = out_data_q;
  assign out_last_o  = out_last_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `ERW_ASSERT_HANDSHAKE(a_pack_out, out_valid_o, out_ready_i, {out_data_o, out_last_o})
  `ERW_ASSERT(a_pack_bound, count_q <= CNT_W'(ACC_W))
  `ERW_ASSERT(a_pack_len, chunk_valid_i |-> chunk_len_i <= LEN_W'(CHUNK_W))
  `ERW_ASSERT(a_pack_ended, push |-> !ended_q)

endmodule
