// Read-set and write-set checks of snoops against both threads, the signatures and capacity aborts.
`include "tn_assert.svh"

module tn_conflict
  import tn_pkg::*;
(
    input logic clk_i,
    // The assertion macros read the asynchronous reset in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // S PIPE
    input  sig_req_t     sig_s_req_i,
    // Only presence, R, W, the owner and P decide a conflict
    /* verilator lint_off UNUSEDSIGNAL */
    input  s_snp_check_t snp_check_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         snp_held_i,     // an unretired load read the line of the last check
    output snp_verdict_t snp_verdict_o,

    // M PIPE
    input  sig_req_t     sig_m_req_i,
    output thread_mask_t sig_m_hit_o,
    // Only the line, R and the W owner of a victim are needed
    /* verilator lint_off UNUSEDSIGNAL */
    input  evict_t       evict_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  thread_mask_t cap_req_i,      // M2 holds a W victim of these owners
    input  logic         cap_sibling_i,  // for a fill of the other thread

    // TRANSACTIONS
    // Depth and the abort handshake do not change a conflict
    /* verilator lint_off UNUSEDSIGNAL */
    input  txn_state_t [NumThreads-1:0] txn_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output abort_req_t [NumThreads-1:0] snp_abort_o,
    output abort_req_t [NumThreads-1:0] cap_abort_o,

    // READ-SET EXTENSION
    input  logic                         evict_upgrade_i,  // the victim's line has an Upgrade in flight
    // Only RS_EXT is read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                         cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  thread_mask_t                 wb_mark_alloc_i,  // threads of an entry allocated now
    input  thread_mask_t                 wb_held_i,        // threads held by a live entry
    output thread_mask_t                 rs_clear_req_o,   // threads ready for a ReadSetClear
    input  logic                         rs_clear_gnt_i,
    input  logic                         rs_clear_ack_i,
    output thread_mask_t                 rs_track_o,
    output thread_mask_t                 rs_track_next_o,  // rs_track_o of the next cycle
    output thread_mask_t                 rs_idle_o,        // IDLE with the pending pulse applied
    output logic                         clear_busy_o,
    output rs_state_e   [NumThreads-1:0] rs_state_o,

    output ev_vec_t ev_o
);

  // TRACKING STATE
  rs_state_e [NumThreads-1:0] rs_state_q;
  rs_state_e [NumThreads-1:0] rs_state_d;
  rs_state_e [NumThreads-1:0] rs_state_now;  // with the pending pulse applied
  thread_mask_t               rs_txn_q;
  thread_mask_t               rs_txn_d;
  thread_mask_t               marked_q;
  thread_mask_t               marked_d;
  thread_mask_t               rs_track_q;
  thread_mask_t               rs_track_d;
  thread_mask_t               rs_idle_q;     // before the pending pulse
  thread_mask_t               clear_q;
  thread_mask_t               clear_d;
  logic                       clear_busy_q;
  thread_mask_t               active;
  thread_mask_t               pulse;
  thread_mask_t               track;         // TRACK with the pending pulse applied
  thread_mask_t               outer_begin;
  thread_mask_t               clear_ready;
  thread_mask_t               ack_track;
  logic                       clear_load;
  logic                       clear_done;

  always_comb begin
    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      active[thread]      = txn_i[thread].active;
      pulse[thread]       = txn_i[thread].commit_q | txn_i[thread].abort_q;
      outer_begin[thread] = txn_i[thread].outer_begin;
      clear_ready[thread] = rs_state_q[thread] == RS_CLEAR_WAIT;
    end
  end

  assign track = rs_track_q & ~pulse;

  // The clear
  // A grant while a clear is in flight would lose the mask of that clear, so it loads nothing.
  assign rs_clear_req_o = clear_busy_q ? '0 : clear_ready & ~wb_held_i;
  assign clear_load     = rs_clear_gnt_i & (rs_clear_req_o != '0);
  assign clear_done     = rs_clear_ack_i & clear_busy_q;

  always_comb begin
    clear_d = clear_q;
    if (clear_done) begin
      clear_d = '0;
    end
    if (clear_load) begin
      clear_d = rs_clear_req_o;
    end
  end

  // Per thread
  // The pulse cycle still holds TRACK in rs_state_q, so the pulse is applied first and a
  // TBEGIN taken in the same cycle sees IDLE or CLEAR_WAIT. An acknowledgement in the decision
  // cycle enters TRACK, which the pulse leaves in the next cycle, as marked_q is clear by then.
  assign ack_track = (outer_begin & {NumThreads{cfg_i.rs_ext}}) | (active & ~pulse & rs_txn_q);

  always_comb begin
    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      rs_state_now[thread] = rs_state_q[thread];
      if (rs_state_q[thread] == RS_TRACK && pulse[thread]) begin
        rs_state_now[thread] = marked_q[thread] ? RS_CLEAR_WAIT : RS_IDLE;
      end

      rs_state_d[thread] = rs_state_now[thread];
      unique case (rs_state_now[thread])
        RS_IDLE: begin
          if (outer_begin[thread] && cfg_i.rs_ext) begin
            rs_state_d[thread] = RS_TRACK;
          end
        end
        RS_CLEAR_WAIT: begin
          if (clear_load && rs_clear_req_o[thread]) begin
            rs_state_d[thread] = RS_CLEAR_SENT;
          end
        end
        RS_CLEAR_SENT: begin
          if (clear_done && clear_q[thread]) begin
            rs_state_d[thread] = ack_track[thread] ? RS_TRACK : RS_IDLE;
          end
        end
        default: ;
      endcase

      rs_txn_d[thread] = outer_begin[thread] ? cfg_i.rs_ext : rs_txn_q[thread];

      marked_d[thread] = marked_q[thread];
      if (rs_state_d[thread] == RS_TRACK && rs_state_now[thread] != RS_TRACK) begin
        marked_d[thread] = 1'b0;
      end
      if (wb_mark_alloc_i[thread]) begin
        marked_d[thread] = 1'b1;
      end
    end
  end

  always_comb begin
    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      rs_track_d[thread] = rs_state_d[thread] == RS_TRACK;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rs_state_q   <= {NumThreads{RS_IDLE}};
      rs_txn_q     <= '0;
      marked_q     <= '0;
      rs_track_q   <= '0;
      rs_idle_q    <= '1;
      clear_q      <= '0;
      clear_busy_q <= 1'b0;
    end else begin
      rs_state_q   <= rs_state_d;
      rs_txn_q     <= rs_txn_d;
      marked_q     <= marked_d;
      clear_q      <= clear_d;
      clear_busy_q <= clear_d != '0;
      rs_track_q   <= rs_track_d;
      for (int unsigned thread = 0; thread < NumThreads; thread++) begin
        rs_idle_q[thread]  <= rs_state_d[thread] == RS_IDLE;
      end
    end
  end

  // The pulse is applied behind the flops, from tn_txn's registered state, so no decision of
  // this cycle reaches a flop here. A thread whose pulse ends a TRACK without marks reads IDLE
  // in the pulse cycle.
  assign rs_idle_o    = rs_idle_q | (rs_track_q & ~marked_q & pulse);
  assign rs_track_o   = rs_track_q;
  assign rs_track_next_o = rs_track_d;
  assign clear_busy_o = clear_busy_q;
  assign rs_state_o   = rs_state_q;

  // SIGNATURES
  // A marked victim stays out of the signatures unless an Upgrade of its line is in flight,
  // because then no notice carries its marks.
  thread_mask_t sig_insert;
  thread_mask_t sig_clear;
  thread_mask_t sig_s_hit;
  thread_mask_t sig_m_hit;
  logic         victim_to_signature;

  assign victim_to_signature = (evict_i.marks == '0) | evict_upgrade_i;

  always_comb begin
    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      sig_insert[thread] = evict_i.valid & evict_i.state.r[thread] & txn_i[thread].active
                         & victim_to_signature;
    end
  end

  assign sig_clear = pulse;

  tn_conflict_sig u_sig (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .s_req_i      (sig_s_req_i),
      .s_hit_o      (sig_s_hit),
      .m_req_i      (sig_m_req_i),
      .m_hit_o      (sig_m_hit),
      .insert_i     (sig_insert),
      .insert_line_i(evict_i.line),
      .clear_i      (sig_clear)
  );

  // SNOOP CHECK
  // Each thread is checked on its own: its R bit, a W line that it owns, and its signature.
  thread_mask_t check;
  logic         snp_shared;
  logic         snp_peer_inv;
  logic         snp_evict_inv;
  thread_mask_t w_owner;
  thread_mask_t line_r;
  thread_mask_t line_w;
  logic         line_clean;
  thread_mask_t absent_sig_hit;

  assign snp_shared    = snp_check_i.op == SNP_SHARED;
  assign snp_peer_inv  = (snp_check_i.op == SNP_INVALID) & ~snp_check_i.evict;
  assign snp_evict_inv = (snp_check_i.op == SNP_INVALID) & snp_check_i.evict;
  assign w_owner       = thread_mask_t'(1) << snp_check_i.state.owner;
  assign line_clean    = snp_check_i.present & ~(|snp_check_i.state.r) & ~snp_check_i.state.w;

  always_comb begin
    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      check[thread]          = snp_check_i.valid & txn_i[thread].active;
      line_r[thread]         = snp_check_i.present & snp_check_i.state.r[thread];
      line_w[thread]         = snp_check_i.present & snp_check_i.state.w & w_owner[thread];
      absent_sig_hit[thread] = ~snp_check_i.present & sig_s_hit[thread];
    end
  end

  // Mark check
  // Every input of mark_hit is a flop, so the term settles well before the tag compare. It
  // joins each abort and shared OR as its last input and adds no level behind the compare.
  thread_mask_t mark_hit;
  thread_mask_t mark_abort;
  thread_mask_t snp_old_marks;

  assign mark_hit      = (snp_check_i.marks | snp_check_i.entry_marks) & track & check;
  assign mark_abort    = (snp_check_i.op == SNP_INVALID) ? mark_hit : '0;
  assign snp_old_marks = snp_check_i.valid ? snp_check_i.marks & ~track : '0;

  thread_mask_t                  snp_aborts;
  cause_e       [NumThreads-1:0] snp_cause;
  thread_mask_t                  snp_shared_hit;
  logic                          snp_answer_shared;

  always_comb begin
    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      snp_aborts[thread]     = 1'b0;
      snp_cause[thread]      = CAUSE_NONE;
      snp_shared_hit[thread] = 1'b0;
      if (check[thread]) begin
        if (snp_shared) begin
          // A mark hit keeps this L1 listed whatever the line's state, even when the line is
          // W of the same thread and the snoop aborts it.
          snp_aborts[thread]     = line_w[thread];
          snp_cause[thread]      = line_w[thread] ? CAUSE_CONFLICT : CAUSE_NONE;
          snp_shared_hit[thread] = (~line_w[thread] & (line_r[thread] | absent_sig_hit[thread]))
                                 | mark_hit[thread];
        end else if (snp_peer_inv) begin
          if (line_r[thread] || line_w[thread] || mark_hit[thread]) begin
            snp_aborts[thread] = 1'b1;
            snp_cause[thread]  = CAUSE_CONFLICT;
          end else if (absent_sig_hit[thread]) begin
            snp_aborts[thread] = 1'b1;
            snp_cause[thread]  = CAUSE_SIGNATURE;
          end
        end else if (snp_evict_inv) begin
          if (line_r[thread] || line_w[thread] || absent_sig_hit[thread]
              || mark_hit[thread]) begin
            snp_aborts[thread] = 1'b1;
            snp_cause[thread]  = CAUSE_CAPACITY;
          end
        end
      end
    end
  end

  assign snp_answer_shared = |snp_shared_hit;

  assign snp_verdict_o = '{
          valid: snp_check_i.valid,
          slot: snp_check_i.slot,
          aborts: snp_aborts,
          cause: snp_cause,
          answer_shared: snp_answer_shared
      };

  always_comb begin
    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      snp_abort_o[thread] = '{
          valid: snp_aborts[thread],
          cause: snp_cause[thread],
          mark: mark_abort[thread],
          default: '0
      };
    end
  end

  // INSTALL LOOKUP
  logic sig_m_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sig_m_valid_q <= 1'b0;
    end else begin
      sig_m_valid_q <= sig_m_req_i.valid;
    end
  end

  assign sig_m_hit_o = sig_m_hit & active;

  // CAPACITY
  // A request is one stretch of cap_req_i for its owner. It is counted as stale once, and
  // never after it has raised an abort.
  thread_mask_t cap_seen_q;
  thread_mask_t cap_stale;

  always_comb begin
    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      cap_abort_o[thread] = '{
          valid: cap_req_i[thread] & txn_i[thread].active,
          cause: cap_req_i[thread] & txn_i[thread].active ? CAUSE_CAPACITY : CAUSE_NONE,
          sibling: cap_sibling_i,
          default: '0
      };
    end
  end

  assign cap_stale = cap_req_i & ~active & ~cap_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cap_seen_q <= '0;
    end else begin
      cap_seen_q <= cap_req_i;
    end
  end

  // EVENTS
  // A line without R and W aborts a snoop only through a mark, so a snoop that finds it
  // through prefetch or unretired loads is counted unless it has a mark hit. Inserts and hits
  // count one per signature.
  thread_mask_t sig_hit_s;
  thread_mask_t sig_hit_m;
  ev_vec_t      ev_d;
  ev_vec_t      ev_q;

  assign sig_hit_s = check & absent_sig_hit;
  assign sig_hit_m = sig_m_valid_q ? sig_m_hit_o : '0;

  always_comb begin
    ev_d                    = '0;
    ev_d[EV_SIG_INSERT]     = EvCntW'($countones(sig_insert & ~sig_clear));
    ev_d[EV_SIG_HIT]        = EvCntW'($countones(sig_hit_s)) + EvCntW'($countones(sig_hit_m));
    ev_d[EV_STALE_CONFLICT] = EvCntW'($countones(cap_stale));
    ev_d[EV_RSX_OLD_MARK]   = EvCntW'(snp_old_marks != '0);
    ev_d[EV_RSX_SIG_TRACK]  = EvCntW'($countones(sig_insert & track));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ev_q <= '0;
    end else begin
      ev_q <= ev_d;
    end
  end

  // Speculatively held lines
  // tn_lsu answers snp_held_i from a flop in the cycle after the check, so the other terms are
  // registered here and the count is formed behind the flops. It leaves in the same cycle as
  // the events registered in ev_q.
  logic spec_clean;       // checked in a transaction, clean, no mark hit
  logic spec_clean_q;
  logic spec_prefetch_q;  // spec_clean of a line with P
  logic spec_safe;

  assign spec_clean = (|check) & line_clean & (mark_hit == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spec_clean_q    <= 1'b0;
      spec_prefetch_q <= 1'b0;
    end else begin
      spec_clean_q    <= spec_clean;
      spec_prefetch_q <= spec_clean & snp_check_i.state.p;
    end
  end

  assign spec_safe = spec_prefetch_q | (spec_clean_q & snp_held_i);

  always_comb begin
    ev_o                   = ev_q;
    ev_o[EV_SNP_SPEC_SAFE] = EvCntW'(spec_safe);
  end

  // ASSERTIONS
  `TN_ASSERT_KNOWN(CheckValidKnown, snp_check_i.valid)
  `TN_ASSERT(CheckKnown, snp_check_i.valid |-> !$isunknown(snp_check_i))
  `TN_ASSERT_ONEHOT0(CheckSlotOneHot, snp_check_i.slot)
  `TN_ASSERT(CheckHasSlot, snp_check_i.valid |-> snp_check_i.slot != '0)
  `TN_ASSERT_KNOWN(EvictValidKnown, evict_i.valid)
  `TN_ASSERT(EvictKnown, evict_i.valid |-> !$isunknown({evict_i.line, evict_i.state}))
  `TN_ASSERT_KNOWN(CapReqKnown, cap_req_i)
  `TN_ASSERT_KNOWN(TxnKnown, txn_i)
  `TN_ASSERT_NEVER(AbortAndShared, snp_verdict_o.aborts != '0 && snp_verdict_o.answer_shared
                                   && mark_hit == '0)
  `TN_ASSERT_NEVER(SharedOnInvalidate, snp_verdict_o.answer_shared && snp_check_i.op == SNP_INVALID)
  `TN_ASSERT_NEVER(PrefetchOnlyConflicts, (snp_aborts & ~mark_abort) != '0 && line_clean)
  `TN_ASSERT(HeldOnHit, snp_held_i |-> $past(snp_check_i.valid && snp_check_i.present))
  `TN_ASSERT_NEVER(WriteSetVictim, evict_i.valid && evict_i.state.w
                                   && txn_i[evict_i.state.owner].active)
  `TN_ASSERT_NEVER(WriteLineInOtherReadSet,
                   snp_check_i.valid && snp_check_i.present && snp_check_i.state.w
                   && snp_check_i.state.r[~snp_check_i.state.owner])
  `TN_ASSERT(SignatureHitsBound, ev_o[EV_SIG_HIT] <= EvCntW'(2 * NumThreads))
  for (genvar thread = 0; thread < NumThreads; thread++) begin : gen_thread_checks
    `TN_ASSERT_NEVER(AbortWhileIdle, (snp_abort_o[thread].valid || cap_abort_o[thread].valid)
                                     && !txn_i[thread].active)
    `TN_ASSERT(AbortHasCause, snp_abort_o[thread].valid |-> snp_abort_o[thread].cause != CAUSE_NONE)
    `TN_ASSERT(VerdictMatchesAbort, snp_verdict_o.aborts[thread] == snp_abort_o[thread].valid)
  end

`ifndef TN_ASSERT_OFF
  // The S0 hash must belong to the snoop that reaches S1
  line_addr_t sig_s_line_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sig_s_line_q <= '0;
    end else if (sig_s_req_i.valid) begin
      sig_s_line_q <= sig_s_req_i.line;
    end
  end

  `TN_ASSERT(CheckMatchesHash, snp_check_i.valid |-> snp_check_i.line == sig_s_line_q)
`endif

  `TN_COVER(CoverSnoopSigAbort, snp_aborts != '0 && snp_cause[0] == CAUSE_SIGNATURE)
  `TN_COVER(CoverSharedBySig, snp_answer_shared && !snp_check_i.present)
  `TN_COVER(CoverSpecSafe, spec_safe)
  `TN_COVER(CoverSpecSafeHeld, spec_safe && !spec_prefetch_q)
  `TN_COVER(CoverSpecSafeSharedHeld, spec_safe && $past(snp_shared) && snp_held_i)
  `TN_COVER(CoverStaleCapacity, cap_stale != '0)
  `TN_COVER(CoverInsertAtLookup, sig_insert != '0 && snp_check_i.valid && !snp_check_i.present)
  `TN_COVER(CoverBothHits, sig_hit_s != '0 && sig_hit_m != '0)

  // Two threads
  `TN_COVER(CoverSnoopAbortsBoth, snp_aborts == '1)
  `TN_COVER(CoverSnoopAbortsOwnerOnly, snp_aborts == 2'b10 && line_w[1] && check[0])
  `TN_COVER(CoverSharedByThread1, snp_shared_hit == 2'b10)
  `TN_COVER(CoverInsertBoth, sig_insert == '1)
  `TN_COVER(CoverInstallHitsBoth, sig_hit_m == '1)
  `TN_COVER(CoverCapacityOwner1, cap_abort_o[1].valid)

  // READ-SET EXTENSION CHECKS
  `TN_ASSERT_KNOWN(RsInputsKnown, {outer_begin, cfg_i.rs_ext, wb_mark_alloc_i, wb_held_i,
                                   rs_clear_gnt_i, rs_clear_ack_i})
  `TN_ASSERT(GrantOnRequest, rs_clear_gnt_i |-> rs_clear_req_o != '0)
  `TN_ASSERT(GrantWhileIdle, rs_clear_gnt_i |-> clear_q == '0)
  `TN_ASSERT(AckWhileBusy, rs_clear_ack_i |-> clear_q != '0)
  `TN_ASSERT(ClearNotHeld, (rs_clear_req_o & wb_held_i) == '0)
  `TN_ASSERT(SentNotHeld, (clear_q & wb_held_i) == '0)
  `TN_ASSERT(BusyMatchesClear, clear_busy_q == (clear_q != '0))
  `TN_ASSERT(MarkAllocTracked, (wb_mark_alloc_i & ~track) == '0)
  `TN_ASSERT(EvictMarksInR, evict_i.valid |-> (evict_i.marks & ~evict_i.state.r) == '0)
  `TN_ASSERT(EvictMarksTracked, evict_i.valid |-> (evict_i.marks & ~track) == '0)
  `TN_ASSERT(CheckMarksKnown, snp_check_i.valid |-> !$isunknown({snp_check_i.marks,
                                                                 snp_check_i.entry_marks}))
  `TN_ASSERT_NEVER(MarkAbortShared, mark_abort != '0 && snp_verdict_o.answer_shared)
  `TN_ASSERT(OldMarksBound, ev_o[EV_RSX_OLD_MARK] <= EvCntW'(1))
  `TN_ASSERT(SigTrackBound, ev_o[EV_RSX_SIG_TRACK] <= EvCntW'(NumThreads))

  for (genvar thread = 0; thread < NumThreads; thread++) begin : gen_rs_checks
    `TN_ASSERT(TrackOnlyActive, rs_state_q[thread] == RS_TRACK && !pulse[thread]
                                |-> txn_i[thread].active)
    `TN_ASSERT(MarkOnlyTrack, snp_abort_o[thread].mark |-> rs_state_q[thread] == RS_TRACK
                                                          && !pulse[thread])
    `TN_ASSERT(MarkAborts, snp_abort_o[thread].mark |-> snp_abort_o[thread].valid)
    `TN_ASSERT(SentMatchesClear, (rs_state_q[thread] == RS_CLEAR_SENT) == clear_q[thread])
    `TN_ASSERT(TrackCopy, rs_track_q[thread] == (rs_state_q[thread] == RS_TRACK))
    `TN_ASSERT(IdleCopy, rs_idle_q[thread] == (rs_state_q[thread] == RS_IDLE))
    `TN_ASSERT(IdleSeen, rs_idle_o[thread] == (rs_state_now[thread] == RS_IDLE))
    `TN_ASSERT(AckOnlyClear, rs_clear_ack_i && !clear_q[thread] && !pulse[thread]
                             && !outer_begin[thread]
                             |=> $stable(rs_state_q[thread]))
    `TN_ASSERT(PulseLeavesTrack, rs_state_q[thread] == RS_TRACK && pulse[thread]
                                 |=> rs_state_q[thread] != RS_TRACK || $past(outer_begin[thread]))

    // Transitions
    `TN_COVER(CoverIdleToTrack, rs_state_q[thread] == RS_IDLE && rs_state_d[thread] == RS_TRACK)
    `TN_COVER(CoverTrackToWait, rs_state_q[thread] == RS_TRACK
                                && rs_state_d[thread] == RS_CLEAR_WAIT)
    `TN_COVER(CoverTrackToIdle, rs_state_q[thread] == RS_TRACK && rs_state_d[thread] == RS_IDLE)
    `TN_COVER(CoverWaitToSent, rs_state_q[thread] == RS_CLEAR_WAIT
                               && rs_state_d[thread] == RS_CLEAR_SENT)
    `TN_COVER(CoverSentToTrack, rs_state_q[thread] == RS_CLEAR_SENT
                                && rs_state_d[thread] == RS_TRACK)
    `TN_COVER(CoverSentToIdle, rs_state_q[thread] == RS_CLEAR_SENT && rs_state_d[thread] == RS_IDLE)
    `TN_COVER(CoverAckWithBegin, clear_done && clear_q[thread] && outer_begin[thread]
                                 && cfg_i.rs_ext)
    `TN_COVER(CoverAckInPulse, clear_done && clear_q[thread] && pulse[thread])
    `TN_COVER(CoverIdleInPulse, rs_state_q[thread] == RS_TRACK && pulse[thread]
                                && rs_idle_o[thread])
    `TN_COVER(CoverBeginInPulse, rs_state_q[thread] == RS_TRACK && pulse[thread]
                                 && outer_begin[thread])
    `TN_COVER(CoverBeginWhileClearing, outer_begin[thread] && cfg_i.rs_ext
                                       && rs_state_q[thread] inside {RS_CLEAR_WAIT, RS_CLEAR_SENT})
    `TN_COVER(CoverWaitWhileHeld, clear_ready[thread] && wb_held_i[thread])
    `TN_COVER(CoverMarkAbort, mark_abort[thread])
    `TN_COVER(CoverMarkAbortAbsent, mark_abort[thread] && !snp_check_i.present)
    `TN_COVER(CoverMarkEvictAbort, mark_abort[thread] && snp_check_i.evict)
    `TN_COVER(CoverMarkShared, mark_hit[thread] && snp_shared)
    `TN_COVER(CoverEntryMarkOnly, mark_hit[thread] && !snp_check_i.marks[thread])
  end

  `TN_COVER(CoverClearBoth, clear_load && rs_clear_req_o == '1)
  `TN_COVER(CoverReadyWhileBusy, clear_busy_q && (clear_ready & ~wb_held_i) != '0)
  `TN_COVER(CoverMarkAbortsBoth, mark_abort == '1)
  `TN_COVER(CoverOldMark, snp_old_marks != '0)
  `TN_COVER(CoverSigTrack, (sig_insert & track) != '0)
  `TN_COVER(CoverMarkedUpgradeVictim, evict_i.valid && evict_i.marks != '0 && evict_upgrade_i)

endmodule
