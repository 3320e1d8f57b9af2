// =============================================================================
// erw_jobq_fetch.sv : descriptor ring fetch and descriptor check
// =============================================================================

`include "erw_assert.svh"

module erw_jobq_fetch
  import erw_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  output logic                  ar_valid_o,
  input  logic                  ar_ready_i,
  output logic [AXI_ADDR_W-1:0] ar_addr_o,
  input  logic                  r_valid_i,
  output logic                  r_ready_o,
  input  logic [AXI_DATA_W-1:0] r_data_i,
  input  logic [           1:0] r_resp_i,

  input  csr_cfg_t                                 cfg_i,
  input  logic                                     halted_i,
  output logic     [NUM_RINGS-1:0][RING_PTR_W-1:0] head_o,
  output logic                                     rd_err_o,
  output logic     [          1:0]                 rd_err_ring_o,
  output logic     [          1:0]                 rd_err_resp_o,

  input  logic      [NUM_CODES-1:0] code_valid_i,
  input  code_hdr_t [NUM_CODES-1:0] code_hdr_i,
  input  logic      [NUM_CODES-1:0] code_enc_ok_i,
  output logic      [NUM_CODES-1:0] code_lock_next_o,

  input  logic      [NUM_SLOTS-1:0] slot_free_i,
  output logic                      new_valid_o,
  output desc_t                     new_desc_o,
  output class_e                    new_class_o,
  output code_hdr_t                 new_hdr_o,
  output logic                      chk_valid_o,
  output logic      [   SLOT_W-1:0] chk_slot_o,
  output logic                      chk_bad_o,
  output logic      [    POS_W-1:0] chk_n_o
);

  localparam logic [1:0] RespOkay = 2'b00;
  localparam int KmW = 14;

  // ===========================================================================
  // Ring heads and head buffers
  // ===========================================================================

  logic   [NUM_RINGS-1:0][RING_PTR_W-1:0] head_q;
  logic   [NUM_RINGS-1:0]                 buf_valid_q;
  desc_t  [NUM_RINGS-1:0]                 buf_q;

  logic                                   run;
  logic   [NUM_RINGS-1:0]                 pending;
  logic   [NUM_RINGS-1:0]                 slot_busy;
  logic   [NUM_RINGS-1:0]                 in_entry;
  logic   [NUM_RINGS-1:0]                 candidate;
  logic   [NUM_RINGS-1:0]                 enter;
  logic   [NUM_RINGS-1:0][RING_PTR_W-1:0] head_next;
  logic   [NUM_RINGS-1:0]                 further;
  logic                                   new_valid_q;
  desc_t                                  new_q;
  class_e                                 new_class_q;

  assign run = cfg_i.enable && !halted_i;

  // A descriptor in the entry register is not in the table yet, so its slot
  // counts as busy for one more cycle
  for (genvar r = 0; r < NUM_RINGS; r++) begin : g_ring
    assign pending[r]   = head_q[r] != cfg_i.desc_tail[r];
    assign in_entry[r]  = new_valid_q && new_q.slot == buf_q[r].slot;
    assign slot_busy[r] = !slot_free_i[buf_q[r].slot] || in_entry[r];
    assign candidate[r] = pending[r] && !(buf_valid_q[r] && slot_busy[r]);
    assign head_next[r] = (head_q[r] + 1'b1 == cfg_i.ring_size[r]) ? '0 : head_q[r] + 1'b1;
    assign further[r]   = head_next[r] != cfg_i.desc_tail[r];
  end

  // Entry into the job table
  // The highest non-empty ring wins unless its head is known to wait for its
  // slot. A ring whose head has not been read yet blocks the lower rings.
  always_comb begin
    enter = '0;
    for (int r = NUM_RINGS - 1; r >= 0; r--) begin
      if (candidate[r]) begin
        enter    = '0;
        enter[r] = buf_valid_q[r] && run && !cfg_i.ring_reset[r];
      end
    end
  end

  // The chosen head is registered before it enters the table and samples its
  // code entry. The ring choice and the code table lock are then each within
  // one cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      new_valid_q <= 1'b0;
      new_q       <= '0;
      new_class_q <= CLASS_URGENT;
    end else begin
      new_valid_q <= |enter;
      if (enter[1]) begin
        new_q       <= buf_q[1];
        new_class_q <= CLASS_NORMAL;
      end else if (enter[2]) begin
        new_q       <= buf_q[2];
        new_class_q <= CLASS_BACKGROUND;
      end else if (enter[0]) begin
        new_q       <= buf_q[0];
        new_class_q <= CLASS_URGENT;
      end
    end
  end

  assign new_valid_o = new_valid_q;
  assign new_desc_o  = new_q;
  assign new_class_o = new_class_q;
  assign new_hdr_o   = code_hdr_i[new_desc_o.code];

  // The entry of a descriptor under check is locked in the cycle its code is
  // sampled, so a code table write in that cycle gets SLVERR. The lock is
  // given for the next cycle, because the unit registers it at its border.
  always_comb begin
    code_lock_next_o = '0;
    for (int r = 0; r < NUM_RINGS; r++) begin
      if (enter[r]) begin
        code_lock_next_o[buf_q[r].code] = 1'b1;
      end
    end
  end

  // ===========================================================================
  // Descriptor reads
  // ===========================================================================

  logic                  rd_busy_q;
  logic                  rd_drop_q;
  logic [           1:0] rd_ring_q;
  logic                  ar_valid_q;
  logic [AXI_ADDR_W-1:0] ar_addr_q;
  logic [ NUM_RINGS-1:0] want_rd;
  logic                  rd_hold;
  logic                  rd_start;
  logic [           1:0] rd_ring;
  logic                  r_fire;
  logic                  r_keep;

  for (genvar r = 0; r < NUM_RINGS; r++) begin : g_want
    assign want_rd[r] = run && pending[r] && !buf_valid_q[r] && !cfg_i.ring_reset[r];
  end

  always_comb begin
    rd_ring = 2'd0;
    for (int r = NUM_RINGS - 1; r >= 0; r--) begin
      if (want_rd[r]) begin
        rd_ring = 2'(r);
      end
    end
  end

  logic [RING_PTR_W-1:0] rd_head;

  always_comb begin
    rd_head = head_q[0];
    if (rd_ring == 2'd1) rd_head = head_q[1];
    if (rd_ring == 2'd2) rd_head = head_q[2];
  end

  // A ring whose head enters while it holds a further descriptor is read
  // next, so no read starts in its entry cycle. Every ring that wants a read
  // in that cycle is of lower priority, because the entering ring is the
  // highest candidate.
  assign rd_hold = |(enter & further);
  assign rd_start = !rd_busy_q && |want_rd && !rd_hold;
  assign r_fire = r_valid_i && r_ready_o;

  // A tail written back to the head withdraws the descriptor under read
  assign r_keep = r_resp_i == RespOkay && !rd_drop_q && run && !cfg_i.ring_reset[rd_ring_q] &&
                  pending[rd_ring_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_busy_q  <= 1'b0;
      rd_drop_q  <= 1'b0;
      rd_ring_q  <= '0;
      ar_valid_q <= 1'b0;
      ar_addr_q  <= '0;
    end else begin
      // The address is loaded whenever a read is wanted, held back or not, so
      // that the hold on the read start does not reach the wide address
      // enable. ARVALID is low whenever the address changes.
      if (!rd_busy_q && |want_rd) begin
        ar_addr_q <= {
          cfg_i.ring_base[rd_ring][AXI_ADDR_W-1:4] + (AXI_ADDR_W - 4)'(rd_head), 4'b0000
        };
      end
      if (rd_start) begin
        rd_busy_q  <= 1'b1;
        rd_drop_q  <= 1'b0;
        rd_ring_q  <= rd_ring;
        ar_valid_q <= 1'b1;
      end else begin
        if (ar_valid_q && ar_ready_i) begin
          ar_valid_q <= 1'b0;
        end
        if (r_fire) begin
          rd_busy_q <= 1'b0;
        end
        if (rd_busy_q && (!run || cfg_i.ring_reset[rd_ring_q] || !pending[rd_ring_q])) begin
          rd_drop_q <= 1'b1;
        end
      end
    end
  end

  assign ar_valid_o    = ar_valid_q;
  assign ar_addr_o     = ar_addr_q;
  assign r_ready_o     = rd_busy_q && !ar_valid_q;
  assign rd_err_o      = r_fire && r_resp_i != RespOkay;
  assign rd_err_ring_o = rd_ring_q;
  assign rd_err_resp_o = r_resp_i;

  // Head buffers hold a copy of the ring head only, so they are emptied
  // whenever fetching stops or the ring is empty, and the head is read again
  // later.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q      <= '0;
      buf_valid_q <= '0;
      buf_q       <= '0;
    end else begin
      for (int r = 0; r < NUM_RINGS; r++) begin
        if (cfg_i.ring_reset[r]) begin
          head_q[r]      <= '0;
          buf_valid_q[r] <= 1'b0;
        end else if (!run || !pending[r]) begin
          buf_valid_q[r] <= 1'b0;
        end else if (enter[r]) begin
          head_q[r]      <= head_next[r];
          buf_valid_q[r] <= 1'b0;
        end else if (r_fire && r_keep && rd_ring_q == 2'(r)) begin
          buf_valid_q[r] <= 1'b1;
          buf_q[r]       <= desc_t'(r_data_i);
        end
      end
    end
  end

  assign head_o = head_q;

  // ===========================================================================
  // Descriptor check
  // ===========================================================================

  // Stage 1: fields that need no arithmetic

  logic nc_bad;
  logic slot_kind_bad;
  logic e_bad;
  logic encode_not_built;
  logic gf32_not_built;
  logic first_bad;

  assign nc_bad = new_desc_o.nc != 2'd1 && new_desc_o.nc != 2'd2;
  assign slot_kind_bad = new_desc_o.encode != new_desc_o.slot[SLOT_W-1];
  assign e_bad = new_desc_o.e == '0 || new_desc_o.e > E_W'(E_MAX);

  assign encode_not_built = new_desc_o.encode && (!HAS_ENC || !code_enc_ok_i[new_desc_o.code]);
  assign gf32_not_built = new_hdr_o.q32 && !HAS_GF32;

  // An encode job has no use for nc, cap, E, k0 or P
  assign first_bad = !code_valid_i[new_desc_o.code] || gf32_not_built || encode_not_built ||
                     slot_kind_bad ||
                     (!new_desc_o.encode && (nc_bad || new_desc_o.cap == '0 || e_bad));

  logic                   s1_valid_q;
  logic      [SLOT_W-1:0] s1_slot_q;
  logic                   s1_bad_q;
  code_hdr_t              s1_hdr_q;
  logic      [      15:0] s1_s_q;
  logic      [      15:0] s1_p_q;
  logic      [      15:0] s1_k0_q;
  logic                   s1_encode_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q  <= 1'b0;
      s1_slot_q   <= '0;
      s1_bad_q    <= 1'b0;
      s1_hdr_q    <= '0;
      s1_s_q      <= '0;
      s1_p_q      <= '0;
      s1_k0_q     <= '0;
      s1_encode_q <= 1'b0;
    end else begin
      s1_valid_q <= new_valid_o;
      if (new_valid_o) begin
        s1_slot_q   <= new_desc_o.slot;
        s1_bad_q    <= first_bad;
        s1_hdr_q    <= new_hdr_o;
        s1_s_q      <= new_desc_o.s;
        s1_p_q      <= new_desc_o.p;
        s1_k0_q     <= new_desc_o.k0;
        s1_encode_q <= new_desc_o.encode;
      end
    end
  end

  // Stage 2: mother code sizes, Km = (nb - mb) Z and N = nb Z

  logic [    5:0] info_cols;
  logic [KmW-1:0] km;
  logic [KmW-1:0] n;

  assign info_cols = s1_hdr_q.nb - 6'(s1_hdr_q.mb);
  assign km        = KmW'(info_cols * s1_hdr_q.z);
  assign n         = KmW'(s1_hdr_q.nb * s1_hdr_q.z);

  logic              s2_valid_q;
  logic [SLOT_W-1:0] s2_slot_q;
  logic              s2_bad_q;
  logic [   KmW-1:0] s2_km_q;
  logic [   KmW-1:0] s2_n_q;
  logic [      15:0] s2_s_q;
  logic [      16:0] s2_sp_q;
  logic [      15:0] s2_k0_q;
  logic              s2_encode_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q  <= 1'b0;
      s2_slot_q   <= '0;
      s2_bad_q    <= 1'b0;
      s2_km_q     <= '0;
      s2_n_q      <= '0;
      s2_s_q      <= '0;
      s2_sp_q     <= '0;
      s2_k0_q     <= '0;
      s2_encode_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
      if (s1_valid_q) begin
        s2_slot_q   <= s1_slot_q;
        s2_bad_q    <= s1_bad_q;
        s2_km_q     <= km;
        s2_n_q      <= n;
        s2_s_q      <= s1_s_q;
        s2_sp_q     <= 17'(s1_s_q) + 17'(s1_p_q);
        s2_k0_q     <= s1_k0_q;
        s2_encode_q <= s1_encode_q;
      end
    end
  end

  // Stage 3: S <= Km - 1, P <= Km - S, k0 <= L - 1 with L = N - S - P

  logic s_bad;
  logic p_bad;
  logic k0_bad;

  assign s_bad       = s2_s_q >= 16'(s2_km_q);
  assign p_bad       = s2_sp_q > 17'(s2_km_q);
  assign k0_bad      = 18'(s2_k0_q) + 18'(s2_sp_q) >= 18'(s2_n_q);

  assign chk_valid_o = s2_valid_q;
  assign chk_slot_o  = s2_slot_q;
  assign chk_bad_o   = s2_bad_q || s_bad || (!s2_encode_q && (p_bad || k0_bad));
  assign chk_n_o     = POS_W'(s2_n_q);

  // Settings of the other units and the completion ring
  logic unused_fetch;
  assign unused_fetch = ^{cfg_i.offset, cfg_i.frame_timeout, cfg_i.ring_base[NUM_RINGS],
                          cfg_i.ring_size[NUM_RINGS], cfg_i.cpl_head,
                          cfg_i.ring_reset[NUM_RINGS], cfg_i.fatal_clear, cfg_i.harq_clear,
                          cfg_i.et_sets, s1_hdr_q.q32};

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `ERW_ASSERT_HANDSHAKE(a_ar_stable, ar_valid_o, ar_ready_i, ar_addr_o)
  `ERW_ASSERT(a_one_entry, $onehot0(enter))
  `ERW_ASSERT(a_entry_slot_free, new_valid_o |-> slot_free_i[new_desc_o.slot])
  `ERW_ASSERT(a_no_fetch_halted, rd_start |-> run)
  `ERW_ASSERT_KNOWN(a_r_known, r_fire && r_keep, r_data_i)

endmodule
