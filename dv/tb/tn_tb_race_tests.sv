`include "tn_tb_test.svh"

module tn_tb_race_tests
  import tn_pkg::*;
  import tn_tb_pkg::*;
(
  input logic clk_i
);

`define CORE tn_tb_top.u_core
`define L2 tn_tb_top.u_l2
`define T tn_tb_top.u_tests
`define SMT tn_tb_top.u_smt_tests
`define CYC tn_tb_top.u_cycle_tests
`define ERR tn_tb_top.u_err_tests

  localparam int Near = 3;
  localparam int unsigned Settle = 40;

  `TN_TEST("race_wc_same_line", test_wc_same_line())
  `TN_TEST("race_wc_cross", test_wc_cross())
  `TN_TEST("race_wc_full", test_wc_full())
  `TN_TEST("race_wc_evict", test_wc_evict())
  `TN_TEST("race_retire_evict_port", test_retire_evict_port(0))
  `TN_TEST("race_retire_evict_snoop", test_retire_evict_port(1))
  `TN_TEST("race_spec_safe", test_spec_safe())

  // ===========================================================================
  // PORT MONITOR
  // ===========================================================================
  // The monitor of tn_tb_cycle_tests stamps the transaction, SNP, SRSP, REQ, RSP and RDAT ports
  // and the retires. This one adds the retire port of each id and the squashes, with the same
  // stamps.
  int unsigned     retire_port[LqDepth];
  longint unsigned squash_at[LqDepth];

  always @(posedge clk_i) begin
    for (int r = 0; r < NumRetire; r++)
      if (tn_tb_top.ret_valid[r]) retire_port[tn_tb_top.ret_lq_id[r]] = r;
    if (tn_tb_top.sq_valid)
      for (int i = 0; i < LqDepth; i++) if (tn_tb_top.sq_mask[i]) squash_at[i] = `CYC.now;
  end

  function automatic void arm();
    `CYC.arm();
    foreach (squash_at[i]) squash_at[i] = 0;
    foreach (retire_port[i]) retire_port[i] = 0;
  endfunction

  // ===========================================================================
  // HELPERS
  // ===========================================================================
  function automatic thread_t other(thread_t t);
    return t == 0 ? 1'b1 : 1'b0;
  endfunction

  function automatic longint unsigned abort_at(thread_t t);
    foreach (`CYC.rsp_seen[t][i]) if (`CYC.rsp_seen[t][i].kind == TRSP_ABORT) return `CYC.rsp_seen[t][i].at;
    return 0;
  endfunction

  function automatic cause_e abort_cause(thread_t t);
    foreach (`CYC.rsp_seen[t][i]) if (`CYC.rsp_seen[t][i].kind == TRSP_ABORT) return `CYC.rsp_seen[t][i].cause;
    return CAUSE_NONE;
  endfunction

  function automatic int unsigned aborts(thread_t t);
    return `CYC.count_kind(t, TRSP_ABORT);
  endfunction

  function automatic int unsigned writes_of(line_addr_t line, req_op_e op);
    int unsigned n;
    n = 0;
    foreach (`CYC.reqs[i]) if (`CYC.reqs[i].line == line && `CYC.reqs[i].op == op) n++;
    return n;
  endfunction

  // Cycle of the n-th request of the line with this opcode, or 0
  function automatic longint unsigned nth_req(line_addr_t line, req_op_e op, int unsigned n);
    int unsigned k;
    k = 0;
    foreach (`CYC.reqs[i])
      if (`CYC.reqs[i].line == line && `CYC.reqs[i].op == op) begin
        if (k == n) return `CYC.reqs[i].at;
        k++;
      end
    return 0;
  endfunction

  function automatic logic [FabIdW-1:0] nth_id(line_addr_t line, req_op_e op, int unsigned n);
    int unsigned k;
    k = 0;
    foreach (`CYC.reqs[i])
      if (`CYC.reqs[i].line == line && `CYC.reqs[i].op == op) begin
        if (k == n) return `CYC.reqs[i].id;
        k++;
      end
    return '0;
  endfunction

  // First write acknowledgement of the id at or after the cycle, or 0
  function automatic longint unsigned ack_after(logic [FabIdW-1:0] id, longint unsigned from);
    foreach (`CYC.l2_rsps[i])
      if (`CYC.l2_rsps[i].op == RSP_WRITE_ACK && `CYC.l2_rsps[i].id == id && `CYC.l2_rsps[i].at >= from)
        return `CYC.l2_rsps[i].at;
    return 0;
  endfunction

  function automatic longint unsigned first_write_ack();
    foreach (`CYC.l2_rsps[i]) if (`CYC.l2_rsps[i].op == RSP_WRITE_ACK) return `CYC.l2_rsps[i].at;
    return 0;
  endfunction

  function automatic int unsigned held_writes();
    int unsigned n;
    n = 0;
    foreach (`L2.ops[i])
      if (`L2.ops[i].agent == AgentDut && `L2.ops[i].kind inside {OP_WRITE_BACK, OP_WRITE_CLEAN} &&
          `L2.ops[i].state == ST_WAIT)
        n++;
    return n;
  endfunction

  function automatic void st_txn(input thread_t t, input logic [PaW-1:0] addr);
    `CORE.store({addr[PaW-1:3], 3'b000}, `SMT.fresh(addr, 8'hff), 8'hff, 1, 0, 0, t);
  endfunction

  // A load of the thread on the port that hits and stays unretired
  task automatic park(input thread_t t, input int unsigned port, input logic [PaW-1:0] addr, input bit txn,
                      input string what, output int lq);
    int tag;
    `CORE.park_next = 1;
    tag = `CORE.load(port, addr, SIZE_8, txn, 0, 0, '0, -1, 0, 0, t);
    `CORE.park_next = 0;
    lq = tag >= 0 ? `CORE.lq_of_tag(tag) : -1;
    for (int c = 0; c < 2000 && lq >= 0 && !`CORE.answered_hit(lq); c++) @(posedge clk_i);
    check(lq >= 0 && `CORE.answered_hit(lq), $sformatf("%s: the parked load of %h by thread %0d did not hit", what,
                                                       addr, t));
  endtask

  // Every offset of the window reached by at least one round
  task automatic expect_window(input string sweep, input int unsigned reached[int], input int low, input int high);
    string text;
    text = "";
    for (int d = low; d <= high; d++) begin
      int unsigned n;
      n = reached.exists(d) ? reached[d] : 0;
      text = {text, $sformatf(" %0d:%0d", d, n)};
      check(n != 0, $sformatf("%s: no round reached offset %0d", sweep, d));
    end
    note($sformatf("%s: rounds per offset%s", sweep, text));
  endtask

  // The line leaves no store behind, and both threads read the model's value
  task automatic expect_settled(input line_addr_t line, input string what);
    void'(`L2.submit(OP_PEER_READ, 2, line, '0, '0));
    `SMT.quiet();
    check(!tn_ref_model::has_pending(line), $sformatf("%s: a store to %h never reached the L2", what, line));
    for (int r = 0; r < NumThreads; r++) `CYC.load_hit(thread_t'(r), line, 8, what);
    `SMT.quiet();
  endtask

  // Entries held at the L2 model: WriteCleans of a committed transaction of thread 0, one line a set
  task automatic hold_clean_entries(input int unsigned count, input int unsigned base, input string what);
    line_addr_t lines[$];
    longint unsigned start;
    for (int i = 0; i < int'(count); i++) begin
      lines.push_back(make_line(base + i, 120 + i));
      `SMT.own_line(lines[i]);
    end
    start = cycle;
    while (held_writes() != 0 && cycle - start < 2000) @(posedge clk_i);
    `L2.hold_writes = 1;
    `SMT.tbegin(0);
    foreach (lines[i]) st_txn(0, addr_of(lines[i]) + 32);
    `SMT.tend_commit(0, `SMT.log_size(0), what);
    start = cycle;
    while (held_writes() < count && cycle - start < 2000) @(posedge clk_i);
    check(held_writes() == count, $sformatf("%s: %0d writes held at the L2, expected %0d", what, held_writes(), count));
  endtask

  // ===========================================================================
  // WRITECLEAN WITH THE SAME LINE IN THE WRITEBACK BUFFER
  // ===========================================================================
  // Thread a commits a transactional store to line X in M, so X is M again while its WriteClean
  // waits at the L2. Thread b then stores to X in a new transaction, which needs a second
  // WriteClean of X. The first one's acknowledgement is released -5 to +8 cycles from b's store,
  // and comes no earlier than its own latency allows, so the sweep asks for -3 to +8.
  // A drain on a line with a writeback entry waits for the acknowledgement, so the second
  // WriteClean leaves after it and X sees exactly two. A parked load of the thread other than b
  // read X before the store and must be noticed by b's drain. Both transactions commit, and X
  // then holds both stores.
  // Transactional stores of thread t, planned 8 cycles ahead, with the held writes released
  // offset cycles from the stores, then the commit
  task automatic stores_against_release(input thread_t t, input logic [PaW-1:0] addrs[$],
                                        input int offset, input string what,
                                        output longint unsigned store_plan);
    longint unsigned release_plan;
    `SMT.tbegin(t);
    @(negedge clk_i);
    store_plan = `CYC.now + 8;
    release_plan = store_plan + longint'(offset);
    if (offset < 0) begin
      `CYC.negedge_at(release_plan, what);
      `L2.hold_writes = 0;
      `CYC.negedge_at(store_plan, what);
      foreach (addrs[i]) st_txn(t, addrs[i]);
    end else begin
      `CYC.negedge_at(store_plan, what);
      foreach (addrs[i]) st_txn(t, addrs[i]);
      if (offset != 0) `CYC.negedge_at(release_plan, what);
      `L2.hold_writes = 0;
    end
    `SMT.tend_commit(t, `SMT.log_size(t), what);
    `SMT.fence(t, what);
    `T.cycles(Settle);
  endtask

  task automatic wc_same_line_round(input thread_t a, input thread_t b, input int offset, input int unsigned n,
                                    ref int unsigned reached[int]);
    line_addr_t line;
    int sibling;
    longint unsigned store_plan, first_wc, second_wc, ack_at;
    logic [FabIdW-1:0] first_id;
    string what;
    line = make_line(460000 + n, 5 + n % 110);
    what = $sformatf("wc-same-line threads %0d then %0d, acknowledgement %0d cycles after the store", a, b, offset);
    `SMT.own_line(line);
    arm();
    `L2.hold_writes = 1;
    `SMT.tbegin(a);
    st_txn(a, addr_of(line) + 8);
    `SMT.tend_commit(a, `SMT.log_size(a), what);
    for (int c = 0; c < 500 && writes_of(line, REQ_WRITE_CLEAN) == 0; c++) @(posedge clk_i);
    check(writes_of(line, REQ_WRITE_CLEAN) == 1, $sformatf("%s: %0d WriteCleans of %h after the first commit", what,
                                                          writes_of(line, REQ_WRITE_CLEAN), line));
    first_id = nth_id(line, REQ_WRITE_CLEAN, 0);
    first_wc = nth_req(line, REQ_WRITE_CLEAN, 0);
    park(other(b), other(b), addr_of(line) + 40, 0, what, sibling);

    stores_against_release(b, '{addr_of(line) + 16}, offset, what, store_plan);

    check(`CYC.store_at == store_plan + 2, $sformatf("%s: store taken at %0d, planned %0d", what, `CYC.store_at,
                                                    store_plan + 2));
    ack_at = ack_after(first_id, first_wc);
    check(ack_at != 0, $sformatf("%s: the first WriteClean of %h was never acknowledged", what, line));
    reached[int'(ack_at) - int'(`CYC.store_at)] =
        reached.exists(int'(ack_at) - int'(`CYC.store_at)) ? reached[int'(ack_at) - int'(`CYC.store_at)] + 1 : 1;
    check(writes_of(line, REQ_WRITE_CLEAN) == 2, $sformatf("%s: %0d WriteCleans of %h, expected one per transaction",
                                                          what, writes_of(line, REQ_WRITE_CLEAN), line));
    second_wc = nth_req(line, REQ_WRITE_CLEAN, 1);
    check(second_wc > ack_at, $sformatf("%s: the second WriteClean left at %0d, not after the first one's acknowledgement at %0d",
                                        what, second_wc, ack_at));
    check(writes_of(line, REQ_WRITE_BACK) == 0, $sformatf("%s: %h left as a WriteBack", what, line));
    check(sibling < 0 || `CYC.notice_at[sibling] != 0,
          $sformatf("%s: the parked load of thread %0d read %h before thread %0d's drain wrote it and got no notice",
                    what, other(b), line, b));
    `ERR.release_load(sibling);
    `SMT.quiet();
    expect_settled(line, what);
  endtask

  task automatic test_wc_same_line();
    int unsigned n;
    `CYC.common_setup();
    `L2.latency_min = 15;
    `L2.latency_max = 15;
    n = 0;
    for (int a = 0; a < NumThreads; a++)
      for (int b = 0; b < NumThreads; b++) begin
        int unsigned reached[int];
        for (int offset = -5; offset <= 8; offset++) wc_same_line_round(thread_t'(a), thread_t'(b), offset, n++, reached);
        expect_window($sformatf("wc-same-line threads %0d then %0d", a, b), reached, -3, 8);
      end
    `CYC.clean_knobs();
  endtask

  // ===========================================================================
  // WRITECLEANS OF ONE LINE FROM BOTH THREADS
  // ===========================================================================
  // Both threads are in transactions and store to line X in M, thread b's store -4 to +4 cycles
  // from thread a's, so the second drain is checked around the cycle in which the first one
  // writes and takes a writeback entry for X's WriteClean. The first writer makes X W, and the
  // second drain aborts it (conflict), answers RETRY, finds X invalid and asks for it again
  // while the WriteClean may still wait for its acknowledgement. Both TENDs are sent once the
  // loser has had time to abort: exactly one thread aborts, with cause conflict, and the other
  // commits. The L2 answers in 3 or 15 cycles, so the acknowledgement also meets the second
  // drain's ownership miss. The sweep must see each thread lose.
  task automatic wc_cross_round(input thread_t a, input int offset, input int unsigned latency, input int unsigned n,
                                ref int unsigned losers[int]);
    line_addr_t line;
    thread_t b;
    longint unsigned store_plan;
    txn_rsp_t answer[NumThreads];
    int unsigned marks[NumThreads];
    int unsigned lost;
    string what;
    b = other(a);
    line = make_line(560000 + n, 11 + n % 110);
    what = $sformatf("wc-cross thread %0d first, thread %0d %0d cycles later, latency %0d", a, b, offset, latency);
    `SMT.own_line(line);
    arm();
    for (int t = 0; t < NumThreads; t++) begin
      marks[t] = `SMT.log_size(thread_t'(t));
      `SMT.tbegin(thread_t'(t));
    end
    @(negedge clk_i);
    store_plan = `CYC.now + 8;
    if (offset < 0) begin
      `CYC.negedge_at(store_plan + longint'(offset), what);
      st_txn(b, addr_of(line) + 16);
      `CYC.negedge_at(store_plan, what);
      st_txn(a, addr_of(line) + 8);
    end else begin
      `CYC.negedge_at(store_plan, what);
      st_txn(a, addr_of(line) + 8);
      if (offset != 0) `CYC.negedge_at(store_plan + longint'(offset), what);
      st_txn(b, addr_of(line) + 16);
    end
    `T.cycles(60);
    fork
      `SMT.tend(a, answer[a], marks[a]);
      `SMT.tend(b, answer[b], marks[b]);
    join
    `SMT.fence(a, what);
    `SMT.fence(b, what);
    `T.cycles(Settle);

    lost = 0;
    for (int t = 0; t < NumThreads; t++)
      if (answer[t].kind != TRSP_COMMIT) begin
        lost++;
        losers[offset] = t;
        check(answer[t].kind == TRSP_ABORT && answer[t].cause == CAUSE_CONFLICT,
              $sformatf("%s: thread %0d ended %s %s, expected COMMIT or ABORT (conflict)", what, t,
                        answer[t].kind.name(), answer[t].cause.name()));
        check(`SMT.aborts_since(thread_t'(t), marks[t]) == 1,
              $sformatf("%s: thread %0d gave %0d ABORTs", what, t, `SMT.aborts_since(thread_t'(t), marks[t])));
      end
    check(lost == 1, $sformatf("%s: %0d of the two transactions committed, expected exactly one", what, 2 - lost));
    check(writes_of(line, REQ_WRITE_CLEAN) >= 1 && writes_of(line, REQ_WRITE_CLEAN) <= 2,
          $sformatf("%s: %0d WriteCleans of %h, expected one for each transaction that wrote the line in M", what,
                    writes_of(line, REQ_WRITE_CLEAN), line));
    `CYC.settle(a);
    `CYC.settle(b);
    expect_settled(line, what);
  endtask

  task automatic test_wc_cross();
    int unsigned latencies[2] = '{3, 15};
    int unsigned n;
    `CYC.common_setup();
    n = 0;
    foreach (latencies[k]) begin
      `L2.latency_min = latencies[k];
      `L2.latency_max = latencies[k];
      for (int a = 0; a < NumThreads; a++) begin
        int unsigned losers[int];
        bit seen[NumThreads];
        string text;
        for (int offset = -4; offset <= 4; offset++) wc_cross_round(thread_t'(a), offset, latencies[k], n++, losers);
        seen = '{0, 0};
        text = "";
        foreach (losers[o]) begin
          seen[losers[o]] = 1;
          text = {text, $sformatf(" %0d:thread %0d", o, losers[o])};
        end
        note($sformatf("wc-cross thread %0d first, latency %0d: aborted%s", a, latencies[k], text));
        check(seen[0] && seen[1], $sformatf("wc-cross thread %0d first, latency %0d: the same thread lost every round",
                                            a, latencies[k]));
      end
    end
    `L2.latency_min = 15;
    `L2.latency_max = 60;
    `CYC.clean_knobs();
  endtask

  // ===========================================================================
  // WRITECLEANS WITH THE BUFFER FULL OR ONE ENTRY FREE
  // ===========================================================================
  // Eight or seven WriteCleans wait at the L2. Thread t then stores to three lines in M in one
  // transaction, so three drains each need an entry, and the held writes are released -5 to +8
  // cycles from the first store (-3 to +8 asked). With the buffer full no WriteClean of the three leaves before
  // the first acknowledgement, and with one entry free at most one does. Each line sends exactly
  // one WriteClean, the transaction commits, a load of the other thread parked on the first line
  // is noticed, and the lines hold the stores.
  task automatic wc_full_round(input thread_t t, input int unsigned held, input int offset, input int unsigned n,
                               ref int unsigned reached[int]);
    line_addr_t lines[$];
    int sibling;
    longint unsigned store_plan, first_ack;
    logic [PaW-1:0] addrs[$];
    int unsigned early;
    string what;
    what = $sformatf("wc-full thread %0d, %0d held, release %0d cycles after the store", t, held, offset);
    for (int i = 0; i < 3; i++) begin
      lines.push_back(make_line(470000 + 4 * n + i, 40 + 3 * (n % 20) + i));
      `SMT.own_line(lines[i]);
    end
    hold_clean_entries(held, 480000 + 16 * n, what);
    arm();
    park(other(t), other(t), addr_of(lines[0]) + 48, 0, what, sibling);

    addrs = {};
    foreach (lines[i]) addrs.push_back(addr_of(lines[i]) + 24);
    stores_against_release(t, addrs, offset, what, store_plan);

    first_ack = first_write_ack();
    check(first_ack != 0, $sformatf("%s: no write was acknowledged", what));
    reached[int'(first_ack) - int'(store_plan + 2)] =
        reached.exists(int'(first_ack) - int'(store_plan + 2)) ? reached[int'(first_ack) - int'(store_plan + 2)] + 1 : 1;
    early = 0;
    foreach (lines[i]) begin
      check(writes_of(lines[i], REQ_WRITE_CLEAN) == 1,
            $sformatf("%s: %0d WriteCleans of %h, expected one", what, writes_of(lines[i], REQ_WRITE_CLEAN), lines[i]));
      if (nth_req(lines[i], REQ_WRITE_CLEAN, 0) != 0 && nth_req(lines[i], REQ_WRITE_CLEAN, 0) <= first_ack) early++;
    end
    check(early <= WbDepth - held, $sformatf("%s: %0d WriteCleans left before the first acknowledgement with %0d entries free",
                                             what, early, WbDepth - held));
    check(sibling < 0 || `CYC.notice_at[sibling] != 0,
          $sformatf("%s: the parked load of thread %0d read %h before the drain wrote it and got no notice", what,
                    other(t), lines[0]));
    `ERR.release_load(sibling);
    `SMT.quiet();
    foreach (lines[i]) expect_settled(lines[i], what);
  endtask

  task automatic test_wc_full();
    int unsigned n;
    `CYC.common_setup();
    `L2.latency_min = 15;
    `L2.latency_max = 15;
    n = 0;
    for (int held = WbDepth; held >= WbDepth - 1; held--)
      for (int t = 0; t < NumThreads; t++) begin
        int unsigned reached[int];
        for (int offset = -5; offset <= 8; offset++) wc_full_round(thread_t'(t), held, offset, n++, reached);
        expect_window($sformatf("wc-full thread %0d, %0d held", t, held), reached, -3, 8);
      end
    `CYC.clean_knobs();
  endtask

  // ===========================================================================
  // WRITECLEAN AND A DIRTY EVICTION FOR THE LAST ENTRY
  // ===========================================================================
  // Seven WriteCleans wait at the L2, so one entry is free. Thread t stores to line X in M in a
  // transaction, and a fill into a set of eight dirty lines lands its last beat -4 to +8 cycles
  // from the store, so its victim needs a WriteBack. Exactly one of the two takes the last entry
  // and leaves before the held writes are released, and the other follows the release. The
  // sweep must see both winners.
  task automatic wc_evict_round(input thread_t t, input int offset, input int unsigned n, ref int unsigned winners[int]);
    line_addr_t dirty[$];
    line_addr_t line, incoming, victim;
    int unsigned set;
    int job, tag;
    bit ok;
    longint unsigned store_plan, beat_plan, wc_at, wb_at, start;
    string what;
    set = 10 + 2 * (n % 50);
    what = $sformatf("wc-evict thread %0d, last fill beat %0d cycles after the store", t, offset);
    line = make_line(500000 + n, set + 1);
    for (int i = 0; i < NumWays; i++) begin
      dirty.push_back(make_line(510000 + 16 * n + i, set));
      `SMT.st(0, addr_of(dirty[i]) + 8);
    end
    incoming = make_line(510000 + 16 * n + NumWays, set);
    `SMT.own_line(line);
    hold_clean_entries(WbDepth - 1, 520000 + 16 * n, what);
    arm();
    `SMT.tbegin(t);

    `L2.hold_second_beats = 1;
    tag = `SMT.ld(0, 1, addr_of(incoming));
    `CYC.wait_first_beat(incoming, what, ok);
    @(negedge clk_i);
    store_plan = `CYC.now + 8;
    beat_plan = store_plan + longint'(2 + offset);
    job = `CYC.started_job(incoming);
    if (job >= 0) `L2.rdat_jobs[job].hold_until = beat_plan - 1;
    `L2.hold_second_beats = 0;
    `CYC.negedge_at(store_plan, what);
    st_txn(t, addr_of(line) + 40);
    `T.cycles(150);

    check(`CYC.store_at == store_plan + 2, $sformatf("%s: store taken at %0d, planned %0d", what, `CYC.store_at,
                                                    store_plan + 2));
    check(`CYC.last_beat_at.exists(incoming) && `CYC.last_beat_at[incoming] == beat_plan,
          $sformatf("%s: last beat at %0d, planned %0d", what,
                    `CYC.last_beat_at.exists(incoming) ? `CYC.last_beat_at[incoming] : 0, beat_plan));
    wc_at = nth_req(line, REQ_WRITE_CLEAN, 0);
    wb_at = 0;
    victim = '0;
    foreach (dirty[i])
      if (nth_req(dirty[i], REQ_WRITE_BACK, 0) != 0) begin
        wb_at = nth_req(dirty[i], REQ_WRITE_BACK, 0);
        victim = dirty[i];
      end
    check((wc_at != 0) != (wb_at != 0),
          $sformatf("%s: with one entry free, WriteClean at %0d and WriteBack at %0d before the release", what, wc_at,
                    wb_at));
    if (wc_at != 0 && wb_at == 0)
      check(!`CYC.fill_ack.exists(incoming), $sformatf("%s: the fill landed with no entry for its dirty victim", what));
    winners[offset] = wc_at != 0;

    `L2.hold_writes = 0;
    start = cycle;
    while (!(`CYC.fill_ack.exists(incoming) && `CORE.result_ready(tag)) && cycle - start < 3000) @(posedge clk_i);
    check(`CYC.fill_ack.exists(incoming), $sformatf("%s: the fill never landed after the release", what));
    `SMT.tend_commit(t, `SMT.log_size(t), what);
    `SMT.quiet();
    check(writes_of(line, REQ_WRITE_CLEAN) == 1, $sformatf("%s: %0d WriteCleans of %h, expected one", what,
                                                          writes_of(line, REQ_WRITE_CLEAN), line));
    wb_at = 0;
    foreach (dirty[i]) wb_at += writes_of(dirty[i], REQ_WRITE_BACK);
    check(wb_at == 1, $sformatf("%s: %0d WriteBacks of the dirty set, expected one for the fill's victim", what,
                                wb_at));
    expect_settled(line, what);
    `T.sweep({dirty, incoming});
    `SMT.quiet();
  endtask

  task automatic test_wc_evict();
    int unsigned n;
    `CYC.common_setup();
    `L2.latency_min = 15;
    `L2.latency_max = 15;
    n = 0;
    for (int t = 0; t < NumThreads; t++) begin
      int unsigned winners[int];
      bit seen[2];
      string text;
      for (int offset = -4; offset <= 8; offset++) wc_evict_round(thread_t'(t), offset, n++, winners);
      seen = '{0, 0};
      text = "";
      foreach (winners[o]) begin
        seen[winners[o]] = 1;
        text = {text, $sformatf(" %0d:%s", o, winners[o] ? "WriteClean" : "WriteBack")};
      end
      note($sformatf("wc-evict thread %0d: entry taken first%s", t, text));
      check(seen[0] && seen[1], $sformatf("wc-evict thread %0d: one side took the entry in every round", t));
    end
    `CYC.clean_knobs();
  endtask

  // ===========================================================================
  // RETIRE ON EITHER PORT AND EVICTION
  // ===========================================================================
  // As cyc_retire_evict, with the parked load retired on retire port 0 or 1. For port 1 another
  // parked load of the thread, on a line of another set, retires on port 0 in the same cycle.
  // With snoop set, a peer's SnpInvalid of the victim line is placed so that its check falls in
  // the retire's cycle. The order of that check and the eviction is the set interlock's, so only
  // what holds for both orders is asked: exactly one ABORT, with cause conflict or signature hit,
  // and, when the line left with a victim notice, the retire was of a noticed load (conflict in
  // the cycle after it, ERR_TXN_NOTICED).
  int evict_lag;
  int snoop_lag;

  task automatic calibrate_snoop(input int unsigned n);
    line_addr_t line;
    int lq;
    bit ok;
    longint unsigned release_at, start;
    string what;
    line = make_line(530000 + n, 7);
    what = "snoop calibration";
    `CYC.load_hit(0, line, 0, what);
    `SMT.quiet();
    `SMT.tbegin(0);
    `SMT.make_r(0, line);
    `CYC.hold_peer_write(line, what, ok);
    arm();
    @(negedge clk_i);
    release_at = `CYC.now + 6;
    `CYC.negedge_at(release_at, what);
    `L2.release_snoops();
    `CYC.wait_answer(what);
    start = cycle;
    while (aborts(0) == 0 && cycle - start < 200) @(posedge clk_i);
    check(aborts(0) == 1 && abort_cause(0) == CAUSE_CONFLICT,
          $sformatf("%s: a peer's SnpInvalid of a read-set line gave %0d ABORTs", what, aborts(0)));
    snoop_lag = int'(abort_at(0)) - 1 - int'(`CYC.snoop_at);
    check(snoop_lag > 0 && snoop_lag < 20, $sformatf("%s: snoop check %0d cycles after snp_i", what, snoop_lag));
    note($sformatf("%s: the snoop's check is %0d cycles after snp_i", what, snoop_lag));
    `L2.hold_snoops = 0;
    `CYC.settle(0);
  endtask

  task automatic retire_evict_round(input thread_t t, input int unsigned port, input bit snoop, input int offset,
                                    input bit calibrate, input int unsigned n, ref int unsigned reached[int]);
    line_addr_t lines[$];
    line_addr_t incoming, filler_line;
    int unsigned set;
    int lq, filler, tag, job;
    bit ok;
    longint unsigned release_at, beat_plan, retire_plan, snoop_plan, evict_tick, start;
    int d;
    bit noticed_victim, logged;
    err_e cause;
    thread_t log_thread;
    string what;
    set = 8 + 2 * (n % 56);
    for (int i = 0; i < NumWays; i++) lines.push_back(make_line(540000 + 16 * n + i, set));
    incoming = make_line(540000 + 16 * n + NumWays, set);
    filler_line = make_line(540000 + 16 * n + NumWays + 1, (set + 1) % NumSets);
    what = $sformatf("retire-evict thread %0d port %0d%s, offset %0d%s", t, port, snoop ? " with snoop" : "", offset,
                     calibrate ? " (calibration)" : "");
    foreach (lines[i]) `CYC.load_hit(0, lines[i], 0, what);
    `CYC.load_hit(0, filler_line, 0, what);
    `SMT.quiet();
    `CYC.clear_log();
    `SMT.tbegin(t);
    park(t, t, addr_of(lines[0]) + 16, 1, what, lq);
    filler = -1;
    if (port == 1) park(t, other(t), addr_of(filler_line) + 16, 0, what, filler);
    for (int i = 1; i < NumWays; i++) `CYC.load_hit(0, lines[i], 8, what);
    `T.cycles(10);
    if (lq < 0 || (port == 1 && filler < 0)) begin
      `CYC.settle(t);
      return;
    end
    if (snoop) begin
      `CYC.hold_peer_write(lines[0], what, ok);
    end

    `L2.hold_second_beats = 1;
    arm();
    tag = `SMT.ld(t, 0, addr_of(incoming));
    `CYC.wait_first_beat(incoming, what, ok);
    @(negedge clk_i);
    release_at = `CYC.now + 8;
    beat_plan = release_at + 1;
    job = `CYC.started_job(incoming);
    if (job >= 0) `L2.rdat_jobs[job].hold_until = beat_plan - 1;
    `L2.hold_second_beats = 0;
    retire_plan = calibrate ? beat_plan + 40 : beat_plan + longint'(evict_lag + offset - 2);
    snoop_plan = retire_plan - longint'(snoop_lag);
    if (retire_plan <= `CYC.now || (snoop && snoop_plan <= `CYC.now)) begin
      fail($sformatf("%s: the retire cannot be placed %0d cycles from the eviction", what, offset));
      retire_plan = `CYC.now + 1;
      snoop_plan = retire_plan;
    end
    if (snoop && snoop_plan < retire_plan) begin
      `CYC.negedge_at(snoop_plan, what);
      `L2.release_snoops();
    end
    `CYC.negedge_at(retire_plan, what);
    if (filler >= 0) `CORE.retire_now(filler);
    `CORE.retire_now(lq);
    if (snoop && snoop_plan >= retire_plan) `L2.release_snoops();
    start = cycle;
    while (!(`CYC.fill_ack.exists(incoming) && `CORE.result_ready(tag)) && cycle - start < 2000) @(posedge clk_i);
    if (snoop) `CYC.wait_answer(what);
    start = cycle;
    while (aborts(t) == 0 && cycle - start < 200) @(posedge clk_i);
    `T.cycles(Settle);

    check(`CYC.retire_at[lq] != 0 && retire_port[lq] == port,
          $sformatf("%s: LQ %0d retired at %0d on port %0d, planned port %0d", what, lq, `CYC.retire_at[lq],
                    retire_port[lq], port));
    check(`CYC.last_beat_at.exists(incoming) && `CYC.last_beat_at[incoming] == beat_plan,
          $sformatf("%s: the last beat came at %0d, planned %0d", what,
                    `CYC.last_beat_at.exists(incoming) ? `CYC.last_beat_at[incoming] : 0, beat_plan));
    check(`CYC.fill_ack.exists(incoming), $sformatf("%s: no fill acknowledgement for %h", what, incoming));
    if (snoop)
      check(`CYC.snoop_at + longint'(snoop_lag) == `CYC.retire_at[lq],
            $sformatf("%s: the snoop's check at %0d, the retire at %0d", what, `CYC.snoop_at + longint'(snoop_lag),
                      `CYC.retire_at[lq]));
    
    noticed_victim = `CYC.fill_ack.exists(incoming) && `CYC.fill_ack[incoming].victim_valid &&
                     `CYC.fill_ack[incoming].victim == lines[0];
    `CYC.read_log(logged, cause, log_thread);
    if (calibrate) begin
      check(noticed_victim, $sformatf("%s: the fill did not evict way 0's line %h with a victim notice", what, lines[0]));
      check(`CYC.notice_at[lq] != 0, $sformatf("%s: the unretired load of the victim got no notice", what));
      evict_lag = int'(`CYC.notice_at[lq]) - 1 - int'(beat_plan);
      note($sformatf("%s: the eviction is %0d cycles after the last beat", what, evict_lag));
    end else if (!snoop) begin
      evict_tick = beat_plan + longint'(evict_lag);
      d = int'(`CYC.retire_at[lq]) - int'(evict_tick);
      reached[d] = reached.exists(d) ? reached[d] + 1 : 1;
      if (d >= 0) begin
        // Eviction first, or in the retire's cycle: the retire of a noticed load
        check(noticed_victim, $sformatf("%s: no victim notice of %h, which was not R at its eviction", what, lines[0]));
        check(aborts(t) == 1 && abort_cause(t) == CAUSE_CONFLICT &&
              abort_at(t) == `CYC.retire_at[lq] + 1,
              $sformatf("%s: %0d ABORTs, first %s at %0d, expected one ABORT (conflict) at %0d", what,
                        aborts(t), abort_cause(t).name(), abort_at(t), `CYC.retire_at[lq] + 1));
        check(logged && cause == ERR_TXN_NOTICED && log_thread == t,
              $sformatf("%s: ERR_LOG %0b/%s/thread %0d, expected ERR_TXN_NOTICED of thread %0d", what, logged,
                        cause.name(), log_thread, t));
      end else begin
        // R set before the eviction: no notice, no abort, and the line is still watched
        check(aborts(t) == 0, $sformatf("%s: the retire before the eviction aborted (%s)", what,
                                                             abort_cause(t).name()));
        check(!noticed_victim, $sformatf("%s: a victim notice named %h, a read-set line", what, lines[0]));
        check(`CYC.notice_at[lq] == 0, $sformatf("%s: LQ %0d noticed after its retire", what, lq));
        `SMT.peer_write(lines[0]);
        start = cycle;
        while (aborts(t) == 0 && cycle - start < 2000) @(posedge clk_i);
        
        check(aborts(t) == 1 && abort_cause(t) inside {CAUSE_CONFLICT, CAUSE_SIGNATURE},
              $sformatf("%s: a peer's write of the read-set line gave %0d ABORTs, cause %s", what,
                        aborts(t), abort_cause(t).name()));
      end
    end else begin
      evict_tick = beat_plan + longint'(evict_lag);
      d = int'(`CYC.retire_at[lq]) - int'(evict_tick);
      reached[d] = reached.exists(d) ? reached[d] + 1 : 1;
      check(aborts(t) == 1 && abort_cause(t) inside {CAUSE_CONFLICT, CAUSE_SIGNATURE},
            $sformatf("%s: %0d ABORTs, first cause %s, expected one with cause conflict or signature hit", what,
                      aborts(t), abort_cause(t).name()));
      if (noticed_victim)
        check(abort_cause(t) == CAUSE_CONFLICT && abort_at(t) == `CYC.retire_at[lq] + 1 && logged &&
              cause == ERR_TXN_NOTICED,
              $sformatf("%s: %h left with a victim notice, so the retire was of a noticed load, but the ABORT is %s at %0d (retire %0d) and ERR_LOG holds %s",
                        what, lines[0], abort_cause(t).name(), abort_at(t), `CYC.retire_at[lq], cause.name()));
      if (logged && cause == ERR_TXN_NOTICED && d > 0)
        check(`CYC.notice_at[lq] != 0 && `CYC.notice_at[lq] <= `CYC.retire_at[lq],
              $sformatf("%s: ERR_TXN_NOTICED with no notice of LQ %0d by its retire at %0d", what, lq,
                        `CYC.retire_at[lq]));
      if (`CYC.snoop_answer.exists(`CYC.snoop_id))
        check(!`CYC.snoop_answer[`CYC.snoop_id].shared && !`CYC.snoop_answer[`CYC.snoop_id].data,
              $sformatf("%s: SnpInvalid of a clean line answered shared %0b data %0b", what,
                        `CYC.snoop_answer[`CYC.snoop_id].shared, `CYC.snoop_answer[`CYC.snoop_id].data));
    end
    `L2.hold_snoops = 0;
    `CYC.settle(t);
  endtask

  task automatic test_retire_evict_port(input bit snoop);
    int unsigned n;
    `CYC.common_setup();
    n = 0;
    if (snoop) calibrate_snoop(n++);
    for (int t = 0; t < NumThreads; t++)
      for (int port = 0; port < NumRetire; port++) begin
        int unsigned reached[int];
        int unsigned calibration[int];
        retire_evict_round(thread_t'(t), port, 0, 0, 1, n++, calibration);
        for (int offset = -Near; offset <= Near; offset++)
          retire_evict_round(thread_t'(t), port, snoop, offset, 0, n++, reached);
        expect_window($sformatf("retire-evict thread %0d port %0d%s", t, port, snoop ? " with snoop" : ""), reached,
                      -Near, Near);
      end
    `CYC.clean_knobs();
  endtask

  // ===========================================================================
  // EV_SNP_SPEC_SAFE AGAINST A RETIRE OR SQUASH IN THE CHECK CYCLE
  // ===========================================================================
  // Thread t is in a transaction and a load of t, transactional or plain, has read line X in E
  // and is parked. A peer's SnpShared or SnpInvalid of X is released at a fixed cycle, and the
  // load is retired or squashed -3 to +3 cycles from the snoop's check. Ordered at or before the
  // check, the retire or squash leaves X held by no unretired load, so the snoop is not counted
  // (a transactional retire makes X R instead, and a SnpInvalid then aborts with conflict). After
  // the check the snoop found X held only by an unretired load: EV_SNP_SPEC_SAFE counts one, and
  // nothing aborts at the check. Prefetch is off, so no line is P.
  typedef enum int unsigned {
    RELEASE_TXN_RETIRE,
    RELEASE_PLAIN_RETIRE,
    RELEASE_SQUASH
  } release_e;

  task automatic spec_round(input thread_t t, input release_e how, input bit invalid, input int offset,
                            input int unsigned n, ref int unsigned reached[int]);
    line_addr_t line;
    int lq;
    bit ok;
    longint unsigned release_at, act_plan, act_at, check_tick, start;
    logic [31:0] count_start, count_end;
    int d;
    bit counts;
    string what;
    line = make_line(550000 + n, 9 + n % 110);
    what = $sformatf("spec-safe thread %0d %s, %s, offset %0d", t, how.name(), invalid ? "SnpInvalid" : "SnpShared",
                     offset);
    `CYC.load_hit(0, line, 0, what);
    `SMT.quiet();
    check(`L2.dut_of(line) == MESI_E, $sformatf("%s: line %h is %s, expected E", what, line,
                                                mesi_name(`L2.dut_of(line))));
    `CYC.clear_log();
    `SMT.tbegin(t);
    park(t, t, addr_of(line) + 16, how == RELEASE_TXN_RETIRE, what, lq);
    if (lq < 0) begin
      `CYC.settle(t);
      return;
    end
    if (invalid) `CYC.hold_peer_write(line, what, ok);
    else begin
      `L2.hold_snoops = 1;
      void'(`L2.submit(OP_PEER_READ, 2, line, '0, '0));
      start = cycle;
      while (`L2.snp_queue.size() == 0 && cycle - start < 500) @(posedge clk_i);
      check(`L2.snp_queue.size() != 0, $sformatf("%s: the L2 model sent no snoop for the peer's read", what));
    end
    `T.counter(EV_SNP_SPEC_SAFE, count_start);
    arm();

    @(negedge clk_i);
    release_at = `CYC.now + 6;
    act_plan = release_at + longint'(snoop_lag + offset);
    if (act_plan < release_at) begin
      `CYC.negedge_at(act_plan, what);
      if (how == RELEASE_SQUASH) drop_now(lq);
      else `CORE.retire_now(lq);
      `CYC.negedge_at(release_at, what);
      `L2.release_snoops();
    end else begin
      `CYC.negedge_at(release_at, what);
      `L2.release_snoops();
      if (act_plan != release_at) `CYC.negedge_at(act_plan, what);
      if (how == RELEASE_SQUASH) drop_now(lq);
      else `CORE.retire_now(lq);
    end
    `CYC.wait_answer(what);
    `T.cycles(Settle);
    `T.counter(EV_SNP_SPEC_SAFE, count_end);

    check(`CYC.snoop_at == release_at + 2, $sformatf("%s: snoop on snp_i at %0d, planned %0d", what, `CYC.snoop_at,
                                                    release_at + 2));
    act_at = how == RELEASE_SQUASH ? squash_at[lq] : `CYC.retire_at[lq];
    check(act_at != 0, $sformatf("%s: LQ %0d was never %s", what, lq, how == RELEASE_SQUASH ? "squashed" : "retired"));
    check_tick = `CYC.snoop_at + longint'(snoop_lag);
    d = int'(act_at) - int'(check_tick);
    reached[d] = reached.exists(d) ? reached[d] + 1 : 1;
    counts = d > 0;
    check(count_end - count_start == 32'(counts),
          $sformatf("%s: EV_SNP_SPEC_SAFE moved by %0d, expected %0d with the %s %0d cycles from the snoop's check",
                    what, count_end - count_start, counts, how == RELEASE_SQUASH ? "squash" : "retire", d));
    
    if (how == RELEASE_TXN_RETIRE && invalid && !counts)
      check(aborts(t) == 1 && abort_cause(t) == CAUSE_CONFLICT && abort_at(t) == check_tick + 1,
            $sformatf("%s: %0d ABORTs, first %s at %0d, expected one ABORT (conflict) at %0d for a snoop of an R line",
                      what, aborts(t), abort_cause(t).name(), abort_at(t), check_tick + 1));
    else if (how == RELEASE_TXN_RETIRE && invalid)
      check(aborts(t) == 1 && abort_cause(t) == CAUSE_CONFLICT &&
            abort_at(t) == `CYC.retire_at[lq] + 1,
            $sformatf("%s: %0d ABORTs, first %s at %0d, expected one ABORT (conflict) at %0d for the noticed retire",
                      what, aborts(t), abort_cause(t).name(), abort_at(t),
                      `CYC.retire_at[lq] + 1));
    else
      check(aborts(t) == 0, $sformatf("%s: the snoop aborted thread %0d (%s)", what, t,
                                                           abort_cause(t).name()));
    if (invalid && counts && how != RELEASE_SQUASH)
      check(`CYC.notice_at[lq] > check_tick && `CYC.notice_at[lq] <= act_at,
            $sformatf("%s: LQ %0d noticed at %0d, expected after the check at %0d and by %0d", what, lq,
                      `CYC.notice_at[lq], check_tick, act_at));
    if (!counts) check(`CYC.notice_at[lq] == 0, $sformatf("%s: LQ %0d noticed at %0d, after it left at %0d", what, lq,
                                                          `CYC.notice_at[lq], act_at));
    if (!invalid && `CYC.snoop_answer.exists(`CYC.snoop_id))
      check(`CYC.snoop_answer[`CYC.snoop_id].shared && !`CYC.snoop_answer[`CYC.snoop_id].data,
            $sformatf("%s: SnpShared of a clean line answered shared %0b data %0b", what,
                      `CYC.snoop_answer[`CYC.snoop_id].shared, `CYC.snoop_answer[`CYC.snoop_id].data));
    `L2.hold_snoops = 0;
    `CYC.settle(t);
  endtask

  function automatic void drop_now(input int lq);
    logic [LqDepth-1:0] mask;
    mask = '0;
    mask[lq] = 1'b1;
    `CORE.squash(mask);
  endfunction

  task automatic test_spec_safe();
    int unsigned n;
    release_e kinds[3] = '{RELEASE_TXN_RETIRE, RELEASE_PLAIN_RETIRE, RELEASE_SQUASH};
    `CYC.common_setup();
    n = 0;
    calibrate_snoop(n++);
    foreach (kinds[k])
      for (int invalid = 0; invalid < 2; invalid++)
        for (int t = 0; t < NumThreads; t++) begin
          int unsigned reached[int];
          for (int offset = -Near; offset <= Near; offset++)
            spec_round(thread_t'(t), kinds[k], invalid, offset, n++, reached);
          expect_window($sformatf("spec-safe thread %0d %s %s", t, kinds[k].name(),
                                  invalid ? "SnpInvalid" : "SnpShared"), reached, -Near, Near);
        end
    `CYC.clean_knobs();
  endtask

endmodule
