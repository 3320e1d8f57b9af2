// =============================================================================
// tb_mem.sv : system memory model on the AXI4 manager port
// =============================================================================

module tb_mem
  import tb_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input  logic         awvalid_i,
  output logic         awready_o,
  input  logic [  3:0] awid_i,
  input  logic [ 31:0] awaddr_i,
  input  logic [  7:0] awlen_i,
  input  logic [  2:0] awsize_i,
  input  logic [  1:0] awburst_i,
  input  logic [  3:0] awcache_i,
  input  logic [  2:0] awprot_i,
  input  logic         wvalid_i,
  output logic         wready_o,
  input  logic [127:0] wdata_i,
  input  logic [ 15:0] wstrb_i,
  input  logic         wlast_i,
  output logic         bvalid_o,
  input  logic         bready_i,
  output logic [  3:0] bid_o,
  output logic [  1:0] bresp_o,
  input  logic         arvalid_i,
  output logic         arready_o,
  input  logic [  3:0] arid_i,
  input  logic [ 31:0] araddr_i,
  input  logic [  7:0] arlen_i,
  input  logic [  2:0] arsize_i,
  input  logic [  1:0] arburst_i,
  input  logic [  3:0] arcache_i,
  input  logic [  2:0] arprot_i,
  output logic         rvalid_o,
  input  logic         rready_i,
  output logic [  3:0] rid_o,
  output logic [127:0] rdata_o,
  output logic [  1:0] rresp_o,
  output logic         rlast_o
);

  localparam int HOLD_LIMIT = 32;
  localparam int HALT_READ_LIMIT = 4000;

  typedef struct packed {
    logic [3:0]      id;
    logic [31:0]     addr;
    longint unsigned due;
  } req_t;

  req_t         read_q [$];
  req_t         aw_q   [$];
  logic [127:0] w_q    [$];
  logic [ 15:0] wstrb_q[$];
  req_t         b_q    [$];
  logic [ 31:0] r_addr;

  // ===========================================================================
  // Address attributes
  // ===========================================================================

  function automatic void check_attr(input string kind, input logic [3:0] id,
                                     input logic [31:0] addr, input logic [7:0] len,
                                     input logic [2:0] size, input logic [1:0] burst,
                                     input logic [3:0] cache, input logic [2:0] prot);
    if (len != 0 || size != 3'd4 || burst != 2'b01 || id != 0 || cache != 4'b0011 || prot != 0) begin
      fail($sformatf(
           "%s %08h: len %0d size %0d burst %0d id %0d cache %0h prot %0d, expected 0 4 1 0 3 0",
           kind,
           addr,
           len,
           size,
           burst,
           id,
           cache,
           prot
           ));
    end
    if (addr[3:0] != 0) fail($sformatf("%s address %08h not 16-byte aligned", kind, addr));
    if ($isunknown({id, addr, len, size, burst, cache, prot})) begin
      fail($sformatf("%s with unknown address or attributes", kind));
    end
  endfunction

  function automatic longint unsigned due_cycle();
    return cycle + longint'($urandom_range(mem_lat_max, mem_lat_min));
  endfunction

  // ===========================================================================
  // Channels
  // ===========================================================================

  // Edge that raised AWVALID, for each address taken
  longint unsigned aw_raised_q[$];
  longint unsigned aw_raised;
  bit              aw_high;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q.delete();
      aw_q.delete();
      w_q.delete();
      wstrb_q.delete();
      b_q.delete();
      aw_raised_q.delete();
      aw_high          = 1'b0;
      b_presented      = 0;
      b_release_record = 0;
      read_err_waiting = 1'b0;
      r_release_set    = 1'b0;
      halt_with_read   = 1'b0;
      reads_open.delete();
      entry_next = 1'b0;
      arready_o <= 1'b0;
      awready_o <= 1'b0;
      wready_o  <= 1'b0;
      rvalid_o  <= 1'b0;
      rid_o     <= '0;
      rdata_o   <= '0;
      rresp_o   <= '0;
      rlast_o   <= 1'b0;
      bvalid_o  <= 1'b0;
      bid_o     <= '0;
      bresp_o   <= '0;
    end else begin
      logic [127:0] data;
      logic [127:0] old;
      req_t         request;
      logic [  1:0] resp;
      bit           paired;
      bit           read_now;

      // Read address
      if (arvalid_i && arready_o) begin
        check_attr("read", arid_i, araddr_i, arlen_i, arsize_i, arburst_i, arcache_i, arprot_i);
        note_read_order(araddr_i);
        check_descriptor_read(araddr_i);
        reads_open.push_back(araddr_i);
        read_q.push_back('{id: arid_i, addr: araddr_i, due: due_cycle()});
        mem_reads++;
      end
      arready_o <= chance(mem_ready_percent);

      // Read data, in order
      note_entry(rvalid_o && rready_i && rresp_o == 2'b00, rdata_o, r_addr);
      if (rvalid_o && rready_i && rresp_o == 2'b00) start_timer(rdata_o[31:0]);
      if (rvalid_o && rready_i) begin
        rvalid_o <= 1'b0;
        desc_fetched++;
      end

      // A record armed to fail waits for the next read data beat, and that
      // beat waits for the record's response, so both go out together
      paired   = halt_with_read && b_q.size() > 0 && error_armed(b_q[0].addr);
      read_now = 1'b0;
      if ((!rvalid_o || rready_i) && read_q.size() > 0 && read_q[0].due <= cycle && (!error_armed(
          read_q[0].addr
        ) || (r_release_set ? cycle >= r_release_edge : cycle >= read_q[0].due + HOLD_LIMIT)) &&
          (!halt_with_read || (paired && b_q[0].due <= cycle && (!bvalid_o || bready_i)))) begin
        read_now = 1'b1;
        request  = read_q.pop_front();
        data     = memory.exists(request.addr[31:4]) ? memory[request.addr[31:4]] : '0;
        note_fetch(request.addr, data);
        r_addr = request.addr;
        rvalid_o <= 1'b1;
        rid_o    <= request.id;
        rdata_o  <= data;
        resp = take_error(request.addr);
        rresp_o <= resp;
        if (resp != 2'b00) begin
          read_failed_addr = request.addr;
          r_release_set    = 1'b0;
        end
        rlast_o <= 1'b1;
      end
      read_err_waiting = read_q.size() > 0 && error_armed(read_q[0].addr);
      read_err_due     = read_err_waiting && read_q[0].due <= cycle;

      // Write address and data. AWVALID seen high first at this edge was
      // raised at the edge before.
      if (awvalid_i && !aw_high) aw_raised = cycle - 1;
      aw_high = awvalid_i && !awready_o;
      if (awvalid_i && awready_o) begin
        check_attr("write", awid_i, awaddr_i, awlen_i, awsize_i, awburst_i, awcache_i, awprot_i);
        aw_q.push_back('{id: awid_i, addr: awaddr_i, due: 0});
        aw_raised_q.push_back(aw_raised);
      end
      if (wvalid_i && wready_o) begin
        if (!wlast_i) fail("write data beat without WLAST");
        if (wstrb_i != '1) fail($sformatf("record write with WSTRB %04h", wstrb_i));
        w_q.push_back(wdata_i);
        wstrb_q.push_back(wstrb_i);
      end
      awready_o <= chance(mem_ready_percent);
      wready_o  <= chance(mem_ready_percent);

      // Every write is a completion record
      if (aw_q.size() > 0 && w_q.size() > 0) begin
        logic [15:0] strobe;
        request = aw_q.pop_front();
        data    = w_q.pop_front();
        strobe  = wstrb_q.pop_front();
        old     = memory.exists(request.addr[31:4]) ? memory[request.addr[31:4]] : '0;
        for (int i = 0; i < 16; i++) begin
          if (strobe[i]) old[8*i+:8] = data[8*i+:8];
        end
        memory[request.addr[31:4]] = old;
        mem_writes++;
        check_record_addr(request.addr, aw_raised_q.pop_front());
        check_record(request.addr, data);
        records_pending.push_back('{addr: request.addr, data: data});
        request.due = due_cycle();
        b_q.push_back(request);
      end

      // Write response, in order
      if (bvalid_o && bready_i) bvalid_o <= 1'b0;
      if ((!bvalid_o || bready_i) && b_q.size() > 0 && b_q[0].due <= cycle &&
          (paired ? read_now || cycle >= halt_with_read_since + HALT_READ_LIMIT :
           b_release_record == b_presented + 1 ? cycle >= b_release_edge :
           cycle >= b_q[0].due + HOLD_LIMIT)) begin
        request = b_q.pop_front();
        b_presented++;
        resp = take_error(request.addr);
        bvalid_o <= 1'b1;
        bid_o    <= request.id;
        bresp_o  <= resp;
      end
    end
  end

endmodule
