// =============================================================================
// tb_cpl.sv : completion register timing monitor
// =============================================================================

module tb_cpl
  import erw_pkg::*;
  import tb_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input logic        s_axil_awvalid,
  input logic        s_axil_awready,
  input logic [15:0] s_axil_awaddr,
  input logic        s_axil_wvalid,
  input logic        s_axil_wready,
  input logic [31:0] s_axil_wdata,
  input logic        s_axil_bvalid,
  input logic        s_axil_bready,
  input logic [ 1:0] s_axil_bresp,
  input logic        s_axil_arvalid,
  input logic        s_axil_arready,
  input logic [15:0] s_axil_araddr,
  input logic        s_axil_rvalid,
  input logic        s_axil_rready,
  input logic [31:0] s_axil_rdata,
  input logic [ 1:0] s_axil_rresp,

  input logic       m_axi_arvalid,
  input logic       m_axi_arready,
  input logic       m_axi_rvalid,
  input logic       m_axi_rready,
  input logic [1:0] m_axi_rresp,
  input logic       m_axi_bvalid,
  input logic       m_axi_bready,
  input logic [1:0] m_axi_bresp,

  input logic irq_o
);

  // ===========================================================================
  // Registers followed
  // ===========================================================================

  localparam int NREGS = 13;
  localparam int TAIL = 0;
  localparam int IRQ = 1;
  localparam int FRAMES = 2;
  localparam int ITERS = 3;
  localparam int FAILS = 4;
  localparam int LAT_MAX = 5;
  localparam int ERRORS = 6;
  localparam int INFO = 7;
  localparam int STAT = 8;
  localparam int FATAL = 9;
  localparam int STOP_STALL = 10;
  localparam int STOP_THRESHOLD = 11;
  localparam int STOP_FROZEN = 12;

  // Bits 3 and 5 of IRQ_STATUS are set by events other than completions and
  // AXI errors, and the context busy bits of STATUS are not followed.
  localparam logic [31:0] REG_MASK[NREGS] = '{
    32'h0000_FFFF,
    32'h0000_0017,
    32'hFFFF_FFFF,
    32'hFFFF_FFFF,
    32'hFFFF_FFFF,
    32'hFFFF_FFFF,
    32'hFFFF_FFFF,
    32'h0000_FFFF,
    32'h0000_0003,
    32'h0000_0037,
    32'hFFFF_FFFF,
    32'hFFFF_FFFF,
    32'hFFFF_FFFF
  };

  localparam logic [31:0] IRQ_FATAL = 32'h10;
  localparam logic [31:0] HALTED = 32'h1;
  localparam logic [31:0] IDLE = 32'h2;

  localparam int IDLE_SETTLE = 8;

  function automatic int reg_index(input logic [15:0] addr);
    case ({
      addr[15:2], 2'b00
    })
      16'h007C:               return TAIL;
      REG_IRQ_STATUS:         return IRQ;
      REG_CNT_FRAMES:         return FRAMES;
      REG_CNT_ITERS:          return ITERS;
      REG_CNT_FAILS:          return FAILS;
      REG_CNT_LAT_MAX:        return LAT_MAX;
      REG_CNT_ERRORS:         return ERRORS;
      REG_ERR_INFO:           return INFO;
      REG_STATUS:             return STAT;
      REG_FATAL_INFO:         return FATAL;
      REG_CNT_STOP_STALL:     return STOP_STALL;
      REG_CNT_STOP_THRESHOLD: return STOP_THRESHOLD;
      REG_CNT_STOP_FROZEN:    return STOP_FROZEN;
      default:                return -1;
    endcase
  endfunction

  function automatic string reg_name(input int index);
    case (index)
      TAIL:           return "completion RING_TAIL";
      IRQ:            return "IRQ_STATUS";
      FRAMES:         return "CNT_FRAMES";
      ITERS:          return "CNT_ITERS";
      FAILS:          return "CNT_FAILS";
      LAT_MAX:        return "CNT_LAT_MAX";
      ERRORS:         return "CNT_ERRORS";
      INFO:           return "ERR_INFO";
      FATAL:          return "FATAL_INFO";
      STOP_STALL:     return "CNT_STOP_STALL";
      STOP_THRESHOLD: return "CNT_STOP_THRESHOLD";
      STOP_FROZEN:    return "CNT_STOP_FROZEN";
      default:        return "STATUS";
    endcase
  endfunction

  // ===========================================================================
  // Model state
  // ===========================================================================

  // A record effect, or the halt of a failed record write or descriptor read
  typedef struct {
    longint unsigned edge_no;
    record_t         record;
    logic [1:0]      resp;
    logic [31:0]     fatal_info;
    int              number;
  } effect_t;

  typedef struct {
    logic [15:0] addr;
    logic [31:0] data;
  } write_t;

  logic            [31:0] value         [NREGS];
  logic            [31:0] known         [NREGS];
  logic            [31:0] window_bits   [NREGS];
  bit                     window_dirty  [NREGS];
  logic            [ 5:0] irq_enable;
  bit                     enable_known;
  int                     live_jobs;
  int                     fetches_open;
  int                     reads_issued;
  int                     reads_before;
  longint unsigned        idle_settled;
  bit                     halted;
  bit                     idle_lost;
  bit                     records_lost;

  // Records whose write is open at a completion RING_SIZE write count as
  // written but leave the tail at 0. Those answered before the size write
  // closes are counted, so a refused write can still move the tail for them.
  int                     size_first;
  int                     size_last;
  bit                     size_open;
  int                     size_deferred;

  effect_t                effects       [    $];
  longint unsigned        shown         [    $];
  logic            [15:0] aw_queue      [    $];
  logic            [31:0] w_queue       [    $];
  write_t                 writes_open   [    $];
  logic            [15:0] ar_queue      [    $];
  bit                     r_open;
  bit                     aw_seen;
  bit                     w_seen;

  // Register values after one completion record
  function automatic void apply_record(input logic [127:0] rec, input int number);
    logic [ 7:0] status;
    logic [ 4:0] iters;
    logic [ 1:0] rule;
    logic [31:0] latency;
    logic [31:0] changed [NREGS];
    bit          error;
    bit          failed;
    status  = rec[39:32];
    iters   = rec[52:48];
    rule    = rec[57:56];
    latency = rec[95:64];
    error   = status >= 8'd2 && status <= 8'd5;
    failed  = status == 8'd1 || (status >= 8'd6 && status <= 8'd8);
    foreach (changed[i]) changed[i] = '0;

    if (number >= size_first && number <= size_last) begin
      if (size_open) size_deferred++;
    end else begin
      changed[TAIL] = '1;
      value[TAIL]   = 32'(next_index(3, value[TAIL][15:0]));
    end
    changed[IRQ] = 32'h1 | (failed ? 32'h4 : 0) | (error ? 32'h2 : 0);
    value[IRQ] |= changed[IRQ];
    if (window_bits[IRQ] == 0) known[IRQ] |= changed[IRQ];
    if (!error) begin
      changed[FRAMES] = '1;
      value[FRAMES]++;
      changed[ITERS] = '1;
      value[ITERS] += 32'(iters);
    end
    if (failed) begin
      changed[FAILS] = '1;
      value[FAILS]++;
    end
    if (rule != 2'd0) begin
      changed[STOP_STALL+int'(rule)-1] = '1;
      value[STOP_STALL+int'(rule)-1]++;
    end
    if (error) begin
      changed[ERRORS] = '1;
      value[ERRORS]++;
      changed[INFO] = '1;
      value[INFO]   = {16'h0, rec[47:44], rec[43:40], status};
    end
    if (latency > value[LAT_MAX]) begin
      changed[LAT_MAX] = '1;
      value[LAT_MAX]   = latency;
    end
    live_jobs--;
    changed[STAT] = IDLE;
    value[STAT]   = (value[STAT] & HALTED) | ((live_jobs == 0) ? IDLE : 32'h0);

    // A record that meets an open register write leaves that register
    // unknown until its next write.
    for (int i = 0; i < NREGS; i++) begin
      if ((changed[i] & window_bits[i]) != 0) window_dirty[i] = 1'b1;
    end
  endfunction

  // The failed access itself changes nothing but the halt. FATAL_INFO keeps
  // the first error of a halt.
  function automatic void apply_halt(input logic [31:0] fatal_info);
    logic [31:0] changed[NREGS];
    foreach (changed[i]) changed[i] = '0;
    changed[STAT] = HALTED;
    value[STAT] |= HALTED;
    changed[IRQ] = IRQ_FATAL;
    value[IRQ] |= IRQ_FATAL;
    if (window_bits[IRQ] == 0) known[IRQ] |= IRQ_FATAL;
    if (!halted) begin
      changed[FATAL] = '1;
      value[FATAL]   = fatal_info;
    end
    halted = 1'b1;
    for (int i = 0; i < NREGS; i++) begin
      if ((changed[i] & window_bits[i]) != 0) window_dirty[i] = 1'b1;
    end
  endfunction

  function automatic logic [31:0] record_fatal_info(input logic [1:0] resp);
    return {26'h0, resp, 1'b0, 2'd3, 1'b1};
  endfunction

  function automatic logic [31:0] read_fatal_info(input logic [31:0] addr, input logic [1:0] resp);
    logic [1:0] ring;
    ring = 2'd0;
    for (int r = 0; r < 3; r++) begin
      if (addr >= ring_base[r] && addr < ring_base[r] + 32'(ring_size[r]) * 16) ring = 2'(r);
    end
    return {26'h0, resp, 1'b0, ring, 1'b0};
  endfunction

  function automatic void model_reset();
    foreach (value[i]) begin
      value[i]        = '0;
      known[i]        = '1;
      window_bits[i]  = '0;
      window_dirty[i] = 1'b0;
    end
    value[STAT]   = IDLE;
    irq_enable    = '0;
    enable_known  = 1'b1;
    live_jobs     = 0;
    fetches_open  = 0;
    reads_issued  = 0;
    reads_before  = 0;
    idle_settled  = 0;
    halted        = 1'b0;
    idle_lost     = 1'b0;
    records_lost  = 1'b0;
    cpl_halted    = 1'b0;
    size_first    = 0;
    size_last     = -1;
    size_open     = 1'b0;
    size_deferred = 0;
    effects.delete();
    shown.delete();
    aw_queue.delete();
    w_queue.delete();
    writes_open.delete();
    ar_queue.delete();
    records_pending.delete();
    r_open  = 1'b0;
    aw_seen = 1'b0;
    w_seen  = 1'b0;
  endfunction

  // ===========================================================================
  // Register writes of the test case
  // ===========================================================================

  // Bits a write may change, unknown from its address and data handshakes
  // until one edge after its response. A write of 1 to IRQ_STATUS.FATAL also
  // clears STATUS.HALTED, and records may be written again from its address
  // handshake.
  function automatic void write_opens(input write_t write);
    int index;
    index = reg_index(write.addr);
    if (write.addr == REG_IRQ_ENABLE) enable_known = 1'b0;
    if ({write.addr[15:2], 2'b00} == REG_CTRL) reads_before = reads_issued - fetches_open;
    if ({write.addr[15:2], 2'b00} == 16'h0074) begin
      index         = TAIL;
      size_first    = records_answered + 1;
      size_last     = records_answered + records_pending.size();
      size_open     = 1'b1;
      size_deferred = 0;
    end
    if (index < 0 || index == INFO || index == STAT || index == FATAL) return;
    if (index == TAIL && {write.addr[15:2], 2'b00} != 16'h0074) return;
    window_bits[index] = (index == IRQ) ? (write.data & REG_MASK[IRQ]) : '1;
    known[index] &= ~window_bits[index];
    if (index == IRQ && (write.data & IRQ_FATAL) != 0) begin
      window_bits[STAT] = HALTED;
      known[STAT] &= ~HALTED;
      cpl_halted = 1'b0;
    end
  endfunction

  function automatic void write_closes(input write_t write, input logic [1:0] resp);
    int index;
    index = reg_index(write.addr);
    if (write.addr == REG_IRQ_ENABLE) begin
      if (resp == 2'b00) irq_enable = write.data[5:0];
      enable_known = 1'b1;
    end

    // A descriptor read open while fetching is turned off may be dropped by
    // the block and read again later, so IDLE is no longer followed
    if ({write.addr[15:2], 2'b00} == REG_CTRL && !write.data[0] &&
        (fetches_open > 0 || reads_issued - fetches_open > reads_before)) begin
      allow_repeat_read();
      idle_lost = 1'b1;
    end

    // A refused size write leaves the tail to move for every open record
    if ({write.addr[15:2], 2'b00} == 16'h0074) begin
      index = TAIL;
      if (resp != 2'b00) begin
        repeat (size_deferred) value[TAIL] = 32'(next_index(3, value[TAIL][15:0]));
        size_last = size_first - 1;
      end
      size_open = 1'b0;
    end
    if (index < 0 || index == INFO || index == STAT || index == FATAL) return;
    if (index == TAIL && {write.addr[15:2], 2'b00} != 16'h0074) return;
    if (index == IRQ && window_bits[STAT] != 0) begin
      if (resp == 2'b00 && !window_dirty[STAT]) begin
        value[STAT] &= ~HALTED;
        halted = 1'b0;
      end
      if (resp != 2'b00 || !window_dirty[STAT]) known[STAT] |= HALTED;
      window_bits[STAT]  = '0;
      window_dirty[STAT] = 1'b0;
    end
    if (resp == 2'b00 && !window_dirty[index]) begin
      if (index == IRQ) value[IRQ] &= ~window_bits[IRQ];
      else value[index] = '0;
    end
    if (resp != 2'b00 || !window_dirty[index]) known[index] |= window_bits[index];
    window_bits[index]  = '0;
    window_dirty[index] = 1'b0;
  endfunction

  // ===========================================================================
  // Checks, edge by edge
  // ===========================================================================

  // Effects and reads are placed by edge number: a write response accepted
  // at edge T changes the registers at edge T + 2, and a read raised at edge
  // E returns the values held before that edge.
  longint unsigned       closes_due  [$];
  write_t                closes_write[$];
  logic            [1:0] closes_resp [$];

  function automatic bit idle_known(input longint unsigned edge_no);
    return fetches_open == 0 && edge_no >= idle_settled;
  endfunction

  function automatic void check_read(input logic [15:0] addr, input logic [31:0] data,
                                     input logic [1:0] resp, input longint unsigned raised);
    int          index;
    logic [31:0] mask;
    index = reg_index(addr);

    // A job waiting in its HARQ process without a context is loaded later
    if ({addr[15:2], 2'b00} == REG_HARQ_STATUS && resp == 2'b00 && data[15:8] != 0) begin
      cover_events[COVER_HARQ_RELOAD]++;
    end

    if (index < 0 || resp != 2'b00) return;
    mask = REG_MASK[index] & known[index];
    if (index == STAT && (idle_lost || !idle_known(raised))) mask &= ~IDLE;
    if (records_lost && index == IRQ) mask &= IRQ_FATAL;
    else if (records_lost && index != STAT && index != FATAL) mask = '0;
    if (mask == 0) return;
    cpl_reads_checked++;
    foreach (effects[i]) begin
      if (effects[i].edge_no == raised) cpl_edge_reads++;
    end
    foreach (shown[i]) begin
      if (shown[i] + 1 == raised) cpl_edge_reads++;
    end
    if ((data & mask) != (value[index] & mask)) begin
      fail($sformatf(
           "%s read at edge %0d gave %08h, expected %08h (mask %08h), record %0d answered at edge %0d",
           reg_name(
             index
           ),
           raised,
           data,
           value[index],
           mask,
           records_answered,
           last_answer_edge
           ));
    end
  endfunction

  function automatic void check_irq(input logic level, input longint unsigned edge_no);
    logic [5:0] set_bits;
    logic [5:0] clear_bits;
    logic [5:0] followed;
    if (!enable_known) return;
    followed   = known[IRQ][5:0] & REG_MASK[IRQ][5:0] & (records_lost ? IRQ_FATAL[5:0] : 6'h3F);
    set_bits   = irq_enable & value[IRQ][5:0] & followed;
    clear_bits = irq_enable & ~value[IRQ][5:0] & followed;
    if (set_bits != 0 && level !== 1'b1) begin
      fail($sformatf(
           "irq_o low at edge %0d with IRQ_STATUS %02h enabled %02h",
           edge_no,
           value[IRQ][5:0],
           irq_enable
           ));
    end
    if (clear_bits == irq_enable && level !== 1'b0) begin
      fail($sformatf(
           "irq_o high at edge %0d with IRQ_STATUS %02h enabled %02h",
           edge_no,
           value[IRQ][5:0],
           irq_enable
           ));
    end
  endfunction

  logic                   rvalid_seen;
  logic                   r_taken;
  longint unsigned        raised_edge;
  logic            [15:0] read_addr;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model_reset();
      closes_due.delete();
      closes_write.delete();
      closes_resp.delete();
      rvalid_seen <= 1'b0;
      r_taken     <= 1'b0;
    end else begin
      longint unsigned now;
      now = cycle;

      // Reads raised at the previous edge see the values held before it
      if (s_axil_rvalid && (!rvalid_seen || r_taken)) begin
        read_addr = ar_queue.size() > 0 ? ar_queue.pop_front() : '1;
        check_read(read_addr, s_axil_rdata, s_axil_rresp, now - 1);
      end
      rvalid_seen <= s_axil_rvalid;
      r_taken     <= s_axil_rvalid && s_axil_rready;
      if (s_axil_arvalid && s_axil_arready) ar_queue.push_back(s_axil_araddr);

      // The level follows the status one edge later
      check_irq(irq_o, now);

      // Register changes due at the previous edge
      while (effects.size() > 0 && effects[0].edge_no + 1 == now) begin
        effect_t effect;
        effect = effects.pop_front();
        if (effect.resp == 2'b00) apply_record(effect.record.data, effect.number);
        else apply_halt(effect.fatal_info);
        shown.push_back(effect.edge_no);
        if (shown.size() > 4) void'(shown.pop_front());
        if (live_jobs == 0) idle_settled = now;
      end
      while (closes_due.size() > 0 && closes_due[0] <= now) begin
        void'(closes_due.pop_front());
        write_closes(closes_write.pop_front(), closes_resp.pop_front());
      end

      // Completion record answered at this edge. A failed record leaves the
      // tail where it was, and the job's end is not seen, so IDLE is no
      // longer followed.
      if (m_axi_bvalid && m_axi_bready) begin
        if (records_pending.size() == 0) begin
          fail("write response without a completion record written");
        end else begin
          effect_t effect;
          effect.record     = records_pending.pop_front();
          effect.edge_no    = now + 2;
          effect.resp       = m_axi_bresp;
          effect.fatal_info = record_fatal_info(m_axi_bresp);
          records_answered++;
          effect.number    = records_answered;
          last_answer_edge = now;
          effects.push_back(effect);
          if (m_axi_bresp != 2'b00) begin
            info(
              $sformatf(
              "record write at %08h answered %0d, the rings halt", effect.record.addr, m_axi_bresp
              ));
            record_failed(effect.record.addr);
            if (halt_with_read) begin
              if (m_axi_rvalid && m_axi_rready) info("a read data beat is taken at the halt edge");
              else fail("the failing record response is not taken with a read data beat");
              halt_with_read = 1'b0;
            end

            // A read taken on this edge, address or data, counts as open
            if (fetches_open > 0 || (m_axi_arvalid && m_axi_arready)) allow_repeat_read();
            cpl_halted = 1'b1;
            halt_edge  = now;
            idle_lost  = 1'b1;
            if (records_pending.size() > 0 && !records_lost) begin
              records_lost = 1'b1;
              info(
                "another record was written before the error response, so the completion registers other than the halt are no longer followed");
            end
          end
        end
      end

      // Descriptor fetches make jobs live
      if (m_axi_arvalid && m_axi_arready) begin
        fetches_open++;
        reads_issued++;
      end
      if (m_axi_rvalid && m_axi_rready) begin
        logic [31:0] answered_addr;
        int          reads_answered;
        reads_answered = reads_open.size();
        answered_addr  = reads_answered > 0 ? reads_open.pop_front() : '1;
        fetches_open--;
        if (m_axi_rresp != 2'b00) begin
          effect_t effect;
          effect.edge_no    = now + 2;
          effect.resp       = m_axi_rresp;
          effect.fatal_info = read_fatal_info(read_failed_addr, m_axi_rresp);
          effect.number     = 0;
          effects.push_back(effect);
          read_errors_answered++;
          last_read_error_edge = now;
          info($sformatf(
               "descriptor read at %08h answered %0d, the rings halt", read_failed_addr, m_axi_rresp
               ));
          if (fetches_open > 0) allow_repeat_read();
          cpl_halted = 1'b1;
          halt_edge  = now;
          idle_lost  = 1'b1;
        end else if (reads_answered > 0 && (answered_addr == withdrawn_addr[0] ||
                                         answered_addr == withdrawn_addr[1] ||
                                         answered_addr == withdrawn_addr[2])) begin
          info($sformatf("data of the withdrawn descriptor at %08h dropped", answered_addr));
        end else begin
          live_jobs++;
          value[STAT] &= ~IDLE;
        end
        idle_settled = now + IDLE_SETTLE;
      end

      // Register writes of the test case
      if (s_axil_awvalid && s_axil_awready) aw_queue.push_back(s_axil_awaddr);
      if (s_axil_wvalid && s_axil_wready) w_queue.push_back(s_axil_wdata);
      if (aw_queue.size() > 0 && w_queue.size() > 0) begin
        write_t write;
        write.addr = aw_queue.pop_front();
        write.data = w_queue.pop_front();
        write_opens(write);
        writes_open.push_back(write);
      end
      if (s_axil_bvalid && s_axil_bready && writes_open.size() > 0) begin
        closes_due.push_back(now + 1);
        closes_write.push_back(writes_open.pop_front());
        closes_resp.push_back(s_axil_bresp);
      end
    end
  end

endmodule
