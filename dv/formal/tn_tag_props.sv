// Write-set properties of the tag unit, bound into every tn_tag.
`include "tn_assert.svh"

module tn_tag_props
  import tn_pkg::*;
(
    input logic              clk_i,
    input logic              rst_ni,
    input txn_state_t        txn_i,
    input evict_t            evict_o,
    input clean_t            clean_o,
    input logic              m_token_take,  // M2 eviction goes ahead
    input logic              s_token_take,
    input logic              s_clean_ask,    // S1 transactional drain with its entry free
    input line_state_t       s_clean_state,  // effective state of that drain's line
    input line_state_t [1:0] st_ln,
    input line_ref_t         drain_wr,
    input line_state_t       drain_state,   // stored state of the drained line
    input logic              drain_susp,    // the drain in S5 is a suspended store
    input s_drain_req_t      drain_req_i,
    input logic              wb_free_i,
    input logic [ WbIdW:0]   wb_free_count_i,
    input abort_req_t        abort_o,
    input logic              s_reserved
);

  // A drain in S1 that takes the token unless M2 takes it
  logic s_clean_ready;

  assign s_clean_ready = s_clean_ask && s_clean_state.mesi == MESI_M && !s_clean_state.w;

  // W of the drained line as the S pipe sees it, before the drain writes
  logic drain_w_before;
  logic drain_q;
  logic drain_w_before_q;
  set_t drain_set_q;

  assign drain_w_before = drain_state.w && !txn_i.commit_q && !txn_i.abort_q;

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

  // SIMULATION
  `TN_ASSERT_NEVER(SuspendedWriteSet, susp_write_set)
  `TN_ASSERT_NEVER(WritebackFullTake, wb_full_take)
  `TN_ASSERT_NEVER(EvictWriteSet, evict_o.valid && evict_o.state.w)
  `TN_ASSERT_NEVER(VictimWriteSet, m_token_take && st_ln[1].w)
  `TN_ASSERT_NEVER(CleanWriteSet, clean_bad)
  `TN_ASSERT_NEVER(TokenOrder, s_clean_ready && (s_token_take == m_token_take))

  // PROOF
`ifdef FORMAL
  // The two transaction pulses follow the tn_txn contract
  always @(*) begin
    assume (!(txn_i.commit_q && txn_i.abort_q));
    assume (!((txn_i.commit_q || txn_i.abort_q) && txn_i.active));
  end

  // The store buffer drops a store with both txn and susp, and tn_wb counts what it has
  always @(*) begin
    assume (!(drain_req_i.valid && drain_req_i.txn && drain_req_i.susp));
    assume (wb_free_count_i <= (WbIdW + 1)'(WbDepth));
    assume (wb_free_i == (wb_free_count_i != '0));
    assume (wb_free_count_i + wb_take_q >= wb_count_q);
  end

  always @(*) begin
    assume (rst_ni);
    evict_write_set : assert (!(evict_o.valid && evict_o.state.w));
    victim_write_set : assert (!(m_token_take && st_ln[1].w));
    clean_write_set : assert (!clean_bad);
    // M2 wins the token over a drain in S1, and one of the two always takes it
    token_order : assert (!s_clean_ready || (s_token_take == !m_token_take));
    suspended_write_set : assert (!susp_write_set);
    writeback_full_take : assert (!wb_full_take);
  end

  always @(*) begin
    evict_reached : cover (evict_o.valid && evict_o.state.mesi == MESI_M);
    clean_reached : cover (clean_o.valid);
    cap_reached : cover (drain_wr.valid && drain_state.w);
    token_meet_reached : cover (s_clean_ready && m_token_take);
    susp_abort_reached : cover (abort_o.valid && abort_o.susp);
    susp_read_set_reached : cover (drain_wr.valid && drain_susp && drain_state.r && txn_i.active);
    two_cleans_reached : cover (s_token_take && s_reserved);
  end
`endif

endmodule

bind tn_tag tn_tag_props u_props (
    .clk_i,
    .rst_ni,
    .txn_i,
    .evict_o,
    .clean_o,
    .m_token_take,
    .s_token_take,
    .s_clean_ask(u_spipe.s1_drain && u_spipe.s1_q.txn && txn_i.active && !u_spipe.s1_cancel
                 && !u_spipe.s1_perr_any && u_spipe.s1_hit && !wb_s_hit_i
                 && wb_free_count_i > u_spipe.held && !token_q),
    .s_clean_state(u_spipe.s1_state),
    .st_ln,
    .drain_wr,
    .drain_state(u_state.state_q[drain_wr.set][drain_wr.way]),
    .drain_susp(u_spipe.s5_q.susp),
    .drain_req_i,
    .wb_free_i,
    .wb_free_count_i,
    .abort_o,
    .s_reserved
);
