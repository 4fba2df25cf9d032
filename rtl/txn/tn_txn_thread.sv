// Transaction state of one thread: nesting, suspension, commit and abort, causes and epoch.
`include "tn_assert.svh"

module tn_txn_thread
  import tn_pkg::*;
#(
    parameter thread_t Thread = '0
) (
    input logic clk_i,
    // The assertion macros read the asynchronous reset in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // CORE
    input  logic     cmd_valid_i,
    output logic     cmd_ready_o,
    input  txn_cmd_t cmd_i,
    output logic     rsp_valid_o,
    output txn_rsp_t rsp_o,
    input  logic     abort_ack_i,

    // ABORT SOURCES
    input lsu_txn_ev_t lsu_ev_i,
    input abort_req_t  snp_abort_i,
    input abort_req_t  cap_abort_i,
    input abort_req_t  tag_abort_i,
    input logic        smb_txn_busy_i,

    // STATE
    output txn_state_t             txn_o,
    output txn_state_t             txn_next_o,  // txn_o of the next cycle, less the late aborts
    output logic       [HistW-1:0] abort_hist_o,
    output cause_e                 last_cause_o,

    output ev_vec_t  ev_o,      // in the slots of thread 0
    output ev_cnt_t  sib_ev_o,  // abort raised by the other thread
    output ev_cnt_t  mark_ev_o, // abort decided beside a mark hit
    output err_rep_t err_o
);

  localparam int unsigned HistLen = 16;
  localparam int unsigned NumCause = 9;

  // Cause slots, highest priority first
  localparam int unsigned PrioUncorr = 0;
  localparam int unsigned PrioPoison = 1;
  localparam int unsigned PrioConflict = 2;
  localparam int unsigned PrioUncacheable = 5;
  localparam int unsigned PrioNest = 6;
  localparam int unsigned PrioIllegal = 7;
  localparam int unsigned PrioExplicit = 8;

  localparam cause_e [NumCause-1:0] PrioCause = {
    CAUSE_EXPLICIT,
    CAUSE_ILLEGAL,
    CAUSE_NEST,
    CAUSE_UNCACHEABLE,
    CAUSE_CAPACITY,
    CAUSE_SIGNATURE,
    CAUSE_CONFLICT,
    CAUSE_POISON,
    CAUSE_UNCORR
  };

  localparam event_e [NumCause-1:0] PrioEvent = {
    EV_ABT_EXPLICIT,
    EV_ABT_ILLEGAL,
    EV_ABT_NEST,
    EV_ABT_UNCACHEABLE,
    EV_ABT_CAPACITY,
    EV_ABT_SIGNATURE,
    EV_ABT_CONFLICT,
    EV_ABT_POISON,
    EV_ABT_UNCORR
  };

  `TN_ASSERT_INIT(DepthFitsMaxNest, MaxNest == (1 << DepthW) - 1)
  `TN_ASSERT_INIT(HistFitsCount, (1 << HistW) > HistLen)

  // STATE
  logic                   ready_q;
  logic                   active_q;
  logic                   aborting_q;
  logic                   end_pending_q;
  logic                   suspended_q;
  logic                   epoch_q;
  logic                   commit_q;
  logic                   abort_q;
  logic     [ DepthW-1:0] depth_q;
  logic     [HistLen-1:0] hist_q;
  cause_e                 last_cause_q;
  logic                   rsp_valid_q;
  txn_rsp_t               rsp_q;
  ev_vec_t                ev_q;
  ev_cnt_t                sib_ev_q;
  ev_cnt_t                mark_ev_q;
  err_rep_t               err_q;

  logic                   active_d;
  logic                   aborting_d;
  logic                   end_pending_d;
  logic                   suspended_d;
  logic                   epoch_d;
  logic                   outer_begin;
  logic     [ DepthW-1:0] depth_d;
  logic     [HistLen-1:0] hist_d;
  cause_e                 last_cause_d;
  logic                   rsp_valid_d;
  txn_rsp_t               rsp_d;
  ev_vec_t                ev_d;
  ev_vec_t                ev_next;
  err_rep_t               err_d;

  // COMMAND DECODE
  logic                   cmd_fire;
  logic                   cmd_begin;
  logic                   cmd_end;
  logic                   cmd_abort;
  logic                   cmd_suspend;
  logic                   cmd_resume;

  assign cmd_ready_o = ready_q & ~end_pending_q;
  assign cmd_fire    = cmd_valid_i & cmd_ready_o;
  assign cmd_begin   = cmd_fire & (cmd_i.cmd == TCMD_BEGIN);
  assign cmd_end     = cmd_fire & (cmd_i.cmd == TCMD_END);
  assign cmd_abort   = cmd_fire & (cmd_i.cmd == TCMD_ABORT);
  assign cmd_suspend = cmd_fire & (cmd_i.cmd == TCMD_SUSPEND);
  assign cmd_resume  = cmd_fire & (cmd_i.cmd == TCMD_RESUME);

  logic at_max_depth;
  logic outermost;
  logic cmd_in_susp;
  logic cmd_while_aborting;
  logic cmd_no_begin;
  logic cmd_idle_abort;

  assign at_max_depth       = depth_q == DepthW'(MaxNest);
  assign outermost          = depth_q == DepthW'(1);
  assign cmd_in_susp        = (cmd_begin | cmd_end) & suspended_q;
  assign cmd_while_aborting = (cmd_begin | cmd_end | cmd_abort) & aborting_q & ~cmd_in_susp;
  assign cmd_no_begin       = cmd_end & ~aborting_q & ~active_q & ~suspended_q;
  assign cmd_idle_abort     = cmd_abort & ~aborting_q & ~active_q;

  // MODE COMMANDS
  // Judged on the registered state only, so an abort decided in the same cycle neither
  // changes the verdict nor lies on its path.
  logic      suspend_ok;
  logic      suspend_bad;
  logic      resume_ok;
  logic      resume_bad;
  logic      cmd_bad;
  txn_mode_e mode_taken;

  assign suspend_ok  = cmd_suspend & ~suspended_q & (active_q | aborting_q);
  assign suspend_bad = cmd_suspend & ~suspend_ok;
  assign resume_ok   = cmd_resume & suspended_q;
  assign resume_bad  = cmd_resume & ~suspended_q;
  assign cmd_bad     = cmd_while_aborting | cmd_no_begin | cmd_in_susp | suspend_bad | resume_bad;

  always_comb begin
    mode_taken = TMODE_NONE;
    if (suspend_ok) begin
      mode_taken = TMODE_SUSPENDED;
    end else if (resume_ok) begin
      mode_taken = TMODE_RESUMED;
    end
  end

  // ABORT SOURCES
  localparam int unsigned NumUnitAbort = 3;

  logic       [    NumCause-1:0] cause_req;
  logic       [    NumCause-1:0] cause_early;  // every source but the other units' requests
  logic       [    NumCause-1:0] cause_late;
  abort_req_t [NumUnitAbort-1:0] unit_abort;

  assign unit_abort = {tag_abort_i, cap_abort_i, snp_abort_i};

  // STALE REQUESTS
  // A load's request arrives two cycles after the cycle that read its line state and carries
  // the epoch read with it. An older epoch means that the transaction it was aimed at has
  // ended, so it is dropped even if the next transaction is active. The load-store unit gives
  // one epoch for all the load requests in this thread's slot.
  logic                  load_old;
  logic                  uncorr_taken;
  logic                  poison_taken;
  logic                  susp_conflict_taken;
  logic                  sib_load_taken;
  logic                  own_stale;  // own thread's load requests of this cycle are stale
  logic                  sib_stale;  // and those of the other thread's loads
  logic [NumLdPorts-1:0] stale_pipes;

  assign load_old            = lsu_ev_i.sib_epoch != epoch_q;
  assign uncorr_taken        = lsu_ev_i.uncorr & ~load_old;
  assign poison_taken        = lsu_ev_i.poison & ~load_old;
  assign susp_conflict_taken = lsu_ev_i.susp_conflict & ~load_old;
  assign sib_load_taken      = lsu_ev_i.sib_conflict & ~load_old;

  // Counted once per load pipe. The own thread's load is counted only when its epoch alone
  // drops it, the other thread's whenever it is dropped.
  assign own_stale   = load_old & active_q;
  assign sib_stale   = load_old | ~active_q;
  assign stale_pipes = (lsu_ev_i.own_pipes & {NumLdPorts{own_stale}})
                     | (lsu_ev_i.sib_pipes & {NumLdPorts{sib_stale}});

  // The requests of the other units are kept apart, because they arrive last (see NEXT STATE FOR
  // THE TAG UNIT)
  always_comb begin
    cause_early = '0;
    cause_early[PrioUncorr] = uncorr_taken;
    cause_early[PrioPoison] = poison_taken;
    cause_early[PrioConflict] = lsu_ev_i.noticed_retire | susp_conflict_taken | sib_load_taken;
    cause_early[PrioUncacheable] = lsu_ev_i.uncacheable;
    cause_early[PrioNest] = cmd_begin & at_max_depth & ~suspended_q;
    cause_early[PrioIllegal] = lsu_ev_i.susp_txn | cmd_in_susp;
    cause_early[PrioExplicit] = cmd_abort;
    cause_late = '0;
    for (int unsigned prio = 0; prio < NumCause; prio++) begin
      for (int unsigned src = 0; src < NumUnitAbort; src++) begin
        if (unit_abort[src].valid && unit_abort[src].cause == PrioCause[prio]) begin
          cause_late[prio] = 1'b1;
        end
      end
    end
    // Sources against no transaction are dropped here
    if (!active_q) begin
      cause_early = '0;
      cause_late  = '0;
    end
  end

  assign cause_req = cause_early | cause_late;

  // CAUSE PRIORITY
  logic   [NumCause-1:0] cause_first;
  cause_e                abort_cause;
  logic                  abort_now;
  logic                  commit_now;

  always_comb begin
    cause_first = '0;
    for (int unsigned prio = 0; prio < NumCause; prio++) begin
      if (cause_req[prio] && cause_first == '0) begin
        cause_first[prio] = 1'b1;
      end
    end
  end

  always_comb begin
    abort_cause = CAUSE_NONE;
    for (int unsigned prio = 0; prio < NumCause; prio++) begin
      if (cause_first[prio]) begin
        abort_cause = PrioCause[prio];
      end
    end
  end

  assign abort_now  = |cause_req;
  assign commit_now = active_q & end_pending_q & ~smb_txn_busy_i & ~abort_now;

  // NEXT STATE AND RESPONSE
  always_comb begin
    active_d      = active_q;
    end_pending_d = end_pending_q;
    depth_d       = depth_q;
    rsp_valid_d   = 1'b0;
    rsp_d         = '{kind: TRSP_ILLEGAL, cause: CAUSE_NONE, depth: depth_q, mode: TMODE_NONE};
    ev_d          = '0;
    outer_begin   = 1'b0;

    if (abort_now) begin
      // The abort response also answers a command taken in this cycle
      active_d      = 1'b0;
      end_pending_d = 1'b0;
      depth_d       = '0;
      rsp_valid_d   = 1'b1;
      rsp_d         = '{kind: TRSP_ABORT, cause: abort_cause, depth: '0, mode: mode_taken};
      for (int unsigned prio = 0; prio < NumCause; prio++) begin
        if (cause_first[prio]) begin
          ev_d[PrioEvent[prio]] = EvCntW'(1);
        end
      end
    end else if (commit_now) begin
      active_d            = 1'b0;
      end_pending_d       = 1'b0;
      depth_d             = '0;
      rsp_valid_d         = 1'b1;
      rsp_d               = '{kind: TRSP_COMMIT, cause: CAUSE_NONE, depth: '0, mode: TMODE_NONE};
      ev_d[EV_TXN_COMMIT] = EvCntW'(1);
    end else if (cmd_idle_abort) begin
      // TABORT outside a transaction is answered and acknowledged like an
      // abort, but there is no state to discard and no transaction to count.
      rsp_valid_d           = 1'b1;
      rsp_d                 = '{kind: TRSP_ABORT, cause: CAUSE_EXPLICIT, depth: '0, mode: TMODE_NONE};
      ev_d[EV_ABT_EXPLICIT] = EvCntW'(1);
    end else if (suspend_ok) begin
      rsp_valid_d = 1'b1;
      rsp_d       = '{kind: TRSP_SUSPEND, cause: CAUSE_NONE, depth: depth_q, mode: TMODE_SUSPENDED};
    end else if (resume_ok) begin
      rsp_valid_d = 1'b1;
      rsp_d       = '{kind: TRSP_RESUME, cause: CAUSE_NONE, depth: depth_q, mode: TMODE_RESUMED};
    end else if (cmd_bad) begin
      rsp_valid_d = 1'b1;
      rsp_d       = '{kind: TRSP_ILLEGAL, cause: CAUSE_ILLEGAL, depth: depth_q, mode: TMODE_NONE};
    end else if (cmd_begin) begin
      active_d           = 1'b1;
      depth_d            = depth_q + DepthW'(1);
      rsp_valid_d        = 1'b1;
      rsp_d              = '{kind: TRSP_BEGIN, cause: CAUSE_NONE, depth: depth_d, mode: TMODE_NONE};
      ev_d[EV_TXN_BEGIN] = EvCntW'(!active_q);
      outer_begin        = !active_q;
    end else if (cmd_end && outermost) begin
      // Answered at the commit decision
      end_pending_d = 1'b1;
    end else if (cmd_end) begin
      depth_d     = depth_q - DepthW'(1);
      rsp_valid_d = 1'b1;
      rsp_d       = '{kind: TRSP_NESTED_END, cause: CAUSE_NONE, depth: depth_d, mode: TMODE_NONE};
    end
  end

  // ABORT HANDSHAKE
  logic ack_taken;
  logic ack_stray;

  assign ack_taken = abort_ack_i & aborting_q;
  assign ack_stray = abort_ack_i & ~aborting_q;

  always_comb begin
    aborting_d = aborting_q;
    if (abort_ack_i) begin
      aborting_d = 1'b0;
    end
    if (abort_now || cmd_idle_abort) begin
      aborting_d = 1'b1;
    end
  end

  // SUSPENDED FLAG
  // A stray acknowledgement is dropped and leaves the flag alone.
  always_comb begin
    suspended_d = suspended_q;
    if (suspend_ok) begin
      suspended_d = 1'b1;
    end
    if (resume_ok) begin
      suspended_d = 1'b0;
    end
    if (ack_taken) begin
      suspended_d = 1'b0;
    end
  end

  // EPOCH
  assign epoch_d = epoch_q ^ outer_begin;

  // HISTORY AND LAST CAUSE
  always_comb begin
    hist_d       = hist_q;
    last_cause_d = last_cause_q;
    if (abort_now) begin
      hist_d       = {hist_q[HistLen-2:0], 1'b1};
      last_cause_d = abort_cause;
    end else if (cmd_idle_abort) begin
      last_cause_d = CAUSE_EXPLICIT;
    end else if (commit_now) begin
      hist_d = {hist_q[HistLen-2:0], 1'b0};
    end
  end

  always_comb begin
    abort_hist_o = '0;
    for (int unsigned idx = 0; idx < HistLen; idx++) begin
      abort_hist_o = abort_hist_o + HistW'(hist_q[idx]);
    end
  end

  // ERRORS
  logic noticed_err;

  assign noticed_err = active_q & lsu_ev_i.noticed_retire;

  always_comb begin
    err_d = '{valid: 1'b0, cause: ERR_NONE, addr: '0, thread: Thread};
    if (cmd_in_susp) begin
      err_d.valid = 1'b1;
      err_d.cause = ERR_TXN_SUSPENDED;
    end else if (cmd_while_aborting) begin
      err_d.valid = 1'b1;
      err_d.cause = ERR_TXN_ABORTING;
    end else if (cmd_no_begin) begin
      err_d.valid = 1'b1;
      err_d.cause = ERR_TXN_NO_BEGIN;
    end else if (suspend_bad) begin
      err_d.valid = 1'b1;
      err_d.cause = ERR_TXN_SUSPEND;
    end else if (resume_bad) begin
      err_d.valid = 1'b1;
      err_d.cause = ERR_TXN_RESUME;
    end else if (noticed_err) begin
      err_d.valid = 1'b1;
      err_d.cause = ERR_TXN_NOTICED;
    end else if (lsu_ev_i.susp_txn) begin
      err_d.valid = 1'b1;
      err_d.cause = ERR_TXN_SUSPENDED;
    end else if (lsu_ev_i.no_txn_access) begin
      err_d.valid = 1'b1;
      err_d.cause = ERR_TXN_NO_TXN;
    end else if (ack_stray) begin
      err_d.valid = 1'b1;
      err_d.cause = ERR_TXN_ACK;
    end else if (lsu_ev_i.uncacheable) begin
      err_d.valid = 1'b1;
      err_d.cause = ERR_UNC_TXN;
    end
  end

  // SUSPENDED ACCESS ABORTS
  // Counted whichever cause wins, because a suspended access can raise an abort that a cause
  // of higher priority answers. Every source here aborts when a transaction is active.
  logic susp_raised;

  always_comb begin
    susp_raised = susp_conflict_taken | lsu_ev_i.susp_txn;
    for (int unsigned src = 0; src < NumUnitAbort; src++) begin
      if (unit_abort[src].valid && unit_abort[src].susp) begin
        susp_raised = 1'b1;
      end
    end
  end

  // SIBLING ABORTS
  // Counted as the suspended ones are
  logic sib_raised;

  always_comb begin
    sib_raised = sib_load_taken;
    for (int unsigned src = 0; src < NumUnitAbort; src++) begin
      if (unit_abort[src].valid && unit_abort[src].sibling) begin
        sib_raised = 1'b1;
      end
    end
  end

  // MARK ABORTS
  logic mark_raised;

  always_comb begin
    mark_raised = 1'b0;
    for (int unsigned src = 0; src < NumUnitAbort; src++) begin
      if (unit_abort[src].valid && unit_abort[src].mark) begin
        mark_raised = 1'b1;
      end
    end
  end

  // The load-store unit counts the illegal sequences that it raises
  always_comb begin
    ev_next                    = ev_d;
    ev_next[EV_BAD_TXN]        = EvCntW'(cmd_bad) + EvCntW'(ack_stray);
    ev_next[EV_TXN_SUSPEND]    = EvCntW'(suspend_ok);
    ev_next[EV_ABT_SUSP]       = EvCntW'(active_q & susp_raised);
    ev_next[EV_STALE_CONFLICT] = EvCntW'($countones(stale_pipes));
  end

  // NEXT STATE FOR THE TAG UNIT
  // tn_tag loads its copy of txn_o from txn_next_o, which leaves out the abort requests of the
  // other units in the cycle, and applies those itself: its own, the capacity request that it
  // raises, and the snoop abort. They are decided late in the tag pipes, the first two from the
  // retires of the cycle, and passing them through this unit as well would put the copy at the
  // end of the retire's longest chain. Such an abort of an active thread always wins here, so
  // the copy only has to force the aborted state.
  logic              abort_early;
  logic              commit_early;
  logic              ended_early;
  logic              begin_taken;  // TBEGIN answered BEGIN unless an abort or commit comes
  logic              end_nested;   // TEND answered NESTED_END, on the same terms
  logic              active_early;
  logic              aborting_early;
  logic              epoch_early;
  logic [DepthW-1:0] depth_early;

  assign abort_early    = |cause_early;
  assign commit_early   = active_q & end_pending_q & ~smb_txn_busy_i & ~abort_early;
  assign ended_early    = abort_early | commit_early;
  assign begin_taken    = cmd_begin & ~cmd_bad;
  assign end_nested     = cmd_end & ~outermost & ~cmd_bad;
  assign active_early   = ~ended_early & (active_q | begin_taken);
  assign aborting_early = (aborting_q & ~abort_ack_i) | abort_early | cmd_idle_abort;
  assign epoch_early    = epoch_q ^ (~ended_early & begin_taken & ~active_q);

  always_comb begin
    depth_early = depth_q;
    if (ended_early) begin
      depth_early = '0;
    end else if (begin_taken) begin
      depth_early = depth_q + DepthW'(1);
    end else if (end_nested) begin
      depth_early = depth_q - DepthW'(1);
    end
  end

  // REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q       <= 1'b0;
      active_q      <= 1'b0;
      aborting_q    <= 1'b0;
      end_pending_q <= 1'b0;
      suspended_q   <= 1'b0;
      epoch_q       <= 1'b0;
      commit_q      <= 1'b0;
      abort_q       <= 1'b0;
      depth_q       <= '0;
      hist_q        <= '0;
      last_cause_q  <= CAUSE_NONE;
      rsp_valid_q   <= 1'b0;
      rsp_q         <= '{kind: TRSP_BEGIN, cause: CAUSE_NONE, depth: '0, mode: TMODE_NONE};
      ev_q          <= '0;
      sib_ev_q      <= '0;
      mark_ev_q     <= '0;
      err_q         <= '{valid: 1'b0, cause: ERR_NONE, addr: '0, thread: Thread};
    end else begin
      ready_q       <= 1'b1;
      active_q      <= active_d;
      aborting_q    <= aborting_d;
      end_pending_q <= end_pending_d;
      suspended_q   <= suspended_d;
      epoch_q       <= epoch_d;
      commit_q      <= commit_now;
      abort_q       <= abort_now;
      depth_q       <= depth_d;
      hist_q        <= hist_d;
      last_cause_q  <= last_cause_d;
      rsp_valid_q   <= rsp_valid_d;
      rsp_q         <= rsp_d;
      ev_q          <= ev_next;
      sib_ev_q      <= EvCntW'(active_q & sib_raised);
      mark_ev_q     <= EvCntW'(active_q & mark_raised);
      err_q         <= err_d;
    end
  end

  // OUTPUTS
  assign txn_o = '{
          active: active_q,
          aborting: aborting_q,
          commit_q: commit_q,
          abort_q: abort_q,
          suspended: suspended_q,
          epoch: epoch_q,
          depth: depth_q,
          outer_begin: outer_begin
      };
  assign txn_next_o = '{
          active: active_early,
          aborting: aborting_early,
          commit_q: commit_early,
          abort_q: abort_early,
          suspended: suspended_d,
          epoch: epoch_early,
          depth: depth_early,
          outer_begin: 1'b0
      };
  assign rsp_valid_o = rsp_valid_q;
  assign rsp_o = rsp_q;
  assign last_cause_o = last_cause_q;
  assign ev_o = ev_q;
  assign sib_ev_o = sib_ev_q;
  assign mark_ev_o = mark_ev_q;
  assign err_o = err_q;

  // ASSERTIONS
  `TN_ASSERT_KNOWN(CmdValidKnown, cmd_valid_i)
  `TN_ASSERT(CmdKnown, cmd_valid_i |-> !$isunknown(cmd_i))
  `TN_ASSERT(CmdLegalOp,
             cmd_valid_i |-> cmd_i.cmd inside {TCMD_BEGIN, TCMD_END, TCMD_ABORT, TCMD_SUSPEND, TCMD_RESUME})
  `TN_ASSERT(ReadyLowWhilePending, end_pending_q |-> !cmd_ready_o)
  `TN_ASSERT(CommandAnswered, cmd_fire && !end_pending_d |=> rsp_valid_o)
  `TN_ASSERT_KNOWN(SourcesKnown, {lsu_ev_i, snp_abort_i.valid, cap_abort_i.valid, abort_ack_i})
  `TN_ASSERT_KNOWN(BusyKnown, smb_txn_busy_i)
  `TN_ASSERT_NEVER(ActiveAndAborting, active_q && aborting_q)
  `TN_ASSERT_NEVER(CommitAndAbort, commit_q && abort_q)
  `TN_ASSERT_NEVER(PulseWhileActive, (commit_q || abort_q) && active_q)
  `TN_ASSERT(DepthMatchesActive, active_q == (depth_q != '0))
  `TN_ASSERT(PendingOnlyOutermost, end_pending_q |-> active_q && outermost)
  `TN_ASSERT(CommitPulseOnce, commit_q |=> !commit_q)
  `TN_ASSERT(AbortPulseOnce, abort_q |=> !abort_q)
  `TN_ASSERT(AbortRaisesAborting, abort_q |-> aborting_q)
  `TN_ASSERT(AbortAnswerRaisesAborting, rsp_valid_o && rsp_o.kind == TRSP_ABORT |-> aborting_q)
  `TN_ASSERT(AbortAnswered, abort_q |-> rsp_valid_o && rsp_o.kind == TRSP_ABORT)
  `TN_ASSERT(CommitAnswered, commit_q |-> rsp_valid_o && rsp_o.kind == TRSP_COMMIT)
  `TN_ASSERT(AbortHasCause, rsp_valid_o && rsp_o.kind == TRSP_ABORT |-> rsp_o.cause != CAUSE_NONE)
  `TN_ASSERT_ONEHOT0(OneAbortEvent, ev_o[EV_ABT_EXPLICIT:EV_ABT_CONFLICT])
  `TN_ASSERT(SnoopAbortDecided, snp_abort_i.valid && active_q |-> abort_now)
  `TN_ASSERT(TagAbortDecided, tag_abort_i.valid && active_q |-> abort_now)
  `TN_ASSERT(CapacityAbortDecided, cap_abort_i.valid && active_q |-> abort_now)
  `TN_ASSERT(NextLessLate,
             cause_late == '0
             |-> txn_next_o == txn_state_t'{active: active_d, aborting: aborting_d,
                                            commit_q: commit_now, abort_q: abort_now,
                                            suspended: suspended_d, epoch: epoch_d,
                                            depth: depth_d, outer_begin: 1'b0})
  `TN_ASSERT_NEVER(SourceWhileIdle,
                   (snp_abort_i.valid || cap_abort_i.valid || tag_abort_i.valid) && !active_q)
  `TN_ASSERT(AbortAtDepthZero, rsp_valid_o && rsp_o.kind == TRSP_ABORT |-> rsp_o.depth == '0)

  // Suspended flag
  `TN_ASSERT(SuspendedInTxn, suspended_q |-> active_q || aborting_q)
  `TN_ASSERT_NEVER(SuspendedEndPending, suspended_q && end_pending_q)
  `TN_ASSERT(AckClearsSuspended, ack_taken |=> !suspended_q)
  `TN_ASSERT(SuspendSetsFlag, suspend_ok && !ack_taken |=> suspended_q)
  `TN_ASSERT(ResumeClearsFlag, resume_ok |=> !suspended_q)
  `TN_ASSERT(FlagOnlyByCommand,
             !suspend_ok && !resume_ok && !ack_taken |=> suspended_q == $past(suspended_q))

  // Mode field
  `TN_ASSERT(SuspendAnswered, suspend_ok |=> rsp_valid_o && rsp_o.mode == TMODE_SUSPENDED)
  `TN_ASSERT(ResumeAnswered, resume_ok |=> rsp_valid_o && rsp_o.mode == TMODE_RESUMED)
  `TN_ASSERT(ModeOnlyWhenTaken, !suspend_ok && !resume_ok |=> rsp_o.mode == TMODE_NONE)
  `TN_ASSERT(ModeKinds,
             rsp_valid_o && rsp_o.mode != TMODE_NONE |-> rsp_o.kind inside {TRSP_ABORT, TRSP_SUSPEND, TRSP_RESUME})
  `TN_ASSERT(SuspendKindMode, rsp_valid_o && rsp_o.kind == TRSP_SUSPEND |-> rsp_o.mode == TMODE_SUSPENDED)
  `TN_ASSERT(ResumeKindMode, rsp_valid_o && rsp_o.kind == TRSP_RESUME |-> rsp_o.mode == TMODE_RESUMED)

  // Epoch and requests of the other thread
  `TN_ASSERT(EpochAtOuterBegin,
             rsp_valid_o && rsp_o.kind == TRSP_BEGIN && rsp_o.depth == DepthW'(1)
             |-> epoch_q != $past(epoch_q))
  `TN_ASSERT(EpochOnlyAtOuterBegin,
             epoch_q != $past(epoch_q)
             |-> rsp_valid_o && rsp_o.kind == TRSP_BEGIN && rsp_o.depth == DepthW'(1))
  `TN_ASSERT(SiblingCountedWithAbort, sib_ev_o != '0 |-> abort_q)
  `TN_ASSERT(MarkCountedWithAbort, mark_ev_o != '0 |-> abort_q)
  `TN_ASSERT(SuspCountedWithAbort, ev_o[EV_ABT_SUSP] != '0 |-> abort_q)
  for (genvar src = 0; src < NumUnitAbort; src++) begin : gen_req_checks
    `TN_ASSERT(RequestKnown, unit_abort[src].valid |-> !$isunknown(unit_abort[src]))
  end

  // Load requests and the pipe masks that count them
  `TN_ASSERT(OwnPipesMatch, (lsu_ev_i.uncorr || lsu_ev_i.poison || lsu_ev_i.susp_conflict)
                            == (lsu_ev_i.own_pipes != '0))
  `TN_ASSERT(SibPipesMatch, lsu_ev_i.sib_conflict == (lsu_ev_i.sib_pipes != '0))
  `TN_ASSERT_NEVER(PipeOwnAndSibling, (lsu_ev_i.own_pipes & lsu_ev_i.sib_pipes) != '0)
  `TN_ASSERT_NEVER(StaleAlone,
                   abort_now && !cmd_fire && !abort_ack_i && load_old
                   && !lsu_ev_i.noticed_retire && !lsu_ev_i.uncacheable && !lsu_ev_i.susp_txn
                   && !snp_abort_i.valid && !cap_abort_i.valid && !tag_abort_i.valid)

  `TN_COVER(CoverAbortPendingEnd, abort_now && end_pending_q)
  `TN_COVER(CoverCommitWaitedBusy, end_pending_q && smb_txn_busy_i ##1 commit_now)
  `TN_COVER(CoverNestOverflow, cmd_begin && active_q && at_max_depth)
  `TN_COVER(CoverAbortWithCommand, abort_now && cmd_fire && !cmd_abort)
  `TN_COVER(CoverStrayAck, ack_stray)
  `TN_COVER(CoverIdleAbort, cmd_idle_abort)

  // Legality table
  `TN_COVER(CoverSuspendActive, suspend_ok && active_q)
  `TN_COVER(CoverSuspendAborting, suspend_ok && aborting_q)
  `TN_COVER(CoverSuspendNoTxn, suspend_bad && !suspended_q)
  `TN_COVER(CoverSuspendTwice, suspend_bad && suspended_q)
  `TN_COVER(CoverResumeActive, resume_ok && active_q)
  `TN_COVER(CoverResumeEnded, resume_ok && !active_q)
  `TN_COVER(CoverResumeBad, resume_bad)
  `TN_COVER(CoverBeginSuspendedActive, cmd_begin && suspended_q && active_q)
  `TN_COVER(CoverEndSuspendedActive, cmd_end && suspended_q && active_q)
  `TN_COVER(CoverBeginSuspendedEnded, cmd_begin && suspended_q && !active_q)
  `TN_COVER(CoverEndSuspendedEnded, cmd_end && suspended_q && !active_q)
  `TN_COVER(CoverAbortSuspendedActive, cmd_abort && suspended_q && active_q)
  `TN_COVER(CoverAbortSuspendedEnded, cmd_abort && suspended_q && !active_q)

  // Mode command in the cycle of an abort, by source class, or of the acknowledgement
  `TN_COVER(CoverSuspendAbort, suspend_ok && abort_now)
  `TN_COVER(CoverResumeAbort, resume_ok && abort_now)
  `TN_COVER(CoverModeAbortLoadStore, (suspend_ok || resume_ok) && active_q
                                      && (lsu_ev_i.uncorr || lsu_ev_i.poison || lsu_ev_i.noticed_retire
                                          || lsu_ev_i.uncacheable || lsu_ev_i.susp_conflict
                                          || lsu_ev_i.susp_txn))
  `TN_COVER(CoverModeAbortSnoop, (suspend_ok || resume_ok) && active_q && snp_abort_i.valid)
  `TN_COVER(CoverModeAbortCapacity, (suspend_ok || resume_ok) && active_q && cap_abort_i.valid)
  `TN_COVER(CoverModeAbortTag, (suspend_ok || resume_ok) && active_q && tag_abort_i.valid)
  `TN_COVER(CoverBadModeAbort, (suspend_bad || resume_bad) && abort_now)
  `TN_COVER(CoverSuspendAck, suspend_ok && ack_taken)
  `TN_COVER(CoverResumeAck, resume_ok && ack_taken)
  `TN_COVER(CoverSiblingBeatsCommit,
            sib_load_taken && active_q && end_pending_q && !smb_txn_busy_i)
  `TN_COVER(CoverStaleOldEpoch, lsu_ev_i.sib_conflict && load_old && active_q)
  `TN_COVER(CoverStaleEnded, lsu_ev_i.sib_conflict && !active_q)
  `TN_COVER(CoverOwnStaleWhileActive, lsu_ev_i.own_pipes != '0 && own_stale)
  `TN_COVER(CoverOwnCurrentAbort, (uncorr_taken || poison_taken || susp_conflict_taken) && active_q)
  `TN_COVER(CoverSuspAbortOutranked, active_q && susp_raised && abort_cause != CAUSE_CONFLICT
                                     && abort_cause != CAUSE_ILLEGAL)

endmodule
