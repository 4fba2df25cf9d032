// Read-set and write-set checks of snoops, the signature and capacity aborts.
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
    // Only presence, R, W and P decide a conflict
    /* verilator lint_off UNUSEDSIGNAL */
    input  s_snp_check_t snp_check_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         snp_held_i,     // an executed, unretired load has read the line
    output snp_verdict_t snp_verdict_o,

    // M PIPE
    input  sig_req_t sig_m_req_i,
    output logic     sig_m_hit_o,
    // Only the line and R of a victim are needed to insert it
    /* verilator lint_off UNUSEDSIGNAL */
    input  evict_t   evict_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic     cap_req_i,

    // TRANSACTIONS
    // Depth and the abort handshake do not change a conflict
    /* verilator lint_off UNUSEDSIGNAL */
    input  txn_state_t txn_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output abort_req_t snp_abort_o,
    output abort_req_t cap_abort_o,

    output ev_vec_t ev_o
);

  // SIGNATURE
  logic sig_insert;
  logic sig_clear;
  logic sig_s_hit;
  logic sig_m_hit;

  assign sig_insert = evict_i.valid & evict_i.state.r[0] & txn_i.active;
  assign sig_clear  = txn_i.commit_q | txn_i.abort_q;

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
  logic check;
  logic snp_shared;
  logic snp_peer_inv;
  logic snp_evict_inv;
  logic line_r;
  logic line_w;
  logic line_clean;
  logic absent_sig_hit;

  assign check          = snp_check_i.valid & txn_i.active;
  assign snp_shared     = snp_check_i.op == SNP_SHARED;
  assign snp_peer_inv   = (snp_check_i.op == SNP_INVALID) & ~snp_check_i.evict;
  assign snp_evict_inv  = (snp_check_i.op == SNP_INVALID) & snp_check_i.evict;
  assign line_r         = snp_check_i.present & snp_check_i.state.r[0];
  assign line_w         = snp_check_i.present & snp_check_i.state.w;
  assign line_clean     = snp_check_i.present & ~snp_check_i.state.r[0] & ~snp_check_i.state.w;
  assign absent_sig_hit = ~snp_check_i.present & sig_s_hit;

  logic   snp_aborts;
  cause_e snp_cause;
  logic   snp_answer_shared;

  always_comb begin
    snp_aborts        = 1'b0;
    snp_cause         = CAUSE_NONE;
    snp_answer_shared = 1'b0;
    if (check) begin
      if (snp_shared) begin
        snp_aborts        = line_w;
        snp_cause         = line_w ? CAUSE_CONFLICT : CAUSE_NONE;
        snp_answer_shared = ~line_w & (line_r | absent_sig_hit);
      end else if (snp_peer_inv) begin
        if (line_r || line_w) begin
          snp_aborts = 1'b1;
          snp_cause  = CAUSE_CONFLICT;
        end else if (absent_sig_hit) begin
          snp_aborts = 1'b1;
          snp_cause  = CAUSE_SIGNATURE;
        end
      end else if (snp_evict_inv) begin
        if (line_r || line_w || absent_sig_hit) begin
          snp_aborts = 1'b1;
          snp_cause  = CAUSE_CAPACITY;
        end
      end
    end
  end

  assign snp_verdict_o = '{
          valid: snp_check_i.valid,
          slot: snp_check_i.slot,
          aborts: {1'b0, snp_aborts},
          cause: {CAUSE_NONE, snp_cause},
          answer_shared: snp_answer_shared
      };
  assign snp_abort_o = '{
          valid: snp_aborts,
          cause: snp_cause,
          default: '0
      };

  // INSTALL LOOKUP
  logic sig_m_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sig_m_valid_q <= 1'b0;
    end else begin
      sig_m_valid_q <= sig_m_req_i.valid;
    end
  end

  assign sig_m_hit_o = sig_m_hit & txn_i.active;

  // CAPACITY
  // A request is one stretch of cap_req_i. It is counted as stale once, and
  // never after it has raised an abort.
  logic cap_seen_q;
  logic cap_stale;

  assign cap_abort_o = '{
          valid: cap_req_i & txn_i.active,
          cause: cap_req_i & txn_i.active ? CAUSE_CAPACITY : CAUSE_NONE,
          default: '0
      };
  assign cap_stale = cap_req_i & ~txn_i.active & ~cap_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cap_seen_q <= 1'b0;
    end else begin
      cap_seen_q <= cap_req_i;
    end
  end

  // EVENTS
  // A line without R and W never aborts a snoop, so a snoop that finds it through prefetch
  // or unretired loads is counted without looking at the verdict.
  logic    sig_hit_s;
  logic    sig_hit_m;
  logic    spec_safe;
  ev_vec_t ev_d;
  ev_vec_t ev_q;

  assign sig_hit_s = check & absent_sig_hit;
  assign sig_hit_m = sig_m_valid_q & sig_m_hit_o;
  assign spec_safe = check & line_clean & (snp_check_i.state.p | snp_held_i);

  always_comb begin
    ev_d                    = '0;
    ev_d[EV_SIG_INSERT]     = EvCntW'(sig_insert && !sig_clear);
    ev_d[EV_SIG_HIT]        = EvCntW'(sig_hit_s) + EvCntW'(sig_hit_m);
    ev_d[EV_SNP_SPEC_SAFE]  = EvCntW'(spec_safe);
    ev_d[EV_STALE_CONFLICT] = EvCntW'(cap_stale);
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
  `TN_ASSERT_NEVER(AbortWhileIdle, (snp_abort_o.valid || cap_abort_o.valid) && !txn_i.active)
  `TN_ASSERT(AbortHasCause, snp_abort_o.valid |-> snp_abort_o.cause != CAUSE_NONE)
  `TN_ASSERT_NEVER(AbortAndShared, snp_verdict_o.aborts && snp_verdict_o.answer_shared)
  `TN_ASSERT_NEVER(SharedOnInvalidate, snp_verdict_o.answer_shared && snp_check_i.op == SNP_INVALID)
  `TN_ASSERT_NEVER(PrefetchOnlyConflicts, snp_aborts && line_clean)
  `TN_ASSERT(HeldOnHit, snp_held_i |-> snp_check_i.valid && snp_check_i.present)
  `TN_ASSERT_NEVER(WriteSetVictim, evict_i.valid && evict_i.state.w && txn_i.active)
  `TN_ASSERT(SignatureHitsBound, ev_o[EV_SIG_HIT] <= EvCntW'(2))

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

  `TN_COVER(CoverSnoopSigAbort, snp_aborts && snp_cause == CAUSE_SIGNATURE)
  `TN_COVER(CoverSharedBySig, snp_answer_shared && !snp_check_i.present)
  `TN_COVER(CoverSpecSafe, ev_d[EV_SNP_SPEC_SAFE] != '0)
  `TN_COVER(CoverSpecSafeHeld, spec_safe && !snp_check_i.state.p)
  `TN_COVER(CoverSpecSafeSharedHeld, spec_safe && snp_shared && snp_held_i)
  `TN_COVER(CoverStaleCapacity, cap_stale)
  `TN_COVER(CoverInsertAtLookup, sig_insert && snp_check_i.valid && !snp_check_i.present)
  `TN_COVER(CoverBothHits, sig_hit_s && sig_hit_m)

endmodule
