// =============================================================================
// erw_out.sv : hard-decision readout and output stream
// =============================================================================

`include "erw_assert.svh"

module erw_out
  import erw_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input  logic      out_cmd_valid_i,
  output logic      out_cmd_ready_o,
  input  out_cmd_t  out_cmd_i,
  output logic      out_done_valid_o,
  output out_done_t out_done_o,

  output logic                       dr_valid_o,
  output logic                       dr_ctx_o,
  output logic [COL_W-1:0]           dr_bank_o,
  output logic                       dr_q32_o,
  input  logic [MAX_Z-1:0][GF_W-1:0] dr_hd_i,

  output logic                  m_axis_tvalid_o,
  input  logic                  m_axis_tready_i,
  output logic [OUT_DATA_W-1:0] m_axis_tdata_o,
  output logic [   TUSER_W-1:0] m_axis_tuser_o,
  output logic                  m_axis_tlast_o,

  input  logic                  enc_valid_i,
  output logic                  enc_ready_o,
  input  logic [OUT_DATA_W-1:0] enc_data_i,
  input  logic                  enc_last_i
);

  // The accumulator counts bits, because a GF(32) beat ends inside a symbol
  localparam int BANK_W = MAX_Z * GF4_W;
  localparam int ACC_W = OUT_DATA_W + BANK_W;
  localparam int ACNT_W = $clog2(ACC_W + 1);
  localparam int K_W = POS_W + 1;
  localparam int FIFO_D = 4;
  localparam int FPTR_W = $clog2(FIFO_D);
  localparam int FCNT_W = FPTR_W + 1;

  typedef enum logic [2:0] {
    OS_INIT,
    OS_IDLE,
    OS_SETUP,
    OS_RUN,
    OS_ENC
  } state_e;

  typedef struct packed {
    logic                  last;
    logic [OUT_DATA_W-1:0] data;
  } beat_t;

  // ===========================================================================
  // Command
  // ===========================================================================

  state_e              state_q;
  logic                ctx_q;
  logic                q32_q;
  logic   [SLOT_W-1:0] slot_q;
  logic   [ SEQ_W-1:0] seq_q;
  logic   [   Z_W-1:0] z_q;
  logic   [       5:0] info_cols_q;
  logic   [   K_W-1:0] s_q;
  logic   [   K_W-1:0] k_read_q;
  logic   [ COL_W-1:0] bank_q;
  logic                last_sent;
  logic                enc_sent;
  logic                done_valid_q;
  logic   [FCNT_W-1:0] fifo_cnt_q;

  logic                cmd_take;

  // TUSER comes from the command, so a new one waits until the stream is empty
  assign out_cmd_ready_o = (state_q == OS_IDLE) && (fifo_cnt_q == '0);
  assign cmd_take        = out_cmd_valid_i && out_cmd_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= OS_INIT;
      done_valid_q <= 1'b0;
      ctx_q        <= 1'b0;
      slot_q       <= '0;
      seq_q        <= '0;
    end else begin
      done_valid_q <= last_sent || enc_sent;
      unique case (state_q)
        OS_IDLE: begin
          if (cmd_take) begin
            state_q <= (HAS_ENC && out_cmd_i.enc) ? OS_ENC : OS_SETUP;
            ctx_q   <= out_cmd_i.ctx;
            slot_q  <= out_cmd_i.slot;
            seq_q   <= out_cmd_i.seq;
          end
        end
        OS_INIT:  state_q <= OS_IDLE;
        OS_SETUP: state_q <= OS_RUN;
        OS_ENC: begin
          if (enc_sent) begin
            state_q <= OS_IDLE;
          end
        end
        default: begin
          if (last_sent) begin
            state_q <= OS_IDLE;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (cmd_take) begin
      q32_q       <= HAS_GF32 && out_cmd_i.hdr.q32;
      z_q         <= out_cmd_i.hdr.z;
      info_cols_q <= out_cmd_i.hdr.nb - 6'(out_cmd_i.hdr.mb);
      s_q         <= K_W'(out_cmd_i.s);
    end
  end

  assign out_done_valid_o = done_valid_q;
  assign out_done_o.ctx   = ctx_q;
  assign out_done_o.slot  = slot_q;

  // ===========================================================================
  // Bank reads
  // ===========================================================================

  logic [ACNT_W-1:0] acc_cnt_q;
  logic [ACNT_W-1:0] acc_cnt_d;
  logic [ACNT_W-1:0] acc_base;
  logic [ ACC_W-1:0] acc_q;
  logic              rd_pend_q;
  logic [ACNT_W-1:0] rd_bits_q;
  logic [   Z_W-1:0] rd_len;
  logic [ MAX_Z-1:0] rd_mask_q;
  logic              all_read;
  logic              emit;
  logic              emit_last;
  logic              rd_issue;

  assign all_read = (k_read_q == '0) && !rd_pend_q;
  assign rd_len = (k_read_q < K_W'(z_q)) ? Z_W'(k_read_q) : z_q;

  // A read lands next cycle; keep room for a whole bank behind at most one beat
  assign rd_issue = (state_q == OS_RUN) && (k_read_q != '0) &&
                    ((acc_cnt_d <= ACNT_W'(OUT_DATA_W)) ||
                     ((acc_cnt_d <= ACNT_W'(2 * OUT_DATA_W)) &&
                      (FCNT_W'(fifo_cnt_q) + FCNT_W'(emit) < FCNT_W'(FIFO_D))));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_pend_q <= 1'b0;
    end else begin
      rd_pend_q <= rd_issue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == OS_SETUP) begin
      k_read_q <= K_W'(info_cols_q) * K_W'(z_q) - s_q;
      bank_q   <= '0;
    end else if (rd_issue) begin
      k_read_q  <= k_read_q - K_W'(rd_len);
      bank_q    <= bank_q + COL_W'(1);
      rd_bits_q <= q32_q ? ACNT_W'(rd_len) * ACNT_W'(GF32_W) : ACNT_W'(rd_len) * ACNT_W'(GF4_W);
      for (int i = 0; i < MAX_Z; i++) begin
        rd_mask_q[i] <= Z_W'(i) < rd_len;
      end
    end
  end

  assign dr_valid_o = rd_issue;
  assign dr_ctx_o   = ctx_q;
  assign dr_bank_o  = bank_q;
  assign dr_q32_o   = q32_q;

  // ===========================================================================
  // Symbol accumulator
  // ===========================================================================

  // Decisions of one bank packed LSB first, log2(q) bits each
  logic [BANK_W-1:0] bank_bits;
  logic [ ACC_W-1:0] acc_shifted;

  if (HAS_GF32) begin : g_pack32
    always_comb begin
      for (int i = 0; i < MAX_Z; i++) begin
        bank_bits[i*GF4_W+:GF4_W] = rd_mask_q[i] ? dr_hd_i[i][GF4_W-1:0] : '0;
      end
      if (q32_q) begin
        bank_bits = '0;
        for (int i = 0; i < MAX_Z32; i++) begin
          bank_bits[i*GF32_W+:GF32_W] = rd_mask_q[i] ? dr_hd_i[i] : '0;
        end
      end
    end
  end else begin : g_pack4
    always_comb begin
      for (int i = 0; i < MAX_Z; i++) begin
        bank_bits[i*GF4_W+:GF4_W] = rd_mask_q[i] ? dr_hd_i[i][GF4_W-1:0] : '0;
      end
    end

    logic unused_hd;
    always_comb begin
      unused_hd = 1'b0;
      for (int i = 0; i < MAX_Z; i++) begin
        unused_hd ^= ^dr_hd_i[i][GF_W-1:GF4_W];
      end
    end
  end

  assign emit = (state_q == OS_RUN) && (FCNT_W'(fifo_cnt_q) < FCNT_W'(FIFO_D)) &&
                ((acc_cnt_q >= ACNT_W'(OUT_DATA_W)) || (all_read && acc_cnt_q != '0));
  assign emit_last = all_read && (acc_cnt_q <= ACNT_W'(OUT_DATA_W));

  always_comb begin
    acc_base    = acc_cnt_q;
    acc_shifted = acc_q;
    if (emit) begin
      acc_shifted = acc_q >> OUT_DATA_W;
      acc_base    = emit_last ? '0 : acc_cnt_q - ACNT_W'(OUT_DATA_W);
    end
    acc_cnt_d = acc_base + (rd_pend_q ? rd_bits_q : '0);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_cnt_q <= '0;
    end else if (state_q == OS_SETUP) begin
      acc_cnt_q <= '0;
    end else begin
      acc_cnt_q <= acc_cnt_d;
    end
  end

  // Bits above the count stay zero, so the last beat comes out padded
  always_ff @(posedge clk_i) begin
    if (state_q == OS_SETUP) begin
      acc_q <= '0;
    end else if (rd_pend_q) begin
      acc_q <= acc_shifted | (ACC_W'(bank_bits) << acc_base);
    end else begin
      acc_q <= acc_shifted;
    end
  end

  // ===========================================================================
  // Output FIFO
  // ===========================================================================

  beat_t [FIFO_D-1:0] fifo_q;
  logic  [FPTR_W-1:0] fifo_rd_q;
  logic  [FPTR_W-1:0] fifo_wr_q;
  logic               pop;
  beat_t              head;

  assign pop  = fifo_cnt_q != '0 && m_axis_tready_i;
  assign head = fifo_q[fifo_rd_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fifo_rd_q  <= '0;
      fifo_wr_q  <= '0;
      fifo_cnt_q <= '0;
    end else begin
      fifo_rd_q  <= fifo_rd_q + FPTR_W'(pop);
      fifo_wr_q  <= fifo_wr_q + FPTR_W'(emit);
      fifo_cnt_q <= fifo_cnt_q + FCNT_W'(emit) - FCNT_W'(pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (emit) begin
      fifo_q[fifo_wr_q].data <= acc_q[OUT_DATA_W-1:0];
      fifo_q[fifo_wr_q].last <= emit_last;
    end
  end

  // An encode job streams its own packed codeword while the FIFO is empty
  assign last_sent       = pop && head.last;
  assign enc_sent        = state_q == OS_ENC && enc_valid_i && m_axis_tready_i && enc_last_i;
  assign enc_ready_o     = state_q == OS_ENC && m_axis_tready_i;
  assign m_axis_tvalid_o = state_q == OS_ENC ? enc_valid_i : fifo_cnt_q != '0;
  assign m_axis_tdata_o  = state_q == OS_ENC ? enc_data_i : head.data;
  assign m_axis_tlast_o  = state_q == OS_ENC ? enc_last_i : head.last;
  assign m_axis_tuser_o  = {seq_q, slot_q};

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `ERW_ASSERT_HANDSHAKE(a_out_hold, m_axis_tvalid_o, m_axis_tready_i, {
                        m_axis_tdata_o, m_axis_tuser_o, m_axis_tlast_o})
  `ERW_ASSERT_FIFO(a_out_fifo, emit, pop, fifo_cnt_q == FCNT_W'(FIFO_D), fifo_cnt_q == '0)
  `ERW_ASSERT(a_out_acc_room, acc_cnt_d <= ACNT_W'(ACC_W))
  `ERW_ASSERT(a_out_z32, state_q == OS_RUN && q32_q |-> z_q <= Z_W'(MAX_Z32))
  `ERW_ASSERT(a_out_cmd_idle, out_done_valid_o |-> state_q == OS_IDLE)
  `ERW_ASSERT(a_out_enc_alone, state_q == OS_ENC |-> fifo_cnt_q == '0)

endmodule
