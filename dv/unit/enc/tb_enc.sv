// =============================================================================
// tb_enc.sv : encoder and code table testbench against model cases
// =============================================================================

module tb_enc;
  import erw_pkg::*;

  localparam int MaxBlocks = MAX_ROWS * MAX_COLS;
  localparam int MaxIn = 16;
  localparam int MaxOut = 64;
  localparam int Watchdog = 200000;
  localparam int ResetStages = 1;

  // Case kinds and output readiness, as written by gen_vectors.py
  localparam int KindEncode = 0;
  localparam int KindEarly = 1;
  localparam int KindLate = 2;
  localparam int KindRefused = 3;
  localparam int KindRowsOnly = 4;
  localparam int ReadyAlways = 0;
  localparam int ReadyRandom = 1;

  // ===========================================================================
  // Clock, reset and design under test
  // ===========================================================================

  logic clk_i;
  // verilator lint_off SYNCASYNCNET
  logic rst_ni;
  logic enc_rst_n;
  // verilator lint_on SYNCASYNCNET
  logic enc_reset;

  // The encoder can be reset on its own, so the code table keeps its entries
  assign enc_rst_n = rst_ni && !enc_reset;

  initial begin
    clk_i = 1'b0;
    forever #5 clk_i = ~clk_i;
  end

  logic                       ct_req_valid;
  logic                       ct_req_ready;
  ct_req_t                    ct_req;
  logic                       ct_rsp_valid;
  ct_rsp_t                    ct_rsp;
  logic                       ct_refused;
  logic      [ NUM_CODES-1:0] ct_valid;
  code_hdr_t [ NUM_CODES-1:0] ct_hdr;
  logic      [ NUM_CODES-1:0] ct_enc_ok;

  logic                       row_valid;
  logic                       row_ready;
  logic      [    CODE_W-1:0] row_code;
  logic      [     ROW_W-1:0] row_row;
  logic                       other_valid;
  logic                       other_ready;
  logic      [    CODE_W-1:0] other_code;
  logic      [     ROW_W-1:0] other_row;
  code_row_t                  other_data;
  code_row_t                  row_data;

  logic                       start_valid;
  logic      [    CODE_W-1:0] start_code;
  code_hdr_t                  start_hdr;
  logic      [       POS_W:0] start_s;
  logic                       enc_idle;
  logic                       in_valid;
  logic                       in_ready;
  logic      [LLR_DATA_W-1:0] in_data;
  logic                       in_last;
  logic                       frame_done;
  logic                       frame_len_err;
  logic                       enc_ready;
  logic                       out_valid;
  logic                       out_ready;
  logic      [OUT_DATA_W-1:0] out_data;
  logic                       out_last;
  logic                       enc_done;

  erw_codetab u_codetab (
    .clk_i            (clk_i),
    .arst_ni          (rst_ni),
    .ct_req_valid_i   (ct_req_valid),
    .ct_req_ready_o   (ct_req_ready),
    .ct_req_i         (ct_req),
    .ct_rsp_valid_o   (ct_rsp_valid),
    .ct_rsp_o         (ct_rsp),
    .refused_o        (ct_refused),
    .lock_i           ('0),
    .valid_o          (ct_valid),
    .hdr_o            (ct_hdr),
    .enc_ok_o         (ct_enc_ok),
    .sched_row_valid_i(other_valid),
    .sched_row_ready_o(other_ready),
    .sched_row_code_i (other_code),
    .sched_row_row_i  (other_row),
    .sched_row_data_o (other_data),
    .enc_row_valid_i  (row_valid),
    .enc_row_ready_o  (row_ready),
    .enc_row_code_i   (row_code),
    .enc_row_row_i    (row_row),
    .enc_row_data_o   (row_data)
  );

  erw_enc dut (
    .clk_i          (clk_i),
    .arst_ni        (enc_rst_n),
    .start_valid_i  (start_valid),
    .start_code_i   (start_code),
    .start_hdr_i    (start_hdr),
    .start_s_i      (start_s),
    .idle_o         (enc_idle),
    .in_valid_i     (in_valid),
    .in_ready_o     (in_ready),
    .in_data_i      (in_data),
    .in_last_i      (in_last),
    .frame_done_o   (frame_done),
    .frame_len_err_o(frame_len_err),
    .row_rd_valid_o (row_valid),
    .row_rd_ready_i (row_ready),
    .row_rd_code_o  (row_code),
    .row_rd_row_o   (row_row),
    .row_rd_data_i  (row_data),
    .ready_o        (enc_ready),
    .out_valid_o    (out_valid),
    .out_ready_i    (out_ready),
    .out_data_o     (out_data),
    .out_last_o     (out_last),
    .done_o         (enc_done)
  );

  // ===========================================================================
  // Case storage
  // ===========================================================================

  int                    q;
  int                    z;
  int                    nb;
  int                    mb;
  int                    s;
  int                    encodable;
  int                    kind;
  int                    ready_mode;
  int                    num_blocks;
  int                    num_in;
  int                    num_out;
  int                    blk_row          [MaxBlocks];
  int                    blk_col          [MaxBlocks];
  int                    blk_shift        [MaxBlocks];
  int                    blk_coef         [MaxBlocks];
  logic [LLR_DATA_W-1:0] in_beats         [    MaxIn];
  logic [OUT_DATA_W-1:0] out_beats        [   MaxOut];

  // Block words as written to the code table
  logic [          15:0] table_word       [NUM_CODES] [MAX_ROWS][MAX_COLS];
  int                    table_nb         [NUM_CODES];
  int                    table_mb         [NUM_CODES];

  int                    cycle;
  int                    errors;
  int                    passed;
  int                    steal_pct;
  int                    other_waits;
  int                    enc_waits;
  int                    gap_pct;
  int                    first_beat_cycle;
  int                    last_beat_cycle;
  int                    got_out;
  int                    got_done;
  int                    got_frame;
  int                    got_len_err;
  int                    reset_starts;
  bit                    collecting;
  bit                    abort_frame;

  initial begin
    cycle = 0;
    forever begin
      @(posedge clk_i);
      cycle++;
      if (cycle > Watchdog * 50) $fatal(1, "FAIL tb_enc: watchdog");
    end
  end

  task automatic fail(input string msg);
    errors++;
    $display("ERROR %s", msg);
  endtask

  // ===========================================================================
  // Code table access
  // ===========================================================================

  task automatic ct_access(input logic write, input int word, input logic [31:0] data,
                           output logic [31:0] rdata);
    ct_req.write <= write;
    ct_req.addr  <= CT_ADDR_W'(word);
    ct_req.wdata <= data;
    ct_req_valid <= 1'b1;
    @(posedge clk_i);
    while (!ct_req_ready) @(posedge clk_i);
    ct_req_valid <= 1'b0;
    while (!ct_rsp_valid) @(posedge clk_i);
    if (ct_rsp.err) fail($sformatf("code table access to word %0d refused", word));
    rdata = ct_rsp.rdata;
  endtask

  task automatic load_code(input int entry);
    logic [31:0] rdata;
    logic [31:0] word;
    int          base;
    base = entry * 256;
    ct_access(1'b1, base, 32'((q == 32 ? 1 : 0) | (z << 8) | (nb << 16) | (mb << 24)), rdata);
    for (int l = 0; l < mb; l++) begin
      for (int j = 0; j < nb; j++) begin
        word = '0;
        for (int b = 0; b < num_blocks; b++) begin
          if (blk_row[b] == l && blk_col[b] == j) begin
            word = 32'(blk_shift[b] | (blk_coef[b] << 8) | (1 << 15));
          end
        end
        ct_access(1'b1, base + CT_WORD_BLK + 32 * l + j, word, rdata);
        table_word[entry][l][j] = word[15:0];
      end
    end
    table_nb[entry] = nb;
    table_mb[entry] = mb;
    ct_access(1'b1, base + CT_WORD_CMD, 32'd1, rdata);
    ct_access(1'b0, base + CT_WORD_CMD, 32'd0, rdata);
    if (rdata[2:0] != 3'b001) fail($sformatf("entry %0d commit status %b", entry, rdata[2:0]));
    if (ct_enc_ok[entry] != 1'(encodable)) begin
      fail($sformatf("entry %0d encodable %0d, model says %0d", entry, ct_enc_ok[entry], encodable
           ));
    end
  endtask

  // ===========================================================================
  // Scheduler row port
  // ===========================================================================

  // Job record of the row load cases, in cycles counted from the start
  int job_cycle;
  int job_first_beat;
  int job_last_beat;
  int enc_first_request;
  int enc_rows;
  int held_cycles;
  int tlast_cycle;
  bit tlast_requested;

  // Row load of a decode on the scheduler's port
  bit load_busy;
  bit load_go;
  int load_entry;
  int load_rows;
  int load_at;
  int load_first;
  int load_last;
  int load_waits;

  // Another reader asks for rows on the scheduler's port in random cycles and
  // holds each request until it is taken, as the scheduler does. A row load
  // instead asks rows 0 to mb - 1 of its entry back to back from job cycle
  // load_at, advancing the row on each read, as the scheduler loads a decode.
  always @(posedge clk_i) begin
    if (start_valid && enc_idle) begin
      job_cycle = 0;
      load_go   = load_busy;
    end else begin
      job_cycle++;
    end

    if (in_valid && in_ready) begin
      if (job_first_beat < 0) job_first_beat = job_cycle;
      if (in_last) begin
        tlast_cycle     = job_cycle;
        tlast_requested = row_valid;
      end
    end
    if (out_valid && out_ready) job_last_beat = job_cycle;
    if (row_valid && enc_first_request < 0) enc_first_request = job_cycle;
    if (row_valid && row_ready) enc_rows++;
    if (other_valid && other_ready && row_valid && !row_ready) held_cycles++;
    if (load_busy && other_valid) begin
      if (load_first < 0) load_first = job_cycle;
      if (other_ready) load_last = job_cycle;
      else load_waits++;
    end

    if (!rst_ni) begin
      other_valid <= 1'b0;
      other_code  <= '0;
      other_row   <= '0;
    end else if (load_busy) begin
      if (other_valid && other_ready) begin
        if (other_row == ROW_W'(load_rows - 1)) begin
          other_valid <= 1'b0;
          other_code  <= '0;
          other_row   <= '0;
          load_busy = 1'b0;
        end else begin
          other_row <= other_row + ROW_W'(1);
        end
      end else if (load_go && job_cycle == load_at - 1) begin
        other_valid <= 1'b1;
        other_code  <= CODE_W'(load_entry);
        other_row   <= '0;
      end
    end else if (!other_valid || other_ready) begin
      other_valid <= $urandom_range(99) < steal_pct;
    end
  end

  // Row port collisions both ways. Once the code table is out of reset, the
  // other reader waits only for an encoder request granted a cycle ahead,
  // and never two cycles in a row.
  bit other_waited;

  always @(posedge clk_i) begin
    if (rst_ni && enc_rst_n && u_codetab.active_q) begin
      if (other_valid && !other_ready) begin
        other_waits++;
        if (!row_ready) fail("scheduler port waited without an encoder grant");
        if (other_waited) fail("scheduler port waited two cycles in a row");
      end
      if (row_valid && !row_ready && other_valid) enc_waits++;
    end
    other_waited = rst_ni && u_codetab.active_q && other_valid && !other_ready;
  end

  // Rows returned on both ports, a cycle after each read, against the words
  // the test wrote
  bit check_rows;
  int rows_checked;
  bit other_read;
  int other_read_code;
  int other_read_row;
  bit enc_read;
  int enc_read_code;
  int enc_read_row;

  task automatic check_row(input string port, input int entry, input int row,
                           input code_row_t data);
    logic [15:0] word;
    rows_checked++;
    if (row >= table_mb[entry]) begin
      fail(
        $sformatf(
        "%s port read row %0d of entry %0d, which has %0d rows", port, row, entry, table_mb[entry]
        ));
      return;
    end
    for (int j = 0; j < table_nb[entry]; j++) begin
      word = table_word[entry][row][j];
      if (data[j].present !== word[15] || (word[15] && (data[j].coef !== word[8+:GF_W]
          || data[j].shift !== word[0+:Z_W]))) begin
        fail($sformatf(
             "%s port, entry %0d row %0d column %0d: got %b/%0d/%0d, want %b/%0d/%0d",
             port,
             entry,
             row,
             j,
             data[j].present,
             data[j].coef,
             data[j].shift,
             word[15],
             word[8+:GF_W],
             word[0+:Z_W]
             ));
        return;
      end
    end
  endtask

  always @(posedge clk_i) begin
    if (check_rows && other_read)
      check_row("scheduler", other_read_code, other_read_row, other_data);
    if (check_rows && enc_read) check_row("encoder", enc_read_code, enc_read_row, row_data);
    other_read      = rst_ni && other_valid && other_ready;
    other_read_code = int'(other_code);
    other_read_row  = int'(other_row);
    enc_read        = rst_ni && enc_rst_n && row_valid && row_ready;
    enc_read_code   = int'(row_code);
    enc_read_row    = int'(row_row);
  end

  // ===========================================================================
  // Streams
  // ===========================================================================

  always_ff @(posedge clk_i) begin
    out_ready <= ready_mode == ReadyAlways ? 1'b1 :
      ready_mode == ReadyRandom ? $urandom_range(99) < 60 : $urandom_range(99) < 10;
  end

  always @(posedge clk_i) begin
    if (rst_ni && collecting) begin
      if (in_valid && in_ready && first_beat_cycle < 0) first_beat_cycle = cycle;
      if (frame_done) begin
        got_frame++;
        if (frame_len_err) got_len_err++;
      end
      if (out_valid && out_ready) begin
        if (got_out >= num_out) begin
          fail($sformatf("output beat %0d beyond the %0d expected", got_out, num_out));
        end else begin
          if (out_data !== out_beats[got_out]) begin
            fail($sformatf(
                 "output beat %0d\n  got  %h\n  want %h", got_out, out_data, out_beats[got_out]));
          end
          if (out_last !== (got_out == num_out - 1)) begin
            fail($sformatf("TLAST %b on beat %0d of %0d", out_last, got_out, num_out));
          end
        end
        got_out++;
        last_beat_cycle = cycle;
      end
      if (enc_done) got_done++;
    end
  end

  task automatic send_frame(input int beats, input int last_at);
    for (int b = 0; b < beats && !abort_frame; b++) begin
      while ($urandom_range(
        99
      ) < gap_pct) begin
        in_valid <= 1'b0;
        @(posedge clk_i);
      end
      in_valid <= 1'b1;
      in_data  <= b < num_in ? in_beats[b] : {16{$urandom()}};
      in_last  <= b == last_at;
      @(posedge clk_i);
      while (!in_ready && !abort_frame) @(posedge clk_i);
    end
    in_valid <= 1'b0;
    in_last  <= 1'b0;
  endtask

  // ===========================================================================
  // Case runner
  // ===========================================================================

  // One start, taken at the next edge. From reset the start goes in the
  // first cycle after the encoder's own reset register has let go, one edge
  // after enc_rst_n rises.
  task automatic offer_start(input int entry, input bit from_reset);
    if (from_reset) begin
      enc_reset <= 1'b1;
      repeat (3) @(posedge clk_i);
      enc_reset <= 1'b0;
      repeat (ResetStages) @(posedge clk_i);
    end else begin
      while (!enc_idle) @(posedge clk_i);
    end
    start_valid <= 1'b1;
    start_code  <= CODE_W'(entry);
    start_hdr   <= ct_hdr[entry];
    start_s     <= (POS_W + 1)'(s);
    if (from_reset) begin
      #1;
      if (!enc_idle || in_ready || out_valid || row_valid)
        fail("encoder not idle at reset release");
    end
    @(posedge clk_i);
    start_valid <= 1'b0;
    if (from_reset) begin
      #1;
      if (enc_idle) fail("start in the first cycle after reset not taken");
      reset_starts++;
    end
  endtask

  task automatic run_case(input int index, input int entry, input bit from_reset);
    string name;
    name = $sformatf("case %0d", index);
    load_code(entry);
    if (kind == KindEncode) begin
      run_job(name, entry, from_reset, num_in, num_in - 1);
    end else if (kind == KindEarly && num_in > 1) begin
      run_job(name, entry, from_reset, num_in - 1, num_in - 2);
    end else if (kind != KindRefused) begin
      run_job(name, entry, from_reset, num_in + 1, num_in);
    end
  endtask

  // One job on a loaded entry, its frame of the given beats with TLAST on
  // beat last_at. Every kind but KindEncode expects a length error.
  task automatic run_job(input string name, input int entry, input bit from_reset, input int beats,
                         input int last_at);
    int wait_cycles;
    first_beat_cycle = -1;
    got_out          = 0;
    got_done         = 0;
    got_frame        = 0;
    got_len_err      = 0;
    collecting       = 1'b1;

    offer_start(entry, from_reset);
    send_frame(beats, last_at);

    wait_cycles = 0;
    while (!(kind == KindEncode ? got_done != 0 : got_frame != 0) && wait_cycles < Watchdog) begin
      @(posedge clk_i);
      wait_cycles++;
    end
    repeat (4) @(posedge clk_i);
    collecting = 1'b0;

    if (wait_cycles >= Watchdog) fail($sformatf("%s stalled", name));
    if (got_frame != 1) fail($sformatf("%s: %0d frame reports", name, got_frame));
    if (kind == KindEncode) begin
      if (got_len_err != 0) fail($sformatf("%s: length error reported", name));
      if (got_out != num_out) fail($sformatf("%s: %0d beats, want %0d", name, got_out, num_out));
      if (got_done != 1) fail($sformatf("%s: %0d done pulses", name, got_done));
    end else begin
      if (got_len_err != 1) fail($sformatf("%s: no length error", name));
      if (got_out != 0) fail($sformatf("%s: output after a length error", name));
    end
    if (!enc_idle) fail($sformatf("%s: encoder not idle after the job", name));
  endtask

  // Reset in the middle of a job: every output is quiet in reset, and the
  // encoder is idle in the first cycle after it
  task automatic reset_mid_job(input int entry, input int delay);
    load_code(entry);
    offer_start(entry, 1'b0);
    abort_frame = 1'b0;
    fork
      send_frame(num_in, num_in - 1);
    join_none
    repeat (delay) @(posedge clk_i);
    abort_frame = 1'b1;
    @(posedge clk_i);
    $display("reset after %0d cycles of a job, state %0d", delay, dut.state_q);
    in_valid <= 1'b0;
    rst_ni   <= 1'b0;
    repeat (3) begin
      @(posedge clk_i);
      if (out_valid || in_ready || row_valid || frame_done) fail("encoder active in reset");
    end
    rst_ni <= 1'b1;
    abort_frame = 1'b0;
    @(posedge clk_i);
    #1;
    if (!enc_idle || out_valid || in_ready) fail("encoder not idle after reset");
    repeat (2) @(posedge clk_i);
  endtask

  // ===========================================================================
  // Row load cases
  // ===========================================================================

  localparam int LoadCodes = 3;
  localparam int LoadLead = 2;
  localparam int LoadLag = 4;
  localparam int EncodeBase = NUM_CODES - LoadCodes - 2;

  int load_code_entry[LoadCodes];

  // T_enc less its eight port stages, because the count here starts at the
  // encoder's own first input beat. The count takes in the cycles of both end
  // beats, one more than the edges between them that T_enc counts.
  localparam int PortStages = 8;

  function automatic int enc_bound();
    int width;
    int column;
    width  = q == 32 ? 5 : 2;
    column = (z * width + 255) / 256 > mb ? (z * width + 255) / 256 : mb;
    return (nb - mb) * column + 3 * mb + ((nb * z - s) * width + 255) / 256 + 22 - PortStages + 1;
  endfunction

  // Armed before the start, which the load counts from. No rows, no load.
  task automatic arm_load(input int entry, input int rows, input int at);
    job_first_beat    = -1;
    job_last_beat     = -1;
    enc_first_request = -1;
    enc_rows          = 0;
    held_cycles       = 0;
    tlast_cycle       = -1;
    tlast_requested   = 1'b0;
    load_first        = -1;
    load_last         = -1;
    load_waits        = 0;
    load_go           = 1'b0;
    load_entry        = entry;
    load_rows         = rows;
    load_at           = at;
    load_busy         = rows > 0;
  endtask

  task automatic finish_load(input string name, input int delta);
    int wait_cycles;
    wait_cycles = 0;
    while (load_busy && wait_cycles < Watchdog) begin
      @(posedge clk_i);
      wait_cycles++;
    end
    repeat (2) @(posedge clk_i);
    if (load_busy) fail($sformatf("%s: row load not served", name));
    if (load_first - enc_first_request != delta) begin
      fail($sformatf(
           "%s: load began %0d cycles from the first row request, want %0d",
           name,
           load_first - enc_first_request,
           delta
           ));
    end
    if (load_waits > 1) begin
      fail($sformatf(
           "%s: scheduler port waited %0d cycles over a load of %0d rows, want at most 1",
           name,
           load_waits,
           load_rows
           ));
    end
  endtask

  // Team encode jobs meet the row load of a decode, starting from LoadLead
  // cycles before to LoadLag cycles after the encoder's first row request
  task automatic row_load_sweep(input int entry, output int request);
    string name;
    int    bound;
    int    cycles;
    int    limit;
    int    worst;
    int    held_jobs;
    int    load;
    bit    overlap;

    name  = $sformatf("row_load_sweep gf%0d n%0d", q, nb * z - s);
    bound = enc_bound();

    arm_load(0, 0, 0);
    run_job(name, entry, 1'b0, num_in, num_in - 1);
    request = enc_first_request;
    cycles  = job_last_beat - job_first_beat + 1;
    worst   = cycles;
    $display("%s: no load, %0d cycles, bound %0d", name, cycles, bound);
    if (cycles > bound)
      fail($sformatf("%s: no load, %0d cycles, want at most %0d", name, cycles, bound));

    held_jobs = 0;
    for (int l = 0; l < LoadCodes; l++) begin
      for (int delta = -LoadLead; delta <= LoadLag; delta++) begin
        load = load_code_entry[l];
        arm_load(load, table_mb[load], request + delta);
        run_job(name, entry, 1'b0, num_in, num_in - 1);
        finish_load(name, delta);

        cycles  = job_last_beat - job_first_beat + 1;
        overlap = load_first <= job_last_beat && load_last >= job_first_beat;
        limit   = bound + (overlap ? table_mb[load] + 1 : 0);
        if (held_cycles > 0) held_jobs++;
        if (cycles > worst) worst = cycles;
        $display("%s: %0d-row load at %0d, %0d cycles, bound %0d, %0d reads over the encoder",
                 name, table_mb[load], delta, cycles, limit, held_cycles);

        if (cycles > limit) begin
          fail($sformatf(
               "%s: %0d-row load at %0d, %0d cycles, want at most %0d",
               name,
               table_mb[load],
               delta,
               cycles,
               limit
               ));
        end
      end
    end

    if (held_jobs == 0) fail($sformatf("%s: no load held the code table from the encoder", name));
    $display("%s: the scheduler read over the encoder in %0d of %0d jobs", name, held_jobs,
             LoadCodes * (LoadLead + LoadLag + 1));
    $display("MEASURE enc_cycles_row_load_gf%0d_n%0d %0d", q, nb * z - s, worst);
  endtask

  // A frame of one beat with TLAST, taken in the cycle of the encoder's first
  // row request, is a length error while that request is pending. A decode
  // row load starts in that cycle or the next.
  task automatic len_err_row_load(input int entry, input int request);
    string name;
    int    load;
    int    waits;

    name  = $sformatf("len_err_row_load gf%0d n%0d", q, nb * z - s);
    kind  = KindEarly;
    waits = 0;
    for (int l = 0; l < LoadCodes; l++) begin
      for (int delta = 0; delta <= 1; delta++) begin
        load = load_code_entry[l];
        arm_load(load, table_mb[load], request + delta);
        run_job(name, entry, 1'b0, 1, 0);
        finish_load(name, delta);
        waits += load_waits;
        $display("%s: %0d-row load at %0d, scheduler waited %0d cycles, encoder read %0d rows",
                 name, table_mb[load], delta, load_waits, enc_rows);

        if (tlast_cycle != enc_first_request || !tlast_requested) begin
          fail($sformatf(
               "%s: TLAST taken in job cycle %0d, first row request in %0d",
               name,
               tlast_cycle,
               enc_first_request
               ));
        end
      end
    end
    $display("%s: scheduler waited %0d cycles over %0d loads", name, waits, LoadCodes * 2);
    kind = KindEncode;
  endtask

  task automatic read_case(input int fd);
    int    code;
    string tag;
    code = $fscanf(
      fd,
      " %s %d %d %d %d %d %d %d %d %d %d %d",
      tag,
      q,
      z,
      nb,
      mb,
      s,
      encodable,
      kind,
      ready_mode,
      num_blocks,
      num_in,
      num_out
    );
    for (int b = 0; b < num_blocks; b++) begin
      code = $fscanf(fd, " %s %d %d %d %d", tag, blk_row[b], blk_col[b], blk_shift[b], blk_coef[b]);
    end
    for (int b = 0; b < num_in; b++) code = $fscanf(fd, " %s %h", tag, in_beats[b]);
    for (int b = 0; b < num_out; b++) code = $fscanf(fd, " %s %h", tag, out_beats[b]);
  endtask

  initial begin
    string vec_dir;
    int    fd;
    int    count;
    int    code;
    int    total;
    int    loaded;
    int    encoded;
    int    request;
    int    errors_before;

    errors       = 0;
    passed       = 0;
    ct_req_valid = 1'b0;
    ct_req       = '0;
    start_valid  = 1'b0;
    start_code   = '0;
    start_hdr    = '0;
    start_s      = '0;
    in_valid     = 1'b0;
    in_data      = '0;
    in_last      = 1'b0;
    collecting   = 1'b0;
    abort_frame  = 1'b0;
    enc_reset    = 1'b0;
    reset_starts = 0;
    steal_pct    = 0;
    other_waits  = 0;
    enc_waits    = 0;
    gap_pct      = 0;
    ready_mode   = ReadyAlways;
    job_cycle    = Watchdog;
    load_busy    = 1'b0;
    check_rows   = 1'b0;
    rows_checked = 0;

    if (!$value$plusargs("vectors=%s", vec_dir)) vec_dir = "build/unit/enc/vectors";
    fd = $fopen({vec_dir, "/cases.txt"}, "r");
    if (fd == 0) $fatal(1, "FAIL tb_enc: no cases in %s", vec_dir);
    code   = $fscanf(fd, "%d", count);

    // Reset falls after time zero, so the reset registers see it before the
    // first edge whatever their start value
    rst_ni = 1'b1;
    #1 rst_ni = 1'b0;
    enc_reset = 1'b1;
    repeat (5) @(posedge clk_i);
    rst_ni <= 1'b1;
    repeat (3) @(posedge clk_i);

    total = count;
    for (int c = 0; c < count; c++) begin
      read_case(fd);

      // The first two cases are the team codes at full rate, measured
      steal_pct     = c < 2 ? 0 : 30;
      gap_pct       = c < 2 ? 0 : 25;
      errors_before = errors;
      if (c % 10 == 7 && kind == KindEncode) begin
        reset_mid_job(c % NUM_CODES, 6 + (nb - mb) * mb * (c % 4 + 1) / 4);
      end else if (c % 10 == 3 && kind == KindEncode) begin
        reset_mid_job(c % NUM_CODES, 12 + (nb - mb) * mb + 2 * mb);
      end
      run_case(c, c % NUM_CODES, c == 0 || c % 10 == 5);
      if (errors == errors_before) passed++;
      if (c < 2 && kind == KindEncode) begin
        $display("MEASURE enc_cycles_gf%0d_n%0d %0d", q, (nb - mb) * z - s + mb * z,
                 last_beat_cycle - first_beat_cycle + 1);
      end
    end
    $fclose(fd);

    // Decode row loads on the scheduler's port, against the team codes
    fd = $fopen({vec_dir, "/loads.txt"}, "r");
    if (fd == 0) $fatal(1, "FAIL tb_enc: no row load cases in %s", vec_dir);
    code      = $fscanf(fd, "%d", count);
    steal_pct = 0;
    gap_pct   = 0;
    while (other_valid) @(posedge clk_i);
    check_rows = 1'b1;
    loaded     = 0;
    encoded    = 0;
    for (int c = 0; c < count; c++) begin
      read_case(fd);
      if (kind == KindRowsOnly) begin
        load_code_entry[loaded] = NUM_CODES - LoadCodes + loaded;
        load_code(load_code_entry[loaded]);
        loaded++;
      end else begin
        if (loaded != LoadCodes) $fatal(1, "FAIL tb_enc: %0d row load codes", loaded);
        load_code(EncodeBase + encoded);
        errors_before = errors;
        row_load_sweep(EncodeBase + encoded, request);
        if (errors == errors_before) passed++;
        errors_before = errors;
        len_err_row_load(EncodeBase + encoded, request);
        if (errors == errors_before) passed++;
        total += 2;
        encoded++;
      end
    end
    $fclose(fd);
    check_rows = 1'b0;
    $display("%0d rows checked on both row ports", rows_checked);
    if (encoded != 2 || rows_checked == 0) fail("row load cases did not run");

    $display("%0d jobs started in the first cycle after reset", reset_starts);
    $display("row port: scheduler waited %0d cycles, encoder waited %0d cycles", other_waits,
             enc_waits);
    if (other_waits == 0 || enc_waits == 0) fail("no row port collision both ways");
    if (reset_starts < 2) fail("fewer than two jobs started in the first cycle after reset");
    $display("%0d passed, %0d failed", passed, total - passed);
    if (errors != 0) $fatal(1, "FAIL tb_enc: %0d errors", errors);
    $display("PASS tb_enc");
    $finish;
  end

endmodule
