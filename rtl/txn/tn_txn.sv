// Transaction state of both threads, with their events and error reports merged.
`include "tn_assert.svh"

module tn_txn
  import tn_pkg::*;
(
    input logic clk_i,
    // The assertion macros read the asynchronous reset in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // CORE, ONE PORT PER THREAD
    input  logic     [NumThreads-1:0] cmd_valid_i,
    output logic     [NumThreads-1:0] cmd_ready_o,
    input  txn_cmd_t [NumThreads-1:0] cmd_i,
    output logic     [NumThreads-1:0] rsp_valid_o,
    output txn_rsp_t [NumThreads-1:0] rsp_o,
    input  logic     [NumThreads-1:0] abort_ack_i,

    // ABORT SOURCES, BY TARGET THREAD
    input lsu_txn_ev_t  [NumThreads-1:0] lsu_ev_i,
    input abort_req_t   [NumThreads-1:0] snp_abort_i,
    input abort_req_t   [NumThreads-1:0] cap_abort_i,
    input abort_req_t   [NumThreads-1:0] tag_abort_i,
    input thread_mask_t                  smb_txn_busy_i,

    // STATE
    output txn_state_t [NumThreads-1:0]            txn_o,
    output txn_state_t [NumThreads-1:0]            txn_next_o,
    output logic       [NumThreads-1:0][HistW-1:0] abort_hist_o,
    output cause_e     [NumThreads-1:0]            last_cause_o,

    output ev_vec_t  ev_o,
    output sev_vec_t sev_o,
    output err_rep_t err_o
);

  // Transaction events of thread 1 and their slots in the second window
  localparam int unsigned NumCopy = 13;

  localparam event_e [NumCopy-1:0] CopyEvent = {
    EV_ABT_SUSP,
    EV_TXN_SUSPEND,
    EV_ABT_EXPLICIT,
    EV_ABT_POISON,
    EV_ABT_UNCORR,
    EV_ABT_ILLEGAL,
    EV_ABT_NEST,
    EV_ABT_UNCACHEABLE,
    EV_ABT_SIGNATURE,
    EV_ABT_CAPACITY,
    EV_ABT_CONFLICT,
    EV_TXN_COMMIT,
    EV_TXN_BEGIN
  };

  localparam smt_event_e [NumCopy-1:0] CopySmtEvent = {
    SEV_T1_ABT_SUSP,
    SEV_T1_TXN_SUSPEND,
    SEV_T1_ABT_EXPLICIT,
    SEV_T1_ABT_POISON,
    SEV_T1_ABT_UNCORR,
    SEV_T1_ABT_ILLEGAL,
    SEV_T1_ABT_NEST,
    SEV_T1_ABT_UNCACHEABLE,
    SEV_T1_ABT_SIGNATURE,
    SEV_T1_ABT_CAPACITY,
    SEV_T1_ABT_CONFLICT,
    SEV_T1_TXN_COMMIT,
    SEV_T1_TXN_BEGIN
  };

  `TN_ASSERT_INIT(TwoThreads, NumThreads == 2)
  `TN_ASSERT_INIT(CopiesFillWindow, NumCopy + 2 * NumThreads == SEV_COUNT)

  // THREADS
  // Thread 1 raises only transaction events, bad sequences and stale requests
  /* verilator lint_off UNUSEDSIGNAL */
  ev_vec_t  [NumThreads-1:0] thread_ev;
  /* verilator lint_on UNUSEDSIGNAL */
  ev_cnt_t  [NumThreads-1:0] thread_sib_ev;
  ev_cnt_t  [NumThreads-1:0] thread_mark_ev;
  err_rep_t [NumThreads-1:0] thread_err;

  for (genvar t = 0; t < NumThreads; t++) begin : gen_thread
    tn_txn_thread #(
        .Thread(thread_t'(t))
    ) u_thread (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .cmd_valid_i   (cmd_valid_i[t]),
        .cmd_ready_o   (cmd_ready_o[t]),
        .cmd_i         (cmd_i[t]),
        .rsp_valid_o   (rsp_valid_o[t]),
        .rsp_o         (rsp_o[t]),
        .abort_ack_i   (abort_ack_i[t]),
        .lsu_ev_i      (lsu_ev_i[t]),
        .snp_abort_i   (snp_abort_i[t]),
        .cap_abort_i   (cap_abort_i[t]),
        .tag_abort_i   (tag_abort_i[t]),
        .smb_txn_busy_i(smb_txn_busy_i[t]),
        .txn_o         (txn_o[t]),
        .txn_next_o    (txn_next_o[t]),
        .abort_hist_o  (abort_hist_o[t]),
        .last_cause_o  (last_cause_o[t]),
        .ev_o          (thread_ev[t]),
        .sib_ev_o      (thread_sib_ev[t]),
        .mark_ev_o     (thread_mark_ev[t]),
        .err_o         (thread_err[t])
    );
  end

  // EVENTS
  // Thread 0 keeps the released slots. Bad sequences and stale requests count both threads.
  always_comb begin
    ev_o                      = thread_ev[0];
    ev_o[EV_BAD_TXN]          = thread_ev[0][EV_BAD_TXN] + thread_ev[1][EV_BAD_TXN];
    ev_o[EV_STALE_CONFLICT]   = thread_ev[0][EV_STALE_CONFLICT] + thread_ev[1][EV_STALE_CONFLICT];

    sev_o                     = '0;
    sev_o[SEV_T0_ABT_SIBLING] = thread_sib_ev[0];
    sev_o[SEV_T1_ABT_SIBLING] = thread_sib_ev[1];
    sev_o[SEV_T0_ABT_MARK]    = thread_mark_ev[0];
    sev_o[SEV_T1_ABT_MARK]    = thread_mark_ev[1];
    for (int unsigned copy = 0; copy < NumCopy; copy++) begin
      sev_o[CopySmtEvent[copy]] = thread_ev[1][CopyEvent[copy]];
    end
  end

  // ERRORS
  // One report a cycle. Thread 1's error of a cycle in which thread 0 also has one is
  // counted in EV_BAD_TXN only.
  assign err_o = thread_err[0].valid ? thread_err[0] : thread_err[1];

  // ASSERTIONS
  for (genvar t = 0; t < NumThreads; t++) begin : gen_thread_checks
    `TN_ASSERT(ErrorThread, thread_err[t].valid |-> thread_err[t].thread == thread_t'(t))
  end
  `TN_ASSERT_ONEHOT0(OneAbortEventT1, sev_o[SEV_T1_ABT_EXPLICIT:SEV_T1_ABT_CONFLICT])
  // Each load pipe raises at most one request a cycle against each thread
  `TN_ASSERT(StalePerPipe, ev_o[EV_STALE_CONFLICT] <= EvCntW'(NumLdPorts * NumThreads))
  `TN_COVER(CoverBothCommit, txn_o[0].commit_q && txn_o[1].commit_q)
  `TN_COVER(CoverBothAbort, txn_o[0].abort_q && txn_o[1].abort_q)
  `TN_COVER(CoverCommitBesideAbort, txn_o[0].commit_q && txn_o[1].abort_q)
  `TN_COVER(CoverBothErrors, thread_err[0].valid && thread_err[1].valid)

endmodule
