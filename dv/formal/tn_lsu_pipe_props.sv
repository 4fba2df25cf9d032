// Isolation properties, error reports and notices of squashed loads for one load pipe, bound
// into every tn_lsu_pipe.
`include "tn_assert.svh"

module tn_lsu_pipe_props
  import tn_pkg::*;
  import tn_lsu_pkg::*;
(
    input logic                             clk_i,
    input logic                             rst_ni,
    input logic                             req_valid_i,
    input logic                             req_ready_o,
    input ld_req_t                          req_i,
    input ltt_replay_t                      replay_i,
    input tag_lookup_rsp_t                  tag_rsp_i,
    input smb_match_t                       smb_match_i,
    input txn_state_t      [NumThreads-1:0] txn_i,
    input logic                             sq_valid_i,
    input logic            [   LqDepth-1:0] sq_mask_i,
    input logic            [   LqDepth-1:0] ntc_mask_o,
    input loss_t          [SibWinDepth-1:0] sib_win_i,
    input logic           [SibWinDepth-1:0] sib_win_txn_i,
    input logic                             rsp_valid_o,
    input ld_rsp_t                          rsp_o,
    input logic                             cor_valid_o,
    input lsu_txn_ev_t     [NumThreads-1:0] txn_ev_o,
    input err_rep_t                         err_o,
    input ltt_wr_t                          ltt_wr_o
);

  // SHADOW PIPE
  // The checker follows each load from its request or table replay with its own registers. In
  // C1 it marks a cached suspended load that finds its own thread's W line or a live
  // transactional store entry of its thread while that thread's transaction is active. Apart
  // from that, it marks a cached load of either kind that finds a W line owned by the other
  // thread, and one that hits a line in an open window of the other thread's transactional
  // drain. The pipes never stall, so a mark reaches C3 two cycles on.
  logic       c1_valid_q;
  logic       c1_susp_q;
  logic       c1_cached_q;
  thread_t    c1_thread_q;
  logic       c1_w_line;
  logic       c1_met;
  logic       c1_sib;
  logic       c1_window;
  set_t       c1_set_q;
  logic       c3_sib_conflict;
  logic [2:0] met_q;     // C2, C3, C4
  logic [2:0] sib_q;     // C2, C3, C4
  logic [2:0] window_q;  // C2, C3, C4
  logic [1:0] susp_q;    // C2, C3

  assign c1_w_line = c1_valid_q && c1_cached_q && tag_rsp_i.hit && tag_rsp_i.state.w;
  assign c1_met = c1_valid_q && c1_susp_q && c1_cached_q && txn_i[c1_thread_q].active
                  && (c1_w_line && tag_rsp_i.state.owner == c1_thread_q
                      || smb_match_i.txn_overlap);
  assign c1_sib = c1_w_line && tag_rsp_i.state.owner != c1_thread_q;

  always @(*) begin
    c1_window = 1'b0;
    for (int w = 0; w < SibWinDepth; w++) begin
      if (sib_win_txn_i[w] && sib_win_i[w].valid && sib_win_i[w].threads[c1_thread_q]
          && sib_win_i[w].set == c1_set_q && sib_win_i[w].way == tag_rsp_i.way) begin
        c1_window = 1'b1;
      end
    end
    c1_window = c1_window && c1_valid_q && c1_cached_q && tag_rsp_i.hit;
    c3_sib_conflict = 1'b0;
    for (int t = 0; t < NumThreads; t++) begin
      c3_sib_conflict = c3_sib_conflict || txn_ev_o[t].sib_conflict;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c1_valid_q  <= 1'b0;
      c1_susp_q   <= 1'b0;
      c1_cached_q <= 1'b0;
      c1_thread_q <= '0;
      c1_set_q    <= '0;
      met_q       <= '0;
      sib_q       <= '0;
      window_q    <= '0;
      susp_q      <= '0;
    end else begin
      c1_valid_q  <= replay_i.valid || (req_valid_i && req_ready_o);
      c1_susp_q   <= replay_i.valid ? replay_i.susp : req_i.susp;
      c1_cached_q <= !(replay_i.valid ? replay_i.uncached : req_i.uncached);
      c1_thread_q <= replay_i.valid ? replay_i.thread : req_i.thread;
      c1_set_q    <= replay_i.valid ? line_set(replay_i.addr[PaW-1:OffW])
                                    : line_set(req_i.addr[PaW-1:OffW]);
      met_q       <= {met_q[1:0], c1_met};
      sib_q       <= {sib_q[1:0], c1_sib};
      window_q    <= {window_q[1:0], c1_window};
      susp_q      <= {susp_q[0], c1_valid_q && c1_susp_q};
    end
  end

  `TN_ASSERT_NEVER(SuspHitTxnData, met_q[1] && rsp_valid_o && rsp_o.kind == LD_HIT)
  `TN_ASSERT_NEVER(SuspCorrectedTxnData, met_q[2] && cor_valid_o)
  `TN_ASSERT_NEVER(HitOtherThreadW, sib_q[1] && rsp_valid_o && rsp_o.kind == LD_HIT)
  `TN_ASSERT_NEVER(CorrectedOtherThreadW, sib_q[2] && cor_valid_o)
  `TN_ASSERT_NEVER(HitTxnWindow, window_q[1] && rsp_valid_o && rsp_o.kind == LD_HIT)
  `TN_ASSERT_NEVER(CorrectedTxnWindow, window_q[2] && cor_valid_o)
  `TN_ASSERT_NEVER(AbortTxnWindow, window_q[1] && !sib_q[1] && c3_sib_conflict)

  // NOTICES OF SQUASHED LOADS
  // The checker keeps the LQ id of the load in each of C1 to C4, and marks it dead at a squash of
  // its id from its C0 on. A table replay is also dead when its id was squashed in the cycle
  // before C0, because the table picked it in that cycle and freed its entry. A notice may name
  // only an id that some live stage holds.
  typedef struct packed {
    logic             valid;
    logic [LqIdW-1:0] lq_id;
    logic             dead;
  } stage_t;

  logic   [LqDepth-1:0] squash_now;
  logic   [LqDepth-1:0] squashed_q;
  stage_t               c0_stage;
  stage_t [        4:1] stage_q;  // C1 to C4
  logic   [LqDepth-1:0] live_ids;

  assign squash_now = sq_valid_i ? sq_mask_i : '0;

  always @(*) begin
    c0_stage.valid = replay_i.valid || (req_valid_i && req_ready_o);
    c0_stage.lq_id = replay_i.valid ? replay_i.lq_id : req_i.lq_id;
    c0_stage.dead  = squash_now[c0_stage.lq_id] || (replay_i.valid && squashed_q[replay_i.lq_id]);
    live_ids = '0;
    for (int k = 1; k <= 4; k++) begin
      if (stage_q[k].valid && !stage_q[k].dead && !squash_now[stage_q[k].lq_id]) begin
        live_ids[stage_q[k].lq_id] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      squashed_q <= '0;
      stage_q    <= '0;
    end else begin
      squashed_q <= squash_now;
      stage_q[1] <= c0_stage;
      for (int k = 2; k <= 4; k++) begin
        stage_q[k]      <= stage_q[k-1];
        stage_q[k].dead <= stage_q[k-1].dead || squash_now[stage_q[k-1].lq_id];
      end
    end
  end

  `TN_ASSERT_NEVER(NoticeOfDeadLoad, (ntc_mask_o & ~live_ids) != '0)

  // ERROR REPORTS
  // A load answered ERROR for a double-bit error or a misaligned address reports it in the cycle
  // of that answer, whether the core or the table sent it, and nothing else reports. A load is
  // answered once, so it reports once.
  logic       err_answer;
  logic       err_cause_ok;
  logic [3:1] from_table_q;  // C1 to C3 hold a table replay

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      from_table_q <= '0;
    end else begin
      from_table_q <= {from_table_q[2:1], replay_i.valid};
    end
  end

  assign err_answer = rsp_valid_o && rsp_o.kind == LD_ERROR
                      && rsp_o.err inside {LDERR_MISALIGNED, LDERR_UNCORR};
  assign err_cause_ok = err_o.cause == (rsp_o.err == LDERR_UNCORR ? ERR_ECC_UNCORR
                                                                  : ERR_LD_MISALIGNED);

  `TN_ASSERT(ErrorWithAnswer, err_o.valid == err_answer)
  `TN_ASSERT(ErrorCause, err_o.valid |-> err_cause_ok)

  // UNSENT REPLAYS
  // A table replay of an uncached load that is not yet sent leaves C3 sent, parked again or
  // answered. As a plain retry it would read the fill buffer slot named by its token.
  logic [3:1] unsent_q;     // C1 to C3 hold an unsent replay
  logic [3:2] unsent_smb_q;  // that met a store buffer overlap in C1
  logic       unsent_kept;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unsent_q     <= '0;
      unsent_smb_q <= '0;
    end else begin
      unsent_q     <= {unsent_q[2:1], replay_i.valid && replay_i.unsent};
      unsent_smb_q <= {unsent_smb_q[2], unsent_q[1] && smb_match_i.overlap};
    end
  end

  assign unsent_kept = !(unsent_q[3] && ltt_wr_o.valid)
                       || ltt_wr_o.kind inside {LWR_WAIT_MSHR, LWR_WAIT_SLOT, LWR_WAIT_UNC, LWR_DONE};

  `TN_ASSERT(UnsentNotRetried, unsent_kept)

  // PROOF
  // Every input is free after reset, except that a table replay marked unsent is uncached, as
  // only a parked uncached load is.
