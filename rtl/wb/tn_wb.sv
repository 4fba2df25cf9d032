// Writeback buffer, clean-before-write entries and victim notices.
module tn_wb
  import tn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // ALLOCATION
    /* verilator lint_off UNUSEDSIGNAL */  // set, way, fill slot and P serve other units
    input  evict_t              evict_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                evict_upgrade_i,  // the victim's line has an Upgrade in flight
    input  clean_t              clean_i,
    output logic                wb_free_next_o,   // a WriteBack entry is free in the next cycle
    output logic   [   WbIdW:0] wb_free_count_o,
    output logic                ntc_free_next_o,  // a notice entry is free in the next cycle
    output logic   [NtcIdW-1:0] ntc_next_id_o,

    // SEARCHES
    input  line_query_t       s_query_i,        // asked a cycle ahead of its use
    output logic              s_hit_o,          // answered for the entries of the next cycle
    input  line_query_t       m_query_i,        // asked a cycle ahead of its use
    output logic              m_hit_o,          // answered for the entries of the next cycle
    input  line_query_t [2:0] srch_i,
    output logic        [2:0] srch_hit_o,
    input  line_query_t       snp_query_i,
    output wb_snp_rsp_t       snp_rsp_o,

    // FABRIC
    output logic      req_valid_o,
    output fab_req_t  req_o,
    input  logic      req_ready_i,
    output logic      wdat_valid_o,
    output fab_wdat_t wdat_o,
    input  logic      wdat_ready_i,
    input  logic      rsp_valid_i,
    input  fab_rsp_t  rsp_i,

    // READ-SET EXTENSION
    input  txn_state_t   [NumThreads-1:0] txn_i,
    output thread_mask_t                  mark_alloc_o,      // threads of an entry allocated now
    output thread_mask_t                  held_o,            // threads held by a live entry
    output thread_mask_t [  NtcDepth-1:0] ntc_marks_o,       // held marks of each notice entry
    input  line_query_t                   snp_mark_query_i,
    output thread_mask_t                  snp_mark_rsp_o,

    output ev_vec_t  ev_o,
    output err_rep_t err_o
);

  `include "tn_assert.svh"

  localparam int unsigned PtrW = WbIdW + 1;

  // WRITEBACK ENTRIES
  logic       [ WbDepth-1:0]               wb_valid_q;
  logic       [ WbDepth-1:0]               wb_clean_q;  // WriteClean rather than WriteBack
  logic       [ WbDepth-1:0]               wb_keep_q;
  logic       [ WbDepth-1:0]               wb_poison_q;
  logic       [ WbDepth-1:0]               wb_sent_q;  // both beats gone
  logic       [ WbDepth-1:0]               wb_acked_q;
  line_addr_t [ WbDepth-1:0]               wb_line_q;
  logic       [ WbDepth-1:0][LineBits-1:0] wb_data_q;
  thread_mask_t [WbDepth-1:0]              wb_marks_q;  // cleared by pulses
  thread_mask_t [WbDepth-1:0]              wb_held_q;  // kept until the acknowledgement

  // NOTICE ENTRIES
  logic       [NtcDepth-1:0]               ntc_valid_q;
  line_addr_t [NtcDepth-1:0]               ntc_line_q;
  thread_mask_t [NtcDepth-1:0]             ntc_marks_q;
  thread_mask_t [NtcDepth-1:0]             ntc_held_q;

  // SEND ORDER
  // Entries leave in allocation order. The REQ pointer runs ahead of the WDAT pointer, so
  // the next request can go while the previous entry still sends its beats.
  logic       [ WbDepth-1:0][   WbIdW-1:0] order_q;
  logic       [    PtrW-1:0]               tail_q;
  logic       [    PtrW-1:0]               req_ptr_q;
  logic       [    PtrW-1:0]               dat_ptr_q;
  logic                                    beat_q;

  // ALLOCATION
  logic                                    evict_dirty;
  logic                                    evict_notice;
  logic                                    wb_alloc;
  logic                                    ntc_alloc;
  logic       [   WbIdW-1:0]               wb_slot;
  logic       [  NtcIdW-1:0]               ntc_slot;
  line_addr_t                              alloc_line;

  assign evict_dirty = evict_i.valid && (evict_i.state.mesi == MESI_M);
  // A clean victim whose line has an Upgrade in flight gets no notice and stays listed.
  // Otherwise the notice could reach the L2 after a grant with data and drop the new owner.
  assign evict_notice = evict_i.valid && (evict_i.state.mesi != MESI_M)
                     && (evict_i.state.mesi != MESI_I)
                     && (!(|evict_i.state.r) || (|evict_i.marks)) && !evict_upgrade_i;
  assign wb_alloc = evict_dirty || clean_i.valid;
  assign ntc_alloc = evict_notice;
  assign alloc_line = evict_i.valid ? evict_i.line : clean_i.line;

  always_comb begin
    wb_slot = '0;
    for (int i = WbDepth - 1; i >= 0; i--) begin
      if (!wb_valid_q[i]) begin
        wb_slot = WbIdW'(i);
      end
    end
  end

  always_comb begin
    ntc_slot = '0;
    for (int i = NtcDepth - 1; i >= 0; i--) begin
      if (!ntc_valid_q[i]) begin
        ntc_slot = NtcIdW'(i);
      end
    end
  end

  assign ntc_next_id_o = ntc_slot;

  // SEARCHES
  // A WriteClean allocated now already counts, so that a miss searched in its cycle waits like
  // one searched later. An eviction allocated now does not, which keeps evict_i and
  // evict_upgrade_i off every answer. It never matters: S0 and M1 never hold the set of
  // evict_i, and a load that searches its line in the eviction cycle finds its set blocked and
  // does not go (tn_tag and tn_l1d assert both). S0 and M1 ask for the lines that S1 and M2
  // will check and get the entries of the next cycle.
  logic [ WbDepth-1:0] wb_stays;   // valid and not freed in this cycle
  logic [NtcDepth-1:0] ntc_stays;

  // Call this from always_comb only. A continuous assignment would not wake on the entry
  // lines that it reads.
  function automatic logic line_held(line_addr_t line, logic [WbDepth-1:0] wb_mask,
                                     logic [NtcDepth-1:0] ntc_mask);
    line_held = 1'b0;
    for (int i = 0; i < WbDepth; i++) begin
      if (wb_mask[i] && (wb_line_q[i] == line)) begin
        line_held = 1'b1;
      end
    end
    for (int i = 0; i < NtcDepth; i++) begin
      if (ntc_mask[i] && (ntc_line_q[i] == line)) begin
        line_held = 1'b1;
      end
    end
  endfunction

  // The WriteClean of this cycle, then the entries of the masks
  function automatic logic searched(line_query_t query, logic [WbDepth-1:0] wb_mask,
                                    logic [NtcDepth-1:0] ntc_mask);
    searched = query.valid && ((clean_i.valid && (clean_i.line == query.line))
                               || line_held(query.line, wb_mask, ntc_mask));
  endfunction

  always_comb begin
    for (int q = 0; q < 3; q++) begin
      srch_hit_o[q] = searched(srch_i[q], wb_valid_q, ntc_valid_q);
    end
    s_hit_o = searched(s_query_i, wb_stays, ntc_stays);
    m_hit_o = searched(m_query_i, wb_stays, ntc_stays);
  end

  // SNOOP DATA SOURCE
  // Only writeback entries hold data, so notice entries are not searched here.
  logic [WbDepth-1:0] snp_match;

  always_comb begin
    snp_rsp_o = '0;
    for (int i = 0; i < WbDepth; i++) begin
      snp_match[i] = snp_query_i.valid && wb_valid_q[i] && (wb_line_q[i] == snp_query_i.line);
      if (snp_match[i]) begin
        snp_rsp_o.hit    = 1'b1;
        snp_rsp_o.idx    = WbIdW'(i);
        snp_rsp_o.poison = wb_poison_q[i];
        snp_rsp_o.data   = wb_data_q[i];
      end
    end
  end

  // REQUESTS
  logic [WbIdW-1:0] req_idx;
  logic             req_fire;

  assign req_idx     = order_q[req_ptr_q[WbIdW-1:0]];
  assign req_valid_o = (req_ptr_q != tail_q);
  assign req_fire    = req_valid_o && req_ready_i;

  always_comb begin
    req_o             = '0;
    req_o.op          = wb_clean_q[req_idx] ? REQ_WRITE_CLEAN : REQ_WRITE_BACK;
    req_o.id          = FabIdW'(WbIdBase) + FabIdW'(req_idx);
    req_o.addr        = {wb_line_q[req_idx], {OffW{1'b0}}};
    req_o.keep_sharer = wb_keep_q[req_idx];
    req_o.marks       = wb_held_q[req_idx];
  end

  // DATA BEATS
  logic [WbIdW-1:0] dat_idx;
  logic             wdat_fire;
  logic             dat_done;

  assign dat_idx      = order_q[dat_ptr_q[WbIdW-1:0]];
  assign wdat_valid_o = (dat_ptr_q != req_ptr_q);
  assign wdat_fire    = wdat_valid_o && wdat_ready_i;
  assign dat_done     = wdat_fire && beat_q;

  always_comb begin
    wdat_o        = '0;
    wdat_o.snoop  = 1'b0;
    wdat_o.id     = SnpIdW'(WbIdBase) + SnpIdW'(dat_idx);
    wdat_o.beat   = beat_q;
    wdat_o.poison = wb_poison_q[dat_idx];
    wdat_o.data   = wb_data_q[dat_idx][beat_q*BeatW+:BeatW];
  end

  // ACKNOWLEDGEMENTS
  logic [WbIdW-1:0] ack_idx;
  logic             write_ack;
  logic             notice_ack;

  assign ack_idx    = WbIdW'(rsp_i.id - FabIdW'(WbIdBase));
  assign write_ack  = rsp_valid_i && (rsp_i.op == RSP_WRITE_ACK);
  assign notice_ack = rsp_valid_i && (rsp_i.op == RSP_NOTICE_ACK);

  // ENTRY STATE
  // The L2 should not acknowledge a write before its data, but an entry frees only once it
  // has both sent its beats and seen the acknowledgement, so an early one cannot free a
  // slot that is still named in the send order.
  logic [WbDepth-1:0] wb_sent_now;
  logic [WbDepth-1:0] wb_acked_now;

  logic [ WbDepth-1:0] wb_valid_d;
  logic [NtcDepth-1:0] ntc_valid_d;

  always_comb begin
    for (int i = 0; i < WbDepth; i++) begin
      wb_sent_now[i]  = wb_sent_q[i] || (dat_done && (dat_idx == WbIdW'(i)));
      wb_acked_now[i] = wb_acked_q[i] || (write_ack && (ack_idx == WbIdW'(i)));
      wb_stays[i]     = wb_valid_q[i] && !(wb_sent_now[i] && wb_acked_now[i]);
    end
    for (int i = 0; i < NtcDepth; i++) begin
      ntc_stays[i] = ntc_valid_q[i] && !(notice_ack && (rsp_i.id[NtcIdW-1:0] == NtcIdW'(i)));
    end
  end

  // FREE ENTRIES OF THE NEXT CYCLE
  // M2 reads these from a register of tn_tag, so that its go waits on no input of tn_tag.
  always_comb begin
    wb_valid_d  = wb_stays;
    ntc_valid_d = ntc_stays;
    if (wb_alloc) begin
      wb_valid_d[wb_slot] = 1'b1;
    end
    if (ntc_alloc) begin
      ntc_valid_d[ntc_slot] = 1'b1;
    end
  end

  assign wb_free_next_o  = !(&wb_valid_d);
  assign ntc_free_next_o = !(&ntc_valid_d);

  // FREE COUNT
  // The count is taken from the next cycle's entries and registered, so that S1's clean check
  // in tn_tag compares two registers.
  logic [WbIdW:0] wb_free_count_d;
  logic [WbIdW:0] wb_free_count_q;

  always_comb begin
    wb_free_count_d = '0;
    for (int i = 0; i < WbDepth; i++) begin
      wb_free_count_d = wb_free_count_d + (WbIdW + 1)'(!wb_valid_d[i]);
    end
  end

  assign wb_free_count_o = wb_free_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_valid_q      <= '0;
      wb_free_count_q <= (WbIdW + 1)'(WbDepth);
      wb_sent_q       <= '0;
      wb_acked_q      <= '0;
      ntc_valid_q     <= '0;
      tail_q          <= '0;
      req_ptr_q       <= '0;
      dat_ptr_q       <= '0;
      beat_q          <= 1'b0;
    end else begin
      wb_valid_q      <= wb_valid_d;
      wb_free_count_q <= wb_free_count_d;
      ntc_valid_q     <= ntc_valid_d;
      for (int i = 0; i < WbDepth; i++) begin
        if (wb_valid_q[i]) begin
          wb_sent_q[i]  <= wb_sent_now[i];
          wb_acked_q[i] <= wb_acked_now[i];
        end
      end

      if (wb_alloc) begin
        wb_sent_q[wb_slot]  <= 1'b0;
        wb_acked_q[wb_slot] <= 1'b0;
        tail_q              <= tail_q + 1'b1;
      end

      if (req_fire) begin
        req_ptr_q <= req_ptr_q + 1'b1;
      end

      if (wdat_fire) begin
        beat_q <= !beat_q;
        if (beat_q) begin
          dat_ptr_q <= dat_ptr_q + 1'b1;
        end
      end
    end
  end

  // Payloads need no reset: each is written at allocation, before its valid bit is read.
  always_ff @(posedge clk_i) begin
    if (wb_alloc) begin
      order_q[tail_q[WbIdW-1:0]] <= wb_slot;
      wb_line_q[wb_slot]         <= alloc_line;
      if (evict_i.valid) begin
        wb_clean_q[wb_slot]  <= 1'b0;
        wb_keep_q[wb_slot]   <= |evict_i.state.r;
        wb_poison_q[wb_slot] <= evict_i.state.poison;
        wb_data_q[wb_slot]   <= evict_i.data;
      end else begin
        wb_clean_q[wb_slot]  <= 1'b1;
        wb_keep_q[wb_slot]   <= 1'b0;
        wb_poison_q[wb_slot] <= clean_i.poison;
        wb_data_q[wb_slot]   <= clean_i.data;
      end
    end
    if (ntc_alloc) begin
      ntc_line_q[ntc_slot] <= evict_i.line;
    end
  end

  // MARKS
  // A free entry keeps zero masks, so the searches and held_o need no valid term.
  thread_mask_t pulse;

  always_comb begin
    for (int t = 0; t < NumThreads; t++) begin
      pulse[t] = txn_i[t].commit_q || txn_i[t].abort_q;
    end
  end

  assign mark_alloc_o = (evict_dirty || evict_notice) ? evict_i.marks : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_marks_q  <= '0;
      wb_held_q   <= '0;
      ntc_marks_q <= '0;
      ntc_held_q  <= '0;
    end else begin
      for (int i = 0; i < WbDepth; i++) begin
        wb_marks_q[i] <= wb_marks_q[i] & ~pulse;
        if (wb_valid_q[i] && wb_sent_now[i] && wb_acked_now[i]) begin
          wb_marks_q[i] <= '0;
          wb_held_q[i]  <= '0;
        end
      end
      for (int i = 0; i < NtcDepth; i++) begin
        ntc_marks_q[i] <= ntc_marks_q[i] & ~pulse;
      end
      if (notice_ack) begin
        ntc_marks_q[rsp_i.id[NtcIdW-1:0]] <= '0;
        ntc_held_q[rsp_i.id[NtcIdW-1:0]]  <= '0;
      end

      // A WriteClean entry takes zero masks
      if (wb_alloc) begin
        wb_marks_q[wb_slot] <= evict_dirty ? (evict_i.marks & ~pulse) : '0;
        wb_held_q[wb_slot]  <= evict_dirty ? evict_i.marks : '0;
      end
      if (ntc_alloc) begin
        ntc_marks_q[ntc_slot] <= evict_i.marks & ~pulse;
        ntc_held_q[ntc_slot]  <= evict_i.marks;
      end
    end
  end

  always_comb begin
    held_o = '0;
    for (int i = 0; i < WbDepth; i++) begin
      held_o = held_o | wb_held_q[i];
    end
    for (int i = 0; i < NtcDepth; i++) begin
      held_o = held_o | ntc_held_q[i];
    end
  end

  assign ntc_marks_o = ntc_held_q;

  // SNOOP MARK SEARCH
  // This feeds the S0 register through tn_snoop, so it is a bare compare and OR on flops.
  always_comb begin
    snp_mark_rsp_o = '0;
    for (int i = 0; i < WbDepth; i++) begin
      if (wb_line_q[i] == snp_mark_query_i.line) begin
        snp_mark_rsp_o = snp_mark_rsp_o | wb_marks_q[i];
      end
    end
    for (int i = 0; i < NtcDepth; i++) begin
      if (ntc_line_q[i] == snp_mark_query_i.line) begin
        snp_mark_rsp_o = snp_mark_rsp_o | ntc_marks_q[i];
      end
    end
    if (!snp_mark_query_i.valid) begin
      snp_mark_rsp_o = '0;
    end
  end

  // EVENTS
  ev_vec_t ev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ev_q <= '0;
    end else begin
      ev_q                <= '0;
      ev_q[EV_WRITEBACK]  <= EvCntW'(req_fire && !wb_clean_q[req_idx]);
      ev_q[EV_WRITECLEAN] <= EvCntW'(req_fire && wb_clean_q[req_idx]);
      ev_q[EV_RSX_MARKED_WB] <= EvCntW'(req_fire && !wb_clean_q[req_idx] && (req_o.marks != '0));
    end
  end

  assign ev_o  = ev_q;
  assign err_o = '0;

  // ASSERTIONS
  /* verilator lint_off UNUSEDSIGNAL */  // read only by assertions
  logic [ WbDepth-1:0] alloc_wb_match;
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */  // read only by assertions
  logic [NtcDepth-1:0] alloc_ntc_match;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int i = 0; i < WbDepth; i++) begin
      alloc_wb_match[i] = wb_valid_q[i] && (wb_line_q[i] == alloc_line);
    end
    for (int i = 0; i < NtcDepth; i++) begin
      alloc_ntc_match[i] = ntc_valid_q[i] && (ntc_line_q[i] == alloc_line);
    end
  end

  `TN_ASSERT_INIT(DepthsArePowersOfTwo, (WbDepth == (1 << WbIdW)) && (NtcDepth == (1 << NtcIdW)))
  `TN_ASSERT_NEVER(WriteSetVictim, evict_i.valid && evict_i.state.w)
  `TN_ASSERT_NEVER(InvalidVictim, evict_i.valid && (evict_i.state.mesi == MESI_I))
  `TN_ASSERT_NEVER(TwoAllocations, evict_i.valid && clean_i.valid)
  `TN_ASSERT_NEVER(WbOverflow, wb_alloc && &wb_valid_q)
  `TN_ASSERT_NEVER(NoticeOverflow, ntc_alloc && &ntc_valid_q)
  `TN_ASSERT_NEVER(OneEntryPerLine,
                   (wb_alloc || ntc_alloc) && ((alloc_wb_match != '0) || (alloc_ntc_match != '0)))
  `TN_ASSERT_ONEHOT0(SnoopOneMatch, snp_match)

`ifndef TN_ASSERT_OFF
  // A line is not evicted while its WriteBack or WriteClean waits for its acknowledgement, so a
  // snoop never finds the line absent with older data in the buffer.
  logic [WbDepth-1:0] evict_wb_match;

  always_comb begin
    for (int i = 0; i < WbDepth; i++) begin
      evict_wb_match[i] = wb_valid_q[i] && !wb_acked_q[i] && (wb_line_q[i] == evict_i.line);
    end
  end

  `TN_ASSERT_NEVER(EvictWithWriteOut, evict_i.valid && (evict_wb_match != '0))
`endif

  // The S and M pipes' answers are the searches of the next cycle's entries. The formal job
  // reads no assertion of this file and proves the same checks in tn_wb_props, so their terms
  // are kept there.
