// Commit and abort pulse properties, bound into every tn_txn.
`include "tn_assert.svh"

module tn_txn_props
  import tn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic active_q,
    input logic end_pending_q,
    input logic smb_txn_busy_i,
    input logic abort_now,
    input logic commit_q,
    input logic abort_q
);

  // Outermost TEND waiting with the stores drained, so a commit is due unless an abort comes
  logic commit_due;
  logic both_due_q;
  logic pulse_q;

  assign commit_due = active_q && end_pending_q && !smb_txn_busy_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      both_due_q <= 1'b0;
      pulse_q    <= 1'b0;
    end else begin
      both_due_q <= commit_due && abort_now;
      pulse_q    <= commit_q || abort_q;
    end
  end

  // SIMULATION
  `TN_ASSERT_NEVER(PulsesExclusive, commit_q && abort_q)
  `TN_ASSERT_NEVER(PulseTwice, (commit_q || abort_q) && pulse_q)
  `TN_ASSERT_NEVER(CommitBeatsAbort, both_due_q && !(abort_q && !commit_q))

  // PROOF
`ifdef FORMAL
  logic init_q = 1'b1;

  always @(posedge clk_i) init_q <= 1'b0;

  always @(*) begin
    if (init_q) assume (!rst_ni);
  end

  always @(*) begin
    if (rst_ni) begin
      pulses_exclusive : assert (!(commit_q && abort_q));
      pulse_twice : assert (!((commit_q || abort_q) && pulse_q));
      abort_wins : assert (!(both_due_q && !(abort_q && !commit_q)));
    end
  end

  // Both decisions in one cycle must be reachable, or abort_wins says nothing
  always @(*) begin
    if (rst_ni) both_due_reached : cover (both_due_q);
  end
`endif

endmodule

bind tn_txn tn_txn_props u_props (.*);
