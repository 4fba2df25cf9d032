// Miss CAM: load searches in C1, their answers in C2, and ownership and prefetch probes.
module tn_mshr_cam
  import tn_pkg::*;
#(
    localparam int unsigned CountW = $clog2(MergeMax + 1),
    localparam int unsigned NumAlloc = 3  // load 0, load 1, probe
) (
    input logic clk_i,
    input logic rst_ni,

    // LOAD PIPES
    input  miss_req_t [NumLdPorts-1:0] lp_miss_req_i,
    input  logic      [NumLdPorts-1:0] lp_miss_go_i,
    output miss_rsp_t [NumLdPorts-1:0] lp_miss_rsp_o,

    // PROBES FROM M1
    input  probe_rsp_t probe_rsp_i,
    output own_rsp_t   own_rsp_o,

    // WRITEBACK BUFFER SEARCH (load pipe 0, load pipe 1, probe)
    output line_query_t [2:0] wb_srch_o,
    input  logic        [2:0] wb_srch_hit_i,

    // MSHRS
    input logic       [NumMshr-1:0]              mshr_en_i,     // cacheable and in use
    input line_addr_t [NumMshr-1:0]              mshr_line_i,
    input req_op_e    [NumMshr-1:0]              mshr_op_i,
    input logic       [NumMshr-1:0][ CountW-1:0] mshr_count_i,
    input logic       [NumMshr-1:0][  FbIdW-1:0] mshr_slot_i,
    input logic       [        2:0]              pick_ok_i,     // free demand MSHRs, lowest first
    input logic       [        2:0][MshrIdW-1:0] pick_id_i,
    input logic                                  pf_pick_ok_i,
    input logic       [MshrIdW-1:0]              pf_pick_id_i,
    input logic                                  fill_now_i,    // last beat of fill_id_i lands
    input logic       [MshrIdW-1:0]              fill_id_i,
    input mshr_done_t                            done_i,        // last beat of the previous cycle

    // FILL BUFFER
    input logic       [FbDepth-1:0]             slot_en_i,
    input line_addr_t [FbDepth-1:0]             slot_line_i,
    input logic       [FbDepth-1:0]             slot_join_ok_i,
    input logic       [FbDepth-1:0]             slot_promotable_i,
    input logic       [FbDepth-1:0][CountW-1:0] slot_count_i,

    // ALLOCATIONS AND JOINS
    output logic       [  NumAlloc-1:0]              alloc_o,
    output logic       [  NumAlloc-1:0][MshrIdW-1:0] alloc_id_o,
    output req_op_e    [  NumAlloc-1:0]              alloc_op_o,
    output logic       [  NumAlloc-1:0]              alloc_prefetch_o,
    output logic       [  NumAlloc-1:0]              alloc_load_o,
    output line_addr_t [  NumAlloc-1:0]              alloc_line_o,
    output logic       [  NumAlloc-1:0][        2:0] alloc_word_o,
    output logic       [  NumAlloc-1:0][        7:0] alloc_be_o,
    output thread_t    [  NumAlloc-1:0]              alloc_thread_o,
    output logic       [  NumAlloc-1:0]              alloc_sib_evict_o,
    output thread_t    [NumLdPorts-1:0]              join_thread_o,
    output logic       [NumLdPorts-1:0]              mjoin_o,
    output logic       [NumLdPorts-1:0][MshrIdW-1:0] mjoin_id_o,
    output logic       [NumLdPorts-1:0]              sjoin_o,
    output logic       [NumLdPorts-1:0][  FbIdW-1:0] sjoin_slot_o,
    output logic       [NumLdPorts-1:0]              sjoin_promote_o
);

  `include "tn_assert.svh"

  localparam int unsigned Probe = 2;

  typedef struct packed {
    logic               valid;
    line_addr_t         line;
    logic [MshrIdW-1:0] id;
  } alloc_rec_t;

  // C1
  logic       [NumLdPorts-1:0]              search;
  logic       [NumLdPorts-1:0][NumMshr-1:0] mshr_hit;
  logic       [NumLdPorts-1:0][FbDepth-1:0] slot_hit;
  logic                                     same_line;

  // C2
  miss_req_t  [NumLdPorts-1:0]              req_q;
  logic       [NumLdPorts-1:0][NumMshr-1:0] mshr_hit_q;
  logic       [NumLdPorts-1:0][FbDepth-1:0] slot_hit_q;
  logic       [NumLdPorts-1:0]              wb_hit_q;
  logic                                     same_line_q;
  logic       [NumLdPorts-1:0]              go;
  logic       [NumLdPorts-1:0]              cacheable;
  logic       [NumLdPorts-1:0]              ld_alloc;
  logic       [NumLdPorts-1:0][MshrIdW-1:0] ld_alloc_id;
  alloc_rec_t [  NumAlloc-1:0]              rec_q;

  // PROBE
  // A transactional ownership miss is handled like any other
  /* verilator lint_off UNUSEDSIGNAL */
  probe_rsp_t                               probe_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [   NumMshr-1:0]              pr_mshr_hit;
  logic       [   FbDepth-1:0]              pr_slot_hit;
  logic       [   MshrIdW-1:0]              pr_mshr_id;
  logic                                     pr_busy;
  logic       [           1:0]              pr_pick;
  logic                                     pr_pick_ok;
  logic       [   MshrIdW-1:0]              pr_pick_id;
  req_op_e                                  pr_mshr_op;
  own_rsp_t                                 own_d;
  own_rsp_t                                 own_q;
  logic                                     pr_alloc;
  logic       [   MshrIdW-1:0]              pr_alloc_id;
  req_op_e                                  pr_alloc_op;
  logic                                     pr_alloc_prefetch;

  function automatic logic [7:0] size_be(size_e size, logic [2:0] offset);
    logic [7:0] mask;
    unique case (size)
      SIZE_1:  mask = 8'h01;
      SIZE_2:  mask = 8'h03;
      SIZE_4:  mask = 8'h0f;
      default: mask = 8'hff;
    endcase
    return mask << offset;
  endfunction

  // C1 SEARCH
  // Uncached loads never merge and search nothing.
  always_comb begin
    for (int p = 0; p < NumLdPorts; p++) begin
      search[p] = lp_miss_req_i[p].valid && !lp_miss_req_i[p].uncached;
      for (int m = 0; m < NumMshr; m++) begin
        mshr_hit[p][m] = search[p] && mshr_en_i[m] && (mshr_line_i[m] == lp_miss_req_i[p].line);
      end
      for (int s = 0; s < FbDepth; s++) begin
        slot_hit[p][s] = search[p] && slot_en_i[s] && (slot_line_i[s] == lp_miss_req_i[p].line);
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NumLdPorts; p++) begin
      wb_srch_o[p].valid = search[p];
      wb_srch_o[p].line  = lp_miss_req_i[p].line;
    end
    wb_srch_o[Probe].valid = probe_q.valid;
    wb_srch_o[Probe].line  = probe_q.line;
  end

  assign same_line = search[0] && search[1] && (lp_miss_req_i[0].line == lp_miss_req_i[1].line);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q       <= '0;
      mshr_hit_q  <= '0;
      slot_hit_q  <= '0;
      wb_hit_q    <= '0;
      same_line_q <= 1'b0;
    end else begin
      req_q      <= lp_miss_req_i;
      mshr_hit_q <= mshr_hit;
      slot_hit_q <= slot_hit;
      for (int p = 0; p < NumLdPorts; p++) begin
        wb_hit_q[p] <= search[p] && wb_srch_hit_i[p];
      end
      same_line_q <= same_line;
    end
  end

  // C2 ANSWERS
  // The C1 search misses entries allocated in that cycle and may name an MSHR that has
  // turned into a slot since. The allocation records and done_i settle both here.
  always_comb begin
    for (int p = 0; p < NumLdPorts; p++) begin
      logic [NumMshr-1:0] mvec;
      logic [FbDepth-1:0] svec;
      logic [MshrIdW-1:0] m_id;
      logic [  FbIdW-1:0] s_id;
      logic [ CountW-1:0] m_count;
      logic [ CountW-1:0] s_count;
      logic               pick_ok;
      logic [MshrIdW-1:0] pick_id;

      go[p]              = req_q[p].valid && lp_miss_go_i[p];
      cacheable[p]       = !req_q[p].uncached;
      lp_miss_rsp_o[p]   = '0;
      ld_alloc[p]        = 1'b0;
      mjoin_o[p]         = 1'b0;
      mjoin_id_o[p]      = '0;
      sjoin_o[p]         = 1'b0;
      sjoin_slot_o[p]    = '0;
      sjoin_promote_o[p] = 1'b0;

      mvec               = mshr_hit_q[p] & mshr_en_i;
      for (int k = 0; k < NumAlloc; k++) begin
        if (rec_q[k].valid && cacheable[p] && rec_q[k].line == req_q[p].line) begin
          mvec[rec_q[k].id] = 1'b1;
        end
      end
      svec = slot_hit_q[p] & slot_en_i;
      if (done_i.valid && (mshr_hit_q[p] & mshr_onehot(done_i.mshr)) != '0) begin
        svec[done_i.slot] = 1'b1;
      end
      m_id = mshr_index(mvec);
      s_id = slot_index(svec);

      // port 1 counts a join of port 0 to the same entry in this cycle
      m_count = mshr_count_i[m_id];
      s_count = slot_count_i[s_id];
      if (p == 1 && mjoin_o[0] && mjoin_id_o[0] == m_id) begin
        m_count = m_count + 1'b1;
      end
      if (p == 1 && sjoin_o[0] && sjoin_slot_o[0] == s_id) begin
        s_count = s_count + 1'b1;
      end

      if (p == 0) begin
        pick_ok = pick_ok_i[0];
        pick_id = pick_id_i[0];
      end else begin
        pick_ok = ld_alloc[0] ? pick_ok_i[1] : pick_ok_i[0];
        pick_id = ld_alloc[0] ? pick_id_i[1] : pick_id_i[0];
      end

      if (!cacheable[p]) begin
        lp_miss_rsp_o[p].result = pick_ok ? MISS_ALLOC : MISS_FULL;
        lp_miss_rsp_o[p].mshr   = pick_id;
        ld_alloc[p]             = go[p] && pick_ok;
      end else if (mvec != '0 && mshr_op_i[m_id] == REQ_UPGRADE && wb_hit_q[p]) begin
        // A dataless grant installed the line, which has a writeback entry since
        lp_miss_rsp_o[p].result = MISS_WB_WAIT;
      end else if (mvec != '0) begin
        lp_miss_rsp_o[p].mshr = m_id;
        lp_miss_rsp_o[p].slot = mshr_slot_i[m_id];
        if (m_count >= CountW'(MergeMax)) begin
          lp_miss_rsp_o[p].result = MISS_MERGE_FULL;
        end else begin
          // The last beat landing now turns the wait into one on the slot.
          lp_miss_rsp_o[p].result = (fill_now_i && fill_id_i == m_id) ? MISS_FILLING : MISS_MERGE;
          mjoin_o[p]              = go[p];
          mjoin_id_o[p]           = m_id;
        end
      end else if (svec != '0) begin
        lp_miss_rsp_o[p].slot   = s_id;
        lp_miss_rsp_o[p].result = MISS_FILLING;
        // A load too late to join waits uncounted. The load tracking table replays it at once
        // if the slot has been announced, and the replay hits or misses again.
        if (slot_join_ok_i[s_id] && s_count >= CountW'(MergeMax)) begin
          lp_miss_rsp_o[p].result = MISS_MERGE_FULL;
        end else if (slot_join_ok_i[s_id]) begin
          sjoin_o[p]              = go[p];
          sjoin_slot_o[p]         = s_id;
          sjoin_promote_o[p]      = slot_promotable_i[s_id];
        end
      end else if (wb_hit_q[p]) begin
        lp_miss_rsp_o[p].result = MISS_WB_WAIT;
      end else if (p == 1 && same_line_q && go[0] && cacheable[0] && ld_alloc[0]) begin
        lp_miss_rsp_o[p].result = MISS_MERGE;
        lp_miss_rsp_o[p].mshr   = pick_id_i[0];
        mjoin_o[p]              = go[p];
        mjoin_id_o[p]           = pick_id_i[0];
      end else begin
        lp_miss_rsp_o[p].result = pick_ok ? MISS_ALLOC : MISS_FULL;
        lp_miss_rsp_o[p].mshr   = pick_id;
        ld_alloc[p]             = go[p] && pick_ok;
      end

      ld_alloc_id[p] = pick_id;
    end
  end

  // PROBES
  // The M1 result is registered, then searched against the table in the next cycle. A
  // load that goes on the same line in that cycle wins, and the probe retries or drops.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      probe_q <= '0;
    end else begin
      probe_q <= probe_rsp_i;
    end
  end

  always_comb begin
    for (int m = 0; m < NumMshr; m++) begin
      pr_mshr_hit[m] = mshr_en_i[m] && (mshr_line_i[m] == probe_q.line);
    end
    for (int s = 0; s < FbDepth; s++) begin
      pr_slot_hit[s] = slot_en_i[s] && (slot_line_i[s] == probe_q.line);
    end
    pr_mshr_id = mshr_index(pr_mshr_hit);
    pr_busy    = (pr_slot_hit != '0) || wb_srch_hit_i[Probe];
    for (int p = 0; p < NumLdPorts; p++) begin
      if (go[p] && cacheable[p] && req_q[p].line == probe_q.line) begin
        pr_busy = 1'b1;
      end
    end
    pr_pick = 2'(ld_alloc[0]) + 2'(ld_alloc[1]);

    // The loads take the first picks, so the probe gets the one after theirs
    unique case (pr_pick)
      2'd0: begin
        pr_pick_ok = pick_ok_i[0];
        pr_pick_id = pick_id_i[0];
      end
      2'd1: begin
        pr_pick_ok = pick_ok_i[1];
        pr_pick_id = pick_id_i[1];
      end
      default: begin
        pr_pick_ok = pick_ok_i[2];
        pr_pick_id = pick_id_i[2];
      end
    endcase

    pr_mshr_op = REQ_READ_SHARED;
    for (int m = 0; m < NumMshr; m++) begin
      if (pr_mshr_hit[m]) begin
        pr_mshr_op = mshr_op_i[m];
      end
    end
  end

  always_comb begin
    own_d             = '0;
    own_d.valid       = probe_q.valid && (probe_q.kind == PROBE_OWN);
    own_d.smb         = probe_q.smb;
    own_d.result      = OWN_RETRY;

    pr_alloc          = 1'b0;
    pr_alloc_id       = pr_pick_id;
    pr_alloc_op       = REQ_READ_SHARED;
    pr_alloc_prefetch = 1'b0;

    if (own_d.valid) begin
      pr_alloc_op = (probe_q.present && probe_q.mesi == MESI_S) ? REQ_UPGRADE : REQ_READ_UNIQUE;
      if (probe_q.present && (probe_q.mesi == MESI_E || probe_q.mesi == MESI_M)) begin
        own_d.result = OWN_HELD;
      end else if (pr_mshr_hit != '0) begin
        // an ownership request merges, a ReadShared must finish first
        if (pr_mshr_op != REQ_READ_SHARED) begin
          own_d.result = OWN_MSHR;
          own_d.mshr   = pr_mshr_id;
        end
      end else if (!pr_busy && pr_pick_ok) begin
        own_d.result = OWN_MSHR;
        own_d.mshr   = pr_pick_id;
        pr_alloc     = 1'b1;
      end
    end else if (probe_q.valid && probe_q.kind == PROBE_PF) begin
      pr_alloc_id       = pf_pick_id_i;
      pr_alloc_prefetch = 1'b1;
      pr_alloc          = !probe_q.present && (pr_mshr_hit == '0) && !pr_busy && pf_pick_ok_i;
    end
  end

  // ALLOCATIONS
  always_comb begin
    for (int p = 0; p < NumLdPorts; p++) begin
      alloc_o[p]          = ld_alloc[p];
      alloc_id_o[p]       = ld_alloc_id[p];
      alloc_op_o[p]       = cacheable[p] ? REQ_READ_SHARED : REQ_READ_UNCACHED;
      alloc_prefetch_o[p] = 1'b0;
      alloc_load_o[p]     = 1'b1;
      alloc_line_o[p]     = req_q[p].line;
      alloc_word_o[p]     = req_q[p].addr[5:3];
      alloc_be_o[p]       = size_be(req_q[p].size, req_q[p].addr[2:0]);
      alloc_thread_o[p]   = req_q[p].thread;
      // A nonspec load counts only while it waits, so the victim choice reads it from the
      // load tracking table
      alloc_sib_evict_o[p] = 1'b0;
      join_thread_o[p]    = req_q[p].thread;
    end
    alloc_o[Probe]          = pr_alloc;
    alloc_id_o[Probe]       = pr_alloc_id;
    alloc_op_o[Probe]       = pr_alloc_op;
    alloc_prefetch_o[Probe] = pr_alloc_prefetch;
    alloc_load_o[Probe]     = 1'b0;
    alloc_line_o[Probe]     = probe_q.line;
    alloc_word_o[Probe]     = '0;
    alloc_be_o[Probe]       = '0;
    alloc_thread_o[Probe]   = probe_q.thread;
    // A store's ownership may take the other thread's W way, a prefetch never does
    alloc_sib_evict_o[Probe] = !pr_alloc_prefetch;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      own_q <= '0;
    end else begin
      own_q <= own_d;
    end
  end

  assign own_rsp_o = own_q;

  // ALLOCATION RECORDS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_q <= '0;
    end else begin
      for (int k = 0; k < NumAlloc; k++) begin
        rec_q[k].valid <= alloc_o[k] && (alloc_op_o[k] != REQ_READ_UNCACHED);
        rec_q[k].line  <= alloc_line_o[k];
        rec_q[k].id    <= alloc_id_o[k];
      end
    end
  end

  // ASSERTIONS
  // A line has at most one request in flight.
  for (genvar p = 0; p < NumLdPorts; p++) begin : g_port_checks
    `TN_ASSERT_ONEHOT0(MshrHitOneHot, mshr_hit[p])
    `TN_ASSERT_ONEHOT0(SlotHitOneHot, slot_hit[p])
    `TN_ASSERT_NEVER(MshrAndSlotHit, (mshr_hit[p] != '0) && (slot_hit[p] != '0))
    `TN_ASSERT(NoAllocWithoutGo, ld_alloc[p] |-> go[p])
    `TN_ASSERT(NoJoinWithoutGo, (mjoin_o[p] || sjoin_o[p]) |-> go[p])
    `TN_ASSERT_KNOWN(ReqValidKnown, lp_miss_req_i[p].valid)
    `TN_ASSERT_KNOWN(GoKnown, lp_miss_go_i[p])
    `TN_ASSERT_KNOWN(RspKnown, go[p] ? lp_miss_rsp_o[p] : '0)
  end
  `TN_ASSERT_ONEHOT0(ProbeHitOneHot, pr_mshr_hit)
  `TN_ASSERT(PortOneMergesSameLine,
             go[0] && go[1] && same_line_q && ld_alloc[0] && cacheable[1] |-> !ld_alloc[1])
  `TN_ASSERT(PrefetchInPfClass,
             pr_alloc && pr_alloc_prefetch |-> pr_alloc_id >= MshrIdW'(NumDemandMshr))
  `TN_ASSERT_KNOWN(ProbeValidKnown, probe_rsp_i.valid)
  `TN_ASSERT_KNOWN(OwnValidKnown, own_rsp_o.valid)
  `TN_COVER(SameCycleMerge, go[1] && lp_miss_rsp_o[1].result == MISS_MERGE && same_line_q)
  `TN_COVER(FillingAtLastBeat, go[0] && fill_now_i && lp_miss_rsp_o[0].result == MISS_FILLING)
  `TN_COVER(MergeIntoUpgrade, mjoin_o[0] && mshr_op_i[mjoin_id_o[0]] == REQ_UPGRADE)
  `TN_COVER(LateForSlot,
            go[0] && lp_miss_rsp_o[0].result == MISS_FILLING && !sjoin_o[0] && !mjoin_o[0])
  `TN_COVER(PromoteSlot, sjoin_o[0] && sjoin_promote_o[0])
  `TN_COVER(ProbeLosesToLoad,
            probe_q.valid && pr_busy && (pr_slot_hit == '0) && !wb_srch_hit_i[Probe])

endmodule
