// =============================================================================
// erw_jobq_enc.sv : encoder slot and output order
// =============================================================================

`include "erw_assert.svh"

module erw_jobq_enc
  import erw_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input logic      [NUM_SLOTS-1:0][SEQ_W-1:0] job_seq_i,
  input code_hdr_t [NUM_SLOTS-1:0]            job_hdr_i,
  input logic      [NUM_SLOTS-1:0][     15:0] job_s_i,

  input  logic                 accept_i,
  input  logic                 head_enc_i,
  input  logic    [SLOT_W-1:0] head_slot_i,
  input  logic                 push_enc_i,
  input  logic                 out_room_i,
  input  logic                 recv_proc_i,
  output logic                 recv_enc_o,
  output logic                 enc_free_o,
  output logic                 enc_finish_o,
  output logic    [SLOT_W-1:0] enc_slot_o,
  output status_e              enc_status_o,
  output logic    [ LAT_W-1:0] enc_lat_o,

  input logic [NUM_CTX-1:0]             ctx_decoding_i,
  input logic [NUM_CTX-1:0]             ctx_decoded_i,
  input logic [NUM_CTX-1:0][SLOT_W-1:0] ctx_slot_i,

  input logic                  frm_last_i,
  input logic      [LAT_W-1:0] frm_last_lat_i,
  input logic                  frm_done_valid_i,
  input frm_done_t             frm_done_i,
  input logic                  dec_done_valid_i,
  input dec_done_t             dec_done_i,
  input logic                  enc_ready_i,

  output logic      out_cmd_valid_o,
  input  logic      out_cmd_ready_i,
  output out_cmd_t  out_cmd_o,
  output logic      out_fire_o,
  input  logic      out_done_valid_i,
  input  out_done_t out_done_i
);

  typedef enum logic [2:0] {
    ENC_FREE,
    ENC_LOAD,
    ENC_BUSY,
    ENC_OUTPUT,
    ENC_FINISH
  } enc_state_e;

  // ===========================================================================
  // Encoder
  // ===========================================================================

  enc_state_e               enc_state_q;
  logic       [ SLOT_W-1:0] enc_slot_q;
  status_e                  enc_status_q;
  logic       [  LAT_W-1:0] enc_lat_q;
  logic                     enc_lat_run_q;
  logic                     enc_lat_low_full_q;
  logic                     enc_lat_high_full_q;
  logic                     recv_enc_q;
  logic                     enc_cand;
  logic                     enc_cand_q;
  logic       [NUM_CTX-1:0] enc_older_q;
  logic       [NUM_CTX-1:0] enc_older_d;
  logic       [NUM_CTX-1:0] ctx_decoded_q;
  logic                     enc_first;
  logic                     out_older_q;

  // ===========================================================================
  // Output dispatch
  // ===========================================================================

  logic                     out_cmd_valid_q;
  out_cmd_t                 out_cmd_q;
  logic                     out_ctx;
  logic                     out_start;
  logic                     out_fire;

  assign out_ctx   = (&ctx_decoded_i) ? out_older_q : !ctx_decoded_i[0];
  assign out_start = !out_cmd_valid_q && (|ctx_decoded_i || enc_first) && out_room_i;
  assign out_fire  = out_cmd_valid_q && out_cmd_ready_i;

  // The encoder goes ahead of a context only when it became ready in an
  // earlier cycle; in the same cycle the contexts go first
  assign enc_cand  = HAS_ENC && enc_state_q == ENC_BUSY && enc_ready_i;

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_enc_order
    assign enc_older_d[c] = (enc_cand && !enc_cand_q) ? !ctx_decoded_i[c] :
                            (ctx_decoded_i[c] && !ctx_decoded_q[c]) ? enc_cand_q :
                            enc_older_q[c];
  end

  assign enc_first = enc_cand && &(~ctx_decoded_i | enc_older_d);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enc_cand_q    <= 1'b0;
      enc_older_q   <= '0;
      ctx_decoded_q <= '0;
    end else begin
      enc_cand_q    <= enc_cand;
      enc_older_q   <= enc_older_d;
      ctx_decoded_q <= ctx_decoded_i;
    end
  end

  // Of two decoded contexts the one that finished first goes first
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_older_q <= 1'b0;
    end else if (dec_done_valid_i && ctx_decoding_i[dec_done_i.ctx]) begin
      out_older_q <= ctx_decoded_i[!dec_done_i.ctx] ? !dec_done_i.ctx : dec_done_i.ctx;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_cmd_valid_q <= 1'b0;
      out_cmd_q       <= '0;
    end else begin
      if (out_start && enc_first) begin
        out_cmd_valid_q <= 1'b1;
        out_cmd_q.ctx   <= 1'b0;
        out_cmd_q.enc   <= 1'b1;
        out_cmd_q.slot  <= enc_slot_q;
        out_cmd_q.seq   <= job_seq_i[enc_slot_q];
        out_cmd_q.hdr   <= job_hdr_i[enc_slot_q];
        out_cmd_q.s     <= job_s_i[enc_slot_q];
      end else if (out_start) begin
        out_cmd_valid_q <= 1'b1;
        out_cmd_q.ctx   <= out_ctx;
        out_cmd_q.enc   <= 1'b0;
        out_cmd_q.slot  <= ctx_slot_i[out_ctx];
        out_cmd_q.seq   <= job_seq_i[ctx_slot_i[out_ctx]];
        out_cmd_q.hdr   <= job_hdr_i[ctx_slot_i[out_ctx]];
        out_cmd_q.s     <= job_s_i[ctx_slot_i[out_ctx]];
      end else if (out_fire) begin
        out_cmd_valid_q <= 1'b0;
      end
    end
  end

  assign out_cmd_valid_o = out_cmd_valid_q;
  assign out_cmd_o       = out_cmd_q;
  assign out_fire_o      = out_fire;

  // ===========================================================================
  // Encoder update
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enc_state_q         <= ENC_FREE;
      enc_slot_q          <= '0;
      enc_status_q        <= ST_OK;
      enc_lat_q           <= '0;
      enc_lat_run_q       <= 1'b0;
      enc_lat_low_full_q  <= 1'b0;
      enc_lat_high_full_q <= 1'b0;
      recv_enc_q          <= 1'b0;
    end else begin
      // Latency count
      if (enc_lat_run_q) begin
        {enc_lat_q, enc_lat_low_full_q, enc_lat_high_full_q} <=
          lat_step(enc_lat_q, enc_lat_low_full_q, enc_lat_high_full_q);
      end

      if (accept_i) begin
        recv_enc_q <= head_enc_i;
        if (head_enc_i) begin
          enc_state_q         <= ENC_LOAD;
          enc_slot_q          <= head_slot_i;
          enc_status_q        <= ST_OK;
          enc_lat_q           <= '0;
          enc_lat_low_full_q  <= 1'b0;
          enc_lat_high_full_q <= 1'b0;
          enc_lat_run_q       <= 1'b0;
        end
      end

      // The last beat's report carries the latency at its end
      if (frm_last_i && recv_enc_q) begin
        enc_lat_q           <= frm_last_lat_i;
        enc_lat_low_full_q  <= &frm_last_lat_i[LAT_HALF-1:0];
        enc_lat_high_full_q <= &frm_last_lat_i[LAT_W-1:LAT_HALF];
        enc_lat_run_q       <= 1'b1;
      end

      if (frm_done_valid_i && !frm_done_i.dropped && frm_done_i.enc && enc_state_q == ENC_LOAD) begin
        if (frm_done_i.len_err) begin
          enc_state_q         <= ENC_FINISH;
          enc_status_q        <= ST_FRAME_LENGTH;
          enc_lat_q           <= '0;
          enc_lat_low_full_q  <= 1'b0;
          enc_lat_high_full_q <= 1'b0;
          enc_lat_run_q       <= 1'b0;
        end else begin
          enc_state_q <= ENC_BUSY;
        end
      end

      if (out_fire && out_cmd_q.enc) begin
        enc_state_q <= ENC_OUTPUT;
      end

      if (out_done_valid_i && out_done_i.slot[SLOT_W-1] && enc_state_q == ENC_OUTPUT) begin
        enc_state_q   <= ENC_FINISH;
        enc_lat_run_q <= 1'b0;
      end

      if (push_enc_i && !(accept_i && head_enc_i)) begin
        enc_state_q <= ENC_FREE;
      end
    end
  end

  assign recv_enc_o   = recv_enc_q;
  assign enc_free_o   = enc_state_q == ENC_FREE;
  assign enc_finish_o = enc_state_q == ENC_FINISH;
  assign enc_slot_o   = enc_slot_q;
  assign enc_status_o = enc_status_q;
  assign enc_lat_o    = enc_lat_q;

  // Context fields of the reports
  logic unused_reports;
  assign unused_reports = ^{frm_done_i.ctx, dec_done_i.slot, dec_done_i.iters, dec_done_i.ok,
                            dec_done_i.rule, dec_done_i.u_last,
                            out_done_i.ctx};

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `ERW_ASSERT(
    a_frm_done_loading,
    frm_done_valid_i && !frm_done_i.dropped && !recv_proc_i && frm_done_i.enc |-> enc_state_q == ENC_LOAD)
  `ERW_ASSERT(a_out_done_output,
              out_done_valid_i && out_done_i.slot[SLOT_W-1] |-> enc_state_q == ENC_OUTPUT)
  `ERW_ASSERT(a_out_done_slot,
              out_done_valid_i && out_done_i.slot[SLOT_W-1] |-> out_done_i.slot == enc_slot_q)
  `ERW_ASSERT(
    a_enc_take,
    accept_i && head_enc_i |-> enc_state_q == ENC_FREE || (enc_state_q == ENC_FINISH && push_enc_i))
  `ERW_ASSERT(a_last_lat_counted, frm_last_i && recv_enc_q |-> frm_last_lat_i != '0)
  `ERW_ASSERT(a_lat_low_full, enc_lat_low_full_q == &enc_lat_q[LAT_HALF-1:0])
  `ERW_ASSERT(a_lat_high_full, enc_lat_high_full_q == &enc_lat_q[LAT_W-1:LAT_HALF])
  `ERW_ASSERT_HANDSHAKE(a_out_cmd_stable, out_cmd_valid_o, out_cmd_ready_i, out_cmd_o)

endmodule
