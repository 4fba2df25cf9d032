// Unit testbench of the writeback buffer, its victim notice entries and their read-set marks.
module tn_wb_tb;
  import tn_pkg::*;

  // Records and some outputs are read only in part
  /* verilator lint_off UNUSEDSIGNAL */

  localparam int unsigned RandomCycles = 100000;
  localparam int unsigned PhaseCycles = 2500;
  localparam int unsigned WatchdogCycles = 300000;
  localparam int unsigned DrainCycles = 3000;
  localparam int unsigned SendDeadline = 2000;  // allocation to the last WDAT beat
  localparam int unsigned MaxReports = 30;
  localparam int unsigned NumLines = 24;
  localparam int unsigned ModelEntries = 2 * WbDepth;
  localparam int unsigned EventLag = 2;  // ev_o may trail its REQ by up to two cycles
  localparam int unsigned CleanDelay = 5;  // S1 reservation to clean_o in S6
  localparam line_addr_t LineBase = 42'h0D3_5170_0000;
  localparam line_addr_t OutsideLine = 42'h2EE_0000_0040;  // never allocated

  typedef enum int unsigned {
    A_NONE,
    A_WRITEBACK,
    A_WRITECLEAN,
    A_NOTICE,
    A_NOTHING  // clean R victim without marks, or a clean victim with an Upgrade in flight
  } alloc_kind_e;

  typedef enum int unsigned {
    V_DIRTY,
    V_CLEAN,
    V_CLEAN_MARKED,
    V_CLEAN_R,
    V_CLEAN_UPGRADE
  } victim_kind_e;

  // A WriteBack or WriteClean entry as the model sees it
  typedef struct {
    bit                  live;
    bit                  fresh;  // allocated in this cycle
    bit                  write_clean;
    line_addr_t          line;
    logic [LineBits-1:0] data;
    logic                poison;
    bit                  keep_sharer;
    thread_mask_t        marks;
    thread_mask_t        held;
    int                  index;  // entry index the design gave it, -1 until a port shows it
    bit                  req_sent;
    bit [1:0]            beat_sent;
    bit                  acked;
    bit                  ack_planned;
    int unsigned         ack_at;
    int unsigned         alloc_cycle;
  } wb_entry_t;

  // A notice entry, kept under its notice id
  typedef struct {
    bit           live;
    bit           fresh;
    line_addr_t   line;
    thread_mask_t marks;
    thread_mask_t held;
    bit           ack_planned;
    int unsigned  ack_at;
  } ntc_entry_t;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // DUT
  evict_t                            evict;
  logic                              evict_upgrade;
  clean_t                            clean;
  logic                              wb_free_next;
  logic                              wb_free;  // registered as the tag unit does
  logic         [       WbIdW:0]     wb_free_count;
  logic                              ntc_free_next;
  logic                              ntc_free;
  logic         [    NtcIdW-1:0]     ntc_next_id;
  line_query_t                       s_query;
  logic                              s_hit;
  line_query_t                       m_query;
  logic                              m_hit;
  line_query_t  [             2:0]   srch;
  logic         [             2:0]   srch_hit;
  line_query_t                       snp_query;
  wb_snp_rsp_t                       snp_rsp;
  logic                              req_valid;
  fab_req_t                          req;
  logic                              req_ready;
  logic                              wdat_valid;
  fab_wdat_t                         wdat;
  logic                              wdat_ready;
  logic                              rsp_valid;
  fab_rsp_t                          rsp;
  txn_state_t   [  NumThreads-1:0]   txn;
  thread_mask_t                      mark_alloc;
  thread_mask_t                      held;
  thread_mask_t [    NtcDepth-1:0]   ntc_marks;
  line_query_t                       snp_mark_query;
  thread_mask_t                      snp_mark_rsp;
  ev_vec_t                           ev;
  err_rep_t                          err;

  tn_wb u_wb (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .evict_i         (evict),
      .evict_upgrade_i (evict_upgrade),
      .clean_i         (clean),
      .wb_free_next_o  (wb_free_next),
      .wb_free_count_o (wb_free_count),
      .ntc_free_next_o (ntc_free_next),
      .ntc_next_id_o   (ntc_next_id),
      .s_query_i       (s_query),
      .s_hit_o         (s_hit),
      .m_query_i       (m_query),
      .m_hit_o         (m_hit),
      .srch_i          (srch),
      .srch_hit_o      (srch_hit),
      .snp_query_i     (snp_query),
      .snp_rsp_o       (snp_rsp),
      .req_valid_o     (req_valid),
      .req_o           (req),
      .req_ready_i     (req_ready),
      .wdat_valid_o    (wdat_valid),
      .wdat_o          (wdat),
      .wdat_ready_i    (wdat_ready),
      .rsp_valid_i     (rsp_valid),
      .rsp_i           (rsp),
      .txn_i           (txn),
      .mark_alloc_o    (mark_alloc),
      .held_o          (held),
      .ntc_marks_o     (ntc_marks),
      .snp_mark_query_i(snp_mark_query),
      .snp_mark_rsp_o  (snp_mark_rsp),
      .ev_o            (ev),
      .err_o           (err)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_free  <= 1'b1;
      ntc_free <= 1'b1;
    end else begin
      wb_free  <= wb_free_next;
      ntc_free <= ntc_free_next;
    end
  end

  // ===========================================================================
  // MODEL STATE
  // ===========================================================================
  wb_entry_t   wbe[ModelEntries];
  ntc_entry_t  ntc[NtcDepth];

  int unsigned cycle;
  int unsigned checks;
  int unsigned errors;
  int unsigned reports;
  string       first_error;
  bit          in_reset;
  int unsigned since_reset;  // cycles since rst_ni rose

  // Allocation of this cycle, as the model reads it from evict_i and clean_i
  alloc_kind_e alloc_kind;
  line_addr_t  alloc_line;
  int          alloc_entry;

  // Transactions: a decision in one cycle, its pulse in the next
  bit          active_q  [NumThreads];
  bit          pulse_q   [NumThreads];
  bit          begin_now [NumThreads];
  bit          decide_now[NumThreads];
  bit          commit_now[NumThreads];
  bit          commit_q  [NumThreads];
  thread_mask_t pulse_mask;

  // Events since reset
  int unsigned req_wb_cycles[$];
  int unsigned req_wc_cycles[$];
  int unsigned req_marked_cycles[$];
  int unsigned alloc_wb_count;
  int unsigned alloc_wc_count;
  int unsigned ev_wb_sum;
  int unsigned ev_wc_sum;
  int unsigned ev_marked_sum;

  // ENVIRONMENT
  // The M pipe holds the allocation token from M2 to evict_o, drains reserve an entry in S1 and
  // give it back in S6, and neither takes one while the other holds one.
  bit           token_busy;
  int unsigned  token_at;
  victim_kind_e token_kind;
  line_addr_t   token_line;
  int unsigned  drain_at[$];  // S6 cycle of each reservation
  line_addr_t   drain_line[$];
  bit           drain_sends[$];
  bit           line_busy[NumLines];  // reserved for an allocation on the way

  // Directed plan of the next cycle, cleared after it
  evict_t       plan_evict;
  logic         plan_evict_upgrade;
  clean_t       plan_clean;
  bit           plan_rsp_valid;
  fab_rsp_t     plan_rsp;
  bit           plan_snoop;
  line_addr_t   plan_snoop_line;
  bit           plan_snoop_hit;
  bit           plan_mark;
  line_addr_t   plan_mark_line;
  thread_mask_t plan_mark_want;

  // Knobs
  bit          stimulus_on;
  bit          alloc_new;  // M2 and S1 may start new allocations
  bit          query_on;
  bit          auto_ack;
  bit          hold_acks;
  bit          trace;
  int unsigned evict_rate;
  int unsigned clean_rate;
  int unsigned req_ready_rate;
  int unsigned wdat_ready_rate;
  int unsigned rsp_rate;
  int unsigned early_ack_rate;  // writes acknowledged before their WDAT beats
  int unsigned lat_min;
  int unsigned lat_max;
  int unsigned begin_rate;
  int unsigned decide_rate;
  int unsigned poison_rate;

  // Coverage
  int unsigned cov_wb_full;  // cycles with no free WriteBack entry
  int unsigned cov_ntc_full;
  int unsigned cov_alloc[5];
  int unsigned cov_early_ack;
  int unsigned cov_early_ack_held;  // cycles an acknowledged entry waited for its beats
  int unsigned cov_snoop_data;
  int unsigned cov_snoop_poison;
  int unsigned cov_mark_hits;
  int unsigned cov_held_past_pulse;  // cycles an entry held a thread cleared from its marks
  int unsigned cov_marked_wb;
  int unsigned cov_reset_live;  // resets with live entries
  int unsigned cov_req_stall;  // cycles a REQ waited for req_ready_i
  int unsigned cov_wdat_stall;
  int unsigned cov_ntc_reuse;  // notice ids freed out of allocation order

  // ===========================================================================
  // REPORTING
  // ===========================================================================
  function automatic void fail(string text);
    string line;
    line = $sformatf("cycle %0d: %s", cycle, text);
    if (errors == 0) first_error = line;
    if (reports < MaxReports) $display("ERROR: %s", line);
    reports++;
    errors++;
  endfunction

  function automatic void check(bit ok, string text);
    checks++;
    if (!ok) fail(text);
  endfunction

  function automatic bit chance(int unsigned percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  function automatic logic [LineBits-1:0] random_line_data();
    logic [LineBits-1:0] data;
    for (int unsigned word = 0; word < LineBits / 32; word++) data[word*32+:32] = $urandom();
    return data;
  endfunction

  function automatic line_addr_t pool_line(int unsigned index);
    return LineBase + line_addr_t'(index * 129);
  endfunction

  // ===========================================================================
  // MODEL QUERIES
  // ===========================================================================
  // Entries allocated in this cycle count from the next one
  function automatic int data_entry_of(line_addr_t line);
    for (int unsigned entry = 0; entry < ModelEntries; entry++) begin
      if (wbe[entry].live && !wbe[entry].fresh && wbe[entry].line == line) return int'(entry);
    end
    return -1;
  endfunction

  function automatic int notice_of(line_addr_t line);
    for (int unsigned id = 0; id < NtcDepth; id++) begin
      if (ntc[id].live && !ntc[id].fresh && ntc[id].line == line) return int'(id);
    end
    return -1;
  endfunction

  function automatic thread_mask_t marks_of(line_addr_t line);
    thread_mask_t marks = '0;
    for (int unsigned entry = 0; entry < ModelEntries; entry++) begin
      if (wbe[entry].live && !wbe[entry].fresh && wbe[entry].line == line) marks |= wbe[entry].marks;
    end
    for (int unsigned id = 0; id < NtcDepth; id++) begin
      if (ntc[id].live && !ntc[id].fresh && ntc[id].line == line) marks |= ntc[id].marks;
    end
    return marks;
  endfunction

  function automatic int unsigned data_live_count();
    int unsigned count = 0;
    for (int unsigned entry = 0; entry < ModelEntries; entry++) begin
      if (wbe[entry].live && !wbe[entry].fresh) count++;
    end
    return count;
  endfunction

  function automatic int unsigned notice_live_count();
    int unsigned count = 0;
    for (int unsigned id = 0; id < NtcDepth; id++) begin
      if (ntc[id].live && !ntc[id].fresh) count++;
    end
    return count;
  endfunction

  function automatic bit line_taken(line_addr_t line);
    return data_entry_of(line) >= 0 || notice_of(line) >= 0;
  endfunction

  function automatic int entry_with_index(int unsigned index);
    for (int unsigned entry = 0; entry < ModelEntries; entry++) begin
      if (wbe[entry].live && wbe[entry].index == int'(index)) return int'(entry);
    end
    return -1;
  endfunction

  function automatic bit model_empty();
    return data_live_count() == 0 && notice_live_count() == 0 && !token_busy
        && drain_at.size() == 0;
  endfunction

  // The entry index of a design output, checked against what earlier outputs named
  function automatic void name_entry(int entry, int unsigned index, string where);
    int other;
    if (wbe[entry].index >= 0) begin
      check(wbe[entry].index == int'(index),
            $sformatf("%s names entry %0d for line %h, which earlier outputs named %0d", where,
                      index, wbe[entry].line, wbe[entry].index));
      return;
    end
    other = entry_with_index(index);
    check(other < 0, $sformatf("%s gives entry index %0d to line %h, but line %h holds it",
                               where, index, wbe[entry].line,
                               other >= 0 ? wbe[other].line : '0));
    wbe[entry].index = int'(index);
  endfunction

  // ===========================================================================
  // STIMULUS
  // ===========================================================================
  task automatic drive_idle();
    evict          = '0;
    evict_upgrade  = 1'b0;
    clean          = '0;
    s_query        = '0;
    m_query        = '0;
    srch           = '0;
    snp_query      = '0;
    snp_mark_query = '0;
    req_ready      = 1'b0;
    wdat_ready     = 1'b0;
    rsp_valid      = 1'b0;
    rsp            = '0;
    txn            = '0;
  endtask

  function automatic int free_pool_line();
    int unsigned start;
    start = $urandom_range(NumLines - 1);
    for (int unsigned step = 0; step < NumLines; step++) begin
      int unsigned index;
      index = (start + step) % NumLines;
      if (!line_busy[index] && !line_taken(pool_line(index))) return int'(index);
    end
    return -1;
  endfunction

  function automatic line_query_t random_query();
    line_query_t query;
    query.valid = 1'b1;
    query.line  = chance(8) ? OutsideLine : pool_line($urandom_range(NumLines - 1));
    return query;
  endfunction

  // Threads: a begin, a decision, then its commit or abort pulse in the next cycle
  task automatic drive_threads(bit random_threads);
    pulse_mask = '0;
    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      if (random_threads) begin
        begin_now[thread]  = !active_q[thread] && !pulse_q[thread] && chance(begin_rate);
        decide_now[thread] = active_q[thread] && chance(decide_rate);
        commit_now[thread] = chance(50);
      end
      txn[thread]             = '0;
      txn[thread].active      = active_q[thread];
      txn[thread].commit_q    = pulse_q[thread] && commit_q[thread];
      txn[thread].abort_q     = pulse_q[thread] && !commit_q[thread];
      txn[thread].outer_begin = begin_now[thread];
      txn[thread].depth       = active_q[thread] ? DepthW'(1) : '0;
      pulse_mask[thread]      = pulse_q[thread];
    end
  endtask

  // Threads whose marks a victim can carry in this cycle
  function automatic thread_mask_t markable();
    thread_mask_t threads = '0;
    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      threads[thread] = active_q[thread] && !pulse_q[thread];
    end
    return threads;
  endfunction

  function automatic evict_t make_victim(line_addr_t line, victim_kind_e kind);
    evict_t       victim;
    thread_mask_t threads;
    victim              = '0;
    victim.valid        = 1'b1;
    victim.line         = line;
    victim.set          = line_set(line);
    victim.way          = way_t'($urandom_range(NumWays - 1));
    victim.slot         = FbIdW'($urandom_range(FbDepth - 1));
    victim.state.mesi   = kind == V_DIRTY ? MESI_M : (chance(50) ? MESI_E : MESI_S);
    victim.state.owner  = thread_t'($urandom_range(NumThreads - 1));
    victim.state.poison = chance(poison_rate);
    victim.data         = kind == V_DIRTY ? random_line_data() : '0;
    threads             = markable();
    case (kind)
      V_DIRTY: begin
        if (chance(50)) begin
          victim.state.r = thread_mask_t'($urandom_range(3, 1));
          if ((victim.state.r & ~threads) == '0 && chance(70)) victim.marks = victim.state.r;
        end
      end
      V_CLEAN_MARKED: begin
        // A pulse on the way leaves the victim with fewer marks, or none and not R
        victim.state.r = thread_mask_t'($urandom_range(3, 1)) & threads;
        victim.marks   = victim.state.r;
      end
      V_CLEAN_R: victim.state.r = thread_mask_t'($urandom_range(3, 1));
      V_CLEAN_UPGRADE: begin
        victim.state.r = thread_mask_t'($urandom_range(3));
        if ((victim.state.r & ~threads) == '0 && chance(50)) victim.marks = victim.state.r;
      end
      default: ;
    endcase
    return victim;
  endfunction

  // M pipe and drains, with the contracts of the eviction point and the S1 reservation. The
  // decisions of a cycle read the reservations and the token as they stand at its start.
  task automatic drive_allocations();
    int           index;
    bit           take_token;
    bit           reserve;
    victim_kind_e kind;

    // M2 takes the token only while no drain holds a reservation, S1 reserves only while the
    // token is free and more entries are free than drains hold
    take_token = 1'b0;
    reserve    = 1'b0;
    kind       = V_DIRTY;
    index      = -1;
    if (alloc_new && !token_busy && drain_at.size() == 0 && chance(evict_rate)) begin
      case ($urandom_range(99) / 10)
        0, 1, 2, 3: kind = V_DIRTY;
        4, 5:       kind = V_CLEAN;
        6, 7:       kind = V_CLEAN_MARKED;
        8:          kind = V_CLEAN_R;
        default:    kind = V_CLEAN_UPGRADE;
      endcase
      index = free_pool_line();
      take_token = index >= 0
                   && (kind == V_DIRTY ? data_live_count() < WbDepth : ntc_free_model());
    end
    if (alloc_new && !token_busy && !take_token && chance(clean_rate)
        && WbDepth - data_live_count() > drain_at.size()) begin
      index   = free_pool_line();
      reserve = index >= 0;
    end

    // Eviction of the victim that M2 took the token for
    if (token_busy && cycle == token_at) begin
      evict         = make_victim(token_line, token_kind);
      evict_upgrade = token_kind == V_CLEAN_UPGRADE;
      token_busy    = 1'b0;
      release_line(token_line);
    end

    // Clean copy of the drain in S6, or its reservation given back
    if (drain_at.size() > 0 && drain_at[0] == cycle) begin
      if (drain_sends[0]) begin
        clean.valid  = 1'b1;
        clean.line   = drain_line[0];
        clean.poison = chance(poison_rate);
        clean.data   = random_line_data();
      end
      release_line(drain_line[0]);
      void'(drain_at.pop_front());
      void'(drain_line.pop_front());
      void'(drain_sends.pop_front());
    end

    if (take_token) begin
      token_busy       = 1'b1;
      token_kind       = kind;
      token_line       = pool_line(index);
      token_at         = cycle + $urandom_range(3, 1);
      line_busy[index] = 1'b1;
      m_query.valid    = 1'b1;
      m_query.line     = token_line;
    end
    if (reserve) begin
      drain_at.push_back(cycle + CleanDelay);
      drain_line.push_back(pool_line(index));
      drain_sends.push_back(chance(85));
      line_busy[index] = 1'b1;
      s_query.valid    = 1'b1;
      s_query.line     = pool_line(index);
    end
  endtask

  task automatic release_line(line_addr_t line);
    for (int unsigned index = 0; index < NumLines; index++) begin
      if (pool_line(index) == line) line_busy[index] = 1'b0;
    end
  endtask

  function automatic bit ntc_free_model();
    return notice_live_count() < NtcDepth;
  endfunction

  // The L2: a write is acknowledged after its beats, or now and then before them, a notice
  // some cycles after its allocation. RSP carries one message a cycle and is never held.
  task automatic drive_l2();
    int candidates[$];
    int pick;
    if (plan_rsp_valid) begin
      rsp_valid = 1'b1;
      rsp       = plan_rsp;
      return;
    end
    if (hold_acks || !chance(rsp_rate)) return;
    for (int unsigned entry = 0; entry < ModelEntries; entry++) begin
      if (wbe[entry].live && wbe[entry].ack_planned && !wbe[entry].acked
          && wbe[entry].ack_at <= cycle) begin
        candidates.push_back(int'(entry));
      end
    end
    for (int unsigned id = 0; id < NtcDepth; id++) begin
      if (ntc[id].live && ntc[id].ack_planned && ntc[id].ack_at <= cycle) begin
        candidates.push_back(ModelEntries + int'(id));
      end
    end
    if (candidates.size() == 0) return;
    pick      = candidates[$urandom_range(candidates.size() - 1)];
    rsp_valid = 1'b1;
    if (pick < ModelEntries) begin
      rsp.op = RSP_WRITE_ACK;
      rsp.id = FabIdW'(WbIdBase + wbe[pick].index);
    end else begin
      rsp.op = RSP_NOTICE_ACK;
      rsp.id = FabIdW'(pick - ModelEntries);
    end
  endtask

  task automatic drive_inputs();
    drive_idle();
    drive_threads(stimulus_on);
    if (stimulus_on) drive_allocations();
    if (plan_evict.valid) begin
      evict         = plan_evict;
      evict_upgrade = plan_evict_upgrade;
    end
    if (plan_clean.valid) clean = plan_clean;

    if (query_on) begin
      if (!s_query.valid && chance(50)) s_query = random_query();
      if (!m_query.valid && chance(50)) m_query = random_query();
      for (int unsigned port = 0; port < 3; port++) begin
        if (chance(50)) srch[port] = random_query();
      end
      if (chance(60)) snp_query = random_query();
      if (chance(60)) snp_mark_query = random_query();
    end
    // S0 and M1 never hold the set of an eviction
    if (evict.valid && s_query.line == evict.line) s_query = '0;
    if (evict.valid && m_query.line == evict.line) m_query = '0;
    if (plan_snoop) snp_query = '{valid: 1'b1, line: plan_snoop_line};
    if (plan_mark) snp_mark_query = '{valid: 1'b1, line: plan_mark_line};
    req_ready  = chance(req_ready_rate);
    wdat_ready = chance(wdat_ready_rate);
    drive_l2();
  endtask

  // ===========================================================================
  // CHECKS OF THE CYCLE
  // ===========================================================================
  // The allocation that evict_i or clean_i asks for, by the victim table
  task automatic read_allocation();
    int slot;
    alloc_kind  = A_NONE;
    alloc_entry = -1;
    if (clean.valid) begin
      alloc_kind = A_WRITECLEAN;
      alloc_line = clean.line;
    end else if (evict.valid) begin
      alloc_line = evict.line;
      if (evict.state.mesi == MESI_M) alloc_kind = A_WRITEBACK;
      else if ((evict.state.r == '0 || evict.marks != '0) && !evict_upgrade) alloc_kind = A_NOTICE;
      else alloc_kind = A_NOTHING;
    end
    check(!(clean.valid && evict.valid), "testbench: clean_i and evict_i in one cycle");
    cov_alloc[alloc_kind]++;

    if (alloc_kind == A_WRITEBACK || alloc_kind == A_WRITECLEAN) begin
      check(data_live_count() < WbDepth, "testbench: allocation with no free entry");
      slot = -1;
      for (int unsigned entry = 0; entry < ModelEntries; entry++) begin
        if (!wbe[entry].live) begin
          slot = int'(entry);
          break;
        end
      end
      if (slot < 0) begin
        fail("testbench: model entry pool exhausted");
        alloc_kind = A_NONE;
        return;
      end
      wbe[slot] = '{live: 1'b1, fresh: 1'b1, index: -1, alloc_cycle: cycle, default: '0};
      wbe[slot].line = alloc_line;
      if (alloc_kind == A_WRITECLEAN) begin
        wbe[slot].write_clean = 1'b1;
        wbe[slot].data        = clean.data;
        wbe[slot].poison      = clean.poison;
      end else begin
        wbe[slot].data        = evict.data;
        wbe[slot].poison      = evict.state.poison;
        wbe[slot].keep_sharer = evict.state.r != '0;
        wbe[slot].marks       = evict.marks & ~pulse_mask;
        wbe[slot].held        = evict.marks;
      end
      alloc_entry = slot;
    end else if (alloc_kind == A_NOTICE) begin
      check(ntc_free, "notice allocated while ntc_free_o is low");
      if ($isunknown(ntc_next_id)) begin
        fail("ntc_next_id_o is unknown at a notice allocation");
        alloc_kind = A_NONE;
        return;
      end
      if (ntc[ntc_next_id].live) begin
        fail($sformatf("notice for line %h allocated into live notice entry %0d", alloc_line,
                       ntc_next_id));
      end
      ntc[ntc_next_id] = '{live: 1'b1, fresh: 1'b1, line: alloc_line,
                           marks: evict.marks & ~pulse_mask, held: evict.marks,
                           ack_planned: auto_ack,
                           ack_at: cycle + $urandom_range(lat_max + 10, lat_min + 2)};
      alloc_entry = int'(ntc_next_id);
    end
  endtask

  line_query_t s_pending;  // the S pipe's query of the last cycle
  logic        s_pending_hit;
  line_query_t m_pending;  // the M pipe's query of the last cycle
  logic        m_pending_hit;

  // A line query that may meet the entry allocated in this cycle is not judged
  function automatic bit judged(line_query_t query);
    return query.valid && !(alloc_kind != A_NONE && alloc_line == query.line);
  endfunction

  task automatic check_queries();
    int           entry;
    int           notice;
    bit           any;
    thread_mask_t want;
    thread_mask_t mask;

    // The S and M pipes' answers are for the entries of the next cycle
    if (s_pending.valid) begin
      entry  = data_entry_of(s_pending.line);
      notice = notice_of(s_pending.line);
      // A line with only a notice entry is never drained, so either answer is taken
      if (notice < 0 || entry >= 0) begin
        check(s_pending_hit == (entry >= 0),
              $sformatf("s_hit_o was %0d for line %h", s_pending_hit, s_pending.line));
      end
    end
    s_pending     = judged(s_query) ? s_query : '0;
    s_pending_hit = s_hit;
    if (m_pending.valid) begin
      any = data_entry_of(m_pending.line) >= 0 || notice_of(m_pending.line) >= 0;
      check(m_pending_hit == any, $sformatf("m_hit_o was %0d for line %h", m_pending_hit,
                                            m_pending.line));
    end
    m_pending     = judged(m_query) ? m_query : '0;
    m_pending_hit = m_hit;
    for (int unsigned port = 0; port < 3; port++) begin
      if (judged(srch[port])) begin
        any = data_entry_of(srch[port].line) >= 0 || notice_of(srch[port].line) >= 0;
        check(srch_hit[port] == any, $sformatf("srch_hit_o[%0d] is %0d for line %h", port,
                                               srch_hit[port], srch[port].line));
      end
    end

    // Snoop data from a WriteBack or WriteClean entry
    if (judged(snp_query)) begin
      entry = data_entry_of(snp_query.line);
      check(snp_rsp.hit == (entry >= 0), $sformatf("snp_rsp_o.hit is %0d for line %h",
                                                   snp_rsp.hit, snp_query.line));
      if (entry >= 0 && snp_rsp.hit) begin
        check(snp_rsp.data === wbe[entry].data,
              $sformatf("snp_rsp_o.data for line %h differs from the data written", snp_query.line));
        check(snp_rsp.poison == wbe[entry].poison,
              $sformatf("snp_rsp_o.poison is %0d for line %h", snp_rsp.poison, snp_query.line));
        name_entry(entry, 32'(snp_rsp.idx), "snp_rsp_o.idx");
        cov_snoop_data++;
        cov_snoop_poison += wbe[entry].poison;
      end
    end

    // Mark search: a thread pulsing in this cycle reads as not tracking in S1, so its bit is
    // taken either way
    if (judged(snp_mark_query)) begin
      want = marks_of(snp_mark_query.line);
      mask = ~pulse_mask;
      check((snp_mark_rsp & mask) == (want & mask),
            $sformatf("snp_mark_rsp_o is %b for line %h, expected %b", snp_mark_rsp,
                      snp_mark_query.line, want));
      cov_mark_hits += want != '0;
    end
  endtask

  task automatic check_state_outputs();
    int unsigned  free_count;
    bit           any_free;
    thread_mask_t want_held;
    thread_mask_t want_alloc;

    free_count = WbDepth - data_live_count();
    check(wb_free_count == (WbIdW + 1)'(free_count),
          $sformatf("wb_free_count_o is %0d, expected %0d", wb_free_count, free_count));
    check(wb_free == (free_count != 0), $sformatf("wb_free_o is %0d with %0d entries free",
                                                  wb_free, free_count));
    cov_wb_full += free_count == 0;

    any_free = notice_live_count() < NtcDepth;
    check(ntc_free == any_free, $sformatf("ntc_free_o is %0d with %0d notice entries live",
                                          ntc_free, notice_live_count()));
    if (ntc_free && !$isunknown(ntc_next_id)) begin
      check(!(ntc[ntc_next_id].live && !ntc[ntc_next_id].fresh),
            $sformatf("ntc_next_id_o names live notice entry %0d", ntc_next_id));
    end
    cov_ntc_full += !any_free;

    // Held masks: kept from allocation to acknowledgement, whatever the pulses
    want_held = '0;
    for (int unsigned entry = 0; entry < ModelEntries; entry++) begin
      if (wbe[entry].live && !wbe[entry].fresh) begin
        want_held |= wbe[entry].held;
        cov_held_past_pulse += wbe[entry].held != wbe[entry].marks;
      end
    end
    for (int unsigned id = 0; id < NtcDepth; id++) begin
      thread_mask_t want_ntc;
      want_ntc = ntc[id].live && !ntc[id].fresh ? ntc[id].held : '0;
      if (ntc[id].live && !ntc[id].fresh) begin
        want_held |= ntc[id].held;
        cov_held_past_pulse += ntc[id].held != ntc[id].marks;
      end
      check(ntc_marks[id] == want_ntc, $sformatf("ntc_marks_o[%0d] is %b, expected %b", id,
                                                 ntc_marks[id], want_ntc));
    end
    check(held == want_held, $sformatf("held_o is %b, expected %b", held, want_held));

    want_alloc = '0;
    if (alloc_kind == A_WRITEBACK || alloc_kind == A_NOTICE) want_alloc = evict.marks;
    check(mark_alloc == want_alloc, $sformatf("mark_alloc_o is %b, expected %b", mark_alloc,
                                              want_alloc));

    check(!err.valid, $sformatf("err_o reports cause %0d under legal input", err.cause));
    check(!$isunknown({wb_free, wb_free_count, ntc_free, ntc_next_id, req_valid, wdat_valid,
                       held, mark_alloc, err.valid}), "an output is unknown after reset");
  endtask

  // REQ and WDAT: one REQ per entry, then beats 0 and 1, with the entry's own data
  task automatic check_fabric();
    int          entry;
    line_addr_t  line;
    int unsigned index;

    if (req_valid) begin
      line  = req.addr[PaW-1:OffW];
      entry = -1;
      for (int unsigned slot = 0; slot < ModelEntries; slot++) begin
        if (wbe[slot].live && !wbe[slot].req_sent && wbe[slot].line == line) entry = int'(slot);
      end
      if (entry < 0) begin
        fail($sformatf("REQ op %0d id %0d for line %h names no entry waiting to send", req.op,
                       req.id, line));
      end else begin
        check(req.op == (wbe[entry].write_clean ? REQ_WRITE_CLEAN : REQ_WRITE_BACK),
              $sformatf("REQ for line %h has op %0d", line, req.op));
        check(req.addr[OffW-1:0] == '0, $sformatf("REQ address %h is not line aligned",
                                                  req.addr));
        check(req.keep_sharer == wbe[entry].keep_sharer,
              $sformatf("REQ keep_sharer is %0d for line %h", req.keep_sharer, line));
        check(req.marks == wbe[entry].held,
              $sformatf("REQ marks are %b for line %h, held %b", req.marks, line,
                        wbe[entry].held));
        index = int'(req.id) - int'(WbIdBase);
        if (int'(req.id) < int'(WbIdBase) || index >= WbDepth) begin
          fail($sformatf("REQ id %0d is not a writeback id", req.id));
        end else begin
          name_entry(entry, index, "REQ id");
        end
        if (req_ready) begin
          wbe[entry].req_sent = 1'b1;
          if (wbe[entry].write_clean) req_wc_cycles.push_back(cycle);
          else req_wb_cycles.push_back(cycle);
          if (!wbe[entry].write_clean && wbe[entry].held != '0) begin
            req_marked_cycles.push_back(cycle);
            cov_marked_wb++;
          end
          if (auto_ack && chance(early_ack_rate)) begin
            wbe[entry].ack_planned = 1'b1;
            wbe[entry].ack_at      = cycle + $urandom_range(lat_max, lat_min);
          end
          if (trace) $display("trace %0d: REQ op %0d id %0d line %h", cycle, req.op, req.id, line);
        end else begin
          cov_req_stall++;
        end
      end
    end

    if (wdat_valid) begin
      check(!wdat.snoop, "WDAT beat of the writeback buffer has snoop set");
      index = int'(wdat.id) - int'(WbIdBase);
      entry = int'(wdat.id) >= int'(WbIdBase) && index < WbDepth ? entry_with_index(index) : -1;
      if (entry < 0 || !wbe[entry].req_sent) begin
        fail($sformatf("WDAT beat %0d with id %0d has no entry whose REQ was sent", wdat.beat,
                       wdat.id));
      end else begin
        check(!wbe[entry].beat_sent[wdat.beat],
              $sformatf("WDAT beat %0d of line %h sent twice", wdat.beat, wbe[entry].line));
        check(wdat.beat == 1'b0 || wbe[entry].beat_sent[0],
              $sformatf("WDAT beat 1 of line %h before beat 0", wbe[entry].line));
        check(wdat.data === wbe[entry].data[wdat.beat*BeatW+:BeatW],
              $sformatf("WDAT beat %0d of line %h differs from the data written", wdat.beat,
                        wbe[entry].line));
        check(wdat.poison == wbe[entry].poison,
              $sformatf("WDAT beat %0d of line %h has poison %0d", wdat.beat, wbe[entry].line,
                        wdat.poison));
        if (wdat_ready) begin
          wbe[entry].beat_sent[wdat.beat] = 1'b1;
          if (auto_ack && !wbe[entry].ack_planned && wbe[entry].beat_sent[0]
              && wbe[entry].beat_sent[1]) begin
            wbe[entry].ack_planned = 1'b1;
            wbe[entry].ack_at      = cycle + $urandom_range(lat_max, lat_min);
          end
        end else begin
          cov_wdat_stall++;
        end
      end
    end

    for (int unsigned slot = 0; slot < ModelEntries; slot++) begin
      if (wbe[slot].live && !(wbe[slot].beat_sent[0] && wbe[slot].beat_sent[1])) begin
        check(cycle - wbe[slot].alloc_cycle < SendDeadline,
              $sformatf("line %h not sent %0d cycles after its allocation", wbe[slot].line,
                        SendDeadline));
        if (cycle - wbe[slot].alloc_cycle >= SendDeadline) wbe[slot].alloc_cycle = cycle;
        cov_early_ack_held += wbe[slot].acked;
      end
    end
  endtask

  // Each writeback event is counted at most two cycles after its REQ, and never before its
  // allocation
  task automatic check_events();
    int unsigned lower_wb;
    int unsigned lower_wc;
    int unsigned lower_marked;

    for (int unsigned kind = 0; kind < EV_COUNT; kind++) begin
      if (kind == EV_WRITEBACK || kind == EV_WRITECLEAN || kind == EV_RSX_MARKED_WB) begin
        check(ev[kind] <= 1, $sformatf("ev_o[%0d] counts %0d in one cycle", kind, ev[kind]));
      end else begin
        check(ev[kind] == '0, $sformatf("ev_o[%0d] counts %0d, which is not a writeback event",
                                        kind, ev[kind]));
      end
    end
    if (since_reset < 2) return;
    ev_wb_sum     += 32'(ev[EV_WRITEBACK]);
    ev_wc_sum     += 32'(ev[EV_WRITECLEAN]);
    ev_marked_sum += 32'(ev[EV_RSX_MARKED_WB]);
    lower_wb     = 0;
    lower_wc     = 0;
    lower_marked = 0;
    foreach (req_wb_cycles[index]) lower_wb += req_wb_cycles[index] + EventLag < cycle;
    foreach (req_wc_cycles[index]) lower_wc += req_wc_cycles[index] + EventLag < cycle;
    foreach (req_marked_cycles[index]) lower_marked += req_marked_cycles[index] + EventLag < cycle;
    check(ev_wb_sum >= lower_wb && ev_wb_sum <= alloc_wb_count,
          $sformatf("EV_WRITEBACK counted %0d, expected %0d to %0d", ev_wb_sum, lower_wb,
                    alloc_wb_count));
    check(ev_wc_sum >= lower_wc && ev_wc_sum <= alloc_wc_count,
          $sformatf("EV_WRITECLEAN counted %0d, expected %0d to %0d", ev_wc_sum, lower_wc,
                    alloc_wc_count));
    check(ev_marked_sum >= lower_marked && ev_marked_sum <= req_marked_cycles.size(),
          $sformatf("EV_RSX_MARKED_WB counted %0d, expected %0d to %0d", ev_marked_sum,
                    lower_marked, req_marked_cycles.size()));
  endtask

  // ===========================================================================
  // MODEL STEP AT THE CLOCK EDGE
  // ===========================================================================
  task automatic step_model();
    int entry;

    // Acknowledgements: a write frees once its beats are out, a notice at once
    if (rsp_valid) begin
      if (rsp.op == RSP_WRITE_ACK) begin
        entry = int'(rsp.id) >= int'(WbIdBase) ? entry_with_index(int'(rsp.id) - int'(WbIdBase)) : -1;
        check(entry >= 0 && wbe[entry].req_sent && !wbe[entry].acked,
              $sformatf("testbench: write acknowledgement of id %0d with no write out", rsp.id));
        if (entry >= 0) begin
          wbe[entry].acked = 1'b1;
          if (!(wbe[entry].beat_sent[0] && wbe[entry].beat_sent[1])) cov_early_ack++;
        end
      end else if (rsp.op == RSP_NOTICE_ACK) begin
        check(ntc[rsp.id[NtcIdW-1:0]].live,
              $sformatf("testbench: notice acknowledgement of free id %0d", rsp.id));
        ntc[rsp.id[NtcIdW-1:0]].live = 1'b0;
        for (int unsigned id = 0; id < NtcDepth; id++) begin
          cov_ntc_reuse += ntc[id].live && id != 32'(rsp.id);
        end
      end
    end
    for (int unsigned slot = 0; slot < ModelEntries; slot++) begin
      if (wbe[slot].live && wbe[slot].acked && wbe[slot].beat_sent[0] && wbe[slot].beat_sent[1]) begin
        wbe[slot].live = 1'b0;
      end
    end

    // Pulses clear marks but not held masks
    for (int unsigned slot = 0; slot < ModelEntries; slot++) begin
      wbe[slot].marks &= ~pulse_mask;
      wbe[slot].fresh = 1'b0;
    end
    for (int unsigned id = 0; id < NtcDepth; id++) begin
      ntc[id].marks &= ~pulse_mask;
      ntc[id].fresh = 1'b0;
    end
    if (alloc_kind == A_WRITEBACK) alloc_wb_count++;
    if (alloc_kind == A_WRITECLEAN) alloc_wc_count++;

    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      pulse_q[thread] = decide_now[thread];
      if (decide_now[thread]) commit_q[thread] = commit_now[thread];
      if (begin_now[thread]) active_q[thread] = 1'b1;
      if (decide_now[thread]) active_q[thread] = 1'b0;
      begin_now[thread]  = 1'b0;
      decide_now[thread] = 1'b0;
    end
  endtask

  task automatic clear_model();
    foreach (wbe[entry]) wbe[entry] = '{index: -1, default: '0};
    foreach (ntc[id]) ntc[id] = '{default: '0};
    foreach (line_busy[line]) line_busy[line] = 1'b0;
    token_busy = 1'b0;
    drain_at.delete();
    drain_line.delete();
    drain_sends.delete();
    req_wb_cycles.delete();
    req_wc_cycles.delete();
    req_marked_cycles.delete();
    alloc_wb_count = 0;
    alloc_wc_count = 0;
    ev_wb_sum      = 0;
    ev_wc_sum      = 0;
    ev_marked_sum  = 0;
    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      active_q[thread]   = 1'b0;
      pulse_q[thread]    = 1'b0;
      commit_q[thread]   = 1'b0;
      begin_now[thread]  = 1'b0;
      decide_now[thread] = 1'b0;
      commit_now[thread] = 1'b0;
    end
  endtask

  // ===========================================================================
  // CYCLE
  // ===========================================================================
  // Every cycle runs in this one process, because Verilator expands a task at each of its
  // calls. The test process plans the next cycle and waits for cycle_done.
  event cycle_done;

  initial begin
    forever begin
      @(negedge clk);
      if (!rst_n) begin
        drive_idle();
        since_reset = 0;
        s_pending   = '0;
        m_pending   = '0;
      end else begin
        drive_inputs();
        #1;
        read_allocation();
        check_state_outputs();
        check_queries();
        check_fabric();
        check_events();
        if (plan_snoop) begin
          check(snp_rsp.hit == plan_snoop_hit,
                $sformatf("directed: snoop of line %h hit %0d, expected %0d", plan_snoop_line,
                          snp_rsp.hit, plan_snoop_hit));
        end
        if (plan_mark) begin
          check(snp_mark_rsp == plan_mark_want,
                $sformatf("directed: mark search of line %h gives %b, expected %b",
                          plan_mark_line, snp_mark_rsp, plan_mark_want));
        end
        step_model();
        since_reset++;
      end
      plan_snoop         = 1'b0;
      plan_mark          = 1'b0;
      plan_evict         = '0;
      plan_evict_upgrade = 1'b0;
      plan_clean         = '0;
      plan_rsp_valid     = 1'b0;
      plan_rsp           = '0;
      cycle++;
      if (cycle > WatchdogCycles) begin
        $display("TEST FAILED: watchdog, %0d cycles", cycle);
        $finish;
      end
      ->cycle_done;
    end
  end

  task automatic tick();
    @(cycle_done);
  endtask

  task automatic idle(int unsigned cycles);
    repeat (cycles) tick();
  endtask

  // Reset for some cycles, with the model and the L2 port cleared as the design is
  task automatic reset_for(int unsigned cycles);
    if (data_live_count() + notice_live_count() > 0) cov_reset_live++;
    rst_n = 1'b0;
    clear_model();
    idle(cycles);
    rst_n = 1'b1;
  endtask

  task automatic drain(string phase);
    int unsigned waited = 0;
    alloc_new   = 1'b0;
    hold_acks   = 1'b0;
    auto_ack    = 1'b1;
    if (req_ready_rate < 30) req_ready_rate = 30;
    if (wdat_ready_rate < 30) wdat_ready_rate = 30;
    // Writes whose beats are out and notices still wait for an acknowledgement plan
    for (int unsigned slot = 0; slot < ModelEntries; slot++) begin
      if (wbe[slot].live && wbe[slot].req_sent && !wbe[slot].ack_planned) begin
        wbe[slot].ack_planned = 1'b1;
        wbe[slot].ack_at      = cycle + lat_min;
      end
    end
    for (int unsigned id = 0; id < NtcDepth; id++) begin
      if (ntc[id].live && !ntc[id].ack_planned) begin
        ntc[id].ack_planned = 1'b1;
        ntc[id].ack_at      = cycle + lat_min;
      end
    end
    while (!model_empty() && waited < DrainCycles) begin
      tick();
      waited++;
      for (int unsigned slot = 0; slot < ModelEntries; slot++) begin
        if (wbe[slot].live && wbe[slot].req_sent && !wbe[slot].ack_planned) begin
          wbe[slot].ack_planned = 1'b1;
          wbe[slot].ack_at      = cycle + lat_min;
        end
      end
    end
    if (!model_empty()) begin
      fail($sformatf("%s: %0d writeback and %0d notice entries still live after %0d cycles",
                     phase, data_live_count(), notice_live_count(), DrainCycles));
    end
    idle(4);
    check(wb_free_count == (WbIdW + 1)'(WbDepth) && ntc_free && held == '0 && !req_valid
          && !wdat_valid, $sformatf("%s: the buffer is not idle after the drain", phase));
    alloc_new = 1'b1;
  endtask

  // ===========================================================================
  // DIRECTED HELPERS
  // ===========================================================================
  int unsigned fresh_next;

  function automatic line_addr_t fresh_line();
    fresh_next++;
    return LineBase + line_addr_t'(NumLines * 129 + fresh_next * 67);
  endfunction

  task automatic put_victim(line_addr_t line, mesi_e mesi, thread_mask_t r, thread_mask_t marks,
                            bit upgrade, bit poison);
    plan_evict              = '0;
    plan_evict.valid        = 1'b1;
    plan_evict.line         = line;
    plan_evict.set          = line_set(line);
    plan_evict.state.mesi   = mesi;
    plan_evict.state.r      = r;
    plan_evict.state.poison = poison;
    plan_evict.data         = mesi == MESI_M ? random_line_data() : '0;
    plan_evict.marks        = marks;
    plan_evict_upgrade      = upgrade;
    tick();
  endtask

  task automatic put_clean(line_addr_t line, bit poison);
    plan_clean        = '0;
    plan_clean.valid  = 1'b1;
    plan_clean.line   = line;
    plan_clean.poison = poison;
    plan_clean.data   = random_line_data();
    tick();
  endtask

  task automatic ack_write(line_addr_t line);
    int entry = -1;
    for (int unsigned slot = 0; slot < ModelEntries; slot++) begin
      if (wbe[slot].live && wbe[slot].line == line) entry = int'(slot);
    end
    if (entry < 0 || !wbe[entry].req_sent) begin
      fail($sformatf("directed: line %h has no write out to acknowledge", line));
      return;
    end
    plan_rsp_valid = 1'b1;
    plan_rsp.op    = RSP_WRITE_ACK;
    plan_rsp.id    = FabIdW'(WbIdBase + wbe[entry].index);
    tick();
  endtask

  task automatic ack_notice(int unsigned id);
    plan_rsp_valid = 1'b1;
    plan_rsp.op    = RSP_NOTICE_ACK;
    plan_rsp.id    = FabIdW'(id);
    tick();
  endtask

  function automatic int notice_id_of(line_addr_t line);
    for (int unsigned id = 0; id < NtcDepth; id++) begin
      if (ntc[id].live && ntc[id].line == line) return int'(id);
    end
    return -1;
  endfunction

  // Waits until every live write has its REQ and both beats out
  task automatic wait_sent(int unsigned limit);
    int unsigned waited = 0;
    bit          pending = 1'b1;
    while (pending && waited < limit) begin
      pending = 1'b0;
      for (int unsigned slot = 0; slot < ModelEntries; slot++) begin
        if (wbe[slot].live && !(wbe[slot].beat_sent[0] && wbe[slot].beat_sent[1])) pending = 1'b1;
      end
      if (pending) tick();
      waited++;
    end
    check(!pending, $sformatf("directed: writes not sent within %0d cycles", limit));
  endtask

  task automatic begin_thread(int unsigned thread);
    begin_now[thread] = 1'b1;
    tick();
  endtask

  task automatic end_thread(int unsigned thread, bit commit);
    decide_now[thread] = 1'b1;
    commit_now[thread] = commit;
    tick();
    tick();
  endtask

  // ===========================================================================
  // DIRECTED CASES
  // ===========================================================================
  // Every WriteBack entry taken by WriteBacks and WriteCleans, acknowledgements held
  task automatic case_full();
    line_addr_t lines[WbDepth];
    $display("case: full buffer");
    auto_ack        = 1'b0;
    req_ready_rate  = 100;
    wdat_ready_rate = 100;
    for (int unsigned entry = 0; entry < WbDepth; entry++) begin
      lines[entry] = fresh_line();
      if (entry % 2 == 0) put_victim(lines[entry], MESI_M, '0, '0, 1'b0, 1'b0);
      else put_clean(lines[entry], 1'b0);
    end
    idle(2);
    check(!wb_free && wb_free_count == '0, "directed: the buffer is not full after eight writes");
    wait_sent(60);

    // One acknowledgement frees one entry, counted from the next cycle
    ack_write(lines[3]);
    idle(1);
    check(wb_free && wb_free_count == (WbIdW + 1)'(1), "directed: one entry free after its ack");
    put_victim(fresh_line(), MESI_M, 2'b01, '0, 1'b0, 1'b1);
    idle(1);
    check(!wb_free, "directed: the buffer is not full again");
    wait_sent(60);
    for (int unsigned entry = 0; entry < WbDepth; entry++) begin
      if (entry != 3) ack_write(lines[entry]);
    end
    auto_ack = 1'b1;
    drain("full");
  endtask

  // Every notice entry taken, then freed out of order
  task automatic case_notices();
    line_addr_t lines[NtcDepth];
    int         id;
    $display("case: notices");
    auto_ack = 1'b0;
    for (int unsigned entry = 0; entry < NtcDepth; entry++) begin
      lines[entry] = fresh_line();
      put_victim(lines[entry], entry % 2 == 0 ? MESI_E : MESI_S, '0, '0, 1'b0, 1'b0);
    end
    idle(1);
    check(!ntc_free, "directed: notice entries not full after eight notices");
    id = notice_id_of(lines[5]);
    ack_notice(id);
    idle(1);
    check(ntc_free && ntc_next_id == NtcIdW'(id), "directed: the freed notice id is not next");
    id = notice_id_of(lines[2]);
    ack_notice(id);
    put_victim(fresh_line(), MESI_E, '0, '0, 1'b0, 1'b0);
    put_victim(fresh_line(), MESI_S, '0, '0, 1'b0, 1'b0);
    idle(1);
    check(!ntc_free, "directed: notice entries not full after two more notices");
    auto_ack = 1'b1;
    drain("notices");
  endtask

  // Victims that take no entry
  task automatic case_no_entry();
    $display("case: victims without an entry");
    begin_thread(0);
    idle(1);
    put_victim(fresh_line(), MESI_E, 2'b10, '0, 1'b0, 1'b0);  // R, not marked
    put_victim(fresh_line(), MESI_S, '0, '0, 1'b1, 1'b0);  // Upgrade in flight
    put_victim(fresh_line(), MESI_E, 2'b01, 2'b01, 1'b1, 1'b0);  // marked, Upgrade in flight
    idle(1);
    check(ntc_free && wb_free_count == (WbIdW + 1)'(WbDepth) && held == '0,
          "directed: a victim without an entry took one");
    end_thread(0, 1'b1);
    drain("no entry");
  endtask

  // Marks cleared by pulses while the held masks and the messages keep them
  task automatic case_marks();
    line_addr_t line_wb;
    line_addr_t line_ntc;
    line_addr_t line_wc;
    int         id;
    $display("case: marks and held masks");
    auto_ack        = 1'b0;
    req_ready_rate  = 0;
    wdat_ready_rate = 0;
    begin_thread(0);
    begin_thread(1);
    line_wb  = fresh_line();
    line_ntc = fresh_line();
    line_wc  = fresh_line();
    put_victim(line_wb, MESI_M, 2'b11, 2'b11, 1'b0, 1'b0);
    put_victim(line_ntc, MESI_E, 2'b01, 2'b01, 1'b0, 1'b0);
    put_clean(line_wc, 1'b0);
    id = notice_id_of(line_ntc);
    snp_mark_probe(line_wb, 2'b11);
    snp_mark_probe(line_ntc, 2'b01);
    snp_mark_probe(line_wc, 2'b00);

    // Thread 0 aborts: its marks go, the held masks stay
    end_thread(0, 1'b0);
    snp_mark_probe(line_wb, 2'b10);
    snp_mark_probe(line_ntc, 2'b00);
    check(held == 2'b11 && ntc_marks[id] == 2'b01, "directed: a pulse changed the held masks");

    // The WriteBack leaves with both threads
    req_ready_rate  = 100;
    wdat_ready_rate = 100;
    wait_sent(40);
    end_thread(1, 1'b1);
    snp_mark_probe(line_wb, 2'b00);
    check(held == 2'b11, "directed: a commit changed the held masks");
    ack_notice(id);
    idle(1);
    check(held == 2'b11, "directed: held_o lost the WriteBack's threads at the notice ack");
    ack_write(line_wb);
    idle(1);
    check(held == 2'b00, "directed: held_o not clear the cycle after the last ack");
    auto_ack = 1'b1;
    drain("marks");
  endtask

  task automatic snp_mark_probe(line_addr_t line, thread_mask_t want);
    plan_mark      = 1'b1;
    plan_mark_line = line;
    plan_mark_want = want;
    tick();
  endtask

  // Snoop data from WriteBack and WriteClean entries, poisoned or not, until their acks
  task automatic case_snoop();
    line_addr_t line_wb;
    line_addr_t line_wc;
    $display("case: snoop data");
    auto_ack        = 1'b0;
    req_ready_rate  = 40;
    wdat_ready_rate = 40;
    line_wb = fresh_line();
    line_wc = fresh_line();
    put_victim(line_wb, MESI_M, '0, '0, 1'b0, 1'b1);
    put_clean(line_wc, 1'b0);
    for (int unsigned round = 0; round < 20; round++) begin
      snoop_probe(line_wb, 1'b1);
      snoop_probe(line_wc, 1'b1);
      tick();
    end
    wait_sent(200);
    ack_write(line_wb);
    snoop_probe(line_wb, 1'b0);
    snoop_probe(line_wc, 1'b1);
    ack_write(line_wc);
    snoop_probe(line_wc, 1'b0);
    auto_ack = 1'b1;
    drain("snoop");
  endtask

  task automatic snoop_probe(line_addr_t line, bit want);
    plan_snoop      = 1'b1;
    plan_snoop_line = line;
    plan_snoop_hit  = want;
    tick();
  endtask

  // An acknowledgement before the WDAT beats frees the entry only after them
  task automatic case_early_ack();
    line_addr_t line;
    $display("case: acknowledgement before the data");
    auto_ack        = 1'b0;
    req_ready_rate  = 100;
    wdat_ready_rate = 0;
    line = fresh_line();
    put_victim(line, MESI_M, '0, '0, 1'b0, 1'b0);
    while (data_entry_of(line) >= 0 && !wbe[data_entry_of(line)].req_sent) tick();
    idle(2);
    ack_write(line);
    idle(20);
    check(wb_free_count == (WbIdW + 1)'(WbDepth - 1),
          "directed: an entry acknowledged before its data is counted free");
    wdat_ready_rate = 100;
    wait_sent(20);
    idle(2);
    check(wb_free_count == (WbIdW + 1)'(WbDepth), "directed: the acknowledged entry is not free");
    auto_ack = 1'b1;
    drain("early ack");
  endtask

  // Backpressure on REQ and WDAT for a long time, then a reset with every entry live
  task automatic case_stall_reset();
    $display("case: backpressure and reset");
    auto_ack        = 1'b0;
    req_ready_rate  = 0;
    wdat_ready_rate = 0;
    begin_thread(1);
    for (int unsigned entry = 0; entry < WbDepth; entry++) begin
      put_victim(fresh_line(), MESI_M, 2'b10, 2'b10, 1'b0, entry == 2);
      put_victim(fresh_line(), MESI_E, 2'b10, 2'b10, 1'b0, 1'b0);
    end
    idle(200);
    check(wb_free_count == '0 && !ntc_free && held == 2'b10,
          "directed: entries lost while REQ was held");
    reset_for(3);
    idle(1);
    check(wb_free_count == (WbIdW + 1)'(WbDepth) && ntc_free && held == '0 && !req_valid,
          "directed: the buffer is not empty after reset");
    req_ready_rate  = 100;
    wdat_ready_rate = 100;
    auto_ack        = 1'b1;
    idle(20);
    drain("reset");
  endtask

  // ===========================================================================
  // RANDOM PHASES
  // ===========================================================================
  task automatic set_defaults();
    evict_rate      = 30;
    clean_rate      = 30;
    req_ready_rate  = 70;
    wdat_ready_rate = 70;
    rsp_rate        = 60;
    early_ack_rate  = 10;
    lat_min         = 2;
    lat_max         = 60;
    begin_rate      = 10;
    decide_rate     = 3;
    poison_rate     = 10;
    auto_ack        = 1'b1;
    hold_acks       = 1'b0;
    query_on        = 1'b1;
    alloc_new       = 1'b1;
  endtask

  task automatic new_phase();
    evict_rate      = $urandom_range(60, 5);
    clean_rate      = $urandom_range(60, 5);
    req_ready_rate  = chance(20) ? $urandom_range(15, 3) : $urandom_range(100, 30);
    wdat_ready_rate = chance(20) ? $urandom_range(15, 3) : $urandom_range(100, 30);
    rsp_rate        = $urandom_range(100, 20);
    early_ack_rate  = $urandom_range(30, 0);
    lat_min         = $urandom_range(8, 2);
    lat_max         = lat_min + $urandom_range(80, 0);
    decide_rate     = $urandom_range(8, 1);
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

    cycle       = 0;
    checks      = 0;
    errors      = 0;
    reports     = 0;
    fresh_next  = 0;
    since_reset = 0;
    alloc_kind  = A_NONE;
    stimulus_on = 1'b0;
    plan_evict  = '0;
    plan_clean  = '0;
    plan_rsp    = '0;
    plan_rsp_valid     = 1'b0;
    plan_evict_upgrade = 1'b0;
    plan_snoop         = 1'b0;
    plan_mark          = 1'b0;
    foreach (cov_alloc[kind]) cov_alloc[kind] = 0;
    set_defaults();
    clear_model();
    drive_idle();

    rst_n = 1'b0;
    idle(4);
    rst_n = 1'b1;
    idle(4);

    if (mode == "directed") begin
      case_full();
      case_notices();
      case_no_entry();
      case_marks();
      case_snoop();
      case_early_ack();
      case_stall_reset();
    end else begin
      int unsigned next_reset;
      stimulus_on = 1'b1;
      next_reset  = $urandom_range(12000, 5000);
      for (int unsigned index = 0; index < RandomCycles; index++) begin
        if (index % PhaseCycles == 0) new_phase();
        // Acknowledgements held for a while, so that both kinds of entry fill up
        hold_acks = index % PhaseCycles >= PhaseCycles - 400;
        if (index == next_reset) begin
          reset_for($urandom_range(4, 1));
          next_reset = index + $urandom_range(12000, 5000);
        end else begin
          tick();
        end
      end
      drain("random");
    end
    idle(4);

    $display("checks %0d, cycles %0d", checks, cycle);
    $display("cover: WriteBacks %0d, WriteCleans %0d, notices %0d, victims without entry %0d",
             cov_alloc[A_WRITEBACK], cov_alloc[A_WRITECLEAN], cov_alloc[A_NOTICE],
             cov_alloc[A_NOTHING]);
    $display("cover: cycles full %0d, notices full %0d, REQ stalls %0d, WDAT stalls %0d",
             cov_wb_full, cov_ntc_full, cov_req_stall, cov_wdat_stall);
    $display("cover: early acks %0d (%0d cycles waiting for beats), snoop data %0d (%0d poisoned)",
             cov_early_ack, cov_early_ack_held, cov_snoop_data, cov_snoop_poison);
    $display("cover: mark hits %0d, held past a pulse %0d, marked WriteBacks %0d",
             cov_mark_hits, cov_held_past_pulse, cov_marked_wb);
    $display("cover: resets with live entries %0d, notices freed out of order %0d",
             cov_reset_live, cov_ntc_reuse);

    if (cov_wb_full == 0 || cov_ntc_full == 0 || cov_early_ack_held == 0 || cov_snoop_data == 0
        || cov_mark_hits == 0 || cov_held_past_pulse == 0 || cov_marked_wb == 0
        || cov_reset_live == 0 || cov_req_stall == 0 || cov_alloc[A_NOTHING] == 0) begin
      fail("coverage: the run missed a full buffer, an early ack, snoop data, a mark, a reset or a stall");
    end

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d mismatches in %0d checks, first at %s", errors, checks,
               first_error);
    end
    $finish;
  end

  /* verilator lint_on UNUSEDSIGNAL */

endmodule
