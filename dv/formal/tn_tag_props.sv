// Write-set and thread isolation properties of the tag unit, bound into every tn_tag.
`include "tn_assert.svh"

module tn_tag_props
  import tn_pkg::*;
  import tn_tag_pkg::*;
#(
    localparam int unsigned StateW = NumSets * NumWays * $bits(line_state_t)
) (
    input logic                            clk_i,
    input logic                            rst_ni,
    input txn_state_t   [  NumThreads-1:0] txn_q,          // tn_tag's copy of tn_txn's state
    input evict_t                          evict_o,
    input clean_t                          clean_o,
    input logic                            m_token_take,   // M2 eviction goes ahead
    input logic                            s_token_take,
    input logic                            s_clean_ask,    // S1 transactional drain, entry free
    input line_state_t                     s_clean_state,  // effective state of that drain's line
    input line_state_t  [             0:0] st_ln,  // M2 line
    input line_ref_t                       drain_wr,
    input line_state_t                     drain_state,    // stored state of the drained line
    input logic                            drain_susp,     // the drain in S5 is a suspended store
    input s_drain_req_t                    drain_req_i,
    input logic                            wb_free_q,      // M2's register of tn_wb's flag
    input logic         [         WbIdW:0] wb_free_count_i,
    input line_query_t                     wb_s_query_o,
    input line_query_t                     wb_m_query_o,
    input abort_req_t   [  NumThreads-1:0] abort_o,
    input logic                            s_reserved,
    input logic         [         WbIdW:0] s_held,         // S1's register of the reservations
    input logic         [             6:2] s_token_at,     // S2 to S6 hold a reservation
    input logic                            s1_drain,
    input line_addr_t                      s1_drain_line
`ifdef FORMAL
    ,
    input txn_state_t   [  NumThreads-1:0] txn_next_i,
    input line_thr_t    [   NumRetire-1:0] ret_rset_i,
    input logic         [      StateW-1:0] state_all,      // stored state of every line
    input line_ref_t                       s1_line,        // S1 operation's set and hit way
    input logic         [             5:2] drain_wr_at,    // S2 to S5 hold a drain that writes
    input thread_t      [             5:2] drain_thread_at,
    input line_ref_t    [             5:2] drain_line_at,
    input inst_done_t                      inst_done_o,
    input thread_mask_t                    cap_req_o,
    input logic                            cap_sibling_o,
    input loss_t        [ SibWinDepth-1:0] sib_win_o,
    input logic                            rep_wait,       // the head of the repair queue waits
    input logic                            rep_mark,       // S0's mark and hold are the repair's
    input logic                            m0_hold,
    input set_t                            m0_mark_set,
    input s_snp_req_t                      snp_req_i,
    input loss_t                           m_loss_o,
    input loss_t                           m_loss_next_o
