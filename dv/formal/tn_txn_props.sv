// Commit, abort and suspended flag properties, bound into the state of every thread.
`include "tn_assert.svh"

module tn_txn_props
  import tn_pkg::*;
(
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      cmd_fire,
    input txn_cmd_t                  cmd_i,
    input logic                      abort_ack_i,
    input lsu_txn_ev_t               lsu_ev_i,
    input abort_req_t                snp_abort_i,
    input abort_req_t                cap_abort_i,
    input abort_req_t                tag_abort_i,
    input logic                      active_q,
    input logic                      aborting_q,
    input logic                      suspended_q,
    input logic                      end_pending_q,
    input logic                      end_pending_d,
    input logic                      smb_txn_busy_i,
    input logic                      abort_now,
    input logic                      commit_q,
    input logic                      abort_q,
    input logic                      rsp_valid_o,
    input txn_rsp_t                  rsp_o,
    input err_rep_t                  err_o,
    input ev_vec_t                   ev_o,
    input logic                      epoch_q,
    input ev_cnt_t                   sib_ev_o,
    input txn_state_t                txn_o,
    input txn_state_t                txn_next_o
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

  // LEGALITY TABLE
  // Read from the command and the registered state alone, apart from the unit's own decode.
  logic      is_begin_end;
  logic      suspend_legal;
  logic      suspend_illegal;
  logic      resume_legal;
  logic      resume_illegal;
  logic      susp_abort;    // TBEGIN or TEND while suspended, transaction active
  logic      susp_illegal;  // the same with no transaction
  logic      ack_valid;
  logic      flag_next;
  logic      lsu_abort;
  txn_mode_e mode_next;

  assign is_begin_end    = cmd_fire && cmd_i.cmd inside {TCMD_BEGIN, TCMD_END};
  assign suspend_legal   = cmd_fire && cmd_i.cmd == TCMD_SUSPEND && !suspended_q
                           && (active_q || aborting_q);
  assign suspend_illegal = cmd_fire && cmd_i.cmd == TCMD_SUSPEND && !suspend_legal;
  assign resume_legal    = cmd_fire && cmd_i.cmd == TCMD_RESUME && suspended_q;
  assign resume_illegal  = cmd_fire && cmd_i.cmd == TCMD_RESUME && !suspended_q;
  assign susp_abort      = is_begin_end && suspended_q && active_q;
  assign susp_illegal    = is_begin_end && suspended_q && !active_q;
  assign ack_valid       = abort_ack_i && aborting_q;
  assign lsu_abort       = active_q && (lsu_ev_i.uncorr || lsu_ev_i.poison
                                        || lsu_ev_i.noticed_retire || lsu_ev_i.uncacheable
                                        || lsu_ev_i.susp_conflict || lsu_ev_i.susp_txn);

  always_comb begin
    mode_next = TMODE_NONE;
    if (suspend_legal) begin
      mode_next = TMODE_SUSPENDED;
    end else if (resume_legal) begin
      mode_next = TMODE_RESUMED;
    end
  end

  // The acknowledgement is applied after the command
  always_comb begin
    flag_next = suspended_q;
    if (suspend_legal) begin
      flag_next = 1'b1;
    end else if (resume_legal) begin
      flag_next = 1'b0;
    end
    if (ack_valid) begin
      flag_next = 1'b0;
    end
  end

  logic      flag_q;
  logic      ack_q;
  logic      suspend_illegal_q;
  logic      resume_illegal_q;
  logic      susp_abort_q;
  logic      susp_illegal_q;
  logic      suspend_legal_q;
  logic      answer_due_q;
  txn_mode_e mode_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flag_q            <= 1'b0;
      ack_q             <= 1'b0;
      suspend_illegal_q <= 1'b0;
      resume_illegal_q  <= 1'b0;
      susp_abort_q      <= 1'b0;
      susp_illegal_q    <= 1'b0;
      suspend_legal_q   <= 1'b0;
      answer_due_q      <= 1'b0;
      mode_q            <= TMODE_NONE;
    end else begin
      flag_q            <= flag_next;
      ack_q             <= ack_valid;
      suspend_illegal_q <= suspend_illegal;
      resume_illegal_q  <= resume_illegal;
      susp_abort_q      <= susp_abort;
      susp_illegal_q    <= susp_illegal;
      suspend_legal_q   <= suspend_legal;
      answer_due_q      <= cmd_fire && !end_pending_d && cmd_i.cmd inside {TCMD_BEGIN, TCMD_END,
                           TCMD_ABORT, TCMD_SUSPEND, TCMD_RESUME};
      mode_q            <= mode_next;
    end
  end

  // EPOCH AND STALE REQUESTS
  // The epoch changes exactly with a BEGIN response at depth 1. A load request of an older
  // epoch, or of the other thread's load against no transaction, is dropped. Each load pipe
  // counts one unless its request is the own thread's against no transaction. The other units
  // raise their requests with the state of their own cycle, and none of them is dropped while
  // a transaction is active.
  abort_req_t [           2:0] unit_req;
  logic                        outer_begin_rsp;
  logic                        epoch_seen_q;
  logic       [           2:0] unit_sib;
  logic                        sib_old;
  logic                        own_late;
  logic                        own_current;
  logic                        only_stale;
  logic       [NumLdPorts-1:0] pipe_stale;
  logic       [           2:0] stale_count;
  logic       [           2:0] stale_count_q;
  logic                        sib_taken_q;
  logic                        abort_now_q;

  assign unit_req        = {tag_abort_i, cap_abort_i, snp_abort_i};
  assign outer_begin_rsp = rsp_valid_o && rsp_o.kind == TRSP_BEGIN && rsp_o.depth == DepthW'(1);
  assign sib_old         = lsu_ev_i.sib_epoch != epoch_q;
  assign own_late        = lsu_ev_i.uncorr || lsu_ev_i.poison || lsu_ev_i.susp_conflict;
  assign own_current     = active_q && own_late && !sib_old;

  always_comb begin
    stale_count = '0;
    for (int pipe = 0; pipe < NumLdPorts; pipe++) begin
      pipe_stale[pipe] = (lsu_ev_i.sib_pipes[pipe] && (sib_old || !active_q))
                         || (lsu_ev_i.own_pipes[pipe] && sib_old && active_q);
      stale_count = stale_count + 3'(pipe_stale[pipe]);
    end
    only_stale = !cmd_fire && (!(own_late || lsu_ev_i.sib_conflict) || sib_old)
              && lsu_ev_i == lsu_txn_ev_t'{uncorr: lsu_ev_i.uncorr, poison: lsu_ev_i.poison,
                                            susp_conflict: lsu_ev_i.susp_conflict,
                                            sib_conflict: lsu_ev_i.sib_conflict,
                                            sib_epoch: lsu_ev_i.sib_epoch,
                                            own_pipes: lsu_ev_i.own_pipes,
                                            sib_pipes: lsu_ev_i.sib_pipes, default: 1'b0};
    for (int src = 0; src < 3; src++) begin
      unit_sib[src] = unit_req[src].valid && unit_req[src].sibling;
      if (unit_req[src].valid) begin
        only_stale = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_seen_q  <= 1'b0;
      stale_count_q <= '0;
      sib_taken_q   <= 1'b0;
      abort_now_q   <= 1'b0;
    end else begin
      epoch_seen_q  <= epoch_q;
      stale_count_q <= stale_count;
      sib_taken_q   <= active_q && ((lsu_ev_i.sib_conflict && !sib_old) || unit_sib != '0);
      abort_now_q   <= abort_now;
    end
  end

  // NEXT STATE
  // tn_tag keeps a copy of txn_o loaded from txn_next_o, with the same reset value, and forces
  // the aborted state itself when a unit's abort request names an active thread.
  // It assumes the contract below of txn_next_o.
  txn_state_t next_q;
  txn_state_t next_d;
  logic       next_active_falls;
  logic       next_pulse_idle;

  always_comb begin
    next_d = txn_next_o;
    if ((tag_abort_i.valid || cap_abort_i.valid || snp_abort_i.valid) && next_q.active) begin
      next_d.active   = 1'b0;
      next_d.aborting = 1'b1;
      next_d.commit_q = 1'b0;
      next_d.abort_q  = 1'b1;
      next_d.epoch    = next_q.epoch;
      next_d.depth    = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_q <= '0;
    end else begin
      next_q <= next_d;
    end
  end

  assign next_active_falls   = txn_o.active && !txn_next_o.active
                               && !txn_next_o.commit_q && !txn_next_o.abort_q;
  assign next_pulse_idle     = (txn_next_o.commit_q || txn_next_o.abort_q) && !txn_o.active;

  // txn_next_o cannot know the TBEGIN of the next cycle
  txn_state_t txn_copied;

  always_comb begin
    txn_copied = txn_o;
    txn_copied.outer_begin = 1'b0;
  end

  `TN_ASSERT_NEVER(NextIsCopied, txn_copied != next_q)
  `TN_ASSERT_NEVER(NextPulsesExclusive, txn_next_o.commit_q && txn_next_o.abort_q)
  `TN_ASSERT_NEVER(NextPulseEndsActive,
                   (txn_next_o.commit_q || txn_next_o.abort_q) && txn_next_o.active)
  `TN_ASSERT_NEVER(NextActiveFallsWithPulse, next_active_falls)
  `TN_ASSERT_NEVER(NextPulseOnlyActive, next_pulse_idle)

  // SIMULATION
  `TN_ASSERT_NEVER(PulsesExclusive, commit_q && abort_q)
  `TN_ASSERT_NEVER(PulseTwice, (commit_q || abort_q) && pulse_q)
  `TN_ASSERT_NEVER(CommitBeatsAbort, both_due_q && !(abort_q && !commit_q))
  `TN_ASSERT_NEVER(FlagFollowsTable, suspended_q != flag_q)
  `TN_ASSERT_NEVER(ModeFollowsTable, rsp_o.mode != mode_q)
  `TN_ASSERT_NEVER(StaleCounted, ev_o[EV_STALE_CONFLICT] != EvCntW'(stale_count_q))

  // PROOF
`ifdef FORMAL
  logic init_q = 1'b1;

  always @(posedge clk_i) init_q <= 1'b0;

  always @(*) begin
    if (init_q) assume (!rst_ni);
  end

  // The load-store unit gives one request per pipe, aimed at one thread, and marks its pipe
  always @(*) begin
    assume (own_late == (lsu_ev_i.own_pipes != '0));
    assume (lsu_ev_i.sib_conflict == (lsu_ev_i.sib_pipes != '0));
    assume ((lsu_ev_i.own_pipes & lsu_ev_i.sib_pipes) == '0);
  end

  // Every unit names a cause with its request
  always @(*) begin
    for (int src = 0; src < 3; src++) begin
      assume (!unit_req[src].valid || unit_req[src].cause inside {CAUSE_CONFLICT, CAUSE_CAPACITY,
              CAUSE_SIGNATURE, CAUSE_UNCACHEABLE, CAUSE_NEST, CAUSE_ILLEGAL, CAUSE_UNCORR,
              CAUSE_POISON, CAUSE_EXPLICIT});
    end
  end

  always @(*) begin
    if (rst_ni) begin
      pulses_exclusive : assert (!(commit_q && abort_q));
      pulse_twice : assert (!((commit_q || abort_q) && pulse_q));
      abort_wins : assert (!(both_due_q && !(abort_q && !commit_q)));

      command_answered : assert (!answer_due_q || rsp_valid_o);

      // Next state, as tn_tag copies and assumes it
      next_is_copied : assert (txn_copied == next_q);
      next_pulses_exclusive : assert (!(txn_next_o.commit_q && txn_next_o.abort_q));
      next_pulse_ends_active : assert (!((txn_next_o.commit_q || txn_next_o.abort_q)
                                         && txn_next_o.active));
      next_active_falls_with_pulse : assert (!next_active_falls);
      next_pulse_only_active : assert (!next_pulse_idle);

      // Epoch and stale requests
      epoch_with_begin : assert ((epoch_q != epoch_seen_q) == outer_begin_rsp);
      stale_never_aborts : assert (!(only_stale && abort_now));
      current_load_aborts : assert (!own_current || abort_now);
      stale_counted : assert (ev_o[EV_STALE_CONFLICT] == EvCntW'(stale_count_q));
      sibling_counted : assert (sib_ev_o == EvCntW'(sib_taken_q));
      sibling_aborts : assert (!sib_taken_q || abort_q);

      // Suspended flag
      flag_follows_table : assert (suspended_q == flag_q);
      flag_in_txn : assert (!suspended_q || active_q || aborting_q);
      flag_no_commit_wait : assert (!(suspended_q && end_pending_q));
      flag_clear_after_ack : assert (!(ack_q && suspended_q));

      // Mode field, and the one response that answers a mode command
      mode_follows_table : assert (rsp_o.mode == mode_q);
      mode_answered : assert (mode_q == TMODE_NONE || rsp_valid_o);
      mode_kind : assert (mode_q == TMODE_NONE || rsp_o.kind == TRSP_ABORT
                          || rsp_o.kind == (mode_q == TMODE_SUSPENDED ? TRSP_SUSPEND : TRSP_RESUME));
      abort_depth_zero : assert (!(rsp_valid_o && rsp_o.kind == TRSP_ABORT) || rsp_o.depth == '0);
      suspend_counted : assert (ev_o[EV_TXN_SUSPEND] == EvCntW'(suspend_legal_q));

      // Illegal rows: logged with their own cause, counted, answered without a mode
      suspend_illegal_row : assert (!suspend_illegal_q || (rsp_valid_o && err_o.valid
                                    && err_o.cause == ERR_TXN_SUSPEND
                                    && ev_o[EV_BAD_TXN] != '0
                                    && rsp_o.kind inside {TRSP_ILLEGAL, TRSP_ABORT}));
      resume_illegal_row : assert (!resume_illegal_q || (rsp_valid_o && err_o.valid
                                   && err_o.cause == ERR_TXN_RESUME
                                   && ev_o[EV_BAD_TXN] != '0
                                   && rsp_o.kind inside {TRSP_ILLEGAL, TRSP_ABORT}));
      susp_abort_row : assert (!susp_abort_q || (rsp_valid_o && rsp_o.kind == TRSP_ABORT
                               && err_o.valid && err_o.cause == ERR_TXN_SUSPENDED
                               && ev_o[EV_BAD_TXN] != '0));
      susp_illegal_row : assert (!susp_illegal_q || (rsp_valid_o && rsp_o.kind == TRSP_ILLEGAL
                                 && err_o.valid && err_o.cause == ERR_TXN_SUSPENDED
                                 && ev_o[EV_BAD_TXN] != '0));
    end
  end

  // Both decisions in one cycle must be reachable, or abort_wins says nothing
  always @(*) begin
    if (rst_ni) both_due_reached : cover (both_due_q);
  end

  // Requests of the other thread: a stale one beside a live transaction, and a current one
  // against a due commit
  always @(*) begin
    if (rst_ni) begin
      stale_epoch_while_active : cover (active_q && lsu_ev_i.sib_conflict && sib_old && only_stale);
      own_stale_while_active : cover (active_q && own_late && only_stale);
      two_stale_pipes : cover (stale_count == 3'(NumLdPorts));
      own_and_sibling_stale : cover ((pipe_stale & lsu_ev_i.own_pipes) != '0
                                     && (pipe_stale & lsu_ev_i.sib_pipes) != '0);
      own_current_beats_commit : cover (commit_due && own_current);
      sibling_beats_commit : cover (commit_due && lsu_ev_i.sib_conflict && !sib_old);
      second_epoch : cover (epoch_q && !active_q && epoch_seen_q);
    end
  end

  // Every row of the legality table, and a mode command beside each abort source class and
  // the acknowledgement, must be reachable too
  always @(*) begin
    if (rst_ni) begin
      suspend_active : cover (suspend_legal && active_q);
      suspend_aborting : cover (suspend_legal && aborting_q);
      suspend_no_txn : cover (suspend_illegal && !suspended_q);
      suspend_twice : cover (suspend_illegal && suspended_q);
      resume_active : cover (resume_legal && active_q);
      resume_ended : cover (resume_legal && !active_q);
      resume_not_suspended : cover (resume_illegal);
      begin_end_suspended_active : cover (susp_abort);
      begin_end_suspended_ended : cover (susp_illegal);
      abort_suspended : cover (cmd_fire && cmd_i.cmd == TCMD_ABORT && suspended_q);
      mode_with_lsu_abort : cover ((suspend_legal || resume_legal) && lsu_abort);
      mode_with_snoop_abort : cover ((suspend_legal || resume_legal) && active_q
                                     && snp_abort_i.valid);
      mode_with_capacity_abort : cover ((suspend_legal || resume_legal) && active_q
                                        && cap_abort_i.valid);
      mode_with_tag_abort : cover ((suspend_legal || resume_legal) && active_q
                                   && tag_abort_i.valid);
      bad_mode_with_abort : cover ((suspend_illegal || resume_illegal) && abort_now);
      suspend_with_ack : cover (suspend_legal && ack_valid);
      resume_with_ack : cover (resume_legal && ack_valid);
    end
  end
`endif

endmodule

bind tn_txn_thread tn_txn_props u_props (.*);
