`include "tn_tb_test.svh"

module tn_tb_notice_tests
  import tn_pkg::*;
  import tn_tb_pkg::*;
(
  input logic clk_i
);

`define CORE tn_tb_top.u_core
`define L2 tn_tb_top.u_l2
`define T tn_tb_top.u_tests
`define SMT tn_tb_top.u_smt_tests

  localparam logic [ApbAddrW-1:0] RegPfCtrl = 12'h004;
  localparam logic [31:0] PfOff = 32'h0008_0420;

  `TN_TEST("ntc_abort_write_set", test_abort_write_set())
  `TN_TEST("ntc_squash_inflight", test_squash_inflight())
  `TN_TEST("ntc_squash_waiting", test_squash_waiting())

  // PORT MONITOR
  // Cycles are counted here, so that the order of the checks inside one edge is fixed
  bit              watch = 0;
  longint unsigned tick = 0;
  longint unsigned notice_at[LqDepth];
  longint unsigned squash_at[LqDepth];
  longint unsigned accept_at[LqDepth];
  longint unsigned abort_rsp_at[NumThreads];
  int unsigned     late_notices = 0;

  always @(posedge clk_i) begin
    tick++;
    if (watch) begin
      if (tn_tb_top.ntc_valid) begin
        for (int i = 0; i < LqDepth; i++) begin
          if (tn_tb_top.ntc_mask[i]) begin
            notice_at[i] = tick;
            if (squash_at[i] != 0 && squash_at[i] < tick && accept_at[i] <= squash_at[i]) begin
              late_notices++;
              fail($sformatf("notice of LQ %0d %0d cycles after its squash", i, tick - squash_at[i]));
            end
          end
        end
      end
      for (int p = 0; p < NumLdPorts; p++) begin
        if (tn_tb_top.ld_req_valid[p] && tn_tb_top.ld_req_ready[p]) accept_at[tn_tb_top.ld_req[p].lq_id] = tick;
      end
      if (tn_tb_top.sq_valid) begin
        for (int i = 0; i < LqDepth; i++) if (tn_tb_top.sq_mask[i]) squash_at[i] = tick;
      end
      if (tn_tb_top.txn_rsp_valid && tn_tb_top.txn_rsp.kind == TRSP_ABORT) abort_rsp_at[0] = tick;
      if (tn_tb_top.txn_rsp_valid_t1 && tn_tb_top.txn_rsp_t1.kind == TRSP_ABORT) abort_rsp_at[1] = tick;
    end
  end

  task automatic start_watch();
    foreach (notice_at[i]) notice_at[i] = 0;
    foreach (squash_at[i]) squash_at[i] = 0;
    foreach (accept_at[i]) accept_at[i] = 0;
    foreach (abort_rsp_at[t]) abort_rsp_at[t] = 0;
    late_notices = 0;
    watch = 1;
  endtask

  // Issues a plain load of thread 0 and waits for the port to take it
  task automatic issue(input int unsigned port, input logic [PaW-1:0] addr, output int lq);
    longint unsigned start;
    int tag;
    start = tick;
    tag = `SMT.ld(0, port, addr);
    lq = tag >= 0 ? `CORE.lq_of_tag(tag) : -1;
    while (lq >= 0 && accept_at[lq] <= start && tick - start < 200) @(posedge clk_i);
    check(lq >= 0 && accept_at[lq] > start, $sformatf("the load of %h was not taken", addr));
  endtask

  // A peer's write of the line, and the wait for the L2 to finish it
  task automatic peer_write_wait(input line_addr_t line);
    int unsigned op;
    longint unsigned start;
    op = `L2.submit(OP_PEER_WRITE, 1, line, '1, rand_line());
    start = tick;
    while (!`L2.op_done(op) && tick - start < 5000) @(posedge clk_i);
    check(`L2.op_done(op), $sformatf("the peer's write of line %h did not finish", line));
  endtask

  task automatic squash_lq(int lq);
    logic [LqDepth-1:0] mask;
    if (lq < 0) return;
    mask = '0;
    mask[lq] = 1'b1;
    `CORE.squash(mask);
  endtask

  // ABORT OF A WRITE SET
  // A plain load of a line in E or M executes and stays unretired. Its thread's transaction then
  // writes the line, so the line is W, and an explicit abort invalidates it. The load must be
  // noticed in the cycle after the ABORT response, before a peer's write of the line is ordered.
  task automatic abort_write_set(input thread_t t, input bit dirty, input int unsigned n);
    line_addr_t line;
    ld_kind_e kind;
    int tag;
    int lq;
    int unsigned mark;
    string what;
    what = $sformatf("thread %0d, line in %s", t, dirty ? "M" : "E");
    line = make_line(61000 + n, 40 + n);

    `SMT.load_wait(t, 0, addr_of(line), kind, tag);
    check(kind == LD_HIT, $sformatf("%s: the fill load answered %s", what, kind.name()));
    if (dirty) `SMT.st(t, addr_of(line) + 56);
    `SMT.quiet();
    check(dirty ? `L2.dut_of(line) inside {MESI_E, MESI_M} : `L2.dut_of(line) == MESI_E,
          $sformatf("%s: the L2 records the line as %s", what, mesi_name(`L2.dut_of(line))));

    `CORE.park_next = 1;
    `SMT.load_wait(t, t, addr_of(line) + 8, kind, tag);
    `CORE.park_next = 0;
    lq = `CORE.lq_of_tag(tag);
    check(kind == LD_HIT && lq >= 0, $sformatf("%s: the parked load answered %s", what, kind.name()));

    `SMT.tbegin(t);
    `SMT.make_w(t, line, 32);
    `T.cycles(4);
    check(lq < 0 || notice_at[lq] == 0, $sformatf("%s: LQ %0d was noticed before the abort", what, lq));

    mark = `SMT.log_size(t);
    `SMT.tabort(t);
    `SMT.wait_abort(t, mark, CAUSE_EXPLICIT, what);
    `T.cycles(4);
    check(abort_rsp_at[t] != 0, $sformatf("%s: no ABORT seen on the response port", what));
    check(lq >= 0 && notice_at[lq] == abort_rsp_at[t] + 1,
          $sformatf("%s: LQ %0d noticed at cycle %0d, expected %0d (the cycle after the ABORT)", what, lq,
                    lq >= 0 ? notice_at[lq] : 0, abort_rsp_at[t] + 1));

    peer_write_wait(line);
    squash_lq(lq);
    `T.cycles(12);
    `SMT.quiet();
  endtask

  task automatic test_abort_write_set();
    `T.expect_clean_log = 0;
    `T.reg_write(RegPfCtrl, PfOff);
    `L2.grant_modified_pct = 0;
    `L2.grant_shared_pct = 0;
    start_watch();
    for (int t = 0; t < NumThreads; t++) begin
      abort_write_set(thread_t'(t), 0, 2 * t);
      abort_write_set(thread_t'(t), 1, 2 * t + 1);
    end
    watch = 0;
  endtask

  // SQUASH OF A LOAD IN FLIGHT
  // A peer's write invalidates a present line while a load of the line runs through the pipe and
  // the core squashes it a few cycles after its request. The monitor fails any notice of a load
  // after its squash.
  task automatic test_squash_inflight();
    line_addr_t line;
    ld_kind_e kind;
    int tag;
    int lq;
    `T.expect_clean_log = 0;
    `T.reg_write(RegPfCtrl, PfOff);
    start_watch();
    for (int n = 0; n < 120; n++) begin
      line = make_line(62000 + n, n % 64);
      `SMT.load_wait(0, 0, addr_of(line), kind, tag);
      `SMT.quiet();
      `SMT.peer_write(line);
      `T.cycles(rnd_range(0, 9));
      issue(n % 2, addr_of(line) + 8, lq);
      `T.cycles(rnd_range(0, 3));
      squash_lq(lq);
      `SMT.quiet();
    end
    check(late_notices == 0, $sformatf("%0d notices named squashed loads", late_notices));
    watch = 0;
  endtask

  // SQUASH OF A WAITING LOAD
  // A load misses and waits for its fill, and the core squashes it around its wake-up while a
  // peer's write takes the line again.
  task automatic test_squash_waiting();
    line_addr_t line;
    int lq;
    `T.expect_clean_log = 0;
    `T.reg_write(RegPfCtrl, PfOff);
    start_watch();
    for (int n = 0; n < 120; n++) begin
      line = make_line(63000 + n, n % 64);
      issue(n % 2, addr_of(line) + 8, lq);
      `T.cycles(rnd_range(6, 30));
      `SMT.peer_write(line);
      `T.cycles(rnd_range(0, 8));
      squash_lq(lq);
      `SMT.quiet();
    end
    check(late_notices == 0, $sformatf("%0d notices named squashed loads", late_notices));
    watch = 0;
  endtask

endmodule
