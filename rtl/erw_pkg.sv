// =============================================================================
// erw_pkg.sv : shared widths, fields, records and build options
// =============================================================================

// Constants serve every unit and both builds, so some stay unread in a build
/* verilator lint_off UNUSEDPARAM */
package erw_pkg;

  // ===========================================================================
  // Build options
  // ===========================================================================

`ifdef ERW_MIN_BUILD
  localparam bit HAS_GF32 = 1'b0;
  localparam bit HAS_HARQ = 1'b0;
  localparam bit HAS_ENC = 1'b0;
`else
  localparam bit HAS_GF32 = 1'b1;
  localparam bit HAS_HARQ = 1'b1;
  localparam bit HAS_ENC = 1'b1;
`endif

  localparam logic [7:0] ID_MAGIC = 8'hE7;
  // Release 1.1, major in the upper nibble and minor in the lower
  localparam logic [7:0] ID_VERSION = 8'h11;

  // ===========================================================================
  // External interface widths
  // ===========================================================================

  localparam int AXIL_ADDR_W = 16;
  localparam int AXIL_DATA_W = 32;
  localparam int AXI_ADDR_W = 32;
  localparam int AXI_DATA_W = 128;
  localparam int AXI_STRB_W = AXI_DATA_W / 8;
  localparam int AXI_ID_W = 4;
  localparam int LLR_DATA_W = 512;
  localparam int OUT_DATA_W = 256;
  localparam int TUSER_W = 8;

  // ===========================================================================
  // Code and memory geometry
  // ===========================================================================

  localparam int MAX_COLS = 32;
  localparam int MAX_Z = 160;
  localparam int MAX_Z32 = 32;

  localparam int NUM_CODES = 16;
  localparam int CODE_W = 4;
  localparam int COL_W = 5;
  localparam int MAX_ROWS = 6;
  localparam int ROW_W = 3;
  localparam int Z_W = 8;
  localparam int MAX_N4 = 3888;
  localparam int MAX_N32 = 1024;
  localparam int POS_W = 12;
  localparam int LANES = 8;
  localparam int LANE_W = 3;
  localparam int NUM_CNU = LANES;
  localparam int BANK_WORDS = MAX_Z / LANES;
  localparam int WORD_W = 5;
  localparam int MAX_GROUPS = MAX_ROWS * BANK_WORDS;
  localparam int GROUP_W = 7;
  localparam int NUM_CTX = 2;
  localparam int NUM_SLOTS = 16;
  localparam int SLOT_W = 4;
  localparam int SEQ_W = 4;
  localparam int NUM_RINGS = 3;
  localparam int RING_PTR_W = 16;
  localparam int ITER_W = 5;
  localparam int MAX_ITER = 31;
  localparam int E_W = 16;
  localparam int E_MAX = 16384;
  localparam int TIMEOUT_W = 24;
  localparam int LAT_W = 32;

  // ===========================================================================
  // HARQ processes
  // ===========================================================================

  // A row holds eight GF(4) symbols (one bank word) or one GF(32) symbol.
  // Eight macros per process leave room for a read and a write of every row
  // that both intake ports touch in a cycle.
  localparam int NUM_PROC = 8;
  localparam int PROC_W = 3;
  localparam int HARQ_ROW_W = 256;
  localparam int HARQ_ROWS = 1024;
  localparam int HARQ_ROW_AW = 10;
  localparam int HARQ_MACROS = 8;
  localparam int HARQ_MACRO_AW = 7;
  localparam int HARQ_GROUP_W = HARQ_ROW_AW - 3;

  // A HARQ write taken at the store's border comes back on the combine output
  // this many cycles later at the soonest, later when its row is still busy
  localparam int HARQ_CTX_LAT = 11;

  // Process rows follow the APP banks at a fixed stride, so a load group of
  // eight rows lands on cells known at elaboration: a GF(4) word takes row
  // bank * BANK_WORDS + word, a GF(32) symbol row bank * MAX_Z32 + word * 8 + lane
  function automatic logic [HARQ_ROW_AW-1:0] harq_row4(input logic [COL_W-1:0] bank,
                                                       input logic [WORD_W-1:0] word);
    return HARQ_ROW_AW'(bank) * HARQ_ROW_AW'(BANK_WORDS) + HARQ_ROW_AW'(word);
  endfunction

  function automatic logic [HARQ_ROW_AW-1:0] harq_row32(
    input logic [COL_W-1:0] bank, input logic [WORD_W-1:0] word, input logic [LANE_W-1:0] lane);
    return HARQ_ROW_AW'(bank) * HARQ_ROW_AW'(MAX_Z32) + HARQ_ROW_AW'(word) * HARQ_ROW_AW'(LANES) +
           HARQ_ROW_AW'(lane);
  endfunction

  // ===========================================================================
  // Number formats
  // ===========================================================================

  localparam int COST_W = 8;
  localparam int C2V_W = 6;
  localparam int OFFSET_W = 6;
  localparam logic [COST_W-1:0] COST_MAX = '1;
  localparam logic [C2V_W-1:0] C2V_MAX = '1;

  localparam int Q4 = 4;
  localparam int Q32 = 32;
  localparam int GF4_W = 2;
  localparam int GF32_W = 5;
  localparam int GF_W = 5;

  // A stored symbol is q bytes: byte 0 holds z, byte e holds the delta of
  // z xor e. GF(4) symbols use the low four bytes of a slot.
  localparam int SYM4_W = Q4 * COST_W;
  localparam int SYM32_W = Q32 * COST_W;
  localparam int SYM_W = HAS_GF32 ? SYM32_W : SYM4_W;
  localparam int APP_SLOT_W = SYM4_W;
  localparam int SYMS_PER_BEAT4 = LLR_DATA_W / SYM4_W;
  localparam int SYMS_PER_BEAT32 = LLR_DATA_W / SYM32_W;

  typedef logic [COST_W-1:0] cost_t;
  typedef logic [C2V_W-1:0] c2v_t;
  typedef logic [Q4-1:0][COST_W-1:0] sym4_t;
  typedef logic [Q4-1:0][C2V_W-1:0] c2v4_t;
  typedef logic [SYM_W-1:0] sym_slot_t;

  // ===========================================================================
  // Decode pipeline timing (GF(4))
  // ===========================================================================

  // Issue in cycle 0, CNU inputs in cycle APP_RD_LAT, CNU outputs and the
  // APP and C2V writes in cycle APP_RD_LAT + CNU4_LAT. A group issued
  // DEC4_DEPTH cycles after another sees all of its writes.
  localparam int APP_RD_LAT = 3;
  localparam int CNU4_LAT = 9;
  localparam int DEC4_WB = APP_RD_LAT + CNU4_LAT;
  localparam int DEC4_DEPTH = DEC4_WB + 1;
  localparam int CT_RD_LAT = 1;

  // Word reads of the intake and hard-decision reads of the output unit
  // return their data this many cycles after the request
  localparam int LR_RD_LAT = 2;
  localparam int DR_RD_LAT = 2;

  // ===========================================================================
  // Decode pipeline timing (GF(32))
  // ===========================================================================

  // A GF(32) group issues as four beats in consecutive cycles, beat b
  // carrying block columns 8b to 8b+7. Beat b of the stored APP reaches the
  // CNU APP_RD_LAT32 cycles after its issue and the regenerated old C2V one
  // cycle later. The CNU permutes the APP itself, and beat b leaves it
  // CNU32_LAT cycles after its APP as the write of beat b in stored order.
  localparam int BEATS32 = 4;
  localparam int BEAT_W = 2;
  localparam int COLS_PER_BEAT = MAX_COLS / BEATS32;
  localparam int ROWS32 = Q32 - 1;
  localparam int APP_RD_LAT32 = 3;
  localparam int C2V_RD_LAT32 = 4;
  localparam int CNU32_LAT = 18;
  localparam int DEC32_WB = APP_RD_LAT32 + CNU32_LAT;
  localparam int DEC32_DEPTH = DEC32_WB + 1;

  // ===========================================================================
  // APP memory tiles
  // ===========================================================================

  // Bank tile t = COLS_PER_BEAT * k + p holds GF(4) block column t and
  // bytes 8k to 8k+7 of every GF(32) symbol of the columns of beat slot p.
  // A row is eight 32-bit cells, and a GF(32) word takes two rows.
  localparam int APP_PART_W = SYM32_W / BEATS32;
  localparam int APP_WORDS32 = MAX_Z32 / LANES;
  localparam int APP_HALF_ROWS = BEATS32 * APP_WORDS32;
  localparam int APP_ROWS = HAS_GF32 && 2 * APP_HALF_ROWS > BANK_WORDS ? 2 * APP_HALF_ROWS
                                                                      : BANK_WORDS;
  localparam int APP_ROW_W = $clog2(APP_ROWS);

  // ===========================================================================
  // Field tables
  // ===========================================================================

  // The power tables hold q entries, the last being alpha^(q-1) = 1, so that
  // every index a 2-bit or 5-bit exponent can take reads a defined entry.

  // GF(4), x^2 + x + 1, alpha = x
  localparam logic [GF4_W-1:0] GF4_EXP[4] = '{2'd1, 2'd2, 2'd3, 2'd1};
  localparam logic [1:0] GF4_LOG[4] = '{2'd0, 2'd0, 2'd1, 2'd2};

  // GF(32), x^5 + x^2 + 1, alpha = x
  localparam logic [GF32_W-1:0] GF32_EXP[32] = '{
    5'd1,
    5'd2,
    5'd4,
    5'd8,
    5'd16,
    5'd5,
    5'd10,
    5'd20,
    5'd13,
    5'd26,
    5'd17,
    5'd7,
    5'd14,
    5'd28,
    5'd29,
    5'd31,
    5'd27,
    5'd19,
    5'd3,
    5'd6,
    5'd12,
    5'd24,
    5'd21,
    5'd15,
    5'd30,
    5'd25,
    5'd23,
    5'd11,
    5'd22,
    5'd9,
    5'd18,
    5'd1
  };
  localparam logic [4:0] GF32_LOG[32] = '{
    5'd0,
    5'd0,
    5'd1,
    5'd18,
    5'd2,
    5'd5,
    5'd19,
    5'd11,
    5'd3,
    5'd29,
    5'd6,
    5'd27,
    5'd20,
    5'd8,
    5'd12,
    5'd23,
    5'd4,
    5'd10,
    5'd30,
    5'd17,
    5'd7,
    5'd22,
    5'd28,
    5'd26,
    5'd21,
    5'd25,
    5'd9,
    5'd16,
    5'd13,
    5'd14,
    5'd24,
    5'd15
  };

  // Exponents add modulo q - 1 by one conditional subtract, so no divider is
  // built for a multiply
  function automatic logic [GF4_W-1:0] gf4_mul(input logic [GF4_W-1:0] a,
                                               input logic [GF4_W-1:0] b);
    logic [2:0] sum;
    if (a == '0 || b == '0) return '0;
    sum = 3'(GF4_LOG[a]) + 3'(GF4_LOG[b]);
    if (sum >= 3'd3) sum = sum - 3'd3;
    return GF4_EXP[sum[1:0]];
  endfunction

  function automatic logic [GF4_W-1:0] gf4_inv(input logic [GF4_W-1:0] a);
    if (a == '0) return '0;
    return GF4_EXP[2'd3-GF4_LOG[a]];
  endfunction

  function automatic logic [GF32_W-1:0] gf32_mul(input logic [GF32_W-1:0] a,
                                                 input logic [GF32_W-1:0] b);
    logic [5:0] sum;
    if (a == '0 || b == '0) return '0;
    sum = 6'(GF32_LOG[a]) + 6'(GF32_LOG[b]);
    if (sum >= 6'd31) sum = sum - 6'd31;
    return GF32_EXP[sum[4:0]];
  endfunction

  function automatic logic [GF32_W-1:0] gf32_inv(input logic [GF32_W-1:0] a);
    if (a == '0) return '0;
    return GF32_EXP[5'd31-GF32_LOG[a]];
  endfunction

  // ===========================================================================
  // GF(32) h permutation
  // ===========================================================================

  typedef logic [Q32-1:0][COST_W-1:0] sym32_t;
  typedef logic [ROWS32-1:0][COST_W-1:0] ring32_t;

  function automatic logic [Q32-1:0][Q32-1:0][GF32_W-1:0] gf32_products();
    logic [Q32-1:0][Q32-1:0][GF32_W-1:0] products;
    for (int a = 0; a < Q32; a++) begin
      for (int b = 0; b < Q32; b++) begin
        products[a][b] = gf32_mul(GF32_W'(a), GF32_W'(b));
      end
    end
    return products;
  endfunction

  function automatic logic [Q32-1:0][GF32_W-1:0] gf32_inverses();
    logic [Q32-1:0][GF32_W-1:0] inverses;
    for (int a = 0; a < Q32; a++) begin
      inverses[a] = gf32_inv(GF32_W'(a));
    end
    return inverses;
  endfunction

  // Tables of 32 entries, so that a coefficient read never passes their end
  localparam logic [Q32-1:0][Q32-1:0][GF32_W-1:0] GF32_PRODUCT = gf32_products();
  localparam logic [Q32-1:0][GF32_W-1:0] GF32_INVERSE = gf32_inverses();

  // Rotation of the power-order deltas by k places toward higher powers,
  // five fixed steps of a barrel
  function automatic ring32_t rotate_up(input ring32_t ring, input logic [GF32_W-1:0] k);
    ring32_t r;
    ring32_t t;
    r = ring;
    for (int bit_index = 0; bit_index < GF32_W; bit_index++) begin
      t = r;
      if (k[bit_index]) begin
        for (int i = 0; i < ROWS32; i++) begin
          r[i] = t[(i+ROWS32-((1<<bit_index)%ROWS32))%ROWS32];
        end
      end
    end
    return r;
  endfunction

  // Deltas by power, P[i] = D[alpha^i]
  function automatic ring32_t to_power(input sym32_t sym);
    ring32_t ring;
    for (int i = 0; i < ROWS32; i++) begin
      ring[i] = sym[GF32_EXP[i]];
    end
    return ring;
  endfunction

  function automatic sym32_t from_power(input ring32_t ring, input logic [GF32_W-1:0] z);
    sym32_t sym;
    sym                = '0;
    sym[0][GF32_W-1:0] = z;
    for (int e = 1; e < Q32; e++) begin
      sym[e] = ring[GF32_LOG[e]];
    end
    return sym;
  endfunction

  // z' = h*z, D'[e] = D[h^-1 * e], so P'[i] = P[i - log h]
  function automatic sym32_t permute32(input sym32_t sym, input logic [GF32_W-1:0] h);
    return from_power(rotate_up(to_power(sym), GF32_LOG[h]), GF32_PRODUCT[h][sym[0][GF32_W-1:0]]);
  endfunction

  // Rotation that undoes the one of permute32 by h. Up by 31 - log h is the
  // same as down by log h.
  function automatic logic [GF32_W-1:0] gf32_back(input logic [GF32_W-1:0] h);
    logic [GF32_W-1:0] back;
    back = (GF32_LOG[h] == '0) ? '0 : GF32_W'(ROWS32) - GF32_LOG[h];
    return back;
  endfunction

  // z = h^-1 * z', D[c] = D'[h * c], so P[i] = P'[i + log h]
  function automatic sym32_t unpermute32(input sym32_t perm, input logic [GF32_W-1:0] h);
    return from_power(rotate_up(to_power(perm), gf32_back(h)),
                      GF32_PRODUCT[GF32_INVERSE[h]][perm[0][GF32_W-1:0]]);
  endfunction

  // ===========================================================================
  // Code table
  // ===========================================================================

  typedef struct packed {
    logic             q32;
    logic [Z_W-1:0]   z;
    logic [5:0]       nb;
    logic [ROW_W-1:0] mb;
  } code_hdr_t;

  typedef struct packed {
    logic            present;
    logic [GF_W-1:0] coef;
    logic [Z_W-1:0]  shift;
  } code_blk_t;

  typedef code_blk_t [MAX_COLS-1:0] code_row_t;

  // Window words, byte offset from the window base divided by four
  localparam int CT_WIN_BASE = 'h4000;
  localparam int CT_ENTRY_BYTES = 'h0400;
  localparam int CT_ADDR_W = 12;
  localparam int CT_WORD_HDR = 0;
  localparam int CT_WORD_CMD = 1;
  localparam int CT_WORD_BLK = 64;

  typedef struct packed {
    logic                   write;
    logic [CT_ADDR_W-1:0]   addr;
    logic [AXIL_DATA_W-1:0] wdata;
  } ct_req_t;

  typedef struct packed {
    logic                   err;
    logic [AXIL_DATA_W-1:0] rdata;
  } ct_rsp_t;

  // ===========================================================================
  // Descriptor and completion record
  // ===========================================================================

  // ===========================================================================
  // Early-termination rules
  // ===========================================================================

  // Unsatisfied checks of one iteration, at most 960
  localparam int UNSAT_W = 10;
  localparam int ET_SETS = 3;
  localparam int ET_SET_W = 2;

  typedef struct packed {
    logic [UNSAT_W-1:0] threshold_count;
    logic [ITER_W-1:0]  threshold_iter;
    logic [3:0]         frozen_count;
    logic [3:0]         stall_window;
  } et_rules_t;

  typedef enum logic [1:0] {
    RULE_NONE      = 2'd0,
    RULE_STALL     = 2'd1,
    RULE_THRESHOLD = 2'd2,
    RULE_FROZEN    = 2'd3
  } rule_e;

  typedef struct packed {
    logic [15:0]         p;
    logic [15:0]         s;
    logic [15:0]         k0;
    logic [E_W-1:0]      e;
    logic [2:0]          rsvd2;
    logic [ITER_W-1:0]   cap;
    logic [3:0]          rsvd1;
    logic [ET_SET_W-1:0] et_set;
    logic [1:0]          nc;
    logic                rsvd0;
    logic                et_disable;
    logic                harq_combine;
    logic                encode;
    logic [CODE_W-1:0]   code;
    logic [SEQ_W-1:0]    seq;
    logic [SLOT_W-1:0]   slot;
    logic [31:0]         tag;
  } desc_t;

  typedef enum logic [7:0] {
    ST_OK             = 8'd0,
    ST_DECODE_FAIL    = 8'd1,
    ST_DESC_INVALID   = 8'd2,
    ST_FRAME_LENGTH   = 8'd3,
    ST_FRAME_MISSING  = 8'd4,
    ST_PREEMPTED      = 8'd5,
    ST_STOP_STALL     = 8'd6,
    ST_STOP_THRESHOLD = 8'd7,
    ST_STOP_FROZEN    = 8'd8
  } status_e;

  typedef struct packed {
    logic [21:0]        rsvd3;
    logic [UNSAT_W-1:0] u_last;
    logic [LAT_W-1:0]   latency;
    logic [5:0]         rsvd1;
    rule_e              rule;
    logic               rsvd0;
    logic               harq_reset;
    logic               unsat;
    logic [ITER_W-1:0]  iters;
    logic [SEQ_W-1:0]   seq;
    logic [SLOT_W-1:0]  slot;
    status_e            status;
    logic [31:0]        tag;
  } cpl_t;

  typedef enum logic [1:0] {
    CLASS_URGENT     = 2'd0,
    CLASS_NORMAL     = 2'd1,
    CLASS_BACKGROUND = 2'd2
  } class_e;

  // ===========================================================================
  // Registers
  // ===========================================================================

  localparam logic [AXIL_ADDR_W-1:0] REG_ID = 16'h0000;
  localparam logic [AXIL_ADDR_W-1:0] REG_CTRL = 16'h0004;
  localparam logic [AXIL_ADDR_W-1:0] REG_STATUS = 16'h0008;
  localparam logic [AXIL_ADDR_W-1:0] REG_OFFSET = 16'h000C;
  localparam logic [AXIL_ADDR_W-1:0] REG_FRAME_TIMEOUT = 16'h0010;
  localparam logic [AXIL_ADDR_W-1:0] REG_IRQ_STATUS = 16'h0014;
  localparam logic [AXIL_ADDR_W-1:0] REG_IRQ_ENABLE = 16'h0018;
  localparam logic [AXIL_ADDR_W-1:0] REG_ERR_INFO = 16'h001C;
  localparam logic [AXIL_ADDR_W-1:0] REG_FATAL_INFO = 16'h0020;
  localparam logic [AXIL_ADDR_W-1:0] REG_HARQ_STATUS = 16'h0024;
  localparam logic [AXIL_ADDR_W-1:0] REG_HARQ_CLEAR = 16'h0028;
  localparam logic [AXIL_ADDR_W-1:0] REG_RING_BASE = 16'h0040;
  localparam int RING_STRIDE = 'h0010;
  localparam logic [AXIL_ADDR_W-1:0] REG_CNT_FRAMES = 16'h0080;
  localparam logic [AXIL_ADDR_W-1:0] REG_CNT_ITERS = 16'h0084;
  localparam logic [AXIL_ADDR_W-1:0] REG_CNT_FAILS = 16'h0088;
  localparam logic [AXIL_ADDR_W-1:0] REG_CNT_LAT_MAX = 16'h008C;
  localparam logic [AXIL_ADDR_W-1:0] REG_CNT_DROPS = 16'h0090;
  localparam logic [AXIL_ADDR_W-1:0] REG_CNT_ERRORS = 16'h0094;
  localparam logic [AXIL_ADDR_W-1:0] REG_CNT_STOP_STALL = 16'h0098;
  localparam logic [AXIL_ADDR_W-1:0] REG_CNT_STOP_THRESHOLD = 16'h009C;
  localparam logic [AXIL_ADDR_W-1:0] REG_CNT_STOP_FROZEN = 16'h00A0;
  localparam logic [AXIL_ADDR_W-1:0] REG_ET_SET1 = 16'h00B0;
  localparam logic [AXIL_ADDR_W-1:0] REG_ET_SET2 = 16'h00B4;
  localparam logic [AXIL_ADDR_W-1:0] REG_ET_SET3 = 16'h00B8;

  localparam logic [OFFSET_W-1:0] OFFSET_RESET = 6'd1;
  localparam logic [TIMEOUT_W-1:0] TIMEOUT_RESET = 24'd65536;

  localparam int IRQ_CPL = 0;
  localparam int IRQ_ERR = 1;
  localparam int IRQ_FAIL = 2;
  localparam int IRQ_DROP = 3;
  localparam int IRQ_FATAL = 4;
  localparam int IRQ_CODE = 5;
  localparam int IRQ_W = 6;

  typedef struct packed {
    logic                                 enable;
    logic [OFFSET_W-1:0]                  offset;
    logic [TIMEOUT_W-1:0]                 frame_timeout;
    logic [NUM_RINGS:0][AXI_ADDR_W-1:0]   ring_base;
    logic [NUM_RINGS:0][RING_PTR_W-1:0]   ring_size;
    logic [NUM_RINGS-1:0][RING_PTR_W-1:0] desc_tail;
    logic [RING_PTR_W-1:0]                cpl_head;
    logic [NUM_RINGS:0]                   ring_reset;
    logic                                 fatal_clear;
    logic [NUM_PROC-1:0]                  harq_clear;
    et_rules_t [ET_SETS-1:0]              et_sets;
  } csr_cfg_t;

  typedef struct packed {
    logic [NUM_RINGS-1:0][RING_PTR_W-1:0] desc_head;
    logic [RING_PTR_W-1:0]                cpl_tail;
    logic                                 halted;
    logic                                 idle;
    logic [NUM_CTX-1:0]                   ctx_busy;
    logic [15:0]                          err_info;
    logic [7:0]                           fatal_info;
    logic [NUM_PROC-1:0]                  slot_live;
    logic [NUM_PROC-1:0]                  harq_valid;
    logic [NUM_PROC-1:0]                  harq_ready;
  } jobq_stat_t;

  typedef struct packed {
    logic              cpl;
    logic              err;
    logic              fail;
    logic              drop;
    logic              fatal;
    logic              decoded;
    rule_e             rule;
    logic [ITER_W-1:0] iters;
    logic [LAT_W-1:0]  latency;
  } jobq_evt_t;

  // ===========================================================================
  // Latency counts
  // ===========================================================================

  // Latency and wait counts step in halves. The high half takes its carry
  // from the registered all-ones flag of the low half, and both flags set
  // mark saturation, so no carry or compare spans the whole count.
  localparam int LAT_HALF = LAT_W / 2;
  localparam logic [LAT_HALF-1:0] LAT_HALF_NEAR_FULL = {{(LAT_HALF - 1) {1'b1}}, 1'b0};

  // Count after one step, returned as {count, low full flag, high full flag}
  function automatic logic [LAT_W+1:0] lat_step(input logic [LAT_W-1:0] count, input logic low_full,
                                                input logic high_full);
    logic [LAT_HALF-1:0] low;
    logic [LAT_HALF-1:0] high;
    logic                low_full_next;
    logic                high_full_next;
    low            = count[LAT_HALF-1:0];
    high           = count[LAT_W-1:LAT_HALF];
    low_full_next  = low_full;
    high_full_next = high_full;
    if (!(low_full && high_full)) begin
      low           = count[LAT_HALF-1:0] + 1'b1;
      low_full_next = count[LAT_HALF-1:0] == LAT_HALF_NEAR_FULL;
      if (low_full) begin
        high           = count[LAT_W-1:LAT_HALF] + 1'b1;
        high_full_next = count[LAT_W-1:LAT_HALF] == LAT_HALF_NEAR_FULL;
      end
    end
    return {high, low, low_full_next, high_full_next};
  endfunction

  // ===========================================================================
  // Job commands between units
  // ===========================================================================

  typedef enum logic [0:0] {
    FRM_ACCEPT = 1'b0,
    FRM_DROP   = 1'b1
  } frm_act_e;

  typedef struct packed {
    frm_act_e          act;
    logic              ctx;
    logic              ctx_off;
    logic              combine;
    logic              enc;
    logic [CODE_W-1:0] code;
    code_hdr_t         hdr;
    logic [E_W-1:0]    e;
    logic [15:0]       k0;
    logic [15:0]       s;
    logic [15:0]       p;
  } frm_act_t;

  typedef struct packed {
    logic ctx;
    logic enc;
    logic dropped;
    logic len_err;
  } frm_done_t;

  typedef struct packed {
    logic                ctx;
    logic [SLOT_W-1:0]   slot;
    logic [CODE_W-1:0]   code;
    code_hdr_t           hdr;
    logic                nc2;
    logic [ITER_W-1:0]   cap;
    logic                et_disable;
    logic [OFFSET_W-1:0] offset;
    et_rules_t           rules;
  } dec_cmd_t;

  // The rule that stopped the decode, also when its check-only pass succeeded
  typedef struct packed {
    logic               ctx;
    logic [SLOT_W-1:0]  slot;
    logic [ITER_W-1:0]  iters;
    logic               ok;
    rule_e              rule;
    logic [UNSAT_W-1:0] u_last;
  } dec_done_t;

  typedef struct packed {
    logic              ctx;
    logic              enc;
    logic [SLOT_W-1:0] slot;
    logic [SEQ_W-1:0]  seq;
    code_hdr_t         hdr;
    logic [15:0]       s;
  } out_cmd_t;

  typedef struct packed {
    logic              ctx;
    logic [SLOT_W-1:0] slot;
  } out_done_t;

  // ===========================================================================
  // Decode core buses
  // ===========================================================================

  typedef struct packed {
    logic [MAX_COLS-1:0]             col_en;
    logic [MAX_COLS-1:0][WORD_W-1:0] word;
    logic [MAX_COLS-1:0][LANE_W-1:0] rot;
    logic [MAX_COLS-1:0][GF_W-1:0]   coef;
    logic [WORD_W-1:0]               last_word;
  } app_addr_t;

  // At q = 32 every beat of a group carries the addresses of all the row's
  // columns, and beat selects the eight that it reads.
  typedef struct packed {
    logic                valid;
    logic                ctx;
    logic                q32;
    logic [BEAT_W-1:0]   beat;
    app_addr_t           addr;
    logic [GROUP_W-1:0]  group;
    logic                first_iter;
    logic [OFFSET_W-1:0] offset;
  } dec_issue_t;

  typedef struct packed {
    logic                valid;
    logic [MAX_COLS-1:0] col_en;
    logic                nc2;
    logic [OFFSET_W-1:0] offset;
  } cnu_ctl_t;

  typedef struct packed {
    logic               valid;
    logic               ctx;
    logic               q32;
    logic [BEAT_W-1:0]  beat;
    app_addr_t          addr;
    logic [GROUP_W-1:0] group;
  } dec_wb_t;

  typedef logic [MAX_COLS-1:0][SYM4_W-1:0] cnu_app4_t;
  typedef logic [MAX_COLS-1:0][Q4*C2V_W-1:0] cnu_c2v4_t;

  // GF(32) CNU beat: column k of beat b is block column 8b + k. APP slots
  // are symbols in stored order (byte 0 holds z, byte e the delta of z xor
  // e), old C2V vectors are 6-bit costs of the permuted symbol in the normal
  // domain, element a at bits 6a. coef holds the h of each column.
  typedef logic [COLS_PER_BEAT-1:0][SYM32_W-1:0] cnu_app32_t;
  typedef logic [COLS_PER_BEAT-1:0][Q32*C2V_W-1:0] cnu_c2v32_t;

  typedef struct packed {
    logic                                 valid;
    logic [BEAT_W-1:0]                    beat;
    logic [COLS_PER_BEAT-1:0]             col_en;
    logic [COLS_PER_BEAT-1:0][GF32_W-1:0] coef;
    logic                                 nc2;
    logic [OFFSET_W-1:0]                  offset;
  } cnu32_ctl_t;

  // ===========================================================================
  // Compressed C2V record (GF(4))
  // ===========================================================================

  typedef struct packed {
    logic [C2V_W-1:0] w;
    logic             dev1_valid;
    logic [COL_W-1:0] dev1_col;
    logic             dev0_valid;
    logic [COL_W-1:0] dev0_col;
    logic [C2V_W-1:0] m1;
    logic [C2V_W-1:0] m2;
    logic [COL_W-1:0] idx1;
  } c2v_row_t;

  typedef struct packed {
    logic [MAX_COLS-1:0][GF4_W-1:0] zp;
    logic [GF4_W-1:0]               beta;
    c2v_row_t [Q4-2:0]              row;
  } c2v_rec4_t;

  localparam int C2V_REC4_W = $bits(c2v_rec4_t);

  // ===========================================================================
  // Compressed C2V record (GF(32))
  // ===========================================================================

  typedef struct packed {
    logic [MAX_COLS-1:0][GF32_W-1:0] zp;
    logic [GF32_W-1:0]               beta;
    c2v_row_t [ROWS32-1:0]           row;
  } c2v_rec32_t;

  localparam int C2V_REC32_W = $bits(c2v_rec32_t);

  // ===========================================================================
  // Check-node trees
  // ===========================================================================

  // Tree entries and configuration sums are 6-bit costs with one bit above,
  // which also marks an absent column in the minimum trees
  localparam int CNU_SUM_W = C2V_W + 1;

  typedef logic [CNU_SUM_W-1:0] cnu_sum_t;

  localparam cnu_sum_t TREE_ABSENT = cnu_sum_t'(1) << C2V_W;

  typedef struct packed {
    cnu_sum_t         m1;
    logic [COL_W-1:0] idx1;
    cnu_sum_t         m2;
    logic [COL_W-1:0] idx2;
  } min2_t;

  typedef struct packed {
    cnu_sum_t         total;
    logic             pair;
    logic [COL_W-1:0] col0;
    logic [COL_W-1:0] col1;
  } config_t;

  // Minimum of a GF(32) cost vector and its element
  typedef struct packed {
    logic [COST_W:0]   value;
    logic [GF32_W-1:0] arg;
  } arg_min_t;

  // Operands come from lower columns in lo, so ties keep lo
  function automatic min2_t min2_merge(input min2_t lo, input min2_t hi);
    min2_t res;
    if (hi.m1 < lo.m1) begin
      res.m1   = hi.m1;
      res.idx1 = hi.idx1;
      if (hi.m2 < lo.m1) begin
        res.m2   = hi.m2;
        res.idx2 = hi.idx2;
      end else begin
        res.m2   = lo.m1;
        res.idx2 = lo.idx1;
      end
    end else begin
      res.m1   = lo.m1;
      res.idx1 = lo.idx1;
      if (hi.m1 < lo.m2) begin
        res.m2   = hi.m1;
        res.idx2 = hi.idx1;
      end else begin
        res.m2   = lo.m2;
        res.idx2 = lo.idx2;
      end
    end
    return res;
  endfunction

  // Earlier candidate wins ties
  function automatic config_t config_min(input config_t first, input config_t second);
    return (second.total < first.total) ? second : first;
  endfunction

  // Lower elements sit in lo, so ties keep the lowest index
  function automatic arg_min_t arg_min(input arg_min_t lo, input arg_min_t hi);
    return (hi.value < lo.value) ? hi : lo;
  endfunction

  // ===========================================================================
  // C2V regeneration
  // ===========================================================================

  // One delta-domain output entry of column p for delta row e, before the
  // offset: the extra column where the configuration of e does not deviate
  // in p, else the row minimum that excludes p.
  function automatic logic [C2V_W-1:0] c2v_select(input c2v_row_t r, input logic [COL_W-1:0] p);
    logic deviates;
    deviates = (r.dev0_valid && r.dev0_col == p) || (r.dev1_valid && r.dev1_col == p);
    if (!deviates) return r.w;
    if (r.idx1 == p) return r.m2;
    return r.m1;
  endfunction

  // Cost vector of column p in the normal domain, offset applied
  function automatic logic [Q4-1:0][C2V_W-1:0] c2v_regen4(
    input c2v_rec4_t rec, input logic [COL_W-1:0] p, input logic [OFFSET_W-1:0] offset);
    logic [   Q4-1:0][C2V_W-1:0] vec;
    logic [GF4_W-1:0]            base;
    logic [C2V_W-1:0]            dv;
    base = rec.beta ^ rec.zp[p];
    vec  = '0;
    for (int e = 1; e < Q4; e++) begin
      dv                  = c2v_select(rec.row[e-1], p);
      dv                  = (dv > offset) ? dv - offset : '0;
      vec[base^GF4_W'(e)] = dv;
    end
    return vec;
  endfunction

  // ===========================================================================
  // Rate recovery arithmetic
  // ===========================================================================

  // Vectors are GF(32) wide and a GF(4) symbol uses entries 0 to 3. The
  // field size q is a constant at every call, so the unused entries fold away.
  typedef logic [Q32-1:0][COST_W-1:0] cost_vec_t;
  typedef logic [Q32-1:0][COST_W:0] cost_sum_t;

  // Slots of a chunk of len symbols from lane, over two words
  function automatic logic [2*LANES-1:0] chunk_mask(input logic [LANE_W-1:0] lane,
                                                    input logic [4:0] len);
    logic [2*LANES-1:0] mask;
    for (int s = 0; s < 2 * LANES; s++) begin
      mask[s] = (5'(s) >= 5'(lane)) && (5'(s) < 5'(lane) + len);
    end
    return mask;
  endfunction

  // Cost vector of a stored symbol
  function automatic cost_vec_t sym_unpack(input logic [SYM32_W-1:0] stored, input int q);
    cost_vec_t              cost;
    logic      [GF32_W-1:0] z;
    logic      [GF32_W-1:0] e;
    z    = stored[GF32_W-1:0] & GF32_W'(q - 1);
    cost = '0;
    for (int a = 0; a < Q32; a++) begin
      e = GF32_W'(a) ^ z;
      if (a < q && e != '0) cost[a] = stored[COST_W*e+:COST_W];
    end
    return cost;
  endfunction

  // Hard decision and deltas of a normalized cost vector
  function automatic logic [SYM32_W-1:0] sym_pack(input cost_vec_t cost, input int q);
    logic [ GF32_W-1:0] z;
    logic [SYM32_W-1:0] stored;
    z = GF32_W'(q - 1);
    for (int a = Q32 - 1; a >= 0; a--) begin
      if (a < q && cost[a] == '0) z = GF32_W'(a);
    end
    stored             = '0;
    stored[GF32_W-1:0] = z;
    for (int e = 1; e < Q32; e++) begin
      if (e < q) stored[COST_W*e+:COST_W] = cost[GF32_W'(e)^z];
    end
    return stored;
  endfunction

  // Stored costs plus a certain zero, a received vector or nothing
  function automatic cost_sum_t sym_add(input cost_vec_t stored, input logic sure,
                                        input logic received, input cost_vec_t incoming,
                                        input int q);
    cost_sum_t              sum;
    logic      [COST_W-1:0] inc;
    sum = '0;
    for (int a = 0; a < Q32; a++) begin
      if (sure) inc = (a == 0) ? '0 : COST_MAX;
      else if (received) inc = incoming[a];
      else inc = '0;
      if (a < q) sum[a] = (COST_W + 1)'(stored[a]) + (COST_W + 1)'(inc);
    end
    return sum;
  endfunction

  // Sum less its minimum, saturated
  function automatic cost_vec_t sym_normalize(input cost_sum_t sum, input logic [COST_W:0] min,
                                              input int q);
    cost_vec_t            cost;
    logic      [COST_W:0] diff;
    cost = '0;
    for (int a = 0; a < Q32; a++) begin
      diff = sum[a] - min;
      if (a < q) cost[a] = diff[COST_W] ? COST_MAX : diff[COST_W-1:0];
    end
    return cost;
  endfunction

endpackage
/* verilator lint_on UNUSEDPARAM */
