`include "tn_tb_test.svh"

module tn_tb_waiting_tests
  import tn_pkg::*;
  import tn_tb_pkg::*;
(
  input logic clk_i
);

`define CORE tn_tb_top.u_core
`define CORE1 tn_tb_top.u_core1
`define L2 tn_tb_top.u_l2
`define T tn_tb_top.u_tests

  localparam logic [ApbAddrW-1:0] RegPfCtrl = 12'h004;
  localparam logic [ApbAddrW-1:0] RegErrInj = 12'h008;
  localparam logic [ApbAddrW-1:0] RegErrLog = 12'h020;
  localparam logic [ApbAddrW-1:0] RegErrAddrLo = 12'h024;
  localparam logic [ApbAddrW-1:0] RegErrAddrHi = 12'h028;
  localparam logic [ApbAddrW-1:0] RegErrCount = 12'h02C;
  localparam logic [ApbAddrW-1:0] RegIrqEnable = 12'h030;
  localparam logic [ApbAddrW-1:0] RegIrqStatus = 12'h034;
  localparam logic [31:0] PfOff = 32'h0008_0420;
  localparam int unsigned LsuUnit = 0;

  // The testbench's hang bound. With the L2 model answering within 120 cycles, a load that has no
  // final answer this long after it was taken is taken to be stuck.
  localparam int unsigned LoadBound = 1500;
  localparam logic [PaW-1:0] UncLoadBase = UncachedBase + 48'h50_0000;
  localparam logic [PaW-1:0] UncStoreBase = UncachedBase + 48'h58_0000;

  `TN_TEST("fill_ack_evicted_waiters", test_evicted_waiters(0, 0, 0, '{2}))
  `TN_TEST("fill_ack_evicted_waiters_late", test_evicted_waiters(0, 0, 0, '{3, 4, 5, 6, 7, 8}))
  `TN_TEST("fill_ack_evicted_waiters_swap", test_evicted_waiters(0, 0, 1, '{2, 5, 8}))
  `TN_TEST("fill_ack_evicted_waiters_t1", test_evicted_waiters(1, 1, 0, '{2, 5, 8}))
  `TN_TEST("fill_ack_evicted_waiters_cross", test_evicted_waiters(0, 1, 1, '{2, 6, 9}))
  `TN_TEST("fill_ack_notice_order_8", test_evicted_waiters(0, 0, 0, '{8}))
  `TN_TEST("fill_ack_notice_order_9", test_evicted_waiters(0, 0, 0, '{9}))
  `TN_TEST("fill_ack_mixed", test_mixed(16))
  `TN_TEST("unc_load_order_waiting", test_unc_order(1))
  `TN_TEST("unc_load_order_waiting_own", test_unc_order(0))
  `TN_TEST("err_woken_uncorr", test_woken_uncorr(0))
  `TN_TEST("err_woken_uncorr_t1", test_woken_uncorr(1))

  // ===========================================================================
  // PORT MONITOR
  // ===========================================================================
  // Follows every LQ id from its request to its final answer, every fill from its first beat or
  // grant to its acknowledgement, and the uncached REQs. It runs only while `watching` is set.
  typedef enum int unsigned {
    W_IDLE,
    W_FLIGHT,
    W_WAITING
  } watch_e;

  bit              watching;
  watch_e          watch[LqDepth];
  line_addr_t      watch_line[LqDepth];
  bit              watch_uncached[LqDepth];
  thread_t         watch_thread[LqDepth];
  longint unsigned taken_at[LqDepth];
  longint unsigned missed_at[LqDepth];
  longint unsigned ack_deadline[LqDepth];  // cycle by which a waiter of an acknowledged fill must be answered
  longint unsigned deadline_ack[LqDepth];  // that acknowledgement
  bit              stuck_seen[LqDepth];
  bit              late_seen[LqDepth];  // still waiting past its acknowledgement deadline

  req_op_e         req_op[32];
  line_addr_t      req_line[32];
  int unsigned     rdat_beats[32];
  longint unsigned fill_first[line_addr_t];  // first beat or grant of the line's last answer
  longint unsigned first_answer[line_addr_t];  // first beat or grant of the line's first answer since the clear
  bit              fill_data[line_addr_t];  // that answer carries data
  bit              ack_owed[line_addr_t];
  longint unsigned early_notice[line_addr_t];  // victim notice sent while the line's acknowledgement was owed

  typedef struct {
    longint unsigned at;
    bit              load;
    logic [PaW-1:0]  addr;
  } unc_req_t;

  unc_req_t        unc_reqs[$];

  function automatic void watch_clear();
    foreach (watch[i]) begin
      watch[i] = W_IDLE;
      ack_deadline[i] = 0;
      stuck_seen[i] = 0;
      late_seen[i] = 0;
    end
    fill_first.delete();
    first_answer.delete();
    fill_data.delete();
    ack_owed.delete();
    early_notice.delete();
    unc_reqs.delete();
  endfunction

  function automatic string lq_text(int unsigned i);
    return $sformatf("LQ %0d (thread %0d, %s line %h, taken in cycle %0d%s)", i, watch_thread[i],
                     watch_uncached[i] ? "uncached" : "cached", watch_line[i], taken_at[i],
                     watch[i] == W_WAITING ? $sformatf(", answered MISS in cycle %0d", missed_at[i]) : "");
  endfunction

  function automatic void answered(int unsigned i);
    if (watch[i] == W_WAITING && ack_deadline[i] != 0 && cycle > ack_deadline[i])
      fail($sformatf("%s was answered in cycle %0d, after the fill acknowledgement of its line in cycle %0d",
                     lq_text(i), cycle, deadline_ack[i]));
    if (late_seen[i])
      note($sformatf("LQ %0d of line %h, late for its fill acknowledgement, answered in cycle %0d", i, watch_line[i],
                     cycle));
    watch[i] = W_IDLE;
    ack_deadline[i] = 0;
    late_seen[i] = 0;
  endfunction

  function automatic void fill_arrived(line_addr_t line, bit data);
    fill_first[line] = cycle;
    if (!first_answer.exists(line)) first_answer[line] = cycle;
    fill_data[line] = data;
    ack_owed[line] = 1;
    early_notice.delete(line);
  endfunction

  // A woken load reads its line at most two cycles before its answer, so only an answer more than
  // two cycles after the acknowledgement shows that the acknowledgement came first.
  function automatic void fill_acknowledged(fab_srsp_t s);
    if (ack_owed.exists(s.line)) begin
      if (s.installed && early_notice.exists(s.line))
        fail($sformatf("line %h: its victim notice left in cycle %0d, %s in cycle %0d", s.line, early_notice[s.line],
                       "before its own fill acknowledgement with installed set", cycle));
      if (s.installed && fill_data[s.line])
        foreach (watch[i])
          if (watch[i] == W_WAITING && !watch_uncached[i] && watch_line[i] == s.line &&
              missed_at[i] < fill_first[s.line] && ack_deadline[i] == 0) begin
            ack_deadline[i] = cycle + 2;
            deadline_ack[i] = cycle;
          end
      ack_owed.delete(s.line);
      early_notice.delete(s.line);
    end
    if (s.victim_valid && ack_owed.exists(s.victim) && !early_notice.exists(s.victim))
      early_notice[s.victim] = cycle;
  endfunction

  always @(posedge clk_i) begin
    if (tn_tb_top.rst_n && watching) begin
      // Answers
      for (int p = 0; p < NumLdPorts; p++) begin
        if (tn_tb_top.ld_rsp_valid[p]) begin
          int unsigned i;
          i = tn_tb_top.ld_rsp[p].lq_id;
          if (watch[i] == W_FLIGHT && tn_tb_top.ld_rsp[p].kind == LD_MISS) begin
            watch[i] = W_WAITING;
            missed_at[i] = cycle;
          end else if (watch[i] != W_IDLE) answered(i);
        end
        if (tn_tb_top.ld_cor_valid[p] && watch[tn_tb_top.ld_cor[p].lq_id] != W_IDLE)
          answered(tn_tb_top.ld_cor[p].lq_id);
      end

      // Squashes, then new requests
      if (tn_tb_top.sq_valid)
        for (int i = 0; i < LqDepth; i++) if (tn_tb_top.sq_mask[i]) watch[i] = W_IDLE;
      for (int p = 0; p < NumLdPorts; p++)
        if (tn_tb_top.ld_req_valid[p] && tn_tb_top.ld_req_ready[p]) begin
          int unsigned i;
          i = tn_tb_top.ld_req[p].lq_id;
          watch[i] = W_FLIGHT;
          watch_line[i] = line_of(tn_tb_top.ld_req[p].addr);
          watch_uncached[i] = tn_tb_top.ld_req[p].uncached;
          watch_thread[i] = tn_tb_top.ld_req[p].thread;
          taken_at[i] = cycle;
          ack_deadline[i] = 0;
          stuck_seen[i] = 0;
          late_seen[i] = 0;
        end

      // Hang bound and acknowledgement deadlines
      foreach (watch[i]) begin
        if (watch[i] == W_IDLE) continue;
        if (!stuck_seen[i] && cycle - taken_at[i] > LoadBound) begin
          stuck_seen[i] = 1;
          fail($sformatf("%s has no final answer after %0d cycles", lq_text(i), LoadBound));
        end
        if (ack_deadline[i] != 0 && cycle > ack_deadline[i] && watch[i] == W_WAITING && !stuck_seen[i]) begin
          fail($sformatf("%s was still waiting when the fill acknowledgement of its line left in cycle %0d",
                         lq_text(i), deadline_ack[i]));
          ack_deadline[i] = 0;
          late_seen[i] = 1;
        end
      end

      // Fabric
      if (tn_tb_top.req_valid) begin
        req_op[tn_tb_top.req.id] = tn_tb_top.req.op;
        req_line[tn_tb_top.req.id] = line_of(tn_tb_top.req.addr);
        rdat_beats[tn_tb_top.req.id] = 0;
        if (tn_tb_top.req.op inside {REQ_READ_UNCACHED, REQ_WRITE_UNCACHED}) begin
          unc_req_t r;
          r.at = cycle;
          r.load = tn_tb_top.req.op == REQ_READ_UNCACHED;
          r.addr = {tn_tb_top.req.addr[PaW-1:3], 3'b000};
          unc_reqs.push_back(r);
        end
      end
      if (tn_tb_top.rdat_valid &&
          req_op[tn_tb_top.rdat.id] inside {REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_UPGRADE}) begin
        if (rdat_beats[tn_tb_top.rdat.id] == 0) fill_arrived(req_line[tn_tb_top.rdat.id], 1);
        rdat_beats[tn_tb_top.rdat.id]++;
      end
      if (tn_tb_top.rsp_valid && tn_tb_top.rsp.op == RSP_GRANT && req_op[tn_tb_top.rsp.id] == REQ_UPGRADE)
        fill_arrived(req_line[tn_tb_top.rsp.id], 0);
      if (tn_tb_top.srsp_valid && tn_tb_top.srsp.op == SRSP_FILL_ACK) fill_acknowledged(tn_tb_top.srsp);
    end
  end

  // ===========================================================================
  // HELPERS
  // ===========================================================================
  task automatic command(input thread_t t, input txn_cmd_e cmd, output txn_rsp_t rsp);
    if (t == 0) `CORE.txn_command(cmd, rsp);
    else `CORE1.txn_command(cmd, rsp);
  endtask

  task automatic load_answer(input int unsigned port, input logic [PaW-1:0] addr, input bit txn, input thread_t t,
                             output ld_kind_e kind);
    int tag;
    longint unsigned start;
    start = cycle;
    tag = -1;
    while (tag < 0 && cycle - start < 200) begin
      tag = `CORE.load(port, addr, SIZE_8, txn, 0, 0, '0, -1, 0, 0, t);
      if (tag < 0) @(posedge clk_i);
    end
    while (tag >= 0 && !`CORE.result_ready(tag) && cycle - start < LoadBound) @(posedge clk_i);
    kind = LD_REPLAY;
    if (tag >= 0 && `CORE.result_ready(tag)) kind = `CORE.result_kind[tag];
    else fail($sformatf("load of %h by thread %0d got no final answer in %0d cycles", addr, t, LoadBound));
  endtask

  task automatic wait_ids_free(int unsigned ids[$]);
    longint unsigned start;
    bit busy;
    start = cycle;
    do begin
      busy = 0;
      foreach (ids[k]) if (!`CORE.id_free(ids[k])) busy = 1;
      if (busy) @(posedge clk_i);
    end while (busy && cycle - start < 2000);
    check(!busy, "the LQ ids of the case did not come free");
  endtask

  // Every handle answered, or the hang bound passed. A hang ends the test, because the stuck
  // loads and fill buffer slot would spoil every later round.
  task automatic wait_answers(input int tags[$], input string what);
    longint unsigned start;
    bit open;
    start = cycle;
    do begin
      open = 0;
      foreach (tags[k]) if (!`CORE.result_ready(tags[k])) open = 1;
      if (open) @(posedge clk_i);
    end while (open && cycle - start < LoadBound + 100);
    if (open) `T.finish_test($sformatf("%s: loads still unanswered %0d cycles on", what, LoadBound + 100));
  endtask

  // The counters that the error tests' port monitor counts into the reference model
  task automatic compare_counters(input string what);
    event_e events[$];
    logic [31:0] value;
    for (int e = int'(EV_LD0_HIT); e <= int'(EV_RPL_TAG); e++) events.push_back(event_e'(e));
    for (int e = int'(EV_ST_ACCEPT); e <= int'(EV_ABT_EXPLICIT); e++) events.push_back(event_e'(e));
    events.push_back(EV_ECC_UNCORR);
    events.push_back(EV_NOTICE);
    events.push_back(EV_RPL_TXN);
    `T.wait_quiet();
    foreach (events[k]) begin
      tn_tb_top.u_apb.read_counter(events[k], value);
      check(value == 32'(tn_ref_model::ev_expected[events[k]]),
            $sformatf("%s: %s reads %0d, the model counts %0d", what, events[k].name(), value,
                      tn_ref_model::ev_expected[events[k]]));
    end
  endtask

  function automatic void fabric_steady();
    `L2.latency_min = 10;
    `L2.latency_max = 10;
    `L2.send_stall_pct = 0;
    `L2.credit_stall_pct = 0;
    `L2.req_stall_pct = 0;
    `L2.interleave = 0;
  endfunction

  // ===========================================================================
  // WAITING LOADS OF A LINE THAT THE NEXT INSTALL EVICTS
  // ===========================================================================
  // The owner thread reads seven lines of set s in a transaction and retires the loads, so seven
  // ways are R and one is invalid. The L2 holds its answers for L and M of the set. Eight plain
  // loads of L, two a cycle on LQ ids 10 to 17, and one of M on LQ id 20 miss. L is installed in
  // the invalid way, and M's install finds L the only way that is neither R nor W. M's first beat
  // comes `gap` cycles after L's, two or more, so that two is back to back.
  //
  // Whatever the install does, every load must be answered within the hang bound, L's fill
  // acknowledgement must not leave before a load that waited for it has read L, and no victim
  // notice of L may leave before L's own acknowledgement with installed set. The reference model
  // checks every value. `swap` puts the even LQ ids on port 1 and M on port 1.
  task automatic evict_round(input int unsigned round, input int unsigned set, input thread_t owner,
                             input thread_t loader, input bit swap, input int unsigned gap);
    line_addr_t reads[$];
    line_addr_t line_l;
    line_addr_t line_m;
    int tags[$];
    int unsigned ids[$];
    txn_rsp_t rsp;
    longint unsigned release_at;
    string what;
    bit sent_l;
    bit sent_m;

    what = $sformatf("round %0d (set %0d, owner %0d, loader %0d, %s, gap %0d)", round, set, owner, loader,
                     swap ? "swapped ports" : "ports as given", gap);
    for (int i = 0; i < NumWays - 1; i++) reads.push_back(make_line(730000 + 100 * round + i, set));
    line_l = make_line(730000 + 100 * round + 50, set);
    line_m = make_line(730000 + 100 * round + 51, set);
    note($sformatf("%s: L %h, M %h", what, line_l, line_m));

    // Read set
    command(owner, TCMD_BEGIN, rsp);
    check(rsp.kind == TRSP_BEGIN, $sformatf("%s: TBEGIN answered %s", what, rsp.kind.name()));
    foreach (reads[i]) begin
      ld_kind_e kind;
      load_answer(i % 2, addr_of(reads[i]) + 8 * (i % 8), 1, owner, kind);
      check(kind == LD_HIT, $sformatf("%s: transactional load of %h answered %s", what, reads[i], kind.name()));
    end
    for (int c = 0; c < 200 && `CORE.open_loads(owner) != 0; c++) @(posedge clk_i);
    check(`CORE.open_loads(owner) == 0, $sformatf("%s: the transactional loads did not retire", what));
    `T.cycles(8);

    // Waiting loads
    `L2.hold_reads[line_l] = '1;
    `L2.hold_reads[line_m] = '1;
    ids = '{10, 11, 12, 13, 14, 15, 16, 17, 20};
    wait_ids_free(ids);
    for (int k = 0; k < 4; k++) begin
      tags.push_back(`CORE.load(swap, addr_of(line_l) + 16 * k, SIZE_8, 0, 0, 0, '0, 10 + 2 * k, 0, 0, loader));
      tags.push_back(`CORE.load(!swap, addr_of(line_l) + 16 * k + 8, SIZE_8, 0, 0, 0, '0, 11 + 2 * k, 0, 0,
                                loader));
      @(posedge clk_i);
    end
    tags.push_back(`CORE.load(swap, addr_of(line_m) + 8, SIZE_8, 0, 0, 0, '0, 20, 0, 0, loader));

    // Both ReadShareds at the L2, then the answers at the chosen cycles
    sent_l = 0;
    sent_m = 0;
    for (int c = 0; c < 200 && !(sent_l && sent_m); c++) begin
      @(posedge clk_i);
      foreach (`L2.ops[i])
        if (`L2.ops[i].agent == AgentDut && `L2.ops[i].kind == OP_READ_SHARED) begin
          if (line_of(`L2.ops[i].addr) == line_l) sent_l = 1;
          if (line_of(`L2.ops[i].addr) == line_m) sent_m = 1;
        end
    end
    check(sent_l && sent_m, $sformatf("%s: the ReadShareds of L and M did not reach the L2", what));
    foreach (tags[k])
      check(`CORE.is_waiting(tags[k]), $sformatf("%s: load %0d of the case is not waiting after a MISS", what, k));
    release_at = cycle + 24;
    `L2.hold_reads[line_l] = release_at;
    `L2.hold_reads[line_m] = release_at + gap;

    wait_answers(tags, what);
    `T.cycles(4);
    if (first_answer.exists(line_l) && first_answer.exists(line_m)) begin
      note($sformatf("%s: first beats of L in cycle %0d and M in cycle %0d", what, first_answer[line_l],
                     first_answer[line_m]));
      check(first_answer[line_m] - first_answer[line_l] == gap,
            $sformatf("%s: M's first beat came %0d cycles after L's, not %0d", what,
                      longint'(first_answer[line_m]) - longint'(first_answer[line_l]), gap));
    end else fail($sformatf("%s: the answers of L and M were not both seen", what));
    foreach (tags[k])
      check(`CORE.result_kind[tags[k]] == LD_HIT, $sformatf("%s: load %0d of the case answered %s", what, k,
                                                            `CORE.result_kind[tags[k]].name()));

    command(owner, TCMD_END, rsp);
    check(rsp.kind == TRSP_COMMIT, $sformatf("%s: TEND answered %s cause %s", what, rsp.kind.name(),
                                             rsp.cause.name()));
    `T.wait_quiet();
    `L2.hold_reads.delete();
  endtask

  task automatic test_evicted_waiters(input thread_t owner, input thread_t loader, input bit swap,
                                      input int unsigned gaps[$]);
    `T.reg_write(RegPfCtrl, PfOff);
    fabric_steady();
    watch_clear();
    watching = 1;
    foreach (gaps[k]) evict_round(k, 40 + 3 * k, owner, loader, swap, gaps[k]);
    compare_counters("after the rounds");
    watching = 0;
  endtask

  // ===========================================================================
  // MIXED TRAFFIC AROUND WAITING LOADS
  // ===========================================================================
  // Both threads hold read sets in set s while plain loads and stores of both threads run over
  // other lines of s and of the next set. Six loads of both threads, on random ports, wait on
  // line L, and loads of M1 and M2 of set s wait beside them. The L2 releases the three answers
  // at random times. The port monitor judges every load and every acknowledgement as above.
  bit background_on;
  bit background_running;

  task automatic background(input line_addr_t lines[$]);
    background_running = 1;
    while (background_on) begin
      thread_t t;
      t = thread_t'(rnd(2));
      if (`CORE.free_count() > 16) begin
        if (chance(65)) void'(`CORE.load(rnd(2), addr_of(lines[rnd(lines.size())]) + 8 * rnd(8), SIZE_8, 0, 0, 0, '0,
                                         -1, 0, 0, t));
        else if (`CORE.stores_queued(t) < 3) begin
          logic [PaW-1:0] addr;
          addr = addr_of(lines[2 * rnd(lines.size() / 2) + t]) + 8 * rnd(8);
          `CORE.store(addr, `T.fresh_data(addr, 8'hff), 8'hff, 0, 0, 0, t);
        end
      end
      `T.cycles(rnd_range(1, 6));
    end
    background_running = 0;
  endtask

  // A TEND after an abort of its thread is answered ILLEGAL
  function automatic bit aborted_since(thread_t t, int unsigned mark);
    if (t == 0) begin
      for (int i = mark; i < `CORE.txn_log.size(); i++) if (`CORE.txn_log[i].kind == TRSP_ABORT) return 1;
    end else begin
      for (int i = mark; i < `CORE1.txn_log.size(); i++) if (`CORE1.txn_log[i].kind == TRSP_ABORT) return 1;
    end
    return 0;
  endfunction

  task automatic mixed_round(input int unsigned round);
    int unsigned set;
    line_addr_t reads[NumThreads][$];
    line_addr_t others[$];
    line_addr_t line_l;
    line_addr_t line_m[2];
    int tags[$];
    txn_rsp_t rsp;
    longint unsigned release_at;
    int unsigned log_mark[NumThreads];
    string what;

    set = 70 + 2 * (round % 16);
    what = $sformatf("mixed round %0d (set %0d)", round, set);
    for (int i = 0; i < 7; i++) reads[i % 2].push_back(make_line(760000 + 100 * round + i, set));
    if (chance(50)) void'(reads[rnd(2)].pop_back());
    line_l = make_line(760000 + 100 * round + 50, set);
    foreach (line_m[k]) line_m[k] = make_line(760000 + 100 * round + 51 + k, set);
    for (int i = 0; i < 6; i++) others.push_back(make_line(760000 + 100 * round + 60 + i, i < 2 ? set : set + 1));

    for (int t = 0; t < NumThreads; t++) begin
      log_mark[t] = t == 0 ? `CORE.txn_log.size() : `CORE1.txn_log.size();
      command(thread_t'(t), TCMD_BEGIN, rsp);
      check(rsp.kind == TRSP_BEGIN, $sformatf("%s: TBEGIN of thread %0d answered %s", what, t, rsp.kind.name()));
      foreach (reads[t][i]) begin
        ld_kind_e kind;
        load_answer(rnd(2), addr_of(reads[t][i]) + 8 * rnd(8), 1, thread_t'(t), kind);
        check(kind == LD_HIT, $sformatf("%s: transactional load of %h by thread %0d answered %s", what, reads[t][i], t,
                                        kind.name()));
      end
    end
    for (int c = 0; c < 200 && (`CORE.open_loads(0) != 0 || `CORE.open_loads(1) != 0); c++) @(posedge clk_i);

    `L2.latency_min = 10;
    `L2.latency_max = 40;
    `L2.hold_reads[line_l] = '1;
    foreach (line_m[k]) `L2.hold_reads[line_m[k]] = '1;
    background_on = 1;
    fork
      background(others);
    join_none
    `T.cycles(rnd_range(4, 30));

    for (int k = 0; k < 6; k++) begin
      tags.push_back(`CORE.load(rnd(2), addr_of(line_l) + 8 * rnd(8), SIZE_8, chance(20), 0, 0, '0, -1, 0, 0,
                                thread_t'(k % 2)));
      if (chance(60)) @(posedge clk_i);
    end
    foreach (line_m[k]) begin
      `T.cycles(rnd(4));
      tags.push_back(`CORE.load(rnd(2), addr_of(line_m[k]) + 8 * rnd(8), SIZE_8, 0, 0, 0, '0, -1, 0, 0,
                                thread_t'(rnd(2))));
    end
    `T.cycles(rnd_range(20, 40));
    release_at = cycle + 2;
    `L2.hold_reads[line_l] = release_at;
    `L2.hold_reads[line_m[0]] = release_at + rnd(14);
    `L2.hold_reads[line_m[1]] = release_at + rnd(30);

    wait_answers(tags, what);
    background_on = 0;
    while (background_running) @(posedge clk_i);
    for (int t = 0; t < NumThreads; t++) begin
      command(thread_t'(t), TCMD_END, rsp);
      check(rsp.kind inside {TRSP_COMMIT, TRSP_ABORT} || (rsp.kind == TRSP_ILLEGAL && aborted_since(t, log_mark[t])),
            $sformatf("%s: TEND of thread %0d answered %s", what, t, rsp.kind.name()));
    end
    `T.wait_quiet();
    `L2.hold_reads.delete();
  endtask

  // A retire that meets a notice, and a TEND after the abort it brings, log errors
  task automatic test_mixed(input int unsigned rounds);
    `T.expect_clean_log = 0;
    `T.reg_write(RegPfCtrl, PfOff);
    `L2.send_stall_pct = 0;
    watch_clear();
    watching = 1;
    for (int round = 0; round < rounds; round++) mixed_round(round);
    compare_counters("after the rounds");
    watching = 0;
  endtask

  // ===========================================================================
  // UNCACHED LOADS THAT WAIT TOGETHER
  // ===========================================================================
  // Thread `store_thread` buffers two uncached stores, and the L2 model acknowledges writes only
  // after 100 cycles, so the second store is still unsent when the loads come. An uncached load
  // of word A on LQ id 40 and one of word B on LQ id 4 follow one to four cycles apart, over
  // every pair of ports and both loading threads. Both must wait, and the ReadUncached of A must
  // leave first, after both WriteUncached. The reference model checks both values.
  task automatic unc_round(input int unsigned round, input thread_t store_thread, input thread_t load_thread,
                           input int unsigned port_a, input int unsigned port_b, input int unsigned gap);
    logic [PaW-1:0] store_addr[2];
    logic [PaW-1:0] addr_a;
    logic [PaW-1:0] addr_b;
    int tags[2];
    int unsigned ids[$];
    longint unsigned first_write;
    int write_at[2];
    int read_a;
    int read_b;
    string what;

    what = $sformatf("round %0d (stores of thread %0d, loads of thread %0d on ports %0d and %0d, %0d apart)", round,
                     store_thread, load_thread, port_a, port_b, gap);
    store_addr[0] = UncStoreBase + 128 * round;
    store_addr[1] = UncStoreBase + 128 * round + 64;
    addr_a = UncLoadBase + 64 * round + 8;
    addr_b = UncLoadBase + 64 * round + 8 * 1024 + 16;
    ids = '{40, 4};
    wait_ids_free(ids);
    unc_reqs.delete();

    foreach (store_addr[k])
      `CORE.store(store_addr[k], `T.fresh_data(store_addr[k], 8'hff), 8'hff, 0, 1, 0, store_thread);
    first_write = 0;
    for (int c = 0; c < 300 && first_write == 0; c++) begin
      @(posedge clk_i);
      foreach (unc_reqs[r]) if (!unc_reqs[r].load && unc_reqs[r].addr == store_addr[0]) first_write = unc_reqs[r].at;
    end
    check(first_write != 0, $sformatf("%s: the first WriteUncached did not leave", what));
    `T.cycles(2);

    tags[0] = `CORE.load(port_a, addr_a, SIZE_8, 0, 1, 0, '0, 40, 0, 0, load_thread);
    repeat (gap) @(posedge clk_i);
    tags[1] = `CORE.load(port_b, addr_b, SIZE_8, 0, 1, 0, '0, 4, 0, 0, load_thread);
    wait_answers('{tags[0], tags[1]}, what);
    `T.wait_quiet();

    foreach (tags[k])
      check(`CORE.result_kind[tags[k]] == LD_HIT && `CORE.result_woke.exists(tags[k]),
            $sformatf("%s: the load of %s answered %s%s, expected a MISS and then a HIT", what, k == 0 ? "A" : "B",
                      `CORE.result_kind[tags[k]].name(), `CORE.result_woke.exists(tags[k]) ? " after waiting" : ""));
    write_at = '{-1, -1};
    read_a = -1;
    read_b = -1;
    foreach (unc_reqs[r]) begin
      foreach (store_addr[k]) if (!unc_reqs[r].load && unc_reqs[r].addr == store_addr[k]) write_at[k] = r;
      if (unc_reqs[r].load && unc_reqs[r].addr == addr_a) read_a = r;
      if (unc_reqs[r].load && unc_reqs[r].addr == addr_b) read_b = r;
    end
    check(write_at[1] >= 0 && unc_reqs[write_at[1]].at > missed_at[40],
          $sformatf("%s: the case was not reached, the second WriteUncached left before load A was taken in cycle %0d",
                    what, missed_at[40]));
    check(read_a >= 0 && read_b >= 0, $sformatf("%s: ReadUncached of A %s, of B %s", what,
                                                read_a >= 0 ? "sent" : "missing", read_b >= 0 ? "sent" : "missing"));
    if (read_a >= 0 && read_b >= 0)
      check(read_a < read_b, $sformatf("%s: the ReadUncached of B left in cycle %0d, before that of A in cycle %0d",
                                       what, unc_reqs[read_b].at, unc_reqs[read_a].at));
    foreach (write_at[k])
      check(write_at[k] >= 0 && (read_a < 0 || write_at[k] < read_a) && (read_b < 0 || write_at[k] < read_b),
            $sformatf("%s: WriteUncached %0d is not ahead of both ReadUncached", what, k));
  endtask

  task automatic test_unc_order(input thread_t store_thread);
    int unsigned round;
    `T.reg_write(RegPfCtrl, PfOff);
    `L2.send_stall_pct = 0;
    `L2.latency_min = 100;
    `L2.latency_max = 100;
    watch_clear();
    watching = 1;
    round = 0;
    for (int load_thread = 0; load_thread < NumThreads; load_thread++)
      for (int ports = 0; ports < 4; ports++)
        for (int gap = 1; gap <= 4; gap++) begin
          unc_round(round, store_thread, thread_t'(load_thread), ports / 2, ports % 2, gap);
          round++;
        end
    compare_counters("after the rounds");
    watching = 0;
  endtask

  // ===========================================================================
  // DOUBLE-BIT ERROR READ BY A WOKEN LOAD
  // ===========================================================================
  // ERR_INJ.DATA = 2 puts a double-bit error in word 0 or word 4 of the next install. Loads of
  // both words of an absent line, one on each port in one cycle, miss and read the line when
  // woken. The load of the bad word must answer ERROR with LDERR_UNCORR, and the other HIT or,
  // once the line is poisoned, ERROR with LDERR_POISON. The error is logged as ERR_ECC_UNCORR by
  // the load-store unit with the line's address and the load's thread, ERR_COUNT reads 1 after
  // the clear, IRQ_STATUS.ERR is set and irq_o is high with it enabled, and EV_ECC_UNCORR moves
  // by exactly one.
  task automatic test_woken_uncorr(input thread_t t);
    `T.expect_clean_log = 0;
    `T.reg_write(RegPfCtrl, PfOff);
    `L2.send_stall_pct = 0;
    `CORE.allow_uncorr = 1;
    `CORE.allow_poison = 1;
    `T.reg_write(RegIrqEnable, 32'h1);
    watch_clear();
    watching = 1;
    for (int round = 0; round < 4; round++) begin
      line_addr_t line;
      int tags[2];
      int unsigned uncorr;
      logic [31:0] ecc_before;
      logic [31:0] ecc_now;
      logic [31:0] log;
      logic [31:0] count;
      logic [31:0] status;
      logic [31:0] low;
      logic [31:0] high;
      logic [PaW-1:0] addr;
      string what;

      what = $sformatf("thread %0d round %0d", t, round);
      line = make_line(780000 + round, 90 + round);
      `T.wait_quiet();
      `T.counter(EV_ECC_UNCORR, ecc_before);
      `T.reg_write(RegErrLog, 32'h1);
      `T.reg_write(RegIrqStatus, 32'h1);
      `T.reg_write(RegErrInj, 32'h0);
      `T.reg_write(RegErrInj, 32'h2);
      `T.cycles(2);

      // Word 0 on one port and word 4 on the other, swapped every other round
      tags[round % 2] = `CORE.load(round % 2, addr_of(line), SIZE_8, 0, 0, 0, '0, -1, 0, 0, t);
      tags[1 - round % 2] = `CORE.load(1 - round % 2, addr_of(line) + 32, SIZE_8, 0, 0, 0, '0, -1, 0, 0, t);
      wait_answers('{tags[0], tags[1]}, what);
      uncorr = 0;
      foreach (tags[k]) begin
        check(`CORE.result_woke.exists(tags[k]), $sformatf("%s: the load on port %0d did not wait after a MISS", what,
                                                           k));
        if (`CORE.result_kind[tags[k]] == LD_ERROR && `CORE.result_err[tags[k]] == LDERR_UNCORR) begin
          uncorr++;
          tn_ref_model::count(EV_ECC_UNCORR);
        end else
          check(`CORE.result_kind[tags[k]] == LD_HIT ||
                (`CORE.result_kind[tags[k]] == LD_ERROR && `CORE.result_err[tags[k]] == LDERR_POISON),
                $sformatf("%s: the load on port %0d answered %s %s", what, k, `CORE.result_kind[tags[k]].name(),
                          `CORE.result_err[tags[k]].name()));
      end
      check(uncorr == 1, $sformatf("%s: %0d loads answered LDERR_UNCORR, expected one", what, uncorr));
      `T.wait_quiet();

      `T.reg_read(RegErrLog, log);
      `T.reg_read(RegErrAddrLo, low);
      `T.reg_read(RegErrAddrHi, high);
      `T.reg_read(RegErrCount, count);
      `T.reg_read(RegIrqStatus, status);
      `T.counter(EV_ECC_UNCORR, ecc_now);
      addr = {high[15:0], low};
      check(log[0] && log[12:8] == 5'(ERR_ECC_UNCORR) && log[18:16] == 3'(LsuUnit) && log[24] == t,
            $sformatf("%s: ERR_LOG reads %h, expected ERR_ECC_UNCORR from unit %0d for thread %0d", what, log,
                      LsuUnit, t));
      check(addr == addr_of(line), $sformatf("%s: ERR_ADDR holds %h, expected %h", what, addr, addr_of(line)));
      check(count == 1, $sformatf("%s: ERR_COUNT reads %0d, expected 1", what, count));
      check(status[0], $sformatf("%s: IRQ_STATUS reads %h, ERR not set", what, status));
      check(tn_tb_top.irq === 1'b1, $sformatf("%s: irq_o is low with IRQ_ENABLE.ERR set", what));
      check(ecc_now - ecc_before == 1, $sformatf("%s: EV_ECC_UNCORR moved by %0d, expected 1", what,
                                                 ecc_now - ecc_before));
      `T.reg_write(RegErrLog, 32'h1);
      `T.reg_write(RegIrqStatus, 32'h1);
    end
    `T.reg_write(RegErrInj, 32'h0);
    compare_counters("after the rounds");
    watching = 0;
  endtask

endmodule
