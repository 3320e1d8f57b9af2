// =============================================================================
// erw_harq_skid.sv : HARQ write skid register and row issue
// =============================================================================

`include "erw_assert.svh"

module erw_harq_skid
  import erw_pkg::*;
#(
  parameter int Span = 11
) (
  input logic clk_i,
  input logic rst_ni,

  input  logic [       1:0]                  w_valid_i,
  output logic [       1:0]                  w_ready_o,
  input  logic [PROC_W-1:0]                  w_proc_i,
  input  logic                               w_q32_i,
  input  logic [       1:0][HARQ_ROW_AW-1:0] w_row_i,
  input  logic [       1:0][      LANES-1:0] w_lane_en_i,
  input  logic [       1:0][      LANES-1:0] w_add_i,
  input  logic [       1:0][ HARQ_ROW_W-1:0] w_data_i,

  output logic [       1:0]                  is_valid_o,
  output logic [       1:0]                  is_defer_o,
  output logic [PROC_W-1:0]                  is_proc_o,
  output logic                               is_q32_o,
  output logic [       1:0][HARQ_ROW_AW-1:0] is_row_o,
  output logic [       1:0][      LANES-1:0] is_lane_en_o,
  output logic [       1:0][      LANES-1:0] is_add_o,
  output logic [       1:0][ HARQ_ROW_W-1:0] is_data_o
);

  localparam int MSEL_W = $clog2(HARQ_MACROS);
  localparam int SLOTS = 2;
  localparam int COUNT_W = $clog2(SLOTS + 1);

  typedef struct packed {
    logic [1:0]                  valid;
    logic [PROC_W-1:0]           proc;
    logic                        q32;
    logic [1:0][HARQ_ROW_AW-1:0] row;
    logic [1:0][LANES-1:0]       lane_en;
    logic [1:0][LANES-1:0]       add;
    logic [1:0][HARQ_ROW_W-1:0]  data;
  } slot_t;

  typedef struct packed {
    logic                   valid;
    logic                   late;
    logic [PROC_W-1:0]      proc;
    logic                   q32;
    logic [HARQ_ROW_AW-1:0] row;
    logic [LANES-1:0]       lane_en;
  } flight_t;

  // ===========================================================================
  // Skid register
  // ===========================================================================

  // Two slots of both ports. Both readies come from one register, so a pair
  // offered together is taken together and the slots keep the port order.
  slot_t [  SLOTS-1:0] slot_q;
  logic  [COUNT_W-1:0] count_q;
  logic  [COUNT_W-1:0] count_d;
  logic                ready_q;
  logic  [        1:0] done_q;
  logic  [        1:0] pending;
  logic  [        1:0] go;
  logic                push;
  logic                pop;
  slot_t               head;
  slot_t               incoming;

  assign head = slot_q[0];

  always_comb begin
    incoming.valid   = w_valid_i;
    incoming.proc    = w_proc_i;
    incoming.q32     = w_q32_i;
    incoming.row     = w_row_i;
    incoming.lane_en = w_lane_en_i;
    incoming.add     = w_add_i;
    incoming.data    = w_data_i;
  end

  assign push    = ready_q && |w_valid_i;
  assign pending = count_q != '0 ? head.valid & ~done_q : '0;
  assign pop     = count_q != '0 && (pending & ~go) == '0;
  assign count_d = count_q + COUNT_W'(push) - COUNT_W'(pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      ready_q <= 1'b1;
      done_q  <= '0;
    end else begin
      count_q <= count_d;
      ready_q <= count_d < COUNT_W'(SLOTS);
      done_q  <= pop ? '0 : done_q | go;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pop) begin
      if (count_q == COUNT_W'(2)) begin
        slot_q[0] <= slot_q[1];
      end else if (push) begin
        slot_q[0] <= incoming;
      end
      if (push && count_q == COUNT_W'(2)) begin
        slot_q[1] <= incoming;
      end
    end else if (push) begin
      if (count_q == '0) begin
        slot_q[0] <= incoming;
      end else begin
        slot_q[1] <= incoming;
      end
    end
  end

  assign w_ready_o = {2{ready_q}};

  // ===========================================================================
  // Rows in flight
  // ===========================================================================

  // Every row issued in the last Span cycles, in the order of issue. A row
  // is read three cycles after its issue and written Span + 2 cycles after
  // it, or one cycle later when its write was deferred.
  flight_t [1:0][Span:1] flight_q;
  logic    [1:0]         defer;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_q <= '0;
    end else begin
      for (int k = 0; k < 2; k++) begin
        flight_q[k][1].valid   <= go[k];
        flight_q[k][1].late    <= 1'b0;
        flight_q[k][1].proc    <= head.proc;
        flight_q[k][1].q32     <= head.q32;
        flight_q[k][1].row     <= head.row[k];
        flight_q[k][1].lane_en <= head.lane_en[k];
        for (int d = 2; d <= Span; d++) begin
          flight_q[k][d] <= flight_q[k][d-1];
        end
        flight_q[k][Span].late <= flight_q[k][Span-1].late || defer[k];
      end
    end
  end

  // ===========================================================================
  // Issue
  // ===========================================================================

  // A row waits while an earlier write of a shared lane has not reached the
  // macro by its read. A group cannot read and write in one cycle. When the
  // read of a head row meets the write of its group, that write is deferred
  // by one cycle if its region has no write in that cycle, and otherwise the
  // row waits. A deferred write is never deferred again. Port 1 never passes
  // port 0.
  logic [1:0]      row_busy;
  logic [1:0]      group_busy;
  logic [1:0][1:0] meets;
  logic            pair_clash;

  function automatic logic same_group(input logic valid, input logic [MSEL_W-1:0] flight_sel,
                                      input logic [MSEL_W-1:0] head_sel);
    return valid && flight_sel == head_sel;
  endfunction

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      logic late_meets;
      logic slot_taken;
      row_busy[k] = 1'b0;
      late_meets  = 1'b0;
      slot_taken  = 1'b0;
      for (int j = 0; j < 2; j++) begin
        for (int d = 1; d <= Span; d++) begin
          if (flight_q[j][d].valid && flight_q[j][d].proc == head.proc &&
              flight_q[j][d].row == head.row[k] &&
              (head.q32 || flight_q[j][d].q32 ||
               (flight_q[j][d].lane_en & head.lane_en[k]) != '0)) begin
            row_busy[k] = 1'b1;
          end
        end
        meets[k][j] = same_group(flight_q[j][Span-1].valid, flight_q[j][Span-1].row[MSEL_W-1:0],
                                 head.row[k][MSEL_W-1:0]) && !flight_q[j][Span-1].late;
        late_meets |= same_group(
          flight_q[j][Span].valid, flight_q[j][Span].row[MSEL_W-1:0], head.row[k][MSEL_W-1:0]
        ) && flight_q[j][Span].late;
        slot_taken |= same_group(
          flight_q[j][Span-2].valid, flight_q[j][Span-2].row[MSEL_W-1:0], head.row[k][MSEL_W-1:0]
        );
      end
      group_busy[k] = late_meets || (|meets[k] && slot_taken);
    end
  end

  assign pair_clash = head.row[1][MSEL_W-1:0] == head.row[0][MSEL_W-1:0];

  assign go[0] = pending[0] && !row_busy[0] && !group_busy[0];
  assign go[1] = pending[1] && !row_busy[1] && !group_busy[1] &&
                 !(pending[0] && (!go[0] || pair_clash));

  for (genvar j = 0; j < 2; j++) begin : g_defer
    assign defer[j] = go[0] && meets[0][j] || go[1] && meets[1][j];
  end

  assign is_valid_o   = go;
  assign is_defer_o   = defer;
  assign is_proc_o    = head.proc;
  assign is_q32_o     = head.q32;
  assign is_row_o     = head.row;
  assign is_lane_en_o = head.lane_en;
  assign is_add_o     = head.add;
  assign is_data_o    = head.data;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `ERW_ASSERT(a_ready_count, ready_q == (count_q < COUNT_W'(SLOTS)))
  `ERW_ASSERT(a_head_valid, count_q != '0 |-> head.valid != '0)
  `ERW_ASSERT(a_go_apart, &go |-> !pair_clash)
  `ERW_ASSERT(a_defer_once, (defer & {flight_q[1][Span-1].late, flight_q[0][Span-1].late}) == '0)
  `ERW_ASSERT(a_port_order, go[1] |-> !pending[0] || go[0])
  `ERW_ASSERT(a_write_lanes, go[0] && head.q32 |-> head.lane_en[0][LANES-1:1] == '0)
  `ERW_ASSERT(a_write_lanes1, go[1] && head.q32 |-> head.lane_en[1][LANES-1:1] == '0)
  for (genvar k = 0; k < 2; k++) begin : g_port_assert
    `ERW_ASSERT_HANDSHAKE(a_w_hold, w_valid_i[k], w_ready_o[k], {
                          w_proc_i, w_q32_i, w_row_i[k], w_lane_en_i[k], w_add_i[k], w_data_i[k]})
  end

endmodule
