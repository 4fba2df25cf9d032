`include "tn_tb_test.svh"

module tn_tb_miss_tests
  import tn_pkg::*;
  import tn_tb_pkg::*;
(
  input logic clk_i
);

`define CORE tn_tb_top.u_core
`define L2 tn_tb_top.u_l2
`define T tn_tb_top.u_tests
`define TXN tn_tb_top.u_txn_tests

  localparam logic [ApbAddrW-1:0] RegPfCtrl = 12'h004;
  localparam logic [ApbAddrW-1:0] RegErrInj = 12'h008;
  localparam logic [ApbAddrW-1:0] RegErrLog = 12'h020;
  localparam logic [ApbAddrW-1:0] RegErrCount = 12'h02C;
  localparam logic [ApbAddrW-1:0] RegErrAddrLo = 12'h024;
  localparam logic [ApbAddrW-1:0] RegErrAddrHi = 12'h028;
  localparam logic [ApbAddrW-1:0] RegIrqStatus = 12'h034;
  localparam logic [31:0] PfOff = 32'h0008_0420;
  localparam logic [31:0] PfNextLine = 32'h0008_0421;

  localparam int unsigned UncachedBound = 1000;  // cycles from a load's first issue to its answer
  localparam int unsigned StorePeriod = 12;
  localparam logic [PaW-1:0] StoreBase = UncachedBase + 48'h10_0000;
  localparam logic [PaW-1:0] LoadBase = UncachedBase + 48'h20_0000;

  `TN_TEST("uncached_load_behind_stores", test_uncached_order(1, 0))
  `TN_TEST("uncached_load_behind_own_stores", test_uncached_order(0, 0))
  `TN_TEST("uncached_loads_both_ports_behind_stores", test_uncached_order(1, 1))
  `TN_TEST("uncached_waiting_loads_in_order", test_uncached_waiting_order())
  `TN_TEST("merge_after_upgrade_snoop", test_merge_after_upgrade_snoop())
  `TN_TEST("merge_on_declined_prefetch", test_merge_on_declined_prefetch())
  `TN_TEST("err_count_uncorr_pair", test_err_count_uncorr_pair())
  `TN_TEST("err_count_misaligned_pair", test_err_count_misaligned_pair())
  `TN_TEST("err_count_misaligned_retire_free", test_err_count_misaligned_retire_free())
  `TN_TEST("err_count_fabric_burst", test_err_count_fabric_burst())
  `TN_TEST("woken_uncorr_logged", test_woken_uncorr_logged())
  `TN_TEST("stride_distance_bound", test_stride_distance('{2, 3}))
  `TN_TEST("stride_distance_bound_unit", test_stride_distance('{1}))
  `TN_TEST("stride_distance_bound_negative", test_stride_distance('{-1, -2, -3}))
  `TN_TEST("uncached_no_prefetch", test_uncached_no_prefetch())

  // ===========================================================================
  // PORT MONITOR
  // ===========================================================================
  // Uncached accesses in the order the ports took them, and uncached REQs in the order they
  // left. A load answered REPLAY is taken again when it is issued again, so only the issue
  // answered MISS or HIT counts.
  typedef struct {
    bit              load;
    logic [PaW-1:0]  addr;  // 8-byte word
    longint unsigned at;
    int              req;  // index in unc_req_log, -1 while unmatched
  } unc_access_t;

  typedef struct {
    int unsigned       port;
    logic [LqIdW-1:0]  lq;
    logic [PaW-1:0]    addr;
    longint unsigned   at;
  } unc_issue_t;

  unc_access_t     unc_taken[$];
  unc_issue_t      unc_issued[$];
  unc_access_t     unc_req_log[$];

  // Loads waiting after a MISS, by LQ id, for the merge-full check
  bit              lq_uncached[LqDepth];
  line_addr_t      lq_line[LqDepth];
  bit              waiting[LqDepth];
  line_addr_t      wait_line[LqDepth];
  longint unsigned wait_end[LqDepth];
  int unsigned     merge_full_seen;
  bit              merge_check;  // set by the tests of this module, or by +MERGE_CHECK for any test

  // Snoop answers by line
  line_addr_t      snoop_line[64];
  longint unsigned snoop_answered_at[line_addr_t];

  // Load errors and bad fabric input by cycle
  longint unsigned error_at[NumLdPorts];
  int unsigned     bad_pairs;  // cycles with a bad RDAT beat and a bad RSP together
  bit              bad_watch;

  // Stride stream under watch: its PC, first line and stride, the index of its last load taken,
  // and the farthest prefetch seen ahead of it
  bit              stride_watch;
  logic [PcW-1:0]  stride_pc;
  line_addr_t      stride_base;
  int              stride_step;
  int              stride_last;
  int              stride_ahead;
  int unsigned     stride_prefetches;
  int unsigned     stride_off_grid;

  // Cacheable requests for the uncached window
  int unsigned     cacheable_unc;

  // Squashed loads stay counted for this long, in case the MSHR frees their slot late
  localparam int unsigned SquashGrace = 16;

  initial begin
    foreach (wait_end[i]) wait_end[i] = 0;
    if ($test$plusargs("MERGE_CHECK")) merge_check = 1;
  end

  function automatic int unsigned waiting_on(line_addr_t line, int unsigned except, longint unsigned since);
    int unsigned n;
    n = 0;
    for (int i = 0; i < LqDepth; i++)
      if (i != except && !lq_uncached[i] && wait_line[i] == line && (waiting[i] || wait_end[i] >= since)) n++;
    return n;
  endfunction

  always @(posedge clk_i) begin
    if (!tn_tb_top.rst_n) begin
      unc_issued.delete();
      foreach (waiting[i]) waiting[i] = 0;
    end else begin
      // UNCACHED ANSWERS OF THE SLOT
      for (int k = 0; k < unc_issued.size(); k++)
        if (unc_issued[k].at + 3 == cycle) begin
          int unsigned p;
          p = unc_issued[k].port;
          if (tn_tb_top.ld_rsp_valid[p] && tn_tb_top.ld_rsp[p].lq_id == unc_issued[k].lq &&
              tn_tb_top.ld_rsp[p].kind inside {LD_MISS, LD_HIT}) begin
            unc_access_t a;
            a.load = 1;
            a.addr = unc_issued[k].addr;
            a.at = unc_issued[k].at;
            a.req = -1;
            unc_taken.push_back(a);
          end
        end
      while (unc_issued.size() != 0 && unc_issued[0].at + 3 <= cycle) void'(unc_issued.pop_front());

      // WAITING LOADS
      for (int p = 0; p < NumLdPorts; p++)
        if (tn_tb_top.ld_cor_valid[p] && waiting[tn_tb_top.ld_cor[p].lq_id]) begin
          waiting[tn_tb_top.ld_cor[p].lq_id] = 0;
          wait_end[tn_tb_top.ld_cor[p].lq_id] = cycle;
        end
      for (int p = 0; p < NumLdPorts; p++)
        if (tn_tb_top.ld_rsp_valid[p]) begin
          int unsigned i;
          i = tn_tb_top.ld_rsp[p].lq_id;
          if (waiting[i]) begin
            waiting[i] = 0;
            wait_end[i] = cycle;
          end
          if (tn_tb_top.ld_rsp[p].kind == LD_MISS) begin
            waiting[i] = 1;
            wait_line[i] = lq_line[i];
          end
        end
      for (int p = 0; p < NumLdPorts; p++)
        if (tn_tb_top.ld_rsp_valid[p] && tn_tb_top.ld_rsp[p].kind == LD_REPLAY &&
            tn_tb_top.ld_rsp[p].replay == RPL_MERGE_FULL) begin
          int unsigned i;
          int unsigned n;
          i = tn_tb_top.ld_rsp[p].lq_id;
          n = waiting_on(lq_line[i], i, cycle > 3 ? cycle - 3 : 0);
          merge_full_seen++;
          if (merge_check && n < MergeMax) begin
            fail($sformatf("LQ %0d of line %h answered RPL_MERGE_FULL with %0d loads waiting on the line", i,
                           lq_line[i], n));
          end
        end
      if (tn_tb_top.sq_valid)
        for (int i = 0; i < LqDepth; i++)
          if (tn_tb_top.sq_mask[i] && waiting[i]) begin
            waiting[i] = 0;
            wait_end[i] = cycle + SquashGrace;
          end

      // ACCESSES TAKEN
      if (tn_tb_top.st_req_valid && tn_tb_top.st_req_ready && tn_tb_top.st_req.uncached) begin
        unc_access_t a;
        a.load = 0;
        a.addr = {tn_tb_top.st_req.addr[PaW-1:3], 3'b000};
        a.at = cycle;
        a.req = -1;
        unc_taken.push_back(a);
      end
      for (int p = 0; p < NumLdPorts; p++)
        if (tn_tb_top.ld_req_valid[p] && tn_tb_top.ld_req_ready[p]) begin
          int unsigned i;
          i = tn_tb_top.ld_req[p].lq_id;
          lq_uncached[i] = tn_tb_top.ld_req[p].uncached;
          lq_line[i] = line_of(tn_tb_top.ld_req[p].addr);
          if (waiting[i]) begin
            waiting[i] = 0;
            wait_end[i] = cycle;
          end
          if (tn_tb_top.ld_req[p].uncached) begin
            unc_issue_t u;
            u.port = p;
            u.lq = tn_tb_top.ld_req[p].lq_id;
            u.addr = {tn_tb_top.ld_req[p].addr[PaW-1:3], 3'b000};
            u.at = cycle;
            unc_issued.push_back(u);
          end
        end

      // ERRORS
      for (int p = 0; p < NumLdPorts; p++)
        if (tn_tb_top.ld_rsp_valid[p] && tn_tb_top.ld_rsp[p].kind == LD_ERROR) error_at[p] = cycle;
      if (bad_watch && tn_tb_top.rdat_valid && tn_tb_top.rsp_valid) bad_pairs++;

      // STRIDE STREAM
      if (stride_watch) begin
        for (int p = 0; p < NumLdPorts; p++)
          if (tn_tb_top.ld_req_valid[p] && tn_tb_top.ld_req_ready[p] && tn_tb_top.ld_req[p].pc == stride_pc) begin
            longint diff;
            diff = longint'(line_of(tn_tb_top.ld_req[p].addr)) - longint'(stride_base);
            if (diff / stride_step > stride_last) stride_last = int'(diff / stride_step);
          end
        if (tn_tb_top.req_valid && tn_tb_top.req.op == REQ_READ_SHARED) begin
          longint diff;
          diff = longint'(line_of(tn_tb_top.req.addr)) - longint'(stride_base);
          if (diff % stride_step != 0) stride_off_grid++;
          else if (diff / stride_step > stride_last) begin
            stride_prefetches++;
            if (int'(diff / stride_step) - stride_last > stride_ahead) stride_ahead = int'(diff / stride_step) - stride_last;
          end
        end
      end
      if (tn_tb_top.req_valid && tn_tb_top.req.addr >= UncachedBase &&
          tn_tb_top.req.op inside {REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_UPGRADE, REQ_WRITE_BACK, REQ_WRITE_CLEAN}) begin
        cacheable_unc++;
        if (cacheable_unc == 1)
          note($sformatf("%s for line %h of the uncached window", tn_tb_top.req.op.name(), line_of(tn_tb_top.req.addr)));
      end

      // SNOOP ANSWERS BY LINE
      if (tn_tb_top.snp_valid) snoop_line[tn_tb_top.snp.id] = tn_tb_top.snp.line;
      if (tn_tb_top.srsp_valid && tn_tb_top.srsp.op == SRSP_SNOOP)
        snoop_answered_at[snoop_line[tn_tb_top.srsp.snp_id]] = cycle;

      // UNCACHED REQS
      if (tn_tb_top.req_valid && tn_tb_top.req.op inside {REQ_READ_UNCACHED, REQ_WRITE_UNCACHED}) begin
        unc_access_t r;
        r.load = tn_tb_top.req.op == REQ_READ_UNCACHED;
        r.addr = {tn_tb_top.req.addr[PaW-1:3], 3'b000};
        r.at = cycle;
        r.req = -1;
        unc_req_log.push_back(r);
      end
    end
  end

  // ===========================================================================
  // UNCACHED ORDER
  // ===========================================================================
  // The stream stops on this flag. It is kept here and not in a task, because Verilator hands a
  // forked process its own copy of the task's variables.
  bit          stream_on;
  thread_t     stream_thread;
  int unsigned stream_count;

  function automatic void unc_clear();
    unc_taken.delete();
    unc_req_log.delete();
  endfunction

  // One uncached store every StorePeriod cycles, each to a line of its own so that none merge
  task automatic store_stream();
    while (stream_on) begin
      logic [PaW-1:0] addr;
      addr = StoreBase + 64 * stream_count;
      `CORE.store(addr, `T.fresh_data(addr, 8'hff), 8'hff, 0, 1, 0, stream_thread);
      stream_count++;
      `T.cycles(StorePeriod);
    end
  endtask

  // Every uncached REQ belongs to one access taken, every access taken left as one REQ, and two
  // accesses taken in different cycles left in that order. Accesses taken in one cycle may
  // leave in either order.
  function automatic void check_uncached_order(string what);
    int unsigned wrong;
    int unsigned unsent;
    for (int r = 0; r < unc_req_log.size(); r++) begin
      int found;
      found = -1;
      foreach (unc_taken[k])
        if (unc_taken[k].req < 0 && unc_taken[k].load == unc_req_log[r].load && unc_taken[k].addr == unc_req_log[r].addr &&
            (found < 0 || unc_taken[k].at < unc_taken[found].at))
          found = k;
      check(found >= 0, $sformatf("%s: %s of %h in cycle %0d belongs to no access taken", what,
                                  unc_req_log[r].load ? "ReadUncached" : "WriteUncached", unc_req_log[r].addr,
                                  unc_req_log[r].at));
      if (found >= 0) unc_taken[found].req = r;
    end
    unsent = 0;
    foreach (unc_taken[k])
      if (unc_taken[k].req < 0) begin
        unsent++;
        if (unsent == 1)
          fail($sformatf("%s: uncached %s of %h taken in cycle %0d never went to the L2", what,
                         unc_taken[k].load ? "load" : "store", unc_taken[k].addr, unc_taken[k].at));
      end
    wrong = 0;
    foreach (unc_taken[a])
      foreach (unc_taken[b])
        if (unc_taken[a].req >= 0 && unc_taken[b].req >= 0 && unc_taken[a].at < unc_taken[b].at &&
            unc_taken[a].req > unc_taken[b].req) begin
          wrong++;
          if (wrong == 1)
            fail($sformatf("%s: uncached %s of %h taken in cycle %0d left after the %s of %h taken in cycle %0d",
                           what, unc_taken[a].load ? "load" : "store", unc_taken[a].addr, unc_taken[a].at,
                           unc_taken[b].load ? "load" : "store", unc_taken[b].addr, unc_taken[b].at));
        end
    checks++;
    note($sformatf("%s: %0d uncached accesses taken, %0d REQs, %0d pairs out of order, %0d never sent", what,
                   unc_taken.size(), unc_req_log.size(), wrong, unsent));
  endfunction

  // An uncached load, or one on each port in the same cycle, is issued while a stream of uncached
  // stores keeps the store buffer from ever being empty. Each load must be answered within the
  // bound, and every access must reach the L2 in the order it was taken.
  task automatic test_uncached_order(bit store_thread, bit two_ports);
    localparam int unsigned Rounds = 6;
    int tags[$];
    longint unsigned start;
    bit stuck;
    merge_check = 1;
    unc_clear();
    stream_thread = thread_t'(store_thread);
    stream_count = 0;
    stream_on = 1;
    fork
      store_stream();
    join_none
    `T.cycles(40);

    stuck = 0;
    for (int round = 0; round < Rounds && !stuck; round++) begin
      tags.delete();
      tags.push_back(`CORE.load(two_ports ? 0 : round % 2, LoadBase + 8 * round, SIZE_8, 0, 1, 0, '0, -1, 0, 0, 0));
      if (two_ports) tags.push_back(`CORE.load(1, LoadBase + 48'h800 + 8 * round, SIZE_8, 0, 1, 0, '0, -1, 0, 0, 0));
      start = cycle;
      foreach (tags[i])
        while (!`CORE.result_ready(tags[i]) && cycle - start < UncachedBound) @(posedge clk_i);
      foreach (tags[i]) begin
        if (!`CORE.result_ready(tags[i])) begin
          stuck = 1;
          fail($sformatf("round %0d: uncached load %0d not answered %0d cycles after its first issue, %0d replays with RPL_SMB so far",
                         round, i, UncachedBound, `CORE.replay_count[RPL_SMB]));
        end else
          check(`CORE.result_kind[tags[i]] == LD_HIT, $sformatf("round %0d: uncached load %0d answered %s", round, i,
                                                               `CORE.result_kind[tags[i]].name()));
      end
      `T.cycles(rnd(2 * StorePeriod));
    end

    // The stream outruns the write acknowledgements, so wait for both threads' buffers to drain
    stream_on = 0;
    start = cycle;
    while (!(tn_tb_top.st_idle && tn_tb_top.st_idle_t1) && cycle - start < 20000) @(posedge clk_i);
    check(tn_tb_top.st_idle && tn_tb_top.st_idle_t1, "the uncached stores did not drain in 20000 cycles");
    `T.wait_quiet();
    check_uncached_order("uncached order");
    note($sformatf("%0d uncached stores of thread %0d, %0d RPL_SMB replays", stream_count, store_thread,
                   `CORE.replay_count[RPL_SMB]));
  endtask

  function automatic bit holds(bit ok, string reason);
    check(ok, reason);
    return ok;
  endfunction

  // The first ReadUncached REQ of a word in the log, or -1
  function automatic int read_index(logic [PaW-1:0] addr);
    foreach (unc_req_log[r]) if (unc_req_log[r].load && unc_req_log[r].addr == addr) return r;
    return -1;
  endfunction

  // The cycle in which the port took the uncached load of a word, or 0
  function automatic longint unsigned load_taken_at(logic [PaW-1:0] addr);
    foreach (unc_taken[k]) if (unc_taken[k].load && unc_taken[k].addr == addr) return unc_taken[k].at;
    return 0;
  endfunction

  // Two uncached stores of one thread are buffered, the second behind the first's write
  // acknowledgement. Thread 0 then issues an uncached load A with LQ id 40 and, 0 to 4 cycles
  // later, a load B with LQ id 4. Both wait behind the stores, and A's ReadUncached must leave
  // first, also when both are taken in one cycle, A on port 0 and B on port 1.
  task automatic test_uncached_waiting_order();
    localparam int unsigned Rounds = 10;
    localparam int unsigned FirstId = 40;
    localparam int unsigned SecondId = 4;
    merge_check = 1;
    for (int round = 0; round < Rounds; round++) begin
      thread_t store_thread;
      int unsigned gap, port_a, port_b;
      logic [PaW-1:0] addr_a, addr_b;
      int tag_a, tag_b;
      int read_a, read_b;
      longint unsigned start, taken_a, taken_b;
      string what;
      store_thread = thread_t'(round % 2);
      gap = round < 8 ? 1 + round / 2 : 0;
      port_a = round < 8 ? (round / 2) % 2 : 0;
      port_b = round < 8 ? round % 2 : 1;
      addr_a = LoadBase + 48'h4000 + 16 * round;
      addr_b = addr_a + 8;
      what = $sformatf("round %0d (stores of thread %0d, B %0d cycles after A, ports %0d and %0d)", round,
                       store_thread, gap, port_a, port_b);
      `T.wait_quiet();
      unc_clear();

      for (int k = 0; k < 2; k++) begin
        logic [PaW-1:0] addr;
        addr = StoreBase + 48'h8000 + 64 * (2 * round + k);
        `CORE.store(addr, `T.fresh_data(addr, 8'hff), 8'hff, 0, 1, 0, store_thread);
      end
      start = cycle;
      while (unc_req_log.size() == 0 && cycle - start < 200) @(posedge clk_i);
      if (!holds(unc_req_log.size() != 0, $sformatf("%s: the first uncached store was not sent", what))) break;

      tag_a = `CORE.load(port_a, addr_a, SIZE_8, 0, 1, 0, '0, FirstId, 0, 0, 0);
      if (gap != 0) `T.cycles(gap);
      tag_b = `CORE.load(port_b, addr_b, SIZE_8, 0, 1, 0, '0, SecondId, 0, 0, 0);
      start = cycle;
      while (!(`CORE.result_ready(tag_a) && `CORE.result_ready(tag_b)) && cycle - start < UncachedBound)
        @(posedge clk_i);
      if (!holds(`CORE.result_ready(tag_a) && `CORE.result_ready(tag_b),
                 $sformatf("%s: the loads were not answered in %0d cycles", what, UncachedBound))) break;
      check(`CORE.result_kind[tag_a] == LD_HIT && `CORE.result_kind[tag_b] == LD_HIT,
            $sformatf("%s: the loads answered %s and %s", what, `CORE.result_kind[tag_a].name(),
                      `CORE.result_kind[tag_b].name()));
      while (!(tn_tb_top.st_idle && tn_tb_top.st_idle_t1) && cycle - start < 4000) @(posedge clk_i);
      `T.wait_quiet();

      taken_a = load_taken_at(addr_a);
      taken_b = load_taken_at(addr_b);
      check(taken_a != 0 && taken_b == taken_a + gap,
            $sformatf("%s: the ports took the loads in cycles %0d and %0d", what, taken_a, taken_b));
      read_a = read_index(addr_a);
      read_b = read_index(addr_b);
      check(read_a >= 2 && read_b >= 2, $sformatf("%s: the ReadUncached REQs are number %0d and %0d, not behind both stores",
                                                  what, read_a, read_b));
      check(read_a < read_b, $sformatf("%s: the ReadUncached of B left before that of A", what));
      check_uncached_order(what);
    end
  endtask

  // ===========================================================================
  // MERGES
  // ===========================================================================
  // The L2 model has taken the L1's request of a given kind for the line
  task automatic wait_l2_op(input line_addr_t line, input l2_op_e kind, output bit seen);
    longint unsigned start;
    start = cycle;
    seen = 0;
    while (!seen && cycle - start < 1000) begin
      foreach (`L2.ops[i]) if (`L2.ops[i].agent == AgentDut && `L2.ops[i].kind == kind && line_of(`L2.ops[i].addr) == line) seen = 1;
      if (!seen) @(posedge clk_i);
    end
  endtask

  task automatic expect_merge_counter(string what);
    logic [31:0] value;
    `T.counter(EV_RPL_MERGE_FULL, value);
    check(value == merge_full_seen, $sformatf("%s: EV_RPL_MERGE_FULL reads %0d, %0d RPL_MERGE_FULL responses seen", what,
                                              value, merge_full_seen));
  endtask

  // A load waits on the line and is answered in the end, with no RPL_MERGE_FULL on the way
  task automatic expect_merged(input int tag, input int unsigned merge_before, input string what);
    longint unsigned start;
    start = cycle;
    while (!`CORE.result_ready(tag) && cycle - start < 2000) @(posedge clk_i);
    check(`CORE.replay_count[RPL_MERGE_FULL] == merge_before,
          $sformatf("%s: the load was answered RPL_MERGE_FULL %0d times", what,
                    `CORE.replay_count[RPL_MERGE_FULL] - merge_before));
    if (!`CORE.result_ready(tag)) begin
      fail($sformatf("%s: the load got no final answer in 2000 cycles", what));
      return;
    end
    check(`CORE.result_kind[tag] == LD_HIT && `CORE.result_woke.exists(tag),
          $sformatf("%s: the load answered %s%s, expected a MISS and then a HIT", what,
                    `CORE.result_kind[tag].name(), `CORE.result_woke.exists(tag) ? " after waiting" : " with no wait"));
  endtask

  // Line L is held in S and a store to it sends an Upgrade, whose answer the L2 holds. A peer
  // write is ordered first, so the L2 invalidates L with a SnpInvalid and answers the Upgrade
  // with data later. A load of another word of L is taken a few cycles after the snoop's answer,
  // over six offsets, and must merge with the Upgrade.
  task automatic test_merge_after_upgrade_snoop();
    line_addr_t line;
    ld_kind_e kind;
    logic [63:0] data;
    int tag;
    int unsigned merge_before;
    bit seen;
    longint unsigned start;
    merge_check = 1;
    `T.reg_write(RegPfCtrl, PfOff);
    for (int offset = 0; offset < 6; offset++) begin
      string what;
      what = $sformatf("offset %0d", offset);
      line = make_line(70000 + 8 * offset, 40 + offset);

      // Line in S
      `L2.grant_shared_pct = 100;
      `T.load_wait(0, addr_of(line), SIZE_8, kind, data);
      `L2.grant_shared_pct = 30;
      `T.wait_quiet();
      check(`L2.dut_of(line) == MESI_S, $sformatf("%s: line %h is %s at the L2, expected S", what, line,
                                                  mesi_name(`L2.dut_of(line))));

      // Upgrade held
      `L2.latency_min = 300;
      `L2.latency_max = 300;
      `T.st(addr_of(line) + 8, 8'hff);
      wait_l2_op(line, OP_UPGRADE, seen);
      `L2.latency_min = 15;
      `L2.latency_max = 60;
      if (!seen) begin
        fail($sformatf("%s: the store sent no Upgrade", what));
        return;
      end

      // SnpInvalid ordered before the Upgrade
      snoop_answered_at.delete(line);
      void'(`L2.submit(OP_PEER_WRITE, 1, line, 64'hff << 16, rand_line()));
      start = cycle;
      while (!snoop_answered_at.exists(line) && cycle - start < 500) @(posedge clk_i);
      if (!snoop_answered_at.exists(line)) begin
        fail($sformatf("%s: the SnpInvalid of the peer write was not answered", what));
        return;
      end

      `T.cycles(offset);
      merge_before = `CORE.replay_count[RPL_MERGE_FULL];
      tag = `CORE.load(offset % 2, addr_of(line) + 32, SIZE_8);
      expect_merged(tag, merge_before, what);
      `T.wait_quiet();
    end
    expect_merge_counter("after the rounds");
  endtask

  // Thread 0's transaction reads every way of set s. A demand miss of thread 1 on line x of set
  // s - 1 sends a next-line prefetch of x + 1, which must be declined because every way of s is
  // in the read set. The L2 holds the second beat of its answer and lets it go in cycle 0. A
  // demand load of x + 1 of either thread is issued in cycle 0 to 12 and must wait on the fill
  // and be answered in the end.
  task automatic test_merge_on_declined_prefetch();
    line_addr_t reads[$];
    line_addr_t previous;
    line_addr_t target;
    txn_rsp_t rsp;
    longint unsigned start;
    int id;
    int tag;
    int unsigned merge_before;
    int unsigned declined_before;
    int unsigned round;
    merge_check = 1;
    `T.reg_write(RegPfCtrl, PfNextLine);
    `L2.send_stall_pct = 0;
    `L2.interleave = 0;
    declined_before = `L2.declined;
    round = 0;
    for (int thread = 0; thread < 2; thread++)
      for (int offset = 0; offset <= 12; offset++) begin
        string what;
        int unsigned set;
        what = $sformatf("thread %0d offset %0d", thread, offset);
        set = 3 + 4 * round;
        previous = make_line(71000 + 16 * round, set - 1);
        target = previous + 1;
        reads.delete();
        for (int i = 0; i < NumWays; i++) reads.push_back(make_line(71000 + 16 * round + 1 + i, set));
        round++;

        `TXN.tbegin();
        `TXN.read_set_of(reads);

        // Prefetch of x + 1 with its second beat held
        `L2.hold_second_beats = 1;
        void'(`CORE.load(1, addr_of(previous), SIZE_8, 0, 0, 0, '0, -1, 0, 0, 1));
        id = -1;
        start = cycle;
        while (id < 0 && cycle - start < 1000) begin
          foreach (`L2.ops[i])
            if (`L2.ops[i].agent == AgentDut && line_of(`L2.ops[i].addr) == target)
              foreach (`L2.rdat_jobs[k])
                if (`L2.rdat_jobs[k].head.id == `L2.ops[i].id && `L2.rdat_jobs[k].started) id = `L2.ops[i].id;
          @(posedge clk_i);
        end
        if (id < 0) begin
          `L2.hold_second_beats = 0;
          fail($sformatf("%s: no prefetch of the next line started its answer", what));
          return;
        end
        `T.cycles(4);
        `L2.hold_second_beats = 0;
        `T.cycles(offset);

        merge_before = `CORE.replay_count[RPL_MERGE_FULL];
        if (thread == 0) tag = `CORE.load(offset % 2, addr_of(target) + 8, SIZE_8, 1, 0, 0, '0, -1, 0, 0, 0);
        else tag = `CORE.load(offset % 2, addr_of(target) + 8, SIZE_8, 0, 0, 0, '0, -1, 0, 0, 1);
        expect_merged(tag, merge_before, what);
        `T.wait_quiet();
        `TXN.tend(rsp);
        `T.cycles(20);
      end
    note($sformatf("%0d prefetch fills declined", `L2.declined - declined_before));
    check(`L2.declined != declined_before, "no prefetch fill was declined, so the case was not reached");
    expect_merge_counter("after the rounds");
  endtask

  // ===========================================================================
  // ERROR COUNT
  // ===========================================================================
  task automatic log_clear();
    `T.reg_write(RegErrLog, 32'h1);
    `T.cycles(4);
  endtask

  // ERR_COUNT and the counter of the event after a step that gave a known number of reports
  task automatic expect_count(input event_e ev, input logic [31:0] ev_before, input int unsigned reports,
                              input string what);
    logic [31:0] count;
    logic [31:0] ev_now;
    logic [31:0] log;
    `T.cycles(8);
    `T.reg_read(RegErrLog, log);
    `T.reg_read(RegErrCount, count);
    `T.counter(ev, ev_now);
    check(log[0], $sformatf("%s: ERR_LOG reads %h, expected an error logged", what, log));
    check(ev_now - ev_before == reports, $sformatf("%s: %s moved by %0d, expected %0d", what, ev.name(),
                                                   ev_now - ev_before, reports));
    check(count == reports, $sformatf("%s: ERR_COUNT reads %0d, expected %0d", what, count, reports));
  endtask

  // Fills a line through word 4 with a double-bit error planted in word 0 of the install
  task automatic plant_uncorr(line_addr_t line);
    ld_kind_e kind;
    logic [63:0] data;
    `T.reg_write(RegErrInj, 32'h0);
    `T.reg_write(RegErrInj, 32'h2);
    `T.load_wait(0, addr_of(line) + 32, SIZE_8, kind, data);
    check(kind == LD_HIT, $sformatf("the fill of line %h answered %s", line, kind.name()));
    `T.wait_quiet();
  endtask

  // Two lines hold a double-bit error in word 0, in sets of different banks. Their words are
  // loaded on both ports in the same cycle, so two reports of ERR_ECC_UNCORR meet.
  task automatic test_err_count_uncorr_pair();
    line_addr_t lines[2];
    logic [31:0] prior;
    int tags[2];
    bit met;
    merge_check = 1;
    `T.expect_clean_log = 0;
    `T.reg_write(RegPfCtrl, PfOff);
    `CORE.allow_uncorr = 1;
    `CORE.allow_poison = 1;
    met = 0;
    for (int attempt = 0; attempt < 4 && !met; attempt++) begin
      string what;
      what = $sformatf("attempt %0d", attempt);
      for (int i = 0; i < 2; i++) begin
        lines[i] = make_line(72000 + 4 * attempt + i, 16 * attempt + 5 * i + 1);
        plant_uncorr(lines[i]);
      end
      `T.reg_write(RegErrInj, 32'h0);
      log_clear();
      `T.counter(EV_ECC_UNCORR, prior);
      for (int p = 0; p < NumLdPorts; p++) tags[p] = `CORE.load(p, addr_of(lines[p]), SIZE_8);
      while (!`CORE.result_ready(tags[0]) || !`CORE.result_ready(tags[1])) @(posedge clk_i);
      if (`CORE.result_kind[tags[0]] != LD_ERROR || `CORE.result_kind[tags[1]] != LD_ERROR ||
          error_at[0] != error_at[1]) begin
        note($sformatf("%s: the loads answered %s and %s in cycles %0d and %0d, not two errors together", what,
                       `CORE.result_kind[tags[0]].name(), `CORE.result_kind[tags[1]].name(), error_at[0],
                       error_at[1]));
        `T.wait_quiet();
        continue;
      end
      met = 1;
      check(`CORE.result_err[tags[0]] == LDERR_UNCORR && `CORE.result_err[tags[1]] == LDERR_UNCORR,
            $sformatf("%s: the loads failed with %s and %s, expected LDERR_UNCORR", what,
                      `CORE.result_err[tags[0]].name(), `CORE.result_err[tags[1]].name()));
      expect_count(EV_ECC_UNCORR, prior, 2, what);
    end
    check(met, "the two uncorrectable loads never failed in the same cycle");
    log_clear();
    `T.wait_quiet();
  endtask

  // ERR_INJ.DATA = 2 puts a double-bit error into word 0 of the next line filled. Loads of words 0
  // and 4 of an absent line, by thread 0 or 1 on both ports in one cycle, are answered MISS, and
  // the one of word 0 fails with LDERR_UNCORR when the install wakes it. Its error must be
  // logged as ERR_ECC_UNCORR with the line's address, counted once in ERR_COUNT and
  // EV_ECC_UNCORR, and raise IRQ_STATUS.ERR.
  task automatic test_woken_uncorr_logged();
    localparam int unsigned Rounds = 4;
    merge_check = 1;
    `T.expect_clean_log = 0;
    `T.reg_write(RegPfCtrl, PfOff);
    `CORE.allow_uncorr = 1;
    `CORE.allow_poison = 1;
    for (int round = 0; round < Rounds; round++) begin
      line_addr_t line;
      thread_t thread;
      int unsigned bad_port;
      int tags[NumLdPorts];
      logic [31:0] prior, log, lo, hi, irq;
      bit waited;
      longint unsigned start;
      string what;
      thread = thread_t'(round % 2);
      bad_port = round / 2;
      line = make_line(72400 + round, 20 + 3 * round);
      what = $sformatf("round %0d (thread %0d, word 0 on port %0d)", round, thread, bad_port);

      `T.wait_quiet();
      `T.reg_write(RegErrInj, 32'h0);
      `T.reg_write(RegErrInj, 32'h2);
      log_clear();
      `T.reg_write(RegIrqStatus, 32'hffff_ffff);
      `T.counter(EV_ECC_UNCORR, prior);
      for (int p = 0; p < NumLdPorts; p++)
        tags[p] = `CORE.load(p, addr_of(line) + (p == bad_port ? 0 : 32), SIZE_8, 0, 0, 0, '0, -1, 0, 0, thread);
      waited = 0;
      start = cycle;
      while (!(`CORE.result_ready(tags[0]) && `CORE.result_ready(tags[1])) && cycle - start < 1000) begin
        if (`CORE.is_waiting(tags[0]) && `CORE.is_waiting(tags[1])) waited = 1;
        @(posedge clk_i);
      end
      `T.reg_write(RegErrInj, 32'h0);
      if (!holds(`CORE.result_ready(tags[0]) && `CORE.result_ready(tags[1]),
                 $sformatf("%s: the loads were not answered in 1000 cycles", what))) break;
      check(waited, $sformatf("%s: the loads did not both wait after MISS", what));
      check(`CORE.result_kind[tags[bad_port]] == LD_ERROR && `CORE.result_err[tags[bad_port]] == LDERR_UNCORR,
            $sformatf("%s: the load of word 0 answered %s %s", what, `CORE.result_kind[tags[bad_port]].name(),
                      `CORE.result_err[tags[bad_port]].name()));
      expect_count(EV_ECC_UNCORR, prior, 1, what);
      `T.reg_read(RegErrLog, log);
      `T.reg_read(RegErrAddrLo, lo);
      `T.reg_read(RegErrAddrHi, hi);
      `T.reg_read(RegIrqStatus, irq);
      check(log[12:8] == 5'(ERR_ECC_UNCORR) && log[18:16] == 3'd0 && log[24] == thread,
            $sformatf("%s: ERR_LOG reads %h, expected ERR_ECC_UNCORR from the load-store unit, thread %0d", what,
                      log, thread));
      check({hi[15:0], lo} == addr_of(line), $sformatf("%s: ERR_ADDR reads %h, expected the line address %h", what,
                                                       {hi[15:0], lo}, addr_of(line)));
      check(irq[0], $sformatf("%s: IRQ_STATUS reads %h, ERR clear", what, irq));
    end
    log_clear();
    `T.reg_write(RegIrqStatus, 32'hffff_ffff);
    `T.wait_quiet();
  endtask

  // Two misaligned loads on both ports in one cycle
  task automatic test_err_count_misaligned_pair();
    logic [31:0] prior;
    int tags[2];
    merge_check = 1;
    `T.expect_clean_log = 0;
    for (int round = 0; round < 4; round++) begin
      string what;
      what = $sformatf("round %0d", round);
      log_clear();
      `T.counter(EV_BAD_CORE, prior);
      for (int p = 0; p < NumLdPorts; p++)
        tags[p] = `CORE.load(p, addr_of(make_line(72100 + round, 10 * p + round)) + 1 + 2 * round, SIZE_8);
      while (!`CORE.result_ready(tags[0]) || !`CORE.result_ready(tags[1])) @(posedge clk_i);
      check(error_at[0] == error_at[1], $sformatf("%s: the misaligned loads failed in cycles %0d and %0d", what,
                                                  error_at[0], error_at[1]));
      expect_count(EV_BAD_CORE, prior, 2, what);
    end
    log_clear();
  endtask

  // A misaligned load, and a retire of a free LQ id swept over the cycles around its ERROR
  // response. Every round must count both reports.
  task automatic test_err_count_misaligned_retire_free();
    localparam int unsigned LoadId = 5;
    localparam int unsigned FreeId = 60;
    logic [31:0] prior;
    int tag;
    merge_check = 1;
    `T.expect_clean_log = 0;
    `CORE.hold_retire = 1;
    for (int offset = 0; offset < 7; offset++) begin
      string what;
      what = $sformatf("retire %0d cycles after the load", offset);
      `T.wait_quiet();
      log_clear();
      `T.counter(EV_BAD_CORE, prior);
      tag = `CORE.load(offset % 2, addr_of(make_line(72200 + offset, offset)) + 4, SIZE_8, 0, 0, 0, '0, LoadId);
      `T.cycles(offset);
      `CORE.retire_now(FreeId);
      while (!`CORE.result_ready(tag)) @(posedge clk_i);
      `CORE.retire_now(LoadId);
      expect_count(EV_BAD_CORE, prior, 2, what);
    end
    `CORE.hold_retire = 0;
    log_clear();
  endtask

  // Four RDAT beats and four write acknowledgements with ids that have nothing outstanding, one of
  // each in every cycle for four cycles
  task automatic test_err_count_fabric_burst();
    logic [31:0] prior;
    merge_check = 1;
    `T.expect_clean_log = 0;
    `T.reg_write(RegPfCtrl, PfOff);
    `L2.send_stall_pct = 0;
    for (int round = 0; round < 3; round++) begin
      string what;
      what = $sformatf("round %0d", round);
      `T.wait_quiet();
      log_clear();
      `T.counter(EV_BAD_FABRIC, prior);
      bad_pairs = 0;
      bad_watch = 1;
      for (int i = 0; i < 4; i++) begin
        `L2.inject_free_rdat(FabIdW'(16 + i), 1'(i % 2), MESI_E);
        `L2.inject_rsp(RSP_WRITE_ACK, FabIdW'(20 + i));
      end
      while (`L2.free_rdat.size() != 0 || `L2.raw_rsp.size() != 0) @(posedge clk_i);
      `T.cycles(2);
      bad_watch = 0;
      check(bad_pairs == 4, $sformatf("%s: a bad beat and a bad acknowledgement met in %0d cycles, expected 4", what,
                                      bad_pairs));
      expect_count(EV_BAD_FABRIC, prior, 8, what);
    end
    log_clear();
    `T.after_bad_input();
  endtask

  // ===========================================================================
  // PREFETCH
  // ===========================================================================
  function automatic logic [31:0] pf_ctrl(bit nextline, bit stride, int unsigned degree, int unsigned distance);
    return {3'b000, 5'(distance), 3'b000, 5'd8, 3'b000, 5'd4, 1'b0, 3'(degree), 2'b00, stride, nextline};
  endfunction

  // One load PC reads 40 lines at a fixed stride, each load taken after the answer to the one
  // before. No prefetch may be more than max(DISTANCE, DEGREE) strides ahead of the last load
  // taken, for every degree from 1 to 4 and distance from 1 to 8. NEXTLINE is off, so every
  // prefetch of the region comes from the stride entry.
  task automatic test_stride_distance(int strides[$]);
    localparam int unsigned Loads = 40;
    int unsigned run;
    int unsigned over;
    merge_check = 1;
    run = 0;
    over = 0;
    foreach (strides[k])
      for (int degree = 1; degree <= 4; degree++)
        for (int distance = 1; distance <= 8; distance++) begin
          string what;
          int bound;
          what = $sformatf("stride %0d degree %0d distance %0d", strides[k], degree, distance);
          bound = distance > degree ? distance : degree;
          `T.reg_write(RegPfCtrl, pf_ctrl(0, 1, degree, distance));
          stride_pc = PcW'(48'h7_0000 + 64 * run);
          stride_step = strides[k];
          stride_base = make_line(80000 + 8 * run, 0) + (strides[k] < 0 ? line_addr_t'(3 * Loads) : '0);
          stride_last = -1;
          stride_ahead = 0;
          stride_prefetches = 0;
          stride_off_grid = 0;
          stride_watch = 1;
          run++;
          for (int i = 0; i < Loads; i++) begin
            int tag;
            line_addr_t line;
            line = line_addr_t'(longint'(stride_base) + longint'(i) * longint'(strides[k]));
            tag = `CORE.load(i % 2, addr_of(line) + 8 * (i % 8), SIZE_8, 0, 0, 0, stride_pc);
            while (!`CORE.result_ready(tag)) @(posedge clk_i);
          end
          `T.wait_quiet();
          stride_watch = 0;
          note($sformatf("%s: %0d prefetches, farthest %0d strides ahead of the last load, bound %0d, %0d off the stride",
                         what, stride_prefetches, stride_ahead, bound, stride_off_grid));
          check(stride_prefetches != 0, $sformatf("%s: no prefetch on the stride, so the bound was not exercised", what));
          if (stride_ahead > bound) over++;
          check(stride_ahead <= bound, $sformatf("%s: a prefetch reached %0d strides ahead of the last load, bound %0d",
                                                 what, stride_ahead, bound));
        end
    note($sformatf("%0d of %0d combinations went past the bound", over, run));
  endtask

  // Twenty-four uncached loads in a window that no cached access touches, twelve of them from one
  // PC three lines apart, with PF_CTRL at its reset value. No cacheable request may name the
  // window.
  task automatic test_uncached_no_prefetch();
    localparam logic [PaW-1:0] Window = UncachedBase + 48'h30_0000;
    ld_kind_e kind;
    logic [63:0] data;
    logic [31:0] ctrl;
    merge_check = 1;
    `T.reg_read(RegPfCtrl, ctrl);
    check(ctrl == 32'h0808_0443, $sformatf("PF_CTRL reads %h, expected its reset value 0808_0443", ctrl));
    cacheable_unc = 0;
    for (int i = 0; i < 24; i++) begin
      int tag;
      logic [PaW-1:0] addr;
      logic [PcW-1:0] pc;
      if (i % 2 == 0) begin
        addr = Window + 64 * 3 * (i / 2) + 8;
        pc = PcW'(48'h9_0000);
      end else begin
        addr = Window + 48'h2000 + 64 * rnd(64) + 8 * rnd(8);
        pc = PcW'(48'h9_1000 + 4 * i);
      end
      tag = `CORE.load(i % 2, addr, SIZE_8, 0, 1, 0, pc);
      while (!`CORE.result_ready(tag)) @(posedge clk_i);
      check(`CORE.result_kind[tag] == LD_HIT, $sformatf("uncached load %0d answered %s", i,
                                                        `CORE.result_kind[tag].name()));
    end
    `T.wait_quiet();
    check(cacheable_unc == 0, $sformatf("%0d cacheable requests named lines of memory read only uncached",
                                        cacheable_unc));
  endtask

endmodule
