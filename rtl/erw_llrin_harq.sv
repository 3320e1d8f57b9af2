// =============================================================================
// erw_llrin_harq.sv : intake writes through the HARQ process
// =============================================================================

`include "erw_assert.svh"

module erw_llrin_harq
  import erw_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input logic              q32_i,
  input logic              bypass_i,
  input logic              ctx_off_i,
  input logic [PROC_W-1:0] proc_i,

  input  logic issue_i,
  input  logic issue_add_i,
  output logic full_o,
  output logic empty_o,

  input logic [1:0]                        up_valid_i,
  input logic [1:0][ COL_W-1:0]            up_bank_i,
  input logic [1:0][WORD_W-1:0]            up_word_i,
  input logic [1:0][ LANES-1:0]            up_lane_en_i,
  input logic [1:0][ LANES-1:0][SYM_W-1:0] up_data_i,

  output logic [1:0]                        ld_valid_o,
  output logic [1:0][ COL_W-1:0]            ld_bank_o,
  output logic [1:0][WORD_W-1:0]            ld_word_o,
  output logic [1:0][ LANES-1:0]            ld_lane_en_o,
  output logic [1:0][ LANES-1:0][SYM_W-1:0] ld_data_o,

  output logic [       1:0]                  w_valid_o,
  input  logic [       1:0]                  w_ready_i,
  output logic [PROC_W-1:0]                  w_proc_o,
  output logic                               w_q32_o,
  output logic [       1:0][HARQ_ROW_AW-1:0] w_row_o,
  output logic [       1:0][      LANES-1:0] w_lane_en_o,
  output logic [       1:0][      LANES-1:0] w_add_o,
  output logic [       1:0][ HARQ_ROW_W-1:0] w_data_o,

  input logic [1:0]                 c_valid_i,
  input logic [1:0][     LANES-1:0] c_lane_en_i,
  input logic [1:0][HARQ_ROW_W-1:0] c_data_i
);

  // A chunk reaches the queue LR_RD_LAT + 3 cycles after its issue at
  // q = 4 and one cycle later at q = 32. The walker is held while the queue
  // could not take every issue in flight. The queue holds its head in the
  // write port registers and DEPTH entries behind it, and DEPTH is a power of
  // two so that the entry read stays in range.
  localparam int DEPTH = 8;
  localparam int PTR_W = $clog2(DEPTH);
  localparam int CNT_W = PTR_W + 1;
  localparam int UP_LAT4 = LR_RD_LAT + 3;
  localparam int FLIGHT = UP_LAT4 + 2;
  localparam int SIDE_DEPTH = HARQ_CTX_LAT + 1;
  localparam int SIDE_PTR_W = $clog2(SIDE_DEPTH);
  localparam int SIDE_CNT_W = $clog2(SIDE_DEPTH + 1);

  typedef struct packed {
    logic                        add;
    logic [1:0][HARQ_ROW_AW-1:0] row;
    logic [1:0][LANES-1:0]       lane_en;
    logic [1:0][COL_W-1:0]       bank;
    logic [1:0][WORD_W-1:0]      word;
    logic [1:0][LANES-1:0]       ctx_en;
    logic [1:0][HARQ_ROW_W-1:0]  data;
  } entry_t;

  typedef struct packed {
    logic [COL_W-1:0]  bank;
    logic [WORD_W-1:0] word;
    logic [LANES-1:0]  ctx_en;
  } side_t;

  // ===========================================================================
  // Issues in flight
  // ===========================================================================

  logic [FLIGHT-1:0] issue_q;
  logic [FLIGHT-1:0] add_q;
  logic              up_add;
  logic [   CNT_W:0] flight;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_q <= '0;
      add_q   <= '0;
    end else begin
      issue_q <= {issue_q[FLIGHT-2:0], issue_i};
      add_q   <= {add_q[FLIGHT-2:0], issue_add_i};
    end
  end

  assign up_add = q32_i ? add_q[UP_LAT4+1] : add_q[UP_LAT4];

  always_comb begin
    flight = '0;
    for (int i = 0; i < FLIGHT; i++) begin
      flight = flight + (CNT_W + 1)'(issue_q[i]);
    end
  end

  // ===========================================================================
  // Row addresses
  // ===========================================================================

  entry_t              push_entry;
  logic   [       1:0] push_valid;
  logic   [LANE_W-1:0] first_lane;
  logic                second_in_word;

  always_comb begin
    first_lane = '0;
    for (int l = LANES - 1; l >= 0; l--) begin
      if (up_lane_en_i[0][l]) first_lane = LANE_W'(l);
    end
    second_in_word = first_lane != LANE_W'(LANES - 1) && up_lane_en_i[0][first_lane+1'b1];
  end

  always_comb begin
    push_entry     = '0;
    push_valid     = '0;
    push_entry.add = up_add;
    if (q32_i) begin
      push_valid[0]         = up_valid_i[0];
      push_entry.row[0]     = harq_row32(up_bank_i[0], up_word_i[0], first_lane);
      push_entry.lane_en[0] = LANES'(1);
      push_entry.bank[0]    = up_bank_i[0];
      push_entry.word[0]    = up_word_i[0];
      push_entry.ctx_en[0]  = LANES'(1) << first_lane;
      push_entry.data[0]    = HARQ_ROW_W'(up_data_i[0][first_lane]);
      push_entry.lane_en[1] = LANES'(1);
      if (second_in_word) begin
        push_valid[1]        = up_valid_i[0];
        push_entry.row[1]    = harq_row32(up_bank_i[0], up_word_i[0], first_lane + 1'b1);
        push_entry.bank[1]   = up_bank_i[0];
        push_entry.word[1]   = up_word_i[0];
        push_entry.ctx_en[1] = LANES'(1) << (first_lane + 1'b1);
        push_entry.data[1]   = HARQ_ROW_W'(up_data_i[0][first_lane+1'b1]);
      end else begin
        push_valid[1]        = up_valid_i[1];
        push_entry.row[1]    = harq_row32(up_bank_i[1], up_word_i[1], LANE_W'(0));
        push_entry.bank[1]   = up_bank_i[1];
        push_entry.word[1]   = up_word_i[1];
        push_entry.ctx_en[1] = LANES'(1);
        push_entry.data[1]   = HARQ_ROW_W'(up_data_i[1][0]);
      end
    end else begin
      for (int k = 0; k < 2; k++) begin
        push_valid[k]         = up_valid_i[k];
        push_entry.row[k]     = harq_row4(up_bank_i[k], up_word_i[k]);
        push_entry.lane_en[k] = up_lane_en_i[k];
        push_entry.bank[k]    = up_bank_i[k];
        push_entry.word[k]    = up_word_i[k];
        push_entry.ctx_en[k]  = up_lane_en_i[k];
        for (int l = 0; l < LANES; l++) begin
          push_entry.data[k][l*SYM4_W+:SYM4_W] = up_data_i[k][l][SYM4_W-1:0];
        end
      end
    end
  end

  // ===========================================================================
  // Write queue
  // ===========================================================================

  // count_q counts the head as well. A push goes straight to the head when
  // the head is free or leaves in the same cycle.
  entry_t [DEPTH-1:0]      queue_q;
  logic   [DEPTH-1:0][1:0] queue_valid_q;
  logic   [PTR_W-1:0]      head_q;
  logic   [PTR_W-1:0]      tail_q;
  logic   [CNT_W-1:0]      count_q;
  logic                    push;
  logic                    pop;
  logic                    push_head;
  logic                    push_queue;
  logic                    pop_queue;
  logic   [      1:0]      accept;
  entry_t                  head_entry_q;
  logic   [      1:0]      head_valid_q;
  entry_t                  head;
  logic   [      1:0]      head_valid;

  assign head       = head_entry_q;
  assign head_valid = head_valid_q;

  assign push       = !bypass_i && |up_valid_i;
  assign accept     = head_valid & w_ready_i;
  assign pop        = count_q != '0 && (head_valid & ~accept) == '0;
  assign push_head  = push && (count_q == '0 || (count_q == CNT_W'(1) && pop));
  assign push_queue = push && !push_head;
  assign pop_queue  = pop && count_q > CNT_W'(1);

  function automatic logic [PTR_W-1:0] ptr_next(input logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q        <= '0;
      tail_q        <= '0;
      count_q       <= '0;
      head_valid_q  <= '0;
      queue_valid_q <= '0;
    end else begin
      if (push_queue) begin
        tail_q                <= ptr_next(tail_q);
        queue_valid_q[tail_q] <= push_valid;
      end
      if (pop_queue) begin
        head_q <= ptr_next(head_q);
      end
      count_q <= count_q + CNT_W'(push) - CNT_W'(pop);
      if (push_head) begin
        head_valid_q <= push_valid;
      end else if (pop_queue) begin
        head_valid_q <= queue_valid_q[head_q];
      end else if (pop) begin
        head_valid_q <= '0;
      end else begin
        head_valid_q <= head_valid_q & ~accept;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < DEPTH; i++) begin
      if (push_queue && tail_q == PTR_W'(i)) begin
        queue_q[i].add     <= push_entry.add;
        queue_q[i].row     <= push_entry.row;
        queue_q[i].lane_en <= push_entry.lane_en;
        queue_q[i].bank    <= push_entry.bank;
        queue_q[i].word    <= push_entry.word;
        queue_q[i].ctx_en  <= push_entry.ctx_en;
        queue_q[i].data    <= push_entry.data;
      end
    end
    if (push_head) begin
      head_entry_q <= push_entry;
    end else if (pop_queue) begin
      head_entry_q <= queue_q[head_q];
    end
  end

  assign full_o = (CNT_W + 1)'(count_q) + flight + 1'b1 > (CNT_W + 1)'(DEPTH + 1);

  // The write port leaves straight from the head registers
  logic [1:0][LANES-1:0] head_add;

  assign head_add    = {{LANES{head.add}}, {LANES{head.add}}};

  assign w_valid_o   = head_valid_q;
  assign w_proc_o    = proc_i;
  assign w_q32_o     = q32_i;
  assign w_row_o     = head.row;
  assign w_lane_en_o = head.lane_en;
  assign w_add_o     = head_add;
  assign w_data_o    = head.data;

  // ===========================================================================
  // Rows inside the process pipeline
  // ===========================================================================

  // The store answers each port in the order of its writes, after
  // HARQ_CTX_LAT cycles or later, and holds at most HARQ_CTX_LAT + 1 writes
  // of a port at once. Each port keeps the context place of its writes in
  // flight in a queue of its own.
  side_t [1:0][SIDE_DEPTH-1:0] side_q;
  logic  [1:0][SIDE_PTR_W-1:0] side_wr_q;
  logic  [1:0][SIDE_PTR_W-1:0] side_rd_q;
  logic  [1:0][SIDE_CNT_W-1:0] side_count_q;
  side_t [1:0]                 side_head;

  function automatic logic [SIDE_PTR_W-1:0] side_next(input logic [SIDE_PTR_W-1:0] ptr);
    return (ptr == SIDE_PTR_W'(SIDE_DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      side_wr_q    <= '0;
      side_rd_q    <= '0;
      side_count_q <= '0;
    end else begin
      for (int k = 0; k < 2; k++) begin
        if (accept[k]) begin
          side_wr_q[k] <= side_next(side_wr_q[k]);
        end
        if (c_valid_i[k]) begin
          side_rd_q[k] <= side_next(side_rd_q[k]);
        end
        side_count_q[k] <= side_count_q[k] + SIDE_CNT_W'(accept[k]) - SIDE_CNT_W'(c_valid_i[k]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < 2; k++) begin
      for (int i = 0; i < SIDE_DEPTH; i++) begin
        if (accept[k] && side_wr_q[k] == SIDE_PTR_W'(i)) begin
          side_q[k][i].bank   <= head.bank[k];
          side_q[k][i].word   <= head.word[k];
          side_q[k][i].ctx_en <= head.ctx_en[k];
        end
      end
    end
  end

  // The read pointer has spare codes past SIDE_DEPTH - 1 that the reset never
  // reaches. They select no entry and read 0, because a read past the end
  // would leave the port undefined there and the equivalence step cannot
  // pair the load registers behind it.
  always_comb begin
    side_head = '0;
    for (int k = 0; k < 2; k++) begin
      for (int i = 0; i < SIDE_DEPTH; i++) begin
        if (side_rd_q[k] == SIDE_PTR_W'(i)) begin
          side_head[k] = side_q[k][i];
        end
      end
    end
  end

  // ===========================================================================
  // Context writes
  // ===========================================================================

  // The intake registers the load port after this selection
  logic [1:0][LANES-1:0][SYM_W-1:0] ctx_data;

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      for (int l = 0; l < LANES; l++) begin
        ctx_data[k][l] = q32_i ? SYM_W'(c_data_i[k]) : SYM_W'(c_data_i[k][l*SYM4_W+:SYM4_W]);
      end
    end
  end

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      if (bypass_i) begin
        ld_valid_o[k]   = up_valid_i[k];
        ld_bank_o[k]    = up_bank_i[k];
        ld_word_o[k]    = up_word_i[k];
        ld_lane_en_o[k] = up_lane_en_i[k];
        ld_data_o[k]    = up_data_i[k];
      end else begin
        ld_valid_o[k]   = c_valid_i[k] && !ctx_off_i;
        ld_bank_o[k]    = side_head[k].bank;
        ld_word_o[k]    = side_head[k].word;
        ld_lane_en_o[k] = side_head[k].ctx_en;
        ld_data_o[k]    = ctx_data[k];
      end
    end
  end

  assign empty_o = count_q == '0 && side_count_q == '0;

  logic unused_lane_en;
  assign unused_lane_en = ^c_lane_en_i;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `ERW_ASSERT(a_harq_no_overflow, push |-> count_q <= CNT_W'(DEPTH) || pop)
  `ERW_ASSERT(a_harq_head_held, count_q != '0 |-> head_valid != '0)
  `ERW_ASSERT(a_harq_head_stable, count_q != '0 && !pop |=> $stable(head_entry_q))
  `ERW_ASSERT(a_harq_first_port, push |-> up_valid_i[0])
  `ERW_ASSERT_FIFO(a_harq_side0, accept[0], c_valid_i[0],
                   side_count_q[0] == SIDE_CNT_W'(SIDE_DEPTH), side_count_q[0] == '0)
  `ERW_ASSERT_FIFO(a_harq_side1, accept[1], c_valid_i[1],
                   side_count_q[1] == SIDE_CNT_W'(SIDE_DEPTH), side_count_q[1] == '0)
  `ERW_ASSERT(a_harq_q32_second, q32_i && up_valid_i[1] |-> up_lane_en_i[1] == LANES'(1))
  `ERW_ASSERT(a_harq_bypass_quiet, bypass_i |-> count_q == '0 && w_valid_o == '0)

endmodule
