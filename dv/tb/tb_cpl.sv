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

  localparam int NREGS = 9;
  localparam int TAIL = 0;
  localparam int IRQ = 1;
  localparam int FRAMES = 2;
  localparam int ITERS = 3;
  localparam int FAILS = 4;
  localparam int LAT_MAX = 5;
  localparam int ERRORS = 6;
  localparam int INFO = 7;
  localparam int STAT = 8;

  // Bits 3 to 5 of IRQ_STATUS are set by events other than completions, and
  // STATUS holds only IDLE here.
  localparam logic [31:0] REG_MASK[NREGS] = '{
    32'h0000_FFFF,
    32'h0000_0007,
    32'hFFFF_FFFF,
    32'hFFFF_FFFF,
    32'hFFFF_FFFF,
    32'hFFFF_FFFF,
    32'hFFFF_FFFF,
    32'h0000_FFFF,
    32'h0000_0002
  };

  localparam int IDLE_SETTLE = 8;

  function automatic int reg_index(input logic [15:0] addr);
    case ({
      addr[15:2], 2'b00
    })
      16'h007C:        return TAIL;
      REG_IRQ_STATUS:  return IRQ;
      REG_CNT_FRAMES:  return FRAMES;
      REG_CNT_ITERS:   return ITERS;
      REG_CNT_FAILS:   return FAILS;
      REG_CNT_LAT_MAX: return LAT_MAX;
      REG_CNT_ERRORS:  return ERRORS;
      REG_ERR_INFO:    return INFO;
      REG_STATUS:      return STAT;
      default:         return -1;
    endcase
  endfunction

  function automatic string reg_name(input int index);
    case (index)
      TAIL:    return "completion RING_TAIL";
      IRQ:     return "IRQ_STATUS";
      FRAMES:  return "CNT_FRAMES";
      ITERS:   return "CNT_ITERS";
      FAILS:   return "CNT_FAILS";
      LAT_MAX: return "CNT_LAT_MAX";
      ERRORS:  return "CNT_ERRORS";
      INFO:    return "ERR_INFO";
      default: return "STATUS";
    endcase
  endfunction

  // ===========================================================================
  // Model state
  // ===========================================================================

  typedef struct {
    longint unsigned edge_no;
    record_t         record;
  } effect_t;

  typedef struct {
    logic [15:0] addr;
    logic [31:0] data;
  } write_t;

  logic            [31:0] value        [NREGS];
  logic            [31:0] known        [NREGS];
  logic            [31:0] window_bits  [NREGS];
  bit                     window_dirty [NREGS];
  logic            [ 5:0] irq_enable;
  bit                     enable_known;
  int                     live_jobs;
  int                     fetches_open;
  longint unsigned        idle_settled;
  bit                     stopped;

  effect_t                effects      [    $];
  longint unsigned        shown        [    $];
  logic            [15:0] aw_queue     [    $];
  logic            [31:0] w_queue      [    $];
  write_t                 writes_open  [    $];
  logic            [15:0] ar_queue     [    $];
  bit                     r_open;
  bit                     aw_seen;
  bit                     w_seen;

  // Register values after one completion record
  function automatic void apply_record(input logic [127:0] rec);
    logic [ 7:0] status;
    logic [ 4:0] iters;
    logic [31:0] latency;
    logic [31:0] changed [NREGS];
    status  = rec[39:32];
    iters   = rec[52:48];
    latency = rec[95:64];
    foreach (changed[i]) changed[i] = '0;

    changed[TAIL] = '1;
    value[TAIL]   = 32'(next_index(3, value[TAIL][15:0]));
    changed[IRQ]  = 32'h1 | (status == 8'd1 ? 32'h4 : 0) | (status >= 8'd2 ? 32'h2 : 0);
    value[IRQ] |= changed[IRQ];
    if (window_bits[IRQ] == 0) known[IRQ] |= changed[IRQ];
    if (status <= 8'd1) begin
      changed[FRAMES] = '1;
      value[FRAMES]++;
      changed[ITERS] = '1;
      value[ITERS] += 32'(iters);
    end
    if (status == 8'd1) begin
      changed[FAILS] = '1;
      value[FAILS]++;
    end
    if (status >= 8'd2) begin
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
    changed[STAT] = 32'h2;
    value[STAT]   = (live_jobs == 0) ? 32'h2 : 32'h0;

    // A record that meets an open register write leaves that register
    // unknown until its next write.
    for (int i = 0; i < NREGS; i++) begin
      if ((changed[i] & window_bits[i]) != 0) window_dirty[i] = 1'b1;
    end
  endfunction

  function automatic void model_reset();
    foreach (value[i]) begin
      value[i]        = '0;
      known[i]        = '1;
      window_bits[i]  = '0;
      window_dirty[i] = 1'b0;
    end
    value[STAT]  = 32'h2;
    irq_enable   = '0;
    enable_known = 1'b1;
    live_jobs    = 0;
    fetches_open = 0;
    idle_settled = 0;
    stopped      = 1'b0;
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
  // until one edge after its response.
  function automatic void write_opens(input write_t write);
    int index;
    index = reg_index(write.addr);
    if (write.addr == REG_IRQ_ENABLE) enable_known = 1'b0;
    if ({write.addr[15:2], 2'b00} == 16'h0074) index = TAIL;
    if (index < 0 || index == INFO || index == STAT) return;
    if (index == TAIL && {write.addr[15:2], 2'b00} != 16'h0074) return;
    window_bits[index] = (index == IRQ) ? (write.data & 32'h7) : '1;
    known[index] &= ~window_bits[index];
  endfunction

  function automatic void write_closes(input write_t write, input logic [1:0] resp);
    int index;
    index = reg_index(write.addr);
    if (write.addr == REG_IRQ_ENABLE) begin
      if (resp == 2'b00) irq_enable = write.data[5:0];
      enable_known = 1'b1;
    end
    if ({write.addr[15:2], 2'b00} == 16'h0074) index = TAIL;
    if (index < 0 || index == INFO || index == STAT) return;
    if (index == TAIL && {write.addr[15:2], 2'b00} != 16'h0074) return;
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

    if (index < 0 || resp != 2'b00 || stopped) return;
    mask = REG_MASK[index] & known[index];
    if (index == STAT && !idle_known(raised)) mask = '0;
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
    if (stopped || !enable_known) return;
    set_bits   = irq_enable & value[IRQ][5:0] & known[IRQ][5:0] & 6'h07;
    clear_bits = irq_enable & ~value[IRQ][5:0] & known[IRQ][5:0] & 6'h07;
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
        apply_record(effect.record.data);
        shown.push_back(effect.edge_no);
        if (shown.size() > 4) void'(shown.pop_front());
        if (live_jobs == 0) idle_settled = now;
      end
      while (closes_due.size() > 0 && closes_due[0] <= now) begin
        void'(closes_due.pop_front());
        write_closes(closes_write.pop_front(), closes_resp.pop_front());
      end

      // Completion record answered at this edge
      if (m_axi_bvalid && m_axi_bready) begin
        if (m_axi_bresp != 2'b00 && !stopped) begin
          stopped = 1'b1;
          info("completion timing no longer followed after an error response, until reset");
        end
        if (records_pending.size() == 0) begin
          if (!stopped) fail("write response without a completion record written");
        end else begin
          effect_t effect;
          effect.record  = records_pending.pop_front();
          effect.edge_no = now + 2;
          records_answered++;
          last_answer_edge = now;
          if (m_axi_bresp == 2'b00) effects.push_back(effect);
        end
      end

      // Descriptor fetches make jobs live
      if (m_axi_arvalid && m_axi_arready) fetches_open++;
      if (m_axi_rvalid && m_axi_rready) begin
        fetches_open--;
        if (m_axi_rresp != 2'b00) begin
          if (!stopped)
            info("completion timing no longer followed after an error response, until reset");
          stopped = 1'b1;
        end else begin
          live_jobs++;
          value[STAT] = '0;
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
