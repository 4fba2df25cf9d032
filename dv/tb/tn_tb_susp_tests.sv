`include "tn_tb_test.svh"

module tn_tb_susp_tests
  import tn_pkg::*;
  import tn_tb_pkg::*;
(
  input logic clk_i
);

`define CORE tn_tb_top.u_core
`define L2 tn_tb_top.u_l2
`define T tn_tb_top.u_tests
`define ERRT tn_tb_top.u_err_tests

  localparam logic [ApbAddrW-1:0] RegPfCtrl = 12'h004;
  localparam logic [ApbAddrW-1:0] RegErrInj = 12'h008;
  localparam logic [ApbAddrW-1:0] RegTxnStatus = 12'h010;
  localparam logic [ApbAddrW-1:0] RegErrLog = 12'h020;
  localparam logic [ApbAddrW-1:0] RegErrCount = 12'h02C;
  localparam logic [31:0] PfOff = 32'h0008_0420;

  txn_cmd_e all_cmds[5] = '{TCMD_BEGIN, TCMD_END, TCMD_ABORT, TCMD_SUSPEND, TCMD_RESUME};
  txn_cmd_e mode_cmds[2] = '{TCMD_SUSPEND, TCMD_RESUME};
  txn_cmd_e ack_cases[3] = '{TCMD_SUSPEND, TCMD_RESUME, TCMD_BEGIN};
  int unsigned cmd_with_retire[2];  // mode commands taken in a cycle with a retire on the port

  // Abort sources that a mode command is swept against
  typedef enum int unsigned {
    SRC_SNOOP,
    SRC_EVICT,
    SRC_SIGNATURE,
    SRC_CAPACITY,
    SRC_POISON,
    SRC_UNCACHEABLE,
    SRC_UNCORR,
    SRC_BAD_ACCESS,
    SRC_RETIRE,
    SRC_DRAIN
  } source_e;

  `TN_TEST("susp_legality", test_legality())
  `TN_TEST("susp_meeting", test_meeting())
  `TN_TEST("susp_su1_load", test_su1_load())
  `TN_TEST("susp_su2_store", test_su2_store())
  `TN_TEST("susp_su3_forward", test_su3_forward())
  `TN_TEST("susp_su4_same_cycle", test_su4_same_cycle())
  `TN_TEST("susp_su5_ack", test_su5_ack())
  `TN_TEST("susp_peer_writes", test_peer_writes())
  `TN_TEST("susp_store_read_set", test_store_read_set())
  `TN_TEST("susp_early_txn_load", test_early_txn_load())
  `TN_TEST("susp_bad_access", test_bad_access())
  `TN_TEST("susp_reset", test_reset())
  `TN_TEST("txn_susp_random", test_susp_random())
  `TN_TEST("susp_plain_before_fence", test_plain_before_fence())
  `TN_TEST("susp_store_wclean", test_store_wclean())
  `TN_TEST("susp_store_rset_shared", test_store_rset_shared())
  `TN_TEST("susp_load_live_store", test_load_live_store())
  `TN_TEST("susp_uncached", test_uncached())

  // ===========================================================================
  // HELPERS
  // ===========================================================================
  task automatic cmd(input txn_cmd_e c, output txn_rsp_t rsp);
    `CORE.txn_command(c, rsp);
  endtask

  task automatic cmd_expect(input txn_cmd_e c, input txn_rsp_e kind);
    txn_rsp_t rsp;
    cmd(c, rsp);
    check(rsp.kind == kind, $sformatf("%s answered %s %s, expected %s", c.name(), rsp.kind.name(), rsp.cause.name(),
                                      kind.name()));
  endtask

  task automatic tbegin();
    cmd_expect(TCMD_BEGIN, TRSP_BEGIN);
  endtask

  task automatic suspend();
    cmd_expect(TCMD_SUSPEND, TRSP_SUSPEND);
  endtask

  task automatic resume();
    cmd_expect(TCMD_RESUME, TRSP_RESUME);
  endtask

  task automatic tend_commit(input string what);
    txn_rsp_t rsp;
    while (`CORE.store_q.size() != 0) @(posedge clk_i);
    cmd(TCMD_END, rsp);
    check(rsp.kind == TRSP_COMMIT, $sformatf("%s: TEND answered %s %s", what, rsp.kind.name(), rsp.cause.name()));
  endtask

  function automatic int unsigned aborts_since(int unsigned mark);
    int unsigned n;
    n = 0;
    for (int i = mark; i < `CORE.txn_log.size(); i++) if (`CORE.txn_log[i].kind == TRSP_ABORT) n++;
    return n;
  endfunction

  function automatic cause_e first_abort_since(int unsigned mark);
    for (int i = mark; i < `CORE.txn_log.size(); i++)
      if (`CORE.txn_log[i].kind == TRSP_ABORT) return `CORE.txn_log[i].cause;
    return CAUSE_NONE;
  endfunction

  task automatic wait_abort(input int unsigned mark, input cause_e cause, input string what,
                            input int unsigned timeout = 2000);
    longint unsigned start;
    start = cycle;
    while (aborts_since(mark) == 0 && cycle - start < timeout) @(posedge clk_i);
    check(aborts_since(mark) != 0, $sformatf("%s: no abort", what));
    if (aborts_since(mark) != 0)
      check(first_abort_since(mark) == cause, $sformatf("%s: abort cause %s, expected %s", what,
                                                         first_abort_since(mark).name(), cause.name()));
  endtask

  task automatic ack_now();
    `CORE.ack_at = cycle;
    `CORE.aborted_wait = 1;
    `T.cycles(4);
  endtask

  // A suspended load; returns its handle
  function automatic int sload(int unsigned port, logic [PaW-1:0] addr, size_e size = SIZE_8, bit wrong_path = 0,
                               bit nonspec = 0, bit uncached = 0);
    return `CORE.load(port, addr, size, 0, uncached, wrong_path, '0, -1, 1, nonspec);
  endfunction

  function automatic void sstore(logic [PaW-1:0] addr, logic [7:0] be, bit uncached = 0);
    `CORE.store({addr[PaW-1:3], 3'b000}, `T.fresh_data(addr, be), be, 0, uncached, 1);
  endfunction

  task automatic tload(input int unsigned port, input logic [PaW-1:0] addr, output ld_kind_e kind);
    logic [63:0] data;
    `T.load_wait(port, addr, SIZE_8, kind, data, 1);
  endtask

  // Waits for st_idle_o, as a fence of the core does
  task automatic fence(input string what, input int unsigned timeout = 3000);
    longint unsigned start;
    start = cycle;
    while (`CORE.store_q.size() != 0 && cycle - start < timeout) @(posedge clk_i);
    @(posedge clk_i);
    @(posedge clk_i);
    while (!tn_tb_top.st_idle && cycle - start < timeout) @(posedge clk_i);
    check(tn_tb_top.st_idle, $sformatf("%s: the fence on st_idle_o did not complete in %0d cycles", what, timeout));
  endtask

  // TXN_STATUS against the model: DEPTH outside an abort, ACTIVE, ABORTING and SUSPENDED
  task automatic status_check(input string what);
    logic [31:0] value;
    logic [31:0] want;
    logic [31:0] mask;
    `T.cycles(2);
    `T.reg_read(RegTxnStatus, value);
    want = tn_ref_model::status_expected();
    mask = tn_ref_model::txn_aborting ? 32'h0000_0700 : 32'h0000_070f;
    check((value & mask) == (want & mask), $sformatf("%s: TXN_STATUS reads %h, the model expects %h under mask %h",
                                                      what, value, want, mask));
  endtask

  // The last judged command logged its cause once, or nothing was logged
  task automatic log_check(input string what);
    logic [31:0] log;
    logic [31:0] count;
    err_e want;
    want = tn_ref_model::cmd_history[tn_ref_model::cmd_history.size() - 1].err;
    `T.cycles(4);
    `T.reg_read(RegErrLog, log);
    `T.reg_read(RegErrCount, count);
    if (want == ERR_NONE) check(!log[0], $sformatf("%s: ERR_LOG reads %h, expected nothing logged", what, log));
    else begin
      check(log[0] && log[12:8] == 5'(want), $sformatf("%s: ERR_LOG reads %h, expected %s", what, log, want.name()));
      check(count == 1, $sformatf("%s: ERR_COUNT reads %0d, expected 1", what, count));
    end
    `T.reg_write(RegErrLog, 32'h1);
  endtask

  // One command with its answer, log entry and status checked against the model
  task automatic judged(input txn_cmd_e c, input string what);
    txn_rsp_t rsp;
    int unsigned earlier;
    earlier = tn_ref_model::cmd_history.size();
    cmd(c, rsp);
    check(tn_ref_model::cmd_history.size() == earlier + 1, $sformatf("%s: %s was not judged", what, c.name()));
    log_check($sformatf("%s, %s", what, c.name()));
    status_check($sformatf("%s, after %s", what, c.name()));
  endtask

  function automatic bit line_resident(line_addr_t line);
    return `L2.dut_of(line) != MESI_I;
  endfunction

  // Brings a line in and makes it M, so that later stores drain without an ownership miss
  task automatic own_line(input line_addr_t line);
    `T.sweep({line});
    `T.st(addr_of(line) + 56, 8'hff);
    `T.wait_quiet();
  endtask

  // ===========================================================================
  // LEGALITY TABLE
  // ===========================================================================
  // Every command in every state of the suspended flag, the transaction and a pending abort.
  // The model judges each one, the core model checks its answer, and the test checks the log,
  // TXN_STATUS and, between phases, every counter.
  task automatic test_legality();
    `T.expect_clean_log = 0;
    `CORE.auto_ack = 0;
    `CORE.judge_all = 1;
    `T.reg_write(RegPfCtrl, PfOff);

    // No transaction, flag clear
    foreach (all_cmds[i]) if (all_cmds[i] != TCMD_BEGIN && all_cmds[i] != TCMD_ABORT) judged(all_cmds[i], "idle");

    // Aborting after TABORT with no transaction, flag clear
    judged(TCMD_ABORT, "idle");
    foreach (all_cmds[i]) if (all_cmds[i] != TCMD_SUSPEND) judged(all_cmds[i], "aborting");

    // Aborting, flag set, then TRESUME, TSUSPEND again and the acknowledgement
    judged(TCMD_SUSPEND, "aborting");
    foreach (all_cmds[i]) if (all_cmds[i] != TCMD_RESUME) judged(all_cmds[i], "aborting and suspended");
    judged(TCMD_RESUME, "aborting and suspended");
    judged(TCMD_SUSPEND, "aborting");
    ack_now();
    status_check("acknowledged while suspended");
    `ERRT.compare_counters("commands with no transaction");

    // Active at depth 2, flag clear and set
    judged(TCMD_BEGIN, "idle");
    judged(TCMD_BEGIN, "active");
    judged(TCMD_RESUME, "active at depth 2");
    judged(TCMD_SUSPEND, "active at depth 2");
    judged(TCMD_SUSPEND, "suspended at depth 2");
    judged(TCMD_RESUME, "suspended at depth 2");
    judged(TCMD_SUSPEND, "active at depth 2");
    judged(TCMD_BEGIN, "suspended at depth 2");
    judged(TCMD_RESUME, "aborting after TBEGIN while suspended");
    ack_now();
    status_check("acknowledged after TRESUME");

    // TEND while suspended, acknowledged with the flag set
    judged(TCMD_BEGIN, "idle");
    judged(TCMD_SUSPEND, "active at depth 1");
    judged(TCMD_END, "suspended at depth 1");
    ack_now();
    status_check("acknowledged without TRESUME");

    // TABORT while suspended keeps the flag
    judged(TCMD_BEGIN, "idle");
    judged(TCMD_SUSPEND, "active at depth 1");
    judged(TCMD_ABORT, "suspended at depth 1");
    judged(TCMD_END, "aborting and suspended");
    judged(TCMD_RESUME, "aborting and suspended");
    ack_now();

    // A suspended region that ends before TEND commits
    judged(TCMD_BEGIN, "idle");
    judged(TCMD_SUSPEND, "active at depth 1");
    judged(TCMD_RESUME, "suspended at depth 1");
    judged(TCMD_END, "active at depth 1");
    `ERRT.compare_counters("commands in transactions");

    // A command and the acknowledgement in one cycle: the command first, then the flag is clear
    foreach (ack_cases[i]) begin
      judged(TCMD_BEGIN, "idle");
      judged(TCMD_ABORT, "active at depth 1");
      if (ack_cases[i] == TCMD_RESUME) judged(TCMD_SUSPEND, "aborting");
      `CORE.ack_at = cycle + 6;
      `CORE.cmd_hold_until = cycle + 6;
      `CORE.aborted_wait = 1;
      judged(ack_cases[i], "aborting, with the acknowledgement in the same cycle");
      check(`CORE.last_ack_at + 1 == `CORE.cmd_taken_at, $sformatf("%s taken in cycle %0d, acknowledgement in %0d",
                                                                   ack_cases[i].name(), `CORE.cmd_taken_at,
                                                                   `CORE.last_ack_at + 1));
      `CORE.cmd_hold_until = 0;
      status_check("after a command beside the acknowledgement");
    end
    `ERRT.compare_counters("commands beside the acknowledgement");
    `CORE.judge_all = 0;
    `CORE.auto_ack = 1;
  endtask


  // ===========================================================================
  // MEETING TABLE: COMMIT WAIT AND RETIRE
  // ===========================================================================
  task automatic test_meeting();
    line_addr_t line;
    line_addr_t far;
    int unsigned mark;
    `T.expect_clean_log = 0;
    `T.reg_write(RegPfCtrl, PfOff);

    // A mode command during a commit wait is not taken before the commit, then judged with no transaction
    foreach (mode_cmds[k]) begin
      int unsigned answers;
      bit stalled;
      far = make_line(90000 + k, 40 + k);
      `L2.latency_min = 150;
      `L2.latency_max = 150;
      tbegin();
      `T.st(addr_of(far), 8'hff, 1);
      while (`CORE.store_q.size() != 0) @(posedge clk_i);
      answers = `CORE.mode_log.size();
      fork
        tend_commit($sformatf("TEND with %s waiting behind it", mode_cmds[k].name()));
      join_none
      while (!`CORE.cmd_taken) @(posedge clk_i);
      `T.cycles(2);
      `CORE.extra_kind = mode_cmds[k];
      `CORE.extra_send = 1;
      stalled = 0;
      for (int c = 0; c < 40; c++) begin
        @(posedge clk_i);
        if (tn_tb_top.txn_cmd_valid && !tn_tb_top.txn_cmd_ready && tn_tb_top.txn_cmd.cmd == mode_cmds[k]) stalled = 1;
      end
      check(stalled, $sformatf("%s was not held off during the commit wait", mode_cmds[k].name()));
      wait fork;
      for (int c = 0; c < 50 && `CORE.mode_log.size() == answers; c++) @(posedge clk_i);
      check(`CORE.mode_log.size() == answers + 1 && `CORE.mode_log[$].kind == TRSP_ILLEGAL,
            $sformatf("%s held off by a commit wait was not answered ILLEGAL after the commit", mode_cmds[k].name()));
      `L2.latency_min = 15;
      `L2.latency_max = 60;
      `T.wait_quiet();
      `T.reg_write(RegErrLog, 32'h1);
    end

    // A mode command and a retire in one cycle: the retire sets R
    for (int offset = 0; offset < 6; offset++)
      foreach (mode_cmds[k]) begin
        int lq;
        ld_kind_e kind;
        logic [63:0] data;
        line = make_line(90100 + 8 * offset + k, 50 + offset);
        mark = `CORE.txn_log.size();
        tbegin();
        if (mode_cmds[k] == TCMD_RESUME) suspend();
        `CORE.park_next = 1;
        `T.load_wait(0, addr_of(line), SIZE_8, kind, data, 1);
        `CORE.park_next = 0;
        lq = `CORE.lq_of_tag(`CORE.next_tag - 1);
        `T.cycles(4);
        `CORE.cmd_hold_until = cycle + 3 + offset;
        fork
          begin
            txn_rsp_t rsp;
            cmd(mode_cmds[k], rsp);
          end
        join_none
        `T.cycles(5);
        if (lq >= 0) `CORE.retire_now(lq);
        wait fork;
        `CORE.cmd_hold_until = 0;
        if (mode_cmds[k] == TCMD_SUSPEND) resume();
        `T.cycles(10);
        void'(`L2.submit(OP_PEER_WRITE, 1, line, '1, rand_line()));
        wait_abort(mark, CAUSE_CONFLICT, $sformatf("%s at offset %0d from the retire, then a peer write",
                                                   mode_cmds[k].name(), offset));
        `T.wait_quiet();
      end
    foreach (mode_cmds[k])
      check(cmd_with_retire[k] != 0, $sformatf("no %s was taken in the cycle of a retire", mode_cmds[k].name()));
  endtask


  always @(posedge clk_i)
    if (tn_tb_top.txn_cmd_valid && tn_tb_top.txn_cmd_ready && tn_tb_top.ret_valid != '0) begin
      if (tn_tb_top.txn_cmd.cmd == TCMD_SUSPEND) cmd_with_retire[0]++;
      if (tn_tb_top.txn_cmd.cmd == TCMD_RESUME) cmd_with_retire[1]++;
    end


  // ===========================================================================
  // SU-1: LOADS AFTER TEND AND SUSPENDED LOADS OF THE WRITE SET
  // ===========================================================================
  task automatic test_su1_load();
    line_addr_t line;
    int unsigned mark;
    int tag;
    logic [31:0] rpl_before, rpl_after, susp_before, susp_after;
    ld_kind_e kind;
    logic [63:0] data;
    `T.expect_clean_log = 0;
    `T.reg_write(RegPfCtrl, PfOff);

    // TEND, then a plain load of the transaction's own data issued early: every round commits
    for (int offset = 0; offset < 12; offset++) begin
      line = make_line(91000 + offset, 60 + offset % 8);
      own_line(line);
      tbegin();
      `T.st(addr_of(line) + 8, 8'hff, 1);
      while (`CORE.store_q.size() != 0) @(posedge clk_i);
      fork
        tend_commit($sformatf("plain load %0d cycles after TEND", offset));
        begin
          `T.cycles(offset);
          `T.load_wait(offset % 2, addr_of(line) + 8, SIZE_8, kind, data);
        end
      join
      `T.wait_quiet();
    end

    // A wrong-path suspended load of a W line replays without an abort and is squashed
    line = make_line(91100, 70);
    own_line(line);
    mark = `CORE.txn_log.size();
    tbegin();
    `T.st(addr_of(line) + 16, 8'hff, 1);
    fence("transactional store");
    suspend();
    `T.counter(EV_RPL_TXN, rpl_before);
    `T.counter(EV_ABT_SUSP, susp_before);
    tag = sload(0, addr_of(line) + 16, SIZE_8, 1);
    `T.cycles(80);
    check(`CORE.result_rpl_txn.exists(tag), "the wrong-path suspended load of the W line got no RPL_TXN");
    check(aborts_since(mark) == 0, "a wrong-path suspended load of the W line aborted the transaction");
    `T.counter(EV_RPL_TXN, rpl_after);
    check(rpl_after == rpl_before + 1, $sformatf("EV_RPL_TXN moved from %0d to %0d over one RPL_TXN", rpl_before,
                                                 rpl_after));

    // The same load on the right path goes again as nonspec: abort, then the pre-transaction value
    `CORE.resume_before_ack = 1;
    tag = sload(1, addr_of(line) + 16);
    while (!`CORE.result_ready(tag)) @(posedge clk_i);
    check(`CORE.result_rpl_txn.exists(tag), "the suspended load of the W line got no RPL_TXN");
    check(`CORE.result_kind[tag] == LD_HIT, $sformatf("the nonspec suspended load answered %s in the end",
                                                      `CORE.result_kind[tag].name()));
    wait_abort(mark, CAUSE_CONFLICT, "nonspec suspended load of a W line");
    `T.wait_quiet();
    `T.counter(EV_ABT_SUSP, susp_after);
    check(susp_after == susp_before + 1, $sformatf("EV_ABT_SUSP moved from %0d to %0d over one abort", susp_before,
                                                   susp_after));
    check(`CORE.mode_log.size() != 0 && `CORE.mode_log[$].kind == TRSP_RESUME && `CORE.mode_log[$].depth == 0,
          "the core model's TRESUME after the abort was not answered RESUME at depth 0");
    check(!tn_ref_model::susp_flag, "the suspended flag is set after TRESUME and the acknowledgement");
    `CORE.resume_before_ack = 0;

    // A live transactional entry, not yet drained, meets a suspended load in one byte
    line = make_line(91200, 71);
    `L2.latency_min = 200;
    `L2.latency_max = 200;
    mark = `CORE.txn_log.size();
    tbegin();
    `CORE.store(addr_of(line) + 24, `T.fresh_data(addr_of(line) + 24, 8'h80), 8'h80, 1);
    suspend();
    tag = sload(0, addr_of(line) + 31, SIZE_1, 1);
    `T.cycles(60);
    check(`CORE.result_rpl_txn.exists(tag), "the wrong-path suspended load over a live transactional entry got no RPL_TXN");
    check(aborts_since(mark) == 0, "a wrong-path suspended load over a live transactional entry aborted");
    tag = sload(0, addr_of(line) + 28, SIZE_4);
    `T.cycles(60);
    check(`CORE.result_rpl_txn.exists(tag), "the suspended load over a live transactional entry got no RPL_TXN");
    wait_abort(mark, CAUSE_CONFLICT, "nonspec suspended load over a live transactional entry");
    `L2.latency_min = 15;
    `L2.latency_max = 60;
    `T.wait_quiet();
    `T.sweep({line});
  endtask

  // ===========================================================================
  // SU-2: STORES AFTER TEND, SUSPENDED STORES TO THE WRITE SET AND FENCES
  // ===========================================================================
  task automatic test_su2_store();
    line_addr_t line;
    line_addr_t lines[$];
    int unsigned mark;
    logic [31:0] susp_before, susp_after;
    ld_kind_e kind;
    `T.expect_clean_log = 0;
    `T.reg_write(RegPfCtrl, PfOff);
    `L2.send_stall_pct = 0;

    // A plain store after TEND meets W at its drain around the commit: every round commits
    for (int offset = 0; offset < 16; offset++) begin
      line = make_line(92000 + offset, 80 + offset % 8);
      own_line(line);
      tbegin();
      `T.st(addr_of(line), 8'hff, 1);
      if (offset >= 8) fence("transactional store before TEND");
      while (`CORE.store_q.size() != 0) @(posedge clk_i);
      fork
        tend_commit($sformatf("plain store %0d cycles after TEND", offset % 8));
        begin
          `T.cycles(offset % 8);
          `T.st(addr_of(line) + 8, 8'hff);
        end
      join
      `T.wait_quiet();
      `T.sweep({line});
    end

    // A suspended store onto W aborts the transaction, then writes; a fence completes while suspended
    line = make_line(92100, 90);
    own_line(line);
    `CORE.auto_ack = 0;
    mark = `CORE.txn_log.size();
    tbegin();
    `T.st(addr_of(line) + 8, 8'hff, 1);
    fence("transactional store");
    suspend();
    `T.counter(EV_ABT_SUSP, susp_before);
    sstore(addr_of(line) + 16, 8'hff);
    fence("suspended store onto W");
    wait_abort(mark, CAUSE_CONFLICT, "suspended store onto a W line");
    status_check("aborted by a suspended store, before TRESUME");
    resume();
    ack_now();
    `CORE.auto_ack = 1;
    `T.wait_quiet();
    `T.counter(EV_ABT_SUSP, susp_after);
    check(susp_after == susp_before + 1, $sformatf("EV_ABT_SUSP moved from %0d to %0d over one abort", susp_before,
                                                   susp_after));
    // The store is in the pre-transaction line, as the peer read and the sweep see it
    void'(`L2.submit(OP_PEER_READ, 2, line, '0, '0));
    `T.wait_quiet();
    `T.sweep({line});

    // Suspended stores to an R line and to a plain line: the fence completes with the transaction live
    for (int i = 0; i < 3; i++) lines.push_back(make_line(92200 + i, 91 + i));
    foreach (lines[i]) own_line(lines[i]);
    mark = `CORE.txn_log.size();
    tbegin();
    tload(0, addr_of(lines[0]), kind);
    `T.st(addr_of(lines[1]), 8'hff, 1);
    `T.cycles(20);
    suspend();
    sstore(addr_of(lines[0]) + 8, 8'h0f);
    sstore(addr_of(lines[2]) + 8, 8'hff);
    sstore(addr_of(make_line(92210, 94)), 8'hff);
    fence("suspended stores to an R line, a plain line and an absent line");
    check(aborts_since(mark) == 0, "suspended stores to an R line and to plain lines aborted the transaction");
    resume();
    tend_commit("suspended stores to R and plain lines");
    `T.wait_quiet();
    `T.sweep(lines);
  endtask

  // ===========================================================================
  // SU-3: TRANSACTIONAL LOAD FORWARDED FROM A SUSPENDED STORE
  // ===========================================================================
  task automatic test_su3_forward();
    line_addr_t line;
    int unsigned mark;
    ld_kind_e kind;
    logic [63:0] data;
    `T.reg_write(RegPfCtrl, PfOff);
    `L2.latency_min = 60;
    `L2.latency_max = 60;
    for (int round = 0; round < 4; round++) begin
      line = make_line(93000 + round, 100 + round);
      mark = `CORE.txn_log.size();
      tbegin();
      suspend();
      sstore(addr_of(line) + 8 * round, 8'hff);
      resume();
      `T.cycles(round);
      `T.load_wait(round % 2, addr_of(line) + 8 * round, round < 2 ? SIZE_8 : SIZE_4, kind, data, 1);
      check(kind == LD_HIT, $sformatf("round %0d: the covered transactional load answered %s", round, kind.name()));
      `T.cycles(40);
      `T.wait_quiet();
      check(aborts_since(mark) == 0, $sformatf("round %0d: aborted before the peer write", round));
      void'(`L2.submit(OP_PEER_WRITE, 1 + round % 3, line, '1, rand_line()));
      wait_abort(mark, CAUSE_CONFLICT, $sformatf("round %0d: peer write to a line read by a forwarded load", round));
      `T.wait_quiet();
    end
    `L2.latency_min = 15;
    `L2.latency_max = 60;
  endtask

  // ===========================================================================
  // SU-4: MODE COMMANDS IN THE CYCLE OF AN ABORT
  // ===========================================================================
  // Sweeps the cycle a TSUSPEND or TRESUME is taken over the cycle in which each abort source
  // decides. Every answer is checked by the core model; the sweep must reach the same cycle.
  task automatic test_su4_same_cycle();
    int unsigned combined;
    `T.expect_clean_log = 0;
    `T.reg_write(RegPfCtrl, PfOff);
    `L2.send_stall_pct = 0;
    `L2.credit_stall_pct = 0;
    `L2.latency_min = 15;
    `L2.latency_max = 15;
    `CORE.auto_ack = 0;
    `CORE.allow_poison = 1;
    `CORE.allow_uncorr = 1;
    // An illegal TSUSPEND or TRESUME in the cycle of a snoop abort is answered by the ABORT with no mode
    foreach (mode_cmds[k]) begin
      combined = 0;
      for (int offset = 0; offset < 24 && combined == 0; offset++) begin
        bit hit;
        same_cycle_round(SRC_SNOOP, mode_cmds[k], offset, 0, hit);
        if (hit) combined++;
      end
      check(combined != 0, $sformatf("no offset took an illegal %s in the cycle of the snoop abort",
                                     mode_cmds[k].name()));
    end
    note($sformatf("%0d ABORT responses answered an illegal mode command", `CORE.illegal_mode_aborts));
    for (int s = 0; s <= int'(SRC_DRAIN); s++)
      foreach (mode_cmds[k]) begin
        source_e source;
        source = source_e'(s);
        combined = 0;
        for (int offset = 0; offset < 48 && combined == 0; offset++) begin
          bit hit;
          int unsigned failed;
          failed = failures;
          same_cycle_round(source, mode_cmds[k], offset, 1, hit);
          if (hit) combined++;
          if (failures != failed) break;
        end
        note($sformatf("%s against %s: %s", mode_cmds[k].name(), source.name(), combined ? "met in one cycle" :
                       "never met"));
        check(combined != 0, $sformatf("no offset took %s in the cycle of the %s abort", mode_cmds[k].name(),
                                       source.name()));
        if (!tn_tb_top.st_idle) begin
          fail("the store side did not go idle after the sweep, so the test stops");
          return;
        end
      end
    note($sformatf("%0d ABORT responses carried a mode", `CORE.mode_aborts));
    `CORE.auto_ack = 1;
  endtask

  task automatic same_cycle_round(input source_e source, input txn_cmd_e which, input int offset, input bit legal,
                                  output bit hit);
    line_addr_t line;
    line_addr_t set_lines[$];
    int unsigned mark;
    int unsigned round;
    int gone;
    int lq;
    int cmd_index;
    int unsigned illegal_before;
    longint unsigned base;
    ld_kind_e kind;
    logic [63:0] data;
    round = `CORE.txn_log.size();
    line = make_line(94000 + round, (round * 7) % NumSets);
    lq = -1;

    // Preconditions of the source, outside the transaction where they must be
    if (source == SRC_POISON) begin
      `L2.poison_lines[line] = 1;
      `T.load_wait(0, addr_of(line), SIZE_8, kind, data);
    end
    if (source == SRC_DRAIN) own_line(line);
    if (source == SRC_CAPACITY) begin
      for (int i = 0; i < NumWays; i++) set_lines.push_back(make_line(180000 + 16 * round + i, line_set(line)));
      `T.sweep(set_lines);
    end
    if (source == SRC_UNCORR) begin
      `T.reg_write(RegErrInj, 32'h0);
      `T.reg_write(RegErrInj, 32'h2);
    end
    `T.wait_quiet();
    `T.reg_write(RegErrLog, 32'h1);

    mark = `CORE.txn_log.size();
    tbegin();
    case (source)
      SRC_SNOOP, SRC_EVICT: begin
        tload(0, addr_of(line), kind);
        `T.cycles(30);
      end
      SRC_UNCORR: begin
        tload(0, addr_of(line) + 8, kind);
        `T.cycles(30);
      end
      SRC_RETIRE: begin
        `CORE.park_next = 1;
        `T.load_wait(0, addr_of(line), SIZE_8, kind, data, 1);
        `CORE.park_next = 0;
        lq = `CORE.lq_of_tag(`CORE.next_tag - 1);
        void'(`L2.submit(OP_PEER_WRITE, 1, line, '1, rand_line()));
        for (int c = 0; c < 400 && !(lq >= 0 && `CORE.lq[lq].noticed); c++) @(posedge clk_i);
        check(lq >= 0 && `CORE.lq[lq].noticed, "the parked transactional load got no notice");
      end
      SRC_DRAIN: begin
        `T.st(addr_of(line) + 8, 8'hff, 1);
        fence("transactional store");
      end
      SRC_SIGNATURE: begin
        // A read-set line leaves into the signature; its parked load's notice tells which
        tn_tb_top.u_txn_tests.fill_over_set(line_set(line), 200000 + 16 * round, set_lines, gone);
        if (gone < 0) begin
          txn_rsp_t rsp;
          note("no read-set line was seen to leave, so the round is skipped");
          cmd(TCMD_ABORT, rsp);
          ack_now();
          `T.wait_quiet();
          hit = 0;
          return;
        end
        line = set_lines[gone];
      end
      SRC_CAPACITY: begin
        foreach (set_lines[i]) `T.st(addr_of(set_lines[i]) + 8, 8'hff, 1);
        `T.wait_quiet();
      end
      default: ;
    endcase
    // TRESUME is legal when suspended, TSUSPEND when not
    if ((which == TCMD_RESUME) == legal) suspend();
    `T.cycles(2);
    cmd_index = tn_ref_model::cmd_history.size();
    illegal_before = `CORE.illegal_mode_aborts;

    // Trigger at base, the command driven from base - 4 + offset
    base = cycle + 6;
    `CORE.cmd_hold_until = base - 4 + offset;
    fork
      begin
        txn_rsp_t rsp;
        cmd(which, rsp);
      end
    join_none
    while (cycle < base) @(posedge clk_i);
    case (source)
      SRC_SNOOP: begin
        void'(`L2.submit(OP_PEER_WRITE, 2, line, '1, rand_line()));
        `L2.ops[`L2.ops.size() - 1].ready = cycle;
      end
      SRC_EVICT: begin
        void'(`L2.submit(OP_EVICT, 0, line, '0, '0));
        `L2.ops[`L2.ops.size() - 1].ready = cycle;
      end
      SRC_SIGNATURE: begin
        void'(`L2.submit(OP_PEER_WRITE, 3, line, '1, rand_line()));
        `L2.ops[`L2.ops.size() - 1].ready = cycle;
      end
      SRC_CAPACITY: void'(`CORE.load(1, addr_of(line), SIZE_8, 1));
      SRC_POISON: void'(`CORE.load(0, addr_of(line), SIZE_8, 1));
      SRC_UNCACHEABLE: void'(`CORE.load(0, UncachedBase + 48'h300, SIZE_8, 1, 1));
      SRC_UNCORR: void'(`CORE.load(1, addr_of(line), SIZE_8, 1));
      SRC_BAD_ACCESS: void'(`CORE.load(0, addr_of(line), SIZE_8, 1, 0, 0, '0, -1, 1));
      SRC_RETIRE: if (lq >= 0) `CORE.retire_now(lq);
      SRC_DRAIN: sstore(addr_of(line) + 16, 8'hff);
      default: ;
    endcase
    wait fork;
    `CORE.cmd_hold_until = 0;
    for (int c = 0; c < 300 && aborts_since(mark) == 0; c++) @(posedge clk_i);
    `T.cycles(6);
    check(aborts_since(mark) == 1, $sformatf("%s against %s at offset %0d: %0d ABORT responses, expected one",
                                             which.name(), source.name(), offset, aborts_since(mark)));
    hit = !legal && `CORE.illegal_mode_aborts != illegal_before;
    for (int i = mark; i < `CORE.txn_log.size(); i++)
      if (legal && `CORE.txn_log[i].kind == TRSP_ABORT && `CORE.txn_log[i].mode != TMODE_NONE) hit = 1;
    if (tn_ref_model::cmd_history.size() > cmd_index)
      check(tn_ref_model::cmd_history[cmd_index].cmd == which, "the swept command was not judged");
    status_check($sformatf("%s against %s at offset %0d, before the acknowledgement", which.name(), source.name(),
                           offset));

    // The core acts on the abort at its TRESUME when still suspended, then acknowledges
    if (tn_ref_model::susp_flag) resume();
    ack_now();
    `T.wait_quiet();
    if (source == SRC_UNCORR) `T.reg_write(RegErrInj, 32'h0);
    `T.reg_write(RegErrLog, 32'h1);
  endtask

  // ===========================================================================
  // SU-5: ABORT WHILE SUSPENDED
  // ===========================================================================
  task automatic test_su5_ack();
    line_addr_t line;
    int unsigned mark;
    int unsigned answers;
    ld_kind_e kind;
    `T.reg_write(RegPfCtrl, PfOff);
    for (int round = 0; round < 3; round++) begin
      line = make_line(95000 + round, 110 + round);
      mark = `CORE.txn_log.size();
      answers = `CORE.mode_log.size();
      `CORE.auto_ack = round != 2;
      `CORE.resume_before_ack = round == 1;
      tbegin();
      tload(0, addr_of(line), kind);
      `T.cycles(30);
      suspend();
      void'(`L2.submit(OP_PEER_WRITE, 1, line, '1, rand_line()));
      wait_abort(mark, CAUSE_CONFLICT, $sformatf("round %0d: peer write while suspended", round));
      if (round == 2) begin
        // The test is the core: TRESUME first, then the acknowledgement
        status_check("aborted while suspended");
        resume();
        check(`CORE.mode_log[$].depth == 0, "TRESUME after the abort answered a depth other than 0");
        status_check("TRESUME after the abort");
        ack_now();
      end
      `T.wait_quiet();
      status_check($sformatf("round %0d: acknowledged", round));
      case (round)
        0: check(`CORE.mode_log.size() == answers + 1, "the core model sent a TRESUME though it restores at once");
        1: begin
          check(`CORE.mode_log.size() == answers + 2 && `CORE.mode_log[$].kind == TRSP_RESUME &&
                `CORE.mode_log[$].depth == 0, "the TRESUME sent before the acknowledgement was not answered RESUME 0");
          check(`CORE.mode_log_at[$] <= `CORE.last_ack_at, "the acknowledgement went before the TRESUME answer");
        end
        default: ;
      endcase
      check(!tn_ref_model::susp_flag, "the suspended flag stayed set after the acknowledgement");
      tbegin();
      tload(1, addr_of(line) + 8, kind);
      tend_commit($sformatf("round %0d: TBEGIN after an abort while suspended", round));
      `T.wait_quiet();
    end
    `CORE.auto_ack = 1;
    `CORE.resume_before_ack = 0;
  endtask

  // ===========================================================================
  // PEERS AND SUSPENDED ACCESSES
  // ===========================================================================
  // Peers write lines that only suspended loads read, while the transaction runs
  task automatic test_peer_writes();
    localparam int unsigned Target = 10000;
    int unsigned snoops;
    int unsigned rounds;
    int unsigned commits;
    `T.reg_write(RegPfCtrl, PfOff);
    `L2.latency_min = 15;
    `L2.latency_max = 20;
    `L2.send_stall_pct = 0;
    `CORE.retire_min = 1;
    `CORE.retire_max = 4;
    snoops = 0;
    rounds = 0;
    commits = 0;
    for (int round = 0; round < 400 && snoops < Target; round++) begin
      int unsigned mark;
      line_addr_t own;
      line_addr_t written;
      line_addr_t read[$];
      ld_kind_e kind;
      rounds++;
      own = make_line(96000 + round, 0);
      written = make_line(96000 + round, 1);
      for (int i = 0; i < 48; i++) read.push_back(make_line(97000 + i, 2 + i));
      mark = `CORE.txn_log.size();
      tbegin();
      tload(0, addr_of(own), kind);
      `T.st(addr_of(written), 8'hff, 1);
      suspend();
      foreach (read[i]) begin
        while (`CORE.free_count() < 8) @(posedge clk_i);
        void'(sload(i % 2, addr_of(read[i]) + 8 * (round % 8)));
      end
      while (`CORE.in_flight() != 0) @(posedge clk_i);
      `T.cycles(10);
      foreach (read[i])
        if (line_resident(read[i])) begin
          void'(`L2.submit(OP_PEER_WRITE, 1 + i % 3, read[i], '1, rand_line()));
          `L2.ops[`L2.ops.size() - 1].ready = cycle + i / 4;
        end
      while (`L2.busy_ops() != 0) begin
        @(posedge clk_i);
        if (tn_tb_top.snp_valid && tn_tb_top.snp.op == SNP_INVALID && !tn_tb_top.snp.evict && tn_ref_model::txn_active)
          snoops++;
      end
      check(aborts_since(mark) == 0, $sformatf("round %0d: a peer write to a line read only by suspended loads aborted",
                                               round));
      if (aborts_since(mark) != 0) break;
      resume();
      tend_commit($sformatf("round %0d", round));
      commits++;
      `T.wait_quiet();
    end
    note($sformatf("%0d rounds, %0d commits, %0d SnpInvalids to lines read only by suspended loads", rounds, commits,
                   snoops));
    check(snoops >= Target, $sformatf("only %0d snoops reached lines read by suspended loads", snoops));
  endtask

  // A suspended store to an R line: no abort, R stays, and a peer's later write aborts
  task automatic test_store_read_set();
    line_addr_t line;
    line_addr_t other;
    int unsigned mark;
    ld_kind_e kind;
    logic [63:0] data;
    `T.reg_write(RegPfCtrl, PfOff);
    for (int round = 0; round < 3; round++) begin
      line = make_line(98000 + round, 20 + round);
      other = make_line(98010 + round, 20 + round);
      own_line(other);
      mark = `CORE.txn_log.size();
      tbegin();
      tload(0, addr_of(line), kind);
      `T.st(addr_of(other) + 8, 8'hff, 1);
      `T.cycles(30);
      suspend();
      sstore(addr_of(line) + 8 * (round + 1), 8'hff);
      fence("suspended store to an R line");
      `T.load_wait(1, addr_of(line) + 8 * (round + 1), SIZE_8, kind, data, 0, 0, 5000, 1);
      check(kind == LD_HIT, $sformatf("the suspended load of its own store answered %s", kind.name()));
      // A peer read sees the suspended store at once, and no transactional data
      void'(`L2.submit(OP_PEER_READ, 2, line, '0, '0));
      `T.wait_quiet();
      check(aborts_since(mark) == 0, $sformatf("round %0d: a suspended store to an R line aborted", round));
      resume();
      void'(`L2.submit(OP_PEER_WRITE, 3, line, '1, rand_line()));
      wait_abort(mark, CAUSE_CONFLICT, $sformatf("round %0d: peer write after a suspended store to an R line", round));
      `T.wait_quiet();
      `T.sweep({line, other});
    end
  endtask

  // Transactional loads issued before their TRESUME is taken set R at retire
  task automatic test_early_txn_load();
    line_addr_t line;
    int unsigned mark;
    int unsigned earlier;
    int tag;
    `T.reg_write(RegPfCtrl, PfOff);
    earlier = 0;
    for (int offset = 0; offset < 8; offset++) begin
      line = make_line(99000 + offset, 30 + offset);
      `T.sweep({line});
      `T.wait_quiet();
      mark = `CORE.txn_log.size();
      tbegin();
      suspend();
      `CORE.cmd_hold_until = cycle + 2 + offset;
      fork
        resume();
      join_none
      `T.cycles(4);
      tag = `CORE.load(offset % 2, addr_of(line) + 8, SIZE_8, 1);
      wait fork;
      `CORE.cmd_hold_until = 0;
      while (!`CORE.result_ready(tag)) @(posedge clk_i);
      if (`CORE.lq_of_tag(tag) >= 0 && `CORE.lq[`CORE.lq_of_tag(tag)].accepted < `CORE.cmd_taken_at) earlier++;
      `T.cycles(30);
      check(aborts_since(mark) == 0, $sformatf("offset %0d: aborted before the peer write", offset));
      void'(`L2.submit(OP_PEER_WRITE, 1, line, '1, rand_line()));
      wait_abort(mark, CAUSE_CONFLICT, $sformatf("offset %0d: peer write to a line of a transactional load sent with TRESUME",
                                                 offset));
      `T.wait_quiet();
    end
    note($sformatf("%0d of 8 transactional loads were taken before their TRESUME", earlier));
    check(earlier != 0, "no transactional load was taken before its TRESUME");
  endtask

  // ===========================================================================
  // TXN WITH SUSP
  // ===========================================================================
  task automatic bad_logged(input string what, input logic [31:0] bad_before);
    logic [31:0] log;
    logic [31:0] bad_after;
    `T.cycles(6);
    `T.reg_read(RegErrLog, log);
    check(log[0] && log[12:8] == 5'(ERR_TXN_SUSPENDED), $sformatf("%s: ERR_LOG reads %h, expected ERR_TXN_SUSPENDED",
                                                                  what, log));
    `T.counter(EV_BAD_TXN, bad_after);
    check(bad_after == bad_before + 1, $sformatf("%s: EV_BAD_TXN moved from %0d to %0d", what, bad_before, bad_after));
    `T.reg_write(RegErrLog, 32'h1);
  endtask

  task automatic test_bad_access();
    line_addr_t line;
    int unsigned mark;
    logic [31:0] bad;
    int tag;
    ld_kind_e kind;
    logic [63:0] data;
    `T.expect_clean_log = 0;
    `T.reg_write(RegPfCtrl, PfOff);
    line = make_line(99500, 60);
    own_line(line);

    // No transaction: the load runs as a plain load, the store is dropped
    `T.counter(EV_BAD_TXN, bad);
    tag = `CORE.load(0, addr_of(line) + 8, SIZE_8, 1, 0, 0, '0, -1, 1);
    while (!`CORE.result_ready(tag)) @(posedge clk_i);
    check(`CORE.result_kind[tag] == LD_HIT, $sformatf("a load with txn and susp answered %s",
                                                      `CORE.result_kind[tag].name()));
    bad_logged("load with txn and susp, no transaction", bad);
    `T.counter(EV_BAD_TXN, bad);
    `CORE.store(addr_of(line) + 8, `T.fresh_data(addr_of(line) + 8, 8'hff), 8'hff, 1, 0, 1);
    `T.wait_quiet();
    bad_logged("store with txn and susp, no transaction", bad);
    `T.sweep({line});

    // Inside a transaction: abort with cause illegal sequence
    foreach (mode_cmds[k]) begin
      mark = `CORE.txn_log.size();
      tbegin();
      `T.st(addr_of(line) + 16, 8'hff, 1);
      fence("transactional store");
      `T.counter(EV_BAD_TXN, bad);
      if (k == 0) begin
        tag = `CORE.load(1, addr_of(make_line(99501, 61)), SIZE_8, 1, 0, 0, '0, -1, 1);
        while (!`CORE.result_ready(tag)) @(posedge clk_i);
        check(`CORE.result_kind[tag] == LD_HIT, $sformatf("a load with txn and susp in a transaction answered %s",
                                                          `CORE.result_kind[tag].name()));
      end else `CORE.store(addr_of(line) + 40, `T.fresh_data(addr_of(line) + 40, 8'hff), 8'hff, 1, 0, 1);
      wait_abort(mark, CAUSE_ILLEGAL, k == 0 ? "load with txn and susp" : "store with txn and susp");
      `T.wait_quiet();
      bad_logged(k == 0 ? "load with txn and susp in a transaction" : "store with txn and susp in a transaction", bad);
      `T.sweep({line});
    end
  endtask

  // ===========================================================================
  // RESET WHILE SUSPENDED
  // ===========================================================================
  task automatic test_reset();
    line_addr_t lines[$];
    line_addr_t peer_lines[$];
    logic [31:0] value;
    longint unsigned ready_at;
    `T.expect_clean_log = 0;
    `T.shared_lines(lines, 48, 16);
    for (int i = 0; i < 24; i++) peer_lines.push_back(lines[i * 2]);
    for (int round = 0; round < 3; round++) begin
      int tag;
      tbegin();
      repeat (6) `T.st(`T.rand_addr(lines, SIZE_8), 8'hff, 1);
      suspend();
      `T.start_peers(peer_lines, 3, 50, 10);
      for (int c = 0; c < 600 + rnd(400); c++) begin
        if (chance(30) && `CORE.free_count() > 8) void'(sload(c % 2, `T.rand_addr(lines, SIZE_8), SIZE_8, chance(15)));
        if (chance(10) && `CORE.store_q.size() < 4) sstore(`T.rand_addr(lines, SIZE_8), 8'hff);
        @(posedge clk_i);
      end
      `T.stop_peers();

      // A TRESUME waits at the port through reset and is taken in the first cycle ready is high
      @(negedge clk_i);
      `T.rst_no = 1'b0;
      tn_ref_model::dut_reset();
      `T.cycles(4);
      fork
        begin
          txn_rsp_t rsp;
          cmd(TCMD_RESUME, rsp);
          check(rsp.kind == TRSP_ILLEGAL, $sformatf("round %0d: TRESUME in the first cycle after reset answered %s",
                                                    round, rsp.kind.name()));
        end
      join_none
      `T.cycles(2);
      @(negedge clk_i);
      `T.rst_no = 1'b1;
      ready_at = 0;
      while (ready_at == 0) begin
        @(posedge clk_i);
        if (tn_tb_top.txn_cmd_ready) ready_at = cycle;
      end
      wait fork;
      check(`CORE.cmd_taken_at == ready_at, $sformatf("round %0d: TRESUME taken in cycle %0d, ready from %0d", round,
                                                      `CORE.cmd_taken_at, ready_at));
      `T.wait_link();
      `T.reg_read(RegTxnStatus, value);
      check(value[10:0] == 0, $sformatf("round %0d: TXN_STATUS reads %h after reset", round, value));
      `T.reg_write(RegErrLog, 32'h1);
      tbegin();
      tend_commit($sformatf("round %0d: first transaction after reset", round));
    end
    `T.wait_quiet(40000);
    `T.sweep(lines);
  endtask

  // ===========================================================================
  // RANDOM TRANSACTIONS WITH SUSPENDED REGIONS
  // ===========================================================================
  task automatic test_susp_random();
    line_addr_t lines[$];
    line_addr_t peer_lines[$];
    int unsigned commits, aborts, regions, fences;
    commits = 0;
    aborts = 0;
    regions = 0;
    fences = 0;
    `T.expect_clean_log = 0;
    for (int i = 0; i < 64; i++) lines.push_back(make_line(41000 + i, (i * 3) % 32));
    for (int i = 0; i < 64; i += 3) peer_lines.push_back(lines[i]);
    `T.start_peers(peer_lines, 2, 50, 30);
    `L2.evict_pct = 1;
    for (int t = 0; t < 40; t++) begin
      int unsigned mark;
      mark = `CORE.txn_log.size();
      `CORE.resume_before_ack = chance(50);
      tbegin();
      for (int k = 0; k < 12 && aborts_since(mark) == 0; k++) begin
        if (chance(20)) begin
          suspend();
          regions++;
          for (int j = 0; j < 8 && aborts_since(mark) == 0; j++) begin
            int unsigned pick;
            pick = rnd(100);
            if (pick < 45) void'(sload(j % 2, `T.rand_addr(lines, SIZE_8), SIZE_8, chance(20)));
            else if (pick < 75) sstore(`T.rand_addr(lines, SIZE_8), chance(70) ? 8'hff : 8'(rnd(255) + 1));
            else if (pick < 82) void'(sload(j % 2, UncachedBase + 8 * rnd(32), SIZE_8, 0, 0, 1));
            else if (pick < 87) sstore(UncachedBase + 8 * rnd(32), 8'hff, 1);
            else begin
              fence("fence in a suspended region");
              fences++;
            end
            `T.cycles(rnd_range(1, 8));
          end
          // An abort may meet the TRESUME and answer it
          if (aborts_since(mark) == 0 && tn_ref_model::susp_flag) begin
            txn_rsp_t rsp;
            cmd(TCMD_RESUME, rsp);
            check(rsp.kind inside {TRSP_RESUME, TRSP_ABORT}, $sformatf("TRESUME answered %s", rsp.kind.name()));
          end
        end else if (chance(60))
          void'(`CORE.load(k % 2, `T.rand_addr(lines, SIZE_8), SIZE_8, 1, 0, chance(10)));
        else `T.st(`T.rand_addr(lines, SIZE_8), 8'hff, 1);
        `T.cycles(rnd_range(1, 12));
      end
      for (int c = 0; c < 4000 && `CORE.outstanding() != 0; c++) @(posedge clk_i);
      if (aborts_since(mark) == 0 && !tn_ref_model::susp_flag) begin
        txn_rsp_t rsp;
        cmd(TCMD_END, rsp);
        if (rsp.kind == TRSP_COMMIT) commits++;
        else aborts++;
      end else aborts++;
      for (int c = 0; c < 400 && (tn_ref_model::txn_aborting || tn_ref_model::susp_flag); c++) @(posedge clk_i);
      `T.cycles(20);
    end
    `T.stop_peers();
    `L2.evict_pct = 0;
    `T.wait_quiet(40000);
    `T.sweep(lines);
    note($sformatf("random transactions: %0d commits, %0d aborts, %0d suspended regions, %0d fences, %0d RPL_TXN, %0d suspended uncached loads failed",
                   commits, aborts, regions, fences, `CORE.rpl_txn_seen, tn_ref_model::susp_uncached_failed));
    check(commits != 0, "no random transaction committed");
    check(regions != 0, "no suspended region ran");
  endtask

  // ===========================================================================
  // FABRIC MONITOR FOR THE DRAIN REVIEW CASES
  // ===========================================================================
  // While watch_lines is set, a read, Upgrade or write of a line whose
  // WriteBack or WriteClean is unacknowledged fails the test.
  bit              watch_lines;
  line_addr_t      id_line[32];
  req_op_e         id_op[32];
  int unsigned     id_beats[32];
  bit              write_open[line_addr_t];
  longint unsigned write_ack_at[line_addr_t];
  longint unsigned unique_at[line_addr_t];
  longint unsigned upgrade_at[line_addr_t];
  longint unsigned grant_at[line_addr_t];  // dataless grant, or last beat of an answer with data
  int unsigned     cleans_of[line_addr_t];
  int unsigned     grants_dataless;
  req_op_e         unc_ops[$];
  logic [PaW-1:0]  unc_addrs[$];

  always @(posedge clk_i) begin
    if (tn_tb_top.req_valid) begin
      fab_req_t   r;
      line_addr_t line;
      r = tn_tb_top.req;
      line = line_of(r.addr);
      id_line[r.id] = line;
      id_op[r.id] = r.op;
      id_beats[r.id] = 0;
      if (watch_lines && write_open.exists(line) && !(r.op inside {REQ_READ_UNCACHED, REQ_WRITE_UNCACHED}))
        fail($sformatf("%s for line %h while its write is unacknowledged", r.op.name(), line));
      case (r.op)
        REQ_WRITE_CLEAN, REQ_WRITE_BACK: begin
          write_open[line] = 1;
          if (r.op == REQ_WRITE_CLEAN) cleans_of[line] = cleans_of.exists(line) ? cleans_of[line] + 1 : 1;
        end
        REQ_READ_UNIQUE: unique_at[line] = cycle;
        REQ_UPGRADE: upgrade_at[line] = cycle;
        REQ_READ_UNCACHED, REQ_WRITE_UNCACHED: begin
          unc_ops.push_back(r.op);
          unc_addrs.push_back(r.addr);
        end
        default: ;
      endcase
    end

    if (tn_tb_top.rsp_valid) begin
      logic [FabIdW-1:0] id;
      id = tn_tb_top.rsp.id;
      if (tn_tb_top.rsp.op == RSP_WRITE_ACK && id_op[id] inside {REQ_WRITE_CLEAN, REQ_WRITE_BACK}) begin
        write_open.delete(id_line[id]);
        write_ack_at[id_line[id]] = cycle;
      end
      if (tn_tb_top.rsp.op == RSP_GRANT && id_op[id] == REQ_UPGRADE) begin
        grant_at[id_line[id]] = cycle;
        grants_dataless++;
      end
    end

    if (tn_tb_top.rdat_valid) begin
      logic [FabIdW-1:0] id;
      id = tn_tb_top.rdat.id;
      id_beats[id]++;
      if (id_beats[id] == 2 && id_op[id] inside {REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_UPGRADE})
        grant_at[id_line[id]] = cycle;
    end
  end

  function automatic bit holds(bit ok, string reason);
    check(ok, reason);
    return ok;
  endfunction

  // ===========================================================================
  // PLAIN STORE TO A W LINE AHEAD OF A SUSPENDED FENCE
  // ===========================================================================
  // A plain store to X waits on W for the commit. Once TSUSPEND is taken its
  // drain must abort the transaction, so that the fence of the suspended region
  // can complete. The abort is not one of a suspended access.
  task automatic test_plain_before_fence();
    logic [31:0] susp_before, susp_after, conflict_before, conflict_after;
    `T.reg_write(RegPfCtrl, PfOff);
    `L2.send_stall_pct = 0;
    for (int round = 0; round < 8; round++) begin
      line_addr_t line;
      line_addr_t other;
      int unsigned mark;
      string what;
      what = $sformatf("round %0d", round);
      line = make_line(92400 + round, 100 + round);
      other = make_line(92410 + round, 110 + round);
      own_line(line);
      own_line(other);
      `CORE.auto_ack = 0;
      `T.counter(EV_ABT_SUSP, susp_before);
      `T.counter(EV_ABT_CONFLICT, conflict_before);

      // W on X, then the plain store, on the same word in even rounds
      mark = `CORE.txn_log.size();
      tbegin();
      `T.st(addr_of(line) + 8, 8'hff, 1);
      fence({what, ", transactional store"});
      `T.st(addr_of(line) + (round % 2 == 0 ? 8 : 24), round % 4 < 2 ? 8'hff : 8'h3c);
      while (`CORE.store_q.size() != 0) @(posedge clk_i);
      `T.cycles(2 + 6 * round);
      check(aborts_since(mark) == 0, $sformatf("%s: the plain store to the W line aborted before TSUSPEND", what));
      check(!tn_tb_top.st_idle, $sformatf("%s: the plain store to the W line was written before the commit", what));

      // The suspended region and its fence
      suspend();
      sstore(addr_of(other) + 8, 8'hff);
      fence({what, ", fence behind the plain store"});
      wait_abort(mark, CAUSE_CONFLICT, {what, ", plain store to a W line while suspended"});
      status_check({what, ", aborted before TRESUME"});
      resume();
      ack_now();
      `CORE.auto_ack = 1;
      `T.wait_quiet();

      `T.counter(EV_ABT_SUSP, susp_after);
      `T.counter(EV_ABT_CONFLICT, conflict_after);
      check(susp_after == susp_before, $sformatf("%s: EV_ABT_SUSP moved from %0d to %0d over an abort by a plain drain",
                                                 what, susp_before, susp_after));
      check(conflict_after == conflict_before + 1, $sformatf("%s: EV_ABT_CONFLICT moved from %0d to %0d over one abort",
                                                             what, conflict_before, conflict_after));

      // X is the line from before TBEGIN with the plain store in it
      void'(`L2.submit(OP_PEER_READ, 2, line, '0, '0));
      `T.wait_quiet();
      check(!tn_ref_model::has_pending(line), $sformatf("%s: the plain store never reached the L2", what));
      `T.sweep({line, other});
    end
  endtask

  // ===========================================================================
  // CASES OF THE PROTOCOL MODEL
  // ===========================================================================
  // Suspended store to a W line with its WriteClean outstanding
  task automatic test_store_wclean();
    logic [31:0] susp_before, susp_after;
    `T.reg_write(RegPfCtrl, PfOff);
    `L2.send_stall_pct = 0;
    watch_lines = 1;
    for (int round = 0; round < 4; round++) begin
      line_addr_t line;
      int unsigned mark;
      longint unsigned released_at;
      string what;
      what = $sformatf("round %0d", round);
      line = make_line(92500 + round, 20 + round);
      own_line(line);
      unique_at.delete(line);
      cleans_of.delete(line);
      `CORE.auto_ack = 0;
      `T.counter(EV_ABT_SUSP, susp_before);

      `L2.hold_writes = 1;
      mark = `CORE.txn_log.size();
      tbegin();
      `T.st(addr_of(line) + 8 * (round % 2), 8'hff, 1);
      for (int c = 0; c < 500 && !cleans_of.exists(line); c++) @(posedge clk_i);
      if (!holds(cleans_of.exists(line), $sformatf("%s: no WriteClean for the first store to an M line", what))) begin
        `L2.hold_writes = 0;
        return;
      end
      fence({what, ", transactional store"});

      // The suspended store to other bytes of X must abort before it writes
      suspend();
      sstore(addr_of(line) + 32 + 8 * (round % 4), round < 2 ? 8'hff : 8'hf0);
      wait_abort(mark, CAUSE_CONFLICT, {what, ", suspended store to a W line with its WriteClean held"});
      `T.cycles(40);
      check(!unique_at.exists(line), $sformatf("%s: ReadUnique of X sent while its WriteClean was held", what));
      check(!tn_tb_top.st_idle, $sformatf("%s: the suspended store was written while the WriteClean was held", what));

      // Release the acknowledgement: the ReadUnique follows it and the store is written
      released_at = cycle;
      `L2.hold_writes = 0;
      fence({what, ", suspended store after the acknowledgement"}, 3000);
      check(write_ack_at.exists(line) && write_ack_at[line] >= released_at,
            $sformatf("%s: no acknowledgement of the WriteClean after its release", what));
      check(unique_at.exists(line) && write_ack_at.exists(line) && unique_at[line] > write_ack_at[line],
            $sformatf("%s: the ReadUnique of X did not follow the write acknowledgement", what));
      resume();
      ack_now();
      `CORE.auto_ack = 1;
      `T.wait_quiet();
      `T.counter(EV_ABT_SUSP, susp_after);
      check(susp_after == susp_before + 1, $sformatf("%s: EV_ABT_SUSP moved from %0d to %0d over one abort", what,
                                                     susp_before, susp_after));

      // A peer read sees the pre-transaction line with the suspended store in it
      void'(`L2.submit(OP_PEER_READ, 1 + round % 3, line, '0, '0));
      `T.wait_quiet();
      check(!tn_ref_model::has_pending(line), $sformatf("%s: the suspended store never reached the L2", what));
      `T.sweep({line});
    end
    watch_lines = 0;
  endtask

  // Suspended store to a read-set line held in S
  task automatic test_store_rset_shared();
    logic [31:0] susp_before, susp_after;
    int unsigned data_before;
    `T.reg_write(RegPfCtrl, PfOff);
    `L2.send_stall_pct = 0;
    for (int round = 0; round < 4; round++) begin
      line_addr_t line;
      int unsigned mark;
      int unsigned grants;
      int tag;
      ld_kind_e kind;
      string what;
      what = $sformatf("round %0d", round);
      line = make_line(92600 + round, 30 + round);

      // A peer holds X, so the transactional load is granted S
      void'(`L2.submit(OP_PEER_READ, 1 + round % 3, line, '0, '0));
      `T.wait_quiet();
      `T.counter(EV_ABT_SUSP, susp_before);
      mark = `CORE.txn_log.size();
      tbegin();
      tload(0, addr_of(line) + 8 * (round % 8), kind);
      check(kind == LD_HIT, $sformatf("%s: the transactional load answered %s", what, kind.name()));
      check(`L2.dut_of(line) == MESI_S, $sformatf("%s: X is %s at the L2, expected S", what,
                                                 mesi_name(`L2.dut_of(line))));
      `T.cycles(30);

      // The suspended store takes the Upgrade and writes with R kept
      grants = grants_dataless;
      suspend();
      sstore(addr_of(line) + 8 * ((round + 3) % 8), 8'hff);
      fence({what, ", suspended store to an R line in S"});
      check(upgrade_at.exists(line), $sformatf("%s: no Upgrade for the suspended store", what));
      check(grants_dataless == grants + 1, $sformatf("%s: %0d dataless Upgrade grants, expected one", what,
                                                     grants_dataless - grants));
      check(`L2.dut_of(line) == MESI_M, $sformatf("%s: X is %s at the L2 after the Upgrade", what,
                                                 mesi_name(`L2.dut_of(line))));
      tag = sload(1, addr_of(line) + 8 * ((round + 3) % 8));
      while (!`CORE.result_ready(tag)) @(posedge clk_i);
      check(`CORE.result_kind[tag] == LD_HIT, $sformatf("%s: the suspended load of the store answered %s", what,
                                                        `CORE.result_kind[tag].name()));
      resume();
      `T.cycles(20);
      check(aborts_since(mark) == 0, $sformatf("%s: the suspended store to an R line aborted", what));

      // The peer's store aborts and takes the suspended store's data
      data_before = `L2.snoop_data;
      void'(`L2.submit(OP_PEER_WRITE, 1 + (round + 1) % 3, line, '1, rand_line()));
      wait_abort(mark, CAUSE_CONFLICT, {what, ", peer store to the R line after a suspended store"});
      `T.wait_quiet();
      check(`L2.snoop_data == data_before + 1, $sformatf("%s: %0d snoop responses with data, expected one", what,
                                                         `L2.snoop_data - data_before));
      check(!tn_ref_model::has_pending(line), $sformatf("%s: the suspended store never reached the L2", what));
      `T.counter(EV_ABT_SUSP, susp_after);
      check(susp_after == susp_before, $sformatf("%s: EV_ABT_SUSP moved from %0d to %0d over a peer's abort", what,
                                                 susp_before, susp_after));
      `T.sweep({line});
    end
  endtask

  // Suspended load on a live transactional store
  task automatic test_load_live_store();
    logic [31:0] susp_before, susp_after, rpl_before, rpl_after;
    `T.reg_write(RegPfCtrl, PfOff);
    `L2.send_stall_pct = 0;
    `CORE.resume_before_ack = 1;
    for (int round = 0; round < 4; round++) begin
      line_addr_t line;
      int unsigned mark;
      int first;
      int second;
      longint unsigned done_at;
      logic [PaW-1:0] addr;
      size_e size;
      string what;
      what = $sformatf("round %0d", round);
      line = make_line(92700 + round, 40 + round);
      addr = addr_of(line) + 16 + (round < 2 ? 0 : 4);
      size = round < 2 ? SIZE_8 : SIZE_4;
      `T.counter(EV_ABT_SUSP, susp_before);
      `T.counter(EV_RPL_TXN, rpl_before);

      // The ReadUnique of X is answered 400 cycles after it is taken
      `L2.latency_min = 400;
      `L2.latency_max = 400;
      mark = `CORE.txn_log.size();
      tbegin();
      `T.st(addr_of(line) + 16, 8'hff, 1);
      for (int c = 0; c < 200 && !unique_at.exists(line); c++) @(posedge clk_i);
      `L2.latency_min = 15;
      `L2.latency_max = 60;
      if (!holds(unique_at.exists(line), $sformatf("%s: no ReadUnique for the transactional store", what))) return;
      suspend();

      // Without nonspec: REPLAY and no abort
      first = `CORE.load(0, addr, size, 0, 0, 1, '0, -1, 1, 0);
      `T.cycles(60);
      check(`CORE.result_rpl_txn.exists(first), $sformatf("%s: the suspended load without nonspec got no RPL_TXN", what));
      check(aborts_since(mark) == 0, $sformatf("%s: the suspended load without nonspec aborted", what));

      // With nonspec: REPLAY and an abort, then the value from before the transaction after the grant
      second = `CORE.load(1, addr, size, 0, 0, 0, '0, -1, 1, 1);
      wait_abort(mark, CAUSE_CONFLICT, {what, ", nonspec suspended load on a live transactional store"});
      while (!`CORE.result_ready(second)) @(posedge clk_i);
      done_at = cycle;
      check(`CORE.result_rpl_txn.exists(second), $sformatf("%s: the nonspec suspended load got no RPL_TXN", what));
      check(`CORE.result_kind[second] == LD_HIT, $sformatf("%s: the nonspec suspended load answered %s in the end",
                                                          what, `CORE.result_kind[second].name()));
      check(grant_at.exists(line) && grant_at[line] > unique_at[line] && grant_at[line] < done_at,
            $sformatf("%s: the nonspec suspended load answered before the grant of X", what));
      `T.wait_quiet();
      `T.counter(EV_ABT_SUSP, susp_after);
      `T.counter(EV_RPL_TXN, rpl_after);
      check(susp_after == susp_before + 1, $sformatf("%s: EV_ABT_SUSP moved from %0d to %0d over one abort", what,
                                                     susp_before, susp_after));
      check(rpl_after == rpl_before + 2, $sformatf("%s: EV_RPL_TXN moved from %0d to %0d over two RPL_TXN", what,
                                                   rpl_before, rpl_after));
      `T.sweep({line});
      unique_at.delete(line);
      grant_at.delete(line);
    end
    `CORE.resume_before_ack = 0;
  endtask

  // ===========================================================================
  // SUSPENDED UNCACHED ACCESSES
  // ===========================================================================
  // Inside a suspended region an uncached load and store are plain uncached
  // accesses: no abort, the load reads the L2, and the L2 takes them in order.
  task automatic test_uncached();
    logic [31:0] unc_before, unc_after;
    `T.reg_write(RegPfCtrl, PfOff);
    for (int round = 0; round < 4; round++) begin
      line_addr_t line;
      logic [PaW-1:0] word;
      logic [PaW-1:0] next_word;
      logic [63:0] stored;
      logic [63:0] expected;
      line_data_t l2_line;
      logic [7:0] be;
      int unsigned mark;
      int unsigned from;
      int tag;
      string what;
      what = $sformatf("round %0d", round);
      line = make_line(92800 + round, 50 + round);
      word = UncachedBase + 48'h4000 + 64 * round + 8 * (round % 4);
      next_word = word + 8;
      be = round % 2 == 0 ? 8'hff : 8'h0f;
      own_line(line);
      `T.counter(EV_ABT_UNCACHEABLE, unc_before);
      mark = `CORE.txn_log.size();
      from = unc_ops.size();
      tbegin();
      `T.st(addr_of(line) + 8, 8'hff, 1);
      suspend();

      // Load, store, fence, load again, and a store to the next word
      tag = sload(0, word, SIZE_8, 0, 0, 1);
      while (!`CORE.result_ready(tag)) @(posedge clk_i);
      check(`CORE.result_kind[tag] == LD_HIT, $sformatf("%s: the suspended uncached load answered %s %s", what,
                                                        `CORE.result_kind[tag].name(),
                                                        `CORE.result_err[tag].name()));
      l2_line = `L2.line_data(line_of(word));
      check(`CORE.result_data[tag] == l2_line[int'(word[OffW-1:3])*64+:64],
            $sformatf("%s: the suspended uncached load returned %h, the L2 holds %h", what, `CORE.result_data[tag],
                      l2_line[int'(word[OffW-1:3])*64+:64]));
      expected = `CORE.result_data[tag];
      stored = `T.fresh_data(word, be);
      `CORE.store(word, stored, be, 0, 1, 1);
      fence({what, ", suspended uncached store"});
      for (int b = 0; b < 8; b++) if (be[b]) expected[b*8+:8] = stored[b*8+:8];
      tag = sload(1, word, SIZE_8, 0, 0, 1);
      while (!`CORE.result_ready(tag)) @(posedge clk_i);
      check(`CORE.result_kind[tag] == LD_HIT && `CORE.result_data[tag] == expected,
            $sformatf("%s: the uncached load after the store answered %s %h, expected HIT %h", what,
                      `CORE.result_kind[tag].name(), `CORE.result_data[tag], expected));
      sstore(next_word, 8'hff, 1);
      fence({what, ", second suspended uncached store"});

      // The L2 took them as ReadUncached, WriteUncached, ReadUncached, WriteUncached
      check(unc_ops.size() == from + 4, $sformatf("%s: %0d uncached requests, expected 4", what, unc_ops.size() - from));
      if (unc_ops.size() == from + 4)
        check(unc_ops[from] == REQ_READ_UNCACHED && unc_addrs[from] == word &&
              unc_ops[from+1] == REQ_WRITE_UNCACHED && unc_addrs[from+1] == word &&
              unc_ops[from+2] == REQ_READ_UNCACHED && unc_addrs[from+2] == word &&
              unc_ops[from+3] == REQ_WRITE_UNCACHED && unc_addrs[from+3] == next_word,
              $sformatf("%s: the uncached requests left as %s %s %s %s", what, unc_ops[from].name(),
                        unc_ops[from+1].name(), unc_ops[from+2].name(), unc_ops[from+3].name()));
      check(aborts_since(mark) == 0, $sformatf("%s: suspended uncached accesses aborted the transaction (%s)", what,
                                               first_abort_since(mark).name()));
      if (aborts_since(mark) == 0) begin
        resume();
        tend_commit({what, ", after suspended uncached accesses"});
      end
      `T.wait_quiet();
      `T.counter(EV_ABT_UNCACHEABLE, unc_after);
      check(unc_after == unc_before, $sformatf("%s: EV_ABT_UNCACHEABLE moved from %0d to %0d", what, unc_before,
                                               unc_after));
      `T.sweep({line});
    end
  endtask

endmodule
