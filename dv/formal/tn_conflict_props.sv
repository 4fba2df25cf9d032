// Conflict check properties, bound into every tn_conflict.
`include "tn_assert.svh"

module tn_conflict_props
  import tn_pkg::*;
// The unit testbench's lint leaves the assertions out, and only they read these
/* verilator lint_off UNUSEDSIGNAL */
(
    input logic                          clk_i,
    input logic                          rst_ni,
    input txn_state_t   [NumThreads-1:0] txn_i,
    input s_snp_check_t                  snp_check_i,
    input logic                          snp_held_i,
    input ev_vec_t                       ev_o,
    input snp_verdict_t                  snp_verdict_o,
    input abort_req_t   [NumThreads-1:0] snp_abort_o,
    input thread_mask_t                  sig_s_hit,
    input rs_state_e    [NumThreads-1:0] rs_state_q,
    input thread_mask_t                  rs_track_q,
    input thread_mask_t                  rs_idle_o,
    input thread_mask_t                  marked_q,
    input thread_mask_t                  clear_q,
    input logic                          clear_busy_q,
    input logic                          rs_clear_gnt_i,
    input logic                          rs_clear_ack_i
);

  // A present line with R0, R1 and W clear is only prefetched or read by unretired loads
  logic         spec_only;
  thread_mask_t raises;
  thread_mask_t tracking;   // TRACK with the pending pulse applied
  thread_mask_t own_reason; // what aborts without the read-set extension
  thread_mask_t mark_named;
  thread_mask_t pulsing;
  thread_mask_t idle_seen;  // IDLE with the pending pulse applied
  logic         counted;    // EV_SNP_SPEC_SAFE as formed in the check cycle, less the held term

  assign spec_only = snp_check_i.present && snp_check_i.state.r == '0 && !snp_check_i.state.w;

  always_comb begin
    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      raises[thread]     = snp_abort_o[thread].valid || snp_verdict_o.aborts[thread];
      tracking[thread]   = rs_state_q[thread] == RS_TRACK && !txn_i[thread].commit_q
                           && !txn_i[thread].abort_q;
      own_reason[thread] = snp_check_i.present
                           ? snp_check_i.state.r[thread] || (snp_check_i.state.w
                                 && snp_check_i.state.owner == thread_t'(thread))
                           : sig_s_hit[thread];
      mark_named[thread] = snp_check_i.marks[thread] || snp_check_i.entry_marks[thread];
      pulsing[thread]      = txn_i[thread].commit_q || txn_i[thread].abort_q;
      idle_seen[thread]    = rs_state_q[thread] == RS_IDLE
                             || (rs_state_q[thread] == RS_TRACK && pulsing[thread]
                                 && !marked_q[thread]);
    end
  end

  assign counted = snp_check_i.valid && (txn_i[0].active || txn_i[1].active) && spec_only
                   && !(mark_named[0] && tracking[0] && txn_i[0].active)
                   && !(mark_named[1] && tracking[1] && txn_i[1].active);

  // SIMULATION
  `TN_ASSERT_NEVER(SpecOnlyNoAbort, spec_only && (raises & ~{snp_abort_o[1].mark,
                                                               snp_abort_o[0].mark}) != '0)

  for (genvar thread = 0; thread < NumThreads; thread++) begin : gen_mark_checks
    `TN_ASSERT_NEVER(OldMarkNoAbort, !tracking[thread] && (snp_abort_o[thread].mark
                                     || (snp_abort_o[thread].valid && !own_reason[thread])))
    `TN_ASSERT(MarkAborts, snp_check_i.valid && snp_check_i.op == SNP_INVALID
                           && mark_named[thread] && tracking[thread] && txn_i[thread].active
                           |-> snp_abort_o[thread].valid && snp_abort_o[thread].mark
                               && snp_abort_o[thread].cause == (snp_check_i.evict ? CAUSE_CAPACITY
                                                                                  : CAUSE_CONFLICT))
  end

  // The count of a check leaves one cycle later, with tn_lsu's answer for that check
  `TN_ASSERT(SpecSafeOfCheck, $past(rst_ni) |-> ev_o[EV_SNP_SPEC_SAFE]
                              == EvCntW'($past(counted) && ($past(snp_check_i.state.p)
                                                             || snp_held_i)))

  // PROOF
`ifdef FORMAL
  logic init_q = 1'b1;

  always @(posedge clk_i) init_q <= 1'b0;

  // Threads that have been in CLEAR_SENT, for the reach covers
  thread_mask_t cleared_q = '0;

  always @(posedge clk_i) cleared_q <= rst_ni ? cleared_q | clear_q : '0;

  // The terms of the last check, for EV_SNP_SPEC_SAFE
  logic counted_q = 1'b0;
  logic prefetched_q = 1'b0;

  always @(posedge clk_i) begin
    counted_q    <= rst_ni && counted;
    prefetched_q <= rst_ni && counted && snp_check_i.state.p;
  end

  always @(*) begin
    if (init_q) assume (!rst_ni);
  end

  // A line with R0, R1 and W clear aborts a thread only through its mark
  always @(*) begin
    if (rst_ni) begin
      spec_only_no_abort_t0 : assert (!(spec_only && raises[0] && !snp_abort_o[0].mark));
      spec_only_no_abort_t1 : assert (!(spec_only && raises[1] && !snp_abort_o[1].mark));
    end
  end

  // A mark never aborts a thread that is not in TRACK
  always @(*) begin
    if (rst_ni) begin
      old_mark_no_abort_t0 : assert (tracking[0] || (!snp_abort_o[0].mark
                                     && (!snp_abort_o[0].valid || own_reason[0])));
      old_mark_no_abort_t1 : assert (tracking[1] || (!snp_abort_o[1].mark
                                     && (!snp_abort_o[1].valid || own_reason[1])));
    end
  end

  // A SnpInvalid that names an active thread in TRACK aborts it, with the cause of a line R
  always @(*) begin
    if (rst_ni && snp_check_i.valid && snp_check_i.op == SNP_INVALID) begin
      if (mark_named[0] && tracking[0] && txn_i[0].active) begin
        mark_aborts_t0 : assert (snp_abort_o[0].valid && snp_abort_o[0].mark
                                 && snp_verdict_o.aborts[0]
                                 && snp_abort_o[0].cause == (snp_check_i.evict ? CAUSE_CAPACITY
                                                                                : CAUSE_CONFLICT));
      end
      if (mark_named[1] && tracking[1] && txn_i[1].active) begin
        mark_aborts_t1 : assert (snp_abort_o[1].valid && snp_abort_o[1].mark
                                 && snp_verdict_o.aborts[1]
                                 && snp_abort_o[1].cause == (snp_check_i.evict ? CAUSE_CAPACITY
                                                                                : CAUSE_CONFLICT));
      end
    end
  end

  // A check is counted in the next cycle, as the check's own formula with the held line
  // that tn_lsu answers then
  always @(*) begin
    if (rst_ni) begin
      spec_safe_of_check : assert (ev_o[EV_SNP_SPEC_SAFE]
                                   == EvCntW'(prefetched_q || (counted_q && snp_held_i)));
    end
  end

  // The clear in flight and the copies of the state that leave the unit
  always @(*) begin
    if (rst_ni) begin
      sent_is_clear_t0 : assert ((rs_state_q[0] == RS_CLEAR_SENT) == clear_q[0]);
      sent_is_clear_t1 : assert ((rs_state_q[1] == RS_CLEAR_SENT) == clear_q[1]);
      busy_is_clear : assert (clear_busy_q == (clear_q != '0));
      track_copy : assert (rs_track_q == {rs_state_q[1] == RS_TRACK, rs_state_q[0] == RS_TRACK});
      idle_seen_copy : assert (rs_idle_o == idle_seen);
    end
  end

  always @(*) begin
    if (rst_ni) begin
      prefetch_checked : cover (spec_only && snp_check_i.valid && txn_i[0].active
                                && snp_check_i.state.p && snp_check_i.op == SNP_INVALID
                                && !snp_check_i.evict);
      prefetch_checked_both : cover (spec_only && snp_check_i.valid && txn_i[0].active
                                     && txn_i[1].active && snp_check_i.state.p
                                     && snp_check_i.op == SNP_INVALID && !snp_check_i.evict);
      write_set_aborts : cover (snp_check_i.valid && snp_check_i.present && snp_check_i.state.w
                                && snp_abort_o[snp_check_i.state.owner].valid);
      write_set_aborts_t1 : cover (snp_check_i.valid && snp_check_i.present && snp_check_i.state.w
                                   && snp_check_i.state.owner == 1'b1 && snp_abort_o[1].valid
                                   && !snp_abort_o[0].valid && txn_i[0].active);
      both_abort : cover (snp_abort_o[0].valid && snp_abort_o[1].valid);
      mark_abort_absent : cover (snp_abort_o[1].mark && !snp_check_i.present
                                 && !sig_s_hit[1]);
      mark_shared : cover (snp_verdict_o.answer_shared && snp_check_i.present
                           && snp_check_i.state.r == '0);
      clear_sent_both : cover (clear_q == '1);
      track_after_clear : cover (cleared_q[0] && rs_state_q[0] == RS_TRACK);
      idle_after_clear : cover (cleared_q[1] && rs_state_q[1] == RS_IDLE);
      spec_safe_held : cover (ev_o[EV_SNP_SPEC_SAFE] != '0 && !prefetched_q);
      idle_in_pulse : cover (rs_state_q[0] == RS_TRACK && pulsing[0] && rs_idle_o[0]);
      wait_in_pulse : cover (rs_state_q[1] == RS_TRACK && pulsing[1] && !rs_idle_o[1]);
    end
  end
`endif

/* verilator lint_on UNUSEDSIGNAL */
endmodule

bind tn_conflict tn_conflict_props u_props (.*);
