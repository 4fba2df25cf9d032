// Load tracking table: one entry per LQ id, with replays, retire, squash and notices.
module tn_lsu_ltt
  import tn_pkg::*;
  import tn_lsu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic ready_en_i,

    // LOAD PIPES
    input  ltt_wr_t     [NumLdPorts-1:0]              wr_i,
    output ltt_replay_t [NumLdPorts-1:0]              replay_o,
    output logic        [NumLdPorts-1:0]              replay_stale_o,
    output logic        [NumLdPorts-1:0]              wr_first_o,      // first issue of the load
    input  slot_ev_t    [NumLdPorts-1:0]              slot_hold_i,
    input  logic        [NumLdPorts-1:0]              take_i,          // a core load is in C1
    input  logic        [NumLdPorts-1:0][  LqIdW-1:0] take_lq_id_i,
    input  logic        [NumLdPorts-1:0][        1:0] rerun_i,         // C2, C3 replay runs again
    input  logic        [NumLdPorts-1:0][LqDepth-1:0] pipe_ntc_i,

    // UNCACHED ORDER
    input  logic [SmbIdW:0] unc_sent_i,
    output logic            unc_wait_o,  // an uncached load waits for its token
    output logic            unc_hold_o,  // and its token is the next store's

    // RETIRE AND SQUASH
    input  logic      [NumRetire-1:0]            ret_valid_i,
    input  logic      [NumRetire-1:0][LqIdW-1:0] ret_lq_id_i,
    input  logic                                 sq_valid_i,
    input  logic      [  LqDepth-1:0]            sq_mask_i,
    output line_thr_t [NumRetire-1:0]            ret_rset_o,
    output logic      [NumRetire-1:0]            noticed_retire_o,
    output thread_t   [NumRetire-1:0]            ret_thread_o,

    // FILLS
    input  mshr_done_t mshr_done_i,
    input  slot_ev_t   slot_ready_i,
    output slot_ev_t   slot_done_o,
    input  slot_ev_t   slot_acked_i,    // the slot's fill acknowledgement has left
    output logic       [FbDepth-1:0] slot_nonspec_o,  // a nonspec load waits on the slot
    /* verilator lint_off UNUSEDSIGNAL */  // only the slot and the declined flag are read
    input  inst_done_t inst_done_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // NOTICES
    input  loss_t                       s_loss_i,
    /* verilator lint_off UNUSEDSIGNAL */  // only the valid is read, the line came a cycle ahead
    input  loss_t                       m_loss_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  loss_t                       m_loss_next_i,  // the line of m_loss_i in the next cycle
    input  loss_t                       p_loss_i,
    input  loss_t     [SibWinDepth-1:0] sib_win_i,
    input  drain_wr_t                   txn_write_i,
    input  line_ref_t                   snp_line_i,
    output logic                        snp_held_o,
    output logic                        ntc_valid_o,
    output logic      [    LqDepth-1:0] ntc_mask_o,

    // STATUS
    input  thread_mask_t                        txn_active_i,
    input  thread_mask_t                        txn_commit_i,
    input  thread_mask_t                        txn_abort_i,
    output logic     [NumRetire+NumLdPorts-1:0] bad_o,
    output err_rep_t                            err_o
);

  `include "tn_assert.svh"

  logic [FbDepth-1:0] installed_d, installed_q;  // slot has been ready since its fill
  ltt_entry_t [LqDepth-1:0] entry_d, entry_q;
  logic [FbDepth-1:0] armed_d, armed_q;  // slot ready, done pulse owed
  logic [FbDepth-1:0] acked_d, acked_q;  // acknowledgement sent since the last fill
  logic [NumLdPorts-1:0] wr_acked;       // the slot of the write has been freed
  logic ntc_valid_d, ntc_valid_q;
  logic [LqDepth-1:0] ntc_mask_d, ntc_mask_q;
  set_t [LqDepth-1:0] entry_set;

  always_comb begin
    for (int i = 0; i < LqDepth; i++) begin
      entry_set[i] = entry_q[i].addr[OffW+SetW-1:OffW];
    end
  end

  function automatic logic loss_hit(loss_t loss, set_t set, way_t way, thread_t thread);
    return loss.valid && loss.threads[thread] && loss.set == set && loss.way == way;
  endfunction

  function automatic logic win_hit(loss_t [SibWinDepth-1:0] win, set_t set, way_t way,
                                   thread_t thread);
    logic hit;
    hit = 1'b0;
    for (int w = 0; w < SibWinDepth; w++) begin
      hit = hit || loss_hit(win[w], set, way, thread);
    end
    return hit;
  endfunction

  function automatic logic busy_state(ltt_state_e state);
    return state inside {LTT_WAIT_MSHR, LTT_WAIT_SLOT, LTT_READY, LTT_ISSUED, LTT_WAIT_UNC};
  endfunction

  // UNCACHED ORDER
  // A waiting uncached load is picked like a retry once the uncached stores taken before it
  // have been sent and every uncached load taken before it has left. A load stays open from its
  // park until the result of the replay that sends it, so one sent back by a full MSHR pool
  // keeps its place. Of two parks in one cycle, port 0's is the older.
  logic [LqDepth-1:0]              unc_waiting;
  logic [LqDepth-1:0]              unc_at_token;  // its stores have been sent
  logic [LqDepth-1:0]              unc_oldest;
  logic [LqDepth-1:0]              unc_due;
  logic [LqDepth-1:0]              unc_open_d, unc_open_q;
  logic [LqDepth-1:0][LqDepth-1:0] later_d, later_q;  // [i][j], i < j: j parked after i
  logic [LqDepth-1:0][LqDepth-1:0] taken_before;      // [i][j]: j parked before i

  always_comb begin
    for (int i = 0; i < LqDepth; i++) begin
      for (int j = 0; j < LqDepth; j++) begin
        if (j < i) taken_before[i][j] = later_q[j][i];
        else if (j > i) taken_before[i][j] = !later_q[i][j];
        else taken_before[i][j] = 1'b0;
      end
    end
  end

  always_comb begin
    for (int i = 0; i < LqDepth; i++) begin
      unc_waiting[i]  = entry_q[i].state == LTT_WAIT_UNC;
      unc_at_token[i] = unc_waiting[i] && entry_q[i].wait_id == MshrIdW'(unc_sent_i);
      unc_oldest[i]   = (taken_before[i] & unc_open_q) == '0;
      unc_due[i]      = unc_at_token[i] && unc_oldest[i];
    end
  end

  assign unc_wait_o = |unc_waiting;
  assign unc_hold_o = |unc_at_token;

  always_comb begin
    unc_open_d = unc_open_q;
    later_d    = later_q;

    for (int p = 0; p < NumLdPorts; p++) begin
      logic [LqIdW-1:0] id;
      id = wr_i[p].lq_id;
      if (wr_i[p].valid && wr_i[p].kind != LWR_WAIT_UNC) begin
        unc_open_d[id] = 1'b0;
      end else if (wr_i[p].valid && !wr_i[p].replay) begin
        unc_open_d[id] = 1'b1;
        for (int k = 0; k < LqDepth; k++) begin
          if (k < int'(id)) later_d[k][id] = 1'b1;
          if (k > int'(id)) later_d[id][k] = 1'b0;
        end
      end
    end

    for (int k = 0; k < NumRetire; k++) begin
      if (ret_valid_i[k]) unc_open_d[ret_lq_id_i[k]] = 1'b0;
    end
    if (sq_valid_i) unc_open_d = unc_open_d & ~sq_mask_i;

    // Only the pairs above the diagonal are kept
    for (int i = 0; i < LqDepth; i++) begin
      for (int j = 0; j <= i; j++) later_d[i][j] = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unc_open_q <= '0;
      later_q    <= '0;
    end else begin
      unc_open_q <= unc_open_d;
      later_q    <= later_d;
    end
  end

  `TN_ASSERT_ONEHOT0(OneUncachedDue_A, unc_due)
  `TN_ASSERT_NEVER(WaitingNotOpen_A, (unc_waiting & ~unc_open_q) != '0)
  for (genvar i = 0; i < LqDepth; i++) begin : g_unc_checks
    `TN_ASSERT(OpenEntryBusy_A,
               unc_open_q[i] |-> entry_q[i].state inside {LTT_WAIT_UNC, LTT_ISSUED})
  end

  // REPLAY PICK
  // Loads woken by an install go first. Loads that must run again after an internal replay
  // leave the port to the core for a few cycles after each of them, so a full MSHR pool or a
  // busy bank cannot starve core requests. Retries that still hold a slot go ahead of the
  // others, and each group is taken in turn from the LQ id after the last retry picked, so a
  // load sent back again and again cannot keep another one waiting.
  localparam int unsigned HoldoffW = 2;

  logic [NumLdPorts-1:0][LqDepth-1:0] ready_vec;
  logic [NumLdPorts-1:0][LqDepth-1:0] woken_vec;
  logic [NumLdPorts-1:0][LqDepth-1:0] held_vec;
  logic [NumLdPorts-1:0][LqDepth-1:0] retry_vec;
  logic [NumLdPorts-1:0][LqDepth-1:0] after_vec;   // retries from the turn on
  logic [NumLdPorts-1:0][  LqIdW-1:0] pick;
  logic [NumLdPorts-1:0]              pick_valid;
  logic [NumLdPorts-1:0]              pick_retry;
  logic [NumLdPorts-1:0][HoldoffW-1:0] holdoff_d, holdoff_q;
  logic [NumLdPorts-1:0][  LqIdW-1:0] turn_d, turn_q;
  logic [LqDepth-1:0] again_d, again_q;  // sent back by its replay, still holding its slot

  always_comb begin
    for (int p = 0; p < NumLdPorts; p++) begin
      for (int i = 0; i < LqDepth; i++) begin
        ready_vec[p][i] = (entry_q[i].state == LTT_READY || unc_due[i])
                          && entry_q[i].port == p[0];
        woken_vec[p][i] = ready_vec[p][i] && entry_q[i].holds_slot && !again_q[i];
        held_vec[p][i]  = ready_vec[p][i] && entry_q[i].holds_slot;
      end
      retry_vec[p] = (|held_vec[p]) ? held_vec[p] : ready_vec[p];
      for (int i = 0; i < LqDepth; i++) begin
        after_vec[p][i] = retry_vec[p][i] && LqIdW'(i) >= turn_q[p];
      end

      pick[p]       = '0;
      pick_retry[p] = 1'b0;
      if (|woken_vec[p]) begin
        for (int i = LqDepth - 1; i >= 0; i--) begin
          if (woken_vec[p][i]) pick[p] = LqIdW'(i);
        end
      end else begin
        pick_retry[p] = 1'b1;
        for (int i = LqDepth - 1; i >= 0; i--) begin
          if (retry_vec[p][i]) pick[p] = LqIdW'(i);
        end
        for (int i = LqDepth - 1; i >= 0; i--) begin
          if (after_vec[p][i]) pick[p] = LqIdW'(i);
        end
      end
      pick_valid[p] = ready_en_i && (|woken_vec[p] || (|ready_vec[p] && holdoff_q[p] == '0));

      holdoff_d[p]  = holdoff_q[p] - HoldoffW'(holdoff_q[p] != '0);
      turn_d[p]     = turn_q[p];
      if (pick_valid[p] && pick_retry[p]) begin
        holdoff_d[p] = '1;
        turn_d[p]    = pick[p] + 1'b1;
      end
    end
  end

  // The pick is registered, so C0 starts from a flop and the port's ready is a flop too
  ltt_replay_t [NumLdPorts-1:0] replay_d, replay_q;

  always_comb begin
    for (int p = 0; p < NumLdPorts; p++) begin
      replay_d[p].valid      = pick_valid[p];
      replay_d[p].lq_id      = pick[p];
      replay_d[p].thread     = entry_q[pick[p]].thread;
      replay_d[p].addr       = entry_q[pick[p]].addr;
      replay_d[p].size       = entry_q[pick[p]].size;
      replay_d[p].txn        = entry_q[pick[p]].txn;
      replay_d[p].susp       = entry_q[pick[p]].susp;
      replay_d[p].nonspec    = entry_q[pick[p]].nonspec;
      replay_d[p].exec_txn   = entry_q[pick[p]].exec_txn;
      replay_d[p].uncached   = entry_q[pick[p]].uncached;
      replay_d[p].slot       = entry_q[pick[p]].wait_id[FbIdW-1:0];
      replay_d[p].holds_slot = entry_q[pick[p]].holds_slot;
      replay_d[p].declined   = entry_q[pick[p]].declined;
      replay_d[p].unsent     = entry_q[pick[p]].state == LTT_WAIT_UNC;
    end
  end

  assign replay_o = replay_q;

  // STALE REPLAYS
  // A replay whose entry was replaced or freed on its way through the pipe is dropped. A core
  // load with the same LQ id replaces the entry, on either port, but its C3 write can come
  // after the replay's. Each replay in flight is therefore marked from its pick on by every
  // core load of its LQ id seen in C1 or written in C3, and in its own C3 by one in C1.
  localparam int unsigned Stages = 4;  // C0 to C3

  logic [LqDepth-1:0] taking;     // a core load of the LQ id is in C1
  logic [LqDepth-1:0] replacing;  // or writes its result in C3
  logic [NumLdPorts-1:0][Stages-1:0]            flight_d, flight_q;
  logic [NumLdPorts-1:0][Stages-1:0][LqIdW-1:0] flight_id_d, flight_id_q;
  logic [NumLdPorts-1:0][Stages-1:0]            flight_stale_d, flight_stale_q;

  always_comb begin
    taking = '0;
    for (int p = 0; p < NumLdPorts; p++) begin
      if (take_i[p]) taking[take_lq_id_i[p]] = 1'b1;
    end
  end

  always_comb begin
    replacing = taking;
    for (int p = 0; p < NumLdPorts; p++) begin
      if (wr_i[p].valid && !wr_i[p].replay) replacing[wr_i[p].lq_id] = 1'b1;
    end
  end

  always_comb begin
    for (int p = 0; p < NumLdPorts; p++) begin
      flight_d[p][0]       = pick_valid[p];
      flight_id_d[p][0]    = pick[p];
      flight_stale_d[p][0] = replacing[pick[p]];
      for (int s = 1; s < Stages; s++) begin
        flight_d[p][s]       = flight_q[p][s-1];
        flight_id_d[p][s]    = flight_id_q[p][s-1];
        flight_stale_d[p][s] = flight_stale_q[p][s-1] || replacing[flight_id_q[p][s-1]];
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NumLdPorts; p++) begin
      replay_stale_o[p] = entry_q[wr_i[p].lq_id].state != LTT_ISSUED;
      if (flight_stale_q[p][Stages-1] || taking[wr_i[p].lq_id]) replay_stale_o[p] = 1'b1;
    end
  end

  // FIRST ISSUE
  // A core load told to replay comes back later, out of order with younger loads, so only its
  // first issue trains the prefetcher. The mark clears when the load is answered otherwise.
  logic [LqDepth-1:0] bounced_d, bounced_q;

  always_comb begin
    for (int p = 0; p < NumLdPorts; p++) begin
      wr_first_o[p] = !bounced_q[wr_i[p].lq_id];
    end
  end

  always_comb begin
    again_d = again_q;
    for (int p = 0; p < NumLdPorts; p++) begin
      if (wr_i[p].valid) again_d[wr_i[p].lq_id] = wr_i[p].kind == LWR_RETRY;
    end
  end

  always_comb begin
    bounced_d = bounced_q;
    for (int p = 0; p < NumLdPorts; p++) begin
      if (wr_i[p].valid && !wr_i[p].replay) begin
        bounced_d[wr_i[p].lq_id] = (wr_i[p].kind == LWR_KEEP);
      end
    end
    for (int k = 0; k < NumRetire; k++) begin
      if (ret_valid_i[k]) bounced_d[ret_lq_id_i[k]] = 1'b0;
    end
    if (sq_valid_i) bounced_d = bounced_d & ~sq_mask_i;
  end

  // SLOT DONE
  // A woken load holds its slot until it has read the line or been answered. A replay that
  // reads the line lets go after C1, as the data read starts there, and one that must run
  // again holds on through C2 and C3 and in the entry after.
  logic [FbDepth-1:0] slot_pending;
  logic [FbDepth-1:0] slot_clear;
  logic [  FbIdW-1:0] done_slot;

  always_comb begin
    slot_pending = '0;
    for (int i = 0; i < LqDepth; i++) begin
      if (entry_q[i].state == LTT_READY && entry_q[i].holds_slot) begin
        slot_pending[entry_q[i].wait_id[FbIdW-1:0]] = 1'b1;
      end
    end
    for (int p = 0; p < NumLdPorts; p++) begin
      if (replay_q[p].valid && replay_q[p].holds_slot) slot_pending[replay_q[p].slot] = 1'b1;
      if (slot_hold_i[p].valid) slot_pending[slot_hold_i[p].slot] = 1'b1;
      // A core load that finds its slot installed takes the hold in this cycle's write
      if (wr_i[p].valid && wr_i[p].kind == LWR_WAIT_SLOT && !wr_i[p].replay
          && installed_q[wr_i[p].wait_id[FbIdW-1:0]]) begin
        slot_pending[wr_i[p].wait_id[FbIdW-1:0]] = 1'b1;
      end
      for (int s = 0; s < 2; s++) begin
        logic [LqIdW-1:0] id;
        id = flight_id_q[p][Stages-2+s];
        if (rerun_i[p][s] && entry_q[id].state == LTT_ISSUED && entry_q[id].holds_slot) begin
          slot_pending[entry_q[id].wait_id[FbIdW-1:0]] = 1'b1;
        end
      end
    end
  end

  assign slot_clear = armed_q & ~slot_pending;

  always_comb begin
    done_slot = '0;
    for (int s = FbDepth - 1; s >= 0; s--) begin
      if (slot_clear[s]) done_slot = FbIdW'(s);
    end
  end

  assign slot_done_o.valid = |slot_clear;
  assign slot_done_o.slot  = done_slot;

  always_comb begin
    installed_d = installed_q;
    armed_d     = armed_q;
    acked_d     = acked_q;
    if (slot_done_o.valid) armed_d[done_slot] = 1'b0;
    if (slot_acked_i.valid) acked_d[slot_acked_i.slot] = 1'b1;
    if (mshr_done_i.valid) begin
      installed_d[mshr_done_i.slot] = 1'b0;
      acked_d[mshr_done_i.slot]     = 1'b0;
    end
    if (slot_ready_i.valid) begin
      installed_d[slot_ready_i.slot] = 1'b1;
      armed_d[slot_ready_i.slot]     = 1'b1;
    end
  end

  // A slot freed in the cycle of the write, or in the cycle of the miss answer before it
  always_comb begin
    for (int p = 0; p < NumLdPorts; p++) begin
      logic [FbIdW-1:0] slot;
      slot        = wr_i[p].wait_id[FbIdW-1:0];
      wr_acked[p] = acked_q[slot] || (slot_acked_i.valid && slot_acked_i.slot == slot);
    end
  end

  // RETIRE
  // An eviction in the cycle of the retire was ordered first, at the victim choice in M1, so
  // the load retires as a noticed one and its line stays out of the read set. The S pipe needs
  // no such case, because its loss comes with the snoop or drain check, which sees a retire of
  // the same cycle first.
  // Each entry compares the line of the next cycle's M loss with its own line as the next cycle
  // will have it, and registers the result. The LQ id of a retire then selects per-thread bits
  // that all come from flops, and m_loss_i.valid, txn_active_i and ret_valid_i are applied
  // behind the select, because they arrive late.
  logic         [LqDepth-1:0] m_match_d, m_match_q;  // the entry's line is the M loss's
  logic         [LqDepth-1:0] exec_line;    // executed, with its line still held
  logic         [LqDepth-1:0] m_exposed;    // and the M loss of this cycle names that line
  logic         [LqDepth-1:0] m_lost;       // and the loss is valid
  thread_mask_t [LqDepth-1:0] txn_line;     // exec_line, read in the thread's transaction
  thread_mask_t [LqDepth-1:0] txn_exposed;  // m_exposed, read in the thread's transaction
  thread_mask_t [LqDepth-1:0] txn_noticed;  // noticed, read in the thread's transaction
  logic [NumRetire-1:0] ret_free;
  logic [NumRetire-1:0] ret_lost;
  logic [NumRetire-1:0] ret_noticed;

  always_comb begin
    for (int i = 0; i < LqDepth; i++) begin
      m_match_d[i] = loss_hit(m_loss_next_i, entry_d[i].addr[OffW+SetW-1:OffW], entry_d[i].way,
                              entry_d[i].thread);
    end
  end

  always_comb begin
    for (int i = 0; i < LqDepth; i++) begin
      exec_line[i] = entry_q[i].state == LTT_EXEC && entry_q[i].line_valid;
      m_exposed[i] = exec_line[i] && m_match_q[i];
      m_lost[i]    = m_exposed[i] && m_loss_i.valid;
      for (int t = 0; t < NumThreads; t++) begin
        logic own;
        own               = entry_q[i].exec_txn && entry_q[i].thread == thread_t'(t);
        txn_line[i][t]    = own && exec_line[i];
        txn_exposed[i][t] = own && m_exposed[i];
        txn_noticed[i][t] = own && entry_q[i].state == LTT_NOTICED;
      end
    end
  end

  always_comb begin
    for (int k = 0; k < NumRetire; k++) begin
      logic [LqIdW-1:0] idx;
      thread_mask_t     cut;
      idx                  = ret_lq_id_i[k];
      cut                  = m_loss_i.valid ? txn_exposed[idx] : '0;
      ret_free[k]          = ret_valid_i[k] && entry_q[idx].state == LTT_FREE;
      ret_lost[k]          = ret_valid_i[k] && m_loss_i.valid && m_exposed[idx];
      ret_noticed[k]       = ret_valid_i[k] && |(txn_active_i & (txn_noticed[idx] | cut));
      ret_rset_o[k].valid  = ret_valid_i[k] && |(txn_active_i & txn_line[idx] & ~cut);
      ret_rset_o[k].set    = entry_set[idx];
      ret_rset_o[k].way    = entry_q[idx].way;
      ret_rset_o[k].thread = entry_q[idx].thread;
      ret_thread_o[k]      = entry_q[idx].thread;
    end
  end

  assign noticed_retire_o = ret_noticed;

  // SNOOPED LINE HELD
  // An executed entry still holds the line a snoop finds present. A retire or squash in the
  // snoop's check cycle is ordered first, as it is for the read set.
  logic [LqDepth-1:0] leaving;

  always_comb begin
    leaving = sq_valid_i ? sq_mask_i : '0;
    for (int k = 0; k < NumRetire; k++) begin
      if (ret_valid_i[k]) leaving[ret_lq_id_i[k]] = 1'b1;
    end
    snp_held_o = 1'b0;
    for (int i = 0; i < LqDepth; i++) begin
      if (entry_q[i].state == LTT_EXEC && entry_q[i].line_valid && !leaving[i]
          && snp_line_i.valid && snp_line_i.set == entry_set[i]
          && snp_line_i.way == entry_q[i].way) begin
        snp_held_o = 1'b1;
      end
    end
  end

  // NONSPEC WAITERS
  // The victim choice of a fill may take the other thread's W way only for a nonspec load
  always_comb begin
    slot_nonspec_o = '0;
    for (int i = 0; i < LqDepth; i++) begin
      if (entry_q[i].state == LTT_WAIT_SLOT && entry_q[i].nonspec && !entry_q[i].wait_ack) begin
        slot_nonspec_o[entry_q[i].wait_id[FbIdW-1:0]] = 1'b1;
      end
    end
  end

  // DECLINED FILLS
  // A demand fill that only the other thread's W ways could take ends without an install, and
  // every load waiting on its slot then, or written in that cycle, is sent back to the core.
  logic declined;

  assign declined = inst_done_i.valid && inst_done_i.kind == INST_FILL && inst_done_i.sib_declined;

  // WRITE SETS
  // An executed entry keeps the threads whose W its line carries, from its read or from a
  // transactional drain of the line since. The abort of such a thread invalidates the line, so
  // the pulse is a loss for the entry. A commit or abort pulse ends the thread's W.
  thread_mask_t               txn_pulse;
  thread_mask_t [LqDepth-1:0] w_line;
  logic         [LqDepth-1:0] abort_lost;

  assign txn_pulse = txn_commit_i | txn_abort_i;

  always_comb begin
    for (int i = 0; i < LqDepth; i++) begin
      w_line[i] = entry_q[i].w_line;
      if (txn_write_i.valid && txn_write_i.line == entry_q[i].addr[PaW-1:OffW]) begin
        w_line[i][txn_write_i.thread] = 1'b1;
      end
      abort_lost[i] = |(w_line[i] & txn_abort_i);
    end
  end

  // ENTRY UPDATE
  logic [NumLdPorts-1:0] wr_busy;
  logic [   LqDepth-1:0] exec_lost;

  always_comb begin
    for (int i = 0; i < LqDepth; i++) begin
      set_t    set;
      thread_t thread;
      set          = entry_set[i];
      thread       = entry_q[i].thread;
      exec_lost[i] = m_lost[i]
                     || (exec_line[i]
                         && (loss_hit(s_loss_i, set, entry_q[i].way, thread)
                             || loss_hit(p_loss_i, set, entry_q[i].way, thread)
                             || win_hit(sib_win_i, set, entry_q[i].way, thread)
                             || abort_lost[i]));
    end
  end

  always_comb begin
    entry_d    = entry_q;
    ntc_mask_d = '0;
    wr_busy    = '0;

    for (int i = 0; i < LqDepth; i++) begin
      entry_d[i].w_line = w_line[i];

      // Fill progress and ownership losses
      unique case (entry_q[i].state)
        LTT_WAIT_MSHR: begin
          if (mshr_done_i.valid && mshr_done_i.mshr == entry_q[i].wait_id) begin
            entry_d[i].state   = LTT_WAIT_SLOT;
            entry_d[i].wait_id = MshrIdW'(mshr_done_i.slot);
          end
        end
        LTT_WAIT_SLOT: begin
          if (entry_q[i].wait_ack) begin
            if (slot_acked_i.valid && slot_acked_i.slot == entry_q[i].wait_id[FbIdW-1:0]) begin
              entry_d[i].state    = LTT_READY;
              entry_d[i].wait_ack = 1'b0;
            end
          end else if (slot_ready_i.valid
                       && slot_ready_i.slot == entry_q[i].wait_id[FbIdW-1:0]) begin
            entry_d[i].state = LTT_READY;
            entry_d[i].holds_slot = 1'b1;
          end
          if (declined && inst_done_i.slot == entry_q[i].wait_id[FbIdW-1:0]) begin
            entry_d[i].declined = 1'b1;
          end
        end
        LTT_EXEC: begin
          if (exec_lost[i]) begin
            entry_d[i].state = LTT_NOTICED;
            ntc_mask_d[i]    = 1'b1;
          end
        end
        default: ;
      endcase
    end

    // Replays leave for the pipes
    for (int p = 0; p < NumLdPorts; p++) begin
      if (replay_d[p].valid) entry_d[replay_d[p].lq_id].state = LTT_ISSUED;
    end

    // C3 results
    for (int p = 0; p < NumLdPorts; p++) begin
      if (wr_i[p].valid) begin
        ltt_entry_t cur;
        ltt_entry_t nxt;
        logic [FbIdW-1:0] slot;
        cur            = entry_q[wr_i[p].lq_id];
        // A core load may take the LQ id of an executed load of its own thread only
        wr_busy[p]     = !wr_i[p].replay
                         && (busy_state(cur.state)
                             || (cur.state inside {LTT_EXEC, LTT_NOTICED}
                                 && cur.thread != wr_i[p].thread));
        slot           = wr_i[p].wait_id[FbIdW-1:0];

        nxt            = cur;
        nxt.thread     = wr_i[p].thread;
        nxt.addr       = wr_i[p].addr;
        nxt.size       = wr_i[p].size;
        nxt.txn        = wr_i[p].txn;
        nxt.susp       = wr_i[p].susp;
        nxt.nonspec    = wr_i[p].nonspec;
        nxt.uncached   = wr_i[p].uncached;
        nxt.exec_txn   = wr_i[p].exec_txn;
        nxt.way        = wr_i[p].way;
        nxt.wait_id    = wr_i[p].wait_id;
        nxt.holds_slot = 1'b0;
        nxt.wait_ack   = 1'b0;
        nxt.line_valid = 1'b0;
        nxt.declined   = 1'b0;
        nxt.port       = p[0];
        nxt.w_line     = '0;

        unique case (wr_i[p].kind)
          LWR_EXEC: begin
            nxt.state      = wr_i[p].noticed ? LTT_NOTICED : LTT_EXEC;
            nxt.line_valid = 1'b1;
            nxt.w_line     = wr_i[p].w_line;
          end
          LWR_DONE:  nxt.state = LTT_EXEC;
          LWR_WAIT_MSHR: begin
            if (mshr_done_i.valid && mshr_done_i.mshr == wr_i[p].wait_id) begin
              nxt.state   = LTT_WAIT_SLOT;
              nxt.wait_id = MshrIdW'(mshr_done_i.slot);
            end else begin
              nxt.state = LTT_WAIT_MSHR;
            end
          end
          LWR_WAIT_SLOT: begin
            // The slot may have turned ready before the load found it. Only a core load holds
            // back its done pulse then. A table replay that finds the slot again missed a line
            // that has left the cache or was never installed, and it gives up any hold and
            // waits until the slot is freed, so that its next miss goes to the L2.
            if (slot_ready_i.valid && slot_ready_i.slot == slot) begin
              nxt.state = LTT_READY;
              nxt.holds_slot = 1'b1;
            end else if (installed_q[slot] && !(mshr_done_i.valid && mshr_done_i.slot == slot)) begin
              nxt.state      = (wr_i[p].replay && !wr_acked[p]) ? LTT_WAIT_SLOT : LTT_READY;
              nxt.wait_ack   = wr_i[p].replay && !wr_acked[p];
              nxt.holds_slot = armed_q[slot] && !wr_i[p].replay;
            end else begin
              nxt.state = LTT_WAIT_SLOT;
            end
            nxt.declined = declined && inst_done_i.slot == slot;
          end
          LWR_RETRY: begin
            // A load that found its line gone misses again and gives up the hold
            nxt.state      = LTT_READY;
            nxt.declined   = cur.declined;
            nxt.wait_id    = cur.wait_id;
            nxt.holds_slot = cur.holds_slot && !wr_i[p].missed;
          end
          LWR_FREE: nxt.state = LTT_FREE;
          LWR_WAIT_UNC: nxt.state = LTT_WAIT_UNC;
          default: begin
            // A core load replayed: the entry stays unless it was waiting
            nxt = cur;
            nxt.w_line = w_line[wr_i[p].lq_id];
            if (wr_busy[p]) nxt.state = LTT_FREE;
          end
        endcase
        entry_d[wr_i[p].lq_id] = nxt;
      end
    end

    // The notice of a same-cycle eviction still goes out, naming the retired load
    for (int k = 0; k < NumRetire; k++) begin
      if (ret_valid_i[k]) begin
        entry_d[ret_lq_id_i[k]].state = LTT_FREE;
        if (!ret_lost[k]) ntc_mask_d[ret_lq_id_i[k]] = 1'b0;
      end
    end

    if (sq_valid_i) begin
      for (int i = 0; i < LqDepth; i++) begin
        if (sq_mask_i[i]) entry_d[i].state = LTT_FREE;
      end
    end

    for (int i = 0; i < LqDepth; i++) begin
      entry_d[i].w_line = entry_d[i].w_line & ~txn_pulse;
    end

    // A squash of this cycle or earlier keeps the id out of the notice, whichever path noticed it
    for (int p = 0; p < NumLdPorts; p++) begin
      ntc_mask_d = ntc_mask_d | pipe_ntc_i[p];
    end
    if (sq_valid_i) ntc_mask_d = ntc_mask_d & ~sq_mask_i;
    ntc_valid_d = |ntc_mask_d;
  end

  assign ntc_valid_o = ntc_valid_q;
  assign ntc_mask_o  = ntc_mask_q;

  // ERRORS
  always_comb begin
    err_o = '0;
    if (ret_free[0]) begin
      err_o.valid = 1'b1;
      err_o.cause = ERR_RETIRE_FREE;
    end else if (ret_free[1]) begin
      err_o.valid = 1'b1;
      err_o.cause = ERR_RETIRE_FREE;
    end else if (wr_busy[0]) begin
      err_o.valid  = 1'b1;
      err_o.cause  = ERR_LQ_BUSY;
      err_o.addr   = wr_i[0].addr;
      err_o.thread = wr_i[0].thread;
    end else if (wr_busy[1]) begin
      err_o.valid  = 1'b1;
      err_o.cause  = ERR_LQ_BUSY;
      err_o.addr   = wr_i[1].addr;
      err_o.thread = wr_i[1].thread;
    end
  end

  assign bad_o = {ret_free, wr_busy};

  // STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q     <= '0;
      replay_q    <= '0;
      holdoff_q   <= '0;
      installed_q <= '0;
      armed_q     <= '0;
      acked_q     <= '0;
      turn_q      <= '0;
      bounced_q   <= '0;
      again_q     <= '0;
      flight_q       <= '0;
      flight_id_q    <= '0;
      flight_stale_q <= '0;
      m_match_q      <= '0;
      ntc_valid_q <= 1'b0;
      ntc_mask_q  <= '0;
    end else begin
      entry_q     <= entry_d;
      replay_q    <= replay_d;
      holdoff_q   <= holdoff_d;
      installed_q <= installed_d;
      armed_q     <= armed_d;
      acked_q     <= acked_d;
      turn_q      <= turn_d;
      bounced_q   <= bounced_d;
      again_q     <= again_d;
      flight_q       <= flight_d;
      flight_id_q    <= flight_id_d;
      flight_stale_q <= flight_stale_d;
      m_match_q      <= m_match_d;
      ntc_valid_q <= ntc_valid_d;
      ntc_mask_q  <= ntc_mask_d;
    end
  end

  // ASSERTIONS
  `TN_ASSERT_INIT(FreeIsZero_A, LTT_FREE == 3'd0)
  `TN_ASSERT_NEVER(ReplaySameEntry_A,
                   replay_d[0].valid && replay_d[1].valid && replay_d[0].lq_id == replay_d[1].lq_id)
  `TN_ASSERT_NEVER(ReplayNotReady_A,
                   replay_d[0].valid && !(entry_q[replay_d[0].lq_id].state == LTT_READY
                                          || unc_due[replay_d[0].lq_id]))
  `TN_ASSERT_NEVER(ReplayOtherPort_A, replay_d[1].valid && entry_q[replay_d[1].lq_id].port != 1'b1)
  `TN_ASSERT_NEVER(SlotReadyTwice_A, slot_ready_i.valid && armed_q[slot_ready_i.slot])
  `TN_ASSERT_NEVER(DoneNotArmed_A, slot_done_o.valid && !armed_q[slot_done_o.slot])
  `TN_ASSERT_NEVER(TwoWritesOneEntry_A,
                   wr_i[0].valid && wr_i[1].valid && wr_i[0].lq_id == wr_i[1].lq_id)
  `TN_ASSERT(NoticeMaskValid_A, ntc_valid_o == |ntc_mask_o)
  for (genvar p = 0; p < NumLdPorts; p++) begin : g_port_checks
    `TN_ASSERT(ReplayInFlight_A,
               wr_i[p].valid && wr_i[p].replay
               |-> flight_q[p][Stages-1] && flight_id_q[p][Stages-1] == wr_i[p].lq_id)
    `TN_ASSERT_NEVER(ReplacedReplayWrites_A,
                     wr_i[p].valid && wr_i[p].replay && flight_stale_q[p][Stages-1])
    `TN_ASSERT(RerunInFlight_A, rerun_i[p][0] |-> flight_q[p][Stages-2])
    `TN_ASSERT(RerunInC3_A, rerun_i[p][1] |-> flight_q[p][Stages-1])
  end
  for (genvar k = 0; k < NumRetire; k++) begin : g_retire_checks
    `TN_ASSERT_NEVER(RsetWithoutTxn_A, ret_rset_o[k].valid && !txn_active_i[ret_rset_o[k].thread])
    `TN_ASSERT_NEVER(RsetSuspended_A, ret_rset_o[k].valid && entry_q[ret_lq_id_i[k]].susp)
  end

`ifndef TN_ASSERT_OFF
  // FULL COMPARE
  // The registered match gives the same losses and retires as m_loss_i compared in full
  logic [LqDepth-1:0] m_lost_full;
  logic [LqDepth-1:0] in_txn;

  always_comb begin
    for (int i = 0; i < LqDepth; i++) begin
      m_lost_full[i] = exec_line[i]
                       && loss_hit(m_loss_i, entry_set[i], entry_q[i].way, entry_q[i].thread);
      in_txn[i]      = entry_q[i].exec_txn && txn_active_i[entry_q[i].thread];
    end
  end

  `TN_ASSERT_NEVER(LossComparedAhead_A, m_lost != m_lost_full)
  for (genvar k = 0; k < NumRetire; k++) begin : g_full_compare_checks
    logic [LqIdW-1:0] idx;

    assign idx = ret_lq_id_i[k];

    `TN_ASSERT_NEVER(RetireLostFull_A, ret_lost[k] != (ret_valid_i[k] && m_lost_full[idx]))
    `TN_ASSERT_NEVER(RetireNoticedFull_A,
                     ret_noticed[k] != (ret_valid_i[k] && in_txn[idx]
                                        && (entry_q[idx].state == LTT_NOTICED || m_lost_full[idx])))
    `TN_ASSERT_NEVER(RetireRsetFull_A,
                     ret_rset_o[k].valid != (ret_valid_i[k] && in_txn[idx] && exec_line[idx]
                                             && !m_lost_full[idx]))
  end

  // Every executed entry on a line in an open sibling drain window of its thread is noticed in
  // the next cycle, unless it retires or is squashed first
  for (genvar i = 0; i < LqDepth; i++) begin : g_entry_checks
    logic on_window;

    always_comb begin
      on_window = 1'b0;
      for (int w = 0; w < SibWinDepth; w++) begin
        if (sib_win_i[w].valid && sib_win_i[w].threads[entry_q[i].thread]
            && sib_win_i[w].set == entry_q[i].addr[OffW+SetW-1:OffW]
            && sib_win_i[w].way == entry_q[i].way) begin
          on_window = 1'b1;
        end
      end
    end

    `TN_ASSERT(SibWinNoticed_A,
               entry_q[i].state == LTT_EXEC && entry_q[i].line_valid && on_window && !leaving[i]
               |=> ntc_mask_o[i])
    `TN_ASSERT(HeldSlotArmed_A,
               entry_q[i].state == LTT_READY && entry_q[i].holds_slot
               |-> armed_q[entry_q[i].wait_id[FbIdW-1:0]])
    `TN_ASSERT(AbortNoticed_A,
               entry_q[i].state == LTT_EXEC && entry_q[i].line_valid
               && |(entry_q[i].w_line & txn_abort_i) && !leaving[i]
               |=> ntc_mask_o[i])
    `TN_ASSERT(SquashNotNoticed_A, sq_valid_i && sq_mask_i[i] |=> !ntc_mask_o[i])
    for (genvar t = 0; t < NumThreads; t++) begin : g_thread_checks
      `TN_ASSERT(PulseEndsWLine_A, txn_commit_i[t] || txn_abort_i[t] |=> !entry_q[i].w_line[t])
    end
    `TN_ASSERT(DeclinedWaits_A,
               entry_q[i].declined && entry_q[i].state != LTT_FREE
               |-> entry_q[i].state inside {LTT_WAIT_SLOT, LTT_READY, LTT_ISSUED})
    `TN_ASSERT(AckWaitOnlyInWait_A,
               entry_q[i].wait_ack && entry_q[i].state != LTT_FREE
               |-> entry_q[i].state == LTT_WAIT_SLOT && !entry_q[i].holds_slot)
    `TN_ASSERT_NEVER(AckWaitMissed_A,
                     entry_q[i].state == LTT_WAIT_SLOT && entry_q[i].wait_ack
                     && acked_q[entry_q[i].wait_id[FbIdW-1:0]])
  end
`endif
  `TN_COVER(UncachedWaitReplay_C, replay_o[0].valid && replay_o[0].unsent)
  `TN_COVER(TwoUncachedWaits_C, $countones(unc_waiting) > 1)
  `TN_COVER(TwoReplays_C, replay_o[0].valid && replay_o[1].valid)
  `TN_COVER(SlotDone_C, slot_done_o.valid)
  `TN_COVER(NoticedRetire_C, |noticed_retire_o)
  `TN_COVER(EvictAtRetire_C, |ret_lost)
  `TN_COVER(HeldRetry_C, wr_i[0].valid && wr_i[0].kind == LWR_RETRY && !wr_i[0].missed
            && entry_q[wr_i[0].lq_id].holds_slot)
  `TN_COVER(ReplacedInFlight_C, flight_q[0][Stages-1] && flight_stale_q[0][Stages-1]
            && entry_q[flight_id_q[0][Stages-1]].state == LTT_ISSUED)
  `TN_COVER(AbortNotice_C, |(abort_lost & exec_lost & ~leaving))
  `TN_COVER(DeclinedReplay_C, replay_o[0].valid && replay_o[0].declined)
  `TN_COVER(AckWait_C, wr_i[0].valid && wr_i[0].replay && wr_i[0].kind == LWR_WAIT_SLOT
            && installed_q[wr_i[0].wait_id[FbIdW-1:0]] && !wr_acked[0])
  `TN_COVER(HeldRetryFirst_C, replay_d[0].valid && pick_retry[0] && |held_vec[0]
            && (ready_vec[0] & ~held_vec[0]) != '0)
  `TN_COVER(OtherThreadLqId_C, |wr_busy && wr_i[0].valid && !wr_i[0].replay
            && entry_q[wr_i[0].lq_id].state inside {LTT_EXEC, LTT_NOTICED})

endmodule
