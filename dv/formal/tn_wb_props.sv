// Writeback buffer send properties, bound into every tn_wb.
`include "tn_assert.svh"

module tn_wb_props
  import tn_pkg::*;
(
    input logic                 clk_i,
    input logic                 rst_ni,
    input evict_t               evict_i,
    input clean_t               clean_i,
    input logic                 wb_free_next_o,
    input logic                 ntc_free_next_o,
    input logic                 req_valid_o,
    input fab_req_t             req_o,
    input logic                 req_ready_i,
    input logic                 wdat_valid_o,
    input fab_wdat_t            wdat_o,
    input logic                 wdat_ready_i,
    input logic [WbDepth-1:0]   wb_valid_q,
    input logic [NtcDepth-1:0]  ntc_valid_q,
    input logic                 evict_upgrade_i,
    input txn_state_t [NumThreads-1:0] txn_i,
    input thread_mask_t         mark_alloc_o,
    input thread_mask_t         held_o,
    input thread_mask_t [NtcDepth-1:0] ntc_marks_o,
    input line_query_t          snp_mark_query_i,
    input thread_mask_t         snp_mark_rsp_o,
    input line_addr_t [WbDepth-1:0]  wb_line_q,   // the released search compares these
    input line_addr_t [NtcDepth-1:0] ntc_line_q,
    input line_query_t          m_query_i,
    input line_query_t          m_query_q,   // MHitOfNextCycle's own terms
    input logic                 m_hit_q,
    input logic                 m_hit_now,
    input line_query_t          s_query_i,
    input line_query_t          s_query_q,   // SHitOfNextCycle's own terms
    input logic                 s_hit_q,
    input logic                 s_hit_now,
    input logic [WbIdW:0]       wb_free_count_o
);

  // ENTRY OF EACH MESSAGE
  logic               req_fire;
  logic               wdat_fire;
  logic [WbIdW-1:0]   req_entry;
  logic [WbIdW-1:0]   wdat_entry;
  logic               req_named;
  logic               wdat_named;

  assign req_fire   = req_valid_o && req_ready_i;
  assign wdat_fire  = wdat_valid_o && wdat_ready_i;
  assign req_entry  = WbIdW'(req_o.id - FabIdW'(WbIdBase));
  assign wdat_entry = WbIdW'(wdat_o.id - SnpIdW'(WbIdBase));
  assign req_named  = (32'(req_o.id) >= WbIdBase) && (32'(req_o.id) < WbIdBase + WbDepth);
  assign wdat_named = !wdat_o.snoop && (32'(wdat_o.id) >= WbIdBase)
                   && (32'(wdat_o.id) < WbIdBase + WbDepth);

  // MESSAGES SENT BY EACH ENTRY
  // Counts start at allocation and are kept after the entry frees, for the check below.
  logic [WbDepth-1:0]      valid_prev_q;
  logic [WbDepth-1:0][1:0] reqs_q;
  logic [WbDepth-1:0][1:0] beats_q;
  logic [WbDepth-1:0]      alloc;

  always_comb begin
    for (int i = 0; i < WbDepth; i++) begin
      alloc[i] = wb_valid_q[i] && !valid_prev_q[i];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_prev_q <= '0;
      reqs_q       <= '0;
      beats_q      <= '0;
    end else begin
      valid_prev_q <= wb_valid_q;
      for (int i = 0; i < WbDepth; i++) begin
        if (req_fire && req_entry == WbIdW'(i) && reqs_q[i] != 2'd3) begin
          reqs_q[i] <= (alloc[i] ? 2'd0 : reqs_q[i]) + 2'd1;
        end else if (alloc[i]) begin
          reqs_q[i] <= 2'd0;
        end
        if (wdat_fire && wdat_entry == WbIdW'(i) && beats_q[i] != 2'd3) begin
          beats_q[i] <= (alloc[i] ? 2'd0 : beats_q[i]) + 2'd1;
        end else if (alloc[i]) begin
          beats_q[i] <= 2'd0;
        end
      end
    end
  end

  // CHECKS
  logic [WbDepth-1:0] freed_short;
  logic [WbDepth-1:0] req_again;
  logic [WbDepth-1:0] beat_wrong;

  always_comb begin
    for (int i = 0; i < WbDepth; i++) begin
      freed_short[i] = valid_prev_q[i] && !wb_valid_q[i] && (reqs_q[i] != 2'd1 || beats_q[i] != 2'd2);
      req_again[i]   = req_fire && req_entry == WbIdW'(i)
                    && (!wb_valid_q[i] || (!alloc[i] && reqs_q[i] != 2'd0));
      beat_wrong[i]  = wdat_fire && wdat_entry == WbIdW'(i)
                    && (!wb_valid_q[i] || alloc[i] || reqs_q[i] != 2'd1
                        || beats_q[i] >= 2'd2 || wdat_o.beat != beats_q[i][0]);
    end
  end

  // MARKS OF EACH ENTRY
  // Recorded from evict_i at allocation, as each entry turns valid. The search masks lose a
  // thread at its pulse, the held masks only when the entry frees. The lines are the
  // design's own, which the released searches already use.
  thread_mask_t                pulse;
  logic                        evict_prev_q;
  logic                        dirty_prev_q;
  thread_mask_t                marks_prev_q;
  logic         [NtcDepth-1:0] ntc_prev_q;
  thread_mask_t [ WbDepth-1:0] wb_held;
  thread_mask_t [ WbDepth-1:0] wb_marks;
  thread_mask_t [ WbDepth-1:0] wb_held_q;
  thread_mask_t [ WbDepth-1:0] wb_marks_q;
  thread_mask_t [NtcDepth-1:0] ntc_held;
  thread_mask_t [NtcDepth-1:0] ntc_marks;
  thread_mask_t [NtcDepth-1:0] ntc_held_q;
  thread_mask_t [NtcDepth-1:0] ntc_marks_q;
  logic         [NtcDepth-1:0] ntc_alloc;
  thread_mask_t                held_all;
  thread_mask_t                search_all;
  logic                        req_marks_wrong;
  logic                        ntc_marks_wrong;
  logic                        notice_marks;

  always_comb begin
    for (int t = 0; t < NumThreads; t++) pulse[t] = txn_i[t].commit_q || txn_i[t].abort_q;
    for (int i = 0; i < NtcDepth; i++) ntc_alloc[i] = ntc_valid_q[i] && !ntc_prev_q[i];
    held_all   = '0;
    search_all = '0;
    for (int i = 0; i < WbDepth; i++) begin
      wb_held[i]  = wb_held_q[i];
      wb_marks[i] = wb_marks_q[i];
      if (alloc[i]) begin
        wb_held[i]  = (evict_prev_q && dirty_prev_q) ? marks_prev_q : '0;
        wb_marks[i] = wb_held[i];
      end
      if (wb_valid_q[i]) begin
        held_all = held_all | wb_held[i];
        if (wb_line_q[i] == snp_mark_query_i.line) search_all = search_all | wb_marks[i];
      end
    end
    for (int i = 0; i < NtcDepth; i++) begin
      ntc_held[i]  = ntc_held_q[i];
      ntc_marks[i] = ntc_marks_q[i];
      if (ntc_alloc[i]) begin
        ntc_held[i]  = marks_prev_q;
        ntc_marks[i] = marks_prev_q;
      end
      if (ntc_valid_q[i]) begin
        held_all = held_all | ntc_held[i];
        if (ntc_line_q[i] == snp_mark_query_i.line) search_all = search_all | ntc_marks[i];
      end
    end
    if (!snp_mark_query_i.valid) search_all = '0;
    req_marks_wrong = req_valid_o
                   && (req_o.op == REQ_WRITE_BACK ? req_o.marks != wb_held[req_entry]
                                                  : req_o.marks != '0);
    ntc_marks_wrong = 1'b0;
    for (int i = 0; i < NtcDepth; i++) begin
      if (ntc_valid_q[i] && ntc_marks_o[i] != ntc_held[i]) ntc_marks_wrong = 1'b1;
    end
  end

  assign notice_marks = evict_i.valid && evict_i.state.mesi inside {MESI_S, MESI_E}
                     && (!(|evict_i.state.r) || (|evict_i.marks)) && !evict_upgrade_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evict_prev_q  <= 1'b0;
      dirty_prev_q  <= 1'b0;
      marks_prev_q  <= '0;
      ntc_prev_q    <= '0;
      wb_held_q     <= '0;
      wb_marks_q    <= '0;
      ntc_held_q    <= '0;
      ntc_marks_q   <= '0;
    end else begin
      evict_prev_q  <= evict_i.valid;
      dirty_prev_q  <= evict_i.state.mesi == MESI_M;
      marks_prev_q  <= evict_i.marks;
      ntc_prev_q    <= ntc_valid_q;
      for (int i = 0; i < WbDepth; i++) begin
        wb_held_q[i]  <= wb_held[i];
        wb_marks_q[i] <= wb_marks[i] & ~pulse;
      end
      for (int i = 0; i < NtcDepth; i++) begin
        ntc_held_q[i]  <= ntc_held[i];
        ntc_marks_q[i] <= ntc_marks[i] & ~pulse;
      end
    end
  end

  // SIMULATION
  `TN_ASSERT_NEVER(ReqMarksWrong, req_marks_wrong)
  `TN_ASSERT_NEVER(NoticeMarksWrong, ntc_marks_wrong)
  `TN_ASSERT_NEVER(HeldWrong, held_o != held_all)
  `TN_ASSERT_NEVER(SearchWrong, snp_mark_rsp_o != search_all)
  `TN_ASSERT_NEVER(AllocMarksWrong,
                   mark_alloc_o != ((evict_i.valid && (evict_i.state.mesi == MESI_M || notice_marks))
                                    ? evict_i.marks : '0))
  `TN_ASSERT_NEVER(ReqNamesEntry, req_fire && !req_named)
  `TN_ASSERT_NEVER(WdatNamesEntry, wdat_fire && !wdat_named)
  `TN_ASSERT_NEVER(FreedBeforeSent, freed_short != '0)
  `TN_ASSERT_NEVER(ReqDuplicated, req_again != '0)
  `TN_ASSERT_NEVER(BeatOutOfOrder, beat_wrong != '0)

  // PROOF
`ifdef FORMAL
  logic init_q = 1'b1;
  logic alloc_req;
  logic notice_req;

  always @(posedge clk_i) init_q <= 1'b0;

  always @(*) begin
    if (init_q) assume (!rst_ni);
  end

  // tn_tag holds one allocation token, so evict_i and clean_i never come together
  always @(*) assume (!(evict_i.valid && clean_i.valid));

  // tn_tag allocates only after its registers of wb_free_next_o or ntc_free_next_o have shown
  // a free entry at M2 or S2
  logic wb_free_seen_q;
  logic ntc_free_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_free_seen_q  <= 1'b1;
      ntc_free_seen_q <= 1'b1;
    end else begin
      wb_free_seen_q  <= wb_free_next_o;
      ntc_free_seen_q <= ntc_free_next_o;
    end
  end

  assign alloc_req  = (evict_i.valid && evict_i.state.mesi == MESI_M) || clean_i.valid;
  assign notice_req = notice_marks;

  always @(*) begin
    if (rst_ni) begin
      assume (!(alloc_req && !wb_free_seen_q));
      assume (!(notice_req && !ntc_free_seen_q));
    end
  end

  // tn_tag never asks the S or M search for the line that it evicts in that cycle
  // (s_query_no_evict and m_query_no_evict in its proof), whose entry the answers leave out
  always @(*) begin
    if (rst_ni) begin
      assume (!(s_query_i.valid && evict_i.valid && s_query_i.line == evict_i.line));
      assume (!(m_query_i.valid && evict_i.valid && m_query_i.line == evict_i.line));
    end
  end

  // tn_tag marks only R victims and applies the pending pulse to the marks, so no entry is
  // allocated with a thread that pulses in that cycle
  always @(*) begin
    if (rst_ni && evict_i.valid) begin
      assume ((evict_i.marks & ~evict_i.state.r) == '0);
      assume ((evict_i.marks & pulse) == '0);
    end
  end

  always @(*) begin
    if (rst_ni && !init_q) begin
      req_names_entry : assert (!(req_fire && !req_named));
      wdat_names_entry : assert (!(wdat_fire && !wdat_named));
      freed_before_sent : assert (freed_short == '0);
      req_duplicated : assert (req_again == '0);
      beat_out_of_order : assert (beat_wrong == '0);
      req_marks_right : assert (!req_marks_wrong);
      notice_marks_right : assert (!ntc_marks_wrong);
      held_right : assert (held_o == held_all);
      wb_free_right : assert (wb_free_seen_q == !(&wb_valid_q));
      ntc_free_right : assert (ntc_free_seen_q == !(&ntc_valid_q));
      search_right : assert (snp_mark_rsp_o == search_all);
      m_hit_of_next_cycle : assert (!m_query_q.valid || m_hit_q == m_hit_now);
      s_hit_of_next_cycle : assert (!s_query_q.valid || s_hit_q == s_hit_now);
      free_count_right : assert (wb_free_count_o == (WbIdW + 1)'($countones(~wb_valid_q)));
      alloc_marks_right : assert (mark_alloc_o == ((evict_i.valid && (evict_i.state.mesi == MESI_M
                                                                       || notice_marks))
                                                   ? evict_i.marks : '0));
    end
  end

  always @(*) begin
    if (rst_ni) begin
      freed_reached : cover (valid_prev_q[1] && !wb_valid_q[1]);
      full_reached : cover (&wb_valid_q);
      marked_writeback_reached : cover (req_fire && req_o.marks != '0 && (req_o.marks & ~pulse) == '0
                                        && pulse != '0);
      marked_search_reached : cover (snp_mark_rsp_o != '0);
      m_hit_reached : cover (m_query_q.valid && m_hit_q);
      s_hit_reached : cover (s_query_q.valid && s_hit_q);
    end
  end
`endif

endmodule

bind tn_wb tn_wb_props u_props (.*);
