// =============================================================================
// tb_pkg.sv : testbench scoreboard, queues and error log
// =============================================================================

package tb_pkg;

  // ===========================================================================
  // Run state
  // ===========================================================================

  localparam int MAX_ERRORS = 20;

  longint unsigned cycle = 0;
  int errors = 0;
  string first_error = "";
  string test_name;

  function automatic void fail(input string reason);
    errors++;
    if (errors == 1) first_error = reason;
    $display("ERROR %0d cycle %0d: %s", errors, cycle, reason);
  endfunction

  function automatic void info(input string text);
    $display("INFO cycle %0d: %s", cycle, text);
  endfunction

  // ===========================================================================
  // Traffic settings
  // ===========================================================================

  int sink_percent = 100;
  int gaps_percent = 100;
  int border_percent = -1;
  int mem_lat_min = 1;
  int mem_lat_max = 4;
  int mem_ready_percent = 75;

  // The sink follows sink_percent, or is held low (0) or high (1)
  int sink_force = -1;

  // The source offers no beat past this count of accepted beats, -1 for none
  int input_limit = -1;

  function automatic bit chance(input int percent);
    return ($urandom_range(99, 0) < percent);
  endfunction

  // ===========================================================================
  // Input frames
  // ===========================================================================

  typedef struct packed {
    logic [7:0]   tuser;
    logic         tlast;
    logic         frame_end;
    logic [511:0] data;
  } beat_t;

  beat_t src_beats[$];
  int frames_queued = 0;
  int frames_sent = 0;
  int beats_sent = 0;

  // Last beat of each sent frame, for the latency measurement. The beat is
  // held before the edge that takes it while it is offered and not taken,
  // and after that edge while the next beat is offered and not taken, up to
  // the first edge at which the stream is ready again. The gaps are the edges
  // inside the frame at which the source offered no beat. The head edge is
  // the earliest edge at which the frame can have reached the stream head.
  typedef struct {
    logic [7:0]      tuser;
    longint unsigned cycle;
    longint unsigned id;
    int              held_before;
    int              held_after;
    longint unsigned offer_cycle;
    longint          head_cycle;
    longint unsigned start_cycle;
    int              gaps;
  } frame_end_t;

  frame_end_t frame_ends[$];
  longint unsigned frame_end_count = 0;

  // Frames whose first beat was offered from the edge that took the last
  // beat of the frame before
  logic [7:0] border_prev[$];
  logic [7:0] border_next[$];

  function automatic bit input_held();
    return input_limit >= 0 && beats_sent >= input_limit;
  endfunction

  // ===========================================================================
  // Expectations
  // ===========================================================================

  typedef struct packed {
    logic [31:0]     tag;
    logic [7:0]      status;
    logic [4:0]      iters;
    logic            unsat;
    logic            harq_reset;
    logic [1:0]      rule;
    logic [9:0]      u_last;
    logic [7:0]      et_events;
    logic [3:0]      slot;
    logic [3:0]      seq;
    int              nbeats;
    int              first_beat;
    logic            rec_seen;
    logic            pkt_seen;
    longint unsigned pkt_cycle;
    int              pkt_index;
    longint unsigned pkt_sink_low;
    longint          in_offer_cycle;
    longint          in_head;
    longint          in_cycle;
    int              in_gaps;
    longint          latency;
    longint          rec_latency;
    longint          rec_cycle;
    int              held_before;
    int              held_after;
  } expect_t;

  expect_t exps[$];
  logic [255:0] exp_beats[$];
  bit in_order = 1'b0;
  int records_seen = 0;
  int packets_seen = 0;
  logic [7:0] last_record_tuser = '0;

  // Last edge at which the output sink was not ready
  longint unsigned sink_low_cycle = 0;

  function automatic int find_tag(input logic [31:0] tag);
    for (int i = 0; i < exps.size(); i++) begin
      if (exps[i].tag == tag) return i;
    end
    return -1;
  endfunction

  // A record follows its packet, so once every record is in nothing more is
  // waited for.
  function automatic bit all_done();
    for (int i = 0; i < exps.size(); i++) begin
      if (!exps[i].rec_seen) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic string missing_list();
    string text;
    int    count;
    text  = "";
    count = 0;
    for (int i = 0; i < exps.size(); i++) begin
      if (!exps[i].rec_seen || (exps[i].nbeats > 0 && !exps[i].pkt_seen)) begin
        if (count < 8) begin
          text = {
            text,
            $sformatf(
              " %0h(%s%s)",
              exps[i].tag,
              exps[i].rec_seen ? "" : "record",
              (exps[i].nbeats > 0 && !exps[i].pkt_seen) ? " packet" : ""
            )
          };
        end
        count++;
      end
    end
    return $sformatf("%0d jobs missing:%s", count, text);
  endfunction

  // ===========================================================================
  // Ring pointers seen by the testbench
  // ===========================================================================

  // Kept from the register writes the testbench makes, so every descriptor
  // read and record write can be checked against its ring.
  logic [31:0] ring_base[4];
  logic [15:0] ring_size[4];
  logic [15:0] ring_head[4];
  logic [15:0] ring_tail[4];
  logic [31:0] read_failed_addr = '1;
  logic [31:0] last_read_addr = '1;
  logic [31:0] repeat_read_addr = '1;
  logic [31:0] ring_read_addr[3];
  logic [31:0] withdrawn_addr[3];
  bit cpl_halted = 1'b0;
  bit fetch_enable = 1'b0;
  bit record_addr_lost = 1'b0;
  bit code_q32[16];
  logic [31:0] code_hdr[16];
  logic [31:0] frame_timeout = 32'd65536;
  logic [31:0] timeout_before = 32'd65536;
  longint unsigned timeout_written = 0;

  // Every FRAME_TIMEOUT value since the reset, with the edge of its write
  longint unsigned timeout_edges[$];
  logic [31:0] timeout_values[$];

  // Edge of the last halt
  longint unsigned halt_edge = 0;

  // Descriptors whose read data beat was accepted and whose record is not
  // yet written, by tag
  typedef struct {
    int         ring;
    logic [3:0] slot;
  } live_t;

  live_t live_jobs[logic [31:0]];

  function automatic void rings_reset();
    for (int r = 0; r < 4; r++) begin
      ring_base[r] = '0;
      ring_size[r] = '0;
      ring_head[r] = '0;
      ring_tail[r] = '0;
    end
    for (int r = 0; r < 3; r++) begin
      ring_read_addr[r] = '1;
      withdrawn_addr[r] = '1;
    end
    read_failed_addr = '1;
    last_read_addr   = '1;
    repeat_read_addr = '1;
    cpl_halted       = 1'b0;
    fetch_enable     = 1'b0;
    record_addr_lost = 1'b0;
    frame_timeout    = 32'd65536;
    timeout_before   = 32'd65536;
    timeout_written  = cycle;
    timeout_edges.delete();
    timeout_values.delete();
    timeout_edges.push_back(cycle);
    timeout_values.push_back(frame_timeout);
    foreach (code_hdr[i]) code_hdr[i] = '0;
    live_jobs.delete();
  endfunction

  function automatic void note_register_write(input logic [15:0] addr, input logic [31:0] data);
    int ring;
    if (addr >= 16'h4000 && addr[9:0] == 10'h000) begin
      code_q32[addr[13:10]] = data[0];
      code_hdr[addr[13:10]] = data;
    end
    if (addr == 16'h0004) fetch_enable = data[0];
    if (addr == 16'h0010) begin
      timeout_before  = frame_timeout;
      frame_timeout   = {8'h0, data[23:0]};
      timeout_written = cycle;
      timeout_edges.push_back(cycle);
      timeout_values.push_back(frame_timeout);
    end
    if (addr < 16'h0040 || addr > 16'h007C) return;
    ring = int'(addr[5:4]);
    case (addr[3:2])
      2'd0: ring_base[ring] = {data[31:4], 4'h0};
      2'd1: begin
        ring_size[ring] = data[15:0];
        ring_head[ring] = '0;
        ring_tail[ring] = '0;
      end
      2'd2: if (ring == 3) ring_head[3] = data[15:0];
      default:
      if (ring < 3) begin
        if (tail_withdraws(ring, data)) withdrawn_addr[ring] = ring_read_addr[ring];
        ring_tail[ring] = data[15:0];
      end
    endcase
  endfunction

  function automatic logic [15:0] next_index(input int ring, input logic [15:0] index);
    return (32'(index) + 1 >= 32'(ring_size[ring])) ? 16'd0 : index + 16'd1;
  endfunction

  // A tail written back over the descriptor last read withdraws it, and the
  // block reads it again once the tail passes it
  function automatic bit tail_withdraws(input int ring, input logic [31:0] data);
    logic [15:0] index;
    index = data[15:0];
    if (data >= 32'(ring_size[ring])) return 1'b0;
    if (ring_head[ring] != next_index(ring, index)) return 1'b0;
    return ring_read_addr[ring] == ring_base[ring] + 32'(index) * 16;
  endfunction

  // Ring of a descriptor address, -1 outside the rings
  function automatic int ring_of(input logic [31:0] addr);
    int ring;
    ring = -1;
    for (int r = 0; r < 3; r++) begin
      if (addr >= ring_base[r] && addr < ring_base[r] + 32'(ring_size[r]) * 16) ring = r;
    end
    return ring;
  endfunction

  // Rings of the descriptor reads from a fetch_order command on
  int read_order_expected[$];
  int read_order_seen[$];
  bit read_order_failed = 1'b0;

  function automatic string ring_list(input int rings[$]);
    string text;
    text = "";
    foreach (rings[i]) text = {text, i == 0 ? "" : " ", $sformatf("%0d", rings[i])};
    return text;
  endfunction

  function automatic void note_read_order(input logic [31:0] addr);
    int ring;
    int number;
    if (read_order_seen.size() >= read_order_expected.size()) return;
    ring = ring_of(addr);
    read_order_seen.push_back(ring);
    number = read_order_seen.size();
    if (ring != read_order_expected[number-1] && !read_order_failed) begin
      read_order_failed = 1'b1;
      fail($sformatf(
           "descriptor read %0d at %08h from ring %0d, expected ring %0d (rings read %s, expected %s)",
           number,
           addr,
           ring,
           read_order_expected[number-1],
           ring_list(
             read_order_seen
           ),
           ring_list(
             read_order_expected
           )
           ));
    end
    if (number == read_order_expected.size()) begin
      info($sformatf(
           "descriptor reads from rings %s, expected %s",
           ring_list(
             read_order_seen
           ),
           ring_list(
             read_order_expected
           )
           ));
    end
  endfunction

  // A descriptor whose read failed may be read again after the halt.
  function automatic void check_descriptor_read(input logic [31:0] addr);
    if (addr == read_failed_addr) begin
      read_failed_addr = '1;
      return;
    end
    if (addr == repeat_read_addr) begin
      repeat_read_addr = '1;
      return;
    end
    for (int r = 0; r < 3; r++) begin
      if (addr == withdrawn_addr[r]) begin
        withdrawn_addr[r] = '1;
        return;
      end
    end
    for (int r = 0; r < 3; r++) begin
      if (ring_head[r] != ring_tail[r] && addr == ring_base[r] + 32'(ring_head[r]) * 16) begin
        ring_head[r]      = next_index(r, ring_head[r]);
        ring_read_addr[r] = addr;
        last_read_addr    = addr;
        // A read whose address is taken while the rings are halted started at
        // the halt edge, so its data is dropped and it is read again
        repeat_read_addr  = cpl_halted ? addr : '1;
        return;
      end
    end
    fail($sformatf("read at %08h is not the head descriptor of a non-empty ring", addr));
  endfunction

  // Called where a read is open at a halt or while fetching is turned off.
  // The block drops that read's data and reads it again later, so the last
  // read may be repeated once.
  function automatic void allow_repeat_read();
    repeat_read_addr = last_read_addr;
  endfunction

  // A write whose AWVALID rose at or before the halt edge was open at the
  // halt, and it completes
  function automatic void check_record_addr(input logic [31:0] addr, input longint unsigned raised);
    logic [31:0] expected;
    expected = ring_base[3] + 32'(ring_tail[3]) * 16;
    if (cpl_halted && raised > halt_edge) begin
      fail($sformatf(
           "record written at %08h while the rings are halted (AWVALID raised at edge %0d, halt at %0d)",
           addr,
           raised,
           halt_edge
           ));
    end
    if (record_addr_lost) return;
    if (addr != expected) begin
      fail($sformatf("record written at %08h, completion ring tail is at %08h", addr, expected));
      return;
    end
    if (next_index(3, ring_tail[3]) == ring_head[3]) begin
      fail($sformatf(
           "record written at %08h into a full completion ring (head %0d)", addr, ring_head[3]));
    end
    ring_tail[3] = next_index(3, ring_tail[3]);
  endfunction

  // ===========================================================================
  // Cover events
  // ===========================================================================

  typedef enum int {
    COVER_STATUS_OK,
    COVER_STATUS_DECODE_FAIL,
    COVER_STATUS_DESC_INVALID,
    COVER_STATUS_FRAME_LENGTH,
    COVER_STATUS_FRAME_MISSING,
    COVER_STATUS_PREEMPTED,
    COVER_URGENT_FIRST,
    COVER_HARQ_RELOAD,
    COVER_CPL_RING_FULL,
    COVER_Q_SWITCH,
    COVER_SHARED_OUTPUT,
    COVER_SHARED_INPUT,
    COVER_SHARED_ROW_READ,
    COVER_STATUS_STOP_STALL,
    COVER_STATUS_STOP_THRESHOLD,
    COVER_STATUS_STOP_FROZEN,
    COVER_RULE_STALL,
    COVER_RULE_THRESHOLD,
    COVER_RULE_FROZEN,
    COVER_RULE_CHECK_PASS_OK,
    COVER_RULE_CHECK_PASS_FAIL,
    COVER_SUCCESS_OVER_RULE,
    COVER_CAP_OVER_RULE,
    COVER_RULES_AT_ONCE,
    COVER_RULE_U_ZERO,
    COVER_COUNT
  } cover_t;

  // Outcomes that only the model sees, given per job by et_cover, in bit order
  localparam int ET_EVENTS = 5;
  localparam cover_t ET_EVENT_COVER[ET_EVENTS] = '{
    COVER_RULE_CHECK_PASS_FAIL,
    COVER_SUCCESS_OVER_RULE,
    COVER_CAP_OVER_RULE,
    COVER_RULES_AT_ONCE,
    COVER_RULE_U_ZERO
  };

  localparam string COVER_NAMES[COVER_COUNT] = '{
    "status_ok",
    "status_decode_fail",
    "status_desc_invalid",
    "status_frame_length",
    "status_frame_missing",
    "status_preempted",
    "urgent_first",
    "harq_reload",
    "cpl_ring_full",
    "q_switch",
    "shared_output",
    "shared_input",
    "shared_row_read",
    "status_stop_stall",
    "status_stop_threshold",
    "status_stop_frozen",
    "rule_stall",
    "rule_threshold",
    "rule_frozen",
    "rule_check_pass_ok",
    "rule_check_pass_fail",
    "success_over_rule",
    "cap_over_rule",
    "rules_at_once",
    "rule_u_zero"
  };

  int cover_events[COVER_COUNT];
  int cover_hits[COVER_COUNT];

  typedef struct {
    int          ring;
    logic [3:0]  code;
    logic [7:0]  tuser;
    bit          encode;
    bit          recorded;
    longint      record_edge;
    logic [15:0] e;
    logic [15:0] s;
    logic [15:0] p;
    logic [31:0] hdr;
  } job_t;

  job_t jobs_by_tag[logic [31:0]];
  longint unsigned frame_done[logic [7:0]];
  bit last_q32;
  bit last_q_valid = 1'b0;
  bit last_out_encode;
  bit last_in_encode;
  bit last_in_valid = 1'b0;
  bit frame_ended = 1'b0;

  function automatic void note_fetch(input logic [31:0] addr, input logic [127:0] desc);
    job_t job;
    job.ring                = ring_of(addr);
    job.code                = desc[43:40];
    job.tuser               = desc[39:32];
    job.encode              = desc[44];
    job.recorded            = 1'b0;
    job.record_edge         = -1;
    job.e                   = desc[79:64];
    job.s                   = desc[111:96];
    job.p                   = desc[127:112];
    job.hdr                 = code_hdr[desc[43:40]];
    jobs_by_tag[desc[31:0]] = job;
  endfunction

  // ===========================================================================
  // Descriptor entry
  // ===========================================================================

  // Edge that accepted the read data beat of each descriptor, by tag, and
  // why the descriptor may not have been taken at the edge after it
  longint unsigned entry_data_cycle[logic [31:0]];
  string entry_held[logic [31:0]];
  logic [31:0] entry_next_tag;
  bit entry_next = 1'b0;

  // The testbench cannot see RING_HEAD move, so a ring of higher priority
  // counts as non-empty while it holds a descriptor not yet read or one
  // whose record is not yet written. Records count as written when the
  // memory model takes them.
  function automatic string fetch_held(input logic [31:0] tag);
    live_t job;
    if (!fetch_enable) return "CTRL.ENABLE clear";
    if (cpl_halted) return "rings halted";
    if (!live_jobs.exists(tag)) return "descriptor not read";
    job = live_jobs[tag];
    if (job.ring < 0) return "descriptor outside the rings";
    for (int r = 0; r < job.ring; r++) begin
      if (ring_head[r] != ring_tail[r]) return $sformatf("ring %0d not empty", r);
    end
    foreach (live_jobs[other]) begin
      if (other == tag) continue;
      if (live_jobs[other].ring < job.ring) begin
        return $sformatf("tag %0h of ring %0d not recorded", other, live_jobs[other].ring);
      end
      if (live_jobs[other].slot == job.slot) begin
        return $sformatf("tag %0h holds slot %0d", other, job.slot);
      end
    end
    return "";
  endfunction

  // At the edge that accepts a descriptor's read data beat and at the next
  function automatic void note_entry(input bit data_taken, input logic [127:0] desc,
                                     input logic [31:0] addr);
    live_t job;
    string held;
    if (entry_next) begin
      held = fetch_held(entry_next_tag);
      if (entry_held[entry_next_tag] == "" && held != "") begin
        entry_held[entry_next_tag] = {held, " at the edge after the read data beat"};
      end
      entry_next = 1'b0;
    end
    if (!data_taken) return;

    job.ring                     = ring_of(addr);
    job.slot                     = desc[35:32];
    live_jobs[desc[31:0]]        = job;
    entry_data_cycle[desc[31:0]] = cycle;
    held                         = fetch_held(desc[31:0]);
    entry_held[desc[31:0]]       = held == "" ? "" : {held, " at the read data beat"};
    entry_next_tag               = desc[31:0];
    entry_next                   = 1'b1;
  endfunction

  function automatic bit decoded_status(input logic [7:0] status);
    return status <= 8'd1 || (status >= 8'd6 && status <= 8'd8);
  endfunction

  // An urgent record ahead of a lower-class decode whose frame ended first
  function automatic void cover_record(input logic [31:0] tag, input logic [7:0] status,
                                       input logic [1:0] rule);
    job_t job;
    live_jobs.delete(tag);
    if (status <= 8'd5) cover_events[status]++;
    if (status >= 8'd6 && status <= 8'd8) cover_events[COVER_STATUS_STOP_STALL+int'(status)-6]++;
    if (rule != 2'd0) cover_events[COVER_RULE_STALL+int'(rule)-1]++;
    if (rule != 2'd0 && status == 8'd0) cover_events[COVER_RULE_CHECK_PASS_OK]++;
    if (!jobs_by_tag.exists(tag)) return;
    job = jobs_by_tag[tag];
    if (job.ring == 0 && !job.encode && frame_done.exists(job.tuser)) begin
      foreach (jobs_by_tag[other]) begin
        if (jobs_by_tag[other].ring > 0 && !jobs_by_tag[other].encode &&
            !jobs_by_tag[other].recorded && frame_done.exists(
            jobs_by_tag[other].tuser
          ) && frame_done[jobs_by_tag[other].tuser] < frame_done[job.tuser]) begin
          cover_events[COVER_URGENT_FIRST]++;
          break;
        end
      end
    end
    if (decoded_status(status) && !job.encode) begin
      if (last_q_valid && code_q32[job.code] != last_q32) cover_events[COVER_Q_SWITCH]++;
      last_q32     = code_q32[job.code];
      last_q_valid = 1'b1;
    end
    jobs_by_tag[tag].recorded    = 1'b1;
    jobs_by_tag[tag].record_edge = longint'(cycle);

    // A later job may take the same slot and sequence number
    frame_done.delete(job.tuser);
  endfunction

  function automatic void cover_frame_end(input logic [7:0] tuser);
    frame_done[tuser] = cycle;
    frame_ended       = 1'b1;
    if (last_in_valid && last_in_encode != tuser[3]) cover_events[COVER_SHARED_INPUT]++;
    last_in_encode = tuser[3];
    last_in_valid  = 1'b1;
  endfunction

  // ===========================================================================
  // Process loads
  // ===========================================================================

  int loads_seen[logic [31:0]];
  int loads_beside[logic [31:0]];

  // A slot holds one live job, so the job loaded from process s is the one
  // of slot s whose frame has ended and whose record is not yet written
  function automatic void note_load(input logic [3:0] slot, input bit ctx, input bit beside);
    job_t job;
    foreach (jobs_by_tag[tag]) begin
      job = jobs_by_tag[tag];
      if (job.tuser[3:0] != slot || job.encode || job.recorded) continue;
      if (!frame_done.exists(job.tuser)) continue;
      if (!loads_seen.exists(tag)) begin
        loads_seen[tag]   = 0;
        loads_beside[tag] = 0;
      end
      loads_seen[tag]++;
      if (beside) loads_beside[tag]++;
      info($sformatf(
           "tag %0h loaded from process %0d into context %0d%s",
           tag,
           slot,
           ctx,
           beside ? " while the other context decodes" : ""
           ));
    end
  endfunction

  // ===========================================================================
  // Decode starts
  // ===========================================================================

  typedef struct {
    logic [31:0]     tag;
    bit              known;
    bit              ctx;
    longint unsigned start;
    longint unsigned done;
    longint unsigned frame_end;
  } decode_t;

  // Decodes in the order the scheduler accepted them, done 0 while in progress
  decode_t decodes[$];

  function automatic void note_decode(input logic [3:0] slot, input bit ctx);
    decode_t entry;
    entry.known = 1'b0;
    entry.ctx   = ctx;
    entry.start = cycle;
    entry.done  = 0;
    foreach (jobs_by_tag[tag]) begin
      if (jobs_by_tag[tag].tuser[3:0] != slot || jobs_by_tag[tag].encode) continue;
      if (jobs_by_tag[tag].recorded || !frame_done.exists(jobs_by_tag[tag].tuser)) continue;
      entry.tag       = tag;
      entry.known     = 1'b1;
      entry.frame_end = frame_done[jobs_by_tag[tag].tuser];
    end
    decodes.push_back(entry);
  endfunction

  function automatic void note_decode_done(input bit ctx);
    for (int i = decodes.size() - 1; i >= 0; i--) begin
      if (decodes[i].ctx == ctx && decodes[i].done == 0) begin
        decodes[i].done = cycle;
        return;
      end
    end
  endfunction

  function automatic int find_decode(input logic [31:0] tag);
    foreach (decodes[i]) begin
      if (decodes[i].known && decodes[i].tag == tag) return i;
    end
    return -1;
  endfunction

  // ===========================================================================
  // Completion order
  // ===========================================================================

  // A packet ends at the edge that takes its last beat, but an error is found
  // some cycles after the port event that shows it. The specification gives
  // no such latency, so two completions of which one is an error are ordered
  // only when more than ORDER_MARGIN edges lie between them.
  localparam int ORDER_MARGIN = 8;

  // Allowance for the frame timer's start after the descriptor's entry, and
  // for the head answer of a dropped frame
  localparam int TIMER_SLACK = 4;

  localparam int DONE_DECODE = 0;
  localparam int DONE_ENCODE = 1;
  localparam int DONE_ERROR = 2;
  localparam string DONE_NAMES[3] = '{"decode", "encode", "error"};

  // Frames as the block delimits them, by TLAST, each entered when its
  // first beat is offered, with the edge that takes each beat and the first
  // edge that samples it valid. A frame reaches the stream head at an edge
  // from head_lo to head_hi. That edge samples its first beat valid, it
  // comes after the edge that takes the last beat of the frame before and
  // not before the fifth edge after a reset, and the intake has ended the
  // frame before by FRAME_END_LIMIT edges after that last beat. First is
  // the index of the first beat in beat_edges, -1 until it is taken.
  typedef struct {
    logic [7:0] tuser;
    longint     offer;
    longint     head_lo;
    longint     head_hi;
    int         first;
    int         beats;
    bit         ended;
  } port_frame_t;

  port_frame_t port_frames[$];
  longint unsigned beat_edges[$];
  longint unsigned beat_offers[$];
  bit port_in_frame = 1'b0;

  // Longer than the intake takes to end any frame after its last beat
  localparam int FRAME_END_LIMIT = 256;

  // Edge that took the last beat with TLAST since the reset, -1 for none,
  // and the fifth edge after the reset
  longint last_tlast_edge = -1;
  longint stream_open_edge = 0;

  // Head answers and fills seen at the port
  int heads_taken = 0;
  int heads_early = 0;
  int fill_checked = 0;
  int fill_held = 0;
  int fill_early = 0;
  int no_job_checked = 0;

  // Frame timer of each live job, counted from the edge after its read data
  // beat over the edges at which no frame may wait at the head. The shortest
  // timeout is the least non-zero FRAME_TIMEOUT in force from 8 edges before
  // the read data beat on, 0 for none.
  typedef struct {
    longint unsigned data_edge;
    longint unsigned timeout;
    longint unsigned running;
    longint          expired;
    longint unsigned shortest;
  } timer_t;

  timer_t timers[logic [31:0]];

  // Edges at which the completion ring was full, as intervals
  longint unsigned full_from[$];
  longint unsigned full_until[$];
  bit ring_full = 1'b0;

  typedef struct {
    logic [31:0] tag;
    int          kind;
    logic [7:0]  status;
    longint      lo;
    longint      hi;
    longint      record;
    bit          held;
    string       how;
  } done_t;

  done_t done_log[$];
  int held_count = 0;
  int placed_count = 0;
  int behind_count[3] = '{0, 0, 0};

  // Frames of invalid or preempted jobs whose record is written while the
  // frame may still wait at the stream head, with the edges since then on
  // which the stream was held
  typedef struct {
    logic [31:0] tag;
    logic [7:0]  status;
    int          frame;
    longint      record;
    int          held;
  } head_left_t;

  head_left_t head_left[$];
  int head_checked = 0;

  // Edges on which a frame may wait at the head after the record of its
  // job, before the frame counts as left there
  localparam int HEAD_GRACE = 8;

  // head_wait_after requests
  logic [31:0] after_wait_tag[$];
  logic [31:0] after_wait_job[$];
  int after_wait_cycles[$];

  // Called at the edge that ends a reset
  function automatic void order_reset();
    port_frames.delete();
    beat_edges.delete();
    beat_offers.delete();
    port_in_frame    = 1'b0;
    last_tlast_edge  = -1;
    stream_open_edge = longint'(cycle) + 5;
    timers.delete();
    full_from.delete();
    full_until.delete();
    ring_full = 1'b0;
    done_log.delete();
    head_left.delete();
  endfunction

  // Called by the source at the edge that drives the first beat of a frame,
  // so the block samples it valid from the next edge on
  function automatic void note_head_offer(input logic [7:0] tuser);
    port_frame_t entry;
    longint      valid;
    valid         = longint'(cycle) + 1;
    entry.tuser   = tuser;
    entry.offer   = valid;
    entry.head_lo = valid > stream_open_edge ? valid : stream_open_edge;
    entry.head_hi = entry.head_lo;
    if (last_tlast_edge >= 0 && last_tlast_edge + 1 > entry.head_lo) begin
      entry.head_lo = last_tlast_edge + 1;
    end
    if (last_tlast_edge >= 0 && last_tlast_edge + 1 + FRAME_END_LIMIT > entry.head_hi) begin
      entry.head_hi = last_tlast_edge + 1 + FRAME_END_LIMIT;
    end
    entry.first = -1;
    entry.beats = 0;
    entry.ended = 1'b0;
    port_frames.push_back(entry);
  endfunction

  // Offered is the first edge that sampled the beat valid
  function automatic void note_port_beat(input logic [7:0] tuser, input logic tlast,
                                         input longint unsigned offered);
    int last;
    last = port_frames.size() - 1;
    if (!port_in_frame && (last < 0 || port_frames[last].first >= 0 ||
                           port_frames[last].tuser != tuser)) begin
      fail($sformatf("testbench: first beat of frame %02h taken without its offer", tuser));
      note_head_offer(tuser);
      last = port_frames.size() - 1;
    end
    if (!port_in_frame) port_frames[last].first = beat_edges.size();
    beat_edges.push_back(cycle);
    beat_offers.push_back(offered);
    port_frames[last].beats++;
    port_frames[last].ended = tlast;
    port_in_frame           = !tlast;
    if (tlast) last_tlast_edge = longint'(cycle);
    if (port_frames[last].beats == 1) check_head_answer(last);
  endfunction

  // The block answers a frame in the cycle after the edge at which it
  // reaches the stream head at the earliest, and takes no beat of it before
  // the answer
  function automatic void check_head_answer(input int frame);
    heads_taken++;
    if (longint'(cycle) > port_frames[frame].head_lo) begin
      check_no_job_drop(frame);
      return;
    end
    heads_early++;
    if (heads_early == 1) begin
      fail($sformatf(
           "first beat of frame %02h taken at edge %0d, valid from edge %0d, so the block took it before it could answer the frame at the stream head (edge %0d at the earliest)",
           port_frames[frame].tuser,
           cycle,
           port_frames[frame].offer,
           port_frames[frame].head_lo
           ));
    end
  endfunction

  // Latest edge at which the frame can have reached the stream head, before
  // the answer that let its first beat be taken
  function automatic longint head_latest(input int frame);
    longint latest;
    latest = port_frames[frame].head_hi;
    if (port_frames[frame].first >= 0 && beat_edge(frame, 1) - 1 < latest) begin
      latest = beat_edge(frame, 1) - 1;
    end
    return latest > port_frames[frame].head_lo ? latest : port_frames[frame].head_lo;
  endfunction

  // A frame may wait at the stream head from the first edge that samples its
  // first beat valid up to the edge that takes that beat. The frame timers
  // stop only while a frame waits there. A frame of one beat can end at the
  // edge at which the next is offered, so the two last frames are looked at.
  function automatic bit head_may_wait(input longint edge_no);
    for (int i = port_frames.size() - 1; i >= 0 && i >= port_frames.size() - 2; i--) begin
      if (port_frames[i].offer <= edge_no && (port_frames[i].first < 0 || edge_no <= beat_edge(
          i, 1
        ))) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Least non-zero FRAME_TIMEOUT in force at some edge from one edge to
  // another, 0 for none
  function automatic longint least_timeout(input longint from, input longint to);
    longint least;
    least = 0;
    foreach (timeout_values[i]) begin
      if (longint'(timeout_edges[i]) > to) break;
      if (i + 1 < timeout_edges.size() && longint'(timeout_edges[i+1]) <= from) continue;
      least = longint'(shorter_timeout(least, timeout_values[i]));
    end
    return least;
  endfunction

  // A frame whose slot holds no job while it waits is a frame for no job,
  // dropped FRAME_TIMEOUT + 1 edges after it reaches the stream head. That
  // edge begins the cycle of the answer, so the first beat is taken at the
  // edge after it at the earliest. A write of a shorter timeout ends the wait
  // at once, allowed 8 edges from its write.
  function automatic void check_no_job_drop(input int frame);
    longint taken;
    longint least;
    longint last;
    longint lo;
    longint hi;
    taken = longint'(cycle);
    foreach (jobs_by_tag[tag]) begin
      if (jobs_by_tag[tag].tuser[3:0] != port_frames[frame].tuser[3:0]) continue;
      if (!entry_data_cycle.exists(tag)) continue;
      if (longint'(entry_data_cycle[tag]) + 5 < stream_open_edge) continue;
      if (longint'(entry_data_cycle[tag]) > taken) continue;
      if (jobs_by_tag[tag].recorded && jobs_by_tag[tag].record_edge < port_frames[frame].head_lo) begin
        continue;
      end
      return;
    end
    least = least_timeout(port_frames[frame].head_lo - 8, taken);
    last  = longint'(timeout_values[timeout_values.size()-1]);
    if (least == 0 || last == 0) return;
    lo = port_frames[frame].head_lo + least + 2;
    hi = port_frames[frame].head_hi + last + 1;
    if (longint'(timeout_edges[timeout_edges.size()-1]) + 8 > hi) begin
      hi = longint'(timeout_edges[timeout_edges.size()-1]) + 8;
    end
    hi = hi + 1 + TIMER_SLACK;
    no_job_checked++;
    if (taken < lo || taken > hi) begin
      fail($sformatf(
           "frame %02h for no job at the stream head from edge %0d to %0d, first beat taken at edge %0d, expected from %0d to %0d for a frame timeout of %0d to %0d",
           port_frames[frame].tuser,
           port_frames[frame].head_lo,
           port_frames[frame].head_hi,
           taken,
           lo,
           hi,
           least,
           last
           ));
    end
  endfunction

  function automatic longint unsigned shorter_timeout(input longint unsigned shortest,
                                                      input logic [31:0] timeout);
    if (timeout == 0) return shortest;
    if (shortest == 0 || longint'(timeout) < shortest) return longint'(timeout);
    return shortest;
  endfunction

  function automatic void start_timer(input logic [31:0] tag);
    timer_t timer;
    timer.data_edge = cycle;
    timer.timeout   = longint'(frame_timeout);
    timer.running   = 0;
    timer.expired   = -1;
    timer.shortest  = shorter_timeout(0, frame_timeout);
    if (timeout_written + 8 >= cycle) begin
      timer.shortest = shorter_timeout(timer.shortest, timeout_before);
    end
    timers[tag] = timer;
  endfunction

  // Every edge: the frame timers and the state of the completion ring
  function automatic void note_order_edge();
    bit full;
    foreach (timers[tag]) begin
      timers[tag].shortest = shorter_timeout(timers[tag].shortest, frame_timeout);
      if (timers[tag].data_edge >= cycle) continue;
      if (!head_may_wait(longint'(cycle))) timers[tag].running++;
      if (timers[tag].expired < 0 && timers[tag].timeout != 0 &&
          timers[tag].running >= timers[tag].timeout) begin
        timers[tag].expired = longint'(cycle);
      end
    end
    full = ring_size[3] < 16'd2 || next_index(3, ring_tail[3]) == ring_head[3];
    if (full && !ring_full) begin
      full_from.push_back(cycle);
      full_until.push_back('1);
    end
    if (!full && ring_full) full_until[full_until.size()-1] = cycle - 1;
    ring_full = full;
  endfunction

  function automatic bit ring_full_at(input longint edge_no);
    for (int i = full_from.size() - 1; i >= 0; i--) begin
      if (longint'(full_from[i]) <= edge_no) return longint'(full_until[i]) >= edge_no;
    end
    return 1'b0;
  endfunction

  function automatic int frame_beats_expected(input job_t job);
    int z;
    int k;
    if (!job.encode) return job.hdr[0] ? (int'(job.e) + 1) / 2 : (int'(job.e) + 15) / 16;
    z = int'(job.hdr[15:8]);
    k = (int'(job.hdr[21:16]) - int'(job.hdr[26:24])) * z - int'(job.s);
    if (k <= 0) return 0;
    return (k * (job.hdr[0] ? 5 : 2) + 511) / 512;
  endfunction

  // The job's frame is the first with its TUSER whose first beat was not
  // taken by its read data beat, because no beat is taken before the block
  // answers the frame, every frame answered while the job awaits one goes to
  // the job, and a later frame waits at the head until the record. The frame
  // may still wait there, with no beat taken.
  function automatic int job_frame(input job_t job, input longint data);
    foreach (port_frames[i]) begin
      if (port_frames[i].tuser != job.tuser) continue;
      if (port_frames[i].first < 0 || beat_edge(i, 1) > data) return i;
    end
    return -1;
  endfunction

  function automatic longint beat_edge(input int frame, input int beat);
    return longint'(beat_edges[port_frames[frame].first+beat-1]);
  endfunction

  function automatic longint beat_offer(input int frame, input int beat);
    return longint'(beat_offers[port_frames[frame].first+beat-1]);
  endfunction

  // A short frame shows its error at its TLAST, a long one at beat n, the
  // last one expected without TLAST, or at beat n + 1 at the latest. A
  // frame of one beat is left out, because the first beat of an encode
  // frame reaches the encoder some cycles after the port takes it.
  function automatic void length_edges(input job_t job, input longint data, inout longint lo,
                                       inout longint hi, inout string how);
    int frame;
    int expected;
    int beats;
    frame    = job_frame(job, data);
    expected = frame_beats_expected(job);
    if (frame < 0 || expected <= 0) return;
    beats = port_frames[frame].beats;
    if (beats > expected) begin
      if (beat_edge(frame, expected) > lo) lo = beat_edge(frame, expected);
      hi  = beat_edge(frame, expected + 1);
      how = $sformatf("beat %0d of a frame of %0d expected", expected + 1, expected);
    end else if (port_frames[frame].ended && beats >= 2 && beats < expected) begin
      lo  = beat_edge(frame, beats);
      hi  = lo;
      how = $sformatf("TLAST on beat %0d of %0d expected", beats, expected);
    end
  endfunction

  // Every edge with the stream offered and not taken: a frame still waiting
  // at the head after the record of its dropping job was left there
  function automatic void note_stream_held();
    for (int i = head_left.size() - 1; i >= 0; i--) begin
      if (head_left_passed(head_left[i].frame)) begin
        head_left.delete(i);
        continue;
      end
      head_left[i].held++;
      if (head_left[i].held > HEAD_GRACE) begin
        fail($sformatf(
             "frame of tag %0h (TUSER %02h, at the stream head from edge %0d) still waits there after the job's record of status %0d at edge %0d, so it was not dropped as the job's",
             head_left[i].tag,
             port_frames[head_left[i].frame].tuser,
             port_frames[head_left[i].frame].head_lo,
             head_left[i].status,
             head_left[i].record
             ));
        head_left.delete(i);
      end
    end
  endfunction

  // A frame has left the head once its first beat is taken
  function automatic bit head_left_passed(input int frame);
    return port_frames[frame].first >= 0;
  endfunction

  // Called at the record write. From the edge at which the job's frame
  // reaches the stream head the job's timer stops until the frame is
  // answered, so a job whose timer could not yet run out by then does not
  // end FRAME_MISSING, and an invalid or preempted job leaves no frame at
  // the head.
  function automatic void check_head_frame(input logic [31:0] tag, input job_t job,
                                           input longint data, input logic [7:0] status);
    int     frame;
    longint head;
    longint count;
    if (!(status inside {8'd2, 8'd4, 8'd5})) return;
    if (!timers.exists(tag) || !entry_held.exists(tag) || entry_held[tag] != "") return;
    frame = job_frame(job, data);
    if (frame < 0) return;
    if (port_frames[frame].head_lo >= longint'(cycle)) return;
    head = head_latest(frame);
    if (head < data + 4) head = data + 4;
    count = head - data - 4;
    if (status != 8'd5 && timers[tag].shortest != 0 &&
        count + TIMER_SLACK >= longint'(timers[tag].shortest)) begin
      return;
    end
    head_checked++;
    if (status == 8'd4) begin
      fail($sformatf(
           "record of tag %0h FRAME_MISSING, but its frame (TUSER %02h) was at the stream head by edge %0d, %0d edges after its read data beat, with a frame timeout of %0d at the least",
           tag,
           job.tuser,
           head_latest(
             frame
           ),
           head_latest(
             frame
           ) - data,
           timers[tag].shortest
           ));
    end else if (!head_left_passed(frame)) begin
      head_left.push_back('{tag: tag, status: status, frame: frame, record: longint'(cycle),
                          held: 0});
    end
  endfunction

  // The job's frame reached the stream head before the read data beat of job
  // after, and its first beat was taken at least n edges after that beat
  function automatic void check_after_wait(input logic [31:0] tag, input logic [31:0] after,
                                           input int n);
    int     frame;
    bit     known;
    longint start;
    longint head;
    longint first;
    known = jobs_by_tag.exists(tag) && entry_data_cycle.exists(tag);
    if (!known || !entry_data_cycle.exists(after)) begin
      fail($sformatf("head_wait_after: no descriptors read for tags %0h and %0h", tag, after));
      return;
    end
    frame = job_frame(jobs_by_tag[tag], longint'(entry_data_cycle[tag]));
    start = longint'(entry_data_cycle[after]);
    if (frame < 0 || port_frames[frame].first < 0) begin
      fail($sformatf("head_wait_after: no frame answered for tag %0h", tag));
      return;
    end
    head  = head_latest(frame);
    first = beat_edge(frame, 1);
    info($sformatf(
         "tag %0h frame at the stream head by edge %0d, first beat taken at %0d, read data beat of tag %0h at %0d",
         tag,
         head,
         first,
         after,
         start
         ));
    if (head >= start || first < start + longint'(n)) begin
      fail($sformatf(
           "head_wait_after: frame of tag %0h waited at the stream head %0d edges after the read data beat of tag %0h, expected at least %0d",
           tag,
           head >= start ? 0 : first - start,
           after,
           n
           ));
    end
  endfunction

  // The last beat by E of an accepted decode frame waits until the fill is
  // written. The job queue answers the frame at the earliest in the cycle
  // after the later of the edge at which the frame reaches the stream head
  // and the third edge after the descriptor's entry, and the fill of
  // N - E' positions, with E' = min(E, L), takes at least ceil((N - E') / r)
  // cycles from there. A beat offered before that edge was held.
  function automatic void check_fill_hold(input logic [31:0] tag, input job_t job,
                                          input longint data);
    int     frame;
    int     per_beat;
    int     last_beat;
    longint length;
    longint carried;
    longint fill;
    longint start;
    longint earliest;
    longint taken;
    if (job.encode || !entry_data_cycle.exists(tag)) return;
    frame = job_frame(job, data);
    if (frame < 0 || port_frames[frame].first < 0) return;
    // V symbols a beat, and as many fill positions a cycle
    per_beat  = job.hdr[0] ? 2 : 16;
    last_beat = (int'(job.e) + per_beat - 1) / per_beat;
    if (port_frames[frame].beats < last_beat) return;
    length  = longint'(job.hdr[21:16]) * longint'(job.hdr[15:8]);
    carried = length - longint'(job.s) - longint'(job.p);
    if (longint'(job.e) < carried) carried = longint'(job.e);
    fill     = length - carried;
    start    = port_frames[frame].head_lo > data + 4 ? port_frames[frame].head_lo : data + 4;
    earliest = start + (fill + per_beat - 1) / per_beat;
    taken    = beat_edge(frame, last_beat);
    fill_checked++;
    if (beat_offer(frame, last_beat) < earliest) fill_held++;
    if (taken >= earliest) return;
    fill_early++;
    if (fill_early == 1) begin
      fail($sformatf(
           "beat %0d of the frame of tag %0h (TUSER %02h), the last by E = %0d, taken at edge %0d, before the fill of %0d positions could be written from edge %0d (edge %0d at the earliest)",
           last_beat,
           tag,
           job.tuser,
           job.e,
           taken,
           fill,
           start,
           earliest
           ));
    end
  endfunction

  // Entry at the edge after the read data beat, when nothing held it
  function automatic void timer_edges(input logic [31:0] tag, input longint data, inout longint lo,
                                      inout longint hi, inout string how);
    if (!timers.exists(tag) || timers[tag].timeout == 0) return;
    if (longint'(timeout_written) + 8 >= data) return;
    lo = data + longint'(timers[tag].timeout);
    if (timers[tag].expired >= 0 && entry_held.exists(tag) && entry_held[tag] == "") begin
      hi  = timers[tag].expired + TIMER_SLACK;
      how = $sformatf("frame timeout of %0d cycles", timers[tag].timeout);
    end
  endfunction

  // An invalid job completes when the head answer drops its frame, at the
  // third edge after its entry at the earliest, or at its frame timeout
  function automatic void invalid_edges(input logic [31:0] tag, input job_t job, input longint data,
                                        inout longint lo, inout longint hi, inout string how);
    int     frame;
    longint answer;
    longint timer_lo;
    timer_lo = lo;
    timer_edges(tag, data, timer_lo, hi, how);
    frame = job_frame(job, data);
    if (frame < 0 || port_frames[frame].first < 0) return;
    if (!entry_held.exists(tag) || entry_held[tag] != "") return;
    answer = beat_edge(frame, 1) > data + 3 ? beat_edge(frame, 1) : data + 3;
    if (answer + 1 + TIMER_SLACK < hi) begin
      hi  = answer + 1 + TIMER_SLACK;
      how = "head answer that drops its frame";
    end
  endfunction

  function automatic string done_text(input done_t done);
    if (done.kind != DONE_ERROR) begin
      return $sformatf("%s job %0h (last output beat at edge %0d)", DONE_NAMES[done.kind], done.tag,
                       done.hi);
    end
    if (done.lo == done.hi) begin
      return
        $sformatf("job %0h status %0d (%s at edge %0d)", done.tag, done.status, done.how, done.lo);
    end
    return $sformatf(
      "job %0h status %0d (%s, edges %0d to %0d)", done.tag, done.status, done.how, done.lo, done.hi
    );
  endfunction

  // Called at the record write. The record must come after those of every
  // completion that lies clearly before its own.
  function automatic void note_completion(input int index, input logic [31:0] tag,
                                          input logic [7:0] status);
    done_t  done;
    job_t   job;
    longint data;
    bit     known;
    int     margin;
    known       = jobs_by_tag.exists(tag);
    data        = entry_data_cycle.exists(tag) ? longint'(entry_data_cycle[tag]) : 0;
    done.tag    = tag;
    done.status = status;
    done.record = longint'(cycle);
    if (known) job = jobs_by_tag[tag];
    if (exps[index].nbeats > 0 && exps[index].pkt_seen) begin
      done.kind = known && job.encode ? DONE_ENCODE : DONE_DECODE;
      done.lo   = longint'(exps[index].pkt_cycle);
      done.hi   = done.lo;
      done.how  = "last output beat";
      if (known && decoded_status(status)) check_fill_hold(tag, job, data);
    end else begin
      done.kind = DONE_ERROR;
      done.lo   = data + 1;
      done.hi   = done.record;
      done.how  = "after its read data beat";
      if (known && status == 8'd3) begin
        length_edges(job, data, done.lo, done.hi, done.how);
        check_fill_hold(tag, job, data);
      end
      if (status == 8'd4) timer_edges(tag, data, done.lo, done.hi, done.how);
      if (known && status == 8'd2) invalid_edges(tag, job, data, done.lo, done.hi, done.how);
      if (known) check_head_frame(tag, job, data, status);
      if (done.hi < done.record) placed_count++;
    end
    timers.delete(tag);

    foreach (done_log[i]) begin
      margin = (done.kind != DONE_ERROR && done_log[i].kind != DONE_ERROR) ? 0 : ORDER_MARGIN;
      if (done.hi + margin < done_log[i].lo) begin
        fail($sformatf(
             "record of %s written at edge %0d, after the record of %s written at edge %0d",
             done_text(
               done
             ),
             done.record,
             done_text(
               done_log[i]
             ),
             done_log[i].record
             ));
        break;
      end
    end

    // Held while the ring was full, behind an earlier decode still waiting
    done.held = ring_full_at(done.hi);
    if (done.held) begin
      held_count++;
      foreach (done_log[i]) begin
        margin = done.kind != DONE_ERROR ? 0 : ORDER_MARGIN;
        if (done_log[i].kind == DONE_DECODE && done_log[i].hi + margin < done.lo &&
            done_log[i].record > done.hi) begin
          behind_count[done.kind]++;
          break;
        end
      end
    end
    done_log.push_back(done);
  endfunction

  // ===========================================================================
  // Completion record check
  // ===========================================================================

  function automatic void check_record(input logic [31:0] addr, input logic [127:0] rec);
    logic  [31:0] tag;
    logic  [ 7:0] status;
    logic  [ 3:0] slot;
    logic  [ 3:0] seq;
    logic  [ 4:0] iters;
    logic         unsat;
    logic         harq_reset;
    logic  [ 1:0] rule;
    logic  [ 9:0] u_last;
    logic  [31:0] latency;
    int           index;
    int           errors_before;
    string        where;

    tag        = rec[31:0];
    status     = rec[39:32];
    slot       = rec[43:40];
    seq        = rec[47:44];
    iters      = rec[52:48];
    unsat      = rec[53];
    harq_reset = rec[54];
    rule       = rec[57:56];
    latency    = rec[95:64];
    u_last     = rec[105:96];
    records_seen++;
    errors_before = errors;
    where         = $sformatf("record %0d at %08h tag %0h", records_seen, addr, tag);
    $display(
      "INFO cycle %0d: %s status %0d iters %0d unsat %0d rule %0d u_last %0d slot %0d seq %0d latency %0d",
      cycle, where, status, iters, unsat, rule, u_last, slot, seq, latency);

    if ($isunknown(rec)) fail($sformatf("%s has unknown bits %032h", where, rec));
    if (rec[55] != '0 || rec[63:58] != '0 || rec[127:106] != '0) begin
      fail($sformatf("%s reserved bits not zero %032h", where, rec));
    end

    cover_record(tag, status, rule);

    index = -1;
    for (int i = 0; i < exps.size(); i++) begin
      if (!exps[i].rec_seen) begin
        if (exps[i].tag == tag) begin
          index = i;
          break;
        end
        if (in_order) begin
          fail($sformatf("%s out of order, expected tag %0h next", where, exps[i].tag));
          break;
        end
      end
    end
    if (index < 0) begin
      fail($sformatf("%s unexpected (no outstanding expectation)", where));
      return;
    end

    last_record_tuser       = {seq, slot};
    exps[index].rec_seen    = 1'b1;
    exps[index].rec_latency = longint'(latency);
    exps[index].rec_cycle   = longint'(cycle);
    note_completion(index, tag, status);
    if (status != exps[index].status) begin
      fail($sformatf("%s status %0d, expected %0d", where, status, exps[index].status));
    end
    if (iters != exps[index].iters) begin
      fail($sformatf("%s iters %0d, expected %0d", where, iters, exps[index].iters));
    end
    if (unsat != exps[index].unsat) begin
      fail($sformatf("%s unsat %0d, expected %0d", where, unsat, exps[index].unsat));
    end
    if (harq_reset != exps[index].harq_reset) begin
      fail($sformatf("%s harq_reset %0d, expected %0d", where, harq_reset, exps[index].harq_reset));
    end
    if (rule != exps[index].rule) begin
      fail($sformatf("%s rule %0d, expected %0d", where, rule, exps[index].rule));
    end
    if (u_last != exps[index].u_last) begin
      fail($sformatf("%s u_last %0d, expected %0d", where, u_last, exps[index].u_last));
    end
    if (slot != exps[index].slot || seq != exps[index].seq) begin
      fail($sformatf(
           "%s slot %0d seq %0d, expected slot %0d seq %0d",
           where,
           slot,
           seq,
           exps[index].slot,
           exps[index].seq
           ));
    end
    if (exps[index].nbeats > 0 && !exps[index].pkt_seen) begin
      fail($sformatf("%s written before its output packet ended", where));
    end
    if (exps[index].nbeats == 0 && latency != 0) begin
      fail($sformatf("%s latency %0d for a job without output", where, latency));
    end
    if (exps[index].nbeats > 0 && exps[index].pkt_seen) check_record_latency(where, index, latency);

    // Outcomes the model saw count only for a record that matches it
    if (errors == errors_before) begin
      for (int i = 0; i < ET_EVENTS; i++) begin
        if (exps[index].et_events[i]) cover_events[ET_EVENT_COVER[i]]++;
      end
    end
  endfunction

  // The port count runs from the edge that takes the last input beat to the
  // edge that takes the last output beat. The block marks the end one cycle
  // after that edge, so the field is one more, up to its limit.
  function automatic void check_record_latency(input string where, input int index,
                                               input logic [31:0] latency);
    longint expected;
    if (exps[index].latency < 0) begin
      fail($sformatf(
           "%s latency %0d, no last input beat of its TUSER before its packet", where, latency));
      return;
    end
    expected = exps[index].latency + 1;
    if (expected > longint'(32'hFFFF_FFFF)) expected = longint'(32'hFFFF_FFFF);
    if (longint'(latency) != expected) begin
      fail($sformatf(
           "%s latency %0d, expected %0d (last input beat at cycle %0d, last output beat at %0d, beat held %0d cycles before and %0d after it was taken)",
           where,
           latency,
           expected,
           exps[index].pkt_cycle - longint'(exps[index].latency),
           exps[index].pkt_cycle,
           exps[index].held_before,
           exps[index].held_after
           ));
    end
  endfunction

  // ===========================================================================
  // Output packet check
  // ===========================================================================

  function automatic void check_packet(input logic [7:0] tuser, input longint unsigned first_cycle,
                                       input logic [255:0] beats[$]);
    int    index;
    int    frame;
    string where;

    packets_seen++;
    where = $sformatf(
      "packet %0d tuser %02h (slot %0d seq %0d) of %0d beats",
      packets_seen,
      tuser,
      tuser[3:0],
      tuser[7:4],
      beats.size()
    );
    index = -1;
    for (int i = 0; i < exps.size(); i++) begin
      if (exps[i].nbeats > 0 && !exps[i].pkt_seen && {exps[i].seq, exps[i].slot} == tuser) begin
        index = i;
        break;
      end
    end
    if (index < 0) begin
      fail($sformatf("%s unexpected", where));
      return;
    end

    if (packets_seen > 1 && last_out_encode != tuser[3]) cover_events[COVER_SHARED_OUTPUT]++;
    last_out_encode            = tuser[3];

    exps[index].pkt_seen       = 1'b1;
    exps[index].pkt_cycle      = cycle;
    exps[index].pkt_index      = packets_seen;
    exps[index].pkt_sink_low   = sink_low_cycle;
    exps[index].latency        = -1;
    exps[index].in_offer_cycle = -1;
    exps[index].in_head        = -1;
    exps[index].in_cycle       = -1;

    // The job's frame is the last of its TUSER to end before the packet
    // starts. Earlier ones were dropped or belong to jobs without output.
    frame                      = -1;
    foreach (frame_ends[i]) begin
      if (frame_ends[i].tuser == tuser && frame_ends[i].cycle < first_cycle) frame = i;
    end
    if (frame >= 0) begin
      exps[index].latency        = longint'(cycle - frame_ends[frame].cycle);
      exps[index].held_before    = frame_ends[frame].held_before;
      exps[index].held_after     = frame_ends[frame].held_after;
      exps[index].in_offer_cycle = longint'(frame_ends[frame].offer_cycle);
      exps[index].in_head        = frame_ends[frame].head_cycle;
      exps[index].in_cycle       = longint'(frame_ends[frame].start_cycle);
      exps[index].in_gaps        = frame_ends[frame].gaps;
      for (int i = frame; i >= 0; i--) begin
        if (frame_ends[i].tuser == tuser) frame_ends.delete(i);
      end
    end
    info($sformatf("%s for tag %0h", where, exps[index].tag));

    if (beats.size() != exps[index].nbeats) begin
      fail($sformatf(
           "%s for tag %0h, expected %0d beats", where, exps[index].tag, exps[index].nbeats));
    end
    for (int i = 0; i < beats.size() && i < exps[index].nbeats; i++) begin
      if (beats[i] !== exp_beats[exps[index].first_beat+i]) begin
        fail($sformatf(
             "%s for tag %0h beat %0d: %064h, expected %064h",
             where,
             exps[index].tag,
             i,
             beats[i],
             exp_beats[exps[index].first_beat+i]
             ));
        break;
      end
    end
  endfunction

  // ===========================================================================
  // Completion records between their write and its response
  // ===========================================================================

  typedef struct packed {
    logic [31:0]  addr;
    logic [127:0] data;
  } record_t;

  record_t records_pending[$];
  int records_answered = 0;
  longint unsigned last_answer_edge = 0;

  // The probe picks the edge at which the memory answers one record, so that
  // a register read lands on the edge where that record first shows.
  int b_presented = 0;
  int b_release_record = 0;
  longint unsigned b_release_edge = 0;

  // A descriptor read armed to fail is answered the same way, at an edge
  // the probe picks
  bit read_err_waiting = 1'b0;
  bit read_err_due = 1'b0;
  bit r_release_set = 1'b0;
  longint unsigned r_release_edge = 0;
  int read_errors_answered = 0;
  longint unsigned last_read_error_edge = 0;

  // Descriptor reads not yet answered, oldest first, so that the data of a
  // withdrawn descriptor makes no job live
  logic [31:0] reads_open[$];

  // The next failing record response goes out with a read data beat, so
  // that both are taken at the edge of the halt
  bit halt_with_read = 1'b0;
  longint unsigned halt_with_read_since = 0;

  int cpl_reads_checked = 0;
  int cpl_edge_reads = 0;

  // The record after a failed write takes the failed entry, because the
  // failed record leaves the tail where it was.
  function automatic void record_failed(input logic [31:0] addr);
    if (records_pending.size() > 0) record_addr_lost = 1'b1;
    else ring_tail[3] = 16'((addr - ring_base[3]) >> 4);
  endfunction

  // ===========================================================================
  // Memory model requests
  // ===========================================================================

  logic [127:0] memory[logic [27:0]];

  // Error responses armed by address, each used by one access
  logic [27:0] err_line[$];
  logic [1:0] err_resp[$];
  int mem_reads = 0;
  int desc_fetched = 0;
  int mem_writes = 0;

  function automatic bit error_armed(input logic [31:0] addr);
    foreach (err_line[i]) begin
      if (err_line[i] == addr[31:4]) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic logic [1:0] take_error(input logic [31:0] addr);
    logic [1:0] resp;
    for (int i = 0; i < err_line.size(); i++) begin
      if (err_line[i] == addr[31:4]) begin
        resp = err_resp[i];
        err_line.delete(i);
        err_resp.delete(i);
        return resp;
      end
    end
    return 2'b00;
  endfunction

endpackage
