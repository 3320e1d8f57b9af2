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
    .sched_row_code_i (CODE_W'(0)),
    .sched_row_row_i  (ROW_W'(0)),
    .sched_row_data_o (),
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
      end
    end
    ct_access(1'b1, base + CT_WORD_CMD, 32'd1, rdata);
    ct_access(1'b0, base + CT_WORD_CMD, 32'd0, rdata);
    if (rdata[2:0] != 3'b001) fail($sformatf("entry %0d commit status %b", entry, rdata[2:0]));
    if (ct_enc_ok[entry] != 1'(encodable)) begin
      fail($sformatf("entry %0d encodable %0d, model says %0d", entry, ct_enc_ok[entry], encodable
           ));
    end
  endtask

  // ===========================================================================
  // Streams
  // ===========================================================================

  // Another reader asks for rows on the scheduler's port in random cycles and
  // holds each request until it is taken, as the scheduler does
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      other_valid <= 1'b0;
    end else if (!other_valid || other_ready) begin
      other_valid <= $urandom_range(99) < steal_pct;
    end
    out_ready <= ready_mode == ReadyAlways ? 1'b1 : ready_mode == ReadyRandom ? $urandom_range(
      99
    ) < 60 : $urandom_range(
      99
    ) < 10;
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
    int wait_cycles;
    load_code(entry);
    if (kind == KindRefused) return;

    first_beat_cycle = -1;
    got_out          = 0;
    got_done         = 0;
    got_frame        = 0;
    got_len_err      = 0;
    collecting       = 1'b1;

    offer_start(entry, from_reset);

    if (kind == KindEncode) begin
      send_frame(num_in, num_in - 1);
    end else if (kind == KindEarly && num_in > 1) begin
      send_frame(num_in - 1, num_in - 2);
    end else begin
      send_frame(num_in + 1, num_in);
    end

    wait_cycles = 0;
    while (!(kind == KindEncode ? got_done != 0 : got_frame != 0) && wait_cycles < Watchdog) begin
      @(posedge clk_i);
      wait_cycles++;
    end
    repeat (4) @(posedge clk_i);
    collecting = 1'b0;

    if (wait_cycles >= Watchdog) fail($sformatf("case %0d stalled", index));
    if (got_frame != 1) fail($sformatf("case %0d: %0d frame reports", index, got_frame));
    if (kind == KindEncode) begin
      if (got_len_err != 0) fail($sformatf("case %0d: length error reported", index));
      if (got_out != num_out)
        fail($sformatf("case %0d: %0d beats, want %0d", index, got_out, num_out));
      if (got_done != 1) fail($sformatf("case %0d: %0d done pulses", index, got_done));
    end else begin
      if (got_len_err != 1) fail($sformatf("case %0d: no length error", index));
      if (got_out != 0) fail($sformatf("case %0d: output after a length error", index));
    end
    if (!enc_idle) fail($sformatf("case %0d: encoder not idle after the job", index));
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

  initial begin
    string vec_dir;
    int    fd;
    int    count;
    int    code;
    string tag;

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
    enc_reset    = 1'b1;
    reset_starts = 0;
    steal_pct    = 0;
    other_waits  = 0;
    enc_waits    = 0;
    gap_pct      = 0;
    ready_mode   = ReadyAlways;

    if (!$value$plusargs("vectors=%s", vec_dir)) vec_dir = "build/unit/enc/vectors";
    fd = $fopen({vec_dir, "/cases.txt"}, "r");
    if (fd == 0) $fatal(1, "FAIL tb_enc: no cases in %s", vec_dir);
    code   = $fscanf(fd, "%d", count);

    rst_ni = 1'b0;
    repeat (5) @(posedge clk_i);
    rst_ni <= 1'b1;
    repeat (3) @(posedge clk_i);

    for (int c = 0; c < count; c++) begin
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
        code =
          $fscanf(fd, " %s %d %d %d %d", tag, blk_row[b], blk_col[b], blk_shift[b], blk_coef[b]);
      end
      for (int b = 0; b < num_in; b++) code = $fscanf(fd, " %s %h", tag, in_beats[b]);
      for (int b = 0; b < num_out; b++) code = $fscanf(fd, " %s %h", tag, out_beats[b]);

      // The first two cases are the team codes at full rate, measured
      steal_pct = c < 2 ? 0 : 30;
      gap_pct   = c < 2 ? 0 : 25;
      begin
        int errors_before;
        errors_before = errors;
        if (c % 10 == 7 && kind == KindEncode) begin
          reset_mid_job(c % NUM_CODES, 6 + (nb - mb) * mb * (c % 4 + 1) / 4);
        end else if (c % 10 == 3 && kind == KindEncode) begin
          reset_mid_job(c % NUM_CODES, 12 + (nb - mb) * mb + 2 * mb);
        end
        run_case(c, c % NUM_CODES, c == 0 || c % 10 == 5);
        if (errors == errors_before) passed++;
      end
      if (c < 2 && kind == KindEncode) begin
        $display("MEASURE enc_cycles_gf%0d_n%0d %0d", q, (nb - mb) * z - s + mb * z,
                 last_beat_cycle - first_beat_cycle + 1);
      end
    end
    $fclose(fd);

    $display("%0d jobs started in the first cycle after reset", reset_starts);
    $display("row port: scheduler waited %0d cycles, encoder waited %0d cycles", other_waits,
             enc_waits);
    if (other_waits == 0 || enc_waits == 0) fail("no row port collision both ways");
    if (reset_starts < 2) fail("fewer than two jobs started in the first cycle after reset");
    $display("%0d passed, %0d failed", passed, count - passed);
    if (errors != 0) $fatal(1, "FAIL tb_enc: %0d errors", errors);
    $display("PASS tb_enc");
    $finish;
  end

endmodule