`endif
);

  // A drain in S1 that takes the token unless M2 takes it
  logic s_clean_ready;

  assign s_clean_ready = s_clean_ask && s_clean_state.mesi == MESI_M && !s_clean_state.w;

  // W of the drained line as the S pipe sees it, before the drain writes
  logic drain_w_before;
  logic drain_q;
  logic drain_w_before_q;
  set_t drain_set_q;

  assign drain_w_before = drain_state.w && !txn_q[drain_state.owner].commit_q
                          && !txn_q[drain_state.owner].abort_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_q          <= 1'b0;
      drain_w_before_q <= 1'b0;
      drain_set_q      <= '0;
    end else begin
      drain_q          <= drain_wr.valid;
      drain_w_before_q <= drain_w_before;
      drain_set_q      <= drain_wr.set;
    end
  end

  // A clean copy leaves one cycle after the drain that writes the line
  logic clean_bad;

  assign clean_bad = clean_o.valid
                  && (!drain_q || drain_w_before_q || drain_set_q != line_set(clean_o.line));

  // A suspended drain writes only a line outside the write set
  logic susp_write_set;

  // Every WriteClean and dirty victim finds a free writeback entry. The count seen by tn_tag
  // falls only by the entry that tn_tag itself took in the cycle before.
  logic           wb_take;
  logic           wb_take_q;
  logic [WbIdW:0] wb_count_q;
  logic           wb_full_take;

  assign wb_take      = clean_o.valid || (evict_o.valid && evict_o.state.mesi == MESI_M);
  assign wb_full_take = wb_take && wb_free_count_i == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_take_q  <= 1'b0;
      wb_count_q <= '0;
    end else begin
      wb_take_q  <= wb_take;
      wb_count_q <= wb_free_count_i;
    end
  end

  assign susp_write_set = drain_wr.valid && drain_susp && drain_w_before;

  // S1 reads the reservation count and tn_wb's answer from registers, both filled a cycle ahead
  line_query_t s_query_q;
  logic        held_wrong;
  logic        s_query_wrong;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s_query_q <= '0;
    end else begin
      s_query_q <= wb_s_query_o;
    end
  end

  assign held_wrong    = s_held != (WbIdW + 1)'($countones(s_token_at));
  assign s_query_wrong = s1_drain != s_query_q.valid
                      || (s1_drain && s1_drain_line != s_query_q.line);

  // SIMULATION
  `TN_ASSERT_NEVER(SuspendedWriteSet, susp_write_set)
  `TN_ASSERT_NEVER(WritebackFullTake, wb_full_take)
  `TN_ASSERT_NEVER(EvictWriteSet, evict_o.valid && evict_o.state.w)
  `TN_ASSERT_NEVER(VictimWriteSet, m_token_take && st_ln[0].w)
  `TN_ASSERT_NEVER(CleanWriteSet, clean_bad)
  `TN_ASSERT_NEVER(TokenOrder, s_clean_ready && (s_token_take == m_token_take))
  `TN_ASSERT_NEVER(SQueryNoEvict,
                   wb_s_query_o.valid && evict_o.valid && wb_s_query_o.line == evict_o.line)
  `TN_ASSERT_NEVER(MQueryNoEvict,
                   wb_m_query_o.valid && evict_o.valid && wb_m_query_o.line == evict_o.line)

  // PROOF
`ifdef FORMAL
  // The next state from tn_txn follows its contract on the two pulses
  always @(*) begin
    for (int t = 0; t < NumThreads; t++) begin
      assume (!(txn_next_i[t].commit_q && txn_next_i[t].abort_q));
      assume (!((txn_next_i[t].commit_q || txn_next_i[t].abort_q) && txn_next_i[t].active));
    end
  end

  // The store buffer drops a store with both txn and susp, and tn_wb counts what it has
  always @(*) begin
    assume (!(drain_req_i.valid && drain_req_i.txn && drain_req_i.susp));
    assume (wb_free_count_i <= (WbIdW + 1)'(WbDepth));
    assume (wb_free_q == (wb_free_count_i != '0));
    assume (wb_free_count_i + wb_take_q >= wb_count_q);
  end

  always @(*) begin
    assume (rst_ni);
  end

  // REPAIR WAIT
  // The repair task checks from reset, to its depth, that the head of the repair queue enters
  // M0 by its 17th cycle there. Its tag copies start from any value, so a bad entry can be
  // found in the first cycles. tn_txn is held to its contract: a thread's active bit falls only
  // with its pulse. The unit applies its own abort and capacity requests to its copy. A W line
  // of a thread without a transaction, which the free start of the line state would allow, would
  // keep M1 stalled on its capacity request, so the first cycle has none.
`ifdef TN_TAG_REPAIR
  logic [4:0] repair_wait_q;
  logic       repair_first_q;
  logic       repair_start_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      repair_first_q <= 1'b1;
    end else begin
      repair_first_q <= 1'b0;
    end
  end

  always_comb begin
    repair_start_ok = 1'b1;
    for (int i = 0; i < NumSets * NumWays; i++) begin
      line_state_t line;
      line = state_all[i*$bits(line_state_t)+:$bits(line_state_t)];
      if (line.mesi != MESI_I && line.w && !txn_q[line.owner].active) repair_start_ok = 1'b0;
    end
  end

  always @(*) begin
    for (int t = 0; t < NumThreads; t++) begin
      assume (!(txn_q[t].active && !txn_next_i[t].active) || txn_next_i[t].commit_q
              || txn_next_i[t].abort_q);
      assume (!(txn_next_i[t].commit_q || txn_next_i[t].abort_q) || txn_q[t].active);
    end
    if (repair_first_q) begin
      assume (repair_start_ok);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      repair_wait_q <= '0;
    end else if (!rep_wait) begin
      repair_wait_q <= '0;
    end else if (repair_wait_q != '1) begin
      repair_wait_q <= repair_wait_q + 5'd1;
    end
  end

  always @(*) begin
    repair_wait_bound : assert (repair_wait_q <= 5'd16);
    repair_hold_reached : cover (rep_mark && m0_hold && snp_req_i.valid
                                 && line_set(snp_req_i.line) == m0_mark_set);
    repair_wait_full_reached : cover (repair_wait_q == 5'd16);
  end
`endif

`ifndef TN_TAG_ISOLATE
`ifndef TN_TAG_REPAIR
  always @(*) begin
    evict_write_set : assert (!(evict_o.valid && evict_o.state.w));
    victim_write_set : assert (!(m_token_take && st_ln[0].w));
    clean_write_set : assert (!clean_bad);
    // M2 wins the token over a drain in S1, and one of the two always takes it
    token_order : assert (!s_clean_ready || (s_token_take == !m_token_take));
    suspended_write_set : assert (!susp_write_set);
    writeback_full_take : assert (!wb_full_take);
    // tn_wb leaves the eviction of the cycle out of the S0 and M1 searches
    s_query_no_evict : assert (!(wb_s_query_o.valid && evict_o.valid
                                 && wb_s_query_o.line == evict_o.line));
    m_query_no_evict : assert (!(wb_m_query_o.valid && evict_o.valid
                                 && wb_m_query_o.line == evict_o.line));
    held_right : assert (!held_wrong);
    s_query_of_s1 : assert (!s_query_wrong);
  end

  // SIBLING DRAIN WINDOWS
  // A drain that writes holds its line in the other thread's window from S2 to S6, the cycle
  // after its write. Its S1 entry is the drain decision itself.
  logic      window_s6_q;
  thread_t   window_s6_thread_q;
  line_ref_t window_s6_line_q;
  logic      window_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_s6_q        <= 1'b0;
      window_s6_thread_q <= '0;
      window_s6_line_q   <= '0;
    end else begin
      window_s6_q        <= drain_wr_at[5];
      window_s6_thread_q <= drain_thread_at[5];
      window_s6_line_q   <= drain_line_at[5];
    end
  end

  function automatic logic window_holds(loss_t entry, thread_t thread, line_ref_t line);
    return entry.valid && entry.set == line.set && entry.way == line.way
        && entry.threads == ~(thread_mask_t'(1) << thread);
  endfunction

  always_comb begin
    window_ok = !window_s6_q || window_holds(sib_win_o[5], window_s6_thread_q, window_s6_line_q);
    for (int k = 2; k <= 5; k++) begin
      if (drain_wr_at[k] && !window_holds(sib_win_o[k-1], drain_thread_at[k], drain_line_at[k]))
      begin
        window_ok = 1'b0;
      end
    end
  end

  always @(*) begin
    sibling_window : assert (window_ok);
  end

  // M LOSS ANNOUNCED
  // tn_lsu compares the line of an M loss with its loads in the cycle before
  loss_t m_loss_next_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m_loss_next_q <= '0;
    end else begin
      m_loss_next_q <= m_loss_next_o;
    end
  end

  always @(*) begin
    loss_announced : assert (!m_loss_o.valid || m_loss_o == m_loss_next_q);
  end
`endif
`endif

  // THREAD ISOLATION
  // The isolate task proves that no line holds a W owner beside the other thread's R, and that a
  // sibling drain aborts only a thread whose R or W the line carries. Both threads' next
  // transaction states are free inputs, held to tn_txn's contract: a thread's active bit falls
  // only with its pulse, and a pulse comes only to an active thread.
  // Retires are held to tn_lsu's: a load never retires on a line in the other thread's write
  // set, which it is replayed from, nor while a drain of the other thread that writes the line is
  // between S2 and S5, because the drain's S1 loss noticed the load. The invariants are checked
  // on one line, chosen freely at the start, which stands for every line.
`ifdef TN_TAG_ISOLATE
  thread_mask_t active;
  thread_mask_t commit;
  thread_mask_t abort;
  logic         first_q;
  set_t         check_set_q;  // the sby script leaves these two without an initial value
  way_t         check_way_q;

  always_comb begin
    for (int t = 0; t < NumThreads; t++) begin
      active[t] = txn_q[t].active;
      commit[t] = txn_q[t].commit_q;
      abort[t]  = txn_q[t].abort_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q <= 1'b1;
    end else begin
      first_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    check_set_q <= check_set_q;
    check_way_q <= check_way_q;
  end

  // The stream puts set 0 in the top bits and way 0 lowest in each set
  function automatic line_state_t stored(logic [StateW-1:0] all, set_t set, way_t way);
    int unsigned index;
    index = (NumSets - 1 - int'(set)) * NumWays + int'(way);
    return all[index*$bits(line_state_t)+:$bits(line_state_t)];
  endfunction

  // One line's invariants: no W beside the other thread's R, R and W only for a thread whose
  // transaction is active, and no W on an invalid line, which a commit view would make valid
  function automatic logic line_ok(line_state_t view, thread_mask_t active_now);
    logic ok;
    ok = !sibling_read(view);
    if (view.mesi == MESI_I && view.w) ok = 1'b0;
    for (int t = 0; t < NumThreads; t++) begin
      if (view.mesi != MESI_I && view.r[t] && !active_now[t]) ok = 1'b0;
    end
    if (view.mesi != MESI_I && view.w && !active_now[view.owner]) ok = 1'b0;
    return ok;
  endfunction

  line_state_t check_view;
  logic        check_ok;
  logic        drains_ok;
  logic        retire_ok;
  logic        sibling_abort_ok;

  always_comb begin
    check_view = eff_view(stored(state_all, check_set_q, check_way_q), commit, abort);
    check_ok   = line_ok(check_view, active);

    // A drain that writes the line keeps it valid and outside the other thread's sets until its
    // write
    drains_ok = 1'b1;
    for (int k = 2; k <= 5; k++) begin
      if (drain_wr_at[k] && drain_line_at[k].set == check_set_q
          && drain_line_at[k].way == check_way_q
          && (check_view.mesi == MESI_I || check_view.r[~drain_thread_at[k]]
              || (check_view.w && check_view.owner != drain_thread_at[k]))) begin
        drains_ok = 1'b0;
      end
    end

    retire_ok = 1'b1;
    for (int r = 0; r < NumRetire; r++) begin
      line_state_t view;
      view = eff_view(stored(state_all, ret_rset_i[r].set, ret_rset_i[r].way), commit, abort);
      if (ret_rset_i[r].valid && view.w && view.owner != ret_rset_i[r].thread) retire_ok = 1'b0;
      for (int k = 2; k <= 5; k++) begin
        if (ret_rset_i[r].valid && drain_wr_at[k] && drain_thread_at[k] != ret_rset_i[r].thread
            && drain_line_at[k].set == ret_rset_i[r].set
            && drain_line_at[k].way == ret_rset_i[r].way) begin
          retire_ok = 1'b0;
        end
      end
    end

    // A sibling abort needs the thread's R or W on the stored line, or its retire of this cycle
    sibling_abort_ok = 1'b1;
    for (int t = 0; t < NumThreads; t++) begin
      line_state_t line;
      logic        retiring;
      line     = stored(state_all, s1_line.set, s1_line.way);
      retiring = 1'b0;
      for (int r = 0; r < NumRetire; r++) begin
        if (ret_rset_i[r].valid && ret_rset_i[r].thread == thread_t'(t)
            && ret_rset_i[r].set == s1_line.set && ret_rset_i[r].way == s1_line.way) begin
          retiring = 1'b1;
        end
      end
      if (abort_o[t].valid && abort_o[t].sibling
          && !(line.r[t] || (line.w && line.owner == thread_t'(t)) || retiring)) begin
        sibling_abort_ok = 1'b0;
      end
    end
  end

  always @(*) begin
    for (int t = 0; t < NumThreads; t++) begin
      assume (!(active[t] && !txn_next_i[t].active) || txn_next_i[t].commit_q
              || txn_next_i[t].abort_q);
      assume (!(txn_next_i[t].commit_q || txn_next_i[t].abort_q) || active[t]);
    end
    assume (retire_ok);
    if (first_q) begin
      assume (check_ok);
      assume (drains_ok);
    end
  end

  always @(*) begin
    sibling_isolation : assert (check_ok);
    sibling_drains : assert (drains_ok);
    sibling_abort_needs_set : assert (sibling_abort_ok);
  end
`endif

`ifndef TN_TAG_REPAIR
  always @(*) begin
    sibling_write_abort_reached : cover (abort_o[1].valid && abort_o[1].sibling
                                         && !sib_win_o[0].valid);
    sibling_read_abort_reached : cover (abort_o[1].valid && abort_o[1].sibling
                                        && sib_win_o[0].valid);
    sibling_loss_reached : cover (sib_win_o[0].valid && sib_win_o[0].threads == 2'b01);
    sibling_window_end_reached : cover (sib_win_o[SibWinDepth-1].valid);
    sibling_capacity_reached : cover (cap_req_o[1] && cap_sibling_o);
    sibling_declined_reached : cover (inst_done_o.valid && inst_done_o.sib_declined);
  end

  always @(*) begin
    evict_reached : cover (evict_o.valid && evict_o.state.mesi == MESI_M);
    clean_reached : cover (clean_o.valid);
    cap_reached : cover (drain_wr.valid && drain_state.w);
    token_meet_reached : cover (s_clean_ready && m_token_take);
    susp_abort_reached : cover (abort_o[0].valid && abort_o[0].susp);
    susp_read_set_reached : cover (drain_wr.valid && drain_susp && drain_state.r[0]
                                   && txn_q[0].active);
    two_cleans_reached : cover (s_token_take && s_reserved);
  end
`endif
`endif

endmodule

bind tn_tag tn_tag_props u_props (
    .clk_i,
    .rst_ni,
    .txn_q,
    .evict_o,
    .clean_o,
    .m_token_take,
    .s_token_take,
    .s_clean_ask(u_spipe.s1_drain && u_spipe.s1_q.txn && txn_q[u_spipe.s1_q.thread].active
                 && u_spipe.s1_clean_stored && !u_spipe.s1_cancel
                 && !u_spipe.s1_perr_any && u_spipe.s1_hit && !u_spipe.s1_wb_hit
                 && wb_free_count_i > u_spipe.held_q && !token_q),
    .s_clean_state(u_spipe.s1_state),
    .st_ln,
    .drain_wr,
    .drain_state(u_state.state_view[drain_wr.set][drain_wr.way]),
    .drain_susp(u_spipe.s5_q.susp),
    .drain_req_i,
    .wb_free_q(u_mpipe.u_mevict.wb_free_q),
    .wb_free_count_i,
    .wb_s_query_o,
    .wb_m_query_o,
    .abort_o,
    .s_reserved,
    .s_held(u_spipe.held_q),
    .s_token_at({u_spipe.s6_q.valid && u_spipe.s6_q.token,
                 u_spipe.s5_q.valid && u_spipe.s5_q.token,
                 u_spipe.s4_q.valid && u_spipe.s4_q.token,
                 u_spipe.s3_q.valid && u_spipe.s3_q.token,
                 u_spipe.s2_q.valid && u_spipe.s2_q.token}),
    .s1_drain(u_spipe.s1_drain),
    .s1_drain_line(u_spipe.s1_q.line)
`ifdef FORMAL
    ,
    .txn_next_i,
    .ret_rset_i,
    .state_all({>>{u_state.state_view}}),
    .s1_line('{valid: u_spipe.s1_q.valid, set: tn_pkg::line_set(u_spipe.s1_q.line),
               way: u_spipe.s1_hit_way}),
    .drain_wr_at(u_spipe.stage_drain_wr[5:2]),
    .drain_thread_at({u_spipe.s5_q.thread, u_spipe.s4_q.thread, u_spipe.s3_q.thread,
                      u_spipe.s2_q.thread}),
    .drain_line_at({
      tn_pkg::line_ref_t'{
        valid: 1'b1, set: tn_pkg::line_set(u_spipe.s5_q.line), way: u_spipe.s5_q.way
      },
      tn_pkg::line_ref_t'{
        valid: 1'b1, set: tn_pkg::line_set(u_spipe.s4_q.line), way: u_spipe.s4_q.way
      },
      tn_pkg::line_ref_t'{
        valid: 1'b1, set: tn_pkg::line_set(u_spipe.s3_q.line), way: u_spipe.s3_q.way
      },
      tn_pkg::line_ref_t'{
        valid: 1'b1, set: tn_pkg::line_set(u_spipe.s2_q.line), way: u_spipe.s2_q.way
      }
    }),
    .inst_done_o,
    .cap_req_o,
    .cap_sibling_o,
    .sib_win_o,
    .rep_wait,
    .rep_mark,
    .m0_hold,
    .m0_mark_set,
    .snp_req_i,
    .m_loss_o,
    .m_loss_next_o
`endif
);
