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
  localparam logic [ApbAddrW-1:0] RegErrLog = 12'h020;
  localparam logic [31:0] PfOff = 32'h0008_0420;

  `TN_TEST("abort_notice_w_line", test_abort_notice_w_line())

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

  always @(posedge clk_i) begin
    if (tn_tb_top.rst_n) begin
      for (int p = 0; p < NumLdPorts; p++) begin
        if (tn_tb_top.ld_req_valid[p] && tn_tb_top.ld_req_ready[p]) begin
          accept_at[tn_tb_top.ld_req[p].lq_id] = cycle;
          accept_port[tn_tb_top.ld_req[p].lq_id] = p;
        end
        if (tn_tb_top.ld_rsp_valid[p])
          answers[tn_tb_top.ld_rsp[p].lq_id].push_back('{cycle, p, tn_tb_top.ld_rsp[p].kind,
                                                         tn_tb_top.ld_rsp[p].replay, tn_tb_top.ld_rsp[p].err});
        if (tn_tb_top.ld_cor_valid[p])
          answers[tn_tb_top.ld_cor[p].lq_id].push_back('{cycle, p, LD_HIT, RPL_NONE, LDERR_NONE});
      end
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

endmodule
