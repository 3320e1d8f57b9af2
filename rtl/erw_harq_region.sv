// =============================================================================
// erw_harq_region.sv : HARQ macro groups of one row select
// =============================================================================

`include "erw_assert.svh"

module erw_harq_region
  import erw_pkg::*;
#(
  parameter int Region  = 0,
  parameter int Writers = 4
) (
  input logic clk_i,
  input logic rst_ni,

  input logic [1:0]                  rd_valid_i,
  input logic [1:0][     PROC_W-1:0] rd_proc_i,
  input logic [1:0][HARQ_ROW_AW-1:0] rd_row_i,

  input logic [Writers-1:0]                  wr_valid_i,
  input logic [Writers-1:0][     PROC_W-1:0] wr_proc_i,
  input logic [Writers-1:0][HARQ_ROW_AW-1:0] wr_row_i,
  input logic [Writers-1:0][ HARQ_ROW_W-1:0] wr_data_i,

  input logic                     ld_valid_i,
  input logic [       PROC_W-1:0] ld_proc_i,
  input logic [HARQ_MACRO_AW-1:0] ld_group_i,

  output logic [           1:0] rd_port_o,
  output logic [HARQ_ROW_W-1:0] rd_data_o,
  output logic [HARQ_ROW_W-1:0] ld_data_o
);

  localparam int MSEL_W = $clog2(HARQ_MACROS);

  // ===========================================================================
  // Requests of this region
  // ===========================================================================

  logic [        1:0] rd_here;
  logic [Writers-1:0] wr_here;

  for (genvar k = 0; k < 2; k++) begin : g_port
    assign rd_here[k] = rd_valid_i[k] && rd_row_i[k][MSEL_W-1:0] == MSEL_W'(Region);
  end

  for (genvar w = 0; w < Writers; w++) begin : g_writer
    assign wr_here[w] = wr_valid_i[w] && wr_row_i[w][MSEL_W-1:0] == MSEL_W'(Region);
  end

  // At most one write reaches a region in a cycle. Its row is registered
  // here with the requests of the groups and written in the next cycle.
  logic [ HARQ_ROW_W-1:0] wdata_q;
  logic [ HARQ_ROW_W-1:0] wdata;
  logic [HARQ_ROW_AW-1:0] wr_row;
  logic [     PROC_W-1:0] wr_proc;

  always_comb begin
    wdata   = '0;
    wr_row  = '0;
    wr_proc = '0;
    for (int w = 0; w < Writers; w++) begin
      wdata |= {HARQ_ROW_W{wr_here[w]}} & wr_data_i[w];
      wr_row |= {HARQ_ROW_AW{wr_here[w]}} & wr_row_i[w];
      wr_proc |= {PROC_W{wr_here[w]}} & wr_proc_i[w];
    end
  end

  always_ff @(posedge clk_i) begin
    if (|wr_here) begin
      wdata_q <= wdata;
    end
  end

  // ===========================================================================
  // Macro groups, one per process
  // ===========================================================================

  // Each group registers its request, reads in the next cycle and gates its
  // data by select registers of the cycle after, so the region merges its
  // rows by an OR of the data alone
  logic [NUM_PROC-1:0][           1:0] rd_sel;
  logic [NUM_PROC-1:0]                 ld_sel;
  logic [NUM_PROC-1:0][HARQ_ROW_W-1:0] rd_gated;
  logic [NUM_PROC-1:0][HARQ_ROW_W-1:0] ld_gated;

  for (genvar p = 0; p < NUM_PROC; p++) begin : g_proc
    logic                     wr_hit;
    logic [              1:0] rd_hit;
    logic                     ld_hit;
    logic                     en_q;
    logic                     we_q;
    logic [              1:0] rd_req_q;
    logic                     ld_req_q;
    logic [              1:0] rd_sel_q;
    logic                     ld_sel_q;
    logic [HARQ_MACRO_AW-1:0] addr_q;
    logic [HARQ_MACRO_AW-1:0] addr_d;
    logic [   HARQ_ROW_W-1:0] rdata;

    assign wr_hit = |wr_here && wr_proc == PROC_W'(p);

    for (genvar k = 0; k < 2; k++) begin : g_port
      assign rd_hit[k] = rd_here[k] && rd_proc_i[k] == PROC_W'(p);
    end

    assign ld_hit = ld_valid_i && ld_proc_i == PROC_W'(p);

    always_comb begin
      if (wr_hit) begin
        addr_d = wr_row[HARQ_ROW_AW-1:MSEL_W];
      end else if (rd_hit[0]) begin
        addr_d = rd_row_i[0][HARQ_ROW_AW-1:MSEL_W];
      end else if (rd_hit[1]) begin
        addr_d = rd_row_i[1][HARQ_ROW_AW-1:MSEL_W];
      end else begin
        addr_d = ld_group_i;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        en_q     <= 1'b0;
        we_q     <= 1'b0;
        rd_req_q <= '0;
        ld_req_q <= 1'b0;
        rd_sel_q <= '0;
        ld_sel_q <= 1'b0;
      end else begin
        en_q     <= wr_hit || |rd_hit || ld_hit;
        we_q     <= wr_hit;
        rd_req_q <= rd_hit;
        ld_req_q <= ld_hit;
        rd_sel_q <= rd_req_q;
        ld_sel_q <= ld_req_q;
      end
    end

    always_ff @(posedge clk_i) begin
      addr_q <= addr_d;
    end

    erw_ram_sp #(
      .DEPTH(HARQ_ROWS / HARQ_MACROS),
      .WIDTH(HARQ_ROW_W)
    ) u_ram (
      .clk_i  (clk_i),
      .en_i   (en_q),
      .we_i   (we_q),
      .addr_i (addr_q),
      .wdata_i(wdata_q),
      .rdata_o(rdata)
    );

    assign rd_sel[p]   = rd_sel_q;
    assign ld_sel[p]   = ld_sel_q;
    assign rd_gated[p] = {HARQ_ROW_W{|rd_sel_q}} & rdata;
    assign ld_gated[p] = {HARQ_ROW_W{ld_sel_q}} & rdata;

    `ERW_ASSERT(a_one_access, $onehot0({wr_hit, rd_hit, ld_hit}))
  end

  // ===========================================================================
  // Row merge
  // ===========================================================================

  logic [           1:0] rd_port_q;
  logic [HARQ_ROW_W-1:0] rd_data_q;
  logic [HARQ_ROW_W-1:0] ld_data_q;
  logic [HARQ_ROW_W-1:0] rd_row;
  logic [HARQ_ROW_W-1:0] ld_row;
  logic [           1:0] rd_port;

  always_comb begin
    rd_row  = '0;
    ld_row  = '0;
    rd_port = '0;
    for (int p = 0; p < NUM_PROC; p++) begin
      rd_row |= rd_gated[p];
      ld_row |= ld_gated[p];
      rd_port |= rd_sel[p];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_port_q <= '0;
    end else begin
      rd_port_q <= rd_port;
    end
  end

  always_ff @(posedge clk_i) begin
    rd_data_q <= rd_row;
    if (|ld_sel) begin
      ld_data_q <= ld_row;
    end
  end

  assign rd_port_o = rd_port_q;
  assign rd_data_o = rd_data_q;
  assign ld_data_o = ld_data_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `ERW_ASSERT(a_ports_apart, !(&rd_here) && $onehot0(wr_here))
  `ERW_ASSERT(a_one_read, $onehot0(rd_sel) && $onehot0(rd_port))
  `ERW_ASSERT(a_one_load, $onehot0(ld_sel))

endmodule
