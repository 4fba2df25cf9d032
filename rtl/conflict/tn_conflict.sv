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
    input  logic         snp_held_i,     // an executed, unretired load has read the line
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
    input  cfg_t                         cfg_i,
    input  thread_mask_t                 wb_mark_alloc_i,  // threads of an entry allocated now
    input  thread_mask_t                 wb_held_i,        // threads held by a live entry
    output thread_mask_t                 rs_clear_req_o,   // threads ready for a ReadSetClear
    input  logic                         rs_clear_gnt_i,
    input  logic                         rs_clear_ack_i,
    output thread_mask_t                 rs_track_o,
    output thread_mask_t                 rs_idle_o,
    output logic                         clear_busy_o,
    output rs_state_e   [NumThreads-1:0] rs_state_o,

    output ev_vec_t ev_o
);

  // SIGNATURES
  thread_mask_t active;
  thread_mask_t sig_insert;
  thread_mask_t sig_clear;
  thread_mask_t sig_s_hit;
  thread_mask_t sig_m_hit;

  always_comb begin
    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      active[thread]     = txn_i[thread].active;
      sig_insert[thread] = evict_i.valid & evict_i.state.r[thread] & txn_i[thread].active;
      sig_clear[thread]  = txn_i[thread].commit_q | txn_i[thread].abort_q;
    end
  end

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
          snp_aborts[thread]     = line_w[thread];
          snp_cause[thread]      = line_w[thread] ? CAUSE_CONFLICT : CAUSE_NONE;
          snp_shared_hit[thread] = ~line_w[thread] & (line_r[thread] | absent_sig_hit[thread]);
        end else if (snp_peer_inv) begin
          if (line_r[thread] || line_w[thread]) begin
            snp_aborts[thread] = 1'b1;
            snp_cause[thread]  = CAUSE_CONFLICT;
          end else if (absent_sig_hit[thread]) begin
            snp_aborts[thread] = 1'b1;
            snp_cause[thread]  = CAUSE_SIGNATURE;
          end
        end else if (snp_evict_inv) begin
          if (line_r[thread] || line_w[thread] || absent_sig_hit[thread]) begin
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
      snp_abort_o[thread] = '{valid: snp_aborts[thread], cause: snp_cause[thread], default: '0};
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
  // A line without R and W never aborts a snoop, so a snoop that finds it through prefetch
  // or unretired loads is counted without looking at the verdict. Inserts and hits count one
  // per signature.
  thread_mask_t sig_hit_s;
  thread_mask_t sig_hit_m;
  logic         spec_safe;
  ev_vec_t      ev_d;
  ev_vec_t      ev_q;

  assign sig_hit_s = check & absent_sig_hit;
  assign sig_hit_m = sig_m_valid_q ? sig_m_hit_o : '0;
  assign spec_safe = (|check) & line_clean & (snp_check_i.state.p | snp_held_i);

  always_comb begin
    ev_d                    = '0;
    ev_d[EV_SIG_INSERT]     = EvCntW'($countones(sig_insert & ~sig_clear));
    ev_d[EV_SIG_HIT]        = EvCntW'($countones(sig_hit_s)) + EvCntW'($countones(sig_hit_m));
    ev_d[EV_SNP_SPEC_SAFE]  = EvCntW'(spec_safe);
    ev_d[EV_STALE_CONFLICT] = EvCntW'($countones(cap_stale));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ev_q <= '0;
    end else begin
      ev_q <= ev_d;
    end
  end

  assign ev_o = ev_q;

  // ASSERTIONS
  `TN_ASSERT_KNOWN(CheckValidKnown, snp_check_i.valid)
  `TN_ASSERT(CheckKnown, snp_check_i.valid |-> !$isunknown(snp_check_i))
  `TN_ASSERT_ONEHOT0(CheckSlotOneHot, snp_check_i.slot)
  `TN_ASSERT(CheckHasSlot, snp_check_i.valid |-> snp_check_i.slot != '0)
  `TN_ASSERT_KNOWN(EvictValidKnown, evict_i.valid)
  `TN_ASSERT(EvictKnown, evict_i.valid |-> !$isunknown({evict_i.line, evict_i.state}))
  `TN_ASSERT_KNOWN(CapReqKnown, cap_req_i)
  `TN_ASSERT_KNOWN(TxnKnown, txn_i)
  `TN_ASSERT_NEVER(AbortAndShared, snp_verdict_o.aborts != '0 && snp_verdict_o.answer_shared)
  `TN_ASSERT_NEVER(SharedOnInvalidate, snp_verdict_o.answer_shared && snp_check_i.op == SNP_INVALID)
  `TN_ASSERT_NEVER(PrefetchOnlyConflicts, snp_aborts != '0 && line_clean)
  `TN_ASSERT(HeldOnHit, snp_held_i |-> snp_check_i.valid && snp_check_i.present)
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
  `TN_COVER(CoverSpecSafe, ev_d[EV_SNP_SPEC_SAFE] != '0)
  `TN_COVER(CoverSpecSafeHeld, spec_safe && !snp_check_i.state.p)
  `TN_COVER(CoverSpecSafeSharedHeld, spec_safe && snp_shared && snp_held_i)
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

  // READ-SET EXTENSION
  assign rs_clear_req_o = '0;
  assign rs_track_o = '0;
  assign rs_idle_o = '1;
  assign clear_busy_o = 1'b0;
  assign rs_state_o = {NumThreads{RS_IDLE}};

endmodule
