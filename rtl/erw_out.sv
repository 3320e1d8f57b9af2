// =============================================================================
// erw_out.sv : hard-decision readout and output stream
// =============================================================================

`include "erw_assert.svh"

module erw_out
  import erw_pkg::*;
(
  input logic clk_i,
  input logic arst_ni,

  input  logic      out_cmd_valid_i,
  output logic      out_cmd_ready_o,
  input  out_cmd_t  out_cmd_i,
  output logic      out_done_valid_o,
  output out_done_t out_done_o,

  output logic                       dr_valid_o,
  output logic                       dr_ctx_o,
  output logic                       dr_q32_o,
  output logic [COL_W-1:0]           dr_bank_o,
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

  // ===========================================================================
  // Reset release
  // ===========================================================================

  logic rst_ni;

  erw_rst_sync #(
    .STAGES(1)
  ) u_rst (
    .clk_i (clk_i),
    .rst_ni(arst_ni),
    .rst_no(rst_ni)
  );

  // The accumulator counts bits, because a GF(32) beat ends inside a symbol.
  // It holds the reads in flight besides one beat, so that a bank can be
  // requested in every cycle that the stream takes a beat.
  localparam int BANK_W = MAX_Z * GF4_W;
  localparam int RD_STAGES = DR_RD_LAT + 1;
  localparam int ACC_W = OUT_DATA_W * (RD_STAGES + 1) + BANK_W;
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
  logic   [   K_W-1:0] cmd_nb;
  logic   [   K_W-1:0] cmd_mb;
  logic   [   K_W-1:0] cmd_z;
  logic   [   K_W-1:0] cmd_s;
  logic   [   K_W-1:0] k_total_q;
  logic   [   K_W-1:0] k_read_q;
  logic   [ COL_W-1:0] bank_q;
  logic                last_sent;
  logic                done_valid_q;
  logic   [FCNT_W-1:0] fifo_cnt_q;
  logic   [FCNT_W-1:0] fifo_cnt_d;
  logic                cmd_ready_q;
  logic                enc_open_q;
  logic                enc_open_d;
  logic                enc_ready_q;
  logic                enc_push;
  logic                idle_next;
  logic                cmd_take;
  logic                cmd_enc;

  // TUSER comes from the command, so a new one waits until the stream is empty
  assign cmd_take = out_cmd_valid_i && cmd_ready_q;
  assign cmd_enc = HAS_ENC && out_cmd_i.enc;
  assign idle_next = (state_q == OS_INIT) || (state_q == OS_IDLE && !cmd_take) ||
                     ((state_q == OS_RUN || state_q == OS_ENC) && last_sent);

  // An encode job takes beats until its last, and ends when that one is sent
  always_comb begin
    enc_open_d = enc_open_q;
    if (cmd_take) begin
      enc_open_d = cmd_enc;
    end else if (enc_push && enc_last_i) begin
      enc_open_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_ready_q <= 1'b0;
      enc_open_q  <= 1'b0;
      enc_ready_q <= 1'b0;
    end else begin
      cmd_ready_q <= idle_next && (fifo_cnt_d == '0);
      enc_open_q  <= enc_open_d;
      enc_ready_q <= enc_open_d && (fifo_cnt_d < FCNT_W'(FIFO_D));
    end
  end

  assign out_cmd_ready_o = cmd_ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= OS_INIT;
      done_valid_q <= 1'b0;
      ctx_q        <= 1'b0;
      slot_q       <= '0;
      seq_q        <= '0;
    end else begin
      done_valid_q <= last_sent;
      unique case (state_q)
        OS_IDLE: begin
          if (cmd_take) begin
            state_q <= cmd_enc ? OS_ENC : OS_SETUP;
            ctx_q   <= out_cmd_i.ctx;
            slot_q  <= out_cmd_i.slot;
            seq_q   <= out_cmd_i.seq;
          end
        end
        OS_INIT:  state_q <= OS_IDLE;
        OS_SETUP: state_q <= OS_RUN;
        default: begin
          if (last_sent) begin
            state_q <= OS_IDLE;
          end
        end
      endcase
    end
  end

  // K is computed as the command is taken, which keeps the multiply off the
  // setup cycle's path from the first read to the flight count. It is written
  // as one sum of products on the upper bits of Z, so that nothing waits for
  // nb - mb. The code entry rules keep mb below nb and Z a multiple of 8, so
  // the sum equals (nb - mb) * Z - S.
  assign cmd_nb = K_W'(out_cmd_i.hdr.nb);
  assign cmd_mb = K_W'(out_cmd_i.hdr.mb);
  assign cmd_z  = K_W'({out_cmd_i.hdr.z[Z_W-1:LANE_W], LANE_W'(0)});
  assign cmd_s  = K_W'(out_cmd_i.s);

  always_ff @(posedge clk_i) begin
    if (cmd_take) begin
      q32_q     <= HAS_GF32 && out_cmd_i.hdr.q32;
      z_q       <= out_cmd_i.hdr.z;
      k_total_q <= cmd_nb * cmd_z - cmd_mb * cmd_z - cmd_s;
    end
  end

  assign out_done_valid_o = done_valid_q;
  assign out_done_o.ctx   = ctx_q;
  assign out_done_o.slot  = slot_q;

  // ===========================================================================
  // Bank reads
  // ===========================================================================

  // A read is decided one cycle before it leaves on dr_*, and the first one
  // in the setup cycle, so the request register adds no latency. Bits in
  // flight count against the accumulator, which never takes more than it
  // can hold.
  logic [   ACNT_W-1:0]             acc_cnt_q;
  logic [   ACNT_W-1:0]             acc_cnt_d;
  logic [   ACNT_W-1:0]             acc_base;
  logic [    ACC_W-1:0]             acc_q;
  logic [   ACNT_W-1:0]             flight_q;
  logic [   ACNT_W-1:0]             flight_d;
  logic [      K_W-1:0]             k_left;
  logic [    COL_W-1:0]             bank_next;
  logic [      Z_W-1:0]             rd_len;
  logic [   ACNT_W-1:0]             rd_bits;
  logic                             reading;
  logic                             all_read;
  logic                             emit;
  logic                             emit_last;
  logic                             rd_issue;

  logic [RD_STAGES-1:0]             rd_valid_q;
  logic [RD_STAGES-1:0][ACNT_W-1:0] rd_bits_q;
  logic [RD_STAGES-1:0][ MAX_Z-1:0] rd_mask_q;
  logic                             land;
  logic [   ACNT_W-1:0]             land_bits;
  logic [    COL_W-1:0]             dr_bank_q;

  assign reading   = (state_q == OS_SETUP) || (state_q == OS_RUN);
  assign k_left    = (state_q == OS_SETUP) ? k_total_q : k_read_q;
  assign bank_next = (state_q == OS_SETUP) ? '0 : bank_q;
  assign rd_len    = (k_left < K_W'(z_q)) ? Z_W'(k_left) : z_q;
  assign rd_bits   = q32_q ? ACNT_W'(rd_len) * ACNT_W'(GF32_W) : ACNT_W'(rd_len) * ACNT_W'(GF4_W);
  assign land      = rd_valid_q[RD_STAGES-1];
  assign land_bits = rd_bits_q[RD_STAGES-1];
  assign all_read  = (k_read_q == '0) && (flight_q == '0);

  // A whole bank is reserved, which keeps the bank length off the room check
  assign rd_issue  = reading && (k_left != '0) && (acc_base + flight_q <= ACNT_W'(ACC_W - BANK_W));

  assign flight_d  = flight_q - (land ? land_bits : '0) + (rd_issue ? rd_bits : '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= '0;
      flight_q   <= '0;
    end else begin
      rd_valid_q <= RD_STAGES'({rd_valid_q, rd_issue});
      flight_q   <= flight_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (reading) begin
      k_read_q <= k_left - (rd_issue ? K_W'(rd_len) : '0);
      bank_q   <= bank_next + COL_W'(rd_issue);
    end
    if (rd_issue) begin
      dr_bank_q <= bank_next;
    end

    // Length and mask load in every cycle to keep rd_issue off their enables.
    // Only a read that lands uses them.
    rd_bits_q[0] <= rd_bits;
    for (int i = 0; i < MAX_Z; i++) begin
      rd_mask_q[0][i] <= Z_W'(i) < rd_len;
    end
    for (int d = 1; d < RD_STAGES; d++) begin
      rd_bits_q[d] <= rd_bits_q[d-1];
      rd_mask_q[d] <= rd_mask_q[d-1];
    end
  end

  assign dr_valid_o = rd_valid_q[0];
  assign dr_ctx_o   = ctx_q;
  assign dr_q32_o   = q32_q;
  assign dr_bank_o  = dr_bank_q;

  // ===========================================================================
  // Symbol accumulator
  // ===========================================================================

  // Decisions of one bank packed LSB first, log2(q) bits each
  logic [BANK_W-1:0] bank_bits;
  logic [ ACC_W-1:0] acc_shifted;

  if (HAS_GF32) begin : g_pack32
    always_comb begin
      for (int i = 0; i < MAX_Z; i++) begin
        bank_bits[i*GF4_W+:GF4_W] = rd_mask_q[RD_STAGES-1][i] ? dr_hd_i[i][GF4_W-1:0] : '0;
      end
      if (q32_q) begin
        bank_bits = '0;
        for (int i = 0; i < MAX_Z32; i++) begin
          bank_bits[i*GF32_W+:GF32_W] = rd_mask_q[RD_STAGES-1][i] ? dr_hd_i[i] : '0;
        end
      end
    end
  end else begin : g_pack4
    always_comb begin
      for (int i = 0; i < MAX_Z; i++) begin
        bank_bits[i*GF4_W+:GF4_W] = rd_mask_q[RD_STAGES-1][i] ? dr_hd_i[i][GF4_W-1:0] : '0;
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
    acc_cnt_d = acc_base + (land ? land_bits : '0);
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
    end else if (land) begin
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
  logic               push;
  logic               pop;
  beat_t              head;
  beat_t              tail;

  // An encode job streams its own packed codeword through the FIFO
  assign enc_ready_o = enc_ready_q;
  assign enc_push    = enc_valid_i && enc_ready_q;
  assign push        = emit || enc_push;
  assign pop         = fifo_cnt_q != '0 && m_axis_tready_i;
  assign head        = fifo_q[fifo_rd_q];
  assign fifo_cnt_d  = fifo_cnt_q + FCNT_W'(push) - FCNT_W'(pop);

  always_comb begin
    if (state_q == OS_ENC) begin
      tail.data = enc_data_i;
      tail.last = enc_last_i;
    end else begin
      tail.data = acc_q[OUT_DATA_W-1:0];
      tail.last = emit_last;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fifo_rd_q  <= '0;
      fifo_wr_q  <= '0;
      fifo_cnt_q <= '0;
    end else begin
      fifo_rd_q  <= fifo_rd_q + FPTR_W'(pop);
      fifo_wr_q  <= fifo_wr_q + FPTR_W'(push);
      fifo_cnt_q <= fifo_cnt_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      fifo_q[fifo_wr_q] <= tail;
    end
  end

  assign last_sent       = pop && head.last;
  assign m_axis_tvalid_o = fifo_cnt_q != '0;
  assign m_axis_tdata_o  = head.data;
  assign m_axis_tlast_o  = head.last;
  assign m_axis_tuser_o  = {seq_q, slot_q};

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic [    5:0] info_cols_q;
  logic [K_W-1:0] s_q;

  always_ff @(posedge clk_i) begin
    if (cmd_take) begin
      info_cols_q <= out_cmd_i.hdr.nb - 6'(out_cmd_i.hdr.mb);
      s_q         <= cmd_s;
    end
  end
`endif

  `ERW_ASSERT(a_out_k_total,
              state_q == OS_SETUP |-> k_total_q == K_W'(info_cols_q) * K_W'(z_q) - s_q)
  `ERW_ASSERT_HANDSHAKE(a_out_hold, m_axis_tvalid_o, m_axis_tready_i, {
                        m_axis_tdata_o, m_axis_tuser_o, m_axis_tlast_o})
  `ERW_ASSERT_FIFO(a_out_fifo, push, pop, fifo_cnt_q == FCNT_W'(FIFO_D), fifo_cnt_q == '0)
  `ERW_ASSERT(a_out_acc_room, acc_cnt_d <= ACNT_W'(ACC_W))
  `ERW_ASSERT(a_out_flight_room,
              (ACNT_W + 1)'(acc_cnt_q) + (ACNT_W + 1)'(flight_q) <= (ACNT_W + 1)'(ACC_W))
  `ERW_ASSERT(a_out_flight_clear, state_q == OS_SETUP |-> flight_q == '0 && rd_valid_q == '0)
  `ERW_ASSERT(a_out_z32, state_q == OS_RUN && q32_q |-> z_q <= Z_W'(MAX_Z32))
  `ERW_ASSERT(a_out_cmd_idle, out_done_valid_o |-> state_q == OS_IDLE)
  `ERW_ASSERT(a_out_ready_idle, cmd_ready_q |-> state_q == OS_IDLE && fifo_cnt_q == '0)
  `ERW_ASSERT(a_out_enc_alone, enc_push |-> state_q == OS_ENC && !emit)

endmodule
