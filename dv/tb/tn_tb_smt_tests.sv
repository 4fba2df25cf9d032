`include "tn_tb_test.svh"

module tn_tb_smt_tests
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
`define ST tn_tb_top.u_store_tests
`define COV tn_tb_top.u_cover_tests

  localparam logic [ApbAddrW-1:0] RegCtrl = 12'h000;
  localparam logic [ApbAddrW-1:0] RegPfCtrl = 12'h004;
  localparam logic [ApbAddrW-1:0] RegTxnStatus = 12'h010;
  localparam logic [ApbAddrW-1:0] RegStStatus = 12'h014;
  localparam logic [ApbAddrW-1:0] RegErrLog = 12'h020;
  localparam logic [ApbAddrW-1:0] RegErrCount = 12'h02C;
  localparam logic [ApbAddrW-1:0] RegTxnStatus1 = 12'h040;
  localparam logic [ApbAddrW-1:0] RegSmtCntBase = 12'h300;
  localparam logic [31:0] PfOff = 32'h0008_0420;

  typedef enum int unsigned {
    KIND_PLAIN,
    KIND_TXN,
    KIND_SUSP
  } access_e;

  access_e kinds[3] = '{KIND_PLAIN, KIND_TXN, KIND_SUSP};

  `TN_TEST("smt_iso_load_w", test_iso_load_w())
  `TN_TEST("smt_iso_load_w_nonspec", test_iso_load_w_nonspec())
  `TN_TEST("smt_iso_load_r", test_iso_load_r())
  `TN_TEST("smt_iso_load_none", test_iso_load_none())
  `TN_TEST("smt_iso_load_forward", test_iso_load_forward())
  `TN_TEST("smt_iso_drain_w", test_iso_drain_w())
  `TN_TEST("smt_iso_drain_r", test_iso_drain_r())
  `TN_TEST("smt_iso_drain_none", test_iso_drain_none())
  `TN_TEST("smt_sm1_drain_notice", test_sm1())
  `TN_TEST("smt_sm2_store_bw", test_sm2(0))
  `TN_TEST("smt_sm2_store_bw_txn", test_sm2(1))
  `TN_TEST("smt_sm3_epoch", test_sm3())
  `TN_TEST("smt_sm4_declined_fill", test_sm4())
  `TN_TEST("smt_wait_susp_own", test_wait_susp_own())
  `TN_TEST("smt_wait_sibling_w", test_wait_sibling_w())
  `TN_TEST("smt_spurious_abort", test_spurious())
  `TN_TEST("smt_sig_accuracy", test_sig_accuracy())
  `TN_TEST("smt_random", test_random(12000))
  `TN_TEST("smt_random_shared", test_random(12000, 1))
  `TN_TEST("smt_reset", test_reset())
  `TN_TEST("smt_meet_commands", test_meet_commands())
  `TN_TEST("smt_meet_retire", test_meet_retire())
  `TN_TEST("smt_meet_drain", test_meet_drain())
  `TN_TEST("smt_meet_drain_order", test_meet_drain_order())
  `TN_TEST("smt_meet_load", test_meet_load())
  `TN_TEST("smt_meet_snoop", test_meet_snoop())
  `TN_TEST("smt_meet_install", test_meet_install())
  `TN_TEST("smt_uncorr_both", test_error_both(0))
  `TN_TEST("smt_tag_lost_both", test_error_both(1))
  `TN_TEST("smt_meet_txn_drain_abort", test_meet_txn_drain_abort())
  `TN_TEST("smt_meet_load_retire", test_meet_load_retire())
  `TN_TEST("smt_meet_install_decision", test_meet_install_decision())
  `TN_TEST("smt_meet_drain_own", test_meet_drain_own())
  `TN_TEST("smt_t1_commands", test_t1_commands())
  `TN_TEST("smt_lq_busy_other", test_lq_busy_other())
  `TN_TEST("smt_pf_promote", test_pf_promote())
  `TN_TEST("smt_txn_drain_window", test_txn_drain_window())
  `TN_TEST("smt_meet_uncorr_commit", test_error_commit(0))
  `TN_TEST("smt_meet_tag_lost_commit", test_error_commit(1))
  `TN_TEST("smt_meet_evict_retire", test_meet_evict_retire())
  `TN_TEST("smt_meet_install_next", test_meet_install_next())
  `TN_TEST("smt_susp_load_abort", test_susp_load_abort())
  `TN_TEST("smt_susp_load_pulse", test_susp_load_pulse())
  `TN_TEST("smt_stale_own_epoch", test_stale_own_epoch())
  `TN_TEST("smt_stale_two", test_stale_two())

  // ===========================================================================
  // HELPERS
  // ===========================================================================
  // A conditional between two string literals is a packed value padded to the longer one, and the
  // coverage build prints the padding as spaces, so labels are picked as strings
  function automatic string label(bit condition, string when_true, string when_false);
    return condition ? when_true : when_false;
  endfunction

  function automatic thread_t other(thread_t t);
    return t == 0 ? 1'b1 : 1'b0;
  endfunction

  task automatic cmd(input thread_t t, input txn_cmd_e c, output txn_rsp_t rsp);
    if (t == 0) `CORE.txn_command(c, rsp);
    else `CORE1.txn_command(c, rsp);
  endtask

  function automatic int unsigned log_size(thread_t t);
    return t == 0 ? `CORE.txn_log.size() : `CORE1.txn_log.size();
  endfunction

  function automatic txn_rsp_t log_entry(thread_t t, int unsigned i);
    return t == 0 ? `CORE.txn_log[i] : `CORE1.txn_log[i];
  endfunction

  function automatic int unsigned aborts_since(thread_t t, int unsigned mark);
    int unsigned n;
    n = 0;
    for (int i = mark; i < log_size(t); i++) if (log_entry(t, i).kind == TRSP_ABORT) n++;
    return n;
  endfunction

  function automatic cause_e first_abort_since(thread_t t, int unsigned mark);
    for (int i = mark; i < log_size(t); i++) if (log_entry(t, i).kind == TRSP_ABORT) return log_entry(t, i).cause;
    return CAUSE_NONE;
  endfunction

  task automatic cmd_expect(input thread_t t, input txn_cmd_e c, input txn_rsp_e kind);
    txn_rsp_t rsp;
    cmd(t, c, rsp);
    check(rsp.kind == kind, $sformatf("thread %0d %s answered %s %s, expected %s", t, c.name(), rsp.kind.name(),
                                      rsp.cause.name(), kind.name()));
  endtask

  task automatic tbegin(input thread_t t);
    cmd_expect(t, TCMD_BEGIN, TRSP_BEGIN);
  endtask

  task automatic suspend(input thread_t t);
    cmd_expect(t, TCMD_SUSPEND, TRSP_SUSPEND);
  endtask

  task automatic resume(input thread_t t);
    cmd_expect(t, TCMD_RESUME, TRSP_RESUME);
  endtask

  // Outermost TEND once the thread's stores are taken and its loads retired, as a core sends it.
  // An abort that came first turns the answer into that abort.
  task automatic tend(input thread_t t, output txn_rsp_t rsp, input int unsigned mark);
    for (int c = 0; c < 3000 && (`CORE.stores_queued(t) != 0 || `CORE.open_loads(t) != 0); c++) @(posedge clk_i);
    if (aborts_since(t, mark) != 0) begin
      rsp.kind = TRSP_ABORT;
      rsp.cause = first_abort_since(t, mark);
      return;
    end
    tend_now(t, rsp, mark);
  endtask

  task automatic tend_commit(input thread_t t, input int unsigned mark, input string what);
    txn_rsp_t rsp;
    tend(t, rsp, mark);
    check(rsp.kind == TRSP_COMMIT, $sformatf("%s: thread %0d TEND answered %s %s, expected COMMIT", what, t,
                                             rsp.kind.name(), rsp.cause.name()));
  endtask

  task automatic tabort(input thread_t t);
    txn_rsp_t rsp;
    cmd(t, TCMD_ABORT, rsp);
  endtask

  task automatic wait_abort(input thread_t t, input int unsigned mark, input cause_e cause, input string what,
                            input int unsigned timeout = 2000);
    longint unsigned start;
    start = cycle;
    while (aborts_since(t, mark) == 0 && cycle - start < timeout) @(posedge clk_i);
    check(aborts_since(t, mark) != 0, $sformatf("%s: thread %0d did not abort", what, t));
    if (aborts_since(t, mark) != 0)
      check(first_abort_since(t, mark) == cause, $sformatf("%s: thread %0d abort cause %s, expected %s", what, t,
                                                           first_abort_since(t, mark).name(), cause.name()));
  endtask

  function automatic void no_abort(input thread_t t, input int unsigned mark, input string what);
    check(aborts_since(t, mark) == 0, $sformatf("%s: thread %0d aborted with cause %s", what, t,
                                                first_abort_since(t, mark).name()));
  endfunction

  function automatic bit idle(thread_t t);
    return t == 0 ? tn_tb_top.st_idle : tn_tb_top.st_idle_t1;
  endfunction

  // Waits for st_idle_o of the thread, as a fence of that thread does
  task automatic fence(input thread_t t, input string what, input int unsigned timeout = 3000);
    longint unsigned start;
    start = cycle;
    while (`CORE.stores_queued(t) != 0 && cycle - start < timeout) @(posedge clk_i);
    @(posedge clk_i);
    @(posedge clk_i);
    while (!idle(t) && cycle - start < timeout) @(posedge clk_i);
    check(idle(t), $sformatf("%s: the fence of thread %0d did not complete in %0d cycles", what, t, timeout));
  endtask

  // Both threads quiet, and the L2 and the peers idle
  task automatic quiet(input int unsigned timeout = 20000);
    longint unsigned start;
    start = cycle;
    while ((`CORE.outstanding() != 0 || !tn_tb_top.st_idle || !tn_tb_top.st_idle_t1 || `T.peers_busy()) &&
           cycle - start < timeout)
      @(posedge clk_i);
    check(cycle - start < timeout, $sformatf("no quiet after %0d cycles: %0d loads or stores, store idle %0b%0b",
                                             timeout, `CORE.outstanding(), tn_tb_top.st_idle_t1, tn_tb_top.st_idle));
    `T.cycles(8);
  endtask

  // Store data whose enabled bytes differ from what both threads see now and from every queued store
  function automatic logic [63:0] fresh(logic [PaW-1:0] addr, logic [7:0] be);
    logic [63:0] seen[$];
    logic [63:0] data;
    seen.push_back(tn_ref_model::core_value({addr[PaW-1:3], 3'b000}, SIZE_8, 0));
    seen.push_back(tn_ref_model::core_value({addr[PaW-1:3], 3'b000}, SIZE_8, 1));
    seen.push_back(line_bytes(tn_ref_model::global_line(line_of(addr)), int'(addr[OffW-1:3]) * 8, SIZE_8));
    foreach (`CORE.store_q[i]) if (`CORE.store_q[i].addr[PaW-1:3] == addr[PaW-1:3]) seen.push_back(`CORE.store_q[i].data);
    foreach (tn_ref_model::pending[i])
      if (tn_ref_model::pending[i].addr[PaW-1:3] == addr[PaW-1:3]) seen.push_back(tn_ref_model::pending[i].data);
    data = rand64();
    for (int b = 0; b < 8; b++) begin
      bit clash;
      do begin
        clash = 0;
        foreach (seen[k]) if (data[b*8+:8] == seen[k][b*8+:8]) clash = 1;
        if (clash) data[b*8+:8] = data[b*8+:8] + 8'h3b;
      end while (clash);
    end
    return data;
  endfunction

  function automatic void st(input thread_t t, input logic [PaW-1:0] addr, input logic [7:0] be = 8'hff,
                             input access_e kind = KIND_PLAIN, input bit uncached = 0);
    `CORE.store({addr[PaW-1:3], 3'b000}, fresh(addr, be), be, kind == KIND_TXN, uncached, kind == KIND_SUSP, t);
  endfunction

  function automatic int ld(input thread_t t, input int unsigned port, input logic [PaW-1:0] addr,
                            input access_e kind = KIND_PLAIN, input bit nonspec = 0, input bit wrong_path = 0,
                            input size_e size = SIZE_8);
    return `CORE.load(port, addr, size, kind == KIND_TXN, 0, wrong_path, '0, -1, kind == KIND_SUSP, nonspec, t);
  endfunction

  // Issues a load and waits for its final answer
  task automatic load_wait(input thread_t t, input int unsigned port, input logic [PaW-1:0] addr,
                           output ld_kind_e kind, output int tag, input access_e how = KIND_PLAIN,
                           input bit nonspec = 0, input bit wrong_path = 0, input int unsigned timeout = 5000);
    longint unsigned start;
    start = cycle;
    tag = -1;
    while (tag < 0 && cycle - start < timeout) begin
      tag = ld(t, port, addr, how, nonspec, wrong_path);
      if (tag < 0) @(posedge clk_i);
    end
    while (tag >= 0 && !`CORE.result_ready(tag) && cycle - start < timeout) @(posedge clk_i);
    if (tag < 0 || !`CORE.result_ready(tag)) begin
      fail($sformatf("thread %0d load of %h got no final answer", t, addr));
      kind = LD_REPLAY;
      return;
    end
    kind = `CORE.result_kind[tag];
  endtask

  function automatic bit met_w(int tag);
    return `CORE.result_rpl_txn.exists(tag);
  endfunction

  // A line held in E or M with no transaction bit
  task automatic own_line(input line_addr_t line);
    ld_kind_e kind;
    int tag;
    load_wait(0, 0, addr_of(line), kind, tag);
    st(0, addr_of(line) + 56);
    quiet();
    check(`L2.dut_of(line) inside {MESI_E, MESI_M}, $sformatf("line %h is %s at the L2 after a store", line,
                                                              mesi_name(`L2.dut_of(line))));
  endtask

  // The line is W of thread t once its transactional store is in the cache
  task automatic make_w(input thread_t t, input line_addr_t line, input int unsigned offset = 0);
    st(t, addr_of(line) + offset, 8'hff, KIND_TXN);
    fence(t, $sformatf("transactional store of thread %0d", t));
  endtask

  // A transactional load of the line that has retired, so the line is R of thread t
  task automatic make_r(input thread_t t, input line_addr_t line);
    ld_kind_e kind;
    int tag;
    load_wait(t, t, addr_of(line) + 8, kind, tag, KIND_TXN);
    check(kind == LD_HIT, $sformatf("transactional load of %h by thread %0d answered %s", line, t, kind.name()));
    `T.cycles(40);
    check(tn_ref_model::in_read_set(line, t), $sformatf("line %h is not in the read set of thread %0d", line, t));
  endtask

  task automatic smt_counter(input smt_event_e ev, output logic [31:0] value);
    `T.cycles(4);
    `APB.read(RegSmtCntBase + ApbAddrW'(4 * int'(ev)), value);
  endtask

  function automatic smt_event_e sibling_counter(thread_t t);
    return t == 0 ? SEV_T0_ABT_SIBLING : SEV_T1_ABT_SIBLING;
  endfunction

  task automatic status_check(input thread_t t, input string what);
    logic [31:0] value;
    logic [31:0] want;
    logic [31:0] mask;
    `T.cycles(2);
    `T.reg_read(t == 0 ? RegTxnStatus : RegTxnStatus1, value);
    want = tn_ref_model::status_expected(t);
    mask = tn_ref_model::thread_aborting(t) ? 32'h0000_0700 : 32'h0000_070f;
    check((value & mask) == (want & mask), $sformatf("%s: TXN_STATUS of thread %0d reads %h, the model expects %h",
                                                      what, t, value, want));
  endtask

  // A peer's SnpInvalid of the line
  task automatic peer_write(input line_addr_t line, input int unsigned agent = 1);
    void'(`L2.submit(OP_PEER_WRITE, agent, line, '1, rand_line()));
  endtask

  // ===========================================================================
  // ISOLATION: LOADS
  // ===========================================================================
  // Loads of B without nonspec on a W line of A are sent back with RPL_TXN and never abort A. They
  // are wrong-path loads here, so the core model squashes them instead of issuing them again.
  task automatic test_iso_load_w();
    `T.expect_clean_log = 0;
    `T.reg_write(RegPfCtrl, PfOff);
    for (int a = 0; a < 2; a++) begin
      thread_t b;
      line_addr_t line;
      int unsigned mark;
      int tag;
      b = other(a);
      line = make_line(120000 + a, 20 + a);
      own_line(line);
      mark = log_size(a);
      tbegin(a);
      make_w(a, line, 8);
      foreach (kinds[k]) begin
        int unsigned mark_b;
        mark_b = log_size(b);
        if (kinds[k] != KIND_PLAIN) tbegin(b);
        if (kinds[k] == KIND_SUSP) suspend(b);
        tag = ld(b, k % 2, addr_of(line) + 8 * k, kinds[k], 0, 1);
        `T.cycles(60);
        check(met_w(tag), $sformatf("%s load of thread %0d on a W line of thread %0d got no RPL_TXN",
                                    kinds[k].name(), b, a));
        no_abort(a, mark, $sformatf("%s load of the other thread without nonspec", kinds[k].name()));
        if (kinds[k] == KIND_SUSP) resume(b);
        if (kinds[k] != KIND_PLAIN) tend_commit(b, mark_b, "thread with only wrong-path loads");
      end
      status_check(a, "W line met by the other thread's loads");
      tend_commit(a, mark, "W line met by the other thread's loads");

      // Issued again after the commit, the load reads the committed data
      `CORE.nonspec_reissue = 0;
      begin
        ld_kind_e kind;
        load_wait(b, 0, addr_of(line) + 8, kind, tag);
        check(kind == LD_HIT, $sformatf("load after the commit answered %s", kind.name()));
      end
      `CORE.nonspec_reissue = 1;
      quiet();
    end
  endtask

  // A nonspec load of B on a W line of A aborts A (conflict), counted as A's sibling abort, and B's
  // load then reads the line as it was before A's transaction
  task automatic test_iso_load_w_nonspec();
    `T.expect_clean_log = 0;
    `T.reg_write(RegPfCtrl, PfOff);
    for (int a = 0; a < 2; a++)
      foreach (kinds[k]) begin
        thread_t b;
        line_addr_t line;
        int unsigned mark, mark_b;
        int tag;
        logic [31:0] sibling_before, sibling_after;
        ld_kind_e kind;
        b = other(a);
        line = make_line(121000 + 10 * a + k, 24 + k);
        own_line(line);
        smt_counter(sibling_counter(a), sibling_before);
        mark = log_size(a);
        mark_b = log_size(b);
        tbegin(a);
        make_w(a, line, 16);
        if (kinds[k] != KIND_PLAIN) tbegin(b);
        if (kinds[k] == KIND_SUSP) suspend(b);
        load_wait(b, k % 2, addr_of(line) + 16, kind, tag, kinds[k], 1);
        check(met_w(tag), $sformatf("nonspec %s load of thread %0d on a W line got no RPL_TXN", kinds[k].name(), b));
        check(kind == LD_HIT, $sformatf("nonspec %s load answered %s in the end", kinds[k].name(), kind.name()));
        wait_abort(a, mark, CAUSE_CONFLICT, $sformatf("nonspec %s load of the other thread", kinds[k].name()));
        no_abort(b, mark_b, "the thread whose load met the W line");
        if (kinds[k] == KIND_SUSP) resume(b);
        if (kinds[k] != KIND_PLAIN) tend_commit(b, mark_b, "thread whose nonspec load aborted the other");
        quiet();
        smt_counter(sibling_counter(a), sibling_after);
        check(sibling_after == sibling_before + 1, $sformatf("sibling abort counter of thread %0d moved from %0d to %0d",
                                                             a, sibling_before, sibling_after));
      end
  endtask

  // Loads of B on an R line of A: no conflict. B's transactional load sets R of B at its retire, so a
  // peer's write then aborts both threads.
  task automatic test_iso_load_r();
    `T.reg_write(RegPfCtrl, PfOff);
    for (int a = 0; a < 2; a++) begin
      thread_t b;
      line_addr_t line;
      int unsigned mark, mark_b;
      b = other(a);
      line = make_line(122000 + a, 30 + a);
      own_line(line);
      mark = log_size(a);
      mark_b = log_size(b);
      tbegin(a);
      make_r(a, line);
      for (int nonspec = 0; nonspec < 2; nonspec++) begin
        ld_kind_e kind;
        int tag;
        load_wait(b, nonspec, addr_of(line) + 24, kind, tag, KIND_PLAIN, nonspec);
        check(kind == LD_HIT && !met_w(tag), $sformatf("load of thread %0d on an R line answered %s%s", b, kind.name(),
                                                       met_w(tag) ? " after RPL_TXN" : ""));
      end
      tbegin(b);
      suspend(b);
      for (int nonspec = 0; nonspec < 2; nonspec++) begin
        ld_kind_e kind;
        int tag;
        load_wait(b, nonspec, addr_of(line) + 32, kind, tag, KIND_SUSP, nonspec);
        check(kind == LD_HIT && !met_w(tag), $sformatf("suspended load on an R line of the other thread answered %s",
                                                       kind.name()));
      end
      resume(b);
      make_r(b, line);
      `T.cycles(20);
      no_abort(a, mark, "loads of the other thread on an R line");
      no_abort(b, mark_b, "loads on an R line of the other thread");
      peer_write(line);
      wait_abort(a, mark, CAUSE_CONFLICT, "peer write of a line in both read sets");
      wait_abort(b, mark_b, CAUSE_CONFLICT, "peer write of a line in both read sets");
      quiet();
    end
  endtask

  // Loads of B on a line in no set of A never abort A
  task automatic test_iso_load_none();
    `T.reg_write(RegPfCtrl, PfOff);
    for (int a = 0; a < 2; a++) begin
      thread_t b;
      line_addr_t line, mine;
      int unsigned mark;
      b = other(a);
      line = make_line(123000 + a, 34 + a);
      mine = make_line(123010 + a, 36 + a);
      own_line(line);
      mark = log_size(a);
      tbegin(a);
      make_r(a, mine);
      make_w(a, mine, 40);
      foreach (kinds[k])
        for (int nonspec = 0; nonspec < 2; nonspec++) begin
          ld_kind_e kind;
          int tag;
          int unsigned mark_b;
          mark_b = log_size(b);
          if (kinds[k] != KIND_PLAIN) tbegin(b);
          if (kinds[k] == KIND_SUSP) suspend(b);
          load_wait(b, nonspec, addr_of(line) + 8 * k, kind, tag, kinds[k], nonspec);
          check(kind == LD_HIT && !met_w(tag), $sformatf("%s load on a line in no set of the other thread answered %s",
                                                         kinds[k].name(), kind.name()));
          if (kinds[k] == KIND_SUSP) resume(b);
          if (kinds[k] != KIND_PLAIN) tend_commit(b, mark_b, "loads on a line in no set of the other thread");
        end
      no_abort(a, mark, "loads of the other thread on a line in no set");
      tend_commit(a, mark, "loads of the other thread on a line in no set");
      quiet();
    end
  endtask

  // A load of B that its own buffered store covers is still sent back when the line is W of A, and it
  // is not forwarded. B's store waits in the buffer behind a store to a line not held, whose
  // ownership takes long. Its drain then aborts A.
  task automatic test_iso_load_forward();
    `T.expect_clean_log = 0;
    `T.reg_write(RegPfCtrl, PfOff);
    for (int a = 0; a < 2; a++) begin
      thread_t b;
      line_addr_t line, slow;
      int unsigned mark;
      int tag;
      b = other(a);
      line = make_line(124000 + a, 40 + a);
      slow = make_line(124010 + a, 42 + a);
      own_line(line);
      mark = log_size(a);
      tbegin(a);
      make_w(a, line, 0);
      `L2.latency_min = 300;
      `L2.latency_max = 300;
      st(b, addr_of(slow));
      st(b, addr_of(line) + 8);
      while (`CORE.stores_queued(b) != 0) @(posedge clk_i);
      tag = ld(b, 0, addr_of(line) + 8, KIND_PLAIN, 0, 1);
      `T.cycles(30);
      check(met_w(tag), "a load covered by its own thread's store on a W line of the other thread got no RPL_TXN");
      no_abort(a, mark, "own-store-covered load of the other thread");
      `L2.latency_min = 15;
      `L2.latency_max = 60;
      wait_abort(a, mark, CAUSE_CONFLICT, "the other thread's store drained into a W line", 3000);
      quiet();
    end
  endtask

  // ===========================================================================
  // ISOLATION: DRAINS
  // ===========================================================================
  // B's store of each kind to a W line of A aborts A (conflict). The store is written to the line as
  // it was before A's transaction, which every later load checks.
  task automatic begin_kind(input thread_t t, input access_e kind);
    if (kind != KIND_PLAIN) tbegin(t);
    if (kind == KIND_SUSP) suspend(t);
  endtask

  task automatic end_kind(input thread_t t, input access_e kind, input int unsigned mark, input string what);
    if (kind == KIND_SUSP) resume(t);
    if (kind != KIND_PLAIN) tend_commit(t, mark, what);
  endtask

  task automatic test_iso_drain_w();
    `T.expect_clean_log = 0;
    `T.reg_write(RegPfCtrl, PfOff);
    for (int a = 0; a < 2; a++)
      foreach (kinds[k]) begin
        thread_t b;
        line_addr_t line;
        int unsigned mark, mark_b;
        logic [31:0] sibling_before, sibling_after;
        ld_kind_e kind;
        int tag;
        b = other(a);
        line = make_line(125000 + 10 * a + k, 44 + k);
        own_line(line);
        smt_counter(sibling_counter(a), sibling_before);
        mark = log_size(a);
        mark_b = log_size(b);
        tbegin(a);
        make_w(a, line, 0);
        begin_kind(b, kinds[k]);
        st(b, addr_of(line) + 32, 8'hff, kinds[k]);
        wait_abort(a, mark, CAUSE_CONFLICT, $sformatf("%s store of the other thread to a W line", kinds[k].name()));
        fence(b, "store to the other thread's W line");
        end_kind(b, kinds[k], mark_b, "store to the other thread's W line");
        quiet();
        for (int t = 0; t < 2; t++) begin
          load_wait(t, t, addr_of(line), kind, tag);
          load_wait(t, t, addr_of(line) + 32, kind, tag);
        end
        smt_counter(sibling_counter(a), sibling_after);
        check(sibling_after == sibling_before + 1, $sformatf("sibling abort counter of thread %0d moved from %0d to %0d",
                                                             a, sibling_before, sibling_after));
      end
  endtask

  // B's store of each kind to an R line of A aborts A and writes. A's parked plain load of the
  // line gets a notice.
  task automatic test_iso_drain_r();
    `T.expect_clean_log = 0;
    `T.reg_write(RegPfCtrl, PfOff);
    for (int a = 0; a < 2; a++)
      foreach (kinds[k]) begin
        thread_t b;
        line_addr_t line;
        int unsigned mark, mark_b;
        int parked;
        ld_kind_e kind;
        int tag;
        b = other(a);
        line = make_line(126000 + 10 * a + k, 48 + k);
        own_line(line);
        mark = log_size(a);
        mark_b = log_size(b);
        tbegin(a);
        make_r(a, line);
        park(a, addr_of(line) + 40, parked);
        begin_kind(b, kinds[k]);
        st(b, addr_of(line) + 40, 8'hff, kinds[k]);
        wait_abort(a, mark, CAUSE_CONFLICT, $sformatf("%s store of the other thread to an R line", kinds[k].name()));
        fence(b, "store to the other thread's R line");
        `T.cycles(4);
        check(parked >= 0 && `CORE.lq[parked].noticed, "the parked load of the written line got no notice");
        unpark(parked);
        end_kind(b, kinds[k], mark_b, "store to the other thread's R line");
        quiet();
        load_wait(a, 0, addr_of(line) + 40, kind, tag);
      end
  endtask

  // B's store to a line in no set of A: no abort, and A's parked loads of the line get notices,
  // whether or not A is inside a transaction
  task automatic test_iso_drain_none();
    `T.reg_write(RegPfCtrl, PfOff);
    for (int a = 0; a < 2; a++)
      for (int in_txn = 0; in_txn < 2; in_txn++)
        foreach (kinds[k]) begin
          thread_t b;
          line_addr_t line;
          int unsigned mark, mark_b;
          int parked;
          b = other(a);
          line = make_line(127000 + 100 * a + 10 * in_txn + k, 52 + k);
          own_line(line);
          mark = log_size(a);
          mark_b = log_size(b);
          if (in_txn) tbegin(a);
          park(a, addr_of(line) + 48, parked);
          begin_kind(b, kinds[k]);
          st(b, addr_of(line) + 48, 8'hff, kinds[k]);
          fence(b, "store to a line in no set of the other thread");
          `T.cycles(4);
          check(parked >= 0 && `CORE.lq[parked].noticed, $sformatf("%s store: the other thread's parked load got no notice",
                                                                   kinds[k].name()));
          unpark(parked);
          end_kind(b, kinds[k], mark_b, "store to a line in no set of the other thread");
          no_abort(a, mark, "store of the other thread to a line in no set");
          if (in_txn) tend_commit(a, mark, "store of the other thread to a line in no set");
          quiet();
        end
  endtask

  // ===========================================================================
  // SM-1: A DRAIN OF ONE THREAD IS A LOSS FOR THE OTHER AT ITS CHECK
  // ===========================================================================
  // A's transactional load of X reads X and stays unretired. B stores to X and then to Y. A's load
  // is let go at a swept offset from B's store to X, so that its retire falls before, in and after
  // the cycle of the drain's check. A then reads Y and ends its transaction. Whatever the offset,
  // A must not commit having retired the old X after seeing the new Y: the load is noticed and
  // issued again, or A aborts (conflict). The model fails any commit that retired a read of X older
  // than a store of B that was already in the cache.
  task automatic test_sm1();
    int unsigned commits, aborts, noticed;
    `T.expect_clean_log = 0;
    `T.reg_write(RegPfCtrl, PfOff);
    // A's load issued again after its notice may meet B's W line. It must not abort B, whose
    // commit the transactional rounds wait for, so it goes again without nonspec.
    `CORE.nonspec_reissue = 0;
    commits = 0;
    aborts = 0;
    noticed = 0;
    for (int txn_store = 0; txn_store < 2; txn_store++)
      for (int a = 0; a < 2; a++)
        for (int offset = 0; offset < 12; offset++) begin
          thread_t b;
          line_addr_t x, y;
          int unsigned mark, mark_b;
          int held;
          int tag;
          ld_kind_e kind;
          txn_rsp_t rsp;
          access_e how;
          b = other(a);
          how = txn_store ? KIND_TXN : KIND_PLAIN;
          x = make_line(130000 + 100 * txn_store + 20 * a + offset, 60 + offset % 4);
          y = make_line(130050 + 100 * txn_store + 20 * a + offset, 64 + offset % 4);
          own_line(x);
          own_line(y);
          mark = log_size(a);
          mark_b = log_size(b);
          tbegin(a);
          `CORE.park_next = 1;
          tag = ld(a, 0, addr_of(x) + 8, KIND_TXN);
          `CORE.park_next = 0;
          held = `CORE.lq_of_tag(tag);
          for (int c = 0; c < 400 && !`CORE.answered_hit(held); c++) @(posedge clk_i);
          begin_kind(b, how);
          st(b, addr_of(x) + 8, 8'hff, how);
          st(b, addr_of(y) + 8, 8'hff, how);
          while (`CORE.stores_queued(b) != 0) @(posedge clk_i);
          `T.cycles(offset);
          if (`CORE.lq[held].noticed) noticed++;
          unpark(held);
          if (how == KIND_TXN) tend_commit(b, mark_b, "SM-1 transactional stores of the other thread");
          fence(b, "SM-1 stores of the other thread");
          if (aborts_since(a, mark) == 0) begin
            load_wait(a, 1, addr_of(y) + 8, kind, tag, KIND_TXN);
            tend(a, rsp, mark);
          end else begin
            rsp.kind = TRSP_ABORT;
            rsp.cause = first_abort_since(a, mark);
          end
          if (rsp.kind == TRSP_COMMIT) commits++;
          else begin
            aborts++;
            check(rsp.cause == CAUSE_CONFLICT, $sformatf("SM-1 offset %0d: thread %0d aborted with cause %s", offset, a,
                                                         rsp.cause.name()));
          end
          quiet();
        end
    note($sformatf("SM-1: %0d commits, %0d aborts, %0d held loads already noticed when let go", commits, aborts,
                   noticed));
  endtask

  // ===========================================================================
  // SM-2: TWO THREADS STORING AT ONCE
  // ===========================================================================
  // Each thread stores 8 bytes at a time to consecutive addresses of its own lines, and the store
  // port takes the two threads in turn. Each store merges into its own thread's youngest entry, so
  // the port must take one store a cycle in total. The lines are held in E, so transactional
  // stores need no WriteClean either.
  task automatic test_sm2(input bit txn);
    localparam int unsigned PerThread = 512;
    line_addr_t lines[NumThreads][$];
    logic [PaW-1:0] addrs[$];
    thread_t owner[$];
    int unsigned base, next, mark[NumThreads];
    longint unsigned first, last, start;
    real rate;
    `T.reg_write(RegPfCtrl, PfOff);
    `L2.grant_shared_pct = 0;
    `L2.grant_modified_pct = 0;
    for (int t = 0; t < NumThreads; t++)
      for (int i = 0; i < PerThread / 8; i++) lines[t].push_back(make_line(140000 + 1000 * t + i / NumSets, (i + 64 * t) % NumSets));
    for (int t = 0; t < NumThreads; t++) begin
      `T.sweep(lines[t]);
      for (int i = 0; i < lines[t].size(); i++)
        check(`L2.dut_of(lines[t][i]) == MESI_E, $sformatf("line %h is %s after a read with no sharer", lines[t][i],
                                                          mesi_name(`L2.dut_of(lines[t][i]))));
    end
    quiet();
    for (int i = 0; i < PerThread; i++)
      for (int t = 0; t < NumThreads; t++) begin
        addrs.push_back(addr_of(lines[t][i / 8]) + 8 * (i % 8));
        owner.push_back(t);
      end
    for (int t = 0; t < NumThreads; t++) begin
      mark[t] = log_size(t);
      if (txn) tbegin(t);
    end
    base = `ST.taken();
    next = 0;
    start = cycle;
    while (`ST.taken() - base < addrs.size() && cycle - start < 40 * addrs.size()) begin
      while (`CORE.store_q.size() < 4 && next < addrs.size()) begin
        st(owner[next], addrs[next], 8'hff, txn ? KIND_TXN : KIND_PLAIN);
        next++;
      end
      @(posedge clk_i);
    end
    check(`ST.taken() - base == addrs.size(), $sformatf("%0d of %0d stores taken", `ST.taken() - base, addrs.size()));
    if (`ST.taken() - base == addrs.size()) begin
      first = `ST.taken_at[base];
      last = `ST.taken_at[base+addrs.size()-1];
      rate = real'(addrs.size()) / real'(last - first + 1);
      note($sformatf("two threads: %0d stores in %0d cycles, %0.3f stores per cycle", addrs.size(), last - first + 1,
                     rate));
      `T.figure(txn ? "smt_store_bw_txn_stores_per_cycle" : "smt_store_bw_stores_per_cycle", rate, 1.0);
      check(last - first + 1 <= addrs.size(), $sformatf("two threads storing at once: %0.3f stores per cycle, target 1",
                                                        rate));
    end
    if (txn) for (int t = 0; t < NumThreads; t++) tend_commit(t, mark[t], "SM-2 transactional stores");
    quiet();
    for (int t = 0; t < NumThreads; t++) `T.sweep(lines[t]);
  endtask

  // ===========================================================================
  // SM-3: A CONFLICT REQUEST MUST NOT REACH THE NEXT TRANSACTION
  // ===========================================================================
  // A writes X in a transaction and ends it with TEND, with a TBEGIN queued behind it that is taken
  // in the first cycle after the commit. B's nonspec load of X is sent from six cycles before the
  // TEND to seven after it. Where A's first transaction commits, its second one, which never touches X, must commit
  // too, and every request of B's load that came too late is counted in EV_STALE_CONFLICT.
  task automatic queue_second(input thread_t t, input txn_cmd_e c);
    for (int k = 0; k < 3000; k++) begin
      if (t == 0 && `CORE.cmd_busy && `CORE.cmd_kind == TCMD_END && `CORE.cmd_taken) begin
        `CORE.extra_kind = c;
        `CORE.extra_send = 1;
        return;
      end
      if (t == 1 && `CORE1.cmd_busy && `CORE1.cmd_kind == TCMD_END && `CORE1.cmd_taken) begin
        `CORE1.extra_kind = c;
        `CORE1.extra_send = 1;
        return;
      end
      if (aborts_since(t, log_size(t) == 0 ? 0 : log_size(t) - 1) != 0 && !(t == 0 ? `CORE.cmd_busy : `CORE1.cmd_busy))
        return;
      @(posedge clk_i);
    end
  endtask

  task automatic test_sm3();
    int unsigned stale_expected, late, early;
    logic [31:0] stale_before, stale_after;
    `T.expect_clean_log = 0;
    `T.reg_write(RegPfCtrl, PfOff);
    stale_expected = 0;
    late = 0;
    early = 0;
    `T.counter(EV_STALE_CONFLICT, stale_before);
    for (int a = 0; a < 2; a++)
      for (int offset = 0; offset < 14; offset++) begin
        thread_t b;
        line_addr_t x, z;
        int unsigned mark;
        int tag;
        txn_rsp_t rsp;
        b = other(a);
        x = make_line(150000 + 20 * a + offset, 70 + offset % 4);
        z = make_line(150500 + 20 * a + offset, 74 + offset % 4);
        own_line(x);
        own_line(z);
        mark = log_size(a);
        tbegin(a);
        make_w(a, x, 0);
        fork
          begin
            `T.cycles(6);
            fork
              tend(a, rsp, mark);
              queue_second(a, TCMD_BEGIN);
            join
          end
          begin
            `T.cycles(offset);
            tag = ld(b, offset % 2, addr_of(x), KIND_PLAIN, 1);
          end
        join
        while (!`CORE.result_ready(tag)) @(posedge clk_i);
        if (rsp.kind == TRSP_COMMIT) begin
          int unsigned second;
          `T.cycles(4);
          second = log_size(a) - 1;
          check(log_entry(a, second).kind == TRSP_BEGIN && log_entry(a, second).depth == 1,
                $sformatf("SM-3 offset %0d: the queued TBEGIN answered %s", offset, log_entry(a, second).kind.name()));
          st(a, addr_of(z) + 8, 8'hff, KIND_TXN);
          `T.cycles(20);
          tend_commit(a, second, $sformatf("SM-3 offset %0d: transaction after a commit that B's load met", offset));
          if (met_w(tag)) begin
            stale_expected++;
            late++;
          end
        end else begin
          early++;
          check(rsp.kind == TRSP_ABORT && rsp.cause == CAUSE_CONFLICT,
                $sformatf("SM-3 offset %0d: TEND answered %s %s", offset, rsp.kind.name(), rsp.cause.name()));
          check(met_w(tag), $sformatf("SM-3 offset %0d: A aborted, but B's load never met its W line", offset));
          settle_threads();
          if (tn_ref_model::thread_active(a)) tabort(a);
        end
        quiet();
      end
    `T.counter(EV_STALE_CONFLICT, stale_after);
    note($sformatf("SM-3: %0d loads met the W line of a transaction that then committed, %0d aborted it", late, early));
    check(late != 0, "no offset sent B's request after A's commit decision");
    check(early != 0, "no offset sent B's request before A's commit decision");
    check(stale_after - stale_before == stale_expected, $sformatf("EV_STALE_CONFLICT moved by %0d, expected %0d",
                                                                  stale_after - stale_before, stale_expected));
  endtask

  // ===========================================================================
  // SM-4: A FILL MAY TAKE THE OTHER THREAD'S W WAY ONLY FOR NONSPEC OR A STORE
  // ===========================================================================
  // A writes all eight ways of a set in a transaction. A wrong-path load of B to a ninth line of the
  // set misses; its fill is declined and acknowledged as not installed, the load is answered
  // RPL_TXN, and A goes on. B's nonspec load of that line then evicts a W way and A aborts
  // (capacity). Last, a store of B to a tenth line of the set takes a W way of A's next transaction
  // for its ownership, and A aborts again.
  task automatic fill_set_w(input thread_t a, input int unsigned set, input int unsigned base, output int unsigned mark);
    line_addr_t ways[$];
    for (int w = 0; w < NumWays; w++) ways.push_back(make_line(base + w, set));
    foreach (ways[w]) own_line(ways[w]);
    mark = log_size(a);
    tbegin(a);
    foreach (ways[w]) st(a, addr_of(ways[w]) + 8, 8'hff, KIND_TXN);
    fence(a, "eight transactional stores to one set");
  endtask

  task automatic test_sm4();
    `T.expect_clean_log = 0;
    `T.reg_write(RegPfCtrl, PfOff);
    `CORE.squash_delay_max = 2000;
    for (int a = 0; a < 2; a++) begin
      thread_t b;
      line_addr_t ninth, tenth;
      int unsigned set, mark;
      int tag;
      ld_kind_e kind;
      logic [31:0] sibling_before, sibling_after;
      b = other(a);
      set = 80 + a;
      ninth = make_line(160100 + 10 * a, set);
      tenth = make_line(160200 + 10 * a, set);
      smt_counter(sibling_counter(a), sibling_before);
      fill_set_w(a, set, 160000 + 20 * a, mark);
      tag = ld(b, 0, addr_of(ninth), KIND_PLAIN, 0, 1);
      for (int c = 0; c < 2000 && !`CORE.result_ready(tag); c++) @(posedge clk_i);
      check(`CORE.result_ready(tag) && met_w(tag) && `CORE.result_woke.exists(tag),
            "SM-4: the wrong-path load to a set of W lines was not answered RPL_TXN after its MISS");
      // The acknowledgement follows the answer and waits for an SRSP credit
      for (int c = 0; c < 200 && !`ST.ack_installed.exists(ninth); c++) @(posedge clk_i);
      check(`ST.ack_installed.exists(ninth) && !`ST.ack_installed[ninth],
            "SM-4: the declined fill was not acknowledged as not installed");
      `T.cycles(20);
      no_abort(a, mark, "SM-4 wrong-path load of the other thread to a set of W lines");

      load_wait(b, 1, addr_of(ninth), kind, tag, KIND_PLAIN, 1);
      check(kind == LD_HIT, $sformatf("SM-4: the nonspec load answered %s", kind.name()));
      wait_abort(a, mark, CAUSE_CAPACITY, "SM-4 nonspec load of the other thread to a set of W lines");
      quiet();
      smt_counter(sibling_counter(a), sibling_after);
      check(sibling_after == sibling_before + 1, $sformatf("SM-4: sibling abort counter of thread %0d moved by %0d",
                                                           a, sibling_after - sibling_before));

      fill_set_w(a, set, 160000 + 20 * a, mark);
      st(b, addr_of(tenth) + 16);
      wait_abort(a, mark, CAUSE_CAPACITY, "SM-4 store of the other thread to a set of W lines");
      quiet();
      load_wait(a, 0, addr_of(tenth) + 16, kind, tag);
    end
  endtask

  // ===========================================================================
  // WAITING LOADS
  // ===========================================================================
  // A suspended load that waits after a MISS meets a younger transactional store of its own
  // thread, taken while the fill is on its way. Its replay is answered RPL_TXN. The transaction
  // aborts (conflict) only when the load is nonspec.
  task automatic test_wait_susp_own();
    `T.expect_clean_log = 0;
    `T.reg_write(RegPfCtrl, PfOff);
    `CORE.squash_delay_max = 2000;
    for (int t = 0; t < 2; t++)
      for (int nonspec = 0; nonspec < 2; nonspec++) begin
        line_addr_t line;
        int unsigned mark;
        int tag;
        line = make_line(170000 + 10 * t + nonspec, 90 + 2 * t + nonspec);
        mark = log_size(t);
        tbegin(t);
        suspend(t);
        `L2.latency_min = 150;
        `L2.latency_max = 150;
        tag = ld(t, nonspec, addr_of(line) + 24, KIND_SUSP, nonspec, !nonspec);
        for (int c = 0; c < 100 && !`CORE.is_waiting(tag); c++) @(posedge clk_i);
        check(`CORE.is_waiting(tag), $sformatf("thread %0d: the suspended load of a line not held did not wait", t));
        resume(t);
        st(t, addr_of(line) + 24, 8'hff, KIND_TXN);
        for (int c = 0; c < 2000 && !`CORE.result_ready(tag); c++) @(posedge clk_i);
        `L2.latency_min = 15;
        `L2.latency_max = 60;
        check(`CORE.result_ready(tag) && met_w(tag) && `CORE.result_woke.exists(tag),
              $sformatf("thread %0d: the waiting suspended load was not answered RPL_TXN after its MISS", t));
        if (nonspec) begin
          wait_abort(t, mark, CAUSE_CONFLICT, "nonspec waiting suspended load on its own transaction's data");
          check(`CORE.result_kind[tag] == LD_HIT, "the nonspec suspended load issued again did not end as a HIT");
        end else begin
          `T.cycles(30);
          no_abort(t, mark, "waiting suspended load without nonspec");
          tend_commit(t, mark, "waiting suspended load without nonspec");
        end
        quiet();
      end
  endtask

  // Loads of B wait after a MISS on a line that A writes in a transaction while the fill is on its
  // way. Whether A's drain or B's replay comes first after the install is not fixed, so each round
  // checks whichever came: a HIT of the line before A's store, or RPL_TXN with an abort of A only
  // for a nonspec load. The rounds vary the number of waiting loads and the L2's latency.
  task automatic test_wait_sibling_w();
    int unsigned met, hits;
    `T.expect_clean_log = 0;
    `T.reg_write(RegPfCtrl, PfOff);
    `CORE.squash_delay_max = 2000;
    met = 0;
    hits = 0;
    for (int round = 0; round < 48; round++) begin
      thread_t a, b;
      line_addr_t line;
      int unsigned mark, waiting;
      int tags[$];
      bit nonspec;
      a = round % 2;
      b = other(a);
      nonspec = (round / 2) % 2;
      waiting = 1 + (round / 4) % 8;
      line = make_line(171000 + round, 100 + round % 8);
      mark = log_size(a);
      tbegin(a);
      `L2.latency_min = 40 + 10 * (round % 6);
      `L2.latency_max = `L2.latency_min;
      for (int k = 0; k < waiting; k++) tags.push_back(ld(b, k % 2, addr_of(line) + 8 * (k % 7) + 8, KIND_PLAIN,
                                                          nonspec && k == 0, !(nonspec && k == 0)));
      `T.cycles(6);
      st(a, addr_of(line), 8'hff, KIND_TXN);
      foreach (tags[k]) for (int c = 0; c < 3000 && !`CORE.result_ready(tags[k]); c++) @(posedge clk_i);
      `L2.latency_min = 15;
      `L2.latency_max = 60;
      foreach (tags[k]) if (met_w(tags[k]) && `CORE.result_woke.exists(tags[k])) met++;
      else hits++;
      // A nonspec load noticed by the other thread's drain is issued again and may meet the W line then
      `T.cycles(30);
      if (nonspec && met_w(tags[0])) wait_abort(a, mark, CAUSE_CONFLICT, "nonspec waiting load met the other thread's W");
      else begin
        `T.cycles(30);
        no_abort(a, mark, "waiting loads of the other thread without nonspec");
        tend_commit(a, mark, "waiting loads of the other thread without nonspec");
      end
      quiet();
    end
    note($sformatf("waiting loads of the other thread: %0d met the W line after their MISS, %0d read the line before",
                   met, hits));
  endtask

  // ===========================================================================
  // SPURIOUS ABORTS
  // ===========================================================================
  // A reads eight lines and writes four in each transaction. B touches those lines only through
  // wrong-path loads, loads squashed before they are answered, and prefetches that its demand loads
  // of the lines just below them train. Every second pass runs inside a transaction of B, whose
  // loads are then transactional. B's wrong-path loads also touch 96 other lines, which the three
  // peers then write, as in spurious_abort. Nothing of this may abort A, so every abort of A counts
  // against both rates.
  task automatic test_spurious();
    localparam int unsigned AccessTarget = 10000;
    localparam int unsigned SnoopTarget = 10000;
    int unsigned accesses, snoops, aborted, rounds;
    logic [31:0] pf_before, pf_after;
    real access_rate, snoop_rate;
    accesses = 0;
    snoops = 0;
    aborted = 0;
    rounds = 0;
    `L2.latency_min = 15;
    `L2.latency_max = 20;
    `L2.send_stall_pct = 0;
    `CORE.retire_min = 1;
    `CORE.retire_max = 4;
    `CORE.squash_delay_max = 4;
    `CORE.nonspec_reissue = 0;
    `T.counter(EV_PF_ISSUE, pf_before);
    for (int round = 0; round < 400 && (accesses < AccessTarget || snoops < SnoopTarget); round++) begin
      thread_t a, b;
      int unsigned mark;
      line_addr_t reads[$];
      line_addr_t writes[$];
      line_addr_t candidates[$];
      line_addr_t touched[$];
      txn_rsp_t rsp;
      a = round % 2;
      b = other(a);
      rounds++;
      for (int i = 0; i < 8; i++) reads.push_back(make_line(180000 + round, 16 * i + 1));
      for (int i = 0; i < 4; i++) writes.push_back(make_line(180000 + round, 16 * i + 9));
      for (int i = 0; i < 16; i++)
        for (int k = 0; k < 6; k++) candidates.push_back(make_line(190000 + round, 8 * i + 2 + k));
      foreach (writes[i]) own_line(writes[i]);
      mark = log_size(a);
      tbegin(a);
      foreach (reads[i]) void'(ld(a, i % 2, addr_of(reads[i]) + 8 * (i % 8), KIND_TXN));
      foreach (writes[i]) st(a, addr_of(writes[i]) + 8 * (i % 8), 8'hff, KIND_TXN);
      fence(a, "spurious-abort round");
      `T.cycles(20);

      // B's accesses to A's lines
      for (int pass = 0; pass < 4; pass++) begin
        access_e how;
        int unsigned mark_b;
        how = pass % 2 ? KIND_TXN : KIND_PLAIN;
        mark_b = log_size(b);
        if (how == KIND_TXN) tbegin(b);
        foreach (reads[i]) begin
          while (`CORE.free_count() < 10) @(posedge clk_i);
          void'(ld(b, i % 2, addr_of(reads[i]) + 8 * rnd(8), how, 0, 1));
          accesses++;
        end
        foreach (writes[i]) begin
          while (`CORE.free_count() < 10) @(posedge clk_i);
          void'(ld(b, i % 2, addr_of(writes[i]) + 8 * rnd(8), how, 0, 1));
          accesses++;
        end
        // Loads squashed before they are answered. They are marked wrong-path as well, so that one
        // still queued when the squash comes is squashed after its answer and never issued again.
        for (int i = 0; i < 4; i++) begin
          int tag;
          line_addr_t line;
          line = i % 2 ? writes[rnd(writes.size())] : reads[rnd(reads.size())];
          while (`CORE.free_count() < 10) @(posedge clk_i);
          tag = ld(b, i % 2, addr_of(line) + 8 * rnd(8), how, 0, 1);
          accesses++;
          `T.cycles(rnd(3));
          if (`CORE.lq_of_tag(tag) >= 0) `CORE.squash(LqDepth'(1) << `CORE.lq_of_tag(tag));
        end
        // Demand loads of the line below each of A's lines train the next-line prefetch
        foreach (reads[i]) begin
          while (`CORE.free_count() < 10) @(posedge clk_i);
          void'(ld(b, i % 2, addr_of(reads[i] - 1), how, 0, 1));
          accesses++;
        end
        `T.cycles(4);
        if (how == KIND_TXN) tend_commit(b, mark_b, "transaction of only wrong-path loads");
      end

      // Wrong-path loads of B to lines outside A's sets, which the peers then write
      foreach (candidates[i]) begin
        while (`CORE.free_count() < 10) @(posedge clk_i);
        void'(ld(b, i % 2, addr_of(candidates[i]), KIND_PLAIN, 0, 1));
        accesses++;
      end
      `T.cycles(60);
      foreach (candidates[i])
        if (`L2.dut_of(candidates[i]) != MESI_I && `L2.fill_installed.exists(candidates[i]) &&
            `L2.fill_installed[candidates[i]])
          touched.push_back(candidates[i]);
      foreach (touched[i]) begin
        void'(`L2.submit(OP_PEER_WRITE, 1 + i % 3, touched[i], '1, rand_line()));
        `L2.ops[`L2.ops.size() - 1].ready = cycle + i / 4;
      end
      while (`L2.busy_ops() != 0) begin
        @(posedge clk_i);
        if (tn_tb_top.snp_valid && tn_tb_top.snp.op == SNP_INVALID && !tn_tb_top.snp.evict &&
            tn_ref_model::thread_active(a))
          snoops++;
      end
      quiet();
      if (aborts_since(a, mark) != 0) aborted++;
      else begin
        tend(a, rsp, mark);
        if (rsp.kind != TRSP_COMMIT) aborted++;
      end
      quiet();
    end
    `T.counter(EV_PF_ISSUE, pf_after);
    access_rate = accesses == 0 ? 1.0 : real'(aborted) / real'(accesses);
    snoop_rate = snoops == 0 ? 1.0 : real'(aborted) / real'(snoops);
    `T.figure("smt_spurious_abort_rate_per_access", access_rate, 0.001);
    `T.figure("smt_spurious_abort_rate_per_snoop", snoop_rate, 0.001);
    note($sformatf("%0d rounds, %0d accesses of the other thread, %0d prefetch probes, %0d snoops, %0d aborts", rounds,
                   accesses, pf_after - pf_before, snoops, aborted));
    check(accesses >= AccessTarget, $sformatf("only %0d accesses of the other thread", accesses));
    check(snoops >= SnoopTarget, $sformatf("only %0d snoops to lines touched by wrong-path loads", snoops));
    check(pf_after != pf_before, "the other thread's loads sent no prefetch");
    check(access_rate < 0.001, $sformatf("aborts per access of the other thread %0.5f, target below 0.001",
                                         access_rate));
    check(snoop_rate < 0.001, $sformatf("aborts per snoop %0.5f, target below 0.001", snoop_rate));
  endtask

  // ===========================================================================
  // SIGNATURE ACCURACY WITH BOTH READ SETS
  // ===========================================================================
  // Each thread reads sixteen lines into each of sixteen sets of its own in one transaction, so
  // that eight lines of each set leave into its signature. Peers then write lines never read. A
  // snoop counts for every thread whose transaction is still active, and each thread's rate of
  // signature aborts must stay within 1.5 times the Bloom rate of its n = 128 lines.
  task automatic test_sig_accuracy();
    localparam int unsigned Sets = 16;
    localparam int unsigned Extra = 8;
    localparam int unsigned SnoopTarget = 10000;
    int unsigned n;
    int unsigned snoops[NumThreads];
    int unsigned aborts[NumThreads];
    int unsigned model_hits[NumThreads];
    real rate, target;
    n = Sets * Extra;
    foreach (snoops[t]) begin
      snoops[t] = 0;
      aborts[t] = 0;
      model_hits[t] = 0;
    end
    `T.reg_write(RegPfCtrl, PfOff);
    `L2.snoop_unlisted = 1;
    `L2.send_stall_pct = 0;
    `CORE.retire_min = 1;
    `CORE.retire_max = 1;
    for (int round = 0; round < 60 && (snoops[0] < SnoopTarget || snoops[1] < SnoopTarget); round++) begin
      int unsigned mark[NumThreads];
      bit done[NumThreads];
      line_addr_t lines[NumThreads][$];
      for (int t = 0; t < NumThreads; t++) begin
        mark[t] = log_size(t);
        done[t] = 0;
        tbegin(t);
        for (int s = 0; s < Sets; s++)
          for (int w = 0; w < NumWays + Extra; w++)
            lines[t].push_back(make_line(200000 + 1000 * round + 100 * t + 32 * s + w, 2 * s + t + 40));
      end
      for (int w = 0; w < NumWays + Extra; w++) begin
        for (int s = 0; s < Sets; s++)
          for (int t = 0; t < NumThreads; t++) begin
            while (`CORE.outstanding() > 12) @(posedge clk_i);
            void'(ld(t, (s + t) % 2, addr_of(lines[t][s * (NumWays + Extra) + w]), KIND_TXN));
          end
        if (w >= NumWays - 1) quiet();
      end
      while (!(done[0] && done[1])) begin
        line_addr_t probe;
        probe = make_line(600000 + rnd(1 << 20), rnd(NumSets));
        for (int t = 0; t < NumThreads; t++)
          if (!done[t]) begin
            snoops[t]++;
            if (tn_ref_model::signature_hit(probe, t)) model_hits[t]++;
          end
        void'(`L2.submit(OP_PEER_WRITE, 1 + (snoops[0] + snoops[1]) % 3, probe, '1, rand_line()));
        while (`L2.busy_ops() > 6) @(posedge clk_i);
        for (int t = 0; t < NumThreads; t++)
          if (!done[t] && (aborts_since(t, mark[t]) != 0 || snoops[t] >= SnoopTarget)) done[t] = 1;
      end
      quiet();
      for (int t = 0; t < NumThreads; t++) begin
        if (aborts_since(t, mark[t]) != 0) begin
          aborts[t]++;
          check(first_abort_since(t, mark[t]) == CAUSE_SIGNATURE, $sformatf("thread %0d aborted with cause %s", t,
                                                                            first_abort_since(t, mark[t]).name()));
        end else tabort(t);
      end
      `T.cycles(20);
    end
    target = 1.5 * bloom_rate(n);
    for (int t = 0; t < NumThreads; t++) begin
      rate = snoops[t] == 0 ? 1.0 : real'(aborts[t]) / real'(snoops[t]);
      `T.figure($sformatf("smt_signature_false_positive_rate_thread%0d", t), rate, target);
      note($sformatf("thread %0d: n %0d, %0d snoops, %0d aborts, %0d hits of the model's superset", t, n, snoops[t],
                     aborts[t], model_hits[t]));
      check(snoops[t] >= SnoopTarget, $sformatf("thread %0d: only %0d snoops", t, snoops[t]));
      check(rate <= target, $sformatf("thread %0d: false-positive rate %0.5f above %0.5f", t, rate, target));
    end
  endtask

  // ===========================================================================
  // RANDOM TWO-THREAD TRAFFIC
  // ===========================================================================
  // Both threads run transactions, suspended regions and plain code on one set of shared lines
  // while the three peers read and write them and the L2 evicts. Some lines are poisoned and some
  // loads misaligned. In the first mode a thread stores only to its own half of each line (thread 0
  // bytes 0 to 31, thread 1 bytes 32 to 63). With shared bytes both threads store anywhere, most
  // often to four hot lines, to the row of their own last store, where a store may merge, or to the
  // word of the other thread's last store. Loads then often read the word of either last store.
  typedef struct {
    int unsigned commits;
    int unsigned aborts;
    int unsigned causes[cause_e];
    int unsigned regions;
  } program_stats_t;

  localparam int unsigned HotLines = 4;

  program_stats_t stats[NumThreads];
  bit             programs_run;
  bit             shared_bytes;
  logic [PaW-1:0] last_store[NumThreads];

  function automatic logic [PaW-1:0] own_half(thread_t t, line_addr_t lines[$]);
    return addr_of(lines[rnd(lines.size())]) + 32 * t + 8 * rnd(4);
  endfunction

  function automatic logic [PaW-1:0] store_addr(thread_t t, line_addr_t lines[$], input bit same_row = 0);
    int unsigned pick;
    if (!shared_bytes) return own_half(t, lines);
    pick = rnd(100);
    if (same_row && last_store[other(t)][PaW-1:5] == last_store[t][PaW-1:5] && chance(50))
      last_store[t] = last_store[other(t)];
    else if ((same_row || pick < 30) && last_store[t] != '0)
      last_store[t] = {last_store[t][PaW-1:5], 5'(8 * rnd(4))};
    else if (pick < 60 && last_store[other(t)] != '0) last_store[t] = last_store[other(t)];
    else last_store[t] = addr_of(lines[chance(50) ? rnd(HotLines) : rnd(lines.size())]) + 8 * rnd(8);
    return last_store[t];
  endfunction

  function automatic logic [PaW-1:0] any_addr(line_addr_t lines[$], size_e size);
    logic [PaW-1:0] addr;
    if (shared_bytes && chance(40) && last_store[0] != '0 && last_store[1] != '0) begin
      addr = last_store[rnd(2)];
      addr[2:0] = 3'(rnd(8) & ~(size_bytes(size) - 1));
      return addr;
    end
    addr = addr_of(lines[shared_bytes && chance(50) ? rnd(HotLines) : rnd(lines.size())]);
    addr[OffW-1:0] = OffW'(rnd(64) & ~(size_bytes(size) - 1));
    return addr;
  endfunction

  task automatic run_thread(input thread_t t, input line_addr_t lines[$], input line_addr_t poisoned[$]);
    // Start once the caller's last abort is acknowledged. A TBEGIN taken before the
    // acknowledgement, or in its cycle, is answered ILLEGAL.
    for (int c = 0; c < 2000 && tn_ref_model::thread_aborting(t); c++) @(posedge clk_i);
    while (programs_run) begin
      int unsigned mark;
      bit in_txn;
      txn_rsp_t rsp;
      mark = log_size(t);
      in_txn = chance(75);
      if (in_txn) tbegin(t);
      for (int k = 0; k < rnd_range(4, 14) && programs_run && aborts_since(t, mark) == 0; k++) begin
        int unsigned pick;
        pick = rnd(100);
        while (`CORE.free_count() < 8) @(posedge clk_i);
        if (pick < 45) begin
          size_e size;
          size = size_e'(rnd(4));
          void'(`CORE.load(rnd(2), any_addr(lines, size), size, in_txn, 0, chance(10), '0, -1, 0, 0, t));
        end else if (pick < 80) begin
          // With shared bytes, some stores come in bursts to one row, so that they may merge
          int unsigned burst;
          burst = shared_bytes && chance(40) ? rnd_range(2, 4) : 1;
          for (int j = 0; j < burst; j++) begin
            if (j != 0) `T.cycles(1 + rnd(2));
            st(t, store_addr(t, lines, j != 0), chance(80) ? 8'hff : 8'(rnd_range(1, 254)),
               in_txn ? KIND_TXN : KIND_PLAIN);
          end
        end
        else if (pick < 88 && in_txn) begin
          // A suspended region with plain work inside the transaction. An abort may come at any
          // time, so the answers to TSUSPEND and TRESUME are left to the model's judgement.
          txn_rsp_t mode_rsp;
          cmd(t, TCMD_SUSPEND, mode_rsp);
          if (tn_ref_model::thread_suspended(t)) begin
            stats[t].regions++;
            for (int j = 0; j < rnd_range(1, 4); j++)
              if (chance(50))
                void'(ld(t, rnd(2), shared_bytes ? any_addr(lines, SIZE_8) : own_half(t, lines), KIND_SUSP, 0,
                         chance(20)));
              else st(t, store_addr(t, lines), 8'hff, KIND_SUSP);
            `T.cycles(rnd_range(1, 6));
          end
          if (tn_ref_model::thread_suspended(t)) cmd(t, TCMD_RESUME, mode_rsp);
        end else if (pick < 94) void'(`CORE.load(rnd(2), addr_of(poisoned[rnd(poisoned.size())]) + 8 * rnd(8), SIZE_8,
                                                 in_txn, 0, 0, '0, -1, 0, 0, t));
        else void'(`CORE.load(rnd(2), any_addr(lines, SIZE_8) + 1, SIZE_4, in_txn, 0, 0, '0, -1, 0, 0, t));
        `T.cycles(rnd_range(1, 10));
      end
      if (in_txn) begin
        tend(t, rsp, mark);
        if (rsp.kind == TRSP_COMMIT) stats[t].commits++;
        else if (rsp.kind == TRSP_ABORT && !$isunknown(rsp.cause)) begin
          stats[t].aborts++;
          if (!stats[t].causes.exists(rsp.cause)) stats[t].causes[rsp.cause] = 0;
          stats[t].causes[rsp.cause]++;
        end
      end
      for (int c = 0; c < 2000 && aborts_since(t, mark) != 0 && tn_ref_model::thread_aborting(t); c++)
        @(posedge clk_i);
      `T.cycles(rnd_range(2, 20));
    end
  endtask

  task automatic test_random(input int unsigned run_cycles, input bit shared = 0);
    line_addr_t lines[$];
    line_addr_t poisoned[$];
    line_addr_t peer_lines[$];
    shared_bytes = shared;
    last_store = '{default: '0};
    `T.expect_clean_log = 0;
    `CORE.allow_poison = 1;
    for (int i = 0; i < 48; i++) lines.push_back(make_line(210000 + i, (i * 7) % 24));
    for (int i = 0; i < 4; i++) begin
      poisoned.push_back(make_line(211000 + i, 30 + i));
      `L2.poison_lines[poisoned[i]] = 1;
    end
    for (int i = 0; i < 48; i += 3) peer_lines.push_back(lines[i]);
    `T.start_peers(peer_lines, 2, 50, 30);
    `L2.evict_pct = 1;
    foreach (stats[t]) begin
      stats[t].commits = 0;
      stats[t].aborts = 0;
      stats[t].regions = 0;
    end
    programs_run = 1;
    fork
      run_thread(0, lines, poisoned);
      run_thread(1, lines, poisoned);
      begin
        `T.cycles(run_cycles);
        programs_run = 0;
      end
    join
    `T.stop_peers();
    `L2.evict_pct = 0;
    quiet(40000);
    for (int t = 0; t < NumThreads; t++) begin
      string causes;
      causes = "";
      foreach (stats[t].causes[c]) causes = {causes, $sformatf(" %s %0d", c.name(), stats[t].causes[c])};
      note($sformatf("thread %0d: %0d commits, %0d aborts (%s ), %0d suspended regions", t, stats[t].commits,
                     stats[t].aborts, causes, stats[t].regions));
      check(stats[t].commits != 0, $sformatf("no transaction of thread %0d committed", t));
      for (int i = 0; i < lines.size(); i++) begin
        ld_kind_e kind;
        int tag;
        load_wait(t, i % 2, addr_of(lines[i]) + 8 * rnd(8), kind, tag);
        check(kind == LD_HIT, $sformatf("sweep load of line %h by thread %0d answered %s", lines[i], t, kind.name()));
      end
    end
    check(`L2.snoops_sent[1] != 0, "random traffic sent no SnpInvalid");
    if (shared) begin
      note($sformatf("%0d stores over the other thread's bytes, %0d with their order open, %0d open pairs settled, %0d stores maybe held by a line, at most %0d orders of one row, %0d stores taken out of them",
                     tn_ref_model::shared_stores, tn_ref_model::orders_open, tn_ref_model::orders_fixed,
                     tn_ref_model::spent_marked, tn_ref_model::worlds_most, tn_ref_model::orders_loosened));
      check(tn_ref_model::orders_open != 0, "no store met the other thread's bytes with its order open");
    end
  endtask

  // ===========================================================================
  // SUSPENDED LOADS AROUND AN ABORT
  // ===========================================================================
  // A suspended load of the bytes of its transaction's store, swept around a TRESUME or a TABORT
  // of that thread. The store waits in the buffer for its line, is already written (the line W),
  // or waits for an install that the load is swept across. A last sweep lets a conflict abort from
  // the other thread's nonspec load meet the TRESUME. The load keeps its own susp flag, so it is
  // sent back with RPL_TXN while the transaction runs and after an abort reads the line without
  // the store. The model refuses the store's data.
  task automatic test_susp_load_abort();
    int unsigned outcomes[string];
    string sides[3] = '{"buffered", "W line", "install"};
    `T.expect_clean_log = 0;
    `T.reg_write(RegPfCtrl, PfOff);
    for (int t = 0; t < NumThreads; t++)
      for (int written = 0; written < 2; written++)
        for (int command = 0; command < 2; command++)
          for (int offset = 0; offset < 12; offset++) begin
            line_addr_t line;
            longint unsigned at;
            int tag;
            string key;
            line = make_line(253000 + 100 * t + 50 * written + 20 * command + offset, 140 + offset % 8);
            if (written) own_line(line);
            tbegin(t);
            if (written) make_w(t, line);
            else begin
              `L2.latency_min = 80;
              `L2.latency_max = 80;
              st(t, addr_of(line), 8'hff, KIND_TXN);
              `T.cycles(4);
              `L2.latency_min = 15;
              `L2.latency_max = 60;
            end
            suspend(t);
            at = cycle + 8;
            fork
              begin
                while (cycle + 1 < at) @(posedge clk_i);
                tag = ld(t, t, addr_of(line), KIND_SUSP);
              end
              begin
                while (cycle + 1 < at + offset - 6) @(posedge clk_i);
                if (command == 0) tabort(t);
                else resume(t);
              end
            join
            for (int c = 0; c < 400 && !`CORE.result_ready(tag); c++) @(posedge clk_i);
            key = `CORE.result_ready(tag) ? $sformatf("%s %s %s%s", label(written, "W line", "buffered"),
                                                      label(command == 0, "TABORT", "TRESUME"),
                                                      `CORE.result_kind[tag].name(), label(met_w(tag), " after RPL_TXN", ""))
                                          : "no answer";
            outcomes[key] = outcomes.exists(key) ? outcomes[key] + 1 : 1;
            settle_threads();
            while (tn_ref_model::thread_suspended(t)) resume(t);
            if (tn_ref_model::thread_active(t)) tabort(t);
            settle_threads();
            quiet();
          end

    // The load swept across the install of the line that the store waits for, with the command
    // one cycle before, with or after the load
    for (int t = 0; t < NumThreads; t++)
      for (int command = 0; command < 2; command++)
        for (int offset = 0; offset < 24; offset++)
          for (int skew = 0; skew < 3; skew++) begin
            line_addr_t line;
            longint unsigned at;
            int tag;
            string key;
            line = make_line(254000 + 1000 * t + 100 * command + 4 * offset + skew, 150 + offset % 8);
            tbegin(t);
            `L2.latency_min = 40;
            `L2.latency_max = 40;
            at = cycle + 28 + offset;
            st(t, addr_of(line), 8'hff, KIND_TXN);
            suspend(t);
            fork
              begin
                while (cycle + 1 < at) @(posedge clk_i);
                tag = ld(t, t, addr_of(line), KIND_SUSP);
              end
              begin
                while (cycle + 1 < at + skew - 1) @(posedge clk_i);
                if (command == 0) tabort(t);
                else resume(t);
              end
            join
            `L2.latency_min = 15;
            `L2.latency_max = 60;
            for (int c = 0; c < 400 && !`CORE.result_ready(tag); c++) @(posedge clk_i);
            key = `CORE.result_ready(tag) ? $sformatf("install %s %s%s", label(command == 0, "TABORT", "TRESUME"),
                                                      `CORE.result_kind[tag].name(), label(met_w(tag), " after RPL_TXN", ""))
                                          : "no answer";
            outcomes[key] = outcomes.exists(key) ? outcomes[key] + 1 : 1;
            settle_threads();
            while (tn_ref_model::thread_suspended(t)) resume(t);
            if (tn_ref_model::thread_active(t)) tabort(t);
            settle_threads();
            quiet();
          end

    // A TRESUME met by a conflict abort, raised by the other thread's nonspec load of a W line. The
    // answer of the TRESUME is left to the model.
    for (int a = 0; a < NumThreads; a++)
      for (int offset = 0; offset < 10; offset++)
        for (int skew = 0; skew < 3; skew++) begin
          thread_t b;
          line_addr_t line;
          line_addr_t written;
          longint unsigned at;
          int tag;
          txn_rsp_t rsp;
          string key;
          b = other(a);
          line = make_line(256000 + 1000 * a + 4 * offset + skew, 160 + offset % 8);
          written = make_line(256500 + 1000 * a + 4 * offset + skew, 168 + offset % 8);
          own_line(written);
          tbegin(a);
          make_w(a, written);
          `L2.latency_min = 80;
          `L2.latency_max = 80;
          st(a, addr_of(line), 8'hff, KIND_TXN);
          `T.cycles(4);
          `L2.latency_min = 15;
          `L2.latency_max = 60;
          suspend(a);
          at = cycle + 10;
          fork
            begin
              while (cycle + 1 < at) @(posedge clk_i);
              tag = ld(a, a, addr_of(line), KIND_SUSP);
            end
            begin
              while (cycle + 1 < at + skew - 1) @(posedge clk_i);
              cmd(a, TCMD_RESUME, rsp);
            end
            begin
              while (cycle + 1 < at + offset - 7) @(posedge clk_i);
              void'(ld(b, b, addr_of(written) + 8, KIND_PLAIN, 1));
            end
          join
          for (int c = 0; c < 400 && !`CORE.result_ready(tag); c++) @(posedge clk_i);
          key = `CORE.result_ready(tag) ? $sformatf("TRESUME answered %s, %s%s", rsp.kind.name(),
                                                    `CORE.result_kind[tag].name(), label(met_w(tag), " after RPL_TXN", ""))
                                        : "no answer";
          outcomes[key] = outcomes.exists(key) ? outcomes[key] + 1 : 1;
          settle_threads();
          while (tn_ref_model::thread_suspended(a)) resume(a);
          if (tn_ref_model::thread_active(a)) tabort(a);
          settle_threads();
          quiet();
        end
    foreach (outcomes[k]) note($sformatf("%s: %0d", k, outcomes[k]));

    // Each sweep reached both sides of the abort, and an abort answered a TRESUME
    foreach (sides[i])
      for (int replayed = 0; replayed < 2; replayed++) begin
        string key;
        key = $sformatf("%s TABORT LD_HIT%s", sides[i], label(replayed != 0, " after RPL_TXN", ""));
        check(outcomes.exists(key), $sformatf("no round ended as %s", key));
      end
    check(outcomes.exists("TRESUME answered TRSP_ABORT, LD_HIT") ||
          outcomes.exists("TRESUME answered TRSP_ABORT, LD_HIT after RPL_TXN"), "no conflict abort answered the TRESUME");
  endtask

  // ===========================================================================
  // SUSPENDED LOAD IN THE ABORT PULSE
  // ===========================================================================
  // The line of a transactional store is held, but the store's entry waits in the buffer behind
  // an older plain store to a line that is not held. The older store is of the same thread, with
  // the other thread idle, or of the other thread, as in seed 457 of smt_random_shared. A
  // suspended load of the stored bytes hits the line and is swept across a TABORT, so that some
  // round looks the buffer up in the cycle after the abort decision. Before the abort the load is
  // sent back with RPL_TXN, after it reads the line without the store, and the model refuses the
  // store's data.
  task automatic test_susp_load_pulse();
    int unsigned outcomes[string];
    `T.expect_clean_log = 0;
    `T.reg_write(RegPfCtrl, PfOff);
    for (int t = 0; t < NumThreads; t++)
      for (int alone = 0; alone < 2; alone++)
        for (int offset = 0; offset < 12; offset++) begin
          thread_t blocker;
          line_addr_t line;
          line_addr_t held_back;
          longint unsigned at;
          int tag;
          string key;
          blocker = alone ? t : other(t);
          line = make_line(258000 + 100 * t + 50 * alone + offset, 170 + offset % 8);
          held_back = make_line(258500 + 100 * t + 50 * alone + offset, 178 + offset % 8);
          own_line(line);
          check(`L2.dut_of(held_back) == MESI_I, $sformatf("line %h is held before the round", held_back));

          `L2.latency_min = 80;
          `L2.latency_max = 80;
          st(blocker, addr_of(held_back), 8'hff, KIND_PLAIN);
          `T.cycles(2);
          tbegin(t);
          st(t, addr_of(line), 8'hff, KIND_TXN);
          `T.cycles(4);
          `L2.latency_min = 15;
          `L2.latency_max = 60;
          suspend(t);

          at = cycle + 8;
          fork
            begin
              while (cycle + 1 < at) @(posedge clk_i);
              tag = ld(t, t, addr_of(line), KIND_SUSP);
            end
            begin
              while (cycle + 1 < at + offset - 6) @(posedge clk_i);
              tabort(t);
            end
          join
          for (int c = 0; c < 400 && !`CORE.result_ready(tag); c++) @(posedge clk_i);
          key = `CORE.result_ready(tag) ? $sformatf("%s %s%s", alone ? "alone" : "behind the other thread",
                                                    `CORE.result_kind[tag].name(), met_w(tag) ? " after RPL_TXN" : "")
                                        : "no answer";
          outcomes[key] = outcomes.exists(key) ? outcomes[key] + 1 : 1;

          settle_threads();
          while (tn_ref_model::thread_suspended(t)) resume(t);
          if (tn_ref_model::thread_active(t)) tabort(t);
          settle_threads();
          quiet();
        end
    foreach (outcomes[k]) note($sformatf("%s: %0d", k, outcomes[k]));

    // Both sides of the abort were reached
    for (int alone = 0; alone < 2; alone++)
      for (int replayed = 0; replayed < 2; replayed++) begin
        string key;
        key = $sformatf("%s LD_HIT%s", alone ? "alone" : "behind the other thread", replayed ? " after RPL_TXN" : "");
        check(outcomes.exists(key), $sformatf("no round ended as %s", key));
      end
    check(!outcomes.exists("no answer"), "a suspended load got no final answer");
  endtask

  // ===========================================================================
  // RESET
  // ===========================================================================
  // Reset comes while both threads are inside transactions with traffic in flight. Requests of
  // both threads then wait at the ports through reset: a load of each thread and a TBEGIN on each
  // thread's command port go in the first cycle that ready is high, and see the reset state.
  task automatic test_reset();
    line_addr_t lines[$];
    `T.expect_clean_log = 0;
    for (int i = 0; i < 32; i++) lines.push_back(make_line(220000 + i, (i * 3) % 16));
    for (int round = 0; round < 4; round++) begin
      int tags[NumThreads];
      txn_rsp_t rsp[NumThreads];
      longint unsigned released;
      `T.start_peers(lines[0:15], 3, 50, 10);
      programs_run = 1;
      fork
        run_thread(0, lines, lines[30:31]);
        run_thread(1, lines, lines[30:31]);
        begin
          `T.cycles(1500 + rnd(1000));
          programs_run = 0;
        end
      join
      for (int t = 0; t < NumThreads; t++) begin
        for (int c = 0; c < 2000 && tn_ref_model::thread_aborting(t); c++) @(posedge clk_i);
        tbegin(t);
      end
      // Both threads inside transactions, with stores and loads on their way
      for (int t = 0; t < NumThreads; t++) st(t, addr_of(lines[t]) + 32 * t, 8'hff, KIND_TXN);
      void'(ld(0, 0, addr_of(lines[2]), KIND_TXN));
      void'(ld(1, 1, addr_of(lines[3]), KIND_TXN));
      `T.stop_peers();
      @(negedge clk_i);
      `T.rst_no = 1'b0;
      tn_ref_model::dut_reset();
      `L2.poison_lines.delete();
      `T.cycles(3);
      for (int t = 0; t < NumThreads; t++) tags[t] = ld(t, t, addr_of(lines[4 + t]) + 8 * t);
      fork
        cmd(0, TCMD_BEGIN, rsp[0]);
        cmd(1, TCMD_BEGIN, rsp[1]);
        begin
          `T.cycles(2 + rnd(3));
          @(negedge clk_i);
          `T.rst_no = 1'b1;
          released = cycle;
          for (int c = 0; c < 20 && !tn_tb_top.ld_req_ready[0]; c++) @(posedge clk_i);
          check(tn_tb_top.ld_req_ready[0], "load port 0 never ready after reset");
        end
      join
      check(`CORE.cmd_taken_at == `CORE1.cmd_taken_at, $sformatf("TBEGINs waiting through reset taken in cycles %0d and %0d",
                                                                 `CORE.cmd_taken_at, `CORE1.cmd_taken_at));
      for (int t = 0; t < NumThreads; t++) begin
        check(rsp[t].kind == TRSP_BEGIN && rsp[t].depth == 1, $sformatf("thread %0d: TBEGIN after reset answered %s depth %0d",
                                                                         t, rsp[t].kind.name(), rsp[t].depth));
        for (int c = 0; c < 3000 && !`CORE.result_ready(tags[t]); c++) @(posedge clk_i);
        check(`CORE.result_ready(tags[t]) && `CORE.result_kind[tags[t]] == LD_HIT,
              $sformatf("thread %0d: the load in the first cycle after reset did not end as a HIT", t));
        status_check(t, "after reset and one TBEGIN");
        tabort(t);
      end
      `T.wait_link();
      quiet();
      note($sformatf("reset %0d done", round));
    end
    for (int t = 0; t < NumThreads; t++)
      foreach (lines[i]) begin
        ld_kind_e kind;
        int tag;
        load_wait(t, i % 2, addr_of(lines[i]) + 8 * rnd(8), kind, tag);
      end
  endtask

  // ===========================================================================
  // MEETINGS OF THE TWO THREADS
  // ===========================================================================
  // Each thread's commands are judged by the model, and commands of the two threads are sent in
  // one cycle. Every pair of commands is taken in that cycle and answered on its own port in the
  // next, and pairs of outermost TENDs and TABORTs decide both threads in one cycle.
  function automatic void hold_commands(longint unsigned at);
    `CORE.cmd_hold_until = at;
    `CORE1.cmd_hold_until = at;
  endfunction

  task automatic pair(input txn_cmd_e first, input txn_cmd_e second, output txn_rsp_t rsp[NumThreads]);
    longint unsigned at;
    at = cycle + 4;
    hold_commands(at);
    fork
      cmd(0, first, rsp[0]);
      cmd(1, second, rsp[1]);
    join
    hold_commands(0);
    check(`CORE.cmd_taken_at == `CORE1.cmd_taken_at, $sformatf("%s and %s sent together taken in cycles %0d and %0d",
                                                               first.name(), second.name(), `CORE.cmd_taken_at,
                                                               `CORE1.cmd_taken_at));
  endtask

  task automatic settle_threads();
    for (int t = 0; t < NumThreads; t++)
      for (int c = 0; c < 2000 && tn_ref_model::thread_aborting(t); c++) @(posedge clk_i);
    `T.cycles(4);
  endtask

  task automatic test_meet_commands();
    txn_cmd_e all_cmds[5] = '{TCMD_BEGIN, TCMD_END, TCMD_ABORT, TCMD_SUSPEND, TCMD_RESUME};
    txn_rsp_t rsp[NumThreads];
    `T.expect_clean_log = 0;
    `CORE.judge_all = 1;
    `CORE1.judge_all = 1;

    // Every pair of commands in each thread's states: none, active, suspended
    for (int state = 0; state < 3; state++)
      foreach (all_cmds[i])
        foreach (all_cmds[j]) begin
          settle_threads();
          for (int t = 0; t < NumThreads; t++) begin
            while (tn_ref_model::thread_suspended(t)) resume(t);
            if (state != 0 && !tn_ref_model::thread_active(t)) tbegin(t);
            if (state == 0 && tn_ref_model::thread_active(t)) tabort(t);
            settle_threads();
            if (state == 2) suspend(t);
          end
          pair(all_cmds[i], all_cmds[j], rsp);
        end
    settle_threads();
    for (int t = 0; t < NumThreads; t++) begin
      while (tn_ref_model::thread_suspended(t)) resume(t);
      if (tn_ref_model::thread_active(t)) tabort(t);
    end
    settle_threads();

    // Commit and commit, commit and abort, abort and abort, decided in one cycle
    for (int round = 0; round < 3; round++) begin
      int unsigned mark[NumThreads];
      longint unsigned at[NumThreads];
      for (int t = 0; t < NumThreads; t++) begin
        mark[t] = log_size(t);
        tbegin(t);
      end
      pair(round == 2 ? TCMD_ABORT : TCMD_END, round == 0 ? TCMD_END : TCMD_ABORT, rsp);
      check(rsp[0].kind == (round == 2 ? TRSP_ABORT : TRSP_COMMIT), $sformatf("round %0d: thread 0 answered %s", round,
                                                                               rsp[0].kind.name()));
      check(rsp[1].kind == (round == 0 ? TRSP_COMMIT : TRSP_ABORT), $sformatf("round %0d: thread 1 answered %s", round,
                                                                               rsp[1].kind.name()));
      settle_threads();
    end

    // An acknowledgement of one thread in the cycle of the other's command
    for (int a = 0; a < 2; a++) begin
      thread_t b;
      longint unsigned at;
      b = other(a);
      if (a == 0) `CORE.auto_ack = 0;
      else `CORE1.auto_ack = 0;
      tbegin(a);
      tabort(a);
      at = cycle + 6;
      if (a == 0) begin
        `CORE.ack_at = at;
        `CORE.aborted_wait = 1;
        `CORE1.cmd_hold_until = at;
      end else begin
        `CORE1.ack_at = at;
        `CORE1.aborted_wait = 1;
        `CORE.cmd_hold_until = at;
      end
      tbegin(b);
      check((b == 0 ? `CORE.cmd_taken_at : `CORE1.cmd_taken_at) == (a == 0 ? `CORE.last_ack_at : `CORE1.last_ack_at) + 1,
            "the acknowledgement and the other thread's TBEGIN were not on the ports in one cycle");
      hold_commands(0);
      `CORE.auto_ack = 1;
      `CORE1.auto_ack = 1;
      tabort(b);
      settle_threads();
      for (int t = 0; t < NumThreads; t++) status_check(t, "after an acknowledgement and a command in one cycle");
    end
    `CORE.judge_all = 0;
    `CORE1.judge_all = 0;
  endtask

  // Retires and decisions in one cycle. A retire of A in the cycle of A's commit decision sets R,
  // which the pulse clears, so a peer's write then aborts nothing of A's next transaction. A
  // retire of B in that cycle sets R of B. Retires of both threads of one line set both bits.
  task automatic retire_at(input int lq, input longint unsigned at);
    while (cycle + 1 < at) @(posedge clk_i);
    unpark(lq);
  endtask

  task automatic test_meet_retire();
    `T.reg_write(RegPfCtrl, PfOff);
    `CORE.retire_min = 1;
    `CORE.retire_max = 1;
    for (int a = 0; a < 2; a++)
      for (int offset = 0; offset < 8; offset++) begin
        thread_t b;
        line_addr_t mine, theirs;
        int unsigned mark, mark_b, second;
        int held_a, held_b;
        int tag;
        txn_rsp_t rsp;
        longint unsigned at;
        b = other(a);
        mine = make_line(230000 + 20 * a + offset, 110 + offset % 4);
        theirs = make_line(230500 + 20 * a + offset, 114 + offset % 4);
        own_line(mine);
        own_line(theirs);
        mark = log_size(a);
        mark_b = log_size(b);
        tbegin(a);
        tbegin(b);
        `CORE.park_next = 1;
        tag = ld(a, 0, addr_of(mine) + 8, KIND_TXN);
        held_a = `CORE.lq_of_tag(tag);
        tag = ld(b, 1, addr_of(theirs) + 8, KIND_TXN);
        held_b = `CORE.lq_of_tag(tag);
        `CORE.park_next = 0;
        for (int c = 0; c < 400 && !(`CORE.answered_hit(held_a) && `CORE.answered_hit(held_b)); c++) @(posedge clk_i);
        at = cycle + 8;
        if (a == 0) `CORE.cmd_hold_until = at;
        else `CORE1.cmd_hold_until = at;
        fork
          begin
            cmd(a, TCMD_END, rsp);
            hold_commands(0);
          end
          retire_at(held_a, at + offset - 3);
          retire_at(held_b, at + offset - 3);
        join
        check(rsp.kind == TRSP_COMMIT, $sformatf("offset %0d: TEND of thread %0d with a retire near it answered %s",
                                                 offset, a, rsp.kind.name()));
        `T.cycles(3);
        second = log_size(a);
        tbegin(a);
        peer_write(mine);
        peer_write(theirs, 2);
        quiet();
        no_abort(a, second, "peer write of a line retired around the previous commit");
        wait_abort(b, mark_b, CAUSE_CONFLICT, "peer write of a line the other thread retired around a commit");
        tabort(a);
        settle_threads();
      end

    // Retires of both threads of one line in one cycle
    for (int round = 0; round < 4; round++) begin
      line_addr_t line;
      int unsigned mark[NumThreads];
      int held[NumThreads];
      longint unsigned at;
      line = make_line(231000 + round, 118 + round);
      own_line(line);
      for (int t = 0; t < NumThreads; t++) begin
        int tag;
        mark[t] = log_size(t);
        tbegin(t);
        `CORE.park_next = 1;
        tag = ld(t, t, addr_of(line) + 8 * t, KIND_TXN);
        `CORE.park_next = 0;
        held[t] = `CORE.lq_of_tag(tag);
      end
      for (int c = 0; c < 400 && !(`CORE.answered_hit(held[0]) && `CORE.answered_hit(held[1])); c++) @(posedge clk_i);
      at = cycle + 4;
      fork
        retire_at(held[0], at);
        retire_at(held[1], at);
      join
      `T.cycles(10);
      for (int t = 0; t < NumThreads; t++)
        check(tn_ref_model::in_read_set(line, t), $sformatf("line not in the read set of thread %0d", t));
      peer_write(line);
      for (int t = 0; t < NumThreads; t++) wait_abort(t, mark[t], CAUSE_CONFLICT, "peer write of a line both retired");
      quiet();
    end
  endtask

  // B's store to a line of A at swept offsets around A's TEND, TABORT, retire, squash and load. The
  // drain's check cannot be seen from the ports, so each round takes either order that the table
  // allows, and the model fails any other outcome. A line in no set of A never aborts A.
  typedef enum int unsigned {
    NEAR_TEND,
    NEAR_TABORT,
    NEAR_RETIRE,
    NEAR_SQUASH,
    NEAR_LOAD
  } near_e;

  task automatic test_meet_drain();
    near_e events[5] = '{NEAR_TEND, NEAR_TABORT, NEAR_RETIRE, NEAR_SQUASH, NEAR_LOAD};
    int unsigned outcomes[string];
    `T.expect_clean_log = 0;
    `T.reg_write(RegPfCtrl, PfOff);
    `CORE.retire_min = 1;
    `CORE.retire_max = 1;
    for (int a = 0; a < 2; a++)
      foreach (events[e])
        for (int column = 0; column < 3; column++)
          for (int offset = 0; offset < 10; offset++) begin
            thread_t b;
            line_addr_t line;
            int unsigned mark, mark_b;
            int held;
            int tag;
            txn_rsp_t rsp;
            ld_kind_e kind;
            longint unsigned at;
            string key;
            b = other(a);
            line = make_line(240000 + 1000 * a + 100 * e + 10 * column + offset, 120 + offset % 8);
            own_line(line);
            mark = log_size(a);
            mark_b = log_size(b);
            tbegin(a);
            case (column)
              0: make_w(a, line, 0);
              1: make_r(a, line);
              default: ;
            endcase
            held = -1;
            if (events[e] inside {NEAR_RETIRE, NEAR_SQUASH}) begin
              `CORE.park_next = 1;
              tag = ld(a, 0, addr_of(line) + 16, KIND_TXN);
              `CORE.park_next = 0;
              held = `CORE.lq_of_tag(tag);
              for (int c = 0; c < 400 && !`CORE.answered_hit(held); c++) @(posedge clk_i);
            end
            at = cycle + 6;
            fork
              begin
                while (cycle + 1 < at) @(posedge clk_i);
                st(b, addr_of(line) + 32);
              end
              begin
                while (cycle + 1 < at + offset - 2) @(posedge clk_i);
                case (events[e])
                  NEAR_TEND: tend(a, rsp, mark);
                  NEAR_TABORT: tabort(a);
                  NEAR_RETIRE: unpark(held);
                  NEAR_SQUASH: if (held >= 0) `CORE.squash(LqDepth'(1) << held);
                  default: void'(ld(a, offset % 2, addr_of(line) + 32));
                endcase
              end
            join
            fence(b, "store near a decision of the other thread");
            if (events[e] != NEAR_TEND && aborts_since(a, mark) == 0) tend(a, rsp, mark);
            else if (events[e] != NEAR_TEND) begin
              rsp.kind = TRSP_ABORT;
              rsp.cause = first_abort_since(a, mark);
            end
            if (column == 2 && !(events[e] inside {NEAR_TABORT, NEAR_RETIRE}))
              check(rsp.kind == TRSP_COMMIT, $sformatf("%s offset %0d: a store to a line in no set of thread %0d ended it with %s %s",
                                                       events[e].name(), offset, a, rsp.kind.name(), rsp.cause.name()));
            if (rsp.kind == TRSP_ABORT)
              check(rsp.cause inside {CAUSE_CONFLICT, CAUSE_EXPLICIT},
                    $sformatf("%s offset %0d: thread %0d aborted with cause %s", events[e].name(), offset, a,
                              rsp.cause.name()));
            key = $sformatf("%s column %0d %s", events[e].name(), column, rsp.kind.name());
            outcomes[key] = outcomes.exists(key) ? outcomes[key] + 1 : 1;
            quiet();
            load_wait(a, 0, addr_of(line) + 32, kind, tag);
          end
    foreach (outcomes[k]) note($sformatf("%s: %0d", k, outcomes[k]));
  endtask

  // Drains of the two threads on one line go in entry order. A's transactional store ahead of B's
  // store makes the line W first, so B's drain aborts A. B's store ahead of A's is written first
  // and A commits. Plain stores of both threads to the same bytes take effect in the order their
  // entries were created, which the model checks on every later load. Neither thread has an
  // older entry on that row to merge into, so the order of creation is the order taken.
  task automatic test_meet_drain_order();
    `T.expect_clean_log = 0;
    `T.reg_write(RegPfCtrl, PfOff);
    for (int a = 0; a < 2; a++)
      for (int order = 0; order < 2; order++) begin
        thread_t b;
        line_addr_t line, slow;
        int unsigned mark;
        txn_rsp_t rsp;
        ld_kind_e kind;
        int tag;
        b = other(a);
        line = make_line(250000 + 10 * a + order, 128 + 2 * a + order);
        slow = make_line(250100 + 10 * a + order, 132 + 2 * a + order);
        own_line(line);
        mark = log_size(a);
        tbegin(a);
        // Both entries wait behind a store to a line not held, so they drain back to back
        `L2.latency_min = 120;
        `L2.latency_max = 120;
        st(b, addr_of(slow));
        if (order == 0) begin
          st(a, addr_of(line), 8'hff, KIND_TXN);
          st(b, addr_of(line) + 40);
        end else begin
          st(b, addr_of(line) + 40);
          st(a, addr_of(line), 8'hff, KIND_TXN);
        end
        `L2.latency_min = 15;
        `L2.latency_max = 60;
        fence(b, "drains of both threads on one line");
        fence(a, "drains of both threads on one line");
        if (order == 0) wait_abort(a, mark, CAUSE_CONFLICT, "the other thread's store behind a transactional store");
        else tend_commit(a, mark, "the other thread's store ahead of a transactional store");
        quiet();
        for (int t = 0; t < NumThreads; t++) load_wait(t, t, addr_of(line) + 40, kind, tag);
      end
    for (int a = 0; a < 2; a++) begin
      thread_t b;
      line_addr_t line;
      ld_kind_e kind;
      int tag;
      b = other(a);
      line = make_line(250200 + a, 136 + a);
      own_line(line);
      st(a, addr_of(line) + 16);
      st(b, addr_of(line) + 16);
      fence(a, "plain stores of both threads to the same bytes");
      fence(b, "plain stores of both threads to the same bytes");
      for (int t = 0; t < NumThreads; t++) load_wait(t, t, addr_of(line) + 16, kind, tag);
      quiet();
      `T.sweep({line});
    end
  endtask

  // A's loads of B's W line at swept offsets around B's commit or abort decision. A load checked
  // before the decision is sent back with RPL_TXN, a later one reads the committed line or misses.
  // A nonspec request that arrives after a commit is dropped and counted. Both threads also load
  // the line in one cycle, each checked on its own.
  task automatic test_meet_load();
    `T.expect_clean_log = 0;
    `CORE.nonspec_reissue = 0;
    `T.reg_write(RegPfCtrl, PfOff);
    for (int a = 0; a < 2; a++)
      for (int decision = 0; decision < 2; decision++)
        for (int offset = 0; offset < 10; offset++) begin
          thread_t b;
          line_addr_t line;
          int unsigned mark;
          int tags[$];
          txn_rsp_t rsp;
          longint unsigned at;
          b = other(a);
          line = make_line(260000 + 100 * a + 20 * decision + offset, 136 + offset % 8);
          own_line(line);
          mark = log_size(b);
          tbegin(b);
          make_w(b, line, 8);
          at = cycle + 6;
          if (b == 0) `CORE.cmd_hold_until = at;
          else `CORE1.cmd_hold_until = at;
          fork
            begin
              if (decision == 0) tend(b, rsp, mark);
              else tabort(b);
              hold_commands(0);
            end
            begin
              while (cycle + 1 < at + offset - 5) @(posedge clk_i);
              tags.push_back(ld(a, 0, addr_of(line) + 8, KIND_PLAIN, offset % 2));
              tags.push_back(ld(b, 1, addr_of(line) + 8));
            end
          join
          foreach (tags[k]) for (int c = 0; c < 3000 && !`CORE.result_ready(tags[k]); c++) @(posedge clk_i);
          foreach (tags[k])
            check(`CORE.result_ready(tags[k]) && `CORE.result_kind[tags[k]] == LD_HIT,
                  $sformatf("offset %0d: load %0d did not end as a HIT", offset, k));
          check(!met_w(tags[1]), "a load of the thread that owns the W line got RPL_TXN");
          if (decision == 0)
            check(rsp.kind == TRSP_COMMIT || (rsp.kind == TRSP_ABORT && rsp.cause == CAUSE_CONFLICT && offset % 2 == 1),
                  $sformatf("offset %0d: TEND answered %s %s", offset, rsp.kind.name(), rsp.cause.name()));
          quiet();
        end
  endtask

  // One snoop that hits a line in both read sets aborts both threads in one cycle, each with its own
  // cause. A snoop checked around a thread's commit decision aborts it or finds it committed.
  task automatic test_meet_snoop();
    `T.expect_clean_log = 0;
    `T.reg_write(RegPfCtrl, PfOff);
    for (int evict = 0; evict < 2; evict++) begin
      line_addr_t line;
      int unsigned mark[NumThreads];
      line = make_line(270000 + evict, 144 + evict);
      own_line(line);
      for (int t = 0; t < NumThreads; t++) begin
        mark[t] = log_size(t);
        tbegin(t);
        make_r(t, line);
      end
      if (evict) void'(`L2.submit(OP_EVICT, 0, line, '0, '0));
      else peer_write(line);
      for (int t = 0; t < NumThreads; t++)
        wait_abort(t, mark[t], evict ? CAUSE_CAPACITY : CAUSE_CONFLICT, "snoop of a line in both read sets");
      check(abort_cycle(0, mark[0]) == abort_cycle(1, mark[1]),
            $sformatf("one snoop aborted the threads in cycles %0d and %0d", abort_cycle(0, mark[0]),
                      abort_cycle(1, mark[1])));
      quiet();
    end
    for (int a = 0; a < 2; a++)
      for (int offset = 0; offset < 12; offset++) begin
        line_addr_t line;
        int unsigned mark;
        txn_rsp_t rsp;
        line = make_line(270100 + 20 * a + offset, 148 + offset % 4);
        own_line(line);
        mark = log_size(a);
        tbegin(a);
        make_r(a, line);
        fork
          tend(a, rsp, mark);
          begin
            `T.cycles(offset);
            peer_write(line);
          end
        join
        check(rsp.kind == TRSP_COMMIT || (rsp.kind == TRSP_ABORT && rsp.cause == CAUSE_CONFLICT),
              $sformatf("offset %0d: TEND near a snoop of the read set answered %s %s", offset, rsp.kind.name(),
                        rsp.cause.name()));
        quiet();
      end
  endtask

  // Cycle of the first abort since the mark, as the core model logged it
  function automatic longint unsigned abort_cycle(thread_t t, int unsigned mark);
    for (int i = mark; i < log_size(t); i++)
      if (log_entry(t, i).kind == TRSP_ABORT) return t == 0 ? `CORE.txn_log_at[i] : `CORE1.txn_log_at[i];
    return 0;
  endfunction

  // A line in both read sets leaves into both signatures. When a load brings it back, the install
  // hits both signatures and sets both R bits, so a peer's write then finds it present and aborts
  // both threads with cause conflict, not signature. A store of B to a ninth line of a set full of
  // A's W lines, sent around A's TEND, aborts A (capacity) or finds it committed.
  task automatic test_meet_install();
    `T.expect_clean_log = 0;
    `T.reg_write(RegPfCtrl, PfOff);
    for (int round = 0; round < 3; round++) begin
      line_addr_t line;
      int unsigned mark[NumThreads];
      int unsigned set;
      int watch;
      int extra;
      ld_kind_e kind;
      int tag;
      set = 150 % NumSets + round;
      line = make_line(280000 + 100 * round, set);
      for (int t = 0; t < NumThreads; t++) begin
        mark[t] = log_size(t);
        tbegin(t);
        make_r(t, line);
      end
      // A parked plain load of the line is noticed when the line leaves. More lines of the set,
      // in both read sets, push it out.
      park(0, addr_of(line) + 56, watch);
      extra = 0;
      while (watch >= 0 && !`CORE.lq[watch].noticed && extra < 3 * NumWays) begin
        for (int t = 0; t < NumThreads; t++) make_r(t, make_line(280001 + 100 * round + extra, set));
        extra++;
      end
      check(watch >= 0 && `CORE.lq[watch].noticed, "the line in both read sets never left the cache");
      if (watch >= 0) `CORE.squash(LqDepth'(1) << watch);
      `T.cycles(6);
      load_wait(0, 0, addr_of(line) + 8, kind, tag);
      `T.cycles(10);
      peer_write(line);
      for (int t = 0; t < NumThreads; t++)
        wait_abort(t, mark[t], CAUSE_CONFLICT, "peer write of a line whose install hit both signatures");
      quiet();
    end
    for (int a = 0; a < 2; a++)
      for (int offset = 0; offset < 10; offset++) begin
        thread_t b;
        int unsigned mark, set;
        txn_rsp_t rsp;
        b = other(a);
        set = 160 % NumSets + offset % 4 + 4 * a;
        fill_set_w(a, set, 290000 + 100 * a + 10 * offset, mark);
        fork
          tend(a, rsp, mark);
          begin
            `T.cycles(offset);
            st(b, addr_of(make_line(291000 + 100 * a + offset, set)) + 8);
          end
        join
        check(rsp.kind == TRSP_COMMIT || (rsp.kind == TRSP_ABORT && rsp.cause == CAUSE_CAPACITY),
              $sformatf("offset %0d: TEND near the other thread's fill answered %s %s", offset, rsp.kind.name(),
                        rsp.cause.name()));
        quiet();
      end
  endtask

  // ===========================================================================
  // ONE ERROR ON A LINE OF BOTH THREADS
  // ===========================================================================
  // A double-bit data error, found by a scrub, or a tag with no good copy, found by a load, on a
  // line that is R of both threads, R of A alone or W of A alone. Every thread whose R or W the
  // line carries aborts with cause uncorrectable, in one cycle when both do, and the other thread
  // goes on and commits. Both threads hold a line of their own in the read set as well.
  typedef enum int unsigned {
    HOLD_R_BOTH,
    HOLD_R_ONE,
    HOLD_W_ONE
  } hold_e;

  task automatic error_test_config();
    `T.expect_clean_log = 0;
    `T.reg_write(RegPfCtrl, PfOff);
    `T.reg_write(RegCtrl, 32'h1);
    `L2.send_stall_pct = 0;
    `L2.grant_shared_pct = 0;
    `CORE.allow_poison = 1;
    `CORE.allow_uncorr = 1;
    check(tn_inject_pkg::injectors == NumTagCopies + NumBanks,
          $sformatf("%0d RAM injectors found their role, expected %0d", tn_inject_pkg::injectors,
                    NumTagCopies + NumBanks));
  endtask

  // Both transactions, each with a read-set line of its own, and the line in E held as hold asks
  task automatic error_round_setup(input thread_t a, input hold_e hold, input line_addr_t line,
                                   input line_addr_t own_r[NumThreads], input int unsigned set,
                                   input string what, output way_t way,
                                   output int unsigned mark[NumThreads], output bit holder[NumThreads],
                                   output int parked, output logic [31:0] uncorr_before[NumThreads],
                                   output logic [31:0] sibling_before[NumThreads]);
    thread_t b;
    int found, tag;
    ld_kind_e kind;
    b = other(a);

    // A clean line in E, installed last in its set
    load_wait(a, a, addr_of(line), kind, tag);
    check(kind == LD_HIT, $sformatf("%s: fill of the line answered %s", what, kind.name()));
    quiet();
    found = tn_inject_pkg::way_of(set_t'(set));
    check(found >= 0, $sformatf("%s: no install write seen for line %h", what, line));
    way = way_t'(found < 0 ? 0 : found);

    for (int t = 0; t < NumThreads; t++) begin
      mark[t] = log_size(t);
      tbegin(t);
      make_r(t, own_r[t]);
    end
    holder[a] = 1;
    holder[b] = hold == HOLD_R_BOTH;
    case (hold)
      HOLD_R_BOTH: begin
        make_r(a, line);
        make_r(b, line);
      end
      HOLD_R_ONE: make_r(a, line);
      default: make_w(a, line, 40);
    endcase
    parked = -1;
    if (hold != HOLD_W_ONE) park(b, addr_of(line) + 48, parked);
    abort_counters(uncorr_before, sibling_before);
    for (int t = 0; t < NumThreads; t++) if (holder[t]) tn_ref_model::uncorr_allowed(t);
    `T.reg_write(RegErrLog, 32'h1);
  endtask

  task automatic abort_counters(output logic [31:0] uncorr[NumThreads],
                                output logic [31:0] sibling[NumThreads]);
    for (int t = 0; t < NumThreads; t++) begin
      if (t == 0) `T.counter(EV_ABT_UNCORR, uncorr[t]);
      else smt_counter(SEV_T1_ABT_UNCORR, uncorr[t]);
      smt_counter(sibling_counter(t), sibling[t]);
    end
  endtask

  // All tag copies of the way lost, or two data words with a double-bit error each
  task automatic inject_line_error(input bit tag_lost, input line_addr_t line, input int unsigned set,
                                   input way_t way);
    if (tag_lost) for (int c = 0; c < NumTagCopies; c++) tn_inject_pkg::flip_tag(c, set_t'(set), way);
    else begin
      tn_inject_pkg::flip_word(line, way, 1, 1);
      tn_inject_pkg::flip_word(line, way, 2, 2);
    end
    while (!tn_inject_pkg::idle()) @(posedge clk_i);
  endtask

  task automatic test_error_both(input bit tag_lost);
    hold_e holds[3] = '{HOLD_R_BOTH, HOLD_R_ONE, HOLD_W_ONE};
    error_test_config();
    for (int a = 0; a < 2; a++)
      foreach (holds[h]) begin
        thread_t b, reader;
        line_addr_t line;
        line_addr_t own_r[NumThreads];
        int unsigned set, mark[NumThreads];
        bit holder[NumThreads];
        logic [31:0] uncorr_before[NumThreads], uncorr_after[NumThreads];
        logic [31:0] sibling_before[NumThreads], sibling_after[NumThreads];
        logic [31:0] log;
        int parked, tag;
        way_t way;
        ld_kind_e kind;
        string what;
        b = other(a);
        what = $sformatf("%s %s, thread %0d", tag_lost ? "lost tag" : "uncorrectable error", holds[h].name(), a);
        set = 40 + 4 * a + h;
        line = make_line(300000 + 100 * int'(tag_lost) + 10 * a + h, set);
        for (int t = 0; t < NumThreads; t++)
          own_r[t] = make_line(300500 + 100 * int'(tag_lost) + 10 * a + h, 48 + 2 * (3 * a + h) + t);

        error_round_setup(a, holds[h], line, own_r, set, what, way, mark, holder, parked, uncorr_before,
                          sibling_before);

        // The error, and a plain load of the line that meets it: a corrected word whose scrub
        // reads the uncorrectable one, or the lost tag itself. The other thread reads an R line,
        // and the owner its own W line.
        reader = holds[h] == HOLD_W_ONE ? a : b;
        inject_line_error(tag_lost, line, set, way);
        @(posedge clk_i);
        load_wait(reader, 1, addr_of(line) + (tag_lost ? 16 : 8), kind, tag);
        check(kind == LD_HIT, $sformatf("%s: the load that met the error answered %s", what, kind.name()));

        // Every holder aborts, the other thread commits
        for (int t = 0; t < NumThreads; t++)
          if (holder[t]) wait_abort(t, mark[t], CAUSE_UNCORR, what);
        if (holder[0] && holder[1])
          check(abort_cycle(0, mark[0]) == abort_cycle(1, mark[1]),
                $sformatf("%s: one error aborted the threads in cycles %0d and %0d", what, abort_cycle(0, mark[0]),
                          abort_cycle(1, mark[1])));
        if (parked >= 0) begin
          for (int c = 0; c < 300 && !`CORE.lq[parked].noticed; c++) @(posedge clk_i);
          check(`CORE.lq[parked].noticed, $sformatf("%s: the executed load of the line got no notice", what));
          unpark(parked);
        end
        settle_threads();
        for (int t = 0; t < NumThreads; t++) if (!holder[t]) tend_commit(t, mark[t], what);
        quiet();

        // Counters and the error log
        for (int t = 0; t < NumThreads; t++) begin
          if (t == 0) `T.counter(EV_ABT_UNCORR, uncorr_after[t]);
          else smt_counter(SEV_T1_ABT_UNCORR, uncorr_after[t]);
          smt_counter(sibling_counter(t), sibling_after[t]);
          check(uncorr_after[t] - uncorr_before[t] == 32'(holder[t]),
                $sformatf("%s: uncorrectable abort counter of thread %0d moved by %0d, expected %0d", what, t,
                          uncorr_after[t] - uncorr_before[t], holder[t]));
          check(sibling_after[t] == sibling_before[t],
                $sformatf("%s: sibling abort counter of thread %0d moved by %0d", what, t,
                          sibling_after[t] - sibling_before[t]));
        end
        `T.reg_read(RegErrLog, log);
        check(log[0] && log[12:8] == 5'(tag_lost ? ERR_TAG_LOST : ERR_ECC_UNCORR) && !log[24],
              $sformatf("%s: ERR_LOG reads %h, expected %s with thread 0", what, log,
                        tag_lost ? "ERR_TAG_LOST" : "ERR_ECC_UNCORR"));
        `T.reg_write(RegErrLog, 32'h1);

        // A line still present reads as poisoned; a lost or aborted line comes back from the L2
        load_wait(b, 0, addr_of(line) + 24, kind, tag);
        if (!tag_lost && holds[h] != HOLD_W_ONE)
          check(kind == LD_ERROR && `CORE.result_err[tag] == LDERR_POISON,
                $sformatf("%s: the next load of the line answered %s, expected ERROR LDERR_POISON", what, kind.name()));
        else check(kind == LD_HIT, $sformatf("%s: the next load of the line answered %s", what, kind.name()));
        quiet();
      end
  endtask

  // ===========================================================================
  // AN ERROR AROUND A COMMIT DECISION
  // ===========================================================================
  // A double-bit error (found by the scrub that a corrected load asks for) or a tag with no good
  // copy (found by a load) on a line of A, with the load swept from 16 cycles before A's outermost
  // TEND to 4 after it, while B runs a transaction of its own. Found up to the cycle of A's commit
  // decision, the error aborts A (uncorrectable) and the TEND gets ABORT. Found later, it meets the
  // committed line and A commits. Either way B commits, unless the line is in its read set too.
  // The line afterwards tells the two apart: a W line that committed is poisoned (double-bit) or
  // lost dirty with its tag, one that aborted reads its old data from the L2.
  task automatic test_error_commit(input bit tag_lost);
    hold_e holds[3] = '{HOLD_R_BOTH, HOLD_R_ONE, HOLD_W_ONE};
    int unsigned round;
    error_test_config();
    round = 0;
    for (int a = 0; a < 2; a++)
      foreach (holds[h]) begin
        int unsigned commits, aborts, at_decision;
        int latest_abort, first_commit;
        commits = 0;
        aborts = 0;
        at_decision = 0;
        latest_abort = -100;
        first_commit = 100;
        for (int offset = -16; offset <= 4; offset++) begin
          thread_t b, reader;
          line_addr_t line;
          line_addr_t own_r[NumThreads];
          int unsigned set, mark[NumThreads];
          bit holder[NumThreads];
          logic [31:0] uncorr_before[NumThreads], uncorr_after[NumThreads];
          logic [31:0] sibling_before[NumThreads], sibling_after[NumThreads];
          logic [31:0] log, count;
          int parked, tag, reader_tag;
          longint unsigned at;
          way_t way;
          ld_kind_e kind;
          txn_rsp_t rsp;
          bit committed;
          string what;
          b = other(a);
          what = $sformatf("%s %s, thread %0d, load at TEND %0d", tag_lost ? "lost tag" : "uncorrectable error",
                           holds[h].name(), a, offset);
          set = round % 64;
          line = make_line(360000 + 1000 * int'(tag_lost) + round, set);
          for (int t = 0; t < NumThreads; t++) own_r[t] = make_line(361000 + 1000 * int'(tag_lost) + 2 * round + t,
                                                                   64 + (2 * round + t) % 64);
          round++;

          error_round_setup(a, holds[h], line, own_r, set, what, way, mark, holder, parked, uncorr_before,
                            sibling_before);

          // The error, then A's TEND and the load that meets the error at the offset
          inject_line_error(tag_lost, line, set, way);
          reader = holds[h] == HOLD_W_ONE ? a : b;
          at = cycle + 30;
          reader_tag = -1;
          if (a == 0) `CORE.cmd_hold_until = at;
          else `CORE1.cmd_hold_until = at;
          fork
            begin
              tend(a, rsp, mark[a]);
              hold_commands(0);
              // A W line that committed is M, and a lost tag then loses its data
              if (tag_lost && holds[h] == HOLD_W_ONE && rsp.kind == TRSP_COMMIT) tn_ref_model::dirty_lost(line);
            end
            begin
              longint when;
              when = longint'(at) + longint'(offset);
              while (longint'(cycle) + 1 < when) @(posedge clk_i);
              reader_tag = ld(reader, 1, addr_of(line) + (tag_lost ? 16 : 8));
            end
          join
          for (int c = 0; c < 3000 && !`CORE.result_ready(reader_tag); c++) @(posedge clk_i);
          // Noticed after a corrected HIT, the load goes again and finds the poison
          check(`CORE.result_ready(reader_tag) && (`CORE.result_kind[reader_tag] == LD_HIT ||
                                                   (!tag_lost && `CORE.result_kind[reader_tag] == LD_ERROR &&
                                                    `CORE.result_err[reader_tag] == LDERR_POISON)),
                $sformatf("%s: the load that met the error did not end as a HIT or, issued again, as LDERR_POISON",
                          what));
          check(rsp.kind == TRSP_COMMIT || (rsp.kind == TRSP_ABORT && rsp.cause == CAUSE_UNCORR),
                $sformatf("%s: TEND of thread %0d answered %s %s", what, a, rsp.kind.name(), rsp.cause.name()));
          committed = rsp.kind == TRSP_COMMIT;
          if (committed) begin
            commits++;
            if (offset < first_commit) first_commit = offset;
          end else begin
            aborts++;
            if (offset > latest_abort) latest_abort = offset;
            // The TEND itself answered ABORT: the error met the commit decision in its cycle
            if (!illegal_since(a, mark[a])) at_decision++;
          end

          // B aborts only when it holds the line, and then in the cycle of the error
          if (holder[b]) wait_abort(b, mark[b], CAUSE_UNCORR, what);
          if (holder[b] && !committed)
            check(abort_cycle(0, mark[0]) == abort_cycle(1, mark[1]),
                  $sformatf("%s: one error aborted the threads in cycles %0d and %0d", what, abort_cycle(0, mark[0]),
                            abort_cycle(1, mark[1])));
          if (parked >= 0) begin
            for (int c = 0; c < 300 && !`CORE.lq[parked].noticed; c++) @(posedge clk_i);
            check(`CORE.lq[parked].noticed, $sformatf("%s: the executed load of the line got no notice", what));
            unpark(parked);
          end
          settle_threads();
          if (!holder[b]) tend_commit(b, mark[b], what);
          quiet();

          // Counters and the error log
          for (int t = 0; t < NumThreads; t++) begin
            bit aborted;
            aborted = t == a ? !committed : holder[t];
            if (t == 0) `T.counter(EV_ABT_UNCORR, uncorr_after[t]);
            else smt_counter(SEV_T1_ABT_UNCORR, uncorr_after[t]);
            smt_counter(sibling_counter(t), sibling_after[t]);
            check(uncorr_after[t] - uncorr_before[t] == 32'(aborted),
                  $sformatf("%s: uncorrectable abort counter of thread %0d moved by %0d, expected %0d", what, t,
                            uncorr_after[t] - uncorr_before[t], aborted));
            check(sibling_after[t] == sibling_before[t],
                  $sformatf("%s: sibling abort counter of thread %0d moved by %0d", what, t,
                            sibling_after[t] - sibling_before[t]));
          end
          // An abort before the TEND was taken makes the TEND ILLEGAL, which is reported second
          `T.reg_read(RegErrLog, log);
          `T.reg_read(RegErrCount, count);
          if (tag_lost && holds[h] == HOLD_W_ONE && committed)
            check(log[0] && log[12:8] inside {5'(ERR_TAG_LOST), 5'(ERR_DIRTY_LOST)} && !log[24] && count == 2,
                  $sformatf("%s: ERR_LOG reads %h and ERR_COUNT %0d, expected ERR_TAG_LOST or ERR_DIRTY_LOST, thread 0, and 2 (the committed line was dirty)",
                            what, log, count));
          else
            check(log[0] && log[12:8] == 5'(tag_lost ? ERR_TAG_LOST : ERR_ECC_UNCORR) && !log[24] &&
                  count == 32'(1 + illegal_since(a, mark[a])),
                  $sformatf("%s: ERR_LOG reads %h and ERR_COUNT %0d, expected %s, thread 0, and %0d", what, log, count,
                            tag_lost ? "ERR_TAG_LOST" : "ERR_ECC_UNCORR", 1 + illegal_since(a, mark[a])));
          `T.reg_write(RegErrLog, 32'h1);

          // A poisoned line that stayed present, or the line from the L2
          load_wait(b, 0, addr_of(line) + 24, kind, tag);
          if (!tag_lost && (holds[h] != HOLD_W_ONE || committed))
            check(kind == LD_ERROR && `CORE.result_err[tag] == LDERR_POISON,
                  $sformatf("%s: %s, then the next load of the line answered %s, expected ERROR LDERR_POISON", what,
                            rsp.kind.name(), kind.name()));
          else check(kind == LD_HIT, $sformatf("%s: %s, then the next load of the line answered %s", what,
                                               rsp.kind.name(), kind.name()));
          quiet();
        end
        note($sformatf("%s %s, thread %0d: %0d commits from load offset %0d, %0d aborts up to offset %0d, %0d of them at the decision",
                       tag_lost ? "lost tag" : "uncorrectable error", holds[h].name(), a, commits, first_commit, aborts,
                       latest_abort, at_decision));
        check(commits != 0 && at_decision != 0,
              $sformatf("%s %s, thread %0d: %0d commits and %0d aborts at the decision, expected both",
                        tag_lost ? "lost tag" : "uncorrectable error", holds[h].name(), a, commits, at_decision));
      end
  endtask

  // ===========================================================================
  // MEETINGS WITH A DRAIN, A RETIRE OR AN INSTALL
  // ===========================================================================
  // B's transactional store to an R line of A, with B's TABORT swept from the cycle the store is
  // taken. A drain check before B's abort decision, or in its cycle, stands: A aborts (conflict)
  // and A's parked load of the line gets a notice. A check after the decision drops the drain, so
  // A commits and its load gets no notice. B's store is never written, which the model checks on
  // the loads that follow.
  task automatic test_meet_txn_drain_abort();
    int unsigned stood, dropped;
    `T.expect_clean_log = 0;
    `T.reg_write(RegPfCtrl, PfOff);
    `L2.grant_shared_pct = 0;
    stood = 0;
    dropped = 0;
    for (int a = 0; a < 2; a++)
      for (int offset = 0; offset < 16; offset++) begin
        thread_t b;
        line_addr_t line;
        int unsigned mark, mark_b;
        int parked, tag;
        ld_kind_e kind;
        bit aborted;
        b = other(a);
        line = make_line(310000 + 20 * a + offset, 60 + offset % 4);
        load_wait(a, a, addr_of(line) + 56, kind, tag);
        quiet();
        mark = log_size(a);
        mark_b = log_size(b);
        tbegin(a);
        make_r(a, line);
        park(a, addr_of(line) + 32, parked);
        tbegin(b);
        st(b, addr_of(line) + 32, 8'hff, KIND_TXN);
        while (`CORE.stores_queued(b) != 0) @(posedge clk_i);
        `T.cycles(offset);
        tabort(b);
        settle_threads();
        `T.cycles(10);
        aborted = aborts_since(a, mark) != 0;
        if (aborted)
          check(first_abort_since(a, mark) == CAUSE_CONFLICT, $sformatf("offset %0d: thread %0d aborted with cause %s",
                                                                        offset, a, first_abort_since(a, mark).name()));
        check(parked >= 0 && aborted == `CORE.lq[parked].noticed,
              $sformatf("offset %0d: thread %0d %s, but its load of the line %s", offset, a,
                        aborted ? "aborted" : "did not abort", aborted ? "got no notice" : "got a notice"));
        unpark(parked);
        if (aborted) stood++;
        else begin
          dropped++;
          tend_commit(a, mark, $sformatf("offset %0d: transactional drain dropped by the other thread's abort",
                                         offset));
        end
        quiet();
        for (int t = 0; t < NumThreads; t++) load_wait(t, t, addr_of(line) + 32, kind, tag);
        quiet();
      end
    note($sformatf("transactional drain near its own thread's abort: %0d checks stood, %0d drains dropped", stood,
                   dropped));
    check(stood != 0, "no offset let the drain check come before the abort decision of its thread");
    check(dropped != 0, "no offset let the abort decision come before the drain check of its thread");
  endtask

  // A's load of a line accepted around the retire of a transactional load of the same line, of A
  // or of B. The two are independent: the load reads the line, and the retire sets R of its
  // thread, so a peer's write then aborts that thread.
  task automatic test_meet_load_retire();
    `T.reg_write(RegPfCtrl, PfOff);
    `CORE.retire_min = 1;
    `CORE.retire_max = 1;
    for (int a = 0; a < 2; a++)
      for (int own = 0; own < 2; own++)
        for (int offset = 0; offset < 8; offset++) begin
          thread_t retirer;
          line_addr_t line;
          int unsigned mark;
          int held, tag;
          longint unsigned at;
          retirer = own ? thread_t'(a) : other(a);
          line = make_line(320000 + 100 * a + 10 * own + offset, 64 + offset % 4);
          own_line(line);
          mark = log_size(retirer);
          tbegin(retirer);
          `CORE.park_next = 1;
          tag = ld(retirer, retirer, addr_of(line) + 8, KIND_TXN);
          `CORE.park_next = 0;
          held = `CORE.lq_of_tag(tag);
          for (int c = 0; c < 400 && !`CORE.answered_hit(held); c++) @(posedge clk_i);
          at = cycle + 6;
          fork
            retire_at(held, at + offset - 3);
            begin
              while (cycle + 1 < at) @(posedge clk_i);
              tag = ld(a, 0, addr_of(line) + 16, own ? KIND_TXN : KIND_PLAIN);
            end
          join
          for (int c = 0; c < 400 && !`CORE.result_ready(tag); c++) @(posedge clk_i);
          check(`CORE.result_ready(tag) && `CORE.result_kind[tag] == LD_HIT,
                $sformatf("offset %0d: thread %0d's load near a retire of thread %0d did not end as a HIT", offset, a,
                          retirer));
          `T.cycles(20);
          check(tn_ref_model::in_read_set(line, retirer),
                $sformatf("offset %0d: line not in the read set of thread %0d", offset, retirer));
          no_abort(retirer, mark, "a load of the line near the retire");
          peer_write(line);
          wait_abort(retirer, mark, CAUSE_CONFLICT, "peer write of a line retired near a load");
          quiet();
        end
  endtask

  // An install whose signature lookup hits A's signature, swept around A's TEND or TABORT. An
  // install while A's transaction is active sets R of A, which the decision's pulse clears, and
  // one after the decision sets none. Either way the line is in no set of A's next transaction,
  // so a peer's write of it must not abort that transaction.
  task automatic test_meet_install_decision();
    `T.expect_clean_log = 0;
    `T.reg_write(RegPfCtrl, PfOff);
    for (int a = 0; a < 2; a++)
      for (int decision = 0; decision < 2; decision++)
        for (int offset = 0; offset < 16; offset++) begin
          thread_t b;
          line_addr_t line;
          int unsigned set, mark, second, extra, round;
          int watch, tag;
          txn_rsp_t rsp;
          longint unsigned at;
          b = other(a);
          round = 32 * a + 16 * decision + offset;
          set = 68 + round % 8;
          line = make_line(330000 + 100 * round, set);
          own_line(line);
          mark = log_size(a);
          tbegin(a);
          make_r(a, line);

          // More read-set lines of the set push the line out into A's signature
          park(a, addr_of(line) + 56, watch);
          extra = 0;
          while (watch >= 0 && !`CORE.lq[watch].noticed && extra < 3 * NumWays) begin
            make_r(a, make_line(330001 + 100 * round + extra, set));
            extra++;
          end
          check(watch >= 0 && `CORE.lq[watch].noticed, "the read-set line never left the cache");
          if (watch >= 0) `CORE.squash(LqDepth'(1) << watch);
          `T.cycles(6);
          check(tn_ref_model::signature_hit(line, a), "the line that left is not in the model's signature");

          // B's load brings the line back near A's decision
          `L2.latency_min = 30;
          `L2.latency_max = 30;
          at = cycle + 60;
          if (a == 0) `CORE.cmd_hold_until = at;
          else `CORE1.cmd_hold_until = at;
          fork
            begin
              if (decision == 0) tend(a, rsp, mark);
              else tabort(a);
              hold_commands(0);
            end
            begin
              while (cycle + 1 < at + offset - 52) @(posedge clk_i);
              tag = ld(b, b, addr_of(line) + 24);
            end
          join
          for (int c = 0; c < 400 && !`CORE.result_ready(tag); c++) @(posedge clk_i);
          `L2.latency_min = 15;
          `L2.latency_max = 60;
          if (decision == 0)
            check(rsp.kind == TRSP_COMMIT, $sformatf("offset %0d: TEND of thread %0d near an install answered %s %s",
                                                     offset, a, rsp.kind.name(), rsp.cause.name()));
          settle_threads();
          quiet();

          // A's next transaction holds nothing of the line
          second = log_size(a);
          tbegin(a);
          peer_write(line);
          quiet();
          no_abort(a, second, $sformatf("offset %0d: peer write of a line installed near the previous decision",
                                        offset));
          tend_commit(a, second, "transaction after an install near the decision");
          quiet();
        end
  endtask

  // A line of A's signature brought back by B's load while A ends its transaction with a TBEGIN
  // queued behind the TEND, so that the next transaction starts in the cycle after the commit
  // decision. An install whose lookup hit in the old transaction and that lands in the new one
  // sets R of A there, and a peer's write of the line then aborts the new transaction (conflict).
  // The ports do not show the lookup, so the model allows that abort where the fill's last beat
  // came within 12 cycles of the decision, and nowhere else. The new read set starts empty, so
  // that abort is the port event of a lookup before the decision with its install after it, and
  // at least one round must show it.
  task automatic test_meet_install_next();
    int unsigned extra, allowed;
    `T.expect_clean_log = 0;
    `T.reg_write(RegPfCtrl, PfOff);
    extra = 0;
    allowed = 0;
    for (int a = 0; a < 2; a++)
      for (int offset = 0; offset < 24; offset++) begin
        thread_t b;
        line_addr_t line;
        int unsigned set, mark, second, round;
        int watch, tag;
        txn_rsp_t rsp;
        longint unsigned at, decided, start;
        longint gap;
        b = other(a);
        round = 24 * a + offset;
        set = 76 + round % 8;
        line = make_line(380000 + 100 * round, set);
        own_line(line);
        mark = log_size(a);
        tbegin(a);
        make_r(a, line);

        // More read-set lines of the set push the line out into A's signature
        park(a, addr_of(line) + 56, watch);
        for (int k = 0; watch >= 0 && !`CORE.lq[watch].noticed && k < 3 * NumWays; k++)
          make_r(a, make_line(380001 + 100 * round + k, set));
        check(watch >= 0 && `CORE.lq[watch].noticed, "the read-set line never left the cache");
        if (watch >= 0) `CORE.squash(LqDepth'(1) << watch);
        `T.cycles(6);
        check(tn_ref_model::signature_hit(line, a), "the line that left is not in the model's signature");

        // B's load brings the line back near A's TEND, with the next TBEGIN right behind it
        `L2.latency_min = 30;
        `L2.latency_max = 30;
        start = cycle;
        at = cycle + 60;
        if (a == 0) `CORE.cmd_hold_until = at;
        else `CORE1.cmd_hold_until = at;
        fork
          begin
            tend(a, rsp, mark);
            hold_commands(0);
          end
          queue_second(a, TCMD_BEGIN);
          begin
            while (cycle + 1 < at + offset - 56) @(posedge clk_i);
            tag = ld(b, b, addr_of(line) + 24);
          end
        join
        for (int c = 0; c < 400 && !`CORE.result_ready(tag); c++) @(posedge clk_i);
        `L2.latency_min = 15;
        `L2.latency_max = 60;
        check(rsp.kind == TRSP_COMMIT, $sformatf("offset %0d: TEND of thread %0d near an install answered %s %s",
                                                 offset, a, rsp.kind.name(), rsp.cause.name()));
        for (int c = 0; c < 100 && !tn_ref_model::thread_active(a); c++) @(posedge clk_i);
        check(tn_ref_model::thread_active(a), $sformatf("offset %0d: the TBEGIN behind the TEND was not answered",
                                                        offset));
        second = log_size(a) - 1;
        decided = decision_cycle(a, mark);
        gap = `COV.filled_at.exists(line) && `COV.filled_at[line] >= start ?
              longint'(`COV.filled_at[line]) - longint'(decided) : 1000;
        if (gap >= -12 && gap <= 12) begin
          tn_ref_model::install_may_read(line, a);
          allowed++;
        end
        settle_threads();
        quiet();

        // The peer's write aborts the new transaction only if the install put the line into it
        peer_write(line);
        quiet();
        if (aborts_since(a, second) != 0) begin
          extra++;
          check(first_abort_since(a, second) == CAUSE_CONFLICT,
                $sformatf("offset %0d: the next transaction aborted with cause %s", offset,
                          first_abort_since(a, second).name()));
          note($sformatf("offset %0d: the install, %0d cycles from the decision, joined the next read set", offset,
                         gap));
        end else tend_commit(a, second, "transaction after an install near the decision");
        settle_threads();
        quiet();
      end
    note($sformatf("%0d of 48 installs joined the next transaction's read set, %0d rounds allowed it", extra,
                   allowed));
    check(extra != 0, "no install looked the signature up before the decision and landed in the next transaction");
  endtask

  // B's own drain near a retire of B and near B's commit decision. A transactional load of B
  // retires around the drain check of B's transactional store to the same line, and B commits.
  // A plain store of B to its own W line, sent after the TEND, waits for the commit and then
  // writes over the transaction's store, which both threads then read.
  task automatic wait_tend_taken(input thread_t t);
    for (int k = 0; k < 3000; k++) begin
      if (t == 0 && `CORE.cmd_busy && `CORE.cmd_kind == TCMD_END && `CORE.cmd_taken) return;
      if (t == 1 && `CORE1.cmd_busy && `CORE1.cmd_kind == TCMD_END && `CORE1.cmd_taken) return;
      @(posedge clk_i);
    end
  endtask

  task automatic test_meet_drain_own();
    `T.expect_clean_log = 0;
    `T.reg_write(RegPfCtrl, PfOff);
    `CORE.retire_min = 1;
    `CORE.retire_max = 1;
    for (int b = 0; b < 2; b++)
      for (int offset = 0; offset < 8; offset++) begin
        line_addr_t line;
        int unsigned mark;
        int held, tag;
        longint unsigned at;
        line = make_line(340000 + 20 * b + offset, 76 + offset % 4);
        own_line(line);
        mark = log_size(b);
        tbegin(b);
        `CORE.park_next = 1;
        tag = ld(b, b, addr_of(line) + 8, KIND_TXN);
        `CORE.park_next = 0;
        held = `CORE.lq_of_tag(tag);
        for (int c = 0; c < 400 && !`CORE.answered_hit(held); c++) @(posedge clk_i);
        at = cycle + 6;
        fork
          retire_at(held, at + offset - 2);
          begin
            while (cycle + 1 < at) @(posedge clk_i);
            st(b, addr_of(line) + 24, 8'hff, KIND_TXN);
          end
        join
        fence(b, "transactional store near a retire of its own thread");
        check(tn_ref_model::in_read_set(line, thread_t'(b)),
              $sformatf("offset %0d: line not in the read set of thread %0d", offset, b));
        tend_commit(b, mark, $sformatf("offset %0d: drain near a retire of its own thread", offset));
        quiet();
      end
    for (int b = 0; b < 2; b++)
      for (int offset = 0; offset < 8; offset++) begin
        line_addr_t line;
        int unsigned mark;
        int tag;
        txn_rsp_t rsp;
        ld_kind_e kind;
        line = make_line(341000 + 20 * b + offset, 80 + offset % 4);
        own_line(line);
        mark = log_size(b);
        tbegin(b);
        make_w(b, line, 0);
        fork
          tend(b, rsp, mark);
          begin
            wait_tend_taken(b);
            `T.cycles(offset);
            st(b, addr_of(line), 8'hff);
          end
        join
        check(rsp.kind == TRSP_COMMIT,
              $sformatf("offset %0d: TEND of thread %0d with a plain store behind it answered %s %s", offset, b,
                        rsp.kind.name(), rsp.cause.name()));
        fence(b, "plain store behind a TEND");
        quiet();
        for (int t = 0; t < NumThreads; t++) load_wait(t, t, addr_of(line), kind, tag);
      end
  endtask

  // ===========================================================================
  // THREAD 1'S COMMANDS AND LQ IDS
  // ===========================================================================
  // The legality table of suspend and resume on thread 1's port, as susp_legality runs it on
  // thread 0's, then nesting to depth 15 and an acknowledgement with no abort. The model judges
  // every command. Thread 1's errors are logged with THREAD set.
  txn_cmd_e all_cmds[5] = '{TCMD_BEGIN, TCMD_END, TCMD_ABORT, TCMD_SUSPEND, TCMD_RESUME};
  txn_cmd_e ack_cases[3] = '{TCMD_SUSPEND, TCMD_RESUME, TCMD_BEGIN};

  task automatic expect_log(input err_e want, input bit thread, input string what);
    logic [31:0] log;
    logic [31:0] count;
    `T.cycles(4);
    `T.reg_read(RegErrLog, log);
    `T.reg_read(RegErrCount, count);
    if (want == ERR_NONE) check(!log[0], $sformatf("%s: ERR_LOG reads %h, expected nothing logged", what, log));
    else begin
      check(log[0] && log[12:8] == 5'(want) && log[24] == thread,
            $sformatf("%s: ERR_LOG reads %h, expected %s of thread %0d", what, log, want.name(), thread));
      check(count == 1, $sformatf("%s: ERR_COUNT reads %0d, expected 1", what, count));
    end
    `T.reg_write(RegErrLog, 32'h1);
  endtask

  task automatic judged1(input txn_cmd_e c, input string what);
    txn_rsp_t rsp;
    int unsigned earlier;
    earlier = tn_ref_model::cmd_history.size();
    cmd(1, c, rsp);
    check(tn_ref_model::cmd_history.size() == earlier + 1, $sformatf("%s: %s was not judged", what, c.name()));
    expect_log(tn_ref_model::cmd_history[tn_ref_model::cmd_history.size() - 1].err, 1, $sformatf("%s, %s", what,
                                                                                                  c.name()));
    status_check(1, $sformatf("%s, after %s", what, c.name()));
  endtask

  task automatic ack1_now();
    `CORE1.ack_at = cycle;
    `CORE1.aborted_wait = 1;
    `T.cycles(4);
  endtask

  task automatic test_t1_commands();
    txn_rsp_t rsp;
    logic [31:0] bad_before, bad_after;
    `T.expect_clean_log = 0;
    `T.reg_write(RegPfCtrl, PfOff);
    `T.reg_write(RegErrLog, 32'h1);
    `CORE1.auto_ack = 0;
    `CORE1.judge_all = 1;

    // No transaction, then aborting with and without the flag
    foreach (all_cmds[i]) if (all_cmds[i] != TCMD_BEGIN && all_cmds[i] != TCMD_ABORT) judged1(all_cmds[i], "idle");
    judged1(TCMD_ABORT, "idle");
    foreach (all_cmds[i]) if (all_cmds[i] != TCMD_SUSPEND) judged1(all_cmds[i], "aborting");
    judged1(TCMD_SUSPEND, "aborting");
    foreach (all_cmds[i]) if (all_cmds[i] != TCMD_RESUME) judged1(all_cmds[i], "aborting and suspended");
    judged1(TCMD_RESUME, "aborting and suspended");
    judged1(TCMD_SUSPEND, "aborting");
    ack1_now();
    status_check(1, "acknowledged while suspended");

    // Active at depth 2, flag clear and set
    judged1(TCMD_BEGIN, "idle");
    judged1(TCMD_BEGIN, "active");
    judged1(TCMD_RESUME, "active at depth 2");
    judged1(TCMD_SUSPEND, "active at depth 2");
    judged1(TCMD_SUSPEND, "suspended at depth 2");
    judged1(TCMD_RESUME, "suspended at depth 2");
    judged1(TCMD_SUSPEND, "active at depth 2");
    judged1(TCMD_BEGIN, "suspended at depth 2");
    judged1(TCMD_RESUME, "aborting after TBEGIN while suspended");
    ack1_now();

    // TEND and TABORT while suspended
    judged1(TCMD_BEGIN, "idle");
    judged1(TCMD_SUSPEND, "active at depth 1");
    judged1(TCMD_END, "suspended at depth 1");
    ack1_now();
    judged1(TCMD_BEGIN, "idle");
    judged1(TCMD_SUSPEND, "active at depth 1");
    judged1(TCMD_ABORT, "suspended at depth 1");
    judged1(TCMD_END, "aborting and suspended");
    judged1(TCMD_RESUME, "aborting and suspended");
    ack1_now();
    judged1(TCMD_BEGIN, "idle");
    judged1(TCMD_SUSPEND, "active at depth 1");
    judged1(TCMD_RESUME, "suspended at depth 1");
    judged1(TCMD_END, "active at depth 1");

    // A command and the acknowledgement in one cycle
    foreach (ack_cases[i]) begin
      judged1(TCMD_BEGIN, "idle");
      judged1(TCMD_ABORT, "active at depth 1");
      if (ack_cases[i] == TCMD_RESUME) judged1(TCMD_SUSPEND, "aborting");
      `CORE1.ack_at = cycle + 6;
      `CORE1.cmd_hold_until = cycle + 6;
      `CORE1.aborted_wait = 1;
      judged1(ack_cases[i], "aborting, with the acknowledgement in the same cycle");
      check(`CORE1.last_ack_at + 1 == `CORE1.cmd_taken_at,
            $sformatf("%s taken in cycle %0d, acknowledgement in %0d", ack_cases[i].name(), `CORE1.cmd_taken_at,
                      `CORE1.last_ack_at + 1));
      `CORE1.cmd_hold_until = 0;
      status_check(1, "after a command beside the acknowledgement");
    end
    settle_threads();
    if (tn_ref_model::thread_active(1)) judged1(TCMD_ABORT, "left active");
    if (tn_ref_model::thread_aborting(1)) ack1_now();
    `CORE1.judge_all = 0;
    `CORE1.auto_ack = 1;

    // Nesting to depth 15; a sixteenth TBEGIN aborts with cause nesting
    for (int d = 1; d <= MaxNest; d++) begin
      cmd(1, TCMD_BEGIN, rsp);
      check(rsp.kind == TRSP_BEGIN && rsp.depth == d, $sformatf("thread 1 TBEGIN to depth %0d answered %s depth %0d", d,
                                                                rsp.kind.name(), rsp.depth));
    end
    cmd(1, TCMD_BEGIN, rsp);
    check(rsp.kind == TRSP_ABORT && rsp.cause == CAUSE_NEST, $sformatf("thread 1 TBEGIN at depth 15 answered %s %s",
                                                                       rsp.kind.name(), rsp.cause.name()));
    settle_threads();
    tbegin(1);
    cmd_expect(1, TCMD_END, TRSP_COMMIT);

    // An acknowledgement with no abort outstanding
    `T.counter(EV_BAD_TXN, bad_before);
    `CORE1.ack_at = cycle;
    `CORE1.aborted_wait = 1;
    `T.cycles(6);
    `T.counter(EV_BAD_TXN, bad_after);
    check(bad_after == bad_before + 1, $sformatf("EV_BAD_TXN moved by %0d for thread 1's stray acknowledgement",
                                                 bad_after - bad_before));
    expect_log(ERR_TXN_ACK, 1, "thread 1's acknowledgement with no abort");
    status_check(0, "after thread 1's commands");
    status_check(1, "after thread 1's commands");
  endtask

  // A load of one thread on the LQ id of a tracked load of the other, executed or waiting after
  // its MISS, replaces that entry and logs ERR_LQ_BUSY with the new load's thread
  task automatic test_lq_busy_other();
    `T.expect_clean_log = 0;
    `T.reg_write(RegPfCtrl, PfOff);
    for (int a = 0; a < 2; a++)
      for (int waiting = 0; waiting < 2; waiting++) begin
        thread_t b;
        line_addr_t line;
        logic [31:0] bad_before, bad_after;
        int first, second, id;
        b = other(a);
        line = make_line(350000 + 10 * a + waiting, 84 + 2 * a + waiting);
        if (!waiting) own_line(line);
        `T.counter(EV_BAD_CORE, bad_before);
        `L2.latency_min = 80;
        `L2.latency_max = 80;
        id = 40 + 2 * a + waiting;
        `CORE.park_next = 1;
        first = `CORE.load(0, addr_of(line) + 8, SIZE_8, 0, 0, 0, '0, id, 0, 0, a);
        `CORE.park_next = 0;
        for (int c = 0; c < 100 && !(waiting ? `CORE.is_waiting(first) : `CORE.answered_hit(id)); c++)
          @(posedge clk_i);
        check(waiting ? `CORE.is_waiting(first) : `CORE.answered_hit(id),
              $sformatf("thread %0d's load on LQ %0d is not %s", a, id, waiting ? "waiting" : "executed"));
        second = `CORE.load(1, addr_of(line) + 16, SIZE_8, 0, 0, 0, '0, id, 0, 0, b);
        for (int c = 0; c < 400 && !`CORE.result_ready(second); c++) @(posedge clk_i);
        check(`CORE.result_ready(second) && `CORE.result_kind[second] == LD_HIT,
              $sformatf("thread %0d's load on the LQ id of thread %0d did not end as a HIT", b, a));
        `L2.latency_min = 15;
        `L2.latency_max = 60;
        quiet();
        `T.counter(EV_BAD_CORE, bad_after);
        check(bad_after == bad_before + 1, $sformatf("EV_BAD_CORE moved by %0d for one busy LQ id",
                                                     bad_after - bad_before));
        expect_log(ERR_LQ_BUSY, b, $sformatf("thread %0d's load on a %s LQ id of thread %0d", b,
                                             waiting ? "waiting" : "executed", a));
      end
  endtask

  // A next-line prefetch that one thread's demand miss starts is promoted by the other thread's
  // demand load of the prefetched line. The L2 answers after 120 cycles, so a load answered
  // sooner has joined the prefetch. Every value goes through the model, and a later load of each
  // thread reads the line.
  task automatic test_pf_promote();
    int unsigned promoted;
    `T.reg_write(RegPfCtrl, PfOff | 32'h1);
    `L2.latency_min = 120;
    `L2.latency_max = 120;
    promoted = 0;
    for (int a = 0; a < 2; a++)
      for (int delay = 0; delay < 8; delay++) begin
        line_addr_t line;
        int trainer, promoter;
        ld_kind_e kind;
        line = make_line(360000 + 20 * a + delay, 2 * delay);
        trainer = ld(a, 0, addr_of(line));
        `T.cycles(4 + 4 * delay);
        promoter = ld(other(a), 1, addr_of(line + 1) + 8);
        for (int c = 0; c < 600 && !(`CORE.result_ready(trainer) && `CORE.result_ready(promoter)); c++)
          @(posedge clk_i);
        check(`CORE.result_ready(promoter) && `CORE.result_kind[promoter] == LD_HIT,
              $sformatf("thread %0d's load of the prefetched line did not end as a HIT", other(a)));
        if (`CORE.result_ready(promoter) && `CORE.result_latency[promoter] < 120) promoted++;
        quiet();
        for (int t = 0; t < NumThreads; t++) begin
          int tag;
          load_wait(t, t, addr_of(line + 1) + 8 * t, kind, tag);
          check(kind == LD_HIT, $sformatf("load of the prefetched line by thread %0d answered %s", t, kind.name()));
        end
      end
    `L2.latency_min = 15;
    `L2.latency_max = 60;
    note($sformatf("%0d of 16 loads of the other thread joined the prefetch", promoted));
    check(promoted != 0, "no load of the other thread joined a prefetch in flight");
  endtask

  // ===========================================================================
  // LOADS IN THE WINDOW OF THE OTHER THREAD'S DRAIN
  // ===========================================================================
  // Loads of A on one line, each from its request to its final answer, as the ports show them
  typedef struct {
    int unsigned     lq;
    int unsigned     port;
    bit              nonspec;
    longint unsigned accepted;
    bit              done;
    ld_kind_e        kind;
    replay_e         replay;
    logic [63:0]     data;
    longint unsigned answered;
    longint unsigned noticed;  // 0 for none
    longint unsigned left;  // retire or squash, 0 while tracked
  } watched_t;

  bit              watch_on;
  thread_t         watch_thread;
  line_addr_t      watch_line;
  watched_t        watched[$];
  longint unsigned watch_store_at;
  bit              stream_on;

  function automatic int watched_last(int unsigned lq);
    for (int k = watched.size() - 1; k >= 0; k--) if (watched[k].lq == lq) return k;
    return -1;
  endfunction

  function automatic void watch_answer(int unsigned lq, ld_kind_e kind, replay_e replay, logic [63:0] data);
    int k;
    k = watched_last(lq);
    if (k < 0 || watched[k].done || watched[k].left != 0 || kind == LD_MISS) return;
    watched[k].done = 1;
    watched[k].kind = kind;
    watched[k].replay = replay;
    watched[k].data = data;
    watched[k].answered = cycle;
  endfunction

  always @(posedge clk_i)
    if (watch_on) begin
      for (int p = 0; p < NumLdPorts; p++)
        if (tn_tb_top.ld_req_valid[p] && tn_tb_top.ld_req_ready[p] && tn_tb_top.ld_req[p].thread == watch_thread &&
            line_of(tn_tb_top.ld_req[p].addr) == watch_line) begin
          watched_t w;
          w.lq = tn_tb_top.ld_req[p].lq_id;
          w.port = p;
          w.nonspec = tn_tb_top.ld_req[p].nonspec;
          w.accepted = cycle;
          w.done = 0;
          w.kind = LD_MISS;
          w.replay = RPL_NONE;
          w.data = '0;
          w.answered = 0;
          w.noticed = 0;
          w.left = 0;
          watched.push_back(w);
        end
      for (int p = 0; p < NumLdPorts; p++) begin
        if (tn_tb_top.ld_rsp_valid[p])
          watch_answer(tn_tb_top.ld_rsp[p].lq_id, tn_tb_top.ld_rsp[p].kind, tn_tb_top.ld_rsp[p].replay,
                       tn_tb_top.ld_rsp[p].data);
        if (tn_tb_top.ld_cor_valid[p]) watch_answer(tn_tb_top.ld_cor[p].lq_id, LD_HIT, RPL_NONE, tn_tb_top.ld_cor[p].data);
      end
      if (tn_tb_top.ntc_valid)
        for (int i = 0; i < LqDepth; i++)
          if (tn_tb_top.ntc_mask[i]) begin
            int k;
            k = watched_last(i);
            if (k >= 0 && watched[k].left == 0 && watched[k].noticed == 0) watched[k].noticed = cycle;
          end
      for (int r = 0; r < NumRetire; r++)
        if (tn_tb_top.ret_valid[r]) begin
          int k;
          k = watched_last(tn_tb_top.ret_lq_id[r]);
          if (k >= 0 && watched[k].left == 0) watched[k].left = cycle;
        end
      if (tn_tb_top.sq_valid)
        for (int i = 0; i < LqDepth; i++)
          if (tn_tb_top.sq_mask[i]) begin
            int k;
            k = watched_last(i);
            if (k >= 0 && watched[k].left == 0) watched[k].left = cycle;
          end
      if (tn_tb_top.st_req_valid && tn_tb_top.st_req_ready && tn_tb_top.st_req.thread != watch_thread &&
          line_of(tn_tb_top.st_req.addr) == watch_line && watch_store_at == 0)
        watch_store_at = cycle;
    end

  // One load of A on each port in every cycle the port takes one, until the stream is stopped. A
  // replayed load goes again at once with its LQ id, which keeps the port busy.
  task automatic stream(input thread_t a, input logic [PaW-1:0] addr, input access_e how);
    while (stream_on) begin
      for (int p = 0; p < NumLdPorts; p++)
        if (`CORE.issue_q[p].size() == 0 && `CORE.free_count() > 8) void'(ld(a, p, addr, how));
      @(posedge clk_i);
    end
  endtask

  function automatic longint unsigned decision_cycle(thread_t t, int unsigned mark);
    for (int i = mark; i < log_size(t); i++)
      if (log_entry(t, i).kind inside {TRSP_COMMIT, TRSP_ABORT})
        return (t == 0 ? `CORE.txn_log_at[i] : `CORE1.txn_log_at[i]) - 1;
    return 0;
  endfunction

  function automatic bit illegal_since(thread_t t, int unsigned mark);
    for (int i = mark; i < log_size(t); i++) if (log_entry(t, i).kind == TRSP_ILLEGAL) return 1;
    return 0;
  endfunction

  // The drain's check is not seen at the ports. Its first notice comes in the cycle after it, to
  // the loads answered by then, so the check is taken as the cycle before the first notice.
  // decided: the cycle of B's commit or abort decision, 0 for a plain drain.
  function automatic void judge_window(input string what, input bit txn_drain, input longint unsigned decided,
                                       input bit committed, input logic [63:0] old_value,
                                       input logic [63:0] new_value, input longint unsigned abort_at);
    longint unsigned first_notice, check_at;
    int unsigned ahead, held_back, early_txn, window_hits, later;
    first_notice = 0;
    foreach (watched[k])
      if (watched[k].noticed > watch_store_at && (first_notice == 0 || watched[k].noticed < first_notice))
        first_notice = watched[k].noticed;
    check(watch_store_at != 0, $sformatf("%s: the other thread's store was not seen on the store port", what));
    check(first_notice != 0, $sformatf("%s: no load of the line got a notice from the drain", what));
    if (first_notice == 0 || watch_store_at == 0) return;
    check_at = first_notice - 1;
    check(check_at > watch_store_at, $sformatf("%s: first notice in cycle %0d, but the store was taken in cycle %0d",
                                               what, first_notice, watch_store_at));
    ahead = 0;
    held_back = 0;
    early_txn = 0;
    window_hits = 0;
    later = 0;
    foreach (watched[k]) begin
      watched_t w;
      string load;
      longint unsigned notice_due;
      bit before_check, in_window;
      w = watched[k];
      load = $sformatf("%s: LQ %0d%s accepted in cycle %0d on port %0d (check + %0d)", what, w.lq,
                       w.nonspec ? " nonspec" : "", w.accepted, w.port, longint'(w.accepted) - longint'(check_at));
      if (!w.done) begin
        if (w.left == 0) fail($sformatf("%s got no final answer", load));
        continue;
      end
      load = $sformatf("%s, answered %s %s %h in cycle %0d%s", load, w.kind.name(), w.replay.name(), w.data,
                       w.answered, w.noticed != 0 ? $sformatf(", noticed in cycle %0d", w.noticed) : "");
      if (txn_drain) begin
        before_check = w.accepted + 1 < check_at;
        in_window = !before_check && w.accepted < decided;
      end else begin
        before_check = w.accepted < check_at;
        in_window = !before_check && w.accepted <= check_at + 4;
      end
      if (before_check) begin
        ahead++;
        if (w.kind == LD_REPLAY && w.replay == RPL_TXN) early_txn++;
        check(!(w.kind == LD_REPLAY && w.replay == RPL_TXN), $sformatf("%s, RPL_TXN before the check", load));
        if (w.kind != LD_HIT) continue;
        check(w.data == old_value, $sformatf("%s, expected the bytes from before the store %h", load, old_value));
        notice_due = w.answered + 1 > check_at + 1 ? w.answered + 1 : check_at + 1;
        if (w.left == 0 || w.left > check_at)
          check(w.noticed == notice_due, $sformatf("%s, expected its notice in cycle %0d", load, notice_due));
      end else if (in_window && txn_drain) begin
        held_back++;
        check(w.kind == LD_REPLAY && w.replay == RPL_TXN,
              $sformatf("%s, expected REPLAY RPL_TXN (tag lookup from the check until the decision)", load));
        check(w.noticed == 0, $sformatf("%s, a load in the window got a notice", load));
      end else if (in_window) begin
        check(!(w.kind == LD_REPLAY && w.replay == RPL_TXN), $sformatf("%s, RPL_TXN on a plain drain", load));
        if (w.kind != LD_HIT) continue;
        window_hits++;
        check(w.data == old_value || w.data == new_value,
              $sformatf("%s, expected %h or %h", load, old_value, new_value));
        check(w.noticed == w.answered + 1, $sformatf("%s, expected its notice in cycle %0d", load, w.answered + 1));
      end else begin
        later++;
        check(!(w.kind == LD_REPLAY && w.replay == RPL_TXN), $sformatf("%s, RPL_TXN after the decision", load));
        if (w.kind != LD_HIT) continue;
        check(w.data == (committed ? new_value : old_value),
              $sformatf("%s, expected %h", load, committed ? new_value : old_value));
        check(w.noticed == 0, $sformatf("%s, a load accepted after the window got a notice", load));
      end
    end
    // The first lookup to see W is in the cycle after the write, five cycles after the check. Its
    // load was accepted a cycle earlier, its request reaches tn_txn with the answer two cycles
    // after the lookup, and the ABORT follows the decision by a cycle.
    if (abort_at != 0)
      check(abort_at >= check_at + 8, $sformatf("%s: the owner's ABORT came in cycle %0d, before a lookup five cycles after the check in cycle %0d could raise it",
                                                what, abort_at, check_at));
    check(ahead != 0 && (txn_drain ? held_back : window_hits) != 0 && later != 0,
          $sformatf("%s: %0d loads before the check, %0d in the window, %0d after", what, ahead,
                    txn_drain ? held_back : window_hits, later));
    note($sformatf("%s: store taken in cycle %0d, check in cycle %0d, %0d loads before it (%0d sent back), %0d in the window, %0d after%s",
                   what, watch_store_at, check_at, ahead, early_txn, txn_drain ? held_back : window_hits, later,
                   abort_at != 0 ? $sformatf(", ABORT in cycle %0d", abort_at) : ""));
  endfunction

  // B holds line X in E or M and stores to it while A loads X on both ports in every cycle.
  // Phases: B commits (plain loads of A); B aborts (transactional loads of A in A's transaction);
  // A's loads go again as nonspec after RPL_TXN and abort B; a plain store of B.
  typedef enum int unsigned {
    DRAIN_COMMIT,
    DRAIN_ABORT,
    DRAIN_NONSPEC,
    DRAIN_PLAIN
  } drain_phase_e;

  task automatic test_txn_drain_window();
    drain_phase_e phases[4] = '{DRAIN_COMMIT, DRAIN_ABORT, DRAIN_NONSPEC, DRAIN_PLAIN};
    `T.expect_clean_log = 0;
    `T.reg_write(RegPfCtrl, PfOff);
    foreach (phases[ph])
      for (int a = 0; a < 2; a++)
        for (int rep = 0; rep < 2; rep++) begin
          thread_t b;
          line_addr_t x;
          logic [PaW-1:0] addr;
          logic [63:0] old_value, new_value;
          int unsigned mark_a, mark_b;
          longint unsigned start, decided, abort_at;
          txn_rsp_t rsp;
          string what;
          b = other(a);
          what = $sformatf("%s thread %0d round %0d", phases[ph].name(), a, rep);
          x = make_line(350000 + 100 * ph + 10 * a + rep, 90 + 8 * ph + 2 * a + rep);
          addr = addr_of(x) + 8;
          // X in M (a transactional store then sends a WriteClean) or, in the second round, in E
          if (rep == 0) own_line(x);
          else begin
            ld_kind_e kind;
            int tag;
            `L2.grant_shared_pct = 0;
            load_wait(b, 0, addr, kind, tag);
            `L2.grant_shared_pct = 30;
            quiet();
            check(`L2.dut_of(x) == MESI_E, $sformatf("%s: line %h is %s at the L2 after a load", what, x,
                                                     mesi_name(`L2.dut_of(x))));
          end
          old_value = tn_ref_model::core_value(addr, SIZE_8, a);
          mark_a = log_size(a);
          mark_b = log_size(b);
          `CORE.nonspec_reissue = phases[ph] == DRAIN_NONSPEC;
          if (phases[ph] == DRAIN_ABORT) tbegin(a);
          if (phases[ph] != DRAIN_PLAIN) tbegin(b);

          // The stream starts some cycles ahead of the store
          watched.delete();
          watch_thread = a;
          watch_line = x;
          watch_store_at = 0;
          watch_on = 1;
          stream_on = 1;
          // A's transactional loads stay unretired until the drain is over, so that none puts X
          // into A's read set ahead of the check, which would abort A
          if (phases[ph] == DRAIN_ABORT) `CORE.park_next = 1;
          fork
            stream(a, addr, phases[ph] == DRAIN_ABORT ? KIND_TXN : KIND_PLAIN);
          join_none
          `T.cycles(6 + 3 * rep);
          st(b, addr, 8'hff, phases[ph] == DRAIN_PLAIN ? KIND_PLAIN : KIND_TXN);
          new_value = `CORE.store_q[`CORE.store_q.size()-1].data;
          start = cycle;
          while ((watch_store_at == 0 || !idle(b)) && cycle - start < 2000) @(posedge clk_i);
          check(idle(b), $sformatf("%s: the store side of thread %0d did not go idle", what, b));
          `T.cycles(12);
          if (phases[ph] == DRAIN_ABORT) begin
            `CORE.park_next = 0;
            foreach (`CORE.lq[i]) if (`CORE.lq[i].thread == a) `CORE.lq[i].parked = 0;
          end

          // B's decision
          abort_at = 0;
          case (phases[ph])
            DRAIN_COMMIT: begin
              tend(b, rsp, mark_b);
              check(rsp.kind == TRSP_COMMIT, $sformatf("%s: TEND of thread %0d answered %s %s", what, b,
                                                       rsp.kind.name(), rsp.cause.name()));
            end
            DRAIN_ABORT: tabort(b);
            DRAIN_NONSPEC: begin
              wait_abort(b, mark_b, CAUSE_CONFLICT, what);
              abort_at = abort_cycle(b, mark_b);
            end
            default: ;
          endcase
          decided = phases[ph] == DRAIN_PLAIN ? 0 : decision_cycle(b, mark_b);
          `T.cycles(20);
          stream_on = 0;
          for (int c = 0; c < 3000 && `CORE.open_loads(a) != 0; c++) @(posedge clk_i);
          `T.cycles(8);
          watch_on = 0;
          if (phases[ph] == DRAIN_ABORT) tend_commit(a, mark_a, what);
          no_abort(a, mark_a, what);
          if (phases[ph] == DRAIN_PLAIN) judge_window(what, 0, 0, 1, old_value, new_value, 0);
          else begin
            check(decided != 0, $sformatf("%s: no decision of thread %0d seen", what, b));
            judge_window(what, 1, decided, phases[ph] == DRAIN_COMMIT, old_value, new_value, abort_at);
          end
          settle_threads();
          quiet();
        end
    `CORE.nonspec_reissue = 1;
  endtask

  // ===========================================================================
  // AN EVICTION IN THE CYCLE OF A RETIRE
  // ===========================================================================
  // A's transactional load of V is held unretired in A's transaction while B's miss brings in a
  // line whose install evicts V, the least recently used way of its set. The retire is swept over
  // the cycles after the fill's last beat. Retired before the victim choice, the load puts V into
  // A's read set and another way goes. Retired in the cycle of the eviction, it is the retire of a
  // noticed load and A aborts (conflict). Retired later, it was noticed first and goes again.
  task automatic test_meet_evict_retire();
    int unsigned victims, aborts, at_eviction;
    `T.expect_clean_log = 0;
    `T.reg_write(RegPfCtrl, PfOff);
    `L2.send_stall_pct = 0;
    `L2.interleave = 0;
    victims = 0;
    aborts = 0;
    at_eviction = 0;
    for (int a = 0; a < 2; a++)
      for (int offset = 0; offset < 16; offset++) begin
        thread_t b;
        line_addr_t lines[$];
        line_addr_t incoming, gone;
        int unsigned set, mark;
        longint unsigned start;
        int held, tag;
        ld_kind_e kind;
        txn_rsp_t rsp;
        b = other(a);
        set = 100 + offset % 8 + 8 * a;
        for (int i = 0; i < NumWays; i++) lines.push_back(make_line(370000 + 100 * a + 10 * offset + i, set));
        incoming = make_line(370000 + 100 * a + 10 * offset + NumWays, set);
        foreach (lines[i]) load_wait(a, 0, addr_of(lines[i]), kind, tag);
        quiet();

        // The held load reads way 0, then every other way is read after it
        watched.delete();
        watch_thread = a;
        watch_line = lines[0];
        watch_on = 1;
        mark = log_size(a);
        tbegin(a);
        `CORE.park_next = 1;
        load_wait(a, 1, addr_of(lines[0]) + 16, kind, tag, KIND_TXN);
        `CORE.park_next = 0;
        held = `CORE.lq_of_tag(tag);
        check(kind == LD_HIT && held >= 0, $sformatf("offset %0d: the held load answered %s", offset, kind.name()));
        for (int i = 1; i < NumWays; i++) load_wait(a, 0, addr_of(lines[i]) + 8, kind, tag);

        start = cycle;
        tag = ld(b, 0, addr_of(incoming));
        while (!(`COV.filled_at.exists(incoming) && `COV.filled_at[incoming] >= start) && cycle - start < 1000)
          @(posedge clk_i);
        `T.cycles(offset);
        if (held >= 0) begin
          // Let go as a core retires it: a notice that came first sends it again. A retire in the
          // cycle of the eviction counts as the retire of a noticed load, although no notice
          // reaches the port, so the model is told that an abort may follow.
          if (`CORE.lq[held].noticed) unpark(held);
          else begin
            if (cycle <= `COV.filled_at[incoming] + 8) tn_ref_model::noticed_retire(a);
            `CORE.retire_now(held);
          end
        end
        while (!`CORE.result_ready(tag) && cycle - start < 2000) @(posedge clk_i);
        if (aborts_since(a, mark) == 0) tend(a, rsp, mark);
        else begin
          rsp.kind = TRSP_ABORT;
          rsp.cause = first_abort_since(a, mark);
        end
        watch_on = 0;
        if (`COV.victim_of.exists(incoming) && `COV.victim_of[incoming] == lines[0]) victims++;
        if (rsp.kind == TRSP_ABORT) begin
          aborts++;
          // Had V joined the read set before the victim choice, another way would have left with
          // a victim notice. A read-set victim leaves with none.
          gone = `COV.victim_of.exists(incoming) ? `COV.victim_of[incoming] : lines[0];
          check(gone == lines[0], $sformatf("offset %0d: thread %0d aborted, but the fill evicted %h, not the held load's line",
                                            offset, a, gone));
          if (watched.size() != 0 && watched[0].noticed == 0 && watched[0].left != 0) at_eviction++;
        end
        check(rsp.kind == TRSP_COMMIT || (rsp.kind == TRSP_ABORT && rsp.cause == CAUSE_CONFLICT),
              $sformatf("offset %0d: thread %0d TEND answered %s %s", offset, a, rsp.kind.name(), rsp.cause.name()));
        settle_threads();
        quiet();
      end
    note($sformatf("%0d of 32 fills of the other thread evicted the held load's line with a victim notice, %0d transactions aborted, %0d with no notice to the retired load",
                   victims, aborts, at_eviction));
    check(victims != 0, "no fill of the other thread evicted the line of the held load");
    check(at_eviction != 0, "no retire met the eviction of its line");
  endtask

  function automatic bit line_present(line_addr_t line);
    return `L2.dut_of(line) != MESI_I;
  endfunction

  // A plain load that stays unretired once it has hit; gives its LQ id, or -1
  task automatic park(input thread_t t, input logic [PaW-1:0] addr, output int lq);
    int tag;
    `CORE.park_next = 1;
    tag = ld(t, 0, addr);
    `CORE.park_next = 0;
    lq = tag < 0 ? -1 : `CORE.lq_of_tag(tag);
    for (int c = 0; c < 2000 && lq >= 0 && !`CORE.answered_hit(lq); c++) @(posedge clk_i);
    check(lq >= 0 && `CORE.answered_hit(lq), $sformatf("the parked load of %h did not end as a HIT", addr));
  endtask

  function automatic void unpark(int lq);
    if (lq >= 0) `CORE.lq[lq].parked = 0;
  endfunction

  // ===========================================================================
  // STALE REQUESTS
  // ===========================================================================
  // The reference model judges each load's abort request in the cycle it reaches the
  // transaction unit and counts the dropped ones. Each round's count is compared on its own, and
  // the model must have seen every request it counts.
  logic [31:0]     stale_read;
  longint unsigned stale_model;
  longint unsigned stale_total;

  task automatic stale_check(input string what, input bit first = 0);
    logic [31:0] value;
    longint unsigned model;
    `T.counter(EV_STALE_CONFLICT, value);
    model = tn_ref_model::ev_expected[EV_STALE_CONFLICT];
    if (first) stale_total = 0;
    else begin
      check(value - stale_read == 32'(model - stale_model),
            $sformatf("%s: EV_STALE_CONFLICT moved by %0d, the model counts %0d", what, value - stale_read,
                      model - stale_model));
      stale_total += model - stale_model;
    end
    check(tn_ref_model::stale_unsure == 0, $sformatf("%s: the model cannot tell whether %0d dropped requests were raised",
                                                     what, tn_ref_model::stale_unsure));
    stale_read = value;
    stale_model = model;
  endtask

  // The model's judgement of the request of LQ id lq since a cycle, -1 for none
  function automatic int late_fate(longint unsigned since, int lq);
    int fate;
    fate = -1;
    foreach (tn_ref_model::late_log[i])
      if (tn_ref_model::late_log[i].at >= since && lq >= 0 && tn_ref_model::late_log[i].lq == lq)
        fate = int'(tn_ref_model::late_log[i].fate);
    return fate;
  endfunction

  // Cycles since a cycle in which two or more dropped requests were counted
  function automatic int unsigned two_counted(longint unsigned since);
    int unsigned n, per_cycle;
    longint unsigned at;
    n = 0;
    per_cycle = 0;
    at = 0;
    foreach (tn_ref_model::late_log[i]) begin
      tn_ref_model::late_seen_t seen;
      seen = tn_ref_model::late_log[i];
      if (seen.at < since || !(seen.fate == tn_ref_model::LATE_NEXT || (seen.fate == tn_ref_model::LATE_ENDED &&
                                                                        !seen.own)))
        continue;
      if (seen.at != at) per_cycle = 0;
      at = seen.at;
      per_cycle++;
      if (per_cycle == 2) n++;
    end
    return n;
  endfunction

  // An outermost TEND sent at once, whatever loads are open. An abort that came first turns the
  // answer into that abort.
  task automatic tend_now(input thread_t t, output txn_rsp_t rsp, input int unsigned mark);
    cmd(t, TCMD_END, rsp);
    if (rsp.kind == TRSP_ILLEGAL && aborts_since(t, mark) != 0) begin
      rsp.kind = TRSP_ABORT;
      rsp.cause = first_abort_since(t, mark);
    end
  endtask

  // A round of the stale tests starts with x in A's write set and z, in a set of its own, held
  task automatic stale_round_start(input thread_t a, input int unsigned tag_base, input int unsigned set_base,
                                   input int unsigned round, output line_addr_t x, output line_addr_t z,
                                   output int unsigned mark);
    x = make_line(tag_base + 20 * round, set_base + round % 4);
    z = make_line(tag_base + 10 + 20 * round, set_base + 4 + round % 4);
    own_line(x);
    own_line(z);
    mark = log_size(a);
    tbegin(a);
    make_w(a, x, 0);
  endtask

  // A's outermost TEND six cycles into the round, with its next TBEGIN queued behind it
  task automatic tend_with_next(input thread_t a, output txn_rsp_t rsp, input int unsigned mark);
    `T.cycles(6);
    fork
      tend_now(a, rsp, mark);
      queue_second(a, TCMD_BEGIN);
    join
  endtask

  // After A's TEND: a commit is followed by the queued TBEGIN, whose transaction must commit. An
  // abort leaves the queued TBEGIN illegal or ends its transaction.
  task automatic stale_round_end(input thread_t a, input txn_rsp_t rsp, input line_addr_t z, input string what);
    if (rsp.kind == TRSP_COMMIT) begin
      int unsigned second;
      for (int c = 0; c < 100 && !tn_ref_model::thread_active(a); c++) @(posedge clk_i);
      second = log_size(a) - 1;
      check(log_entry(a, second).kind == TRSP_BEGIN && log_entry(a, second).depth == 1,
            $sformatf("%s: the queued TBEGIN answered %s", what, log_entry(a, second).kind.name()));
      st(a, addr_of(z) + 8, 8'hff, KIND_TXN);
      `T.cycles(20);
      tend_commit(a, second, $sformatf("%s: transaction after the commit", what));
    end else begin
      check(rsp.kind == TRSP_ABORT && rsp.cause == CAUSE_CONFLICT,
            $sformatf("%s: TEND answered %s %s", what, rsp.kind.name(), rsp.cause.name()));
      settle_threads();
      if (tn_ref_model::thread_active(a)) tabort(a);
    end
    settle_threads();
    quiet();
  endtask

  // A's own nonspec suspended load of its W line, swept over A's outermost TEND with the next
  // TBEGIN queued behind it. Its request reaches the transaction unit two cycles after the
  // lookup. Before the decision it aborts A, in the cycle after the decision it finds no
  // transaction, and once the next transaction has begun it is dropped for its epoch and
  // counted. The next transaction must commit.
  task automatic test_stale_own_epoch();
    int unsigned landed[NumThreads], ended[NumThreads], aborted[NumThreads], hits[NumThreads];
    `T.expect_clean_log = 0;
    `T.reg_write(RegPfCtrl, PfOff);
    stale_check("before the rounds", 1);
    for (int a = 0; a < 2; a++) begin
      landed[a] = 0;
      ended[a] = 0;
      aborted[a] = 0;
      hits[a] = 0;
      for (int port = 0; port < 2; port++)
        for (int offset = 0; offset < 12; offset++) begin
          line_addr_t x, z;
          int unsigned round, mark;
          int tag, lq, fate;
          txn_rsp_t rsp;
          longint unsigned start;
          string what;
          round = 24 * a + 12 * port + offset;
          what = $sformatf("thread %0d port %0d offset %0d", a, port, offset);
          stale_round_start(a, 460000, 90, round, x, z, mark);
          suspend(a);
          resume(a);
          start = cycle;
          fork
            tend_with_next(a, rsp, mark);
            begin
              `T.cycles(offset);
              tag = ld(a, port, addr_of(x), KIND_SUSP, 1);
              lq = tag < 0 ? -1 : `CORE.lq_of_tag(tag);
            end
          join
          for (int c = 0; c < 2000 && tag >= 0 && !`CORE.result_ready(tag); c++) @(posedge clk_i);
          check(tag >= 0 && `CORE.result_ready(tag), $sformatf("%s: the suspended load got no final answer", what));
          fate = late_fate(start, lq);
          if (rsp.kind == TRSP_ABORT) begin
            aborted[a]++;
            check(fate == int'(tn_ref_model::LATE_TAKEN),
                  $sformatf("%s: A aborted, but its load raised no request the model saw taken", what));
          end else if (fate == int'(tn_ref_model::LATE_NEXT)) begin
            landed[a]++;
            note($sformatf("%s: the request reached the next transaction and was dropped", what));
          end else if (fate == int'(tn_ref_model::LATE_ENDED)) ended[a]++;
          else hits[a]++;
          stale_round_end(thread_t'(a), rsp, z, what);
          stale_check(what);
        end
      note($sformatf("thread %0d: %0d requests aborted the transaction, %0d found none, %0d landed in the next one, %0d loads read the committed line",
                     a, aborted[a], ended[a], landed[a], hits[a]));
      check(landed[a] != 0, $sformatf("thread %0d: no round landed the request in the next transaction", a));
      check(aborted[a] != 0, $sformatf("thread %0d: no round sent the request before the decision", a));
    end
    note($sformatf("the model counted %0d stale requests", stale_total));
  endtask

  // Two late requests in one cycle, aimed at A across its TEND with the next TBEGIN queued. Both
  // ports carry nonspec loads of A's W line, of thread B (phase 0), of B and A (phase 1), or of A
  // (phase 2, suspended loads). Each round checks EV_STALE_CONFLICT against the model, and every
  // phase must count two dropped requests in one cycle at least once.
  task automatic test_stale_two();
    `T.expect_clean_log = 0;
    `T.reg_write(RegPfCtrl, PfOff);
    stale_check("before the rounds", 1);
    for (int phase = 0; phase < 3; phase++) begin
      int unsigned paired, aborted;
      paired = 0;
      aborted = 0;
      for (int a = 0; a < 2; a++)
        for (int offset = 0; offset < 12; offset++) begin
          thread_t b;
          line_addr_t x, z;
          int unsigned round, mark;
          int tags[NumLdPorts];
          txn_rsp_t rsp;
          longint unsigned start;
          string what;
          b = other(a);
          round = 24 * phase + 12 * a + offset;
          what = $sformatf("phase %0d thread %0d offset %0d", phase, a, offset);
          stale_round_start(a, 470000, 100, round, x, z, mark);
          start = cycle;
          fork
            tend_with_next(a, rsp, mark);
            begin
              `T.cycles(offset);
              for (int p = 0; p < NumLdPorts; p++)
                if (phase == 0 || (phase == 1 && p == 0)) tags[p] = ld(b, p, addr_of(x), KIND_PLAIN, 1);
                else tags[p] = ld(a, p, addr_of(x), KIND_SUSP, 1);
            end
          join
          for (int p = 0; p < NumLdPorts; p++) begin
            for (int c = 0; c < 2000 && tags[p] >= 0 && !`CORE.result_ready(tags[p]); c++) @(posedge clk_i);
            check(tags[p] >= 0 && `CORE.result_ready(tags[p]), $sformatf("%s: the load of port %0d got no final answer",
                                                                          what, p));
          end
          if (rsp.kind == TRSP_ABORT) aborted++;
          if (two_counted(start) != 0) begin
            paired++;
            note($sformatf("%s: two dropped requests counted in one cycle", what));
          end
          stale_round_end(a, rsp, z, what);
          stale_check(what);
        end
      note($sformatf("phase %0d: %0d rounds counted two dropped requests in one cycle, %0d aborted A", phase, paired,
                     aborted));
      check(paired != 0, $sformatf("phase %0d: no round counted two dropped requests in one cycle", phase));
    end
    note($sformatf("the model counted %0d stale requests", stale_total));
  endtask

endmodule
