`include "tn_tb_test.svh"

module tn_tb_ltt_tests
  import tn_pkg::*;
  import tn_tb_pkg::*;
(
  input logic clk_i
);

`define CORE tn_tb_top.u_core
`define CORE1 tn_tb_top.u_core1
`define L2 tn_tb_top.u_l2
`define APB tn_tb_top.u_apb
`define T tn_tb_top.u_tests

  localparam logic [ApbAddrW-1:0] RegPfCtrl = 12'h004;
  localparam logic [ApbAddrW-1:0] RegErrInj = 12'h008;
  localparam logic [ApbAddrW-1:0] RegErrLog = 12'h020;
  localparam logic [31:0] PfOff = 32'h0008_0420;
  localparam logic [PaW-1:0] DeviceAddr = UncachedBase + 48'h340;

  `TN_TEST("abort_notice_w_line", test_abort_notice_w_line())
  `TN_TEST("squash_notice_snoop", test_squash_notice_snoop())
  `TN_TEST("squash_notice_waiting", test_squash_notice_waiting())
  `TN_TEST("lq_busy_replace", test_lq_busy_replace())
  `TN_TEST("fill_ack_partial_store", test_fill_ack_partial_store())
  `TN_TEST("fill_ack_bank_replay", test_fill_ack_bank_replay())
  `TN_TEST("uncorr_set_any_finder", test_uncorr_set_any_finder())
  `TN_TEST("txn_flag_uncached_before_begin", test_txn_flag_uncached_before_begin())
  `TN_TEST("txn_flag_miss_before_begin", test_txn_flag_miss_before_begin())
  `TN_TEST("txn_susp_before_begin", test_txn_susp_before_begin())

  // ===========================================================================
  // PORT MONITOR
  // ===========================================================================
  typedef struct {
    longint unsigned at;
    int unsigned     port;
    ld_kind_e        kind;
    replay_e         replay;
    ld_err_e         err;
  } answer_t;

  typedef struct {
    longint unsigned at;
    txn_rsp_e        kind;
    cause_e          cause;
  } txn_seen_t;

  typedef struct {
    longint unsigned at;
    line_addr_t      line;
    int unsigned     id;
  } snoop_seen_t;

  longint unsigned notice_log[LqDepth][$];
  longint unsigned squash_log[LqDepth][$];
  longint unsigned accept_at[LqDepth];
  int unsigned     accept_port[LqDepth];
  answer_t         answers[LqDepth][$];
  txn_seen_t       txn_log[NumThreads][$];
  longint unsigned cmd_taken_at[NumThreads];
  snoop_seen_t     snoops[$];
  snoop_seen_t     snoop_answers[$];  // line unused
  longint unsigned fill_acks[line_addr_t][$];
  err_rep_t        errors[$];
  line_addr_t      load_line[LqDepth];
  bit              waiting[LqDepth];  // answered MISS, no final answer yet
  bit              watch_fill_acks;
  int unsigned     late_answers;  // waiting loads answered after their line's fill acknowledgement
  longint unsigned acked_at[line_addr_t];

  always @(posedge clk_i) begin
    if (tn_tb_top.rst_n) begin
      for (int p = 0; p < NumLdPorts; p++) begin
        if (tn_tb_top.ld_req_valid[p] && tn_tb_top.ld_req_ready[p]) begin
          accept_at[tn_tb_top.ld_req[p].lq_id] = cycle;
          accept_port[tn_tb_top.ld_req[p].lq_id] = p;
          load_line[tn_tb_top.ld_req[p].lq_id] = line_of(tn_tb_top.ld_req[p].addr);
          waiting[tn_tb_top.ld_req[p].lq_id] = 1'b0;
        end
        if (tn_tb_top.ld_rsp_valid[p]) begin
          answers[tn_tb_top.ld_rsp[p].lq_id].push_back('{cycle, p, tn_tb_top.ld_rsp[p].kind,
                                                         tn_tb_top.ld_rsp[p].replay, tn_tb_top.ld_rsp[p].err});
          answered_load(tn_tb_top.ld_rsp[p].lq_id, tn_tb_top.ld_rsp[p].kind == LD_MISS);
        end
        if (tn_tb_top.ld_cor_valid[p]) begin
          answers[tn_tb_top.ld_cor[p].lq_id].push_back('{cycle, p, LD_HIT, RPL_NONE, LDERR_NONE});
          answered_load(tn_tb_top.ld_cor[p].lq_id, 0);
        end
      end
      if (tn_tb_top.sq_valid)
        for (int i = 0; i < LqDepth; i++) if (tn_tb_top.sq_mask[i]) waiting[i] = 1'b0;
      if (tn_tb_top.srsp_valid && tn_tb_top.srsp.op == SRSP_FILL_ACK && watch_fill_acks)
        acked_at[tn_tb_top.srsp.line] = cycle;
      if (tn_tb_top.ntc_valid)
        for (int i = 0; i < LqDepth; i++) if (tn_tb_top.ntc_mask[i]) notice_log[i].push_back(cycle);
      if (tn_tb_top.sq_valid)
        for (int i = 0; i < LqDepth; i++) if (tn_tb_top.sq_mask[i]) squash_log[i].push_back(cycle);
      if (tn_tb_top.txn_rsp_valid)
        txn_log[0].push_back('{cycle, tn_tb_top.txn_rsp.kind, tn_tb_top.txn_rsp.cause});
      if (tn_tb_top.txn_rsp_valid_t1)
        txn_log[1].push_back('{cycle, tn_tb_top.txn_rsp_t1.kind, tn_tb_top.txn_rsp_t1.cause});
      if (tn_tb_top.txn_cmd_valid && tn_tb_top.txn_cmd_ready) cmd_taken_at[0] = cycle;
      if (tn_tb_top.txn_cmd_valid_t1 && tn_tb_top.txn_cmd_ready_t1) cmd_taken_at[1] = cycle;
      if (tn_tb_top.snp_valid) snoops.push_back('{cycle, tn_tb_top.snp.line, int'(tn_tb_top.snp.id)});
      if (tn_tb_top.srsp_valid && tn_tb_top.srsp.op == SRSP_SNOOP)
        snoop_answers.push_back('{cycle, '0, int'(tn_tb_top.srsp.snp_id)});
      if (tn_tb_top.srsp_valid && tn_tb_top.srsp.op == SRSP_FILL_ACK)
        fill_acks[tn_tb_top.srsp.line].push_back(cycle);
      for (int src = 0; src < NumErrSrc; src++)
        if (tn_tb_top.u_cover.err_i[src].valid) errors.push_back(tn_tb_top.u_cover.err_i[src]);
    end
  end

  // A woken load reads its line at most two cycles before its answer, so only an answer more
  // than two cycles after the fill acknowledgement shows that the acknowledgement came first.
  function automatic void answered_load(int unsigned lq, bit miss);
    if (!miss && waiting[lq] && acked_at.exists(load_line[lq]) && acked_at[load_line[lq]] > accept_at[lq] &&
        cycle > acked_at[load_line[lq]] + 2) begin
      late_answers++;
      fail($sformatf("LQ %0d, answered MISS in cycle %0d, was answered in cycle %0d, after the fill acknowledgement of line %h in cycle %0d",
                     lq, answers[lq][answers[lq].size() - 2].at, cycle, load_line[lq], acked_at[load_line[lq]]));
    end
    waiting[lq] = miss;
  endfunction

  // ===========================================================================
  // HELPERS
  // ===========================================================================
  function automatic thread_t other(thread_t t);
    return t == 0 ? 1'b1 : 1'b0;
  endfunction

  function automatic int unsigned log_mark(thread_t t);
    return txn_log[t].size();
  endfunction

  // First ABORT of the thread since the mark, or -1
  function automatic int abort_since(thread_t t, int unsigned mark);
    for (int i = mark; i < txn_log[t].size(); i++) if (txn_log[t][i].kind == TRSP_ABORT) return i;
    return -1;
  endfunction

  function automatic bit noticed_between(int unsigned lq, longint unsigned from, longint unsigned upto);
    for (int k = 0; k < notice_log[lq].size(); k++)
      if (notice_log[lq][k] >= from && notice_log[lq][k] <= upto) return 1;
    return 0;
  endfunction

  function automatic longint unsigned first_notice_after(int unsigned lq, longint unsigned from);
    for (int k = 0; k < notice_log[lq].size(); k++) if (notice_log[lq][k] > from) return notice_log[lq][k];
    return 0;
  endfunction

  task automatic cmd(input thread_t t, input txn_cmd_e c, output txn_rsp_t rsp);
    if (t == 0) `CORE.txn_command(c, rsp);
    else `CORE1.txn_command(c, rsp);
  endtask

  task automatic cmd_expect(input thread_t t, input txn_cmd_e c, input txn_rsp_e kind, input string what);
    txn_rsp_t rsp;
    cmd(t, c, rsp);
    check(rsp.kind == kind, $sformatf("%s: thread %0d %s answered %s %s, expected %s", what, t, c.name(),
                                      rsp.kind.name(), rsp.cause.name(), kind.name()));
  endtask

  function automatic bit store_idle(thread_t t);
    return t == 0 ? tn_tb_top.st_idle : tn_tb_top.st_idle_t1;
  endfunction

  // Every store of the thread taken and written, as a fence waits
  task automatic fence(input thread_t t, input string what);
    longint unsigned start;
    start = cycle;
    while (`CORE.stores_queued(t) != 0 && cycle - start < 3000) @(posedge clk_i);
    `T.cycles(2);
    while (!store_idle(t) && cycle - start < 3000) @(posedge clk_i);
    check(store_idle(t), $sformatf("%s: the stores of thread %0d did not drain", what, t));
  endtask

  task automatic wait_acked(input thread_t t);
    for (int c = 0; c < 2000 && tn_ref_model::thread_aborting(t); c++) @(posedge clk_i);
    `T.cycles(4);
  endtask

  task automatic quiet();
    longint unsigned start;
    start = cycle;
    while ((`CORE.outstanding() != 0 || !tn_tb_top.st_idle || !tn_tb_top.st_idle_t1 || `T.peers_busy()) &&
           cycle - start < 20000)
      @(posedge clk_i);
    check(cycle - start < 20000, "the testbench did not go quiet");
    `T.cycles(8);
  endtask

  function automatic void store(input thread_t t, input logic [PaW-1:0] addr, input logic [7:0] be, input bit txn);
    `CORE.store({addr[PaW-1:3], 3'b000}, tn_tb_top.u_smt_tests.fresh(addr, be), be, txn, 0, 0, t);
  endfunction

  // Waits until the LQ id has left its quarantine
  task automatic free_id(input int unsigned lq);
    for (int c = 0; c < 200 && !`CORE.id_free(lq); c++) @(posedge clk_i);
    check(`CORE.id_free(lq), $sformatf("LQ %0d did not become free", lq));
  endtask

  // A plain load on a given LQ id that stays unretired once it has hit
  task automatic park(input thread_t t, input int unsigned port, input logic [PaW-1:0] addr, input int unsigned lq,
                      input string what);
    int tag;
    free_id(lq);
    `CORE.park_next = 1;
    tag = `CORE.load(port, addr, SIZE_8, 0, 0, 0, '0, lq, 0, 0, t);
    `CORE.park_next = 0;
    for (int c = 0; c < 2000 && !`CORE.answered_hit(lq); c++) @(posedge clk_i);
    check(`CORE.answered_hit(lq), $sformatf("%s: the parked load of %h on LQ %0d did not end as a HIT", what, addr,
                                            lq));
  endtask

  task automatic let_go(input int unsigned lq);
    logic [LqDepth-1:0] mask;
    mask = '0;
    mask[lq] = 1'b1;
    `CORE.squash(mask);
    `T.cycles(12);
  endtask

  // The line held in E, or in M after a plain store, with no transaction bit
  task automatic hold_line(input line_addr_t line, input bit dirty, input string what);
    ld_kind_e kind;
    logic [63:0] data;
    `L2.grant_shared_pct = 0;
    `T.load_wait(0, addr_of(line), SIZE_8, kind, data);
    if (dirty) store(0, addr_of(line) + 56, 8'hff, 0);
    quiet();
    `L2.grant_shared_pct = 30;
    check(`L2.dut_of(line) inside {MESI_E, MESI_M},
          $sformatf("%s: line %h is %s at the L2", what, line, mesi_name(`L2.dut_of(line))));
  endtask

  // ===========================================================================
  // NOTICES OF LINES THAT AN ABORT INVALIDATES
  // ===========================================================================
  // A plain load of X executes and stays unretired. Its thread then writes X in a transaction and
  // aborts, which invalidates X. A peer's write snoops X, which this L1 answers as absent. The load
  // must be noticed by the cycle of that snoop response, and a parked load of a line outside the
  // write set must get no notice.
  task automatic test_abort_notice_w_line();
    `T.reg_write(RegPfCtrl, PfOff);
    `L2.send_stall_pct = 0;
    for (int round = 0; round < 4; round++) abort_notice_round(thread_t'(round % 2), round >= 2, round);
  endtask

  task automatic abort_notice_round(input thread_t t, input bit dirty, input int unsigned round);
    line_addr_t x, z;
    string what;
    int unsigned mark, peer;
    int snoop;
    longint unsigned loaded, answered, since;
    logic [63:0] byte_mask;
    txn_rsp_t rsp;
    what = $sformatf("thread %0d, X in %s", t, dirty ? "M" : "E");
    x = make_line(610000 + 8 * round, 20 + round);
    z = make_line(610400 + 8 * round, 30 + round);
    hold_line(x, dirty, what);
    hold_line(z, 0, what);

    // Executed plain loads of X and Z
    park(t, 0, addr_of(x) + 8, 9, what);
    loaded = `CORE.lq[9].answered;
    park(t, 1, addr_of(z) + 8, 10, what);

    // X into the write set, then TABORT
    mark = log_mark(t);
    cmd_expect(t, TCMD_BEGIN, TRSP_BEGIN, what);
    store(t, addr_of(x) + 32, 8'hff, 1);
    fence(t, what);
    check(tn_ref_model::in_write_set(x, t), $sformatf("%s: line %h is not in the write set", what, x));
    cmd(t, TCMD_ABORT, rsp);
    check(rsp.kind == TRSP_ABORT && rsp.cause == CAUSE_EXPLICIT,
          $sformatf("%s: TABORT answered %s %s", what, rsp.kind.name(), rsp.cause.name()));
    wait_acked(t);

    // A peer writes byte 8 of X
    since = cycle;
    byte_mask = '0;
    byte_mask[8] = 1'b1;
    peer = `L2.submit(OP_PEER_WRITE, 1, x, byte_mask, rand_line());
    for (int c = 0; c < 1000 && !`L2.op_done(peer); c++) @(posedge clk_i);
    check(`L2.op_done(peer), $sformatf("%s: the peer's write of X did not finish", what));
    snoop = -1;
    foreach (snoops[i]) if (snoop < 0 && snoops[i].at >= since && snoops[i].line == x) snoop = snoops[i].id;
    answered = 0;
    foreach (snoop_answers[i])
      if (answered == 0 && snoop >= 0 && snoop_answers[i].at >= since && snoop_answers[i].id == snoop)
        answered = snoop_answers[i].at;
    check(answered != 0, $sformatf("%s: no SnpInvalid of X was answered", what));
    if (answered != 0)
      check(noticed_between(9, loaded + 1, answered),
            $sformatf("%s: LQ 9 read X in cycle %0d and got no notice up to the snoop response in cycle %0d%s", what,
                      loaded, answered, first_notice_after(9, loaded) != 0 ?
                      $sformatf(" (first notice in cycle %0d)", first_notice_after(9, loaded)) : ""));
    check(!noticed_between(10, 0, cycle), $sformatf("%s: LQ 10 of line Z, outside the write set, was noticed", what));
    check(abort_since(t, mark) >= 0 && txn_log[t][abort_since(t, mark)].cause == CAUSE_EXPLICIT,
          $sformatf("%s: the only abort must be the explicit one", what));
    let_go(9);
    let_go(10);
    quiet();
  endtask

  // ===========================================================================
  // NO NOTICE FOR A SQUASHED LOAD
  // ===========================================================================
  // Fails when the LQ id is named by a notice in a cycle after its squash. A notice in the cycle
  // of the squash itself meets it on the ports and is allowed.
  function automatic void no_notice_after_squash(input int unsigned lq, input longint unsigned from,
                                                 input string what);
    longint unsigned squashed;
    longint unsigned named;
    squashed = 0;
    for (int k = 0; k < squash_log[lq].size(); k++)
      if (squashed == 0 && squash_log[lq][k] >= from) squashed = squash_log[lq][k];
    if (!holds(squashed != 0, $sformatf("%s: LQ %0d was not squashed", what, lq))) return;
    named = first_notice_after(lq, squashed);
    check(named == 0 || named > squashed + 30,
          $sformatf("%s: LQ %0d was squashed in cycle %0d and named by a notice in cycle %0d", what, lq, squashed,
                    named));
  endfunction

  function automatic bit holds(input bit ok, input string reason);
    check(ok, reason);
    return ok;
  endfunction

  task automatic set_quiet_links();
    `L2.send_stall_pct = 0;
    `L2.credit_stall_pct = 0;
    `L2.req_stall_pct = 0;
    `L2.interleave = 0;
  endtask

  task automatic squash_at(input int unsigned lq, input longint unsigned at);
    logic [LqDepth-1:0] mask;
    while (cycle + 1 < at) @(negedge clk_i);
    mask = '0;
    mask[lq] = 1'b1;
    `CORE.squash(mask);
  endtask

  // SnpInvalid of a present line in cycle 0, a load of the line taken in cycles 0 to 3 and
  // squashed 0 to 4 cycles after it was taken
  task automatic test_squash_notice_snoop();
    int unsigned reached[4][5];
    int unsigned round;
    `T.reg_write(RegPfCtrl, PfOff);
    set_quiet_links();
    round = 0;
    for (int load_at = 0; load_at < 4; load_at++)
      for (int delay = 0; delay < 5; delay++)
        for (int port = 0; port < 2; port++) begin
          line_addr_t line;
          string what;
          int unsigned lq;
          longint unsigned start, snooped, taken;
          int tag;
          what = $sformatf("load in cycle %0d, squash %0d later, port %0d", load_at, delay, port);
          line = make_line(620000 + round, 8 + round % 64);
          lq = 20 + round % 24;
          round++;
          hold_line(line, 0, what);
          free_id(lq);

          // Snoop in cycle S, load driven to be taken in S + load_at
          @(negedge clk_i);
          start = cycle;
          void'(`L2.submit(OP_PEER_WRITE, 1 + port, line, '1, rand_line()));
          `L2.ops[`L2.ops.size() - 1].ready = cycle;
          for (int c = 0; c < load_at; c++) @(negedge clk_i);
          `CORE.park_next = 1;
          if (delay == 0) `CORE.squash_with_request[lq] = 1'b1;
          tag = `CORE.load(port, addr_of(line) + 8, SIZE_8, 0, 0, 0, '0, lq);
          `CORE.park_next = 0;
          if (delay != 0) squash_at(lq, start + load_at + 1 + delay);
          `T.cycles(40);

          snooped = 0;
          foreach (snoops[i]) if (snooped == 0 && snoops[i].at > start && snoops[i].line == line) snooped = snoops[i].at;
          taken = accept_at[lq] > start ? accept_at[lq] : 0;
          if (holds(snooped != 0 && taken != 0, $sformatf("%s: no snoop or no load seen", what)) &&
              taken >= snooped && taken - snooped < 4) begin
            longint unsigned squashed;
            squashed = 0;
            for (int k = 0; k < squash_log[lq].size(); k++)
              if (squashed == 0 && squash_log[lq][k] >= taken) squashed = squash_log[lq][k];
            if (squashed != 0 && squashed - taken < 5) reached[taken - snooped][squashed - taken]++;
          end
          no_notice_after_squash(lq, taken, what);
          quiet();
        end
    for (int l = 0; l < 4; l++)
      note($sformatf("load taken %0d cycles after the snoop: squashed 0..4 cycles later in %0d %0d %0d %0d %0d rounds",
                     l, reached[l][0], reached[l][1], reached[l][2], reached[l][3], reached[l][4]));
    for (int l = 0; l < 4; l++)
      for (int d = 0; d < 5; d++)
        check(reached[l][d] != 0, $sformatf("no round had its load %0d cycles after the snoop and its squash %0d after that",
                                            l, d));
  endtask

  // A load misses, its line is filled and a peer's write then takes the line. The load is squashed
  // from three cycles before to six cycles after the cycle in which it was woken in a first
  // round, which has no squash.
  task automatic test_squash_notice_waiting();
    longint unsigned wake;
    `T.reg_write(RegPfCtrl, PfOff);
    set_quiet_links();
    `L2.latency_min = 40;
    `L2.latency_max = 40;
    wake = 0;
    for (int round = 0; round < 2 * 11; round++) begin
      line_addr_t line;
      string what;
      int unsigned lq, port;
      int offset;
      longint unsigned start, woken;
      int tag;
      port = round % 2;
      offset = round / 2 - 4;
      what = round < 2 ? $sformatf("port %0d, no squash", port) :
                         $sformatf("port %0d, squash %0d cycles from the wake-up", port, offset);
      line = make_line(630000 + round, 9 + round % 64);
      lq = 20 + round % 24;
      free_id(lq);
      @(negedge clk_i);
      start = cycle;
      `CORE.park_next = 1;
      tag = `CORE.load(port, addr_of(line) + 16, SIZE_8, 0, 0, 0, '0, lq);
      `CORE.park_next = 0;
      if (round >= 2) squash_at(lq, start + 1 + wake + longint'(offset));

      // The peer's write queues behind the fill, so it snoops once the fill is acknowledged
      for (int c = 0; c < 200 && `L2.dut_of(line) == MESI_I; c++) @(posedge clk_i);
      check(`L2.dut_of(line) != MESI_I, $sformatf("%s: the fill of the line did not start", what));
      void'(`L2.submit(OP_PEER_WRITE, 1, line, '1, rand_line()));
      `T.cycles(150);
      note($sformatf("%s: taken in cycle %0d, %0d answers, last in cycle %0d, %0d squashes, %0d notices", what,
                     accept_at[lq], answers[lq].size(), answers[lq].size() ? answers[lq][$].at : 0,
                     squash_log[lq].size(), notice_log[lq].size()));

      woken = 0;
      for (int k = 0; k < answers[lq].size(); k++)
        if (answers[lq][k].at > accept_at[lq] + 3 && answers[lq][k].kind == LD_HIT && woken == 0)
          woken = answers[lq][k].at;
      if (round < 2) begin
        check(woken != 0 && answers[lq][answers[lq].size() - 2].kind == LD_MISS,
              $sformatf("%s: the load did not miss and wake up", what));
        if (woken != 0) wake = woken - accept_at[lq];
        note($sformatf("%s: woken %0d cycles after it was taken, fill acknowledged %0d, noticed %0d", what, wake,
                       fill_acks.exists(line) ? fill_acks[line][0] - accept_at[lq] : 0,
                       first_notice_after(lq, woken) - accept_at[lq]));
        check(first_notice_after(lq, woken) != 0, $sformatf("%s: the woken load was not noticed when its line was taken",
                                                            what));
        let_go(lq);
      end else no_notice_after_squash(lq, accept_at[lq], what);
      quiet();
    end
  endtask

  // ===========================================================================
  // A LOAD THAT REPLACES A WAITING ONE
  // ===========================================================================
  function automatic int unsigned errors_of(err_e cause, int unsigned from);
    int unsigned n;
    n = 0;
    for (int i = from; i < errors.size(); i++) if (errors[i].cause == cause) n++;
    return n;
  endfunction

  // Thread 0's load on LQ 3 misses. A hit of thread 0 on the same LQ id is taken from eight
  // cycles to one cycle before the wake-up that the first round measures, so that it meets the
  // fill's beats on their way in. Only the new load may be answered, once, and ERR_LQ_BUSY is
  // reported.
  task automatic test_lq_busy_replace();
    localparam int unsigned Id = 3;
    longint unsigned wake;
    int unsigned reached;
    `T.expect_clean_log = 0;
    `T.reg_write(RegPfCtrl, PfOff);
    set_quiet_links();
    `L2.latency_min = 40;
    `L2.latency_max = 40;
    wake = 0;
    reached = 0;
    for (int round = 0; round < 1 + 4 * 8; round++) begin
      line_addr_t missed, present;
      string what;
      int unsigned old_port, new_port, first_error;
      int offset;
      longint unsigned start, taken;
      int tag;
      old_port = round % 2;
      new_port = (round / 2) % 2;
      offset = round == 0 ? 0 : -1 - (round - 1) / 4;
      what = round == 0 ? "without a second load" :
                          $sformatf("old load on port %0d, new on port %0d, %0d cycles before the wake-up",
                                    old_port, new_port, -offset);
      missed = make_line(640000 + round, 10 + round % 64);
      present = make_line(640500 + round, 80 + round % 32);
      hold_line(present, 0, what);
      free_id(Id);
      first_error = errors.size();

      @(negedge clk_i);
      start = cycle;
      tag = `CORE.load(old_port, addr_of(missed) + 24, SIZE_8, 0, 0, 0, '0, Id);
      if (round == 0) begin
        for (int c = 0; c < 300 && !`CORE.result_ready(tag); c++) @(posedge clk_i);
        check(answers[Id].size() >= 2 && answers[Id][answers[Id].size() - 2].kind == LD_MISS &&
              answers[Id][$].kind == LD_HIT, $sformatf("%s: the load did not miss and wake up", what));
        wake = answers[Id][$].at - accept_at[Id];
        note($sformatf("%s: woken %0d cycles after it was taken", what, wake));
        quiet();
        continue;
      end

      // The new load is taken in start + 1 + wake + offset
      while (cycle + 1 < start + 1 + wake + longint'(offset)) @(negedge clk_i);
      tag = `CORE.load(new_port, addr_of(present) + 8, SIZE_8, 0, 0, 0, '0, Id);
      `T.cycles(120);
      taken = accept_at[Id];
      if (!holds(taken > start + 3, $sformatf("%s: the new load was not taken", what))) begin
        quiet();
        continue;
      end
      begin
        int unsigned after;
        bit old_woken;
        after = 0;
        old_woken = 0;
        for (int k = 0; k < answers[Id].size(); k++) begin
          if (answers[Id][k].at > start + 4 && answers[Id][k].at < taken) old_woken = 1;
          if (answers[Id][k].at >= taken) after++;
        end
        if (old_woken) note($sformatf("%s: the old load was woken before the new one was taken in cycle %0d (%0d after the old)",
                                      what, taken, taken - start - 1));
        else begin
          reached++;
          check(after == 1, $sformatf("%s: %0d answers for LQ %0d from the cycle the new load was taken, expected 1",
                                      what, after, Id));
          for (int k = 0; k < answers[Id].size(); k++)
            if (answers[Id][k].at >= taken)
              check(answers[Id][k].at == taken + 3 && answers[Id][k].port == new_port &&
                    answers[Id][k].kind == LD_HIT,
                    $sformatf("%s: LQ %0d answered %s on port %0d in cycle %0d; the new load was taken in cycle %0d on port %0d",
                              what, Id, answers[Id][k].kind.name(), answers[Id][k].port, answers[Id][k].at, taken,
                              new_port));
          check(errors_of(ERR_LQ_BUSY, first_error) == 1, $sformatf("%s: %0d ERR_LQ_BUSY reports, expected 1", what,
                                                                  errors_of(ERR_LQ_BUSY, first_error)));
        end
      end
      quiet();
      `T.reg_write(RegErrLog, 32'h1);
    end
    note($sformatf("%0d of %0d rounds replaced a waiting load", reached, 4 * 8));
    check(reached == 4 * 8, "a round did not replace a waiting load");
  endtask

  // ===========================================================================
  // FILL ACKNOWLEDGEMENT AFTER THE WAITING LOADS
  // ===========================================================================
  // The monitor fails when a load answered MISS gets its final answer more than two cycles after
  // a fill acknowledgement of its line.

  // A 2-byte load at offset 2 of an absent line misses, and a store to byte 3 of the line, which
  // overlaps the load in part, is taken one to eight cycles after the load. The L2 answers S, so
  // the store then needs an Upgrade.
  task automatic test_fill_ack_partial_store();
    `T.reg_write(RegPfCtrl, PfOff);
    set_quiet_links();
    `L2.grant_shared_pct = 100;
    watch_fill_acks = 1;
    for (int round = 0; round < 16; round++) begin
      line_addr_t line;
      string what;
      int unsigned port, delay;
      int tag;
      longint unsigned start;
      port = round % 2;
      delay = 1 + round / 2;
      what = $sformatf("port %0d, store %0d cycles after the load", port, delay);
      line = make_line(650000 + round, 12 + round % 64);
      free_id(7);
      @(negedge clk_i);
      start = cycle;
      tag = `CORE.load(port, addr_of(line) + 2, SIZE_2, 0, 0, 0, '0, 7);
      while (cycle < start + delay) @(negedge clk_i);
      `CORE.store(addr_of(line), `T.fresh_data(addr_of(line), 8'h08), 8'h08);
      for (int c = 0; c < 1000 && !`CORE.result_ready(tag); c++) @(posedge clk_i);
      check(`CORE.result_ready(tag) && `CORE.result_kind[tag] == LD_HIT,
            $sformatf("%s: the load did not end as a HIT", what));
      check(answers[7].size() >= 2 && answers[7][0].kind == LD_MISS, $sformatf("%s: the load did not miss", what));
      if (fill_acks.exists(line))
        note($sformatf("%s: load taken in cycle %0d, store in %0d, fill acknowledgements in %0d, load answered in %0d",
                       what, accept_at[7] - start, delay, fill_acks[line][0] - start, answers[7][$].at - start));
      quiet();
    end
    watch_fill_acks = 0;
    check(late_answers == 0, $sformatf("%0d waiting loads were answered after the fill acknowledgement", late_answers));
  endtask

  // Two loads wait on one line while port 0 reads another row of the same bank and partial stores
  // drain into a third, so that the woken loads can be sent back inside the cache
  task automatic test_fill_ack_bank_replay();
    line_addr_t near, written;
    ld_kind_e kind;
    logic [63:0] data;
    `T.reg_write(RegPfCtrl, PfOff);
    set_quiet_links();
    `L2.latency_min = 30;
    `L2.latency_max = 30;
    near = make_line(660900, 16 + 5);
    written = make_line(660901, 32 + 5);
    hold_line(near, 0, "bank line");
    hold_line(written, 1, "bank line");
    watch_fill_acks = 1;
    for (int round = 0; round < 24; round++) begin
      line_addr_t line;
      string what;
      int first, second;
      longint unsigned start;
      what = $sformatf("round %0d", round);
      line = make_line(660000 + round, 5 + 64 * (round % 2));
      @(negedge clk_i);
      start = cycle;
      first = `CORE.load(1, addr_of(line) + 8, SIZE_8);
      second = `CORE.load(round % 2, addr_of(line) + 40, SIZE_8);

      // Port 0 and the M pipe keep the bank busy around the fill's beats
      while (cycle < start + 28 + round % 12) @(negedge clk_i);
      for (int c = 0; c < 24; c++) begin
        if (`CORE.issue_q[0].size() < 2) void'(`CORE.load(0, addr_of(near) + 8 * (c % 8), SIZE_8));
        if (c % 3 == 0) `CORE.store(addr_of(written) + 8 * (c % 8), `T.fresh_data(addr_of(written) + 8 * (c % 8), 8'h0f),
                                   8'h0f);
        @(negedge clk_i);
      end
      for (int c = 0; c < 1000 && !(`CORE.result_ready(first) && `CORE.result_ready(second)); c++) @(posedge clk_i);
      check(`CORE.result_ready(first) && `CORE.result_ready(second) && `CORE.result_kind[first] == LD_HIT &&
            `CORE.result_kind[second] == LD_HIT, $sformatf("%s: the two loads did not end as HITs", what));
      quiet();
    end
    watch_fill_acks = 0;
    note($sformatf("bank replays %0d", `CORE.replay_count[RPL_BANK]));
    check(late_answers == 0, $sformatf("%0d waiting loads were answered after the fill acknowledgement", late_answers));
  endtask

  // ===========================================================================
  // DOUBLE-BIT ERRORS FOUND BY A LOAD OUTSIDE THE TRANSACTION
  // ===========================================================================
  // ERR_INJ.DATA = 2 puts a double-bit error into word 0 of the next line filled. Thread 0 then
  // holds the line in its read set (a retired transactional load of word 3) or in its write set
  // (a transactional store to word 5), and a plain load of thread 0 or a load of thread 1 reads
  // word 0. Thread 0 must abort with cause uncorrectable once the load has found the error.
  task automatic test_uncorr_set_any_finder();
    int unsigned reached;
    `T.expect_clean_log = 0;
    `T.reg_write(RegPfCtrl, PfOff);
    `CORE.allow_uncorr = 1;
    `CORE.allow_poison = 1;
    reached = 0;
    for (int round = 0; round < 4; round++) begin
      line_addr_t line;
      string what;
      bit in_write_set;
      thread_t finder;
      int unsigned mark;
      int tag, found;
      longint unsigned answered, start;
      ld_kind_e kind;
      logic [63:0] data;
      in_write_set = round >= 2;
      finder = thread_t'(round % 2);
      what = $sformatf("%s line, %s", in_write_set ? "write-set" : "read-set",
                       finder == 0 ? "plain load of thread 0" : "load of thread 1");
      line = make_line(670000 + round, 50 + round);

      // The fill of the line carries the error in word 0
      `T.reg_write(RegErrInj, 32'h0);
      `T.reg_write(RegErrInj, 32'h2);
      `L2.grant_shared_pct = 0;
      `T.load_wait(0, addr_of(line) + 8, SIZE_8, kind, data);
      `L2.grant_shared_pct = 30;
      check(kind == LD_HIT, $sformatf("%s: the fill load answered %s", what, kind.name()));
      `T.reg_write(RegErrInj, 32'h0);
      quiet();

      mark = log_mark(0);
      cmd_expect(0, TCMD_BEGIN, TRSP_BEGIN, what);
      if (in_write_set) begin
        store(0, addr_of(line) + 40, 8'hff, 1);
        fence(0, what);
        check(tn_ref_model::in_write_set(line, 0), $sformatf("%s: the line is not in the write set", what));
      end else begin
        `T.load_wait(0, addr_of(line) + 24, SIZE_8, kind, data, 1);
        check(kind == LD_HIT, $sformatf("%s: the transactional load answered %s", what, kind.name()));
        `T.cycles(40);
        check(tn_ref_model::in_read_set(line, 0), $sformatf("%s: the line is not in the read set", what));
      end
      errors.delete();
      start = cycle;

      // The abort can come before the load's ERROR, which is what tells the model of the error
      tn_ref_model::uncorr_allowed(0);

      // The finder; thread 1's load of a W line of thread 0 is wrong-path, because it may be sent back
      tag = `CORE.load(finder, addr_of(line), SIZE_8, 0, 0, finder == 1 && in_write_set, '0, -1, 0, 0, finder);
      for (int c = 0; c < 200 && !`CORE.result_ready(tag); c++) @(posedge clk_i);
      `T.cycles(20);
      found = -1;
      foreach (errors[i]) if (found < 0 && errors[i].cause == ERR_ECC_UNCORR) found = i;
      answered = 0;
      for (int i = 0; i < LqDepth; i++)
        if (answers[i].size() != 0 && answers[i][$].at > start && load_line[i] == line && answers[i][$].kind == LD_ERROR)
          answered = answers[i][$].at;
      if (answered == 0) begin
        note($sformatf("%s: the load was not answered ERROR (%s), so it did not read the word",
                       what, `CORE.result_ready(tag) ? `CORE.result_kind[tag].name() : "no answer"));
        check(finder == 1 && in_write_set, $sformatf("%s: the load of the bad word was not answered ERROR", what));
      end else begin
        int abort;
        reached++;
        check(`CORE.result_err[tag] == LDERR_UNCORR, $sformatf("%s: the load answered ERROR %s", what,
                                                              `CORE.result_err[tag].name()));
        check(found >= 0, $sformatf("%s: ERR_ECC_UNCORR was not reported", what));
        abort = abort_since(0, mark);
        if (holds(abort >= 0, $sformatf("%s: thread 0 did not abort after the load's ERROR in cycle %0d", what,
                                        answered))) begin
          check(txn_log[0][abort].cause == CAUSE_UNCORR, $sformatf("%s: thread 0 aborted with cause %s", what,
                                                                 txn_log[0][abort].cause.name()));
          check(txn_log[0][abort].at + 3 >= answered && txn_log[0][abort].at <= answered + 3,
                $sformatf("%s: ABORT in cycle %0d, the load's ERROR in cycle %0d", what, txn_log[0][abort].at,
                          answered));
        end
      end
      if (abort_since(0, mark) < 0) begin
        txn_rsp_t rsp;
        cmd(0, TCMD_ABORT, rsp);
      end
      wait_acked(0);
      quiet();
      `T.reg_write(RegErrLog, 32'h1);
    end
    note($sformatf("%0d of 4 rounds found the error with a load", reached));
  endtask

  // ===========================================================================
  // TRANSACTION FLAGS JUDGED AT THE STATE READ
  // ===========================================================================
  function automatic int unsigned reports_of(err_e cause);
    int unsigned n;
    n = 0;
    foreach (errors[i]) if (errors[i].cause == cause) n++;
    return n;
  endfunction

  task automatic tend_commit(input string what);
    txn_rsp_t rsp;
    cmd(0, TCMD_END, rsp);
    check(rsp.kind == TRSP_COMMIT, $sformatf("%s: TEND answered %s %s, expected COMMIT", what, rsp.kind.name(),
                                             rsp.cause.name()));
  endtask

  // An uncached load with txn and no transaction is taken, answered MISS and reported. Thread 0
  // begins a transaction while its ReadUncached is out. The load ran as plain, so it must end as
  // a HIT with no abort, and EV_BAD_TXN counts it once.
  task automatic test_txn_flag_uncached_before_begin();
    logic [31:0] bad_before, bad_after;
    int unsigned mark;
    int tag;
    `T.expect_clean_log = 0;
    `T.reg_write(RegPfCtrl, PfOff);
    set_quiet_links();
    `L2.latency_min = 60;
    `L2.latency_max = 60;
    for (int round = 0; round < 2; round++) begin
      string what;
      longint unsigned begun;
      what = $sformatf("uncached load on port %0d", round);
      `T.counter(EV_BAD_TXN, bad_before);
      errors.delete();
      mark = log_mark(0);
      tag = `CORE.load(round, DeviceAddr + 8 * round, SIZE_8, 1, 1);
      for (int c = 0; c < 20 && !(`CORE.lq_of_tag(tag) >= 0 && `CORE.is_waiting(tag)); c++) @(posedge clk_i);
      check(`CORE.is_waiting(tag), $sformatf("%s: the load was not answered MISS", what));
      `T.cycles(1);
      cmd_expect(0, TCMD_BEGIN, TRSP_BEGIN, what);
      begun = cycle;
      check(!`CORE.result_ready(tag), $sformatf("%s: the load was answered before the BEGIN", what));
      for (int c = 0; c < 300 && !`CORE.result_ready(tag); c++) @(posedge clk_i);
      check(`CORE.result_ready(tag) && `CORE.result_kind[tag] == LD_HIT,
            $sformatf("%s: the load ended as %s %s, expected a HIT", what,
                      `CORE.result_ready(tag) ? `CORE.result_kind[tag].name() : "nothing",
                      `CORE.result_ready(tag) ? `CORE.result_err[tag].name() : ""));
      `T.cycles(20);
      check(abort_since(0, mark) < 0, $sformatf("%s: the transaction begun in cycle %0d aborted with cause %s", what,
                                                begun, abort_since(0, mark) < 0 ? "" :
                                                txn_log[0][abort_since(0, mark)].cause.name()));
      check(reports_of(ERR_TXN_NO_TXN) == 1 && reports_of(ERR_UNC_TXN) == 0,
            $sformatf("%s: %0d ERR_TXN_NO_TXN and %0d ERR_UNC_TXN reports, expected one and none", what,
                      reports_of(ERR_TXN_NO_TXN), reports_of(ERR_UNC_TXN)));
      `T.counter(EV_BAD_TXN, bad_after);
      check(bad_after == bad_before + 1, $sformatf("%s: EV_BAD_TXN moved by %0d, expected 1", what,
                                                   bad_after - bad_before));
      if (abort_since(0, mark) < 0) tend_commit(what);
      wait_acked(0);
      quiet();
      `T.reg_write(RegErrLog, 32'h1);
    end
  endtask

  // A cached load with txn and no transaction misses, thread 0 begins a transaction while it
  // waits, and the load is answered and retired in the transaction. It ran as plain, so its line
  // is not in the read set: a peer's write of it, or an L2 eviction, must not abort.
  task automatic test_txn_flag_miss_before_begin();
    int unsigned mark;
    int tag;
    `T.expect_clean_log = 0;
    `T.reg_write(RegPfCtrl, PfOff);
    set_quiet_links();
    `L2.latency_min = 60;
    `L2.latency_max = 60;
    for (int round = 0; round < 4; round++) begin
      line_addr_t line;
      string what;
      what = $sformatf("port %0d, %s", round % 2, round < 2 ? "peer write" : "L2 eviction");
      line = make_line(680000 + round, 60 + round);
      mark = log_mark(0);
      tag = `CORE.load(round % 2, addr_of(line) + 16, SIZE_8, 1);
      for (int c = 0; c < 20 && !`CORE.is_waiting(tag); c++) @(posedge clk_i);
      check(`CORE.is_waiting(tag), $sformatf("%s: the load was not answered MISS", what));
      `T.cycles(1);
      cmd_expect(0, TCMD_BEGIN, TRSP_BEGIN, what);
      check(!`CORE.result_ready(tag), $sformatf("%s: the load was answered before the BEGIN", what));
      for (int c = 0; c < 300 && !`CORE.result_ready(tag); c++) @(posedge clk_i);
      check(`CORE.result_ready(tag) && `CORE.result_kind[tag] == LD_HIT, $sformatf("%s: the load did not end as a HIT",
                                                                                  what));
      `T.cycles(40);
      check(!`CORE.tag_open(tag), $sformatf("%s: the load did not retire", what));
      if (round < 2) void'(`L2.submit(OP_PEER_WRITE, 1, line, '1, rand_line()));
      else void'(`L2.evict(line));
      `T.cycles(60);
      check(abort_since(0, mark) < 0, $sformatf("%s: the transaction aborted with cause %s", what,
                                                abort_since(0, mark) < 0 ? "" :
                                                txn_log[0][abort_since(0, mark)].cause.name()));
      if (abort_since(0, mark) < 0) tend_commit(what);
      wait_acked(0);
      quiet();
      `T.reg_write(RegErrLog, 32'h1);
    end
  endtask

  // A load with both txn and susp is taken four to one cycles before thread 0's TBEGIN. It read
  // the state before the transaction began, so the transaction must not abort.
  task automatic test_txn_susp_before_begin();
    line_addr_t line;
    int reached[5];
    `T.expect_clean_log = 0;
    `T.reg_write(RegPfCtrl, PfOff);
    set_quiet_links();
    line = make_line(690000, 70);
    hold_line(line, 0, "susp");
    foreach (reached[k]) reached[k] = 0;
    for (int round = 0; round < 16; round++) begin
      string what;
      int unsigned mark, port;
      int ahead;
      longint unsigned hold;
      txn_rsp_t rsp;
      int tag;
      port = round % 2;
      ahead = 4 - (round / 2) % 4;
      what = $sformatf("port %0d, load %0d cycles before TBEGIN", port, ahead);
      mark = log_mark(0);
      errors.delete();
      @(negedge clk_i);
      hold = cycle + 6;
      `CORE.cmd_hold_until = hold;
      fork
        cmd(0, TCMD_BEGIN, rsp);
        begin
          while (cycle + ahead < hold) @(negedge clk_i);
          tag = `CORE.load(port, addr_of(line) + 8 * (round % 8), SIZE_8, 1, 0, 0, '0, -1, 1);
        end
      join
      `CORE.cmd_hold_until = 0;
      check(rsp.kind == TRSP_BEGIN, $sformatf("%s: TBEGIN answered %s %s", what, rsp.kind.name(), rsp.cause.name()));
      `T.cycles(30);
      begin
        int lq;
        longint signed gap;
        lq = -1;
        for (int i = 0; i < LqDepth; i++) if (accept_at[i] > hold - 8 && load_line[i] == line) lq = i;
        gap = lq < 0 ? 99 : longint'(cmd_taken_at[0]) - longint'(accept_at[lq]);
        if (gap >= 1 && gap <= 4) begin
          reached[gap]++;
          check(abort_since(0, mark) < 0, $sformatf("%s: the load was taken %0d cycles before TBEGIN, which aborted with cause %s",
                                                    what, gap, abort_since(0, mark) < 0 ? "" :
                                                    txn_log[0][abort_since(0, mark)].cause.name()));
        end else note($sformatf("%s: the load was taken %0d cycles before TBEGIN, not judged", what, gap));
        check(reports_of(ERR_TXN_SUSPENDED) == 1, $sformatf("%s: %0d ERR_TXN_SUSPENDED reports, expected 1", what,
                                                            reports_of(ERR_TXN_SUSPENDED)));
      end
      if (abort_since(0, mark) < 0) tend_commit(what);
      wait_acked(0);
      quiet();
      `T.reg_write(RegErrLog, 32'h1);
    end
    note($sformatf("rounds with the load 1, 2, 3 and 4 cycles before TBEGIN: %0d %0d %0d %0d", reached[1], reached[2],
                   reached[3], reached[4]));
    for (int k = 1; k <= 4; k++) check(reached[k] != 0, $sformatf("no round had the load %0d cycles before TBEGIN", k));
  endtask

endmodule
