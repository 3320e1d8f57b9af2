// =============================================================================
// tb_harq.sv : HARQ process unit test
// =============================================================================

`timescale 1ns / 1ps

module tb;
  import erw_pkg::*;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b1;

  always #1 clk_i = !clk_i;

  // ===========================================================================
  // Design under test
  // ===========================================================================

  logic [            1:0]                  w_valid;
  logic [            1:0]                  w_ready;
  logic [     PROC_W-1:0]                  w_proc;
  logic                                    w_q32;
  logic [            1:0][HARQ_ROW_AW-1:0] w_row;
  logic [            1:0][      LANES-1:0] w_lane_en;
  logic [            1:0][      LANES-1:0] w_add;
  logic [            1:0][ HARQ_ROW_W-1:0] w_data;
  logic [            1:0]                  c_valid;
  logic [            1:0][HARQ_ROW_AW-1:0] c_row;
  logic [            1:0][      LANES-1:0] c_lane_en;
  logic [            1:0][ HARQ_ROW_W-1:0] c_data;
  logic                                    ld_start;
  logic [     PROC_W-1:0]                  ld_proc;
  logic [  HARQ_ROW_AW:0]                  ld_rows;
  logic                                    ld_busy;
  logic                                    ld_done;
  logic                                    hl_valid;
  logic [HARQ_ROW_AW-1:0]                  hl_row;
  logic [HARQ_MACROS-1:0]                  hl_row_en;
  logic [HARQ_MACROS-1:0][ HARQ_ROW_W-1:0] hl_data;
  logic                                    frm_end;
  logic [     PROC_W-1:0]                  frm_proc;
  logic                                    frm_ok;
  logic                                    frm_q32;
  logic [        Z_W-1:0]                  frm_z;
  logic [      POS_W-1:0]                  frm_n;
  logic [   NUM_PROC-1:0]                  clear;
  logic [   NUM_PROC-1:0]                  proc_valid;
  logic [   NUM_PROC-1:0]                  proc_q32;
  logic [   NUM_PROC-1:0][        Z_W-1:0] proc_z;
  logic [   NUM_PROC-1:0][      POS_W-1:0] proc_n;

  erw_harq u_dut (
    .clk_i      (clk_i),
    .arst_ni    (rst_ni),
    .w_valid_i  (w_valid),
    .w_ready_o  (w_ready),
    .w_proc_i   (w_proc),
    .w_q32_i    (w_q32),
    .w_row_i    (w_row),
    .w_lane_en_i(w_lane_en),
    .w_add_i    (w_add),
    .w_data_i   (w_data),
    .c_valid_o  (c_valid),
    .c_row_o    (c_row),
    .c_lane_en_o(c_lane_en),
    .c_data_o   (c_data),
    .ld_start_i (ld_start),
    .ld_proc_i  (ld_proc),
    .ld_rows_i  (ld_rows),
    .ld_busy_o  (ld_busy),
    .ld_done_o  (ld_done),
    .hl_valid_o (hl_valid),
    .hl_row_o   (hl_row),
    .hl_row_en_o(hl_row_en),
    .hl_data_o  (hl_data),
    .frm_end_i  (frm_end),
    .frm_proc_i (frm_proc),
    .frm_ok_i   (frm_ok),
    .frm_q32_i  (frm_q32),
    .frm_z_i    (frm_z),
    .frm_n_i    (frm_n),
    .clear_i    (clear),
    .valid_o    (proc_valid),
    .q32_o      (proc_q32),
    .z_o        (proc_z),
    .n_o        (proc_n)
  );

  // ===========================================================================
  // Reference model
  // ===========================================================================

  typedef int unsigned cost_vec_t[];

  logic [ HARQ_ROW_W-1:0] model_mem   [NUM_PROC][HARQ_ROWS];
  logic [ HARQ_ROW_W-1:0] expect_q    [       2][        $];
  logic [HARQ_ROW_AW-1:0] expect_row_q[       2][        $];

  int                     errors = 0;
  int                     checks = 0;

  // Symbol of q entries at bit offset base: byte 0 is z, byte e the cost of z xor e
  function automatic cost_vec_t sym_costs(input logic [HARQ_ROW_W-1:0] row, input int base,
                                          input int q);
    cost_vec_t cost;
    int        z;
    cost    = new[q];
    z       = int'(row[base+:8]) & (q - 1);
    cost[z] = 0;
    for (int e = 1; e < q; e++) cost[z^e] = row[base+8*e+:8];
    return cost;
  endfunction

  function automatic void put_sym(inout logic [HARQ_ROW_W-1:0] row, input int base,
                                  input cost_vec_t cost);
    int q;
    int z;
    q = cost.size();
    z = -1;
    for (int a = 0; a < q; a++) begin
      if (cost[a] == 0 && z < 0) z = a;
    end
    row[base+:8] = 8'(z);
    for (int e = 1; e < q; e++) row[base+8*e+:8] = 8'(cost[z^e]);
  endfunction

  // Both vectors normalized, summed, normalized again and saturated at 255
  function automatic cost_vec_t combine(input cost_vec_t a, input cost_vec_t b);
    cost_vec_t   sum;
    int unsigned lowest;
    sum    = new[a.size()];
    lowest = 'hFFFF;
    for (int i = 0; i < a.size(); i++) begin
      sum[i] = a[i] + b[i];
      if (sum[i] < lowest) lowest = sum[i];
    end
    for (int i = 0; i < a.size(); i++) begin
      sum[i] = sum[i] - lowest;
      if (sum[i] > 255) sum[i] = 255;
    end
    return sum;
  endfunction

  function automatic logic [HARQ_ROW_W-1:0] model_write(
    input int proc, input bit q32, input int row, input logic [7:0] lane_en, input logic [7:0] add,
    input logic [HARQ_ROW_W-1:0] data);
    logic [HARQ_ROW_W-1:0] result;
    result = model_mem[proc][row];
    if (q32) begin
      if (lane_en[0]) begin
        if (add[0]) put_sym(result, 0, combine(sym_costs(result, 0, 32), sym_costs(data, 0, 32)));
        else result = data;
      end
    end else begin
      for (int l = 0; l < LANES; l++) begin
        if (lane_en[l]) begin
          if (add[l]) begin
            put_sym(result, 32 * l, combine(sym_costs(result, 32 * l, 4), sym_costs(data, 32 * l, 4)
                    ));
          end else begin
            result[32*l+:32] = data[32*l+:32];
          end
        end
      end
    end
    model_mem[proc][row] = result;
    return result;
  endfunction

  // ===========================================================================
  // Stimulus helpers
  // ===========================================================================

  // A normalized symbol; big selects costs near the top of the range
  function automatic logic [HARQ_ROW_W-1:0] rand_row(input bit q32, input bit big);
    logic      [HARQ_ROW_W-1:0] row;
    cost_vec_t                  cost;
    int                         q;
    row = '0;
    q   = q32 ? 32 : 4;
    for (int l = 0; l < (q32 ? 1 : LANES); l++) begin
      cost = new[q];
      for (int a = 0; a < q; a++) begin
        cost[a] = big ? 150 + $urandom_range(105) : $urandom_range(255);
      end
      cost[$urandom_range(q-1)] = 0;
      put_sym(row, 32 * l, combine(cost, zero_vec(q)));
    end
    return row;
  endfunction

  function automatic cost_vec_t zero_vec(input int q);
    cost_vec_t v;
    v = new[q];
    foreach (v[i]) v[i] = 0;
    return v;
  endfunction

  task automatic write_row(input int proc, input bit q32, input int row, input logic [7:0] lane_en,
                           input logic [7:0] add, input logic [HARQ_ROW_W-1:0] data);
    @(negedge clk_i);
    w_valid[0]   = 1'b1;
    w_proc       = PROC_W'(proc);
    w_q32        = q32;
    w_row[0]     = HARQ_ROW_AW'(row);
    w_lane_en[0] = lane_en;
    w_add[0]     = add;
    w_data[0]    = data;
    @(posedge clk_i);
    while (!w_ready[0]) @(posedge clk_i);
    expect_q[0].push_back(model_write(proc, q32, row, lane_en, add, data));
    expect_row_q[0].push_back(HARQ_ROW_AW'(row));
    @(negedge clk_i);
    w_valid[0] = 1'b0;
  endtask

  // Two rows offered together, called at a falling edge. Port 0 is taken
  // first when both go at once.
  task automatic write_pair(input int proc, input int row0, input int row1, input bit q32,
                            input int lanes0 = -1, input int lanes1 = -1);
    logic [1:0] pending;
    int         rows    [2];
    logic [7:0] lane_en [2];
    logic [7:0] add     [2];
    rows   = '{row0, row1};
    w_proc = PROC_W'(proc);
    w_q32  = q32;
    for (int k = 0; k < 2; k++) begin
      lane_en[k] = q32 ? 8'h01 : 8'($urandom_range(1, 255));
      if (!q32 && k == 0 && lanes0 >= 0) lane_en[k] = 8'(lanes0);
      if (!q32 && k == 1 && lanes1 >= 0) lane_en[k] = 8'(lanes1);
      add[k]       = q32 ? 8'($urandom_range(1)) : 8'($urandom_range(255));
      w_valid[k]   = 1'b1;
      w_row[k]     = HARQ_ROW_AW'(rows[k]);
      w_lane_en[k] = lane_en[k];
      w_add[k]     = add[k];
      w_data[k]    = rand_row(q32, 1'b1);
    end
    pending = 2'b11;
    while (pending != '0) begin
      @(posedge clk_i);
      for (int k = 0; k < 2; k++) begin
        if (pending[k] && w_ready[k]) begin
          expect_q[k].push_back(model_write(proc, q32, rows[k], lane_en[k], add[k], w_data[k]));
          expect_row_q[k].push_back(HARQ_ROW_AW'(rows[k]));
          pending[k] = 1'b0;
        end
      end
      @(negedge clk_i);
      w_valid = pending;
    end
  endtask

  // Context output in write order on each port
  always @(posedge clk_i) begin
    for (int k = 0; k < 2; k++) begin
      if (rst_ni && c_valid[k]) begin
        checks++;
        if (expect_q[k].size() == 0) begin
          errors++;
          $display("[%0t] context row without a write on port %0d", $time, k);
        end else begin
          logic [ HARQ_ROW_W-1:0] exp_data;
          logic [HARQ_ROW_AW-1:0] exp_row;
          exp_data = expect_q[k].pop_front();
          exp_row  = expect_row_q[k].pop_front();
          if (c_data[k] !== exp_data || c_row[k] !== exp_row) begin
            errors++;
            $display("[%0t] port %0d row %0d: got %h, expected %h", $time, k, c_row[k], c_data[k],
                     exp_data);
          end
        end
      end
    end
  end

  // ===========================================================================
  // Port timing
  // ===========================================================================

  // The intake keeps the place of each write until its context row, so the
  // row must come no sooner than HARQ_CTX_LAT cycles after the write is
  // taken, and a port holds at most HARQ_CTX_LAT + 1 writes at once
  int cycle_count = 0;
  int taken_cycle_q    [2][$];
  int soonest_rows = 0;
  int most_held = 0;
  int load_overlap = 0;

  always @(posedge clk_i) begin
    cycle_count++;
    if (rst_ni) begin
      for (int k = 0; k < 2; k++) begin
        if (c_valid[k] && taken_cycle_q[k].size() != 0) begin
          int latency;
          latency = cycle_count - taken_cycle_q[k].pop_front();
          if (latency == HARQ_CTX_LAT) soonest_rows++;
          if (latency < HARQ_CTX_LAT) begin
            errors++;
            $display("[%0t] port %0d context row after %0d cycles", $time, k, latency);
          end
        end
        if (w_valid[k] && w_ready[k]) taken_cycle_q[k].push_back(cycle_count);
        if (taken_cycle_q[k].size() > most_held) most_held = taken_cycle_q[k].size();
        if (taken_cycle_q[k].size() > HARQ_CTX_LAT + 1) begin
          errors++;
          $display("[%0t] port %0d holds %0d writes", $time, k, taken_cycle_q[k].size());
        end
      end
      if (hl_valid && taken_cycle_q[0].size() + taken_cycle_q[1].size() != 0) load_overlap++;
    end
  end

  // ===========================================================================
  // Macro accesses
  // ===========================================================================

  // Each taken write is followed to its macro: the first row read of its
  // process and row is its own, and the first macro write its result. A read
  // that meets an earlier write of a shared lane still on its way is stale.
  typedef struct {
    logic [7:0] lanes;
    bit         q32;
    bit         read;
  } flight_t;

  flight_t flight_q         [NUM_PROC*HARQ_ROWS][$];
  int      macro_reads = 0;
  int      macro_writes = 0;
  int      stale_reads = 0;
  int      busy_reads = 0;

  task automatic flight_clear();
    for (int i = 0; i < NUM_PROC * HARQ_ROWS; i++) flight_q[i].delete();
    taken_cycle_q[0].delete();
    taken_cycle_q[1].delete();
  endtask

  always @(posedge clk_i) begin
    if (rst_ni) begin
      for (int k = 0; k < 2; k++) begin
        if (w_valid[k] && w_ready[k]) begin
          flight_q[int'(w_proc)*HARQ_ROWS+int'(w_row[k])].push_back('{w_lane_en[k], w_q32, 1'b0});
        end
      end
    end
  end

  function automatic void macro_access(input int proc, input int row, input bit write,
                                       input bit load);
    int key;
    int own;
    key = proc * HARQ_ROWS + row;
    if (load) begin
      if (flight_q[key].size() != 0) begin
        errors++;
        $display("[%0t] load reads process %0d row %0d with a write in flight", $time, proc, row);
      end
    end else if (write) begin
      macro_writes++;
      if (flight_q[key].size() == 0 || !flight_q[key][0].read) begin
        errors++;
        $display("[%0t] macro write of process %0d row %0d before its read", $time, proc, row);
      end else begin
        void'(flight_q[key].pop_front());
      end
    end else begin
      macro_reads++;
      own = -1;
      foreach (flight_q[key][i]) begin
        if (own < 0 && !flight_q[key][i].read) own = i;
      end
      if (own < 0) begin
        errors++;
        $display("[%0t] macro read of process %0d row %0d without a write", $time, proc, row);
      end else begin
        if (own > 0) busy_reads++;
        for (int i = 0; i < own; i++) begin
          if (flight_q[key][i].q32 || flight_q[key][own].q32 ||
              (flight_q[key][i].lanes & flight_q[key][own].lanes) != '0) begin
            stale_reads++;
            errors++;
            $display("[%0t] process %0d row %0d read before an earlier write of its lanes", $time,
                     proc, row);
          end
        end
        flight_q[key][own].read = 1'b1;
      end
    end
  endfunction

  for (genvar m = 0; m < HARQ_MACROS; m++) begin : g_watch_region
    for (genvar p = 0; p < NUM_PROC; p++) begin : g_watch_proc
      always @(posedge clk_i) begin
        if (rst_ni && u_dut.g_region[m].u_region.g_proc[p].en_q) begin
          macro_access(p, int'(u_dut.g_region[m].u_region.g_proc[p].addr_q) * HARQ_MACROS + m,
                       u_dut.g_region[m].u_region.g_proc[p].we_q,
                       u_dut.g_region[m].u_region.g_proc[p].ld_req_q);
        end
      end
    end
  end

  // Every write has come back, and its row reaches the macro two cycles
  // after its context output
  task automatic drain();
    repeat (2) @(posedge clk_i);
    while (expect_q[0].size() != 0 || expect_q[1].size() != 0) @(posedge clk_i);
    repeat (4) @(posedge clk_i);
  endtask

  int load_cycles;

  task automatic load_check(input int proc, input int rows);
    int seen;
    int start;
    @(negedge clk_i);
    ld_start = 1'b1;
    ld_proc  = PROC_W'(proc);
    ld_rows  = (HARQ_ROW_AW + 1)'(rows);
    start    = 0;
    seen     = 0;
    @(negedge clk_i);
    ld_start    = 1'b0;
    load_cycles = 1;
    while (1) begin
      if (hl_valid) begin
        for (int m = 0; m < HARQ_MACROS; m++) begin
          if (hl_row_en[m]) begin
            checks++;
            seen++;
            if (hl_data[m] !== model_mem[proc][int'(hl_row)+m]) begin
              errors++;
              $display("[%0t] load process %0d row %0d: got %h, expected %h", $time, proc,
                       int'(hl_row) + m, hl_data[m], model_mem[proc][int'(hl_row)+m]);
            end
          end
        end
      end
      if (ld_done) break;
      @(negedge clk_i);
      load_cycles++;
    end
    if (seen != rows) begin
      errors++;
      $display("load of %0d rows delivered %0d", rows, seen);
    end
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================

  task automatic fill(input int proc, input bit q32, input int rows, input bit big);
    for (int r = 0; r < rows; r++) begin
      write_row(proc, q32, r, q32 ? 8'h01 : 8'hFF, 8'h00, rand_row(q32, big));
    end
  endtask

  task automatic test_combine(input bit q32, input bit big, input int proc, input int rows,
                              input int writes);
    fill(proc, q32, rows, big);
    for (int i = 0; i < writes; i++) begin
      logic [7:0] lane_en;
      logic [7:0] add;
      lane_en = q32 ? 8'h01 : 8'($urandom_range(1, 255));
      add     = 8'($urandom_range(255));
      if (q32) add[7:1] = '0;
      write_row(proc, q32, $urandom_range(rows - 1), lane_en, add, rand_row(q32, big));
    end
    drain();
    load_check(proc, rows);
  endtask

  // Back-to-back rows with a repeat of the row in flight
  task automatic test_stream(input int proc);
    fill(proc, 1'b0, 64, 1'b0);
    fork
      begin
        for (int i = 0; i < 200; i++) begin
          int row;
          row = (i % 5 == 4) ? (i - 1) % 64 : i % 64;
          write_row(proc, 1'b0, row, 8'($urandom_range(1, 255)), 8'hFF, rand_row(1'b0, 1'b1));
        end
      end
    join
    drain();
    load_check(proc, 64);
  endtask

  // Both ports busy, rows from a small window so that they collide
  int pair_cycles;

  task automatic test_dual(input int proc, input bit q32);
    int start;
    fill(proc, q32, 32, 1'b0);
    drain();
    @(negedge clk_i);
    start = $time;
    for (int i = 0; i < 150; i++) begin
      int row0;
      row0 = (2 * i) % 32;
      if (i % 7 == 6) begin
        write_pair(proc, $urandom_range(31), $urandom_range(31), q32);
      end else begin
        write_pair(proc, row0, row0 + 1, q32);
      end
    end
    pair_cycles = ($time - start) / 2;
    drain();
    load_check(proc, 32);
  endtask

  // Chunks of eight symbols that start at lane 5 split every word over two
  // cycles, which must not slow the stream
  int split_cycles;

  task automatic test_split(input int proc);
    int start;
    fill(proc, 1'b0, 64, 1'b0);
    drain();
    @(negedge clk_i);
    start = $time;
    for (int i = 0; i < 60; i++) begin
      write_pair(proc, i, i + 1, 1'b0, 8'hE0, 8'h1F);
    end
    split_cycles = ($time - start) / 2;
    drain();
    load_check(proc, 64);
  endtask

  // Repeated large costs never wrap
  task automatic test_saturation(input int proc);
    logic      [HARQ_ROW_W-1:0] row;
    cost_vec_t                  cost;
    row = '0;
    for (int l = 0; l < LANES; l++) begin
      cost = new[4];
      cost = '{0, 200, 250, 255};
      put_sym(row, 32 * l, cost);
    end
    write_row(proc, 1'b0, 0, 8'hFF, 8'h00, row);
    for (int i = 0; i < 6; i++) write_row(proc, 1'b0, 0, 8'hFF, 8'hFF, row);

    // Stored (0, 90, 200, 250) plus received (150, 160, 230, 240) after
    // normalization gives (0, 100, 255, 255)
    put_sym(row, 0, '{0, 90, 200, 250});
    write_row(proc, 1'b0, 1, 8'hFF, 8'h00, row);
    put_sym(row, 0, '{0, 10, 80, 90});
    write_row(proc, 1'b0, 1, 8'h01, 8'h01, row);
    drain();
    load_check(proc, 2);
    checks += 2;
    if (model_mem[proc][0][31:0] != {8'd255, 8'd255, 8'd255, 8'd0}) begin
      errors++;
      $display("saturated symbol %h", model_mem[proc][0][31:0]);
    end
    if (model_mem[proc][1][31:0] != {8'd255, 8'd255, 8'd100, 8'd0}) begin
      errors++;
      $display("combined symbol %h", model_mem[proc][1][31:0]);
    end
  endtask

  // Back-to-back writes of one row from both ports and of rows of one macro
  // group, with random gaps in valid and the store's ready held low by
  // its busy rows. Each condition is counted and must be reached.
  int same_pairs;
  int row_repeats;
  int cross_repeats;
  int group_repeats;
  int stall_cycles;
  int gap_cycles;

  typedef struct {
    int cycle;
    int port;
    int row;
  } taken_t;

  task automatic test_conflict(input int proc, input bit q32, input int ops);
    int           group_rows[5];
    taken_t       taken     [$];
    logic   [1:0] pending;
    int           rows      [2];
    logic   [7:0] lane_en   [2];
    logic   [7:0] add       [2];
    fill(proc, q32, 32, 1'b0);
    drain();
    group_rows = '{3, 11, 19, 27, 4};
    @(negedge clk_i);
    for (int i = 0; i < ops; i++) begin
      while ($urandom_range(
        3
      ) == 0) begin
        gap_cycles++;
        @(negedge clk_i);
      end
      w_proc  = PROC_W'(proc);
      w_q32   = q32;
      pending = $urandom_range(3) == 0 ? 2'(1 << $urandom_range(1)) : 2'b11;
      for (int k = 0; k < 2; k++) begin
        rows[k] = group_rows[$urandom_range(4)];
        if (k == 1 && $urandom_range(2) == 0) rows[1] = rows[0];
        lane_en[k]   = q32 ? 8'h01 : 8'($urandom_range(1, 255));
        add[k]       = q32 ? 8'($urandom_range(1)) : 8'($urandom_range(255));
        w_row[k]     = HARQ_ROW_AW'(rows[k]);
        w_lane_en[k] = lane_en[k];
        w_add[k]     = add[k];
        w_data[k]    = rand_row(q32, $urandom_range(1));
      end
      w_valid = pending;
      while (pending != '0) begin
        @(posedge clk_i);
        if ((pending & ~w_ready) != '0) stall_cycles++;
        if (&(pending & w_ready) && rows[0] == rows[1]) same_pairs++;
        for (int k = 0; k < 2; k++) begin
          if (pending[k] && w_ready[k]) begin
            int cycle;
            cycle = int'($time / 2);
            foreach (taken[t]) begin
              if (cycle - taken[t].cycle <= HARQ_CTX_LAT) begin
                if (taken[t].row == rows[k]) begin
                  row_repeats++;
                  if (taken[t].port != k) cross_repeats++;
                end else if (taken[t].row % HARQ_MACROS == rows[k] % HARQ_MACROS &&
                             cycle - taken[t].cycle <= 1) begin
                  group_repeats++;
                end
              end
            end
            taken.push_back('{cycle, k, rows[k]});
            while (cycle - taken[0].cycle > HARQ_CTX_LAT) void'(taken.pop_front());
            expect_q[k].push_back(model_write(proc, q32, rows[k], lane_en[k], add[k], w_data[k]));
            expect_row_q[k].push_back(HARQ_ROW_AW'(rows[k]));
            pending[k] = 1'b0;
          end
        end
        @(negedge clk_i);
        w_valid = pending;
      end
    end
    drain();
    load_check(proc, 32);
  endtask

  // A load of one process while both ports write another, ending on a
  // group of five rows
  task automatic test_load_busy(input int load_proc, input int write_proc);
    fill(load_proc, 1'b0, 61, 1'b0);
    fill(write_proc, 1'b0, 32, 1'b0);
    drain();
    fork
      begin
        @(negedge clk_i);
        for (int i = 0; i < 60; i++) write_pair(write_proc, (2 * i) % 32, (2 * i + 1) % 32, 1'b0);
      end
      begin
        repeat (6) @(negedge clk_i);
        load_check(load_proc, 61);
      end
    join
    drain();
    load_check(write_proc, 32);
  endtask

  // Reset with rows in flight. The store comes back idle, and the rows that
  // were in flight are written afresh before they are combined again.
  int reset_held;

  task automatic test_reset(input int proc);
    fill(proc, 1'b0, 16, 1'b0);
    drain();
    @(negedge clk_i);
    for (int i = 0; i < 4; i++) write_pair(proc, 2 * i, 2 * i + 9, 1'b0);
    repeat (3) @(negedge clk_i);
    reset_held = taken_cycle_q[0].size() + taken_cycle_q[1].size();
    rst_ni     = 1'b0;
    for (int k = 0; k < 2; k++) begin
      expect_q[k].delete();
      expect_row_q[k].delete();
    end
    flight_clear();
    repeat (3) @(negedge clk_i);
    rst_ni = 1'b1;
    @(negedge clk_i);
    for (int i = 0; i < 30; i++) begin
      checks++;
      if (c_valid != '0 || w_ready != 2'b11 || ld_busy || hl_valid || proc_valid != '0) begin
        errors++;
        $display("[%0t] store not idle after reset: c_valid %b ready %b", $time, c_valid, w_ready);
      end
      @(negedge clk_i);
    end
    fill(proc, 1'b0, 16, 1'b0);
    for (int i = 0; i < 40; i++) begin
      write_row(proc, 1'b0, $urandom_range(15), 8'($urandom_range(1, 255)), 8'hFF, rand_row(
                1'b0, 1'b0));
    end
    drain();
    load_check(proc, 16);
  endtask

  task automatic test_state();
    @(negedge clk_i);
    if (proc_valid != '0) begin
      errors++;
      $display("processes valid after reset");
    end
    frm_end  = 1'b1;
    frm_proc = 3;
    frm_ok   = 1'b1;
    frm_q32  = 1'b0;
    frm_z    = 8'd144;
    frm_n    = 12'd3888;
    @(negedge clk_i);
    frm_proc = 5;
    frm_q32  = 1'b1;
    frm_z    = 8'd32;
    frm_n    = 12'd928;
    @(negedge clk_i);
    frm_end = 1'b0;
    checks++;
    if (proc_valid != 8'b0010_1000 || proc_n[3] != 12'd3888 || proc_z[3] != 8'd144 ||
        !proc_q32[5] || proc_z[5] != 8'd32) begin
      errors++;
      $display("state after two frames: valid %b", proc_valid);
    end

    // Length error on process 3, clear of process 5
    frm_end  = 1'b1;
    frm_proc = 3;
    frm_ok   = 1'b0;
    @(negedge clk_i);
    frm_end = 1'b0;
    clear   = 8'b0010_0000;
    @(negedge clk_i);
    clear = '0;
    checks++;
    if (proc_valid != '0) begin
      errors++;
      $display("state after length error and clear: valid %b", proc_valid);
    end
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    w_valid   = '0;
    w_proc    = '0;
    w_q32     = 1'b0;
    w_row     = '0;
    w_lane_en = '0;
    w_add     = '0;
    w_data    = '0;
    ld_start  = 1'b0;
    ld_proc   = '0;
    ld_rows   = '0;
    frm_end   = 1'b0;
    frm_proc  = '0;
    frm_ok    = 1'b0;
    frm_q32   = 1'b0;
    frm_z     = '0;
    frm_n     = '0;
    clear     = '0;

    // Reset falls before the first rising edge, so the reset registers see it
    #0.5 rst_ni = 1'b0;
    repeat (3) @(posedge clk_i);
    rst_ni = 1'b1;
    repeat (2) @(posedge clk_i);

    test_state();
    test_combine(1'b0, 1'b0, 0, 40, 300);
    test_combine(1'b0, 1'b1, 1, 40, 300);
    test_combine(1'b1, 1'b0, 2, 40, 200);
    test_combine(1'b1, 1'b1, 7, 40, 200);
    test_saturation(4);
    test_stream(6);
    test_dual(3, 1'b0);
    $display("150 row pairs on two ports: %0d cycles", pair_cycles);
    test_dual(2, 1'b1);
    test_split(1);
    $display("60 split row pairs: %0d cycles", split_cycles);
    test_conflict(0, 1'b0, 400);
    test_conflict(2, 1'b1, 300);
    $display("conflicts: %0d same-row pairs, %0d row repeats in flight (%0d across ports),",
             same_pairs, row_repeats, cross_repeats);
    $display("  %0d group repeats, %0d stalled cycles, %0d valid gaps", group_repeats,
             stall_cycles, gap_cycles);
    if (same_pairs < 20 || row_repeats < 100 || cross_repeats < 50 || group_repeats < 50 ||
        stall_cycles < 100 || gap_cycles < 50) begin
      errors++;
      $display("conflict case missed a condition");
    end
    if (split_cycles > 64) begin
      errors++;
      $display("split words stall the stream");
    end

    test_load_busy(3, 6);
    test_reset(4);
    $display("load beside writes: %0d rows out with writes in flight", load_overlap);
    $display("reset with %0d writes in flight", reset_held);
    if (load_overlap < 5 || reset_held == 0) begin
      errors++;
      $display("load or reset case missed its condition");
    end

    // Team GF(4) code: 3,888 symbols in 486 rows, eight rows a cycle after a
    // start of at most 8 cycles
    fill(5, 1'b0, 486, 1'b0);
    drain();
    load_check(5, 486);
    $display("load of 486 rows: %0d cycles", load_cycles);
    if (load_cycles > (486 + HARQ_MACROS - 1) / HARQ_MACROS + 8) begin
      errors++;
      $display("load slower than eight rows a cycle after a start of 8 cycles");
    end

    drain();
    if (expect_q[0].size() != 0 || expect_q[1].size() != 0) begin
      errors++;
      $display("context rows missing");
    end
    $display("context rows: %0d after %0d cycles, at most %0d writes held on a port", soonest_rows,
             HARQ_CTX_LAT, most_held);
    $display("macro rows: %0d read, %0d written, %0d stale, %0d read beside a write in flight",
             macro_reads, macro_writes, stale_reads, busy_reads);
    if (soonest_rows == 0 || macro_reads < 1000 || macro_writes < 1000) begin
      errors++;
      $display("port timing or macro watch saw nothing");
    end
    $display("%0d checks, %0d errors", checks, errors);
    if (errors == 0) begin
      $display("1 passed, 0 failed");
    end else begin
      $display("0 passed, 1 failed");
      $error("HARQ unit test failed");
    end
    $finish;
  end

  initial begin
    #4000000;
    $error("watchdog");
    $finish;
  end

endmodule
