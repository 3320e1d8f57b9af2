// =============================================================================
// erw_jobq_cpl.sv : completion queue and completion ring writer
// =============================================================================

`include "erw_assert.svh"

module erw_jobq_cpl
  import erw_pkg::*;
#(
  parameter int DEPTH = 4
) (
  input logic clk_i,
  input logic rst_ni,

  input  logic            push_valid_i,
  input  cpl_t            push_i,
  output logic            push_ready_o,
  output logic [SLOT_W:0] push_free_o,

  output logic                  aw_valid_o,
  input  logic                  aw_ready_i,
  output logic [AXI_ADDR_W-1:0] aw_addr_o,
  output logic                  w_valid_o,
  input  logic                  w_ready_i,
  output logic [AXI_DATA_W-1:0] w_data_o,
  input  logic                  b_valid_i,
  output logic                  b_ready_o,
  input  logic [           1:0] b_resp_i,

  input  csr_cfg_t                  cfg_i,
  input  logic                      ring_reset_i,
  input  logic                      halted_i,
  output logic     [RING_PTR_W-1:0] tail_o,
  output logic                      wr_err_o,
  output logic     [           1:0] wr_err_resp_o,

  output logic              free_valid_o,
  output logic [SLOT_W-1:0] free_slot_o,
  output logic              written_o,
  output cpl_t              written_rec_o
);

  localparam int PtrW = $clog2(DEPTH);
  localparam int CountW = $clog2(DEPTH + 1);
  localparam int CplRing = NUM_RINGS;
  localparam logic [1:0] RespOkay = 2'b00;

  typedef enum logic [1:0] {
    WR_IDLE,
    WR_SEND,
    WR_RESP
  } wr_state_e;

  // ===========================================================================
  // Completion queue
  // ===========================================================================

  cpl_t [ DEPTH-1:0] fifo_q;
  logic [  PtrW-1:0] fifo_wr_q;
  logic [  PtrW-1:0] fifo_rd_q;
  logic [CountW-1:0] fifo_count_q;
  logic              fifo_full;
  logic              fifo_empty;
  logic              fifo_pop;
  cpl_t              fifo_head;

  assign fifo_full    = fifo_count_q == CountW'(DEPTH);
  assign fifo_empty   = fifo_count_q == '0;
  assign fifo_head    = fifo_q[fifo_rd_q];
  assign push_ready_o = !fifo_full;
  assign push_free_o  = (SLOT_W + 1)'(DEPTH) - (SLOT_W + 1)'(fifo_count_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fifo_q       <= '0;
      fifo_wr_q    <= '0;
      fifo_rd_q    <= '0;
      fifo_count_q <= '0;
    end else begin
      if (push_valid_i) begin
        fifo_q[fifo_wr_q] <= push_i;
        fifo_wr_q         <= fifo_wr_q == PtrW'(DEPTH - 1) ? '0 : fifo_wr_q + 1'b1;
      end
      if (fifo_pop) begin
        fifo_rd_q <= fifo_rd_q == PtrW'(DEPTH - 1) ? '0 : fifo_rd_q + 1'b1;
      end
      fifo_count_q <= fifo_count_q + CountW'(push_valid_i) - CountW'(fifo_pop);
    end
  end

  // ===========================================================================
  // Ring writer
  // ===========================================================================

  wr_state_e                  wr_state_q;
  logic                       aw_valid_q;
  logic                       w_valid_q;
  logic      [AXI_ADDR_W-1:0] aw_addr_q;
  cpl_t                       rec_q;
  logic      [RING_PTR_W-1:0] tail_q;
  logic      [RING_PTR_W-1:0] tail_next;
  logic                       ring_full;
  logic                       wr_reset_q;
  logic                       wr_start;
  logic                       discard;
  logic                       b_fire;
  logic                       b_okay;
  logic                       ring_reset;

  // The ring settings arrive one cycle late, so a ring reset counts in the
  // cycle it is written and in the cycle after
  assign ring_reset = ring_reset_i || cfg_i.ring_reset[CplRing];

  assign tail_next = (tail_q + 1'b1 == cfg_i.ring_size[CplRing]) ? '0 : tail_q + 1'b1;
  // A ring of size 0 counts as full, because its tail never wraps
  assign ring_full = tail_next == cfg_i.cpl_head || cfg_i.ring_size[CplRing] == '0;

  // While halted the queue drains without writes, so jobs in progress finish
  assign discard = wr_state_q == WR_IDLE && !fifo_empty && halted_i;
  assign wr_start = wr_state_q == WR_IDLE && !fifo_empty && !halted_i && !ring_full && !ring_reset;
  assign fifo_pop = discard || wr_start;
  assign b_fire = b_valid_i && b_ready_o;
  assign b_okay = b_resp_i == RespOkay;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_state_q <= WR_IDLE;
      aw_valid_q <= 1'b0;
      w_valid_q  <= 1'b0;
      aw_addr_q  <= '0;
      rec_q      <= '0;
      wr_reset_q <= 1'b0;
    end else begin
      unique case (wr_state_q)
        WR_IDLE: begin
          if (wr_start) begin
            wr_state_q <= WR_SEND;
            aw_valid_q <= 1'b1;
            w_valid_q <= 1'b1;
            aw_addr_q <= {
              cfg_i.ring_base[CplRing][AXI_ADDR_W-1:4] + (AXI_ADDR_W - 4)'(tail_q), 4'b0000
            };
            rec_q <= fifo_head;
            wr_reset_q <= 1'b0;
          end
        end
        WR_SEND: begin
          if (aw_valid_q && aw_ready_i) begin
            aw_valid_q <= 1'b0;
          end
          if (w_valid_q && w_ready_i) begin
            w_valid_q <= 1'b0;
          end
          if ((!aw_valid_q || aw_ready_i) && (!w_valid_q || w_ready_i)) begin
            wr_state_q <= WR_RESP;
          end
        end
        WR_RESP: begin
          if (b_fire) begin
            wr_state_q <= WR_IDLE;
          end
        end
        default: wr_state_q <= WR_IDLE;
      endcase
      if (wr_state_q != WR_IDLE && ring_reset) begin
        wr_reset_q <= 1'b1;
      end
    end
  end

  // A ring reset during a write keeps the tail at zero when the write lands
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_q <= '0;
    end else if (ring_reset) begin
      tail_q <= '0;
    end else if (b_fire && b_okay && !wr_reset_q) begin
      tail_q <= tail_next;
    end
  end

  assign aw_valid_o    = aw_valid_q;
  assign aw_addr_o     = aw_addr_q;
  assign w_valid_o     = w_valid_q;
  assign w_data_o      = AXI_DATA_W'(rec_q);
  assign b_ready_o     = wr_state_q == WR_RESP;
  assign tail_o        = tail_q;
  assign wr_err_o      = b_fire && !b_okay;
  assign wr_err_resp_o = b_resp_i;

  // A record that failed is dropped with its job and not written again
  assign free_valid_o  = discard || b_fire;
  assign free_slot_o   = discard ? fifo_head.slot : rec_q.slot;
  assign written_o     = b_fire && b_okay;
  assign written_rec_o = rec_q;

  // Settings of the descriptor rings and the other units
  logic unused_cpl;
  assign unused_cpl = ^{cfg_i.enable, cfg_i.offset, cfg_i.frame_timeout,
                        cfg_i.ring_base[NUM_RINGS-1:0], cfg_i.ring_size[NUM_RINGS-1:0],
                        cfg_i.desc_tail, cfg_i.ring_reset[NUM_RINGS-1:0], cfg_i.fatal_clear,
                        cfg_i.harq_clear, cfg_i.et_sets};

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `ERW_ASSERT_FIFO(a_cpl_fifo, push_valid_i, fifo_pop, fifo_full, fifo_empty)
  `ERW_ASSERT_HANDSHAKE(a_aw_stable, aw_valid_o, aw_ready_i, aw_addr_o)
  `ERW_ASSERT_HANDSHAKE(a_w_stable, w_valid_o, w_ready_i, w_data_o)
  `ERW_ASSERT(a_no_write_halted, wr_start |-> !halted_i)
  `ERW_ASSERT(a_no_write_full, wr_start |-> !ring_full)
  `ERW_ASSERT(a_fifo_count, fifo_count_q <= CountW'(DEPTH))

endmodule