`ifdef FORMAL
  logic init_q = 1'b1;

  always @(posedge clk_i) init_q <= 1'b0;

  always @(*) begin
    if (init_q) assume (!rst_ni);
    if (replay_i.valid && replay_i.unsent) assume (replay_i.uncached);
  end

  always @(*) begin
    if (rst_ni && !init_q) begin
      susp_hit_txn_data : assert (!(met_q[1] && rsp_valid_o && rsp_o.kind == LD_HIT));
      susp_corrected_txn_data : assert (!(met_q[2] && cor_valid_o));
      hit_other_thread_w : assert (!(sib_q[1] && rsp_valid_o && rsp_o.kind == LD_HIT));
      corrected_other_thread_w : assert (!(sib_q[2] && cor_valid_o));
      hit_txn_window : assert (!(window_q[1] && rsp_valid_o && rsp_o.kind == LD_HIT));
      corrected_txn_window : assert (!(window_q[2] && cor_valid_o));
      abort_txn_window : assert (!(window_q[1] && !sib_q[1] && c3_sib_conflict));
      notice_of_dead_load : assert ((ntc_mask_o & ~live_ids) == '0);
      error_with_answer : assert (err_o.valid == err_answer);
      error_cause : assert (!err_o.valid || err_cause_ok);
      unsent_not_retried : assert (unsent_kept);
    end
  end

  always @(*) begin
    if (rst_ni && !init_q) begin
      met_reached : cover (met_q[1] && rsp_valid_o && rsp_o.kind == LD_REPLAY
                           && rsp_o.replay == RPL_TXN);
      hit_reached : cover (susp_q[1] && !met_q[1] && rsp_valid_o && rsp_o.kind == LD_HIT);
      sib_reached : cover (sib_q[1] && rsp_valid_o && rsp_o.kind == LD_REPLAY
                           && rsp_o.replay == RPL_TXN);
      window_reached : cover (window_q[1] && rsp_valid_o && rsp_o.kind == LD_REPLAY
                              && rsp_o.replay == RPL_TXN);
      notice_reached : cover (stage_q[3].valid && !stage_q[3].dead && ntc_mask_o != '0);
      replay_uncorr_reported : cover (err_o.valid && err_o.cause == ERR_ECC_UNCORR
                                      && from_table_q[3]);
      unsent_met_store : cover (unsent_smb_q[3] && ltt_wr_o.valid
                                && ltt_wr_o.kind == LWR_WAIT_MSHR);
    end
  end
`endif

endmodule

bind tn_lsu_pipe tn_lsu_pipe_props u_susp_props (.*);
