// Unit testbench of the MSHRs, fill buffer, install sequencing and uncached accesses.
module tn_mshr_tb;
  import tn_pkg::*;

  // Records, indices and some outputs are read only in part
  /* verilator lint_off UNUSEDSIGNAL */

  localparam int unsigned NumEnts = 48;
  localparam int unsigned NumFbSlots = FbDepth;
  localparam int unsigned LoadLines = 48;
  localparam int unsigned StoreLines = 16;
  localparam int unsigned UncWords = 8;
  localparam int unsigned WbEntries = 16;
  localparam int unsigned MaxReports = 40;
  localparam int unsigned RandomCycles = 30000;
  localparam int unsigned WatchdogCycles = 80000;
  localparam int unsigned DrainCycles = 4000;
  localparam int unsigned TouchWindow = 4;

  // Deadlines in cycles
  localparam int unsigned ReqDeadline = 600;
  localparam int unsigned DoneDeadline = 1;
  localparam int unsigned InstDeadline = 600;
  localparam int unsigned ReadyDeadline = 12;
  localparam int unsigned AckDeadline = 200;
  localparam int unsigned FreeDeadline = 12;
  localparam int unsigned OwnDeadline = 12;
  localparam int unsigned UncDoneDeadline = 12;
  localparam int unsigned ErrDeadline = 10;
  localparam int unsigned EventDelay = 2;  // an event is counted in one of the next two cycles

  localparam line_addr_t LoadBase = 42'h0A5_1230_0000;
  localparam line_addr_t StoreBase = 42'h0B6_4560_0000;
  localparam line_addr_t FreshBase = 42'h0C7_7890_0000;
  localparam line_addr_t UncBase = 42'h3F0_0000_0000;

  typedef enum int unsigned {
    K_LOAD,
    K_PF,
    K_OWN,
    K_UPG,
    K_UNC_LD,
    K_UNC_ST
  } ent_kind_e;

  // One MSHR as the model sees it
  typedef struct {
    bit               used;
    int               id;  // -1 until the design names it
    ent_kind_e        kind;
    bit               pf;
    bit               promoted;
    line_addr_t       line;
    logic [PaW-1:0]   addr;
    logic [7:0]       be;
    logic [WordW-1:0] st_data;
    int unsigned      waiters;
    int unsigned      made;
    bit               req_seen;
    req_op_e          op;
    bit               reissue;
    bit               s_lost;  // the S copy of an Upgrade was evicted
    int unsigned      promote_cycle;
    bit               scheduled;  // the L2 model holds its answer
    bit               grant;
    int unsigned      grant_cycle;
    int unsigned      beats_left;
    bit               landed;
    int unsigned      landed_cycle;
    mesi_e            state;
    logic             poison;
    logic [BeatW-1:0] data0;
    logic [BeatW-1:0] data1;
    bit               wdat_seen;
    bit               write_acked;
    bit               inst_seen;
    bit               inst_done;
    bit               installed;
    bit               ack_seen;
    bit               reported;
    int unsigned      alloc_cycle;  // cycle in which the design allocates the MSHR
    thread_mask_t     marks_first;  // marks of the answer's first and second beats
    thread_mask_t     marks_second;
    bit               split;
  } ent_t;

  // One fill buffer slot as the model sees it
  typedef struct {
    bit               busy;
    int               id;
    ent_kind_e        kind;
    bit               prefetch;  // expected on the install request
    bit               prefetch_free;  // either value is taken on the install request
    bit               slot_pf;  // expected on slot_prefetch_o
    bit               slot_pf_free;
    bit               inst_shown;  // the install request has been presented
    bit               decided;  // M1 has read slot_prefetch_o
    int unsigned      waiters;  // loads moved from the MSHR or joined since
    line_addr_t       line;
    logic [PaW-1:0]   addr;
    mesi_e            state;
    logic             poison;
    logic [BeatW-1:0] data0;
    logic [BeatW-1:0] data1;
    int unsigned      moved;
    bit               inst_seen;
    bit               inst_done;
    int unsigned      inst_done_cycle;
    bit               installed;
    bit               keep_sharer;
    bit               victim_valid;
    line_addr_t       victim;
    logic [NtcIdW-1:0] notice_id;
    bit               ready_seen;
    bit               done_given;
    int unsigned      done_cycle;
    bit               ack_seen;
    bit               reported;
    int unsigned      alloc_cycle;  // of the MSHR it came from
    thread_mask_t     marks;  // expected on the install request
    thread_mask_t     victim_marks;
  } slot_t;

  // One answer held by the L2 model
  typedef struct {
    bit          used;
    int unsigned ent;
    int unsigned id;
    bit          data;  // RDAT beats, else an RSP
    rsp_op_e     rsp_op;
    int unsigned ready;
    int unsigned beats;
    int unsigned sent;
    bit          reverse;
    bit          started;
  } l2_rsp_t;

  logic                                clk;
  logic                                rst_n;
  miss_req_t    [NumLdPorts-1:0]       lp_miss_req;
  logic         [NumLdPorts-1:0]       lp_miss_go;
  miss_rsp_t    [NumLdPorts-1:0]       lp_miss_rsp;
  own_rsp_t                            own_rsp;
  mshr_done_t                          mshr_done;
  own_done_t                           own_done;
  logic         [NumMshr-1:0]          own_live;
  own_done_t                           own_done_due = '0;
  slot_ev_t                            slot_ready;
  slot_ev_t                            slot_done;
  slot_ev_t                            slot_acked;
  logic                                m_owed;      // no M1 query is modelled
  fb_rd_req_t   [NumLdPorts-1:0]       fb_rd_req;
  fb_rd_rsp_t   [NumLdPorts-1:0]       fb_rd_rsp;
  logic                                unc_st_valid;
  st_req_t                             unc_st;
  logic                                unc_st_ready;
  logic                                unc_st_done;
  inst_req_t                           inst_req;
  logic                                inst_ready;
  inst_done_t                          inst_done;
  fb_rd_req_t                          inst_rd;
  logic         [BeatW-1:0]            inst_rd_data;
  probe_rsp_t                          probe_rsp;
  evict_t                              evict;
  line_query_t                         evict_next;
  logic                                evict_upgrade;
  logic         [FbDepth-1:0]          slot_prefetch;
  line_query_t  [2:0]                  wb_srch;
  logic         [2:0]                  wb_srch_hit;
  logic         [NtcIdW-1:0]           ntc_next_id;
  logic                                req_valid;
  fab_req_t                            req;
  logic                                req_ready;
  logic                                wdat_valid;
  fab_wdat_t                           wdat;
  logic                                wdat_ready;
  logic                                srsp_valid;
  fab_srsp_t                           srsp;
  logic                                srsp_ready;
  logic                                rdat_valid;
  fab_rdat_t                           rdat;
  logic                                rsp_valid;
  fab_rsp_t                            rsp;
  logic                                slot_free;
  cfg_t                                cfg;
  ev_vec_t                             ev;
  err_bundle_t                         err_unit;
  err_rep_t                            err;
  txn_state_t   [NumThreads-1:0]       txn;
  thread_mask_t                        rs_track;
  thread_mask_t [NtcDepth-1:0]         ntc_marks;

  tn_mshr u_mshr (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .lp_miss_req_i  (lp_miss_req),
    .lp_miss_go_i   (lp_miss_go),
    .lp_miss_rsp_o  (lp_miss_rsp),
    .own_rsp_o      (own_rsp),
    .mshr_done_o    (mshr_done),
    .own_done_o     (own_done),
    .own_live_o     (own_live),
    .slot_ready_o   (slot_ready),
    .slot_done_i    (slot_done),
    .slot_acked_o   (slot_acked),
    .fb_rd_req_i    (fb_rd_req),
    .fb_rd_rsp_o    (fb_rd_rsp),
    .unc_st_valid_i (unc_st_valid),
    .unc_st_i       (unc_st),
    .unc_st_ready_o (unc_st_ready),
    .unc_st_done_o  (unc_st_done),
    .inst_req_o     (inst_req),
    .inst_ready_i   (inst_ready),
    .inst_done_i    (inst_done),
    .inst_rd_i      (inst_rd),
    .inst_rd_data_o (inst_rd_data),
    .probe_rsp_i    (probe_rsp),
    .evict_i        (evict),
    .evict_next_i   (evict_next),
    .evict_upgrade_o(evict_upgrade),
    .slot_prefetch_o(slot_prefetch),
    .m_query_i      ('0),
    .m_owed_o       (m_owed),
    .wb_srch_o      (wb_srch),
    .wb_srch_hit_i  (wb_srch_hit),
    .ntc_next_id_i  (ntc_next_id),
    .req_valid_o    (req_valid),
    .req_o          (req),
    .req_ready_i    (req_ready),
    .wdat_valid_o   (wdat_valid),
    .wdat_o         (wdat),
    .wdat_ready_i   (wdat_ready),
    .srsp_valid_o   (srsp_valid),
    .srsp_o         (srsp),
    .srsp_ready_i   (srsp_ready),
    .rdat_valid_i   (rdat_valid),
    .rdat_i         (rdat),
    .rsp_valid_i    (rsp_valid),
    .rsp_i          (rsp),
    .slot_free_o    (slot_free),
    .txn_i          (txn),
    .rs_track_i     (rs_track),
    .ntc_marks_i    (ntc_marks),
    .cfg_i          (cfg),
    .ev_o           (ev),
    .err_o          (err_unit)
  );

  assign err = err_unit.rep;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ===========================================================================
  // WRITEBACK BUFFER MODEL
  // ===========================================================================
  // Entries stand for WriteBacks and unacknowledged victim notices
  logic        wb_valid[WbEntries];
  line_addr_t  wb_line[WbEntries];
  bit          wb_notice[WbEntries];
  int unsigned wb_remove[WbEntries];  // cycle of removal, 0 while a notice awaits its ack
  int unsigned wb_changed[line_addr_t];

  int unsigned wb_ntc_id[WbEntries];  // notice id of a notice entry
  logic        wb_drv_valid[WbEntries];  // what the search sees in this cycle
  line_addr_t  wb_drv_line[WbEntries];

  always_comb begin
    for (int unsigned query = 0; query < 3; query++) begin
      wb_srch_hit[query] = 1'b0;
      for (int unsigned entry = 0; entry < WbEntries; entry++) begin
        if (wb_srch[query].valid && wb_drv_valid[entry]
            && wb_drv_line[entry] == wb_srch[query].line) begin
          wb_srch_hit[query] = 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // MODEL STATE
  // ===========================================================================
  ent_t        ents[NumEnts];
  slot_t       slots[NumFbSlots];
  l2_rsp_t     l2q[NumEnts];

  int unsigned cycle;
  int unsigned errors;
  int unsigned reports;
  int unsigned checks;
  string       first_error;

  int unsigned credits;  // RDAT responses the L2 model may still start
  int unsigned frees_due[$];  // cycles of slot releases not yet met by slot_free_o
  int unsigned unc_order[$];  // entries of uncached accesses in the order taken
  int unsigned unc_acks[$];  // uncached stores acknowledged, awaiting unc_st_done_o
  int unsigned unc_ack_cycle[$];
  int unsigned line_reqs[line_addr_t];  // requests outstanding per line, REQ to fill ack
  int unsigned load_touch[line_addr_t];  // last cycle a load named the line
  int unsigned probe_touch[line_addr_t];  // last cycle a probe named the line
  int unsigned freed_cycle[2][$];  // cycles in which demand (0) or prefetch (1) MSHRs freed
  int unsigned poison_cycle;
  int unsigned fresh_next;
  logic [NtcIdW-1:0] ntc_counter;  // the next notice id, free unless all are live
  bit           ntc_live[NtcDepth];  // the notice entry of that id is live in the model
  thread_mask_t ntc_held[NtcDepth];  // its held marks, driven on ntc_marks_i

  // Tracking state as driven, kept for every cycle so that an MSHR's bits can be computed from
  // the cycle of its allocation
  thread_mask_t track_hist[int unsigned];
  thread_mask_t pulse_hist[int unsigned];

  // Split answers and marked notices whose error report or event count is due
  int unsigned  split_err_cycle[$];
  int unsigned  split_err_id[$];
  int unsigned  split_ev_due[$];
  int unsigned  marked_ev_due[$];

  // Probes waiting for own_rsp_o
  bit          own_wait[SmbDepth];
  line_addr_t  own_line[SmbDepth];
  bit          own_present[SmbDepth];
  mesi_e       own_mesi[SmbDepth];
  bit          own_may_retry[SmbDepth];
  bit          own_may_alloc[SmbDepth];
  int unsigned own_cycle[SmbDepth];

  // FILLING answers given before mshr_done_o named the slot
  int          filling_id[$];
  int unsigned filling_slot[$];

  // Knobs
  int unsigned load_rate;  // percent per port and cycle
  int unsigned unc_rate;  // percent of loads that are uncached
  int unsigned pf_rate;
  int unsigned own_rate;
  int unsigned st_rate;
  int unsigned ready_rate;  // REQ, WDAT and SRSP readiness
  int unsigned inst_rate;
  int unsigned evict_rate;
  int unsigned victim_upgrade_rate;  // percent of victims taken from Upgrades in flight
  int unsigned decline_rate;
  int unsigned upgrade_lost_rate;
  int unsigned grant_rate;
  int unsigned poison_rate;
  int unsigned mark_rate;  // percent of answers with marks
  int unsigned split_rate;  // percent of marked answers whose beats differ
  int unsigned pulse_rate;  // percent per thread and cycle
  int unsigned track_rate;  // percent per thread and cycle that its TRACK bit flips
  int unsigned marked_victim_rate;  // percent of R victims that are marked
  int unsigned lat_min;
  int unsigned lat_max;
  int unsigned beat_rate;
  int unsigned slot_done_max;
  bit          l2_hold;
  bit          l2_first_beats;
  bit          l2_hold_upgrade;  // answers to Upgrades wait
  bit          m_hold;
  bit          stimulus_on;
  bit          trace;  // print every transfer

  // Coverage
  int unsigned cov_result[6];
  int unsigned cov_promoted;
  int unsigned cov_pf_dropped_full;
  int unsigned cov_pf_dropped_line;
  int unsigned cov_pf_alloc;
  int unsigned cov_declined;
  int unsigned cov_late_join;  // a declined fill with loads waiting
  int unsigned cov_slot_full;  // MERGE_FULL for a slot
  int unsigned cov_installed_replay;  // FILLING for a slot whose install has ended
  int unsigned cov_evict_upgrade;
  int unsigned cov_notice;
  int unsigned cov_upg_grant;
  int unsigned cov_upg_lost;
  int unsigned cov_upg_data;
  int unsigned cov_upg_merge;  // loads merged into an Upgrade
  int unsigned cov_upg_reread;  // installed Upgrades sent again as ReadShared
  int unsigned cov_own_held;
  int unsigned cov_own_retry;
  int unsigned cov_unc_ld;
  int unsigned cov_unc_st;
  int unsigned cov_fills;
  int unsigned cov_started_max;
  int unsigned cov_first_beats_max;  // first beats landed with no second beat yet
  int unsigned cov_demand_max;
  int unsigned cov_slots_max;
  int unsigned cov_no_credit;  // cycles with every RDAT credit in use
  int unsigned cov_row_checks;  // inst_rd_data_o rows compared
  int unsigned cov_word_checks;  // fb_rd_rsp_o words compared
  int unsigned cov_pf_max;
  int unsigned cov_split;
  int unsigned cov_marked_notice;
  int unsigned cov_marked_upgrade_victim;
  int unsigned cov_marked_install;  // install requests with marks
  int unsigned cov_rs_set;  // install requests with rs_bit set
  int unsigned cov_rs_cleared;  // a bit set at allocation and cleared by a pulse since

  // ===========================================================================
  // REPORTING
  // ===========================================================================
  function automatic void fail(string text);
    string line;
    line = $sformatf("cycle %0d: %s", cycle, text);
    if (errors == 0) first_error = line;
    if (reports < MaxReports) $display("mismatch: %s", line);
    reports++;
    errors++;
  endfunction

  function automatic void check(bit ok, string text);
    checks++;
    if (!ok) fail(text);
  endfunction

  function automatic logic [BeatW-1:0] random_beat();
    logic [BeatW-1:0] beat;
    for (int unsigned index = 0; index < BeatW / 32; index++) beat[index*32+:32] = $urandom();
    return beat;
  endfunction

  function automatic bit chance(int unsigned percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  function automatic string result_name(miss_result_e result);
    case (result)
      MISS_ALLOC:      return "ALLOC";
      MISS_MERGE:      return "MERGE";
      MISS_FULL:       return "FULL";
      MISS_MERGE_FULL: return "MERGE_FULL";
      MISS_WB_WAIT:    return "WB_WAIT";
      MISS_FILLING:    return "FILLING";
      default:         return "?";
    endcase
  endfunction

  // ===========================================================================
  // MODEL QUERIES
  // ===========================================================================
  function automatic bit cacheable(ent_kind_e kind);
    return kind != K_UNC_LD && kind != K_UNC_ST;
  endfunction

  function automatic int find_ent_line(line_addr_t line);
    for (int unsigned index = 0; index < NumEnts; index++) begin
      if (ents[index].used && cacheable(ents[index].kind) && ents[index].line == line) begin
        return index;
      end
    end
    return -1;
  endfunction

  function automatic int find_ent_id(int id);
    for (int unsigned index = 0; index < NumEnts; index++) begin
      if (ents[index].used && ents[index].id == id) return index;
    end
    return -1;
  endfunction

  // An id in use, other than an uncached write already acknowledged: the design may free that
  // MSHR at the acknowledgement, a cycle before unc_st_done_o
  function automatic bit id_busy(int id);
    int ent = find_ent_id(id);
    if (ent < 0) return 1'b0;
    if (ents[ent].kind == K_UNC_ST && ents[ent].write_acked) begin
      ents[ent].used = 1'b0;
      return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic int find_slot_line(line_addr_t line);
    for (int unsigned index = 0; index < NumFbSlots; index++) begin
      if (slots[index].busy && cacheable(slots[index].kind) && slots[index].line == line) begin
        return index;
      end
    end
    return -1;
  endfunction

  function automatic int new_ent();
    for (int unsigned index = 0; index < NumEnts; index++) begin
      if (!ents[index].used) begin
        ents[index] = '{kind: K_LOAD, op: REQ_READ_SHARED, state: MESI_I, default: '0};
        ents[index].used = 1'b1;
        ents[index].id = -1;
        ents[index].made = cycle;
        return index;
      end
    end
    fail("testbench: model entry pool exhausted");
    return 0;
  endfunction

  // The threads in TRACK at the allocation, less those that pulsed from that cycle up to now.
  // The install request shows the bits with the pulse of its own cycle applied.
  function automatic thread_mask_t rs_expect(int unsigned alloc, int unsigned now);
    thread_mask_t bits = track_hist.exists(alloc) ? track_hist[alloc] : '0;
    for (int unsigned when = alloc; when <= now; when++) begin
      if (pulse_hist.exists(when)) bits &= ~pulse_hist[when];
    end
    return bits;
  endfunction

  function automatic thread_mask_t some_marks();
    return thread_mask_t'($urandom_range((1 << NumThreads) - 1, 1));
  endfunction

  // The next free notice id, or the current one if all are live
  function automatic void next_notice_id();
    for (int unsigned step = 1; step <= NtcDepth; step++) begin
      logic [NtcIdW-1:0] id = NtcIdW'(ntc_counter + step);
      if (!ntc_live[id]) begin
        ntc_counter = id;
        return;
      end
    end
  endfunction

  function automatic bit wb_has(line_addr_t line);
    for (int unsigned entry = 0; entry < WbEntries; entry++) begin
      if (wb_valid[entry] && wb_line[entry] == line) return 1'b1;
    end
    return 1'b0;
  endfunction

  // The membership changed so recently that the design may have searched either way
  function automatic bit wb_unsure(line_addr_t line);
    return wb_changed.exists(line) && wb_changed[line] + 2 >= cycle;
  endfunction

  function automatic bit recent(int unsigned last);
    return last + TouchWindow >= cycle;
  endfunction

  function automatic bit load_recent(line_addr_t line);
    return load_touch.exists(line) && recent(load_touch[line]);
  endfunction

  function automatic bit probe_recent(line_addr_t line);
    return probe_touch.exists(line) && recent(probe_touch[line]);
  endfunction

  function automatic bit recently_touched(line_addr_t line);
    return load_recent(line) || probe_recent(line);
  endfunction

  // A line that the cache may hold now: installed from a slot that is not yet free
  function automatic bit line_installed(line_addr_t line);
    int slot = find_slot_line(line);
    return slot >= 0 && slots[slot].inst_done;
  endfunction

  // MSHRs of one class that are surely busy, and those that may just have been freed
  function automatic void occupancy(bit pf_class, output int unsigned sure,
                                    output int unsigned maybe);
    sure  = 0;
    maybe = 0;
    for (int unsigned index = 0; index < NumEnts; index++) begin
      if (ents[index].used && ents[index].pf == pf_class) begin
        if (ents[index].landed || ents[index].write_acked
            || (ents[index].grant && ents[index].inst_done && ents[index].installed)
            || (ents[index].made == cycle && ents[index].kind == K_UNC_ST)) begin
          maybe++;
        end else begin
          sure++;
        end
      end
    end
    for (int unsigned index = 0; index < freed_cycle[pf_class].size(); index++) begin
      if (freed_cycle[pf_class][index] == cycle) maybe++;
    end
    if (!pf_class) begin
      for (int unsigned smb = 0; smb < SmbDepth; smb++) begin
        if (own_wait[smb] && own_may_alloc[smb]) maybe++;
      end
    end
  endfunction

  function automatic void free_ent(int unsigned index);
    freed_cycle[ents[index].pf].push_back(cycle);
    ents[index].used = 1'b0;
  endfunction

  // ===========================================================================
  // LOAD PIPE MISSES
  // ===========================================================================
  // A demand load joins a slot: the slot turns demand from the next cycle, and the install
  // request keeps the kind it had when it was first presented
  function automatic void join_slot(int unsigned slot);
    slots[slot].waiters++;
    if (slots[slot].slot_pf && !slots[slot].inst_done) begin
      slots[slot].slot_pf = 1'b0;
      if (!slots[slot].inst_shown) begin
        slots[slot].prefetch = 1'b0;
      end else if (!slots[slot].inst_seen) begin
        slots[slot].prefetch_free = 1'b1;
      end
      cov_promoted++;
    end
  endfunction

  function automatic void check_go(int unsigned port, miss_req_t missed, miss_rsp_t answer);
    int unsigned sure;
    int unsigned maybe;
    int          ent;
    int          slot;
    bit          ok;
    string       where;

    where = $sformatf("port %0d go on line %h: result %s mshr %0d slot %0d", port, missed.line,
                      result_name(answer.result), int'(answer.mshr), int'(answer.slot));
    if (missed.uncached) where = {where, " (uncached)"};
    if (trace) $display("trace %0d: %s", cycle, where);
    checks++;
    if (answer.result inside {MISS_ALLOC, MISS_MERGE, MISS_FULL, MISS_MERGE_FULL, MISS_WB_WAIT,
                              MISS_FILLING}) begin
      cov_result[answer.result]++;
    end
    occupancy(1'b0, sure, maybe);

    if (missed.uncached) begin
      if (answer.result == MISS_ALLOC && sure < NumDemandMshr) begin
        if (id_busy(int'(answer.mshr))) begin
          fail({where, ", but that MSHR is still busy"});
          return;
        end
        ent = new_ent();
        ents[ent].id = int'(answer.mshr);
        ents[ent].alloc_cycle = cycle;
        ents[ent].kind = K_UNC_LD;
        ents[ent].addr = missed.addr;
        ents[ent].line = missed.line;
        ents[ent].op = REQ_READ_UNCACHED;
        unc_order.push_back(ent);
        cov_unc_ld++;
      end else if (!(answer.result == MISS_FULL && sure + maybe >= NumDemandMshr)) begin
        fail($sformatf("%s, expected %s (%0d demand MSHRs busy, %0d freeing)", where,
                       sure >= NumDemandMshr ? "FULL" : "ALLOC", sure, maybe));
      end
      return;
    end

    // Writeback entry or notice
    if (wb_has(missed.line) || wb_unsure(missed.line)) begin
      if (answer.result == MISS_WB_WAIT) return;
      if (!wb_unsure(missed.line)) begin
        fail({where, ", expected WB_WAIT"});
        return;
      end
    end else if (answer.result == MISS_WB_WAIT) begin
      fail({where, ", but the line has no writeback entry or notice"});
      return;
    end

    ent  = find_ent_line(missed.line);
    slot = find_slot_line(missed.line);
    ok   = 1'b0;

    if (ent >= 0) begin
      if (answer.result == MISS_MERGE) begin
        if (ents[ent].id < 0 && !id_busy(int'(answer.mshr))) ents[ent].id = int'(answer.mshr);
        if (ents[ent].id != int'(answer.mshr)) begin
          fail($sformatf("%s, but the line's MSHR is %0d", where, ents[ent].id));
          return;
        end
        if (ents[ent].waiters >= MergeMax) begin
          fail($sformatf("%s, but the MSHR has %0d waiting loads", where, ents[ent].waiters));
          return;
        end
        ents[ent].waiters++;
        if (ents[ent].kind == K_UPG) cov_upg_merge++;
        if (ents[ent].pf && !ents[ent].promoted) begin
          ents[ent].promoted = 1'b1;
          ents[ent].promote_cycle = cycle;
          cov_promoted++;
        end
        ok = 1'b1;
      end else if (answer.result == MISS_MERGE_FULL) begin
        ok = ents[ent].waiters >= MergeMax;
        if (!ok) begin
          fail($sformatf("%s, but the MSHR has only %0d waiting loads", where,
                         ents[ent].waiters));
          return;
        end
      end else if (answer.result == MISS_FILLING && ents[ent].landed
                   && ents[ent].waiters < MergeMax) begin
        // Slot checked when mshr_done_o names it
        if (ents[ent].pf && !ents[ent].promoted) begin
          ents[ent].promoted = 1'b1;
          ents[ent].promote_cycle = cycle;
          cov_promoted++;
        end
        ents[ent].waiters++;
        filling_id.push_back(ents[ent].id);
        filling_slot.push_back(int'(answer.slot));
        ok = 1'b1;
      end
      if (!ok) begin
        fail($sformatf("%s, expected %s on MSHR %0d", where,
                       ents[ent].waiters >= MergeMax ? "MERGE_FULL" : "MERGE", ents[ent].id));
      end
      return;
    end

    if (slot >= 0) begin
      // Past the install the load waits on the slot uncounted, and its replay hits or misses
      // again
      if (slots[slot].inst_done) begin
        if (answer.result == MISS_FILLING && int'(answer.slot) == slot) begin
          cov_installed_replay++;
          return;
        end
        fail($sformatf("%s, expected FILLING on slot %0d, whose install has ended", where, slot));
        return;
      end
      if (slots[slot].waiters >= MergeMax) begin
        if (answer.result == MISS_MERGE_FULL) begin
          cov_slot_full++;
          return;
        end
        fail($sformatf("%s, expected MERGE_FULL: %0d loads wait on slot %0d", where,
                       slots[slot].waiters, slot));
        return;
      end
      if (answer.result == MISS_FILLING && int'(answer.slot) == slot) begin
        join_slot(slot);
        return;
      end
      if (slots[slot].moved == cycle && answer.result == MISS_MERGE
          && int'(answer.mshr) == slots[slot].id) begin
        join_slot(slot);
        return;
      end
      fail($sformatf("%s, expected FILLING on slot %0d", where, slot));
      return;
    end

    if (answer.result == MISS_ALLOC && sure < NumDemandMshr) begin
      if (id_busy(int'(answer.mshr))) begin
        fail({where, ", but that MSHR is still busy"});
        return;
      end
      ent = new_ent();
      ents[ent].id = int'(answer.mshr);
      ents[ent].alloc_cycle = cycle;
      ents[ent].kind = K_LOAD;
      ents[ent].line = missed.line;
      ents[ent].op = REQ_READ_SHARED;
      ents[ent].waiters = 1;
      return;
    end
    if (answer.result == MISS_FULL && sure + maybe >= NumDemandMshr) return;
    fail($sformatf("%s, expected %s (%0d demand MSHRs busy, %0d freeing)", where,
                   sure >= NumDemandMshr ? "FULL" : "ALLOC", sure, maybe));
  endfunction

  // ===========================================================================
  // PROBES
  // ===========================================================================
  function automatic void take_probe(probe_rsp_t probe);
    int unsigned sure;
    int unsigned maybe;
    int          ent;
    int unsigned smb;

    if (probe.kind == PROBE_PF) begin
      occupancy(1'b1, sure, maybe);
      if (probe.present || find_ent_line(probe.line) >= 0 || find_slot_line(probe.line) >= 0
          || wb_has(probe.line)) begin
        if (trace) begin
          $display("trace %0d: prefetch dropped: present %b mshr %0d slot %0d writeback %b", cycle,
                   probe.present, find_ent_line(probe.line), find_slot_line(probe.line),
                   wb_has(probe.line));
        end
        cov_pf_dropped_line++;
        return;
      end
      if (sure >= NumPfMshr) begin
        cov_pf_dropped_full++;
        return;
      end
      if (sure + maybe >= NumPfMshr) begin
        fail("testbench: prefetch probe while a prefetch MSHR may be freeing");
        return;
      end
      ent = new_ent();
      ents[ent].alloc_cycle = cycle + 1;  // from the registered probe
      ents[ent].kind = K_PF;
      ents[ent].pf = 1'b1;
      ents[ent].line = probe.line;
      ents[ent].op = REQ_READ_SHARED;
      cov_pf_alloc++;
      return;
    end

    smb = int'(probe.smb);
    if (own_wait[smb]) fail($sformatf("testbench: probe with smb %0d still waiting", smb));
    occupancy(1'b0, sure, maybe);
    own_wait[smb]    = 1'b1;
    own_line[smb]    = probe.line;
    own_present[smb] = probe.present;
    own_mesi[smb]    = probe.mesi;
    own_cycle[smb]   = cycle;
    if (probe.present && probe.mesi inside {MESI_E, MESI_M}) begin
      own_may_retry[smb] = 1'b0;
      own_may_alloc[smb] = 1'b0;
    end else if (wb_has(probe.line)) begin
      own_may_retry[smb] = 1'b1;
      own_may_alloc[smb] = wb_unsure(probe.line);
    end else begin
      own_may_retry[smb] = sure + maybe >= NumDemandMshr;
      own_may_alloc[smb] = sure < NumDemandMshr;
    end
  endfunction

  function automatic void make_own_ent(int unsigned smb, int id);
    int ent = new_ent();
    ents[ent].id   = id;
    ents[ent].line = own_line[smb];
    ents[ent].alloc_cycle = own_cycle[smb] + 1;
    if (own_present[smb] && own_mesi[smb] == MESI_S) begin
      ents[ent].kind = K_UPG;
      ents[ent].op   = REQ_UPGRADE;
    end else begin
      ents[ent].kind = K_OWN;
      ents[ent].op   = REQ_READ_UNIQUE;
    end
  endfunction

  function automatic void take_own_rsp(own_rsp_t answer);
    int unsigned smb = int'(answer.smb);
    string       where;
    where = $sformatf("own_rsp_o smb %0d result %0d mshr %0d", smb, answer.result, int'(answer.mshr));
    checks++;
    if (!own_wait[smb]) begin
      fail({where, ", but no probe of that entry waits"});
      return;
    end
    own_wait[smb] = 1'b0;
    case (answer.result)
      OWN_HELD: begin
        cov_own_held++;
        if (!(own_present[smb] && own_mesi[smb] inside {MESI_E, MESI_M})) begin
          fail({where, ", but the line was not held in E or M"});
        end
      end
      OWN_RETRY: begin
        cov_own_retry++;
        if (!own_may_retry[smb]) fail({where, ", but an MSHR was free and the line clear"});
      end
      OWN_MSHR: begin
        int ent = find_ent_line(own_line[smb]);
        if (!own_may_alloc[smb]) begin
          fail({where, ", expected no MSHR"});
        end else if (ent >= 0) begin
          // Its REQ came first and named the id
          if (ents[ent].id != int'(answer.mshr)) begin
            fail($sformatf("%s, but its REQ used id %0d", where, ents[ent].id));
          end
        end else if (id_busy(int'(answer.mshr))) begin
          fail({where, ", but that MSHR is still busy"});
        end else begin
          make_own_ent(smb, int'(answer.mshr));
        end
      end
      default: fail({where, ", unknown result"});
    endcase
  endfunction

  // ===========================================================================
  // FABRIC
  // ===========================================================================
  function automatic void schedule_answer(int unsigned ent, bit data, rsp_op_e rsp_op,
                                          int unsigned beats);
    for (int unsigned index = 0; index < NumEnts; index++) begin
      if (!l2q[index].used) begin
        l2q[index] = '{used: 1'b1, ent: ent, id: ents[ent].id, data: data, rsp_op: rsp_op,
                       ready: cycle + $urandom_range(lat_max, lat_min), beats: beats, sent: 0,
                       reverse: chance(25), started: 1'b0};
        ents[ent].scheduled = 1'b1;
        return;
      end
    end
    fail("testbench: L2 answer pool exhausted");
  endfunction

  // The L2 model decides the answer of a read when it takes the REQ
  function automatic void answer_read(int unsigned ent);
    ents[ent].poison = 1'b0;
    ents[ent].data0  = random_beat();
    ents[ent].data1  = random_beat();
    ents[ent].split  = 1'b0;
    ents[ent].marks_first  = chance(mark_rate) ? some_marks() : '0;
    ents[ent].marks_second = ents[ent].marks_first;
    if (chance(split_rate)) ents[ent].marks_second ^= some_marks();
    // The L2 sends none on an uncached answer, and the design must ignore any that come
    if (ents[ent].op == REQ_READ_UNCACHED) ents[ent].marks_first = thread_mask_t'($urandom);
    case (ents[ent].op)
      REQ_READ_SHARED: ents[ent].state = chance(50) ? MESI_S : MESI_E;
      REQ_READ_UNIQUE: ents[ent].state = chance(50) ? MESI_E : MESI_M;
      REQ_UPGRADE:     ents[ent].state = MESI_M;
      default: begin
        ents[ent].state = MESI_S;
        ents[ent].data1 = ents[ent].data0;
      end
    endcase
    if (ents[ent].op == REQ_UPGRADE && chance(grant_rate)) begin
      schedule_answer(ent, 1'b0, RSP_GRANT, 0);
    end else begin
      if (ents[ent].op == REQ_UPGRADE) cov_upg_data++;
      ents[ent].beats_left = ents[ent].op == REQ_READ_UNCACHED ? 1 : 2;
      schedule_answer(ent, 1'b1, RSP_GRANT, ents[ent].beats_left);
    end
  endfunction

  function automatic void take_req(fab_req_t message);
    line_addr_t line;
    int         ent;
    string      where;

    line  = message.addr[PaW-1:OffW];
    where = $sformatf("REQ op %0d id %0d addr %h", message.op, int'(message.id), message.addr);
    if (trace) $display("trace %0d: %s", cycle, where);
    checks++;

    if (message.op inside {REQ_READ_UNCACHED, REQ_WRITE_UNCACHED}) begin
      if (unc_order.size() == 0) begin
        fail({where, ", but no uncached access is waiting"});
        return;
      end
      ent = unc_order.pop_front();
      if (message.op != ents[ent].op) begin
        fail($sformatf("%s, but the oldest uncached access is op %0d at %h", where,
                       ents[ent].op, ents[ent].addr));
        return;
      end
      if (message.addr != {ents[ent].addr[PaW-1:3], 3'b000}) begin
        fail($sformatf("%s, expected address %h (accesses out of order?)", where,
                       {ents[ent].addr[PaW-1:3], 3'b000}));
      end
      if (message.op == REQ_WRITE_UNCACHED && message.be != ents[ent].be) begin
        fail($sformatf("%s, byte enables %h, expected %h", where, message.be, ents[ent].be));
      end
      if (ents[ent].id >= 0 && ents[ent].id != int'(message.id)) begin
        fail($sformatf("%s, but the load was given MSHR %0d", where, ents[ent].id));
      end else if (ents[ent].id < 0) begin
        if (id_busy(int'(message.id))) fail({where, ", but that id is still busy"});
        ents[ent].id = int'(message.id);
      end
      ents[ent].req_seen = 1'b1;
      if (message.op == REQ_READ_UNCACHED) begin
        answer_read(ent);
      end else if (ents[ent].wdat_seen) begin
        schedule_answer(ent, 1'b0, RSP_WRITE_ACK, 0);
      end
      return;
    end

    if (!(message.op inside {REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_UPGRADE})) begin
      fail({where, ", an opcode this unit never sends"});
      return;
    end
    if (message.addr[OffW-1:0] != 0) fail({where, ", address not line aligned"});
    if (message.keep_sharer) fail({where, ", keep_sharer set on a read"});

    ent = find_ent_line(line);
    if (ent < 0) begin
      // An ownership probe whose own_rsp_o has not come yet
      for (int unsigned smb = 0; smb < SmbDepth; smb++) begin
        if (own_wait[smb] && own_line[smb] == line && own_may_alloc[smb]) begin
          if (id_busy(int'(message.id))) fail({where, ", but that id is still busy"});
          make_own_ent(smb, int'(message.id));
          ent = find_ent_line(line);
          break;
        end
      end
    end
    if (ent < 0) begin
      fail({where, ", but no MSHR for that line was expected"});
      return;
    end
    if (ents[ent].req_seen) begin
      fail($sformatf("%s, a second REQ for MSHR %0d", where, ents[ent].id));
      return;
    end
    if (wb_has(line) && !wb_unsure(line)) begin
      fail({where, ", while the line has a writeback entry or an unacknowledged notice"});
    end
    if (line_reqs.exists(line) && line_reqs[line] > (ents[ent].reissue ? 1 : 0)) begin
      fail({where, ", while another request for the line is outstanding"});
    end
    if (message.op != ents[ent].op) begin
      fail($sformatf("%s, expected op %0d", where, ents[ent].op));
    end
    if (ents[ent].id < 0) begin
      if (id_busy(int'(message.id))) fail({where, ", but that id is still busy"});
      ents[ent].id = int'(message.id);
    end else if (ents[ent].id != int'(message.id)) begin
      fail($sformatf("%s, but the MSHR is %0d", where, ents[ent].id));
    end
    if (ents[ent].pf && int'(message.id) < NumMshr) begin
      int unsigned pf_busy = 0;
      for (int unsigned index = 0; index < NumEnts; index++) begin
        if (ents[index].used && ents[index].pf && ents[index].req_seen) pf_busy++;
      end
      if (pf_busy >= NumPfMshr) fail({where, ", a ninth prefetch in flight"});
    end
    if (int'(message.id) >= NumMshr) fail({where, ", id outside the MSHR range"});
    ents[ent].req_seen = 1'b1;
    line_reqs[line] = line_reqs.exists(line) ? line_reqs[line] + 1 : 1;
    answer_read(ent);
  endfunction

  function automatic void take_wdat(fab_wdat_t beat);
    string where;
    int    ent;
    where = $sformatf("WDAT id %0d beat %0d", beat.id, beat.beat);
    checks++;
    ent = find_ent_id(int'(beat.id));
    if (beat.snoop) begin
      fail({where, ", snoop data from this unit"});
      return;
    end
    if (ent < 0 || ents[ent].kind != K_UNC_ST || !ents[ent].req_seen || ents[ent].wdat_seen) begin
      fail({where, ", but no uncached write with that id awaits its data"});
      return;
    end
    ents[ent].wdat_seen = 1'b1;
    if (beat.beat != ents[ent].addr[5]) fail($sformatf("%s, expected beat %0d", where,
                                                         ents[ent].addr[5]));
    if (beat.poison) fail({where, ", poison set"});
    for (int unsigned byte_index = 0; byte_index < 8; byte_index++) begin
      if (ents[ent].be[byte_index]
          && beat.data[ents[ent].addr[4:3]*WordW+byte_index*8+:8]
             !== ents[ent].st_data[byte_index*8+:8]) begin
        fail($sformatf("%s, byte %0d of word %0d is %h, expected %h", where, byte_index,
                       ents[ent].addr[4:3], beat.data[ents[ent].addr[4:3]*WordW+byte_index*8+:8],
                       ents[ent].st_data[byte_index*8+:8]));
      end
    end
    schedule_answer(ent, 1'b0, RSP_WRITE_ACK, 0);
  endfunction

  // ===========================================================================
  // FILL BUFFER AND INSTALLS
  // ===========================================================================
  function automatic void take_mshr_done(mshr_done_t done);
    int    ent;
    int    slot;
    string where;
    where = $sformatf("mshr_done_o mshr %0d slot %0d", int'(done.mshr), int'(done.slot));
    if (trace) $display("trace %0d: %s", cycle, where);
    checks++;
    ent  = find_ent_id(int'(done.mshr));
    slot = int'(done.slot);
    if (ent < 0 || !ents[ent].landed) begin
      fail({where, ", but that MSHR has no complete answer"});
      return;
    end
    if (ents[ent].kind == K_UNC_ST || (ents[ent].kind == K_UPG && ents[ent].grant)) begin
      fail({where, ", for an access answered without data"});
      return;
    end
    if (slots[slot].busy) begin
      fail($sformatf("%s, but the slot still holds line %h", where, slots[slot].line));
      return;
    end
    slots[slot] = '{kind: K_LOAD, state: MESI_I, default: '0};
    slots[slot].busy     = 1'b1;
    slots[slot].id       = ents[ent].id;
    slots[slot].kind     = ents[ent].kind;
    slots[slot].prefetch = ents[ent].pf && !ents[ent].promoted;
    slots[slot].slot_pf  = slots[slot].prefetch;
    slots[slot].line     = ents[ent].line;
    slots[slot].addr     = ents[ent].addr;
    slots[slot].state    = ents[ent].state;
    slots[slot].poison   = ents[ent].poison;
    slots[slot].data0    = ents[ent].data0;
    slots[slot].data1    = ents[ent].data1;
    slots[slot].moved    = cycle;
    slots[slot].waiters  = ents[ent].waiters;
    slots[slot].alloc_cycle = ents[ent].alloc_cycle;
    slots[slot].marks    = (!cacheable(ents[ent].kind) || ents[ent].split) ? '0
                                                                           : ents[ent].marks_first;
    if (ents[ent].kind == K_UPG) slots[slot].kind = K_OWN;

    // A merge in the cycle of the last beat may miss the hand-off of the kind
    if (ents[ent].pf && ents[ent].promoted && ents[ent].promote_cycle >= ents[ent].landed_cycle) begin
      slots[slot].prefetch_free = 1'b1;
      slots[slot].slot_pf_free  = 1'b1;
    end
    free_ent(ent);
    cov_fills++;

    for (int index = filling_id.size() - 1; index >= 0; index--) begin
      if (filling_id[index] == int'(done.mshr)) begin
        if (filling_slot[index] != slot) begin
          fail($sformatf("%s, but a load was told FILLING on slot %0d", where,
                         filling_slot[index]));
        end
        filling_id.delete(index);
        filling_slot.delete(index);
      end
    end
  endfunction

  function automatic bit take_inst_req(inst_req_t request);
    string where;
    where = $sformatf("inst_req_o kind %0d slot %0d mshr %0d line %h", request.kind,
                      int'(request.slot), int'(request.mshr), request.line);
    checks++;
    if (request.kind == INST_FILL) begin
      int slot = int'(request.slot);
      if (!slots[slot].busy || slots[slot].inst_seen || !cacheable(slots[slot].kind)) begin
        fail({where, ", but the slot holds no line waiting to install"});
        return 1'b0;
      end
      slots[slot].inst_seen = 1'b1;
      if (request.line != slots[slot].line) fail($sformatf("%s, expected line %h", where,
                                                           slots[slot].line));
      if (request.state != slots[slot].state) fail($sformatf("%s, state %0d, expected %0d",
                                                             where, request.state,
                                                             slots[slot].state));
      if (request.poison != slots[slot].poison) fail($sformatf("%s, poison %b, expected %b",
                                                               where, request.poison,
                                                               slots[slot].poison));
      if (request.prefetch != slots[slot].prefetch && !slots[slot].prefetch_free) begin
        fail($sformatf("%s, prefetch %b, expected %b", where, request.prefetch,
                       slots[slot].prefetch));
      end
      begin
        thread_mask_t rs_bit = rs_expect(slots[slot].alloc_cycle, cycle);
        if (request.marks !== slots[slot].marks) begin
          fail($sformatf("%s, marks %b, expected %b", where, request.marks, slots[slot].marks));
        end
        if (request.rs_bit !== rs_bit) begin
          fail($sformatf("%s, rs_bit %b, expected %b (TRACK %b at allocation in cycle %0d)",
                         where, request.rs_bit, rs_bit, track_hist[slots[slot].alloc_cycle],
                         slots[slot].alloc_cycle));
        end
        if (request.marks != '0) cov_marked_install++;
        if (rs_bit != '0) cov_rs_set++;
        if (rs_bit != track_hist[slots[slot].alloc_cycle]) cov_rs_cleared++;
      end
    end else if (request.kind == INST_UPGRADE) begin
      int ent = find_ent_id(int'(request.mshr));
      if (ent < 0 || ents[ent].kind != K_UPG || !ents[ent].grant || ents[ent].inst_seen) begin
        fail({where, ", but that MSHR holds no granted Upgrade"});
        return 1'b0;
      end
      ents[ent].inst_seen = 1'b1;
      if (request.line != ents[ent].line) fail($sformatf("%s, expected line %h", where,
                                                         ents[ent].line));
      if (request.state != MESI_M) fail({where, ", state not M"});
      if (request.prefetch) fail({where, ", prefetch set"});
      if (request.marks !== '0 || request.rs_bit !== '0) begin
        fail($sformatf("%s, marks %b rs_bit %b on a dataless grant", where, request.marks,
                       request.rs_bit));
      end
    end else begin
      fail({where, ", unexpected kind"});
      return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic void take_slot_ready(int unsigned slot);
    string where;
    where = $sformatf("slot_ready_o slot %0d", slot);
    checks++;
    if (!slots[slot].busy || slots[slot].ready_seen || slots[slot].ack_seen) begin
      fail({where, ", but the slot has nothing to announce"});
      return;
    end
    if (cacheable(slots[slot].kind) && !slots[slot].inst_done) begin
      fail({where, ", before the line's inst_done"});
      return;
    end
    slots[slot].ready_seen = 1'b1;
  endfunction

  function automatic void take_srsp(fab_srsp_t message);
    string where;
    int    slot;
    where = $sformatf("SRSP fill ack line %h installed %b keep %b victim %b %h id %0d",
                      message.line, message.installed, message.keep_sharer,
                      message.victim_valid, message.victim, message.notice_id);
    checks++;
    if (message.op != SRSP_FILL_ACK) begin
      fail({where, ", not a fill acknowledgement"});
      return;
    end

    // A dataless Upgrade
    for (int unsigned index = 0; index < NumEnts; index++) begin
      if (ents[index].used && ents[index].kind == K_UPG && ents[index].line == message.line
          && ents[index].inst_done && !ents[index].ack_seen) begin
        ents[index].ack_seen = 1'b1;
        if (message.installed != ents[index].installed) fail({where, ", installed differs"});
        if (message.keep_sharer != !ents[index].installed) begin
          fail($sformatf("%s, expected keep_sharer %b for an Upgrade", where,
                         !ents[index].installed));
        end
        if (message.victim_valid) fail({where, ", victim notice on an Upgrade"});
        if (message.victim_marks !== '0) fail({where, ", victim marks on an Upgrade"});
        if (line_reqs.exists(message.line) && line_reqs[message.line] > 0) begin
          line_reqs[message.line]--;
        end
        // Loads that merged after the install need the line, which is read again
        if (ents[index].installed && ents[index].waiters > 0) begin
          ents[index].kind      = K_LOAD;
          ents[index].op        = REQ_READ_SHARED;
          ents[index].reissue   = 1'b1;
          ents[index].req_seen  = 1'b0;
          ents[index].grant     = 1'b0;
          ents[index].inst_seen = 1'b0;
          ents[index].inst_done = 1'b0;
          ents[index].installed = 1'b0;
          ents[index].ack_seen  = 1'b0;
          ents[index].scheduled = 1'b0;
          ents[index].made      = cycle;
          cov_upg_reread++;
        end else if (ents[index].installed) begin
          free_ent(index);
        end
        return;
      end
    end
    slot = -1;
    for (int unsigned index = 0; index < NumFbSlots; index++) begin
      if (slots[index].busy && cacheable(slots[index].kind) && slots[index].line == message.line
          && !slots[index].ack_seen) begin
        slot = index;
      end
    end

    if (slot >= 0) begin
      if (!slots[slot].inst_done) begin
        fail({where, ", before the install finished"});
      end else if (slots[slot].ready_seen && !slots[slot].done_given) begin
        fail({where, ", before slot_done"});
      end else if (!slots[slot].ready_seen && (slots[slot].installed || slots[slot].waiters > 0)) begin
        fail({where, ", before slot_ready and slot_done"});
      end
      if (message.installed != slots[slot].installed) fail({where, ", installed differs"});
      if (message.keep_sharer != slots[slot].keep_sharer) fail({where, ", keep_sharer differs"});
      if (message.victim_valid != slots[slot].victim_valid) begin
        fail($sformatf("%s, expected victim_valid %b", where, slots[slot].victim_valid));
      end else if (message.victim_valid && (message.victim != slots[slot].victim
                                            || message.notice_id != slots[slot].notice_id)) begin
        fail($sformatf("%s, expected victim %h notice %0d", where, slots[slot].victim,
                       slots[slot].notice_id));
      end
      begin
        thread_mask_t marks = slots[slot].victim_valid ? slots[slot].victim_marks : '0;
        if (message.victim_marks !== marks) begin
          fail($sformatf("%s, victim_marks %b, expected %b", where, message.victim_marks, marks));
        end
        if (marks != '0) marked_ev_due.push_back(cycle);
      end
      // The slot may take a new line from the next cycle
      slots[slot].ack_seen = 1'b1;
      slots[slot].busy = 1'b0;
      frees_due.push_back(cycle);
      if (slots[slot].victim_valid) begin
        for (int unsigned entry = 0; entry < WbEntries; entry++) begin
          if (wb_valid[entry] && wb_notice[entry] && wb_line[entry] == slots[slot].victim
              && wb_remove[entry] == 0) begin
            wb_remove[entry] = cycle + $urandom_range(30, 3);
          end
        end
      end
      if (line_reqs.exists(message.line) && line_reqs[message.line] > 0) line_reqs[message.line]--;
      return;
    end

    fail({where, ", but no fill of that line is waiting for its acknowledgement"});
  endfunction

  function automatic void take_slot_free();
    checks++;
    if (frees_due.size() == 0) begin
      fail("slot_free_o with no fill buffer slot released");
      return;
    end
    void'(frees_due.pop_front());
    credits++;
  endfunction

  function automatic void take_unc_done();
    int unsigned ent;
    checks++;
    if (unc_acks.size() == 0) begin
      fail("unc_st_done_o with no uncached write acknowledged");
      return;
    end
    ent = unc_acks.pop_front();
    void'(unc_ack_cycle.pop_front());
    if (ents[ent].used && ents[ent].kind == K_UNC_ST && ents[ent].write_acked) free_ent(ent);
  endfunction

  // ===========================================================================
  // PLANNED INPUTS
  // ===========================================================================
  miss_req_t  [NumLdPorts-1:0] plan_miss_req;
  logic       [NumLdPorts-1:0] plan_go;
  fb_rd_req_t [NumLdPorts-1:0] plan_fb_rd;
  slot_ev_t                    plan_slot_done;
  logic                        plan_unc_st_valid;
  st_req_t                     plan_unc_st;
  logic                        plan_inst_ready;
  inst_done_t                  plan_inst_done;
  fb_rd_req_t                  plan_inst_rd;
  bit                          plan_inst_rd_check;
  probe_rsp_t                  plan_probe;
  evict_t                      plan_evict;
  line_query_t                 plan_evict_next;
  logic                        plan_req_ready;
  logic                        plan_wdat_ready;
  logic                        plan_srsp_ready;
  logic                        plan_rdat_valid;
  fab_rdat_t                   plan_rdat;
  int                          plan_rdat_q;
  logic                        plan_rsp_valid;
  fab_rsp_t                    plan_rsp;
  int                          plan_rsp_q;
  txn_state_t [NumThreads-1:0] plan_txn_state;
  thread_mask_t                plan_rs_track;

  // Requests of the last cycle, taken by a go in this one
  miss_req_t  [NumLdPorts-1:0] prev_miss_req;
  fb_rd_req_t [NumLdPorts-1:0] prev_fb_rd;
  int                          prev_fb_slot[NumLdPorts];

  // M pipe agent
  bit          m_busy;
  bit          m_upgrade;
  int unsigned m_target;  // slot or entry
  int unsigned m_step;
  int unsigned m_done_step;
  bit          m_evict;
  bit          m_victim_found;  // chosen a cycle ahead of the eviction, as M2 announces it
  line_addr_t  m_victim;
  bit          m_victim_upgrade;
  bit          m_decline;
  bit          m_pf_req;  // prefetch flag of the install request taken

  // Load tracking table agent: slot_done pulses waiting to go out
  int unsigned ltt_slot[$];
  int unsigned ltt_when[$];

  // ===========================================================================
  // ONE CYCLE
  // ===========================================================================
  // Inputs of this cycle land in the model first, then the outputs are taken
  task automatic observe();
    // Slot kinds as the model saw them up to the last cycle
    for (int unsigned slot = 0; slot < NumFbSlots; slot++) begin
      if (slots[slot].busy && cacheable(slots[slot].kind) && slots[slot].moved < cycle
          && !slots[slot].inst_done && !slots[slot].slot_pf_free) begin
        checks++;
        if (slot_prefetch[slot] !== slots[slot].slot_pf) begin
          fail($sformatf("slot_prefetch_o[%0d] is %b, expected %b (line %h)", slot,
                         slot_prefetch[slot], slots[slot].slot_pf, slots[slot].line));
          slots[slot].slot_pf_free = 1'b1;
        end
      end
    end

    // RDAT beat
    if (trace && rdat_valid) begin
      $display("trace %0d: RDAT id %0d beat %0d", cycle, rdat.id, rdat.beat);
    end
    if (trace && rsp_valid) $display("trace %0d: RSP op %0d id %0d", cycle, rsp.op, rsp.id);
    if (trace && slot_ready.valid) $display("trace %0d: slot_ready %0d", cycle, int'(slot_ready.slot));
    if (trace && slot_done.valid) $display("trace %0d: slot_done %0d", cycle, int'(slot_done.slot));
    if (trace && inst_done.valid) begin
      $display("trace %0d: inst_done kind %0d slot %0d mshr %0d installed %b", cycle,
               inst_done.kind, int'(inst_done.slot), int'(inst_done.mshr), inst_done.installed);
    end
    if (trace && srsp_valid && srsp_ready) $display("trace %0d: SRSP line %h", cycle, srsp.line);
    if (trace && probe_rsp.valid) begin
      $display("trace %0d: probe kind %0d line %h smb %0d present %b mesi %0d", cycle,
               probe_rsp.kind, probe_rsp.line, probe_rsp.smb, probe_rsp.present, probe_rsp.mesi);
    end
    if (trace && own_rsp.valid) begin
      $display("trace %0d: own_rsp smb %0d result %0d mshr %0d", cycle, own_rsp.smb,
               own_rsp.result, own_rsp.mshr);
    end
    if (trace && slot_free) $display("trace %0d: slot_free", cycle);
    if (trace && inst_req.valid && inst_ready) begin
      $display("trace %0d: inst_req kind %0d slot %0d mshr %0d", cycle, inst_req.kind,
               int'(inst_req.slot), int'(inst_req.mshr));
    end
    if (rdat_valid) begin
      int unsigned queue_index = plan_rdat_q;
      int unsigned ent = l2q[queue_index].ent;
      if (rdat.poison) poison_cycle = cycle;
      l2q[queue_index].sent++;
      ents[ent].beats_left--;
      if (ents[ent].beats_left == 0) begin
        ents[ent].landed = 1'b1;
        ents[ent].landed_cycle = cycle;
        l2q[queue_index].used = 1'b0;
        if (ents[ent].op != REQ_READ_UNCACHED && ents[ent].marks_first != ents[ent].marks_second) begin
          ents[ent].split = 1'b1;
          split_err_cycle.push_back(cycle);
          split_err_id.push_back(ents[ent].id);
          split_ev_due.push_back(cycle);
          cov_split++;
        end
      end
    end

    // RSP
    if (rsp_valid) begin
      int unsigned queue_index = plan_rsp_q;
      int unsigned ent = l2q[queue_index].ent;
      l2q[queue_index].used = 1'b0;
      if (rsp.op == RSP_GRANT) begin
        ents[ent].grant = 1'b1;
        ents[ent].grant_cycle = cycle;
        cov_upg_grant++;
      end else begin
        ents[ent].write_acked = 1'b1;
        unc_acks.push_back(ent);
        unc_ack_cycle.push_back(cycle);
      end
    end

    // Eviction and install completion from the M pipe
    if (trace && evict.valid) begin
      $display("trace %0d: evict line %h mesi %0d r %b slot %0d", cycle, evict.line,
               evict.state.mesi, evict.state.r, int'(evict.slot));
    end
    if (evict.valid) begin
      int unsigned slot = int'(evict.slot);
      bit          upgrade = 1'b0;
      bit          landed = 1'b0;  // its data is in, so the design may have freed it
      for (int unsigned index = 0; index < NumEnts; index++) begin
        if (ents[index].used && ents[index].kind == K_UPG && ents[index].op == REQ_UPGRADE
            && ents[index].line == evict.line) begin
          upgrade = 1'b1;
          landed = ents[index].landed;
          ents[index].s_lost = 1'b1;
        end
      end
      checks++;
      if (evict_upgrade !== upgrade && !landed) begin
        fail($sformatf("evict_upgrade_o is %b for victim %h, expected %b", evict_upgrade,
                       evict.line, upgrade));
      end
      if (upgrade) cov_evict_upgrade++;
      // A marked clean victim gets a notice with its marks, unless an Upgrade of its line is
      // in flight
      if (evict.state.mesi != MESI_M && (!(|evict.state.r) || (|evict.marks)) && !upgrade) begin
        slots[slot].victim_valid = 1'b1;
        slots[slot].victim       = evict.line;
        slots[slot].notice_id    = ntc_next_id;
        slots[slot].victim_marks = evict.marks;
        if (!ntc_live[ntc_next_id] || ntc_held[ntc_next_id] != evict.marks) begin
          fail("testbench: notice id not reserved for the eviction");
        end
        next_notice_id();
        cov_notice++;
        if (evict.marks != '0) cov_marked_notice++;
      end
      if (upgrade && evict.marks != '0) cov_marked_upgrade_victim++;
    end
    // An Upgrade installed as M is reported the next cycle, while its MSHR is still live
    checks++;
    if (own_done.valid !== own_done_due.valid
        || (own_done.valid && (own_done.mshr !== own_done_due.mshr || !own_live[own_done.mshr]))) begin
      fail($sformatf("own_done_o valid %b mshr %0d, expected valid %b mshr %0d", own_done.valid,
                     int'(own_done.mshr), own_done_due.valid, int'(own_done_due.mshr)));
    end
    own_done_due.valid = inst_done.valid && inst_done.kind == INST_UPGRADE && inst_done.installed;
    own_done_due.mshr  = inst_done.mshr;
    if (inst_done.valid) begin
      if (inst_done.kind == INST_FILL) begin
        int unsigned slot = int'(inst_done.slot);
        slots[slot].inst_done       = 1'b1;
        slots[slot].inst_done_cycle = cycle;
        slots[slot].installed       = inst_done.installed;
        slots[slot].keep_sharer     = inst_done.keep_sharer;
      end else begin
        int ent = find_ent_id(int'(inst_done.mshr));
        if (ent < 0) ent = NumEnts - 1;
        ents[ent].inst_done = 1'b1;
        ents[ent].installed = inst_done.installed;
        if (!inst_done.installed) begin
          // Lost Upgrade: the same id goes out again as ReadUnique
          ents[ent].reissue   = 1'b1;
          ents[ent].req_seen  = 1'b0;
          ents[ent].op        = REQ_READ_UNIQUE;
          ents[ent].grant     = 1'b0;
          ents[ent].inst_seen = 1'b0;
          ents[ent].scheduled = 1'b0;
          ents[ent].made      = cycle;
          cov_upg_lost++;
        end
      end
    end
    if (slot_done.valid) begin
      int unsigned slot = int'(slot_done.slot);
      slots[slot].done_given = 1'b1;
      slots[slot].done_cycle = cycle;
      if (!cacheable(slots[slot].kind)) begin
        slots[slot].ack_seen = 1'b1;
        slots[slot].busy = 1'b0;
        frees_due.push_back(cycle);
      end
    end

    // MSHR to slot
    if (mshr_done.valid) take_mshr_done(mshr_done);
    if (inst_req.valid && inst_req.kind == INST_FILL && int'(inst_req.slot) < NumFbSlots) begin
      slots[int'(inst_req.slot)].inst_shown = 1'b1;
    end

    if (unc_st_done) take_unc_done();

    // Misses
    for (int unsigned port = 0; port < NumLdPorts; port++) begin
      if (lp_miss_go[port]) check_go(port, prev_miss_req[port], lp_miss_rsp[port]);
    end

    // Probes
    if (probe_rsp.valid) take_probe(probe_rsp);
    if (own_rsp.valid) take_own_rsp(own_rsp);

    // Fabric out
    if (req_valid && req_ready) take_req(req);
    if (wdat_valid && wdat_ready) take_wdat(wdat);

    // Install requests, readiness, acknowledgements
    if (inst_req.valid) begin
      if (inst_req.kind == INST_FILL && int'(inst_req.slot) < NumFbSlots
          && slots[int'(inst_req.slot)].busy && !cacheable(slots[int'(inst_req.slot)].kind)) begin
        fail($sformatf("inst_req_o for slot %0d, which holds an uncached read", int'(inst_req.slot)));
      end
      if (inst_ready && take_inst_req(inst_req)) begin
        m_busy      = 1'b1;
        m_upgrade   = inst_req.kind == INST_UPGRADE;
        m_target    = m_upgrade ? find_ent_id(int'(inst_req.mshr)) : int'(inst_req.slot);
        m_step      = 0;
        m_done_step = m_upgrade ? $urandom_range(5, 1) : 6 + $urandom_range(3, 0);
        m_pf_req    = !m_upgrade && inst_req.prefetch;
        m_decline   = 1'b0;
        m_evict     = 1'b0;
        m_victim_found = 1'b0;
      end
    end
    if (slot_ready.valid) begin
      take_slot_ready(int'(slot_ready.slot));
      if (slots[int'(slot_ready.slot)].busy) begin
        ltt_slot.push_back(int'(slot_ready.slot));
        ltt_when.push_back(cycle + $urandom_range(slot_done_max, 1));
      end
    end
    if (srsp_valid && srsp_ready) take_srsp(srsp);
    if (slot_free) take_slot_free();

    // Uncached stores
    if (unc_st_valid && unc_st_ready) begin
      int unsigned sure;
      int unsigned maybe;
      int          ent;
      plan_unc_st_valid = 1'b0;
      occupancy(1'b0, sure, maybe);
      if (sure >= NumDemandMshr) begin
        fail($sformatf("uncached store taken with %0d demand MSHRs busy", sure));
      end
      ent = new_ent();
      ents[ent].alloc_cycle = cycle;
      ents[ent].kind    = K_UNC_ST;
      ents[ent].addr    = unc_st.addr;
      ents[ent].line    = unc_st.addr[PaW-1:OffW];
      ents[ent].be      = unc_st.be;
      ents[ent].st_data = unc_st.data;
      ents[ent].op      = REQ_WRITE_UNCACHED;
      unc_order.push_back(ent);
      cov_unc_st++;
    end

    // Fill buffer reads
    for (int unsigned port = 0; port < NumLdPorts; port++) begin
      if (prev_fb_rd[port].valid) begin
        int unsigned    slot = prev_fb_slot[port];
        logic [BeatW-1:0] beat = prev_fb_rd[port].half ? slots[slot].data1 : slots[slot].data0;
        checks++;
        cov_word_checks++;
        if (fb_rd_rsp[port].data !== beat[prev_fb_rd[port].word*WordW+:WordW]
            || fb_rd_rsp[port].poison !== slots[slot].poison) begin
          fail($sformatf("fb_rd_rsp_o[%0d] slot %0d: data %h poison %b, expected %h %b", port,
                         slot, fb_rd_rsp[port].data, fb_rd_rsp[port].poison,
                         beat[prev_fb_rd[port].word*WordW+:WordW], slots[slot].poison));
        end
      end
    end
    if (plan_inst_rd_check) begin
      logic [BeatW-1:0] beat;
      beat = inst_rd.half ? slots[inst_rd.slot].data1 : slots[inst_rd.slot].data0;
      checks++;
      cov_row_checks++;
      if (inst_rd_data !== beat) begin
        fail($sformatf("inst_rd_data_o slot %0d half %0d differs from the fill data",
                       inst_rd.slot, inst_rd.half));
      end
    end

    // Errors: a split answer is reported with its id, anything else only for poison
    if (err.valid) begin
      if (err.cause == ERR_FAB_MARK_SPLIT) begin
        if (split_err_id.size() == 0 || err.addr != PaW'(split_err_id[0]) || err.thread != 0) begin
          fail($sformatf("err_o split marks with addr %h thread %0d, expected %s", err.addr,
                         err.thread, split_err_id.size() == 0 ? "none"
                                     : $sformatf("id %0d", split_err_id[0])));
        end
        if (split_err_id.size() > 0) begin
          void'(split_err_id.pop_front());
          void'(split_err_cycle.pop_front());
        end
      end else if (!(err.cause == ERR_POISON_FILL && poison_cycle + 8 >= cycle
                     && poison_cycle != 0)) begin
        fail($sformatf("err_o cause %0d addr %h in legal traffic", err.cause, err.addr));
      end
    end

    // Events: one EV_BAD_FABRIC per split answer and one EV_RSX_MARKED_NOTICE per fill
    // acknowledgement with victim marks, each within EventDelay cycles, and nothing else
    for (int unsigned kind = 0; kind < EV_COUNT; kind++) begin
      int unsigned count = int'(ev[kind]);
      checks++;
      if (kind == EV_BAD_FABRIC) begin
        take_events(split_ev_due, count, "EV_BAD_FABRIC");
      end else if (kind == EV_RSX_MARKED_NOTICE) begin
        take_events(marked_ev_due, count, "EV_RSX_MARKED_NOTICE");
      end else if (count != 0) begin
        fail($sformatf("ev_o counts %0d of event %0d", count, kind));
      end
    end
  endtask

  function automatic void take_events(ref int unsigned due[$], input int unsigned count,
                                      input string name);
    for (int unsigned index = 0; index < count; index++) begin
      if (due.size() == 0 || due[0] >= cycle) begin
        fail($sformatf("%s counted with nothing due", name));
        return;
      end
      void'(due.pop_front());
    end
  endfunction

  // Anything that should have happened by now
  task automatic check_deadlines();
    int unsigned demand;
    int unsigned prefetch;
    int unsigned first_beats;
    if (split_err_cycle.size() > 0 && split_err_cycle[0] + ErrDeadline < cycle) begin
      fail($sformatf("no ERR_FAB_MARK_SPLIT for the answer of id %0d", split_err_id[0]));
      void'(split_err_cycle.pop_front());
      void'(split_err_id.pop_front());
    end
    if (split_ev_due.size() > 0 && split_ev_due[0] + EventDelay < cycle) begin
      fail("no EV_BAD_FABRIC for a split answer");
      void'(split_ev_due.pop_front());
    end
    if (marked_ev_due.size() > 0 && marked_ev_due[0] + EventDelay < cycle) begin
      fail("no EV_RSX_MARKED_NOTICE for a fill acknowledgement with victim marks");
      void'(marked_ev_due.pop_front());
    end
    demand = 0;
    prefetch = 0;
    first_beats = 0;
    for (int unsigned index = 0; index < NumEnts; index++) begin
      if (ents[index].used && !ents[index].reported) begin
        string what;
        what = "";
        if (!ents[index].req_seen && ents[index].made + ReqDeadline < cycle) begin
          what = "no REQ";
        end else if (ents[index].landed && ents[index].landed_cycle + DoneDeadline < cycle) begin
          what = "no mshr_done_o after the last beat";
        end else if (ents[index].grant && !ents[index].inst_seen
                     && ents[index].grant_cycle + InstDeadline < cycle) begin
          what = "no INST_UPGRADE after the grant";
        end
        if (what != "") begin
          fail($sformatf("MSHR %0d (kind %0d, line %h): %s", ents[index].id, ents[index].kind,
                         ents[index].line, what));
          ents[index].reported = 1'b1;
        end
      end
      if (ents[index].used && !ents[index].landed && !ents[index].write_acked) begin
        if (ents[index].pf) prefetch++;
        else demand++;
      end
      if (ents[index].used && ents[index].beats_left == 1 && ents[index].op != REQ_READ_UNCACHED) begin
        first_beats++;
      end
    end
    if (demand > cov_demand_max) cov_demand_max = demand;
    if (prefetch > cov_pf_max) cov_pf_max = prefetch;
    if (first_beats > cov_first_beats_max) cov_first_beats_max = first_beats;
    if (demand > NumDemandMshr) fail($sformatf("%0d demand MSHRs in use", demand));
    if (prefetch > NumPfMshr) fail($sformatf("%0d prefetch MSHRs in use", prefetch));

    for (int unsigned slot = 0; slot < NumFbSlots; slot++) begin
      if (slots[slot].busy && !slots[slot].reported) begin
        string what;
        what = "";
        if (cacheable(slots[slot].kind) && !slots[slot].inst_seen
            && slots[slot].moved + InstDeadline < cycle) begin
          what = "no install request";
        end else if (slots[slot].inst_done && (slots[slot].installed || slots[slot].waiters > 0)
                     && !slots[slot].ready_seen
                     && slots[slot].inst_done_cycle + ReadyDeadline < cycle) begin
          what = "no slot_ready_o after inst_done";
        end else if (!cacheable(slots[slot].kind) && !slots[slot].ready_seen
                     && slots[slot].moved + ReadyDeadline < cycle) begin
          what = "no slot_ready_o for the uncached read";
        end else if (slots[slot].done_given && !slots[slot].ack_seen
                     && slots[slot].done_cycle + AckDeadline < cycle) begin
          what = "no fill acknowledgement after slot_done";
        end else if (slots[slot].inst_done && !slots[slot].installed && !slots[slot].ready_seen
                     && !slots[slot].ack_seen
                     && slots[slot].inst_done_cycle + AckDeadline < cycle) begin
          what = "no acknowledgement of the declined fill";
        end
        if (what != "") begin
          fail($sformatf("slot %0d (line %h): %s", slot, slots[slot].line, what));
          slots[slot].reported = 1'b1;
        end
      end
    end

    begin
      int unsigned busy_slots = 0;
      for (int unsigned slot = 0; slot < NumFbSlots; slot++) if (slots[slot].busy) busy_slots++;
      if (busy_slots > cov_slots_max) cov_slots_max = busy_slots;
      if (credits == 0) cov_no_credit++;
    end
    if (frees_due.size() > 0 && frees_due[0] + FreeDeadline < cycle) begin
      fail("no slot_free_o after a slot was released");
      void'(frees_due.pop_front());
    end
    if (unc_ack_cycle.size() > 0 && unc_ack_cycle[0] + UncDoneDeadline < cycle) begin
      fail("no unc_st_done_o after the write acknowledgement");
      take_unc_done();
    end
    // A probe may take its MSHR in any cycle up to its answer
    for (int unsigned smb = 0; smb < SmbDepth; smb++) begin
      if (own_wait[smb] && !(own_present[smb] && own_mesi[smb] inside {MESI_E, MESI_M})) begin
        int unsigned sure;
        int unsigned maybe;
        occupancy(1'b0, sure, maybe);
        if (sure + maybe >= NumDemandMshr) own_may_retry[smb] = 1'b1;
      end
    end
    for (int unsigned smb = 0; smb < SmbDepth; smb++) begin
      if (own_wait[smb] && own_cycle[smb] + OwnDeadline < cycle) begin
        fail($sformatf("no own_rsp_o for the probe of smb %0d", smb));
        own_wait[smb] = 1'b0;
      end
    end

    while (freed_cycle[0].size() > 0 && freed_cycle[0][0] + 2 < cycle) void'(freed_cycle[0].pop_front());
    while (freed_cycle[1].size() > 0 && freed_cycle[1][0] + 2 < cycle) void'(freed_cycle[1].pop_front());
  endtask

  // ===========================================================================
  // AGENTS
  // ===========================================================================
  function automatic void plan_l2();
    int unsigned candidates[$];
    int unsigned fresh[$];
    int unsigned started;

    plan_rdat_valid = 1'b0;
    plan_rsp_valid  = 1'b0;
    started = 0;
    for (int unsigned index = 0; index < NumEnts; index++) begin
      if (l2q[index].used && l2q[index].data && l2q[index].started) started++;
    end
    if (started > cov_started_max) cov_started_max = started;
    if (l2_hold) return;

    for (int unsigned index = 0; index < NumEnts; index++) begin
      if (l2q[index].used && l2q[index].data && l2q[index].ready <= cycle
          && !(l2_hold_upgrade && ents[l2q[index].ent].op == REQ_UPGRADE)) begin
        if (l2q[index].started) candidates.push_back(index);
        else if (credits > 0) fresh.push_back(index);
      end
    end
    if ((candidates.size() > 0 || fresh.size() > 0) && chance(beat_rate)) begin
      int unsigned pick;
      int unsigned ent;
      int unsigned beat;
      if (l2_first_beats && fresh.size() > 0) begin
        pick = fresh[$urandom_range(fresh.size() - 1, 0)];
      end else if (candidates.size() == 0
                   || (fresh.size() > 0 && $urandom_range(candidates.size() + fresh.size() - 1, 0)
                                           < fresh.size())) begin
        pick = fresh[$urandom_range(fresh.size() - 1, 0)];
      end else begin
        pick = candidates[$urandom_range(candidates.size() - 1, 0)];
      end
      ent = l2q[pick].ent;
      if (!l2q[pick].started) begin
        l2q[pick].started = 1'b1;
        credits--;
      end
      if (ents[ent].op == REQ_READ_UNCACHED) begin
        beat = int'(ents[ent].addr[5]);
      end else begin
        beat = (l2q[pick].sent == 0) == !l2q[pick].reverse ? 0 : 1;
      end
      plan_rdat_valid      = 1'b1;
      plan_rdat_q          = pick;
      plan_rdat.id         = FabIdW'(l2q[pick].id);
      plan_rdat.beat       = beat[0];
      plan_rdat.state      = ents[ent].state;
      plan_rdat.poison     = chance(poison_rate);
      plan_rdat.data       = beat == 1 ? ents[ent].data1 : ents[ent].data0;
      plan_rdat.marks      = l2q[pick].sent == 0 ? ents[ent].marks_first : ents[ent].marks_second;
      if (plan_rdat.poison) ents[ent].poison = 1'b1;
    end

    for (int unsigned index = 0; index < NumEnts; index++) begin
      if (l2q[index].used && !l2q[index].data && l2q[index].ready <= cycle
          && !(l2_hold_upgrade && ents[l2q[index].ent].op == REQ_UPGRADE)) begin
        plan_rsp_valid = 1'b1;
        plan_rsp_q     = index;
        plan_rsp.op    = l2q[index].rsp_op;
        plan_rsp.id    = FabIdW'(l2q[index].id);
        break;
      end
    end
  endfunction

  function automatic line_addr_t pick_victim(output bit found);
    found = 1'b0;
    for (int unsigned attempt = 0; attempt < 8; attempt++) begin
      line_addr_t line = LoadBase + line_addr_t'(3 * $urandom_range(LoadLines - 1, 0));
      if (find_ent_line(line) < 0 && find_slot_line(line) < 0 && !wb_has(line)
          && !recently_touched(line)) begin
        found = 1'b1;
        return line;
      end
    end
    return '0;
  endfunction

  // The S line of an Upgrade still waiting for its answer, in place of the victim found
  function automatic line_addr_t pick_upgrade_victim(line_addr_t victim, inout bit found,
                                                     output bit upgrade_line);
    upgrade_line = 1'b0;
    if (!chance(victim_upgrade_rate)) return victim;
    for (int unsigned index = 0; index < NumEnts; index++) begin
      if (ents[index].used && ents[index].kind == K_UPG && ents[index].op == REQ_UPGRADE
          && ents[index].req_seen && !ents[index].s_lost && !ents[index].landed
          && !ents[index].grant && !l2_answering(index)) begin
        found = 1'b1;
        upgrade_line = 1'b1;
        return ents[index].line;
      end
    end
    return victim;
  endfunction

  // The L2 model has started the answer, or may send it before the eviction is seen
  function automatic bit l2_answering(int unsigned ent);
    for (int unsigned index = 0; index < NumEnts; index++) begin
      if (l2q[index].used && l2q[index].ent == ent
          && (l2q[index].started
              || (l2q[index].ready <= cycle + 3 && !l2_hold && !l2_hold_upgrade))) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic int wb_add(line_addr_t line, bit notice);
    for (int unsigned entry = 0; entry < WbEntries; entry++) begin
      if (!wb_valid[entry]) begin
        wb_valid[entry]  = 1'b1;
        wb_line[entry]   = line;
        wb_notice[entry] = notice;
        wb_remove[entry] = notice ? 0 : cycle + $urandom_range(80, 10);
        wb_changed[line] = cycle + 1;
        return entry;
      end
    end
    fail("testbench: writeback model full");
    return 0;
  endfunction

  function automatic int unsigned wb_free_entries();
    int unsigned count = 0;
    for (int unsigned entry = 0; entry < WbEntries; entry++) if (!wb_valid[entry]) count++;
    return count;
  endfunction

  function automatic void plan_wb();
    for (int unsigned entry = 0; entry < WbEntries; entry++) begin
      if (wb_valid[entry] && wb_remove[entry] != 0 && wb_remove[entry] <= cycle) begin
        wb_valid[entry] = 1'b0;
        wb_changed[wb_line[entry]] = cycle + 1;
        if (wb_notice[entry]) ntc_live[wb_ntc_id[entry]] = 1'b0;
      end
    end
    if (ntc_live[ntc_counter]) next_notice_id();
  endfunction

  // M pipe: row reads held two cycles each, an optional eviction, then inst_done
  function automatic void plan_m_pipe();
    plan_inst_ready    = !m_busy && !m_hold && chance(inst_rate);
    plan_inst_rd       = '0;
    plan_inst_rd_check = 1'b0;
    plan_evict         = '0;
    plan_evict_next    = '0;
    plan_inst_done     = '0;
    if (!m_busy) return;
    m_step++;

    // M1: a fill is a prefetch only while the request and slot_prefetch_o both say so
    if (!m_upgrade && m_step == 1) begin
      m_decline = m_pf_req && slot_prefetch[m_target] && chance(decline_rate);
      m_evict   = !m_decline && chance(evict_rate);
      slots[m_target].decided = 1'b1;
    end
    if (!m_upgrade && m_step >= 1 && m_step <= 4) begin
      plan_inst_rd.valid = 1'b1;
      plan_inst_rd.slot  = FbIdW'(m_target);
      plan_inst_rd.half  = m_step >= 3;
      plan_inst_rd_check = m_step == 2 || m_step == 4;
    end
    // Only this agent takes writeback entries, so an entry free now is still free next cycle
    if (!m_upgrade && m_step == 4 && m_evict && wb_free_entries() > 0) begin
      bit         found;
      bit         upgrade_line;
      line_addr_t victim = pick_victim(found);
      victim = pick_upgrade_victim(victim, found, upgrade_line);
      m_victim_found   = found;
      m_victim         = victim;
      m_victim_upgrade = upgrade_line;
      if (found) plan_evict_next = '{valid: 1'b1, line: victim};
    end
    if (!m_upgrade && m_step == 5 && m_victim_found) begin
      bit         upgrade_line = m_victim_upgrade;
      line_addr_t victim = m_victim;
      m_victim_found = 1'b0;
      begin
        int unsigned kind = upgrade_line ? 0 : $urandom_range(99, 0);
        // A notice needs a free id, as the tag unit asks of tn_wb
        if (ntc_live[ntc_counter] && kind < 65) kind = 65;
        plan_evict.valid = 1'b1;
        plan_evict.line  = victim;
        plan_evict.set   = victim[SetW-1:0];
        plan_evict.way   = WayW'($urandom_range(NumWays - 1, 0));
        plan_evict.slot  = FbIdW'(m_target);
        plan_evict.data  = {random_beat(), random_beat()};
        if (upgrade_line) begin
          // No notice entry: tn_wb sees evict_upgrade_o, marked or not
          plan_evict.state.mesi = MESI_S;
          if (chance(marked_victim_rate)) begin
            plan_evict.state.r = some_marks();
            plan_evict.marks   = plan_evict.state.r;
          end
        end else if (kind < 50) begin
          plan_evict.state.mesi = chance(50) ? MESI_S : MESI_E;
          plan_evict.state.p = chance(30);
          if (kind >= 50 - marked_victim_rate / 2) begin
            plan_evict.state.r = some_marks();
            plan_evict.marks   = plan_evict.state.r;
          end
          wb_ntc_id[wb_add(victim, 1'b1)] = int'(ntc_counter);
          ntc_live[ntc_counter] = 1'b1;
          ntc_held[ntc_counter] = plan_evict.marks;
        end else if (kind < 65) begin
          plan_evict.state.mesi = chance(50) ? MESI_S : MESI_E;
          plan_evict.state.r = 2'b01;
        end else begin
          plan_evict.state.mesi = MESI_M;
          plan_evict.state.r = {1'b0, chance(30)};
          if (chance(marked_victim_rate)) plan_evict.marks = plan_evict.state.r;
          void'(wb_add(victim, 1'b0));
        end
      end
    end
    if (m_step == m_done_step) begin
      plan_inst_done.valid = 1'b1;
      plan_inst_done.way   = WayW'($urandom_range(NumWays - 1, 0));
      if (m_upgrade) begin
        plan_inst_done.kind        = INST_UPGRADE;
        plan_inst_done.mshr        = MshrIdW'(ents[m_target].id);
        plan_inst_done.line        = ents[m_target].line;
        plan_inst_done.installed   = !ents[m_target].s_lost && !chance(upgrade_lost_rate);
        plan_inst_done.keep_sharer = 1'b0;
      end else begin
        plan_inst_done.kind        = INST_FILL;
        plan_inst_done.slot        = FbIdW'(m_target);
        plan_inst_done.mshr        = MshrIdW'(slots[m_target].id);
        plan_inst_done.line        = slots[m_target].line;
        plan_inst_done.installed   = !m_decline;
        plan_inst_done.keep_sharer = m_decline && chance(50);
        if (m_decline) cov_declined++;
        if (m_decline && slots[m_target].waiters > 0) cov_late_join++;
      end
      m_busy = 1'b0;
    end
  endfunction

  // Load tracking table: replay uncached reads from their slot, then slot_done
  function automatic void plan_ltt();
    plan_slot_done = '0;
    plan_fb_rd     = '0;
    for (int index = 0; index < ltt_slot.size(); index++) begin
      int unsigned slot = ltt_slot[index];
      if (!cacheable(slots[slot].kind) && ltt_when[index] == cycle + 1) begin
        int unsigned port = $urandom_range(NumLdPorts - 1, 0);
        plan_fb_rd[port].valid = 1'b1;
        plan_fb_rd[port].slot  = FbIdW'(slot);
        plan_fb_rd[port].word  = slots[slot].addr[4:3];
        plan_fb_rd[port].half  = slots[slot].addr[5];
      end
    end
    for (int index = 0; index < ltt_slot.size(); index++) begin
      if (ltt_when[index] <= cycle) begin
        plan_slot_done.valid = 1'b1;
        plan_slot_done.slot  = FbIdW'(ltt_slot[index]);
        ltt_slot.delete(index);
        ltt_when.delete(index);
        break;
      end
    end
  endfunction

  // A victim chosen for the next cycle's eviction is not loaded, as pick_victim avoids lines
  // that loads have touched
  function automatic line_addr_t load_line();
    line_addr_t line;
    do begin
      line = LoadBase + line_addr_t'(3 * $urandom_range(LoadLines - 1, 0));
    end while (m_victim_found && line == m_victim);
    return line;
  endfunction

  function automatic miss_req_t make_miss(line_addr_t line, bit uncached);
    miss_req_t missed;
    missed = '0;
    missed.valid    = 1'b1;
    missed.line     = line;
    missed.lq_id    = LqIdW'($urandom_range(LqDepth - 1, 0));
    missed.size     = SIZE_8;
    missed.uncached = uncached;
    missed.addr     = {line, 3'($urandom_range(7, 0)), 3'b000};
    return missed;
  endfunction

  function automatic miss_req_t make_unc_miss();
    return make_miss(UncBase + line_addr_t'($urandom_range(UncWords - 1, 0)), 1'b1);
  endfunction

  // Gos for the last cycle's requests, and new requests, probes and stores
  function automatic void plan_core();
    for (int unsigned port = 0; port < NumLdPorts; port++) begin
      plan_go[port] = 1'b0;
      if (lp_miss_req[port].valid) begin
        if (lp_miss_req[port].uncached) begin
          plan_go[port] = 1'b1;
        end else if (!line_installed(lp_miss_req[port].line) && (!stimulus_on || chance(85))) begin
          plan_go[port] = 1'b1;
        end
      end
    end
    plan_miss_req = '0;
    plan_probe = '0;
    if (!stimulus_on) return;

    for (int unsigned port = 0; port < NumLdPorts; port++) begin
      if (chance(load_rate)) begin
        if (chance(unc_rate) && !plan_unc_st_valid) begin
          plan_miss_req[port] = make_unc_miss();
        end else begin
          line_addr_t line = load_line();
          if (port == 1 && plan_miss_req[0].valid && !plan_miss_req[0].uncached && chance(20)) begin
            line = plan_miss_req[0].line;
          end
          if (!probe_recent(line)) begin
            plan_miss_req[port] = make_miss(line, 1'b0);
            load_touch[line] = cycle + 1;
          end
        end
      end
    end

    if (chance(pf_rate)) begin
      line_addr_t  line = load_line();
      int unsigned sure;
      int unsigned maybe;
      occupancy(1'b1, sure, maybe);
      if (!recently_touched(line) && !line_installed(line) && sure + maybe < NumPfMshr
          && !wb_has(line) && !wb_unsure(line)
          && !(plan_miss_req[0].valid && plan_miss_req[0].line == line)
          && !(plan_miss_req[1].valid && plan_miss_req[1].line == line)) begin
        plan_probe.valid   = 1'b1;
        plan_probe.kind    = PROBE_PF;
        plan_probe.line    = line;
        plan_probe.present = chance(10);
        probe_touch[line] = cycle + 1;
      end
    end else if (chance(own_rate)) begin
      plan_own_probe(StoreBase + line_addr_t'($urandom_range(StoreLines - 1, 0)));
    end

    // An uncached store is never taken in the cycle of an uncached load's go
    if (!plan_unc_st_valid && chance(st_rate)
        && !(plan_miss_req[0].valid && plan_miss_req[0].uncached)
        && !(plan_miss_req[1].valid && plan_miss_req[1].uncached)
        && !(lp_miss_req[0].valid && lp_miss_req[0].uncached)
        && !(lp_miss_req[1].valid && lp_miss_req[1].uncached)) begin
      plan_unc_store(UncBase + line_addr_t'($urandom_range(UncWords - 1, 0)));
    end
  endfunction

  function automatic void plan_own_probe(line_addr_t line);
    int smb = -1;
    for (int unsigned index = 0; index < SmbDepth; index++) begin
      if (!own_wait[index]) smb = index;
    end
    if (smb < 0 || find_ent_line(line) >= 0 || find_slot_line(line) >= 0
        || recently_touched(line)) begin
      return;
    end
    for (int unsigned index = 0; index < SmbDepth; index++) begin
      if (own_wait[index] && own_line[index] == line) return;
    end
    plan_probe.valid   = 1'b1;
    plan_probe.kind    = PROBE_OWN;
    plan_probe.line    = line;
    plan_probe.smb     = SmbIdW'(smb);
    plan_probe.present = chance(50);
    plan_probe.mesi    = plan_probe.present ? (chance(60) ? MESI_S : (chance(50) ? MESI_E : MESI_M))
                                            : MESI_I;
    probe_touch[line] = cycle + 1;
  endfunction

  function automatic void plan_unc_store(line_addr_t line);
    plan_unc_st_valid    = 1'b1;
    plan_unc_st.addr     = {line, 3'($urandom_range(7, 0)), 3'b000};
    plan_unc_st.data     = {$urandom(), $urandom()};
    plan_unc_st.be       = 8'($urandom_range(255, 1));
    plan_unc_st.txn      = 1'b0;
    plan_unc_st.uncached = 1'b1;
  endfunction

  // Pulses and TRACK bits change at random, independently of each other: the MSHR unit only
  // takes the bits at allocation and clears them at each pulse
  function automatic void plan_txn();
    plan_txn_state = '0;
    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      if (chance(pulse_rate)) begin
        if (chance(50)) plan_txn_state[thread].commit_q = 1'b1;
        else plan_txn_state[thread].abort_q = 1'b1;
      end
      if (chance(track_rate)) plan_rs_track[thread] = !plan_rs_track[thread];
    end
  endfunction

  function automatic void plan_cycle();
    plan_txn();
    plan_l2();
    plan_wb();
    plan_m_pipe();
    plan_ltt();
    plan_core();
    plan_req_ready  = chance(ready_rate);
    plan_wdat_ready = chance(ready_rate);
    plan_srsp_ready = chance(ready_rate);
  endfunction

  // Drive, observe, plan: written once, run every clock
  initial forever begin
    @(posedge clk);
    #1;
    cycle++;
    if (rst_n) begin
      prev_miss_req = lp_miss_req;
      prev_fb_rd    = fb_rd_req;
      for (int unsigned port = 0; port < NumLdPorts; port++) prev_fb_slot[port] = int'(fb_rd_req[port].slot);
      ntc_next_id   = ntc_counter;
      for (int unsigned entry = 0; entry < WbEntries; entry++) begin
        wb_drv_valid[entry] = wb_valid[entry];
        wb_drv_line[entry]  = wb_line[entry];
      end

      lp_miss_req  = plan_miss_req;
      lp_miss_go   = plan_go;
      fb_rd_req    = plan_fb_rd;
      slot_done    = plan_slot_done;
      unc_st_valid = plan_unc_st_valid;
      unc_st       = plan_unc_st;
      inst_ready   = plan_inst_ready;
      inst_done    = plan_inst_done;
      inst_rd      = plan_inst_rd;
      probe_rsp    = plan_probe;
      evict        = plan_evict;
      evict_next   = plan_evict_next;
      req_ready    = plan_req_ready;
      wdat_ready   = plan_wdat_ready;
      srsp_ready   = plan_srsp_ready;
      rdat_valid   = plan_rdat_valid;
      rdat         = plan_rdat;
      rsp_valid    = plan_rsp_valid;
      rsp          = plan_rsp;
      txn          = plan_txn_state;
      rs_track     = plan_rs_track;
      for (int unsigned id = 0; id < NtcDepth; id++) begin
        ntc_marks[id] = ntc_live[id] ? ntc_held[id] : thread_mask_t'($urandom);
      end
      begin
        thread_mask_t pulse;
        pulse = '0;
        for (int unsigned thread = 0; thread < NumThreads; thread++) begin
          pulse[thread] = txn[thread].commit_q || txn[thread].abort_q;
        end
        track_hist[cycle] = rs_track;
        pulse_hist[cycle] = pulse;
      end
      #1;
      observe();
      check_deadlines();
      plan_cycle();
    end
    if (cycle > WatchdogCycles) begin
      $display("TEST FAILED: watchdog, %0d cycles", cycle);
      $finish;
    end
  end

  task automatic step();
    @(posedge clk);
    #3;
  endtask

  task automatic idle(int unsigned cycles);
    repeat (cycles) step();
  endtask

  // ===========================================================================
  // DIRECTED HELPERS
  // ===========================================================================
  function automatic line_addr_t fresh_line();
    fresh_next++;
    return FreshBase + line_addr_t'(fresh_next * 5);
  endfunction

  // Requests in this cycle; the always block sends the gos in the next one
  task automatic miss_pair(line_addr_t line0, bit valid0, line_addr_t line1, bit valid1);
    step();
    if (valid0) plan_miss_req[0] = make_miss(line0, 1'b0);
    if (valid1) plan_miss_req[1] = make_miss(line1, 1'b0);
    step();
  endtask

  task automatic miss(line_addr_t line);
    miss_pair(line, 1'b1, '0, 1'b0);
  endtask

  task automatic pf_probe(line_addr_t line, bit present);
    step();
    plan_probe.valid   = 1'b1;
    plan_probe.kind    = PROBE_PF;
    plan_probe.line    = line;
    plan_probe.present = present;
    step();
  endtask

  task automatic own_probe(line_addr_t line, bit present, mesi_e mesi);
    step();
    plan_probe.valid   = 1'b1;
    plan_probe.kind    = PROBE_OWN;
    plan_probe.line    = line;
    plan_probe.smb     = SmbIdW'(fresh_next % SmbDepth);
    plan_probe.present = present;
    plan_probe.mesi    = mesi;
    fresh_next++;
    step();
  endtask

  function automatic bit model_empty();
    for (int unsigned index = 0; index < NumEnts; index++) if (ents[index].used) return 1'b0;
    for (int unsigned slot = 0; slot < NumFbSlots; slot++) if (slots[slot].busy) return 1'b0;
    for (int unsigned smb = 0; smb < SmbDepth; smb++) if (own_wait[smb]) return 1'b0;
    return frees_due.size() == 0 && unc_acks.size() == 0 && !m_busy && ltt_slot.size() == 0
        && !plan_unc_st_valid && !unc_st_valid;
  endfunction

  task automatic drain(string phase);
    int unsigned waited = 0;
    stimulus_on = 1'b0;
    l2_hold     = 1'b0;
    m_hold      = 1'b0;
    while (!model_empty() && waited < DrainCycles) begin
      step();
      waited++;
    end
    if (!model_empty()) begin
      int unsigned busy_ents = 0;
      int unsigned busy_slots = 0;
      for (int unsigned index = 0; index < NumEnts; index++) if (ents[index].used) busy_ents++;
      for (int unsigned slot = 0; slot < NumFbSlots; slot++) if (slots[slot].busy) busy_slots++;
      fail($sformatf("%s: not drained after %0d cycles (%0d MSHRs, %0d slots, %0d frees due)",
                     phase, DrainCycles, busy_ents, busy_slots, frees_due.size()));
    end
    if (credits != RdatCredits) begin
      fail($sformatf("%s: %0d RDAT credits after draining, expected %0d", phase, credits,
                     RdatCredits));
    end
  endtask

  function automatic void set_defaults();
    load_rate         = 35;
    unc_rate          = 5;
    pf_rate           = 6;
    own_rate          = 5;
    st_rate           = 2;
    ready_rate        = 75;
    inst_rate         = 70;
    evict_rate          = 50;
    victim_upgrade_rate = 10;
    decline_rate      = 25;
    upgrade_lost_rate = 25;
    grant_rate        = 70;
    poison_rate       = 3;
    mark_rate         = 30;
    split_rate        = 5;
    pulse_rate        = 1;
    track_rate        = 2;
    marked_victim_rate = 30;
    lat_min           = 2;
    lat_max           = 40;
    beat_rate         = 85;
    slot_done_max     = 6;
    l2_hold           = 1'b0;
    l2_first_beats    = 1'b0;
    l2_hold_upgrade   = 1'b0;
    m_hold            = 1'b0;
    stimulus_on       = 1'b0;
  endfunction

  // ===========================================================================
  // DIRECTED CASES
  // ===========================================================================
  // Same-line gos on both ports, merges up to the limit, then FILLING
  task automatic case_merge();
    line_addr_t line = fresh_line();
    line_addr_t other = fresh_line();

    // FILLING on a line with one waiting load
    miss(other);
    idle(2);
    m_hold = 1'b1;
    while (find_ent_line(other) >= 0) step();
    idle(2);
    miss_pair(other, 1'b1, other, 1'b1);
    m_hold = 1'b0;
    drain("filling");

    l2_hold = 1'b1;
    miss_pair(line, 1'b1, line, 1'b1);  // ALLOC and MERGE
    repeat (7) miss(line);  // six more merges, then MERGE_FULL
    idle(2);
    m_hold = 1'b1;
    l2_hold = 1'b0;
    while (find_ent_line(line) >= 0) step();
    idle(2);
    miss(line);  // FILLING
    miss_pair(line, 1'b1, line, 1'b1);
    m_hold = 1'b0;
    drain("merge");
  endtask

  // Sixteen demand misses in flight, then FULL, an ownership retry and a held store
  task automatic case_full();
    line_addr_t line;
    l2_hold = 1'b1;
    for (int unsigned index = 0; index < NumDemandMshr / 2; index++) begin
      miss_pair(fresh_line(), 1'b1, fresh_line(), 1'b1);
    end
    miss_pair(fresh_line(), 1'b1, fresh_line(), 1'b1);  // both FULL
    own_probe(fresh_line(), 1'b0, MESI_I);  // RETRY
    idle(4);
    plan_unc_store(UncBase);
    idle(6);
    line = fresh_line();
    l2_hold = 1'b0;
    drain("full");
    miss(line);
    drain("full, after");
  endtask

  // A writeback entry holds the line off until it leaves
  task automatic case_wb_wait();
    line_addr_t line = fresh_line();
    step();
    wb_remove[wb_add(line, 1'b0)] = 0;
    idle(3);
    miss(line);  // WB_WAIT
    miss_pair(line, 1'b1, line, 1'b1);
    own_probe(line, 1'b0, MESI_I);  // RETRY
    pf_probe(line, 1'b0);  // dropped
    for (int unsigned entry = 0; entry < WbEntries; entry++) begin
      if (wb_valid[entry] && wb_line[entry] == line) wb_remove[entry] = cycle + 1;
    end
    idle(4);
    miss(line);  // ALLOC
    drain("writeback wait");
  endtask

  // Prefetch MSHRs: eight taken, the ninth dropped, one promoted, the others declined
  task automatic case_prefetch();
    line_addr_t lines[NumPfMshr+1];
    l2_hold = 1'b1;
    decline_rate = 100;
    foreach (lines[index]) lines[index] = fresh_line();
    for (int unsigned index = 0; index < NumPfMshr; index++) pf_probe(lines[index], 1'b0);
    idle(40);
    pf_probe(lines[NumPfMshr], 1'b0);  // all prefetch MSHRs busy: dropped
    pf_probe(lines[0], 1'b0);  // in flight: dropped
    pf_probe(fresh_line(), 1'b1);  // present: dropped
    idle(4);
    miss(lines[1]);  // promotes
    miss_pair(lines[2], 1'b1, lines[2], 1'b1);
    idle(4);
    l2_hold = 1'b0;
    drain("prefetch");
    miss(lines[NumPfMshr]);  // never requested by the prefetch: ALLOC
    drain("prefetch, after");
    case_prefetch_join(1'b0);
    case_prefetch_join(1'b1);
    decline_rate = 25;
  endtask

  // A demand load joins a prefetch's slot before its M1 decision, which keeps it, or after,
  // when the fill is declined and the load is replayed at slot_ready
  task automatic case_prefetch_join(bit late);
    line_addr_t  line = fresh_line();
    int          slot;
    int unsigned waited = 0;
    m_hold = !late;
    pf_probe(line, 1'b0);
    do begin
      step();
      waited++;
      slot = find_slot_line(line);
    end while ((slot < 0 || (late && !slots[slot].decided)) && waited < 400);
    miss(line);  // FILLING
    idle(2);
    m_hold = 1'b0;
    drain(late ? "late join" : "early join");
  endtask

  // A fill evicts the S copy of an Upgrade still in flight: no notice, and the grant
  // then finds no S copy
  task automatic case_upgrade_victim();
    line_addr_t  line = fresh_line();
    int unsigned waited = 0;
    grant_rate = 100;
    upgrade_lost_rate = 0;
    l2_hold_upgrade = 1'b1;
    own_probe(line, 1'b1, MESI_S);
    idle(20);
    evict_rate = 100;
    victim_upgrade_rate = 100;
    miss(fresh_line());
    while (cov_evict_upgrade == 0 && waited < 400) begin
      step();
      waited++;
    end
    evict_rate = 50;
    victim_upgrade_rate = 10;
    l2_hold_upgrade = 1'b0;
    drain("upgrade victim");
    grant_rate = 70;
    upgrade_lost_rate = 25;
  endtask

  // Every install evicts; notices must reach the fill acknowledgement
  task automatic case_victims();
    evict_rate = 100;
    for (int unsigned index = 0; index < 12; index++) begin
      miss(fresh_line());
      idle(3);
    end
    drain("victims");
    evict_rate = 50;
  endtask

  // Answers with marks, some split, installs of MSHRs allocated while threads track and pulse,
  // and marked victims with and without an Upgrade of their line in flight
  task automatic case_marks();
    mark_rate          = 80;
    split_rate         = 30;
    pulse_rate         = 4;
    track_rate         = 8;
    marked_victim_rate = 100;
    evict_rate         = 100;
    for (int unsigned index = 0; index < 24; index++) begin
      miss_pair(fresh_line(), 1'b1, fresh_line(), index % 3 == 0);
      if (index % 4 == 1) pf_probe(fresh_line(), 1'b0);
      if (index % 6 == 2) own_probe(fresh_line(), 1'b0, MESI_I);
      idle(4);
    end
    drain("marks");

    // A marked S copy of an Upgrade in flight is evicted: no notice and no victim marks
    begin
      int unsigned waited = 0;
      int unsigned seen = cov_marked_upgrade_victim;
      grant_rate = 100;
      upgrade_lost_rate = 0;
      l2_hold_upgrade = 1'b1;
      own_probe(fresh_line(), 1'b1, MESI_S);
      idle(20);
      victim_upgrade_rate = 100;
      miss(fresh_line());
      while (cov_marked_upgrade_victim == seen && waited < 400) begin
        step();
        waited++;
      end
      victim_upgrade_rate = 10;
      l2_hold_upgrade = 1'b0;
      drain("marked upgrade victim");
      grant_rate = 70;
      upgrade_lost_rate = 25;
    end
    evict_rate = 50;
    mark_rate          = 30;
    split_rate         = 5;
    pulse_rate         = 1;
    track_rate         = 2;
    marked_victim_rate = 30;
  endtask

  // Upgrades granted, lost and answered with data
  task automatic case_upgrade();
    grant_rate = 100;
    upgrade_lost_rate = 0;
    own_probe(fresh_line(), 1'b1, MESI_S);
    drain("upgrade granted");
    upgrade_lost_rate = 100;
    own_probe(fresh_line(), 1'b1, MESI_S);
    idle(60);
    upgrade_lost_rate = 0;
    drain("upgrade lost");
    grant_rate = 0;
    own_probe(fresh_line(), 1'b1, MESI_S);
    own_probe(fresh_line(), 1'b0, MESI_I);
    own_probe(fresh_line(), 1'b1, MESI_E);
    own_probe(fresh_line(), 1'b1, MESI_M);
    drain("upgrade data");
    grant_rate = 70;
    upgrade_lost_rate = 25;
  endtask

  // Loads merge into Upgrades answered with data and by a dataless grant that finds no S
  // copy. A load that meets an Upgrade installed by a dataless grant, with the fill
  // acknowledgement held, merges too, and the line is then read again as ReadShared.
  task automatic case_upgrade_loads();
    line_addr_t  line;
    int          ent;
    int unsigned waited;

    l2_hold_upgrade = 1'b1;
    grant_rate = 0;
    line = fresh_line();
    own_probe(line, 1'b1, MESI_S);
    idle(12);
    miss(line);
    miss_pair(line, 1'b1, line, 1'b1);
    l2_hold_upgrade = 1'b0;
    drain("loads on an Upgrade answered with data");

    l2_hold_upgrade = 1'b1;
    grant_rate = 100;
    upgrade_lost_rate = 100;
    line = fresh_line();
    own_probe(line, 1'b1, MESI_S);
    idle(12);
    miss(line);
    l2_hold_upgrade = 1'b0;
    drain("loads on an Upgrade whose grant finds no S copy");

    upgrade_lost_rate = 0;
    line = fresh_line();
    own_probe(line, 1'b1, MESI_S);
    waited = 0;
    do begin
      step();
      waited++;
      ent = find_ent_line(line);
    end while ((ent < 0 || !ents[ent].inst_seen) && waited < 400);
    ready_rate = 0;
    idle(12);
    ent = find_ent_line(line);
    if (ent < 0 || !ents[ent].installed) begin
      fail("testbench: the Upgrade was not installed by its dataless grant");
    end
    miss(line);
    miss(line);
    ready_rate = 75;
    drain("loads on an installed Upgrade");

    grant_rate = 70;
    upgrade_lost_rate = 25;
  endtask

  // Uncached reads and writes, interleaved, some to one word
  task automatic case_uncached();
    for (int unsigned index = 0; index < 6; index++) begin
      int unsigned unc_step = 2 * (index % 3);
      step();
      plan_miss_req[0] = make_unc_miss();
      if (index % 2 == 0) plan_miss_req[1] = make_unc_miss();
      step();
      step();
      plan_unc_store(UncBase + line_addr_t'(unc_step));
      while (plan_unc_st_valid) step();
    end
    step();
    plan_miss_req[0] = make_miss(UncBase + 1, 1'b1);
    plan_miss_req[1] = make_miss(UncBase + 1, 1'b1);
    step();
    drain("uncached");
  endtask

  // Every MSHR in flight and the L2 sending first beats while it has credits
  task automatic case_credits();
    line_addr_t lines[NumPfMshr];
    l2_hold = 1'b1;
    for (int unsigned index = 0; index < NumDemandMshr / 2; index++) begin
      miss_pair(fresh_line(), 1'b1, fresh_line(), 1'b1);
    end
    foreach (lines[index]) begin
      lines[index] = fresh_line();
      pf_probe(lines[index], 1'b0);
    end
    idle(60);
    lat_min = 0;
    lat_max = 0;
    beat_rate = 100;
    l2_first_beats = 1'b1;
    l2_hold = 1'b0;

    // Eight first beats use every credit; no slot may be given back before a line completes
    while (credits > 0) step();
    l2_hold = 1'b1;
    idle(50);
    l2_hold = 1'b0;
    drain("credits");
    l2_first_beats = 1'b0;
    lat_min = 2;
    lat_max = 40;
    beat_rate = 85;
  endtask

  // ===========================================================================
  // MAIN
  // ===========================================================================
  initial begin
    int unsigned seed;
    string       mode;

    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    mode = "random";
    void'($value$plusargs("mode=%s", mode));
    trace = $test$plusargs("trace");

    cycle = 0;
    errors = 0;
    reports = 0;
    checks = 0;
    credits = RdatCredits;
    ntc_counter = '0;
    foreach (ntc_live[index]) begin
      ntc_live[index] = 1'b0;
      ntc_held[index] = '0;
    end
    poison_cycle = 0;
    fresh_next = 0;
    set_defaults();
    foreach (ents[index]) ents[index] = '{kind: K_LOAD, op: REQ_READ_SHARED, state: MESI_I, default: '0};
    foreach (slots[index]) slots[index] = '{kind: K_LOAD, state: MESI_I, default: '0};
    foreach (l2q[index]) l2q[index] = '{rsp_op: RSP_GRANT, default: '0};
    foreach (wb_valid[index]) begin
      wb_valid[index] = 1'b0;
      wb_drv_valid[index] = 1'b0;
    end
    foreach (own_wait[index]) own_wait[index] = 1'b0;
    foreach (cov_result[index]) cov_result[index] = 0;
    m_busy = 1'b0;

    lp_miss_req = '0;
    lp_miss_go = '0;
    fb_rd_req = '0;
    slot_done = '0;
    unc_st_valid = 1'b0;
    unc_st = '0;
    inst_ready = 1'b0;
    inst_done = '0;
    inst_rd = '0;
    probe_rsp = '0;
    evict = '0;
    evict_next = '0;
    ntc_next_id = '0;
    req_ready = 1'b0;
    wdat_ready = 1'b0;
    srsp_ready = 1'b0;
    rdat_valid = 1'b0;
    rdat = '0;
    rsp_valid = 1'b0;
    rsp = '0;
    cfg = '0;
    txn = '0;
    rs_track = '0;
    ntc_marks = '0;
    plan_txn_state = '0;
    plan_rs_track = '0;
    plan_miss_req = '0;
    plan_go = '0;
    plan_fb_rd = '0;
    plan_slot_done = '0;
    plan_unc_st_valid = 1'b0;
    plan_unc_st = '0;
    plan_inst_ready = 1'b0;
    plan_inst_done = '0;
    plan_inst_rd = '0;
    plan_inst_rd_check = 1'b0;
    plan_probe = '0;
    plan_evict = '0;
    plan_evict_next = '0;
    plan_req_ready = 1'b0;
    plan_wdat_ready = 1'b0;
    plan_srsp_ready = 1'b0;
    plan_rdat_valid = 1'b0;
    plan_rdat = '0;
    plan_rsp_valid = 1'b0;
    plan_rsp = '0;
    prev_miss_req = '0;
    prev_fb_rd = '0;

    rst_n = 1'b0;
    repeat (4) step();
    rst_n = 1'b1;
    idle(4);

    if (mode == "directed") begin
      case_merge();
      case_full();
      case_wb_wait();
      case_prefetch();
      case_victims();
      case_upgrade();
      case_upgrade_loads();
      case_upgrade_victim();
      case_uncached();
      case_marks();
    end else if (mode == "credits") begin
      case_credits();
      case_credits();
    end else begin
      stimulus_on = 1'b1;
      for (int unsigned index = 0; index < RandomCycles; index++) begin
        if (index % 3000 == 1500) begin
          // Bursts of stalls and back-to-back answers
          ready_rate = $urandom_range(95, 20);
          lat_max = $urandom_range(60, 4);
          load_rate = $urandom_range(60, 10);
          l2_first_beats = chance(50);
        end

        // Installs held for a while, so the fill buffer fills and the credits run out
        m_hold = index % 2000 >= 1000 && index % 2000 < 1250;
        step();
      end
      drain("random");
    end
    idle(10);

    $display("checks %0d, cycles %0d", checks, cycle);
    $display("cover: ALLOC %0d MERGE %0d FULL %0d MERGE_FULL %0d WB_WAIT %0d FILLING %0d",
             cov_result[MISS_ALLOC], cov_result[MISS_MERGE], cov_result[MISS_FULL],
             cov_result[MISS_MERGE_FULL], cov_result[MISS_WB_WAIT], cov_result[MISS_FILLING]);
    $display("cover: fills %0d, prefetch alloc %0d promoted %0d dropped full %0d line %0d declined %0d",
             cov_fills, cov_pf_alloc, cov_promoted, cov_pf_dropped_full, cov_pf_dropped_line,
             cov_declined);
    $display("cover: notices %0d, upgrade grants %0d lost %0d data %0d, own held %0d retry %0d",
             cov_notice, cov_upg_grant, cov_upg_lost, cov_upg_data, cov_own_held, cov_own_retry);
    $display("cover: loads merged into Upgrades %0d, installed Upgrades read again %0d",
             cov_upg_merge, cov_upg_reread);
    $display("cover: uncached loads %0d stores %0d, peak demand %0d prefetch %0d",
             cov_unc_ld, cov_unc_st, cov_demand_max, cov_pf_max);
    $display("cover: peak answers started %0d, peak lines with only one beat landed %0d",
             cov_started_max, cov_first_beats_max);
    $display("cover: fill rows compared %0d, uncached words compared %0d", cov_row_checks,
             cov_word_checks);
    $display("cover: peak slots busy %0d, cycles with no RDAT credit %0d", cov_slots_max,
             cov_no_credit);
    $display("cover: slot limit %0d, loads after an install %0d, late joins %0d, Upgrade victims %0d",
             cov_slot_full, cov_installed_replay, cov_late_join, cov_evict_upgrade);
    $display("cover: split answers %0d, marked notices %0d, marked Upgrade victims %0d",
             cov_split, cov_marked_notice, cov_marked_upgrade_victim);
    $display("cover: installs with marks %0d, with rs_bit %0d, with a bit cleared by a pulse %0d",
             cov_marked_install, cov_rs_set, cov_rs_cleared);

    if (mode == "directed") begin
      for (int unsigned result = 0; result < 6; result++) begin
        if (cov_result[result] == 0) fail($sformatf("coverage: result %0d never seen", result));
      end
      if (cov_slot_full == 0 || cov_late_join == 0 || cov_evict_upgrade == 0) begin
        fail("coverage: a slot limit, late join or Upgrade victim case did not happen");
      end
      if (cov_upg_merge < 4 || cov_upg_reread == 0) begin
        fail("coverage: loads did not merge into each kind of Upgrade");
      end
      if (cov_split == 0 || cov_marked_notice == 0 || cov_marked_upgrade_victim == 0
          || cov_marked_install == 0 || cov_rs_set == 0 || cov_rs_cleared == 0) begin
        fail("coverage: the marks case did not reach a split, marked victim or tracked install");
      end
      if (cov_promoted == 0 || cov_pf_dropped_full == 0 || cov_declined == 0 || cov_notice == 0
          || cov_upg_grant == 0 || cov_upg_lost == 0 || cov_upg_data == 0 || cov_own_held == 0
          || cov_own_retry == 0 || cov_unc_ld == 0 || cov_unc_st == 0) begin
        fail("coverage: a directed case did not reach its condition");
      end
    end
    if (mode == "credits" && cov_first_beats_max < RdatCredits) begin
      fail($sformatf("coverage: at most %0d lines held a lone first beat", cov_first_beats_max));
    end
    if (cov_fills > 0 && cov_row_checks == 0) fail("coverage: no fill row was compared");
    if (mode == "random" && (cov_fills == 0 || cov_result[MISS_MERGE] == 0
                             || cov_installed_replay == 0 || cov_slot_full == 0)) begin
      fail("coverage: random traffic reached no fill or merge");
    end

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d mismatches in %0d checks, first at %s", errors, checks,
               first_error);
    end
    $finish;
  end

endmodule