`ifdef FORMAL
  `define TN_WB_NEXT_CHECK
`endif
`ifndef TN_ASSERT_OFF
  `define TN_WB_NEXT_CHECK
`endif
`ifdef TN_WB_NEXT_CHECK
  line_query_t m_query_q;
  logic        m_hit_q;
  logic        m_hit_now;
  line_query_t s_query_q;
  logic        s_hit_q;
  logic        s_hit_now;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m_query_q <= '0;
      m_hit_q   <= 1'b0;
      s_query_q <= '0;
      s_hit_q   <= 1'b0;
    end else begin
      m_query_q <= m_query_i;
      m_hit_q   <= m_hit_o;
      s_query_q <= s_query_i;
      s_hit_q   <= s_hit_o;
    end
  end

  always_comb begin
    m_hit_now = line_held(m_query_q.line, wb_valid_q, ntc_valid_q);
    s_hit_now = line_held(s_query_q.line, wb_valid_q, ntc_valid_q);
  end

  `TN_ASSERT(MHitOfNextCycle, m_query_q.valid |-> m_hit_q == m_hit_now)
  `TN_ASSERT(SHitOfNextCycle, s_query_q.valid |-> s_hit_q == s_hit_now)
  `undef TN_WB_NEXT_CHECK
`endif

  // The free count leaves from a register and must still count the present entries
  `TN_ASSERT_NEVER(FreeCountWrong, wb_free_count_o != (WbIdW + 1)'($countones(~wb_valid_q)))

  `TN_ASSERT(
      WriteAckNamesEntry,
      write_ack |-> (rsp_i.id >= FabIdW'(WbIdBase)) && wb_valid_q[ack_idx] && !wb_acked_q[ack_idx])
  `TN_ASSERT(NoticeAckNamesEntry,
             notice_ack |-> (rsp_i.id < FabIdW'(NtcDepth)) && ntc_valid_q[rsp_i.id[NtcIdW-1:0]])
  `TN_ASSERT(NoGrantHere, rsp_valid_i |-> (rsp_i.op inside {RSP_WRITE_ACK, RSP_NOTICE_ACK}))
  `TN_ASSERT(
      PointersOrdered,
      (PtrW'(req_ptr_q - dat_ptr_q) <= PtrW'(tail_q - dat_ptr_q)) && (PtrW'(tail_q - dat_ptr_q) <= PtrW'(WbDepth)))
  `TN_ASSERT(ReqHeld, (req_valid_o && !req_ready_i) |=> req_valid_o && $stable(req_o))
  `TN_ASSERT(WdatHeld, (wdat_valid_o && !wdat_ready_i) |=> wdat_valid_o && $stable(wdat_o))
  `TN_ASSERT(ReqEntryValid, req_valid_o |-> wb_valid_q[req_idx])
  `TN_ASSERT(WdatEntryValid, wdat_valid_o |-> wb_valid_q[dat_idx])
  `TN_ASSERT(UpgradeOnlyWithEvict, evict_upgrade_i |-> evict_i.valid)
  `TN_ASSERT_KNOWN(ControlKnown, {evict_i.valid, evict_upgrade_i, clean_i.valid, rsp_valid_i,
                                  req_ready_i, wdat_ready_i})
  `TN_ASSERT(MarksAreReadBits, evict_i.valid |-> (evict_i.marks & ~evict_i.state.r) == '0)
  `TN_ASSERT(MarksHavePulseApplied, evict_i.valid |-> (evict_i.marks & pulse) == '0)
  for (genvar i = 0; i < WbDepth; i++) begin : g_wb_mark_checks
    `TN_ASSERT(WbMarksWithinHeld, (wb_marks_q[i] & ~wb_held_q[i]) == '0)
    `TN_ASSERT(WbFreeHoldsNone, !wb_valid_q[i] |-> wb_held_q[i] == '0)
    `TN_ASSERT(WriteCleanHoldsNone, wb_valid_q[i] && wb_clean_q[i] |-> wb_held_q[i] == '0)
  end
  for (genvar i = 0; i < NtcDepth; i++) begin : g_ntc_mark_checks
    `TN_ASSERT(NtcMarksWithinHeld, (ntc_marks_q[i] & ~ntc_held_q[i]) == '0)
    `TN_ASSERT(NtcFreeHoldsNone, !ntc_valid_q[i] |-> ntc_held_q[i] == '0)
  end


  // COVER
  `TN_COVER(BufferFull, &wb_valid_q)
  `TN_COVER(VictimWithUpgrade, evict_i.valid && evict_upgrade_i && !evict_dirty)
  `TN_COVER(NoticesFull, &ntc_valid_q)
  `TN_COVER(AckBeforeData, write_ack && !wb_sent_now[ack_idx])
  `TN_COVER(SearchHitsAllocation, wb_alloc && (srch_hit_o != '0))
  `TN_COVER(SnoopHitsPoisoned, snp_rsp_o.hit && snp_rsp_o.poison)
  `TN_COVER(MarkedNotice, ntc_alloc && (evict_i.marks != '0))
  `TN_COVER(MarkedWriteBackSent, req_fire && (req_o.marks != '0))
  `TN_COVER(MarkSearchHit, snp_mark_rsp_o != '0)
  `TN_COVER(PulseOnHeldEntry, (held_o & pulse) != '0)

endmodule
