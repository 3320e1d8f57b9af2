// =============================================================================
// tb_sched.sv : unit testbench of the decode scheduler
// =============================================================================

module tb;
  import erw_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int History = DEC32_WB + 2;
  localparam int MaxSeq = (MAX_ITER + 1) * MAX_GROUPS;
  localparam int TimeoutCy = 200000;

  // ===========================================================================
  // Code and job records
  // ===========================================================================

  typedef struct {
    code_hdr_t hdr;
    code_row_t rows[MAX_ROWS];
  } code_t;

  typedef struct {
    int       id;
    dec_cmd_t cmd;
    // flags per iteration, index cap + 1 is the check-only pass
    int       unsat[MAX_ITER+2];
    int       unsat_rot[MAX_ITER+2];
    bit       chg_any[MAX_ITER+2];
    int       chg_at[MAX_ITER+2];
    // expected outcome
    int       groups_per_iter;
    int       stop_seq;
    bit       exp_ok;
    int       exp_iters;
    bit       exp_check;
    rule_e    exp_rule;
    int       exp_u_last;
    bit       exp_restart;
    bit       ruled;
    // progress
    int       issued;
    int       written;
    int       pass_pos;
    int       pass_run;
    bit       done;
    longint   accept_cycle;
    longint   done_cycle;
  } job_t;

  typedef struct {
    bit                             valid;
    int                             job;
    int                             seq;
    bit                             check;
    bit                             spec;
    int                             layer;
    int                             index;
    int                             iter;
    bit                             q32;
    int                             beat;
    dec_issue_t                     iss;
    logic [MAX_COLS-1:0][MAX_Z-1:0] syms;
    logic [MAX_COLS-1:0][MAX_Z-1:0] syms_all;
  } flight_t;

  code_t                   codes          [NUM_CODES];
  job_t                    jobs           [        $];
  int                      cmd_queue      [        $];
  int                      front_job;
  flight_t                 hist           [  History];

  // ===========================================================================
  // Clock, reset and device
  // ===========================================================================

  logic                    clk;
  logic                    rst_n;
  logic                    dec_cmd_valid;
  logic                    dec_cmd_ready;
  dec_cmd_t                dec_cmd;
  logic                    dec_done_valid;
  dec_done_t               dec_done;
  logic                    row_rd_valid;
  logic                    row_rd_ready;
  logic       [CODE_W-1:0] row_rd_code;
  logic       [ ROW_W-1:0] row_rd_row;
  code_row_t               row_rd_data;
  dec_issue_t              iss;
  cnu_ctl_t                cnu_ctl;
  cnu32_ctl_t              cnu32_ctl;
  dec_wb_t                 wb;
  logic       [ LANES-1:0] cnu_valid;
  logic       [ LANES-1:0] cnu_sat;
  logic       [ LANES-1:0] cnu_changed;
  logic       [ LANES-1:0] cnu32_valid;
  logic       [ LANES-1:0] cnu32_sat;
  logic       [ LANES-1:0] cnu32_changed;

  initial clk = 1'b0;
  always #1 clk = !clk;

  erw_sched u_dut (
    .clk_i           (clk),
    .arst_ni         (rst_n),
    .dec_cmd_valid_i (dec_cmd_valid),
    .dec_cmd_ready_o (dec_cmd_ready),
    .dec_cmd_i       (dec_cmd),
    .dec_done_valid_o(dec_done_valid),
    .dec_done_o      (dec_done),
    .row_rd_valid_o  (row_rd_valid),
    .row_rd_ready_i  (row_rd_ready),
    .row_rd_code_o   (row_rd_code),
    .row_rd_row_o    (row_rd_row),
    .row_rd_data_i   (row_rd_data),
    .iss_o           (iss),
    .cnu_ctl_o       (cnu_ctl),
    .cnu32_ctl_o     (cnu32_ctl),
    .wb_o            (wb),
    .cnu_valid_i     (cnu_valid),
    .cnu_sat_i       (cnu_sat),
    .cnu_changed_i   (cnu_changed),
    .cnu32_valid_i   (cnu32_valid),
    .cnu32_sat_i     (cnu32_sat),
    .cnu32_changed_i (cnu32_changed)
  );

  // ===========================================================================
  // Bookkeeping
  // ===========================================================================

  longint cycle;
  int     errors;
  int     passed;
  int     failed;
  int     row_ready_pct;
  int     backpressure;
  int     valid_wait_cycles;

  function automatic int depth_of(input bit q32);
    return q32 ? DEC32_WB : DEC4_WB;
  endfunction

  // Groups of the check-only pass write nothing
  function automatic bit will_write(input flight_t f);
    return f.valid && !f.check;
  endfunction

  function automatic bit write_ahead(input flight_t f, input int stage);
    return will_write(f) && stage < depth_of(f.q32);
  endfunction

  // Bound on the cycles from command to completion at the cap, check-only
  // pass included, with G groups per layer. The pass stalls only on the
  // writes of the last iteration.
  function automatic int decode_bound(input dec_cmd_t cmd);
    int g;
    int mb;
    int cap;
    g   = int'(cmd.hdr.z) / LANES;
    mb  = int'(cmd.hdr.mb);
    cap = int'(cmd.cap);
    if (cmd.hdr.q32)
      return cap * mb * (BEATS32 * g + DEC32_DEPTH - BEATS32) + BEATS32 * mb * g
             + 3 * DEC32_DEPTH - (BEATS32 - 1);
    return cap * mb * (g + DEC4_DEPTH - 1) + mb * g + 3 * DEC4_DEPTH;
  endfunction

  function automatic void fail(input string msg);
    errors++;
    if (errors <= 20) $display("[%0d] ERROR %s", cycle, msg);
  endfunction

  function automatic int code_z(input int code);
    return int'(codes[code].hdr.z);
  endfunction

  // Symbols of column j read by a group, from its word and rotation
  function automatic logic [MAX_Z-1:0] group_syms(input dec_issue_t g, input int j, input int z);
    logic [MAX_Z-1:0] s;
    int               base;
    s    = '0;
    base = int'(g.addr.word[j]) * LANES + int'(g.addr.rot[j]);
    for (int i = 0; i < LANES; i++) s[(base+i)%z] = 1'b1;
    return s;
  endfunction

  // Early-termination rules at the end of iteration k, the first that fires
  // or RULE_NONE
  function automatic rule_e rule_fired(input job_t jb, input int k);
    et_rules_t r;
    int        low;
    bit        hold;
    r = jb.cmd.rules;
    if (r.stall_window != 0 && k > int'(r.stall_window)) begin
      low = jb.unsat[1];
      for (int j = 1; j <= k - int'(r.stall_window); j++) if (jb.unsat[j] < low) low = jb.unsat[j];
      hold = 1'b1;
      for (int j = k - int'(r.stall_window) + 1; j <= k; j++) if (jb.unsat[j] < low) hold = 1'b0;
      if (hold) return RULE_STALL;
    end
    if (r.threshold_iter != 0 && k == int'(r.threshold_iter)
        && jb.unsat[k] > int'(r.threshold_count)) begin
      return RULE_THRESHOLD;
    end
    if (r.frozen_count != 0 && k >= int'(r.frozen_count)) begin
      hold = 1'b1;
      for (int j = k - int'(r.frozen_count) + 1; j <= k; j++) if (jb.chg_any[j]) hold = 1'b0;
      if (hold) return RULE_FROZEN;
    end
    return RULE_NONE;
  endfunction

  // Termination of the decode rules: syndrome stop, cap, then the rules
  function automatic void plan_job(ref job_t jb);
    int cap;
    int mb;
    int gpi;
    cap = int'(jb.cmd.cap);
    mb = int'(jb.cmd.hdr.mb);
    gpi = mb * (int'(jb.cmd.hdr.z) / LANES);
    jb.groups_per_iter = gpi;
    jb.exp_check = 1'b0;
    jb.exp_rule = RULE_NONE;
    jb.exp_restart = 1'b0;
    jb.ruled           = jb.cmd.rules.stall_window != 0 || jb.cmd.rules.frozen_count != 0
                      || jb.cmd.rules.threshold_iter != 0;
    jb.pass_pos = gpi - 1;
    jb.pass_run = 0;
    for (int k = 1; k <= cap; k++) begin
      if (!jb.cmd.et_disable && jb.unsat[k] == 0 && !jb.chg_any[k]) begin
        jb.stop_seq   = k * gpi - 1;
        jb.exp_ok     = 1'b1;
        jb.exp_iters  = k;
        jb.exp_u_last = 0;
        return;
      end
      if (k < cap && jb.unsat[k] > 0) begin
        jb.exp_rule = rule_fired(jb, k);
        if (jb.exp_rule != RULE_NONE) begin
          jb.stop_seq    = k * gpi - 1;
          jb.exp_iters   = k;
          jb.exp_u_last  = jb.unsat[k];
          jb.exp_restart = jb.chg_any[k];
          jb.exp_ok      = jb.chg_any[k] && jb.unsat[cap+1] == 0;
          return;
        end
      end
    end
    jb.exp_iters  = cap;
    jb.exp_u_last = jb.unsat[cap];
    if (!jb.chg_any[cap]) begin
      jb.stop_seq = cap * gpi - 1;
      jb.exp_ok   = jb.unsat[cap] == 0;
    end else begin
      jb.stop_seq  = (cap + 1) * gpi - 1;
      jb.exp_ok    = jb.unsat[cap+1] == 0;
      jb.exp_check = 1'b1;
    end
  endfunction

  function automatic int new_job(input int code, input bit ctx, input int cap, input bit et_dis);
    job_t jb;
    jb                = '{default: 0, exp_rule: RULE_NONE};
    jb.id             = jobs.size();
    jb.cmd            = '0;
    jb.cmd.ctx        = ctx;
    jb.cmd.slot       = SLOT_W'(jb.id);
    jb.cmd.code       = CODE_W'(code);
    jb.cmd.hdr        = codes[code].hdr;
    jb.cmd.nc2        = jb.id[0];
    jb.cmd.cap        = ITER_W'(cap);
    jb.cmd.et_disable = et_dis;
    jb.cmd.offset     = OFFSET_W'(jb.id + 3);
    for (int k = 0; k < MAX_ITER + 2; k++) begin
      jb.unsat[k]     = 0;
      jb.unsat_rot[k] = 0;
      jb.chg_any[k]   = 1'b0;
      jb.chg_at[k]    = 0;
    end
    jobs.push_back(jb);
    return jb.id;
  endfunction

  // Iteration k with u checks unsatisfied, at a random place
  function automatic void set_unsat(input int id, input int k, input int u, input bit chg);
    int gpi;
    gpi                   = int'(jobs[id].cmd.hdr.mb) * (int'(jobs[id].cmd.hdr.z) / LANES);
    jobs[id].unsat[k]     = u;
    jobs[id].unsat_rot[k] = $urandom_range(gpi * LANES - 1);
    jobs[id].chg_any[k]   = chg;
    jobs[id].chg_at[k]    = $urandom_range(gpi - 1);
  endfunction

  function automatic void set_iter(input int id, input int k, input bit sat, input bit chg);
    set_unsat(id, k, sat ? 0 : 1, chg);
  endfunction

  function automatic void set_rules(input int id, input int window, input int frozen,
                                    input int thr_iter, input int thr_count);
    jobs[id].cmd.rules.stall_window    = 4'(window);
    jobs[id].cmd.rules.frozen_count    = 4'(frozen);
    jobs[id].cmd.rules.threshold_iter  = ITER_W'(thr_iter);
    jobs[id].cmd.rules.threshold_count = UNSAT_W'(thr_count);
  endfunction

  function automatic void make_code(input int code, input int z, input int nb, input int mb,
                                    input bit dense, input bit q32);
    codes[code].hdr     = '0;
    codes[code].hdr.q32 = q32;
    codes[code].hdr.z   = Z_W'(z);
    codes[code].hdr.nb  = 6'(nb);
    codes[code].hdr.mb  = ROW_W'(mb);
    for (int l = 0; l < MAX_ROWS; l++) begin
      int count;
      codes[code].rows[l] = '0;
      count               = 0;
      for (int j = 0; j < MAX_COLS; j++) begin
        codes[code].rows[l][j].shift = Z_W'($urandom_range(z - 1));
        codes[code].rows[l][j].coef  = GF_W'($urandom_range(q32 ? 31 : 3, 1));
        if (j < nb && l < mb && (dense || $urandom_range(1) == 1)) begin
          codes[code].rows[l][j].present = 1'b1;
          count++;
        end
      end
      // every row needs two blocks
      if (l < mb && count < 2) begin
        codes[code].rows[l][0].present    = 1'b1;
        codes[code].rows[l][nb-1].present = 1'b1;
      end
      // blocks past nb are left marked present to check the column limit
      if (l < mb && nb < MAX_COLS) codes[code].rows[l][nb].present = 1'b1;
    end
  endfunction

  // ===========================================================================
  // Code table model
  // ===========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_rd_ready <= 1'b0;
    end else begin
      row_rd_ready <= ($urandom_range(99) < row_ready_pct);
      if (row_rd_valid && row_rd_ready) begin
        row_rd_data <= codes[row_rd_code].rows[row_rd_row];
      end else begin
        row_rd_data <= code_row_t'({
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom
        });
      end
    end
  end

  // ===========================================================================
  // Command driver
  // ===========================================================================

  int cmd_job;
  bit verbose;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_cmd_valid <= 1'b0;
      dec_cmd       <= '0;
    end else begin
      if (dec_cmd_valid && dec_cmd_ready) void'(cmd_queue.pop_front());
      if (!dec_cmd_valid || dec_cmd_ready) begin
        if (cmd_queue.size() > 0 && $urandom_range(99) >= backpressure) begin
          dec_cmd_valid <= 1'b1;
          dec_cmd       <= jobs[cmd_queue[0]].cmd;
          cmd_job       <= cmd_queue[0];
        end else begin
          dec_cmd_valid <= 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // CNU flags at the write stage
  // ===========================================================================

  // Flags of the check whose write stage comes next. GF(32) flags count on
  // beat 3 only, so the other beats carry random values. Check c of an
  // iteration, lane l of the group at position p, is c = 8p + l, and the
  // iteration's unsatisfied checks are those with (c + rot) mod n below U.
  // After a rule stop every group reads the APP state of the stop, so with a
  // changed decision each gets the flags of its place in the check-only
  // pass, and without one random flags, which must not count.
  function automatic void check_flags(input flight_t f, output logic [LANES-1:0] sat,
                                      output logic [LANES-1:0] chg);
    int k;
    int pos;
    int n;
    k   = f.check ? int'(jobs[f.job].cmd.cap) + 1 : f.iter;
    sat = '1;
    chg = '0;
    n   = jobs[f.job].groups_per_iter * LANES;
    pos = f.layer * (int'(jobs[f.job].cmd.hdr.z) / LANES) + f.index;
    if (f.spec && !jobs[f.job].exp_restart) begin
      sat = LANES'($urandom);
      chg = LANES'($urandom);
      return;
    end
    for (int l = 0; l < LANES; l++) begin
      if ((pos * LANES + l + jobs[f.job].unsat_rot[k]) % n < jobs[f.job].unsat[k]) sat[l] = 1'b0;
    end
    if (jobs[f.job].chg_any[k] && pos == jobs[f.job].chg_at[k]) begin
      chg[(f.seq+3)%LANES] = 1'b1;
    end
  endfunction

  function automatic void drive_flags(input flight_t f4, input flight_t f32);
    logic [LANES-1:0] sat;
    logic [LANES-1:0] chg;
    cnu_valid   <= {LANES{f4.valid && !f4.q32}};
    cnu_sat     <= LANES'($urandom);
    cnu_changed <= LANES'($urandom);
    if (f4.valid && !f4.q32) begin
      check_flags(f4, sat, chg);
      cnu_sat     <= sat;
      cnu_changed <= chg;
    end
    cnu32_valid   <= {LANES{f32.valid && f32.q32}};
    cnu32_sat     <= LANES'($urandom);
    cnu32_changed <= LANES'($urandom);
    if (f32.valid && f32.q32 && f32.beat == BEATS32 - 1) begin
      check_flags(f32, sat, chg);
      cnu32_sat     <= sat;
      cnu32_changed <= chg;
    end
  endfunction

  // ===========================================================================
  // Monitor
  // ===========================================================================

  int      last_issue_cycle[int];
  flight_t beat_lead;

  // Write-stage entry of this cycle, if any
  function automatic int write_stage();
    if (hist[DEC32_WB-1].valid && hist[DEC32_WB-1].q32) return DEC32_WB - 1;
    if (hist[DEC4_WB-1].valid && !hist[DEC4_WB-1].q32) return DEC4_WB - 1;
    return -1;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < History; s++) hist[s].valid <= 1'b0;
      cnu_valid   <= '0;
      cnu32_valid <= '0;
      beat_lead.valid = 1'b0;
      cycle <= cycle + 1;
    end else begin
      flight_t f;
      int      ws;
      cycle <= cycle + 1;
      if (dec_cmd_valid && !dec_cmd_ready) valid_wait_cycles++;

      f = '{default: 0};

      // beats 1 to 3 of a GF(32) group, in the cycles right after beat 0
      if (beat_lead.valid) begin
        f      = beat_lead;
        f.beat = beat_lead.beat + 1;
        f.syms = '0;
        for (int j = COLS_PER_BEAT * f.beat; j < COLS_PER_BEAT * (f.beat + 1); j++) begin
          f.syms[j] = f.syms_all[j];
        end
        if (!iss.valid) begin
          fail($sformatf("job %0d seq %0d split after beat %0d", f.job, f.seq, beat_lead.beat));
          f.valid = 1'b0;
        end else if (int'(iss.beat) != f.beat || iss.addr != f.iss.addr || iss.group != f.iss.group
                     || iss.ctx != f.iss.ctx || iss.q32 != 1'b1
                     || iss.first_iter != f.iss.first_iter || iss.offset != f.iss.offset) begin
          fail($sformatf("job %0d seq %0d beat %0d fields", f.job, f.seq, f.beat));
        end
        f.iss.beat      = BEAT_W'(f.beat);
        beat_lead       = f;
        beat_lead.valid = (f.beat < BEATS32 - 1) && f.valid;
      end else if (iss.valid) begin
        // issue against the expected schedule and the in-flight groups
        job_t jb;
        int   seq;
        int   mb;
        int   gcount;
        int   z;
        jb      = jobs[front_job];
        seq     = jb.issued;
        z       = int'(jb.cmd.hdr.z);
        gcount  = z / LANES;
        mb      = int'(jb.cmd.hdr.mb);
        f.valid = 1'b1;
        f.job   = front_job;
        f.seq   = seq;
        f.q32   = jb.cmd.hdr.q32;
        f.beat  = 0;
        f.iter  = seq / jb.groups_per_iter + 1;
        f.check = (f.iter > int'(jb.cmd.cap));
        f.layer = (seq % jb.groups_per_iter) / gcount;
        f.index = seq % gcount;
        f.iss   = iss;

        // After a rule stop the groups run on in order until the stop takes
        // hold, and with a changed decision the check-only pass starts over
        // from the first group, so each is placed by its group number.
        if (jb.exp_rule != RULE_NONE && seq > jb.stop_seq) begin
          int pos;
          pos     = int'(iss.group);
          f.spec  = 1'b1;
          f.check = 1'b1;
          f.iter  = jb.exp_iters + 1;
          if (pos != 0 && pos != (jb.pass_pos + 1) % jb.groups_per_iter) begin
            fail($sformatf(
                 "job %0d seq %0d group %0d out of order after the rule stop", jb.id, seq, pos));
          end
          if (pos >= jb.groups_per_iter) pos = 0;
          f.layer                  = pos / gcount;
          f.index                  = pos % gcount;
          jobs[front_job].pass_pos = pos;
          jobs[front_job].pass_run = (pos == 0) ? 1 : jb.pass_run + 1;
        end

        if (f.spec ? seq > jb.stop_seq + 3 * jb.groups_per_iter : f.iter > int'(jb.cmd.cap) + 1)
        begin
          fail($sformatf("job %0d issued past the check-only pass", jb.id));
        end else begin
          // addresses
          for (int j = 0; j < MAX_COLS; j++) begin
            code_blk_t blk;
            int        start;
            blk   = codes[jb.cmd.code].rows[f.layer][j];
            start = (LANES * f.index + int'(blk.shift)) % z;
            if (iss.addr.col_en[j] != (blk.present && j < int'(jb.cmd.hdr.nb))) begin
              fail($sformatf("job %0d seq %0d col %0d enable", jb.id, seq, j));
            end
            if (iss.addr.col_en[j] && (int'(iss.addr.word[j]) != start / LANES ||
                int'(iss.addr.rot[j]) != start % LANES || iss.addr.coef[j] != blk.coef)) begin
              fail($sformatf(
                   "job %0d seq %0d col %0d word %0d rot %0d, expected %0d %0d",
                   jb.id,
                   seq,
                   j,
                   iss.addr.word[j],
                   iss.addr.rot[j],
                   start / LANES,
                   start % LANES
                   ));
            end
            if (iss.addr.col_en[j]) f.syms_all[j] = group_syms(iss, j, z);
            if (!f.q32 || j < COLS_PER_BEAT) f.syms[j] = f.syms_all[j];
          end
          if (int'(iss.addr.last_word) != gcount - 1
              || int'(iss.group) != f.layer * gcount + f.index
              || iss.first_iter != (f.iter == 1) || iss.ctx != jb.cmd.ctx
              || iss.offset != jb.cmd.offset || iss.q32 != jb.cmd.hdr.q32 || iss.beat != '0) begin
            fail($sformatf("job %0d seq %0d issue fields", jb.id, seq));
          end
        end

        // a late issue must have had a real hit one cycle earlier: an older
        // GF(32) beat b counts while its beat 0 is within DEC32_WB cycles.
        // The first group of an iteration may take one cycle more, and two
        // in a job with a rule on, except before the check-only pass. Groups
        // of the check-only pass write nothing, so they hold back no group.
        // Groups after a rule stop hold their symbols like writing groups,
        // and the first group after the stop waits for the rule decision.
        if (seq > 0 && !(f.spec && f.layer == 0 && f.index == 0)
            && last_issue_cycle[front_job] != int'(cycle) - (f.q32 ? BEATS32 : 1)
            - ((f.layer == 0 && f.index == 0) ? ((jb.ruled && !f.check) ? 2 : 1) : 0)) begin
          bit hit;
          hit = 1'b0;
          for (int s = 0; s < History; s++) begin
            int distance;
            distance = s + hist[s].beat;
            if ((will_write(
                hist[s]
              ) || hist[s].spec) && distance >= 1 && distance <= depth_of(
                hist[s].q32
              )) begin
              for (int j = 0; j < MAX_COLS; j++) begin
                if (|(hist[s].syms[j] & f.syms_all[j])) hit = 1'b1;
              end
            end
          end
          if (!hit) fail($sformatf("job %0d seq %0d stalled with no hazard", jb.id, seq));
        end

        // first issue after a change of q waits for the last write
        if (seq == 0) begin
          for (int s = 0; s < History; s++) begin
            if (hist[s].valid && hist[s].q32 != f.q32 && s < depth_of(hist[s].q32)) begin
              fail($sformatf("job %0d started with q changed and writes in flight", jb.id));
            end
          end
        end
        last_issue_cycle[front_job] = int'(cycle);
        jobs[front_job].issued++;
        beat_lead       = f;
        beat_lead.valid = f.q32;
      end

      // no read of a symbol whose write is still ahead
      if (f.valid) begin
        for (int s = 0; s < History; s++) begin
          for (int j = 0; j < MAX_COLS; j++) begin
            if (write_ahead(hist[s], s) && |(hist[s].syms[j] & f.syms[j])) begin
              fail($sformatf(
                   "job %0d seq %0d beat %0d reads col %0d while job %0d seq %0d is in flight",
                   f.job,
                   f.seq,
                   f.beat,
                   j,
                   hist[s].job,
                   hist[s].seq
                   ));
            end
          end
        end
      end

      // write stage
      ws = write_stage();
      if (ws >= 0) begin
        flight_t h;
        bit      expect_valid;
        h            = hist[ws];
        expect_valid = !h.check && h.seq <= jobs[h.job].stop_seq;
        if (wb.valid != expect_valid) begin
          fail($sformatf(
               "job %0d seq %0d beat %0d write valid %0b, expected %0b",
               h.job,
               h.seq,
               h.beat,
               wb.valid,
               expect_valid
               ));
        end
        if (wb.valid && (wb.addr != h.iss.addr || wb.group != h.iss.group || wb.ctx != h.iss.ctx
                         || wb.q32 != h.q32 || int'(wb.beat) != h.beat)) begin
          fail($sformatf("job %0d seq %0d write fields", h.job, h.seq));
        end
        if (!h.q32 || h.beat == BEATS32 - 1) jobs[h.job].written++;
      end else if (wb.valid) begin
        fail("write with no group in flight");
      end

      // CNU controls
      if (cnu_ctl.valid != (hist[APP_RD_LAT-1].valid && !hist[APP_RD_LAT-1].q32)) begin
        fail("CNU control out of step");
      end
      if (cnu_ctl.valid && (cnu_ctl.col_en != hist[APP_RD_LAT-1].iss.addr.col_en
                            || cnu_ctl.offset != hist[APP_RD_LAT-1].iss.offset
                            || cnu_ctl.nc2 != jobs[hist[APP_RD_LAT-1].job].cmd.nc2)) begin
        fail("CNU control fields");
      end
      if (cnu32_ctl.valid != (hist[APP_RD_LAT32-1].valid && hist[APP_RD_LAT32-1].q32)) begin
        fail("GF(32) CNU control out of step");
      end
      if (cnu32_ctl.valid) begin
        flight_t h;
        h = hist[APP_RD_LAT32-1];
        if (int'(cnu32_ctl.beat) != h.beat || cnu32_ctl.offset != h.iss.offset
            || cnu32_ctl.nc2 != jobs[h.job].cmd.nc2
            || cnu32_ctl.col_en != h.iss.addr.col_en[COLS_PER_BEAT*h.beat+:COLS_PER_BEAT]) begin
          fail("GF(32) CNU control fields");
        end
        for (int k = 0; k < COLS_PER_BEAT; k++) begin
          if (h.iss.addr.col_en[COLS_PER_BEAT*h.beat+k]
              && cnu32_ctl.coef[k] != h.iss.addr.coef[COLS_PER_BEAT*h.beat+k]) begin
            fail("GF(32) CNU coefficient");
          end
        end
      end

      // completion
      if (dec_done_valid) begin
        int id;
        id = -1;
        foreach (jobs[i]) if (id < 0 && !jobs[i].done && jobs[i].issued > 0) id = i;
        if (id < 0) begin
          fail("completion with no job");
        end else begin
          jobs[id].done       = 1'b1;
          jobs[id].done_cycle = cycle;
          if (dec_done.ctx != jobs[id].cmd.ctx || dec_done.slot != jobs[id].cmd.slot
              || int'(dec_done.iters) != jobs[id].exp_iters || dec_done.ok != jobs[id].exp_ok
              || dec_done.rule != jobs[id].exp_rule
              || int'(dec_done.u_last) != jobs[id].exp_u_last) begin
            fail($sformatf(
                 "job %0d completion iters %0d ok %0b rule %0d U %0d, expected %0d %0b %0d %0d",
                 id,
                 dec_done.iters,
                 dec_done.ok,
                 dec_done.rule,
                 dec_done.u_last,
                 jobs[id].exp_iters,
                 jobs[id].exp_ok,
                 jobs[id].exp_rule,
                 jobs[id].exp_u_last
                 ));
          end
          if (jobs[id].exp_restart && jobs[id].pass_run != jobs[id].groups_per_iter) begin
            fail($sformatf(
                 "job %0d completed after %0d groups of the check-only pass, needs %0d",
                 id,
                 jobs[id].pass_run,
                 jobs[id].groups_per_iter
                 ));
          end
          if (jobs[id].issued <= jobs[id].stop_seq) begin
            fail($sformatf(
                 "job %0d completed after %0d groups, needs %0d",
                 id,
                 jobs[id].issued,
                 jobs[id].stop_seq + 1
                 ));
          end
          if (jobs[id].written != jobs[id].issued || (f.valid && f.job == id)
              || (beat_lead.valid && beat_lead.job == id)
              || (ws >= 0 && hist[ws].job == id)) begin
            fail($sformatf("job %0d completed with groups in flight", id));
          end
        end
      end

      // accepted command, after the last issue of the previous job
      if (dec_cmd_valid && dec_cmd_ready) begin
        front_job                  = cmd_job;
        jobs[cmd_job].accept_cycle = cycle;
        if (verbose) $display("[%0d] accept job %0d", cycle, cmd_job);
      end
      if (verbose && iss.valid)
        $display("[%0d] issue job %0d group %0d beat %0d", cycle, f.job, iss.group, iss.beat);
      if (verbose && dec_done_valid) $display("[%0d] done slot %0d", cycle, dec_done.slot);

      drive_flags(hist[DEC4_WB-2], hist[DEC32_WB-2]);
      for (int s = History - 1; s > 0; s--) hist[s] <= hist[s-1];
      hist[0] <= f;
    end
  end

  // ===========================================================================
  // Interlock assertion
  // ===========================================================================

  // Symbols read at the issue port in this cycle, against those of every
  // writing group or beat still ahead of its write stage
  logic [MAX_COLS-1:0][MAX_Z-1:0] issue_syms;
  logic                           stale_read;

  always_comb begin
    int z;
    z          = (int'(iss.addr.last_word) + 1) * LANES;
    issue_syms = '0;
    for (int j = 0; j < MAX_COLS; j++) begin
      if (iss.valid && iss.addr.col_en[j] && (!iss.q32 || j / COLS_PER_BEAT == int'(iss.beat))) begin
        issue_syms[j] = group_syms(iss, j, z);
      end
    end
    stale_read = 1'b0;
    for (int s = 0; s < History; s++) begin
      for (int j = 0; j < MAX_COLS; j++) begin
        if (write_ahead(hist[s], s) && |(hist[s].syms[j] & issue_syms[j])) begin
          stale_read = 1'b1;
        end
      end
    end
  end

  a_no_stale_read :
  assert property (@(posedge clk) disable iff (!rst_n) !stale_read)
  else $error("stale APP read at the issue port");

  // ===========================================================================
  // Test steps
  // ===========================================================================

  task automatic do_reset(input int cycles);
    rst_n <= 1'b0;
    repeat (cycles) begin
      @(negedge clk);
      if (dec_cmd_ready || dec_done_valid || row_rd_valid || iss.valid || cnu_ctl.valid
          || wb.valid) begin
        fail("valid or ready output high in reset");
      end
    end
    cmd_queue.delete();
    @(negedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  task automatic run_jobs(input int ids[$]);
    longint start;
    foreach (ids[i]) begin
      plan_job(jobs[ids[i]]);
      cmd_queue.push_back(ids[i]);
    end
    start = cycle;
    while (!jobs[ids[ids.size()-1]].done && cycle - start < TimeoutCy) @(posedge clk);
    if (!jobs[ids[ids.size()-1]].done) fail("timeout");
    foreach (ids[i]) if (!jobs[ids[i]].done) fail($sformatf("job %0d never completed", ids[i]));
    repeat (History + 2) @(posedge clk);
  endtask

  // A rule case must reach the stop it was written for
  task automatic run_rule_job(input int id, input rule_e rule, input bit restart, input bit ok);
    plan_job(jobs[id]);
    if (jobs[id].exp_rule != rule || jobs[id].exp_restart != restart || jobs[id].exp_ok != ok) begin
      fail($sformatf(
           "job %0d plans rule %0d pass %0b ok %0b, case wants %0d %0b %0b",
           id,
           jobs[id].exp_rule,
           jobs[id].exp_restart,
           jobs[id].exp_ok,
           rule,
           restart,
           ok
           ));
    end
    run_jobs('{id});
  endtask

  task automatic finish_test(input string name, input int errors_before);
    if (errors == errors_before) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s", name);
    end
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================

  initial begin
    int e;
    int id;
    int ids  [$];
    int seed;
    errors        = 0;
    passed        = 0;
    failed        = 0;
    cycle         = 0;
    row_ready_pct = 70;
    backpressure  = 20;
    front_job     = 0;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    verbose       = $test$plusargs("verbose");
    // Reset falls at time zero, so the unit's own reset register is cleared
    // before the first edge whatever its start value
    rst_n         = 1'b1;
    dec_cmd_valid = 1'b0;
    do_reset(4);

    make_code(0, 16, 4, 2, 1'b0, 1'b0);
    make_code(1, 8, 3, 1, 1'b1, 1'b0);
    make_code(2, 8, 5, 2, 1'b0, 1'b0);
    make_code(3, 144, 27, 3, 1'b1, 1'b0);
    make_code(4, 24, 6, 3, 1'b0, 1'b0);
    make_code(5, 16, 4, 2, 1'b0, 1'b1);
    make_code(6, 160, 32, 6, 1'b0, 1'b0);
    make_code(7, 32, 29, 4, 1'b1, 1'b1);
    make_code(14, 8, 6, 1, 1'b1, 1'b1);
    make_code(15, 16, 12, 3, 1'b0, 1'b1);

    // stop after iteration 1, speculative groups squashed
    e  = errors;
    id = new_job(0, 1'b0, 5, 1'b0);
    run_jobs('{id});
    finish_test("stop_iter1", e);

    // cap reached with no change in the last iteration
    e  = errors;
    id = new_job(0, 1'b1, 3, 1'b0);
    set_iter(id, 1, 1'b0, 1'b1);
    set_iter(id, 2, 1'b1, 1'b1);
    set_iter(id, 3, 1'b0, 1'b0);
    run_jobs('{id});
    finish_test("cap_no_check_fail", e);

    // cap reached with a change: check-only pass, satisfied
    e  = errors;
    id = new_job(4, 1'b0, 2, 1'b0);
    set_iter(id, 1, 1'b0, 1'b1);
    set_iter(id, 2, 1'b1, 1'b1);
    run_jobs('{id});
    finish_test("cap_check_pass_ok", e);

    // cap reached with a change: check-only pass, not satisfied
    e  = errors;
    id = new_job(4, 1'b1, 2, 1'b1);
    set_iter(id, 2, 1'b1, 1'b1);
    set_iter(id, 3, 1'b0, 1'b0);
    run_jobs('{id});
    finish_test("cap_check_pass_fail", e);

    // cap 1 with the check-only pass
    e  = errors;
    id = new_job(2, 1'b0, 1, 1'b0);
    set_iter(id, 1, 1'b1, 1'b1);
    run_jobs('{id});
    finish_test("cap1_check_pass", e);

    // early termination disabled
    e  = errors;
    id = new_job(0, 1'b0, 4, 1'b1);
    run_jobs('{id});
    finish_test("et_disable", e);

    // early stop then a second job on the same context
    e  = errors;
    id = new_job(4, 1'b1, 6, 1'b0);
    run_jobs('{id});
    id = new_job(4, 1'b1, 3, 1'b0);
    set_iter(id, 1, 1'b0, 1'b1);
    set_iter(id, 2, 1'b0, 1'b1);
    run_jobs('{id});
    finish_test("squash_then_same_ctx", e);

    // one block row, Z = 8
    e  = errors;
    id = new_job(1, 1'b0, 4, 1'b0);
    set_iter(id, 1, 1'b0, 1'b1);
    set_iter(id, 2, 1'b1, 1'b1);
    ids = '{id};
    id  = new_job(1, 1'b1, 2, 1'b0);
    set_iter(id, 2, 1'b1, 1'b1);
    ids.push_back(id);
    run_jobs(ids);
    finish_test("mb1_z8", e);

    // two short layers, Z = 8
    e  = errors;
    id = new_job(2, 1'b1, 3, 1'b1);
    set_iter(id, 3, 1'b1, 1'b1);
    run_jobs('{id});
    finish_test("mb2_z8", e);

    // q change between consecutive jobs
    e = errors;
    ids.delete();
    ids.push_back(new_job(0, 1'b0, 2, 1'b1));
    ids.push_back(new_job(5, 1'b1, 2, 1'b1));
    ids.push_back(new_job(0, 1'b0, 1, 1'b0));
    run_jobs(ids);
    finish_test("q_change", e);

    // reset in mid-decode, then a clean job
    e  = errors;
    id = new_job(6, 1'b0, 8, 1'b1);
    plan_job(jobs[id]);
    cmd_queue.push_back(id);
    repeat (300) @(posedge clk);
    jobs[id].done = 1'b1;
    do_reset(3);
    id = new_job(6, 1'b1, 2, 1'b0);
    set_iter(id, 1, 1'b0, 1'b1);
    run_jobs('{id});
    finish_test("reset_mid_decode", e);

    // team GF(4) code back to back, cap 10, no early termination
    e             = errors;
    row_ready_pct = 100;
    backpressure  = 0;
    ids.delete();
    for (int n = 0; n < 4; n++) ids.push_back(new_job(3, n[0], 10, 1'b1));
    run_jobs(ids);
    for (int n = 1; n < 4; n++) begin
      $display("GF(4) Z=144 nb=27 mb=3 cap 10: %0d cycles per frame",
               jobs[ids[n]].done_cycle - jobs[ids[n-1]].done_cycle);
      if (jobs[ids[n]].done_cycle - jobs[ids[n-1]].done_cycle >= 993) fail("throughput");
    end
    finish_test("throughput_gf4", e);
    row_ready_pct = 70;
    backpressure  = 20;

    // GF(32): stop after iteration 1, beats of squashed groups
    e             = errors;
    id            = new_job(15, 1'b0, 5, 1'b0);
    run_jobs('{id});
    finish_test("q32_stop_iter1", e);

    // GF(32): cap with a change, check-only pass satisfied, then not
    e  = errors;
    id = new_job(15, 1'b1, 2, 1'b0);
    set_iter(id, 1, 1'b0, 1'b1);
    set_iter(id, 2, 1'b1, 1'b1);
    run_jobs('{id});
    id = new_job(7, 1'b0, 2, 1'b1);
    set_iter(id, 2, 1'b1, 1'b1);
    set_iter(id, 3, 1'b0, 1'b0);
    run_jobs('{id});
    finish_test("q32_check_pass", e);

    // GF(32): cap reached with no change, failing
    e  = errors;
    id = new_job(15, 1'b1, 3, 1'b0);
    set_iter(id, 1, 1'b0, 1'b1);
    set_iter(id, 3, 1'b0, 1'b0);
    run_jobs('{id});
    finish_test("q32_cap_fail", e);

    // GF(32): one block row at Z = 8, every group hits the one before
    e = errors;
    ids.delete();
    id = new_job(14, 1'b0, 4, 1'b0);
    set_iter(id, 1, 1'b0, 1'b1);
    set_iter(id, 2, 1'b1, 1'b1);
    ids.push_back(id);
    ids.push_back(new_job(14, 1'b1, 3, 1'b1));
    run_jobs(ids);
    finish_test("q32_mb1_z8", e);

    // q changes 4 -> 32 -> 4 and 32 -> 4 -> 32 with both contexts busy and
    // commands offered while ready is low
    e            = errors;
    backpressure = 0;
    ids.delete();
    ids.push_back(new_job(0, 1'b0, 2, 1'b1));
    ids.push_back(new_job(15, 1'b1, 2, 1'b1));
    ids.push_back(new_job(0, 1'b0, 1, 1'b0));
    ids.push_back(new_job(14, 1'b1, 2, 1'b1));
    ids.push_back(new_job(1, 1'b0, 2, 1'b1));
    ids.push_back(new_job(7, 1'b1, 1, 1'b0));
    valid_wait_cycles = 0;
    run_jobs(ids);
    if (valid_wait_cycles == 0) fail("no command offered while ready was low");
    finish_test("q_change_busy", e);
    backpressure  = 20;

    // team codes, cap 10 with the check-only pass, GF(32) back to back and
    // after a GF(4) job. A GF(4) job after a GF(32) job may wait D32 more.
    e             = errors;
    row_ready_pct = 100;
    backpressure  = 0;
    ids.delete();
    for (int n = 0; n < 6; n++) begin
      id = new_job((n == 2 || n == 3) ? 3 : 7, n[0], 10, 1'b1);
      set_iter(id, 10, 1'b1, 1'b1);
      set_iter(id, 11, 1'b1, 1'b0);
      ids.push_back(id);
    end
    run_jobs(ids);
    foreach (ids[n]) begin
      longint took;
      int     bound;
      bit     q32;
      bit     after_q32;
      q32       = jobs[ids[n]].cmd.hdr.q32;
      took      = jobs[ids[n]].done_cycle - jobs[ids[n]].accept_cycle;
      after_q32 = n > 0 && jobs[ids[n-1]].cmd.hdr.q32 && !q32;
      bound     = decode_bound(jobs[ids[n]].cmd) + (after_q32 ? DEC32_DEPTH : 0);
      $display("%s team code, cap 10 with the check-only pass: %0d cycles, bound %0d",
               q32 ? "GF(32)" : after_q32 ? "GF(4) after GF(32)" : "GF(4)", took, bound);
      if (took > bound) fail("decode time above the bound");
    end
    finish_test("decode_time", e);

    // the same with every rule on, none of which can fire by the cap
    e = errors;
    ids.delete();
    for (int n = 0; n < 6; n++) begin
      id = new_job((n == 2 || n == 3) ? 3 : 7, n[0], 10, 1'b1);
      set_rules(id, 15, 15, 31, 0);
      for (int k = 1; k < 10; k++) set_unsat(id, k, 5, 1'b1);
      set_iter(id, 10, 1'b1, 1'b1);
      set_iter(id, 11, 1'b1, 1'b0);
      ids.push_back(id);
    end
    run_jobs(ids);
    foreach (ids[n]) begin
      longint took;
      int     bound;
      bit     q32;
      bit     after_q32;
      if (jobs[ids[n]].exp_rule != RULE_NONE || jobs[ids[n]].exp_iters != 10) begin
        fail($sformatf("job %0d does not run to the cap", ids[n]));
      end
      q32       = jobs[ids[n]].cmd.hdr.q32;
      took      = jobs[ids[n]].done_cycle - jobs[ids[n]].accept_cycle;
      after_q32 = n > 0 && jobs[ids[n-1]].cmd.hdr.q32 && !q32;
      bound     = decode_bound(jobs[ids[n]].cmd) + (after_q32 ? DEC32_DEPTH : 0);
      $display("%s team code, cap 10, rules on: %0d cycles, bound %0d",
               q32 ? "GF(32)" : after_q32 ? "GF(4) after GF(32)" : "GF(4)", took, bound);
      if (took > bound) fail("decode time above the bound");
    end
    finish_test("decode_time_rules", e);
    row_ready_pct = 70;
    backpressure  = 20;

    // stall window 2: U 10 8 9 8 stays at the lowest U 8 for two iterations
    e             = errors;
    id            = new_job(0, 1'b0, 8, 1'b0);
    set_rules(id, 2, 0, 0, 0);
    set_unsat(id, 1, 10, 1'b1);
    set_unsat(id, 2, 8, 1'b1);
    set_unsat(id, 3, 9, 1'b1);
    set_unsat(id, 4, 8, 1'b0);
    run_rule_job(id, RULE_STALL, 1'b0, 1'b0);
    id = new_job(0, 1'b1, 8, 1'b0);
    set_rules(id, 2, 0, 0, 0);
    set_unsat(id, 1, 10, 1'b1);
    set_unsat(id, 2, 8, 1'b1);
    set_unsat(id, 3, 9, 1'b1);
    set_unsat(id, 4, 7, 1'b1);
    set_unsat(id, 5, 9, 1'b1);
    set_unsat(id, 6, 8, 1'b1);
    set_unsat(id, 9, 0, 1'b0);
    run_rule_job(id, RULE_STALL, 1'b1, 1'b1);
    finish_test("rule_stall", e);

    // threshold at iteration 3: U equal to T goes on, U above T stops, with
    // a changed decision and a failing check-only pass
    e  = errors;
    id = new_job(4, 1'b0, 6, 1'b0);
    set_rules(id, 0, 0, 3, 6);
    for (int k = 1; k <= 6; k++) set_unsat(id, k, 6, 1'b1);
    set_unsat(id, 6, 0, 1'b1);
    set_unsat(id, 7, 0, 1'b0);
    run_rule_job(id, RULE_NONE, 1'b0, 1'b1);
    id = new_job(4, 1'b1, 6, 1'b0);
    set_rules(id, 0, 0, 3, 5);
    for (int k = 1; k <= 6; k++) set_unsat(id, k, 6, 1'b1);
    set_unsat(id, 7, 2, 1'b0);
    run_rule_job(id, RULE_THRESHOLD, 1'b1, 1'b0);
    finish_test("rule_threshold", e);

    // frozen count 3: no change in iterations 2 to 4
    e  = errors;
    id = new_job(2, 1'b0, 7, 1'b0);
    set_rules(id, 0, 3, 0, 0);
    set_unsat(id, 1, 4, 1'b1);
    set_unsat(id, 2, 4, 1'b0);
    set_unsat(id, 3, 3, 1'b0);
    set_unsat(id, 4, 5, 1'b0);
    run_rule_job(id, RULE_FROZEN, 1'b0, 1'b0);
    finish_test("rule_frozen", e);

    // no rule with U = 0: frozen count 1 and early termination off, then a
    // stall window 1 that holds at U = 0 and fires at the next U above 0
    e  = errors;
    id = new_job(0, 1'b0, 5, 1'b1);
    set_rules(id, 0, 1, 0, 0);
    set_unsat(id, 1, 0, 1'b0);
    set_unsat(id, 2, 3, 1'b0);
    run_rule_job(id, RULE_FROZEN, 1'b0, 1'b0);
    id = new_job(0, 1'b1, 5, 1'b0);
    set_rules(id, 1, 0, 0, 0);
    set_unsat(id, 1, 0, 1'b1);
    set_unsat(id, 2, 0, 1'b1);
    set_unsat(id, 3, 4, 1'b1);
    set_unsat(id, 6, 0, 1'b0);
    run_rule_job(id, RULE_STALL, 1'b1, 1'b1);
    finish_test("rule_zero_unsat", e);

    // success and a rule in one iteration: the success wins
    e  = errors;
    id = new_job(0, 1'b0, 5, 1'b0);
    set_rules(id, 1, 1, 2, 0);
    set_unsat(id, 1, 2, 1'b1);
    set_unsat(id, 2, 0, 1'b0);
    run_rule_job(id, RULE_NONE, 1'b0, 1'b1);
    finish_test("rule_vs_success", e);

    // cap and a rule in one iteration: the cap wins, with and without the
    // check-only pass
    e  = errors;
    id = new_job(0, 1'b0, 3, 1'b0);
    set_rules(id, 1, 1, 3, 0);
    set_unsat(id, 1, 7, 1'b1);
    set_unsat(id, 2, 6, 1'b1);
    set_unsat(id, 3, 6, 1'b0);
    run_rule_job(id, RULE_NONE, 1'b0, 1'b0);
    id = new_job(0, 1'b1, 3, 1'b0);
    set_rules(id, 1, 0, 3, 0);
    set_unsat(id, 1, 7, 1'b1);
    set_unsat(id, 2, 6, 1'b1);
    set_unsat(id, 3, 6, 1'b1);
    set_unsat(id, 4, 0, 1'b0);
    run_rule_job(id, RULE_NONE, 1'b0, 1'b1);
    finish_test("rule_vs_cap", e);

    // several rules at once: stall first, then threshold, then frozen
    e  = errors;
    id = new_job(4, 1'b0, 6, 1'b0);
    set_rules(id, 1, 1, 2, 0);
    set_unsat(id, 1, 3, 1'b1);
    set_unsat(id, 2, 3, 1'b0);
    run_rule_job(id, RULE_STALL, 1'b0, 1'b0);
    id = new_job(4, 1'b1, 6, 1'b0);
    set_rules(id, 1, 1, 2, 0);
    set_unsat(id, 1, 3, 1'b1);
    set_unsat(id, 2, 2, 1'b0);
    run_rule_job(id, RULE_THRESHOLD, 1'b0, 1'b0);
    id = new_job(4, 1'b0, 6, 1'b0);
    set_rules(id, 1, 1, 2, 9);
    set_unsat(id, 1, 3, 1'b1);
    set_unsat(id, 2, 2, 1'b0);
    run_rule_job(id, RULE_FROZEN, 1'b0, 1'b0);
    finish_test("rule_several", e);

    // every check of a six-row Z = 160 code unsatisfied: U = 960 is above a
    // threshold of 959 and not above 960
    e  = errors;
    id = new_job(6, 1'b0, 3, 1'b0);
    set_rules(id, 0, 0, 1, 959);
    set_unsat(id, 1, 960, 1'b0);
    run_rule_job(id, RULE_THRESHOLD, 1'b0, 1'b0);
    id = new_job(6, 1'b1, 2, 1'b0);
    set_rules(id, 0, 0, 1, 960);
    set_unsat(id, 1, 960, 1'b1);
    set_unsat(id, 2, 960, 1'b0);
    run_rule_job(id, RULE_NONE, 1'b0, 1'b0);
    finish_test("rule_unsat_max", e);

    // GF(32): a stall with the check-only pass, a threshold stop, and one
    // block row at Z = 8 with a threshold stop and the check-only pass
    e  = errors;
    id = new_job(15, 1'b0, 6, 1'b0);
    set_rules(id, 1, 0, 0, 0);
    set_unsat(id, 1, 9, 1'b1);
    set_unsat(id, 2, 9, 1'b1);
    set_unsat(id, 7, 0, 1'b0);
    run_rule_job(id, RULE_STALL, 1'b1, 1'b1);
    id = new_job(15, 1'b1, 6, 1'b0);
    set_rules(id, 0, 0, 2, 1);
    set_unsat(id, 1, 9, 1'b1);
    set_unsat(id, 2, 2, 1'b0);
    run_rule_job(id, RULE_THRESHOLD, 1'b0, 1'b0);
    id = new_job(14, 1'b0, 3, 1'b0);
    set_rules(id, 0, 0, 2, 0);
    set_unsat(id, 1, 1, 1'b1);
    set_unsat(id, 2, 1, 1'b1);
    set_unsat(id, 4, 0, 1'b0);
    run_rule_job(id, RULE_THRESHOLD, 1'b1, 1'b1);
    finish_test("q32_rules", e);

    // one block row at Z = 8, a rule with a change one iteration before the
    // cap, where the front can reach the check-only pass of the cap first
    e = errors;
    for (int n = 0; n < 4; n++) begin
      id = new_job(n < 2 ? 1 : 2, n[0], 3, 1'b0);
      set_rules(id, 0, 0, 2, 0);
      set_unsat(id, 1, 1, 1'b1);
      set_unsat(id, 2, 1, 1'b1);
      set_unsat(id, 3, 1, 1'b1);
      set_unsat(id, 4, n < 2 ? 0 : 1, 1'b0);
      run_rule_job(id, RULE_THRESHOLD, 1'b1, n < 2);
    end
    finish_test("rule_before_cap", e);

    // rows whose columns no group of the next layer or iteration shares, so
    // that no interlock wait covers the iteration boundary, in GF(4) and in
    // GF(32): the rule decision must reach the squash by the extra cycle
    e = errors;
    make_code(12, 160, 2, 1, 1'b1, 1'b0);
    make_code(13, 32, 4, 2, 1'b1, 1'b1);
    for (int l = 0; l < MAX_ROWS; l++) begin
      for (int j = 0; j < MAX_COLS; j++) begin
        codes[12].rows[l][j].shift   = '0;
        codes[13].rows[l][j].shift   = '0;
        codes[13].rows[l][j].present = (l == 0 && j < 2) || (l == 1 && (j == 2 || j == 3));
      end
    end
    for (int n = 0; n < 6; n++) begin
      id = new_job(n < 3 ? 12 : 13, n[0], 4, 1'b0);
      set_rules(id, 0, n % 3 == 2 ? 1 : 0, n % 3 == 2 ? 0 : 2, 0);
      set_unsat(id, 1, 3, 1'b1);
      set_unsat(id, 2, 3, n % 3 == 0);
      set_unsat(id, 5, 0, 1'b0);
      run_rule_job(id, n % 3 == 2 ? RULE_FROZEN : RULE_THRESHOLD, n % 3 == 0, n % 3 == 0);
    end
    finish_test("rule_free_boundary", e);

    // random codes, flags and options. Jobs in a row alternate contexts,
    // because a context is handed to the decoder only once its previous job
    // has completed.
    e = errors;
    for (int r = 0; r < 6; r++) begin
      int z;
      bit q32;
      q32 = (r >= 3);
      z   = 8 * $urandom_range(q32 ? 4 : 6, 1);
      make_code(8 + r, z, $urandom_range(8, 2), $urandom_range(MAX_ROWS, 1), $urandom_range(1),
                q32);
    end
    ids.delete();
    for (int n = 0; n < 24; n++) begin
      int cap;
      cap = $urandom_range(5, 1);
      id  = new_job(8 + $urandom_range(5), n[0], cap, $urandom_range(3) == 0);
      for (int k = 1; k <= cap + 1; k++)
      set_iter(id, k, $urandom_range(2) != 0, $urandom_range(2) == 0);
      ids.push_back(id);
    end
    run_jobs(ids);
    finish_test("random_jobs", e);

    // random rules and counts, rules off in a quarter of the jobs
    e = errors;
    ids.delete();
    for (int n = 0; n < 48; n++) begin
      int cap;
      int n_checks;
      cap      = $urandom_range(8, 1);
      id       = new_job(8 + $urandom_range(5), n[0], cap, $urandom_range(3) == 0);
      n_checks = int'(jobs[id].cmd.hdr.mb) * int'(jobs[id].cmd.hdr.z);
      if ($urandom_range(3) != 0) begin
        set_rules(id, $urandom_range(3) == 0 ? 0 : $urandom_range(4, 1), $urandom_range(2
                  ) == 0 ? 0 : $urandom_range(4, 1), $urandom_range(2) == 0 ? 0 : $urandom_range(
                  cap + 1, 1), $urandom_range(6));
      end
      for (int k = 1; k <= cap + 1; k++) begin
        set_unsat(id, k, $urandom_range(3) == 0 ? 0 : $urandom_range(k > 1 ? 8 : n_checks, 1),
                  $urandom_range(1) == 0);
      end
      ids.push_back(id);
    end
    run_jobs(ids);
    begin
      int stops  [4];
      int passes;
      stops  = '{default: 0};
      passes = 0;
      foreach (ids[n]) begin
        stops[int'(jobs[ids[n]].exp_rule)]++;
        passes += jobs[ids[n]].exp_restart;
      end
      $display("random rule jobs: %0d stall, %0d threshold, %0d frozen, %0d with the pass",
               stops[RULE_STALL], stops[RULE_THRESHOLD], stops[RULE_FROZEN], passes);
      if (stops[RULE_STALL] == 0 || stops[RULE_THRESHOLD] == 0 || stops[RULE_FROZEN] == 0
          || passes == 0) begin
        fail("a rule or the check-only pass after one never came up");
      end
    end
    finish_test("random_rules", e);

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("scheduler unit test failed");
    $finish;
  end

endmodule
