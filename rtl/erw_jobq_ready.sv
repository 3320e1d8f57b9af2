// =============================================================================
// erw_jobq_ready.sv : order of HARQ jobs waiting for a context
// =============================================================================

`include "erw_assert.svh"

module erw_jobq_ready
  import erw_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input logic   [NUM_PROC-1:0] ready_i,
  input logic   [NUM_PROC-1:0] set_i,
  input class_e [NUM_PROC-1:0] class_i,
  input logic                  hold_i,

  output logic                sel_valid_o,
  output logic   [PROC_W-1:0] sel_proc_o,
  output class_e              sel_class_o,
  output logic                pend_o
);

  // ===========================================================================
  // Age matrix
  // ===========================================================================

  // older_q[i][j] is set when job i became ready before job j. Jobs that
  // become ready in one cycle are ordered by slot.
  logic [NUM_PROC-1:0][NUM_PROC-1:0] older_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      older_q <= '0;
    end else begin
      for (int i = 0; i < NUM_PROC; i++) begin
        for (int j = 0; j < NUM_PROC; j++) begin
          if (set_i[j] && set_i[i]) begin
            older_q[i][j] <= i < j;
          end else if (set_i[j]) begin
            older_q[i][j] <= 1'b1;
          end else if (set_i[i]) begin
            older_q[i][j] <= 1'b0;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Selection
  // ===========================================================================

  // Urgent first, then the oldest of the class. The choice is registered and
  // is withheld for a cycle after a grant or a new ready job, because it may
  // name the wrong job then. The frame head waits out such a cycle (pend_o),
  // so that no frame takes a context ahead of a ready job.
  logic   [NUM_PROC-1:0] in_class;
  logic   [NUM_PROC-1:0] first;
  class_e                best;
  logic                  sel_valid_q;
  logic   [  PROC_W-1:0] sel_proc_q;
  class_e                sel_class_q;

  always_comb begin
    best = CLASS_BACKGROUND;
    for (int s = 0; s < NUM_PROC; s++) begin
      if (ready_i[s] && class_i[s] < best) best = class_i[s];
    end
    for (int s = 0; s < NUM_PROC; s++) begin
      in_class[s] = ready_i[s] && class_i[s] == best;
    end
    for (int s = 0; s < NUM_PROC; s++) begin
      first[s] = in_class[s];
      for (int t = 0; t < NUM_PROC; t++) begin
        if (t != s && in_class[t] && older_q[t][s]) first[s] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sel_valid_q <= 1'b0;
      sel_proc_q  <= '0;
      sel_class_q <= CLASS_URGENT;
    end else begin
      sel_valid_q <= |first && !hold_i && !(|set_i);
      sel_class_q <= best;
      for (int s = NUM_PROC - 1; s >= 0; s--) begin
        if (first[s]) sel_proc_q <= PROC_W'(s);
      end
    end
  end

  assign sel_valid_o = sel_valid_q && ready_i[sel_proc_q];
  assign sel_proc_o  = sel_proc_q;
  assign sel_class_o = sel_class_q;
  assign pend_o      = |ready_i && !sel_valid_o;

  `ERW_ASSERT(a_ready_one_first, $onehot0(first))
  `ERW_ASSERT(a_ready_set_new, (set_i & ready_i) == '0)
  `ERW_ASSERT(a_ready_sel_live, sel_valid_q |-> ready_i[sel_proc_q])

endmodule
