`include "tn_tb_test.svh"

module tn_tb_rsx_tests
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
`define TXN tn_tb_top.u_txn_tests
`define SMT tn_tb_top.u_smt_tests

  localparam logic [ApbAddrW-1:0] RegCtrl = 12'h000;
  localparam logic [ApbAddrW-1:0] RegPfCtrl = 12'h004;
  localparam logic [ApbAddrW-1:0] RegTxnStatus = 12'h010;
  localparam logic [ApbAddrW-1:0] RegErrLog = 12'h020;
  localparam logic [ApbAddrW-1:0] RegErrAddrLo = 12'h024;
  localparam logic [ApbAddrW-1:0] RegErrAddrHi = 12'h028;
  localparam logic [ApbAddrW-1:0] RegErrCount = 12'h02C;
  localparam logic [ApbAddrW-1:0] RegTxnStatus1 = 12'h040;
  localparam logic [ApbAddrW-1:0] RegSmtCntBase = 12'h300;
  localparam logic [31:0] CtrlRsExt = 32'h0000_0003;  // SCRUB_EN and RS_EXT
  localparam logic [31:0] CtrlPlain = 32'h0000_0001;
  localparam logic [31:0] PfOff = 32'h0008_0420;
  localparam int unsigned WaitLimit = 4000;
  localparam int unsigned NoticeEntries = 8;
  localparam int unsigned SettleWait = tn_ref_model::RsUnseenLimit + 64;  // cycles for the model's readings to agree

  // Cases each test must reach, also read by the cover points
  typedef enum int unsigned {
    CASE_RX1_CLEAN,
    CASE_RX1_DIRTY,
    CASE_RX2,
    CASE_RX3,
    CASE_RX4,
    CASE_RX5,
    CASE_INV_BEFORE,
    CASE_INV_NEAR,
    CASE_INV_AFTER,
    CASE_INV_ACKED,
    CASE_OLD_MARK_CLEAR,
    CASE_SIG_NEW_TXN,
    CASE_L2_EVICT,
    CASE_SIBLING_INSTALL,
    CASE_RS_EXT_SET_LATE,
    CASE_RS_EXT_CLEAR_LATE,
    CASE_DECISION_INV,
    CASE_DECISION_SHARED,
    CASE_SUSPENDED,
    CASE_NOTICES_FULL,
    CASE_RESET,
    CASE_BAD_SNOOP,
    CASE_BAD_ANSWER,
    CASE_SPLIT,
    CASE_UNSOLICITED_ACK,
    CASE_LARGE,
    CASE_RANDOM,
    CASE_SPURIOUS,
    CASE_CLEAR_CREDIT,
    CASE_PULSE_SNOOP,
    CASE_PULSE_ANSWER,
    CASE_COUNT
  } case_e;

  logic [CASE_COUNT-1:0] reached = '0;

  // The end of every test checks the counters, and the error log where the model lists every
  // error the test can cause. It does not list the poisoned fills and bad sequences of the
  // released program, nor the TENDs of rsx_decision_snoop that meet the abort of a mark hit.
  `TN_TEST("rsx_rx1_snp_shared", begin test_rx1(); check_counts(1); end)
  `TN_TEST("rsx_rx2_two_readers", begin test_rx2(); check_counts(1); end)
  `TN_TEST("rsx_rx3_clear_overlap", begin test_rx3(); check_counts(1); end)
  `TN_TEST("rsx_clear_credit", begin test_clear_credit(); check_counts(1); end)
  `TN_TEST("rsx_rx4_idle_mark", begin test_rx4(); check_counts(1); end)
  `TN_TEST("rsx_rx5_clear_ack_bad_op", begin test_rx5(); check_counts(1); end)
  `TN_TEST("rsx_snp_inv_eviction", begin test_snp_inv_eviction(); check_counts(1); end)
  `TN_TEST("rsx_commit_old_marks", begin test_commit_old_marks(); check_counts(1); end)
  `TN_TEST("rsx_l2_evict", begin test_l2_evict(); check_counts(1); end)
  `TN_TEST("rsx_sibling_store", begin test_sibling_store(); check_counts(1); end)
  `TN_TEST("rsx_ctrl_mid_txn", begin test_ctrl_mid_txn(); check_counts(1); end)
  `TN_TEST("rsx_decision_snoop", begin test_decision_snoop(); check_counts(0); end)
  `TN_TEST("rsx_suspend", begin test_suspend(); check_counts(1); end)
  `TN_TEST("rsx_notices_full", begin test_notices_full(); check_counts(1); end)
  `TN_TEST("rsx_reset", begin test_reset(); check_counts(1); end)
  `TN_TEST("rsx_reset_swapped", begin test_reset_swapped(); check_counts(1); end)
  `TN_TEST("rsx_reset_clear_wait", begin test_reset_clear_wait(); check_counts(1); end)
  `TN_TEST("rsx_clear_both", begin test_clear_both(); check_counts(1); end)
  `TN_TEST("rsx_clear_ack_in_txn", begin test_clear_ack_in_txn(); check_counts(1); end)
  `TN_TEST("rsx_marked_notice_both", begin test_marked_notice_both(); check_counts(1); end)
  `TN_TEST("rsx_bad_input", begin test_bad_input(); check_counts(1); end)
  `TN_TEST("rsx_bad_mark_pulse", begin test_bad_mark_pulse(); check_counts(1); end)
  `TN_TEST("rsx_large_read_set", begin test_large_read_set(); check_counts(1); end)
  `TN_TEST("rsx_random", begin test_random(); check_counts(0); end)
  `TN_TEST("spurious_abort_rsx", begin test_spurious(0); check_counts(1); end)
  `TN_TEST("smt_spurious_abort_rsx", begin test_spurious(1); check_counts(1); end)

  // ===========================================================================
  // PORT RECORD
  // ===========================================================================
  typedef struct {
    longint unsigned   at;
    line_addr_t        line;
    thread_mask_t      marks;
    logic [FabIdW-1:0] id;  // notice id, or the WriteBack's id
    bit                keep;
  } marked_t;

  typedef struct {
    longint unsigned at;
    fab_snp_t        snp;
  } snoop_in_t;

  typedef struct {
    longint unsigned   at;
    logic [SnpIdW-1:0] id;
    bit                shared;
  } snoop_out_t;

  typedef struct {
    longint unsigned at;
    fab_srsp_t       ack;
  } fill_ack_t;

  typedef struct {
    longint unsigned at;
    fab_rdat_t       beat;
  } beat_in_t;

  marked_t         marked_notices[$];
  marked_t         marked_writebacks[$];
  fill_ack_t       fill_acks[$];
  snoop_in_t       snoops_in[$];
  snoop_out_t      snoops_out[$];
  beat_in_t        beats_in[$];
  longint unsigned clear_at[$];
  thread_mask_t    clear_masks[$];
  longint unsigned clear_ack_at[$];
  longint unsigned notice_ack_at[int unsigned];  // by notice id, the last acknowledgement
  longint unsigned write_ack_at[int unsigned];  // by WriteBack id, the last acknowledgement
  longint unsigned last_beat_at[line_addr_t];  // second RDAT beat of each read answer
  logic [PaW-1:0]  read_addr[int unsigned];  // line of each read id in flight
  int unsigned     fills_seen;

  always @(posedge clk_i) begin
    if (tn_tb_top.rst_n) begin
      if (tn_tb_top.req_valid) begin
        fab_req_t r;
        r = tn_tb_top.req;
        if (r.op == REQ_READ_SET_CLEAR) begin
          clear_at.push_back(cycle);
          clear_masks.push_back(r.marks);
        end else if (r.op == REQ_WRITE_BACK && r.marks != '0)
          marked_writebacks.push_back('{cycle, line_of(r.addr), r.marks, r.id, r.keep_sharer});
        if (r.op inside {REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_UPGRADE}) read_addr[int'(r.id)] = r.addr;
      end
      if (tn_tb_top.srsp_valid) begin
        fab_srsp_t s;
        s = tn_tb_top.srsp;
        if (s.op == SRSP_FILL_ACK) begin
          fill_acks.push_back('{cycle, s});
          if (s.victim_valid && s.victim_marks != '0)
            marked_notices.push_back('{cycle, s.victim, s.victim_marks, FabIdW'(s.notice_id), 1'b0});
        end else snoops_out.push_back('{cycle, s.snp_id, s.shared});
      end
      if (tn_tb_top.snp_valid) snoops_in.push_back('{cycle, tn_tb_top.snp});
      if (tn_tb_top.rsp_valid) begin
        case (tn_tb_top.rsp.op)
          RSP_CLEAR_ACK: clear_ack_at.push_back(cycle);
          RSP_NOTICE_ACK: notice_ack_at[int'(tn_tb_top.rsp.id)] = cycle;
          RSP_WRITE_ACK: write_ack_at[int'(tn_tb_top.rsp.id)] = cycle;
          default: ;
        endcase
      end
      if (tn_tb_top.rdat_valid) beats_in.push_back('{cycle, tn_tb_top.rdat});
      if (tn_tb_top.rdat_valid && tn_tb_top.rdat.beat && read_addr.exists(int'(tn_tb_top.rdat.id))) begin
        last_beat_at[line_of(read_addr[int'(tn_tb_top.rdat.id)])] = cycle;
        fills_seen++;
      end
    end
  end

  function automatic int find_marked(ref marked_t q[$], input line_addr_t line, input longint unsigned from);
    for (int i = q.size() - 1; i >= 0; i--) if (q[i].line == line && q[i].at >= from) return i;
    return -1;
  endfunction

  // The entry of a marked message has been freed by its acknowledgement
  function automatic bit entry_acked(marked_t m, bit writeback);
    if (writeback) return write_ack_at.exists(int'(m.id)) && write_ack_at[int'(m.id)] > m.at;
    return notice_ack_at.exists(int'(m.id)) && notice_ack_at[int'(m.id)] > m.at;
  endfunction

  function automatic int snoop_of(line_addr_t line, longint unsigned from);
    foreach (snoops_in[i]) if (snoops_in[i].snp.line == line && snoops_in[i].at >= from) return i;
    return -1;
  endfunction

  function automatic int answer_of(int snoop);
    if (snoop < 0) return -1;
    foreach (snoops_out[i])
      if (snoops_out[i].id == snoops_in[snoop].snp.id && snoops_out[i].at > snoops_in[snoop].at) return i;
    return -1;
  endfunction

  // ===========================================================================
  // HELPERS
  // ===========================================================================
  function automatic void reach(case_e c, bit ok, string what);
    check(ok, $sformatf("%s: case not reached", what));
    if (ok) reached[c] = 1'b1;
  endfunction

  task automatic rs_ext(input bit on);
    `T.reg_write(RegCtrl, on ? CtrlRsExt : CtrlPlain);
  endtask

  task automatic rs_register(input thread_t t, output rs_state_e state);
    logic [31:0] value;
    `T.reg_read(t == 0 ? RegTxnStatus : RegTxnStatus1, value);
    state = rs_state_e'(value[13:12]);
  endtask

  // The state the test expects from the rules, against the register and the reference model
  task automatic expect_rs(input thread_t t, input rs_state_e want, input string what);
    rs_state_e seen;
    rs_state_e model;
    `T.cycles(2);
    rs_register(t, seen);
    model = tn_ref_model::rs_state(t);
    check(seen == want, $sformatf("%s: RS_STATE of thread %0d reads %s, expected %s", what, t, seen.name(),
                                  want.name()));
    check(tn_ref_model::rs_state_possible(t, want), $sformatf("%s: the model holds thread %0d in %s, expected %s",
                                                              what, t, model.name(), want.name()));
  endtask

  task automatic wait_rs(input thread_t t, input rs_state_e want, input string what,
                         input int unsigned timeout = WaitLimit);
    rs_state_e seen;
    longint unsigned start;
    start = cycle;
    rs_register(t, seen);
    while (seen != want && cycle - start < timeout) begin
      `T.cycles(4);
      rs_register(t, seen);
    end
    check(seen == want, $sformatf("%s: RS_STATE of thread %0d still %s after %0d cycles, expected %s", what, t,
                                  seen.name(), timeout, want.name()));
  endtask

  task automatic counter(input event_e ev, output logic [31:0] value);
    `T.counter(ev, value);
  endtask

  task automatic mark_aborts(input thread_t t, output logic [31:0] value);
    `SMT.smt_counter(t == 0 ? SEV_T0_ABT_MARK : SEV_T1_ABT_MARK, value);
  endtask

  task automatic tbegin(input thread_t t);
    `SMT.tbegin(t);
  endtask

  task automatic tabort(input thread_t t);
    `SMT.tabort(t);
    for (int c = 0; c < 2000 && tn_ref_model::thread_aborting(t); c++) @(posedge clk_i);
  endtask

  task automatic wait_abort(input thread_t t, input int unsigned mark, input cause_e cause, input string what);
    `SMT.wait_abort(t, mark, cause, what);
    for (int c = 0; c < 2000 && tn_ref_model::thread_aborting(t); c++) @(posedge clk_i);
  endtask

  function automatic int unsigned log_mark(thread_t t);
    return `SMT.log_size(t);
  endfunction

  function automatic int ld(input thread_t t, input int unsigned port, input logic [PaW-1:0] addr, input bit txn = 0,
                            input bit susp = 0);
    return `CORE.load(port, addr, SIZE_8, txn, 0, 0, '0, -1, susp, 0, t);
  endfunction

  // One 8-byte load, sent again until the core takes it, then its final answer, which must be a HIT
  task automatic load_hit(input thread_t t, input line_addr_t line, input bit txn, input string what,
                          input bit susp = 0);
    int tag;
    longint unsigned start;
    start = cycle;
    tag = -1;
    while (tag < 0 && cycle - start < WaitLimit) begin
      tag = ld(t, t, addr_of(line) + 8, txn, susp);
      if (tag < 0) @(posedge clk_i);
    end
    while (tag >= 0 && !`CORE.result_ready(tag) && cycle - start < WaitLimit) @(posedge clk_i);
    check(tag >= 0 && `CORE.result_ready(tag) && `CORE.result_kind[tag] == LD_HIT,
          $sformatf("%s: load of %h by thread %0d (txn %0b susp %0b) did not end as a HIT", what, line, t, txn, susp));
  endtask

  task automatic load_txn(input thread_t t, input line_addr_t line, input string what);
    load_hit(t, line, 1, what);
  endtask

  task automatic load_plain(input thread_t t, input line_addr_t line, input string what);
    load_hit(t, line, 0, what);
  endtask

  // Reads are granted E, and a peer's read snoops an S copy too, so that the snoops the tests
  // aim at a line are sent whatever state it was granted
  task automatic setup();
    `T.expect_clean_log = 0;
    `T.reg_write(RegPfCtrl, PfOff);
    `L2.grant_shared_pct = 0;
    `L2.snoop_s_pct = 100;
    rs_ext(1);
  endtask

  // A set that holds x with R of thread t and seven lines W of t. The next install into the set
  // therefore evicts x, the only read-set way. The caller has begun the transaction, and has made
  // x M before it when the eviction must be a WriteBack.
  task automatic prepare_set(input thread_t t, input int unsigned base, input int unsigned set,
                             output line_addr_t x, output line_addr_t next);
    x = make_line(base, set);
    next = make_line(base + 8, set);
    `SMT.make_r(t, x);
    for (int i = 1; i < NumWays; i++) `SMT.make_w(t, make_line(base + i, set));
  endtask

  // The transactional load of next evicts x; returns the index of its marked message
  task automatic evict_marked(input thread_t t, input line_addr_t x, input line_addr_t next, input bit dirty,
                              input string what, output int index);
    longint unsigned start;
    start = cycle;
    load_txn(t, next, what);
    index = -1;
    while (index < 0 && cycle - start < WaitLimit) begin
      @(posedge clk_i);
      index = dirty ? find_marked(marked_writebacks, x, start) : find_marked(marked_notices, x, start);
    end
    if (!holds(index >= 0, $sformatf("%s: no marked %s of %h", what, dirty ? "WriteBack" : "notice", x))) return;
    if (dirty) begin
      check(marked_writebacks[index].marks == thread_mask_t'(1 << t),
            $sformatf("%s: WriteBack of %h carries marks %b", what, x, marked_writebacks[index].marks));
      check(marked_writebacks[index].keep, $sformatf("%s: marked WriteBack of %h without keep-sharer", what, x));
    end else
      check(marked_notices[index].marks == thread_mask_t'(1 << t),
            $sformatf("%s: notice of %h carries marks %b", what, x, marked_notices[index].marks));
  endtask

  task automatic wait_entry_acked(input int index, input bit dirty, input string what);
    longint unsigned start;
    start = cycle;
    if (index < 0) return;
    while (!entry_acked(dirty ? marked_writebacks[index] : marked_notices[index], dirty) &&
           cycle - start < WaitLimit)
      @(posedge clk_i);
    check(entry_acked(dirty ? marked_writebacks[index] : marked_notices[index], dirty),
          $sformatf("%s: the marked entry was never acknowledged", what));
  endtask

  function automatic bit holds(bit ok, string reason);
    check(ok, reason);
    return ok;
  endfunction

  task automatic peer_write(input line_addr_t line, output int unsigned tag, input int unsigned delay = 0);
    tag = `L2.submit(OP_PEER_WRITE, 1, line, '1, rand_line());
    if (delay != 0) `L2.ops[`L2.ops.size() - 1].ready = cycle + delay;
  endtask

  task automatic op_wait(input int unsigned tag, input string what);
    longint unsigned start;
    start = cycle;
    while (!`L2.op_done(tag) && cycle - start < WaitLimit) @(posedge clk_i);
    check(`L2.op_done(tag), $sformatf("%s: the L2 operation did not finish", what));
  endtask

  task automatic quiet();
    `SMT.quiet();
  endtask

  // ===========================================================================
  // COUNTERS AND ERROR LOG AGAINST THE MODEL
  // ===========================================================================
  // The error log against the model's errors since the last clear: whether one is logged, the
  // logged cause, unit, thread and address, and ERR_COUNT
  task automatic compare_log(input string what);
    logic [31:0] log, lo, hi, count;
    logic [PaW-1:0] addr;
    int unsigned n;
    tn_ref_model::rsx_error_t first[$];
    string why, want;
    bit match;
    if (`CORE.retire_races != 0) begin
      note($sformatf("%s: error log not compared, %0d loads were noticed in their retire cycle, which may log ERR_TXN_NOTICED",
                     what, `CORE.retire_races));
      return;
    end
    for (int c = 0; c < SettleWait && tn_ref_model::rsx_undecided() != 0; c++) @(posedge clk_i);
    `T.cycles(4);
    if (!holds(tn_ref_model::rsx_log_expected(n, first, why), $sformatf("%s: the error log cannot be judged: %s", what,
                                                                         why)))
      return;
    `T.reg_read(RegErrLog, log);
    `T.reg_read(RegErrAddrLo, lo);
    `T.reg_read(RegErrAddrHi, hi);
    `T.reg_read(RegErrCount, count);
    addr = {hi[15:0], lo};
    check(count == n, $sformatf("%s: ERR_COUNT reads %0d, the model expects %0d errors", what, count, n));
    check(log[0] == (n != 0), $sformatf("%s: ERR_LOG reads %h, the model expects %0d errors", what, log, n));
    if (n == 0 || !log[0]) return;
    match = 0;
    want = "";
    foreach (first[i]) begin
      if (log[12:8] == 5'(first[i].err) && log[18:16] == 3'(tn_ref_model::rsx_err_source(first[i].err)) && !log[24] &&
          addr == first[i].addr)
        match = 1;
      want = {want, i == 0 ? "" : " or ", $sformatf("%s from unit %0d at %h", first[i].err.name(),
                                                     tn_ref_model::rsx_err_source(first[i].err), first[i].addr)};
    end
    check(match, $sformatf("%s: ERR_LOG reads %h with address %h, the model expects %s, thread 0", what, log, addr,
                           want));
  endtask

  // The cause the test expects is logged and agrees with the model, then the log is cleared
  task automatic expect_logged(input err_e cause, input logic [31:0] prior, input string what);
    compare_log(what);
    `T.expect_logged(cause, EV_BAD_FABRIC, prior);
  endtask

  // Every counter of the read-set extension against the model, once the block is quiet and every
  // thread's reading is settled
  task automatic check_counts(input bit with_log);
    event_e evs[$] = '{EV_RSX_MARKED_NOTICE, EV_RSX_MARKED_WB, EV_RSX_CLEAR, EV_RSX_OLD_MARK, EV_RSX_MARK_INSTALL,
                       EV_RSX_SIG_TRACK, EV_BAD_FABRIC};
    logic [31:0] value, track, inserts;
    longint unsigned low, high;
    string why;
    quiet();
    for (int c = 0; c < SettleWait && !tn_ref_model::rsx_settled(); c++) @(posedge clk_i);
    `T.cycles(4);
    if (!tn_ref_model::rsx_settled())
      note($sformatf("counters: the model still holds %0d and %0d readings and %0d checks wait for a verdict",
                     tn_ref_model::rs_read[0].size(), tn_ref_model::rs_read[1].size(), tn_ref_model::rsx_undecided()));
    if (tn_ref_model::rsx_checks_lost != 0)
      note($sformatf("counters: %0d mark checks lost their verdict when two readings merged", tn_ref_model::rsx_checks_lost));
    foreach (evs[i]) begin
      counter(evs[i], value);
      tn_ref_model::rsx_counter_bounds(evs[i], low, high);
      note($sformatf("counters: %s reads %0d, model %0d to %0d", evs[i].name(), value, low, high));
      check(tn_ref_model::rsx_counter_ok(evs[i], value, why), $sformatf("counters: %s", why));
      if (evs[i] == EV_RSX_SIG_TRACK) track = value;
    end
    for (int t = 0; t < NumThreads; t++) begin
      smt_event_e ev;
      ev = t == 0 ? SEV_T0_ABT_MARK : SEV_T1_ABT_MARK;
      mark_aborts(thread_t'(t), value);
      tn_ref_model::rsx_smt_counter_bounds(ev, low, high);
      note($sformatf("counters: %s reads %0d, model %0d to %0d", ev.name(), value, low, high));
      check(tn_ref_model::rsx_smt_counter_ok(ev, value, why), $sformatf("counters: %s", why));
    end

    // Every insert of a thread in TRACK is also an insert
    counter(EV_SIG_INSERT, inserts);
    check(track <= inserts, $sformatf("counters: EV_RSX_SIG_TRACK reads %0d, above EV_SIG_INSERT %0d", track, inserts));
    if (with_log) compare_log("end of test");
  endtask

  // ===========================================================================
  // RX-1: SNPSHARED BEFORE THE L2 APPLIES A MARKED ENTRY
  // ===========================================================================
  // The L2 holds the marked notice (or WriteBack) of x unapplied while a peer reads x, so the
  // SnpShared carries no mark and x is absent. The live entry still holds the mark, so the answer
  // is shared, the peer gets S, and its later write reaches this L1 and aborts the reader.
  task automatic test_rx1();
    setup();
    for (int dirty = 0; dirty < 2; dirty++) begin
      line_addr_t x, next;
      int index;
      int unsigned mark, tag;
      int snoop, answer;
      longint unsigned from;
      string what;
      what = dirty ? "RX-1 dirty victim" : "RX-1 clean victim";
      if (dirty) `SMT.own_line(make_line(400000 + 100 * dirty, 10 + dirty));
      mark = log_mark(0);
      tbegin(0);
      expect_rs(0, RS_TRACK, what);
      prepare_set(0, 400000 + 100 * dirty, 10 + dirty, x, next);
      `L2.hold_marked_apply = 1;
      evict_marked(0, x, next, dirty, what, index);
      from = cycle;
      tag = `L2.submit(OP_PEER_READ, 1, x, '0, '0);
      for (int c = 0; c < WaitLimit && answer_of(snoop_of(x, from)) < 0; c++) @(posedge clk_i);
      snoop = snoop_of(x, from);
      answer = answer_of(snoop);
      if (holds(answer >= 0, $sformatf("%s: no SnpShared of %h reached this L1", what, x))) begin
        check(snoops_in[snoop].snp.op == SNP_SHARED, $sformatf("%s: the peer read sent %s", what,
                                                               snoops_in[snoop].snp.op.name()));
        check(snoops_out[answer].shared, $sformatf("%s: SnpShared of the evicted line answered invalid", what));
        reach(dirty ? CASE_RX1_DIRTY : CASE_RX1_CLEAN,
              snoops_in[snoop].snp.marks == '0 && index >= 0 &&
              !entry_acked(dirty ? marked_writebacks[index] : marked_notices[index], dirty), what);
      end
      `SMT.no_abort(0, mark, what);
      `L2.hold_marked_apply = 0;
      op_wait(tag, what);
      check(`L2.peer_state(1, x) == MESI_S, $sformatf("%s: the peer holds %h in %s, expected S", what, x,
                                                      mesi_name(`L2.peer_state(1, x))));
      wait_entry_acked(index, dirty, what);
      check(`L2.marks_of(x) == 2'b01, $sformatf("%s: the L2 holds marks %b of %h", what, `L2.marks_of(x), x));
      peer_write(x, tag);
      wait_abort(0, mark, CAUSE_CONFLICT, what);
      wait_rs(0, RS_IDLE, what);
      check(clear_masks.size() == dirty + 1 && clear_masks[dirty] == 2'b01,
            $sformatf("%s: %0d clears sent, the last with mask %b", what, clear_masks.size(),
                      clear_masks.size() ? clear_masks[clear_masks.size()-1] : 2'b00));
      quiet();
    end
  endtask

  // ===========================================================================
  // RX-2: A LINE READ BY TWO THREADS, ONE TRACKING
  // ===========================================================================
  // Thread 1 begins with RS_EXT clear and stays IDLE, thread 0 tracks. x is R of both, so its
  // eviction is not marked: no notice, this L1 stays listed, and x enters both signatures. A
  // peer's write then aborts both threads on their signatures.
  task automatic test_rx2();
    line_addr_t x, next;
    logic [31:0] sig_before, sig_after, track_before, track_after, marked_before, marked_after;
    int unsigned mark0, mark1, tag;
    longint unsigned from;
    setup();
    rs_ext(0);
    mark1 = log_mark(1);
    tbegin(1);
    rs_ext(1);
    mark0 = log_mark(0);
    tbegin(0);
    expect_rs(0, RS_TRACK, "RX-2");
    expect_rs(1, RS_IDLE, "RX-2");
    x = make_line(410000, 20);
    next = make_line(410008, 20);
    `SMT.make_r(1, x);
    `SMT.make_r(0, x);
    for (int i = 1; i < NumWays; i++) `SMT.make_w(0, make_line(410000 + i, 20));
    counter(EV_SIG_INSERT, sig_before);
    counter(EV_RSX_SIG_TRACK, track_before);
    counter(EV_RSX_MARKED_NOTICE, marked_before);
    from = cycle;
    load_txn(0, next, "RX-2");
    `T.cycles(20);
    counter(EV_SIG_INSERT, sig_after);
    counter(EV_RSX_SIG_TRACK, track_after);
    counter(EV_RSX_MARKED_NOTICE, marked_after);
    foreach (fill_acks[i])
      if (fill_acks[i].at >= from && fill_acks[i].ack.line == next)
        check(!fill_acks[i].ack.victim_valid, $sformatf("RX-2: fill of %h sent a notice of %h", next,
                                                         fill_acks[i].ack.victim));
    check(sig_after - sig_before == 2, $sformatf("RX-2: EV_SIG_INSERT moved by %0d, expected 2", sig_after - sig_before));
    check(track_after - track_before == 1, $sformatf("RX-2: EV_RSX_SIG_TRACK moved by %0d, expected 1",
                                                      track_after - track_before));
    check(marked_after == marked_before, "RX-2: a marked notice was sent");
    check(`L2.dut_listed(x), $sformatf("RX-2: this L1 is no longer listed for %h", x));
    check(`L2.marks_of(x) == '0, $sformatf("RX-2: the L2 holds marks %b of %h", `L2.marks_of(x), x));
    peer_write(x, tag);
    wait_abort(0, mark0, CAUSE_SIGNATURE, "RX-2");
    wait_abort(1, mark1, CAUSE_SIGNATURE, "RX-2");
    reach(CASE_RX2, sig_after - sig_before == 2 && `SMT.first_abort_since(0, mark0) == CAUSE_SIGNATURE &&
          `SMT.first_abort_since(1, mark1) == CAUSE_SIGNATURE, "RX-2");
    wait_rs(0, RS_IDLE, "RX-2");
    check(clear_masks.size() == 0, $sformatf("RX-2: %0d clears sent with no marked entry", clear_masks.size()));
    quiet();
  endtask

  // ===========================================================================
  // RX-3: TWO THREADS' CLEARS
  // ===========================================================================
  // Thread 1's clear is held in flight while thread 0 aborts with its marked notice still
  // unacknowledged. The first acknowledgement moves thread 1 only, and thread 0 sends its own
  // clear afterwards.
  task automatic test_rx3();
    line_addr_t x0, next0, x1, next1;
    int index0, index1;
    int unsigned clears_before;
    setup();

    // Thread 1's clear in flight
    `L2.hold_clear_acks = 1;
    tbegin(1);
    prepare_set(1, 420000, 30, x1, next1);
    evict_marked(1, x1, next1, 0, "RX-3 thread 1", index1);
    wait_entry_acked(index1, 0, "RX-3 thread 1");
    tabort(1);
    wait_rs(1, RS_CLEAR_SENT, "RX-3 thread 1 clear");
    check(clear_masks.size() == 1 && clear_masks[0] == 2'b10,
          $sformatf("RX-3: first clear mask %b, expected thread 1 only", clear_masks.size() ? clear_masks[0] : 2'b00));

    // Thread 0 aborts with its marked notice unacknowledged
    `L2.hold_notice_acks = 1;
    tbegin(0);
    prepare_set(0, 421000, 31, x0, next0);
    evict_marked(0, x0, next0, 0, "RX-3 thread 0", index0);
    tabort(0);
    expect_rs(0, RS_CLEAR_WAIT, "RX-3 thread 0 with its notice unacknowledged");
    expect_rs(1, RS_CLEAR_SENT, "RX-3 thread 1 with its clear held");
    `L2.hold_notice_acks = 0;
    wait_entry_acked(index0, 0, "RX-3 thread 0");
    `T.cycles(30);
    check(clear_masks.size() == 1, "RX-3: a second clear went out while the first was in flight");
    expect_rs(0, RS_CLEAR_WAIT, "RX-3 thread 0 ready behind the clear in flight");

    // One acknowledgement, then hold the next
    clears_before = clear_ack_at.size();
    `L2.hold_clear_acks = 0;
    for (int c = 0; c < WaitLimit && clear_ack_at.size() == clears_before; c++) @(posedge clk_i);
    `L2.hold_clear_acks = 1;
    for (int c = 0; c < WaitLimit && clear_masks.size() < 2; c++) @(posedge clk_i);
    expect_rs(1, RS_IDLE, "RX-3 thread 1 after its acknowledgement");
    expect_rs(0, RS_CLEAR_SENT, "RX-3 thread 0 after thread 1's acknowledgement");
    reach(CASE_RX3, clear_masks.size() == 2 && clear_masks[1] == 2'b01, "RX-3 second clear of thread 0 alone");
    `L2.hold_clear_acks = 0;
    wait_rs(0, RS_IDLE, "RX-3 thread 0 after its acknowledgement");
    quiet();
  endtask

  // The L2 grants no REQ credit back while plain misses take them all, from thread 1 alone or
  // from both threads in turn
  task automatic take_req_credits(input int unsigned base, input bit both_threads, output int unsigned sent);
    int tag;
    thread_t t;
    longint unsigned start;
    `L2.req_stall_pct = 100;
    sent = 0;
    start = cycle;
    while (sent < 2 * NumDemandMshr && cycle - start < WaitLimit) begin
      t = both_threads ? thread_t'(sent % 2) : thread_t'(1);
      tag = ld(t, t, addr_of(make_line(base + sent, 40 + sent % 64)));
      if (tag >= 0) sent++;
      @(posedge clk_i);
    end
    `T.cycles(40);
  endtask

  // ===========================================================================
  // A CLEAR WAITING FOR A REQ CREDIT
  // ===========================================================================
  // Thread 1's misses take every REQ credit while the L2 grants none back, and thread 0 then
  // aborts with its marked notice acknowledged. Thread 0 is ready for its clear but stays in
  // CLEAR_WAIT, with nothing on REQ, until a credit comes back.
  task automatic test_clear_credit();
    line_addr_t x, next;
    int index;
    int unsigned clears_before;
    int unsigned sent;
    setup();
    tbegin(0);
    prepare_set(0, 430000, 33, x, next);
    evict_marked(0, x, next, 0, "clear credit", index);
    wait_entry_acked(index, 0, "clear credit");

    // Plain misses of thread 1 take the REQ credits
    take_req_credits(431000, 0, sent);

    clears_before = clear_masks.size();
    tabort(0);
    `T.cycles(30);
    expect_rs(0, RS_CLEAR_WAIT, "clear credit: ready with no REQ credit");
    check(clear_masks.size() == clears_before, "clear credit: a ReadSetClear went out with no REQ credit");
    reach(CASE_CLEAR_CREDIT, clear_masks.size() == clears_before && sent == 2 * NumDemandMshr,
          "clear waiting for a REQ credit");

    `L2.req_stall_pct = 20;
    wait_rs(0, RS_IDLE, "clear credit: after the credits come back");
    check(clear_masks.size() == clears_before + 1 && clear_masks[clears_before] == 2'b01,
          "clear credit: the clear of thread 0 was not sent once a credit came back");
    quiet();
  endtask

  // ===========================================================================
  // RX-4: A MARK OF AN IDLE THREAD ON AN ANSWER
  // ===========================================================================
  // Thread 0 runs a transaction begun with RS_EXT clear, so it stays IDLE. A plain load of
  // thread 1 brings in y with a mark of thread 0, which is bad input: it is reported and removed,
  // y does not enter thread 0's read set, and a peer's write of y does not abort thread 0.
  task automatic test_rx4();
    line_addr_t y;
    logic [31:0] bad_before, bad_after;
    int unsigned mark, tag;
    txn_rsp_t rsp;
    setup();
    rs_ext(0);
    mark = log_mark(0);
    tbegin(0);
    rs_ext(1);
    expect_rs(0, RS_IDLE, "RX-4");
    y = make_line(430000, 40);
    counter(EV_BAD_FABRIC, bad_before);
    `L2.answer_marks_next = 2'b01;
    load_plain(1, y, "RX-4");
    expect_logged(ERR_FAB_BAD_MARK, bad_before, "RX-4");
    counter(EV_BAD_FABRIC, bad_after);
    check(bad_after - bad_before == 2, $sformatf("RX-4: EV_BAD_FABRIC moved by %0d for one answer, expected 2 (one per beat)",
                                                 bad_after - bad_before));
    check(!tn_ref_model::in_read_set(y, 0), "RX-4: the model put y into thread 0's read set");
    peer_write(y, tag);
    op_wait(tag, "RX-4");
    `T.cycles(20);
    `SMT.no_abort(0, mark, "RX-4");
    reach(CASE_RX4, `SMT.aborts_since(0, mark) == 0 && bad_after != bad_before, "RX-4");
    `SMT.tend_now(0, rsp, mark);
    check(rsp.kind == TRSP_COMMIT, $sformatf("RX-4: TEND answered %s", rsp.kind.name()));
    quiet();
  endtask

  // ===========================================================================
  // RX-5: UNSOLICITED RSP_CLEAR_ACK
  // ===========================================================================
  task automatic test_rx5();
    logic [31:0] prior;
    setup();
    counter(EV_BAD_FABRIC, prior);
    check(!`L2.clear_in_flight(), "RX-5: a clear is in flight before the test");
    `L2.inject_clear_ack();
    expect_logged(ERR_FAB_BAD_OP, prior, "RX-5");
    reach(CASE_RX5, clear_masks.size() == 0 && clear_ack_at.size() == 1, "RX-5");
    expect_rs(0, RS_IDLE, "RX-5");
    expect_rs(1, RS_IDLE, "RX-5");
    `T.after_bad_input();
    `T.check_log_clean();
  endtask

  // ===========================================================================
  // SNPINVALID AROUND A MARKED EVICTION
  // ===========================================================================
  // A peer's write of x lands before the eviction, near it, between the notice and its
  // acknowledgement, and after the acknowledgement. Each aborts thread 0 with cause conflict,
  // through R, the live entry or the L2's marks.
  task automatic test_snp_inv_eviction();
    int unsigned seen[4];
    string names[4] = '{"before", "near", "after", "acked"};
    setup();
    `L2.latency_min = 20;
    `L2.latency_max = 20;
    `L2.send_stall_pct = 0;
    for (int round = 0; round < 20; round++) begin
      line_addr_t x, next;
      int index;
      int unsigned mark, tag, phase;
      int snoop;
      logic [31:0] marks_before, marks_after;
      longint unsigned from;
      phase = round < 2 ? 0 : round < 16 ? 1 : round < 18 ? 2 : 3;
      mark = log_mark(0);
      tbegin(0);
      prepare_set(0, 440000 + 20 * round, round % 64, x, next);
      mark_aborts(0, marks_before);
      from = cycle;
      case (phase)
        0: peer_write(x, tag);
        1: begin
          // Swept across the fill of next, 20 cycles in the L2 model
          peer_write(x, tag, 14 + round);
          void'(ld(0, 0, addr_of(next), 1));
        end
        2: begin
          `L2.hold_notice_acks = 1;
          evict_marked(0, x, next, 0, "SnpInvalid after the eviction", index);
          peer_write(x, tag);
        end
        default: begin
          evict_marked(0, x, next, 0, "SnpInvalid after the acknowledgement", index);
          wait_entry_acked(index, 0, "SnpInvalid after the acknowledgement");
          peer_write(x, tag);
        end
      endcase
      wait_abort(0, mark, CAUSE_CONFLICT, $sformatf("SnpInvalid %s round %0d", names[phase], round));
      `L2.hold_notice_acks = 0;
      op_wait(tag, "SnpInvalid round");
      snoop = snoop_of(x, from);
      index = find_marked(marked_notices, x, from);
      if (snoop >= 0) begin
        int unsigned kind;
        longint unsigned at;
        at = snoops_in[snoop].at;
        // The ports do not show the install, so near means after the fill's last beat and no later
        // than the fill acknowledgement that carries the notice
        if (index < 0 || !last_beat_at.exists(next) || at <= last_beat_at[next]) kind = 0;
        else if (at <= marked_notices[index].at) kind = 1;
        else if (!entry_acked(marked_notices[index], 0) || at <= notice_ack_at[int'(marked_notices[index].id)])
          kind = 2;
        else kind = 3;
        if (kind == 3)
          check(snoops_in[snoop].snp.marks == 2'b01,
                $sformatf("SnpInvalid after the acknowledgement carries marks %b", snoops_in[snoop].snp.marks));
        seen[kind]++;
        mark_aborts(0, marks_after);
        if (kind >= 2)
          check(marks_after == marks_before + 1, $sformatf("SnpInvalid %s: SEV_T0_ABT_MARK moved by %0d, expected 1",
                                                            names[kind], marks_after - marks_before));
      end
      quiet();
      wait_rs(0, RS_IDLE, "SnpInvalid round");
    end
    note($sformatf("SnpInvalid of the evicted line: %0d before, %0d near, %0d after the notice, %0d after its acknowledgement",
                   seen[0], seen[1], seen[2], seen[3]));
    reach(CASE_INV_BEFORE, seen[0] != 0, "SnpInvalid before the eviction");
    reach(CASE_INV_NEAR, seen[1] != 0, "SnpInvalid between the install and the notice");
    reach(CASE_INV_AFTER, seen[2] != 0, "SnpInvalid before the notice acknowledgement");
    reach(CASE_INV_ACKED, seen[3] != 0, "SnpInvalid after the notice acknowledgement");
  endtask

  // ===========================================================================
  // COMMIT, THEN TBEGIN DURING THE CLEAR
  // ===========================================================================
  // Thread 0 commits with a marked notice and begins again at once, while its clear is held in
  // flight. A snoop that still carries the old mark is ignored and counted. The new transaction
  // is not tracked, so its read-set victim enters the signature, and a peer's write of that line
  // still aborts it.
  task automatic test_commit_old_marks();
    line_addr_t x, next, y, next_y;
    int index;
    int unsigned mark, tag;
    logic [31:0] old_before, old_after, sig_before, sig_after;
    txn_rsp_t rsp;
    setup();
    `L2.hold_clear_acks = 1;
    mark = log_mark(0);
    tbegin(0);
    prepare_set(0, 450000, 50, x, next);
    evict_marked(0, x, next, 0, "old marks", index);
    wait_entry_acked(index, 0, "old marks");
    `SMT.tend(0, rsp, mark);
    check(rsp.kind == TRSP_COMMIT, $sformatf("old marks: TEND answered %s", rsp.kind.name()));
    mark = log_mark(0);
    tbegin(0);
    wait_rs(0, RS_CLEAR_SENT, "old marks, new transaction");

    // A snoop with the old mark. The L2 may already have removed it, so the model is told to snoop
    // this L1 and to send the mark.
    counter(EV_RSX_OLD_MARK, old_before);
    `L2.snoop_unlisted = 1;
    `L2.snoop_marks_next = 2'b01;
    peer_write(x, tag);
    op_wait(tag, "old marks");
    `L2.snoop_unlisted = 0;
    `T.cycles(10);
    counter(EV_RSX_OLD_MARK, old_after);
    `SMT.no_abort(0, mark, "old mark during the clear");
    reach(CASE_OLD_MARK_CLEAR, old_after == old_before + 1, "old mark during the clear");

    // The new transaction's victim goes into its signature
    y = make_line(451000, 51);
    for (int i = 1; i < NumWays; i++) `SMT.make_w(0, make_line(451000 + i, 51));
    `SMT.make_r(0, y);
    next_y = make_line(451008, 51);
    counter(EV_SIG_INSERT, sig_before);
    load_txn(0, next_y, "old marks, new victim");
    `T.cycles(10);
    counter(EV_SIG_INSERT, sig_after);
    check(sig_after == sig_before + 1, $sformatf("old marks: EV_SIG_INSERT moved by %0d, expected 1",
                                                 sig_after - sig_before));
    peer_write(y, tag);
    wait_abort(0, mark, CAUSE_SIGNATURE, "signature hit during the clear");
    reach(CASE_SIG_NEW_TXN, sig_after == sig_before + 1 && `SMT.first_abort_since(0, mark) == CAUSE_SIGNATURE,
          "signature hit of the new transaction");
    `L2.hold_clear_acks = 0;
    wait_rs(0, RS_IDLE, "old marks, end");
    quiet();
  endtask

  // ===========================================================================
  // L2 EVICTION OF A MARKED LINE
  // ===========================================================================
  task automatic test_l2_evict();
    line_addr_t x, next;
    int index;
    int unsigned mark, tag;
    logic [31:0] marks_before, marks_after;
    longint unsigned from;
    int snoop;
    setup();
    mark = log_mark(0);
    tbegin(0);
    prepare_set(0, 460000, 60, x, next);
    evict_marked(0, x, next, 0, "L2 eviction", index);
    wait_entry_acked(index, 0, "L2 eviction");
    mark_aborts(0, marks_before);
    from = cycle;
    tag = `L2.submit(OP_EVICT, 0, x, '0, '0);
    wait_abort(0, mark, CAUSE_CAPACITY, "L2 eviction of a marked line");
    op_wait(tag, "L2 eviction");
    mark_aborts(0, marks_after);
    snoop = snoop_of(x, from);
    check(marks_after == marks_before + 1, "L2 eviction: SEV_T0_ABT_MARK did not count the abort");
    reach(CASE_L2_EVICT, snoop >= 0 && snoops_in[snoop].snp.evict && snoops_in[snoop].snp.marks == 2'b01 &&
          `SMT.first_abort_since(0, mark) == CAUSE_CAPACITY, "L2 eviction of a marked line");
    check(`L2.marks_of(x) == '0, "L2 eviction: the marks stay at the L2");
    wait_rs(0, RS_IDLE, "L2 eviction");
    quiet();
  endtask

  // ===========================================================================
  // THE OTHER THREAD'S STORE TO A MARKED LINE
  // ===========================================================================
  // Thread 1 stores to x after thread 0 evicted it with a mark. The ReadUnique answer carries the
  // mark, the install sets R of thread 0, and the drain of thread 1's store aborts thread 0.
  task automatic test_sibling_store();
    line_addr_t x, next;
    int index;
    int unsigned mark;
    logic [31:0] install_before, install_after, sibling_before, sibling_after;
    setup();
    mark = log_mark(0);
    tbegin(0);
    prepare_set(0, 470000, 70, x, next);
    evict_marked(0, x, next, 0, "sibling store", index);
    wait_entry_acked(index, 0, "sibling store");
    counter(EV_RSX_MARK_INSTALL, install_before);
    `SMT.smt_counter(SEV_T0_ABT_SIBLING, sibling_before);
    `SMT.st(1, addr_of(x) + 24);
    wait_abort(0, mark, CAUSE_CONFLICT, "sibling store");
    `SMT.fence(1, "sibling store");
    counter(EV_RSX_MARK_INSTALL, install_after);
    `SMT.smt_counter(SEV_T0_ABT_SIBLING, sibling_after);
    check(install_after == install_before + 1, $sformatf("sibling store: EV_RSX_MARK_INSTALL moved by %0d, expected 1",
                                                         install_after - install_before));
    check(sibling_after == sibling_before + 1, "sibling store: SEV_T0_ABT_SIBLING did not count the abort");
    reach(CASE_SIBLING_INSTALL, install_after == install_before + 1 && sibling_after == sibling_before + 1,
          "sibling store");
    wait_rs(0, RS_IDLE, "sibling store");
    quiet();
  endtask

  // ===========================================================================
  // CTRL.RS_EXT WRITTEN DURING A TRANSACTION
  // ===========================================================================
  task automatic test_ctrl_mid_txn();
    setup();
    for (int late = 0; late < 2; late++) begin
      line_addr_t x, next;
      int unsigned mark;
      logic [31:0] sig_before, sig_after, marked_before, marked_after;
      txn_rsp_t rsp;
      bit begin_on;
      string what;
      begin_on = late == 1;
      what = begin_on ? "RS_EXT cleared in the transaction" : "RS_EXT set in the transaction";
      rs_ext(begin_on);
      mark = log_mark(0);
      tbegin(0);
      rs_ext(!begin_on);
      expect_rs(0, begin_on ? RS_TRACK : RS_IDLE, what);
      prepare_set(0, 480000 + 100 * late, 80 + late, x, next);
      counter(EV_SIG_INSERT, sig_before);
      counter(EV_RSX_MARKED_NOTICE, marked_before);
      load_txn(0, next, what);
      `T.cycles(20);
      counter(EV_SIG_INSERT, sig_after);
      counter(EV_RSX_MARKED_NOTICE, marked_after);
      check(sig_after - sig_before == (begin_on ? 0 : 1), $sformatf("%s: EV_SIG_INSERT moved by %0d", what,
                                                                    sig_after - sig_before));
      check(marked_after - marked_before == (begin_on ? 1 : 0), $sformatf("%s: EV_RSX_MARKED_NOTICE moved by %0d",
                                                                          what, marked_after - marked_before));
      reach(begin_on ? CASE_RS_EXT_CLEAR_LATE : CASE_RS_EXT_SET_LATE,
            sig_after - sig_before == (begin_on ? 0 : 1), what);
      `SMT.tend(0, rsp, mark);
      check(rsp.kind == TRSP_COMMIT, $sformatf("%s: TEND answered %s", what, rsp.kind.name()));
      quiet();
      wait_rs(0, RS_IDLE, what);

      // The next outermost TBEGIN reads the new value
      mark = log_mark(0);
      tbegin(0);
      expect_rs(0, begin_on ? RS_IDLE : RS_TRACK, $sformatf("%s, next transaction", what));
      `SMT.tend(0, rsp, mark);
      quiet();
    end
  endtask

  // ===========================================================================
  // MARK HIT IN THE CYCLE OF THE COMMIT DECISION
  // ===========================================================================
  // The snoop of the evicted line is released from eight cycles before the outermost TEND to seven
  // after it. A SnpInvalid whose check comes no later than the decision aborts (the abort wins),
  // a later one finds the thread out of TRACK and its mark old. A SnpShared never stops the commit.
  task automatic test_decision_snoop();
    int unsigned aborts_at[int];
    int unsigned commits_at[int];
    int unsigned shared_commits;
    int taken_to_decision;
    int abort_gaps[$];  // from the TEND taken to the abort decision
    int commit_gap;  // from the TEND taken to its commit decision
    setup();
    `L2.send_stall_pct = 0;
    commit_gap = -1;
    shared_commits = 0;
    for (int round = 0; round < 24; round++) begin
      line_addr_t x, next;
      int index;
      int unsigned mark, tag;
      bit invalid;
      int delay;
      int snoop;
      txn_rsp_t rsp;
      longint unsigned from, decided;
      invalid = round < 16;
      delay = invalid ? round - 8 : round - 20;
      // For SnpShared x leaves dirty, so the marked WriteBack keeps this L1 listed and the peer's
      // read snoops it
      if (!invalid) `SMT.own_line(make_line(490000 + 20 * round, round % 64));
      mark = log_mark(0);
      tbegin(0);
      prepare_set(0, 490000 + 20 * round, round % 64, x, next);
      evict_marked(0, x, next, !invalid, "decision", index);
      wait_entry_acked(index, !invalid, "decision");
      `L2.hold_snoops = 1;
      from = cycle;
      if (invalid) peer_write(x, tag);
      else tag = `L2.submit(OP_PEER_READ, 1, x, '0, '0);
      `T.cycles(12);
      // A negative delay releases the snoop ahead of the TEND
      if (delay < 0) begin
        `L2.release_snoops();
        `T.cycles(-delay);
      end
      fork
        `SMT.tend_now(0, rsp, mark);
        begin
          `T.cycles(delay < 0 ? 0 : delay);
          `L2.release_snoops();
        end
      join
      decided = 0;
      for (int i = mark; i < `CORE.txn_log.size() && decided == 0; i++)
        if (`CORE.txn_log[i].kind inside {TRSP_COMMIT, TRSP_ABORT}) decided = `CORE.txn_log_at[i] - 1;
      taken_to_decision = int'(decided) - int'(`CORE.cmd_taken_at);
      op_wait(tag, "decision");
      snoop = snoop_of(x, from);
      if (snoop < 0) begin
        fail("decision: the snoop never reached this L1");
        continue;
      end
      if (invalid) begin
        int offset;
        offset = int'(snoops_in[snoop].at) - int'(decided);
        if (rsp.kind == TRSP_ABORT) begin
          check(rsp.cause == CAUSE_CONFLICT, $sformatf("decision: abort cause %s", rsp.cause.name()));
          aborts_at[offset] = aborts_at.exists(offset) ? aborts_at[offset] + 1 : 1;
          abort_gaps.push_back(taken_to_decision);
        end else begin
          commits_at[offset] = commits_at.exists(offset) ? commits_at[offset] + 1 : 1;
          commit_gap = taken_to_decision;
        end
      end else begin
        check(rsp.kind == TRSP_COMMIT, $sformatf("decision: SnpShared with a mark stopped the commit (%s %s)",
                                                 rsp.kind.name(), rsp.cause.name()));
        if (rsp.kind == TRSP_COMMIT && snoops_in[snoop].snp.marks == 2'b01) shared_commits++;
      end
      quiet();
      wait_rs(0, RS_IDLE, "decision round");
    end

    // Aborts for snoops that arrive early, commits for late ones, and no overlap
    begin
      int latest_abort, earliest_commit;
      int unsigned same_cycle;
      latest_abort = -1000;
      earliest_commit = 1000;
      foreach (aborts_at[o]) begin
        note($sformatf("decision: SnpInvalid %0d cycles from the decision aborted %0d times", o, aborts_at[o]));
        if (o > latest_abort) latest_abort = o;
      end
      foreach (commits_at[o]) begin
        note($sformatf("decision: SnpInvalid %0d cycles from the decision let %0d commits through", o, commits_at[o]));
        if (o < earliest_commit) earliest_commit = o;
      end
      check(latest_abort < earliest_commit, $sformatf("decision: an abort at offset %0d after a commit at offset %0d",
                                                      latest_abort, earliest_commit));
      // The abort that replaced a commit was decided in the cycle in which the TEND would commit
      same_cycle = 0;
      foreach (abort_gaps[i]) if (abort_gaps[i] == commit_gap) same_cycle++;
      note($sformatf("decision: %0d aborts decided in the cycle of the commit decision, %0d cycles after the TEND was taken",
                     same_cycle, commit_gap));
      reach(CASE_DECISION_INV, same_cycle != 0 && commits_at.size() != 0, "SnpInvalid in the cycle of the decision");
      reach(CASE_DECISION_SHARED, shared_commits != 0, "SnpShared with a mark across the decision");
    end
  endtask

  // ===========================================================================
  // SUSPEND AND RESUME WITH MARKS
  // ===========================================================================
  // Suspended loads fill the set of x while thread 0 is suspended. The thread stays in TRACK, so
  // x leaves with a mark, and a peer's write after TRESUME aborts it through the mark.
  task automatic test_suspend();
    line_addr_t x, next;
    int index;
    int unsigned mark, tag;
    logic [31:0] marks_before, marks_after;
    setup();
    mark = log_mark(0);
    tbegin(0);
    prepare_set(0, 500000, 90, x, next);
    `SMT.suspend(0);
    expect_rs(0, RS_TRACK, "suspended");
    load_hit(0, next, 0, "suspended", 1);
    index = find_marked(marked_notices, x, 0);
    for (int c = 0; c < WaitLimit && index < 0; c++) begin
      @(posedge clk_i);
      index = find_marked(marked_notices, x, 0);
    end
    check(index >= 0, "suspended: the eviction of x sent no marked notice");
    wait_entry_acked(index, 0, "suspended");
    `SMT.resume(0);
    expect_rs(0, RS_TRACK, "resumed");
    mark_aborts(0, marks_before);
    peer_write(x, tag);
    wait_abort(0, mark, CAUSE_CONFLICT, "suspended and resumed");
    mark_aborts(0, marks_after);
    reach(CASE_SUSPENDED, index >= 0 && marks_after == marks_before + 1, "marks across suspend and resume");
    wait_rs(0, RS_IDLE, "suspended");
    quiet();
  endtask

  // ===========================================================================
  // EVERY NOTICE ENTRY TAKEN
  // ===========================================================================
  // Eight clean victims that are not R take the notice entries, whose acknowledgements are held.
  // The install that must evict the marked x then waits, with no signature insert, until an
  // acknowledgement frees an entry.
  task automatic test_notices_full();
    line_addr_t x, next;
    int index;
    int unsigned mark, notices_before;
    logic [31:0] sig_before, sig_after;
    int tag;
    longint unsigned held_from, released_at;
    setup();
    mark = log_mark(0);
    tbegin(0);
    prepare_set(0, 510000, 100, x, next);
    `L2.hold_notice_acks = 1;
    notices_before = `L2.notices_seen;
    for (int i = 0; i < NumWays + NoticeEntries; i++) load_plain(1, make_line(511000 + i, 101), "notices full");
    for (int c = 0; c < WaitLimit && `L2.notices_seen - notices_before < NoticeEntries; c++) @(posedge clk_i);
    check(`L2.notices_seen - notices_before == NoticeEntries,
          $sformatf("notices full: %0d notices held, expected %0d", `L2.notices_seen - notices_before, NoticeEntries));
    counter(EV_SIG_INSERT, sig_before);
    held_from = cycle;
    tag = ld(0, 0, addr_of(next), 1);
    `T.cycles(300);
    check(!`CORE.result_ready(tag) || `CORE.result_kind[tag] != LD_HIT,
          "notices full: the install went ahead with every notice entry taken");
    check(find_marked(marked_notices, x, held_from) < 0, "notices full: a marked notice left with no entry free");
    counter(EV_SIG_INSERT, sig_after);
    check(sig_after == sig_before, "notices full: the waiting install inserted into the signature");
    released_at = cycle;
    `L2.hold_notice_acks = 0;
    index = -1;
    for (int c = 0; c < WaitLimit && index < 0; c++) begin
      @(posedge clk_i);
      index = find_marked(marked_notices, x, held_from);
    end
    reach(CASE_NOTICES_FULL, index >= 0 && marked_notices[index].at > released_at && sig_after == sig_before,
          "marked victim with every notice entry taken");
    for (int c = 0; c < WaitLimit && !`CORE.result_ready(tag); c++) @(posedge clk_i);
    check(`CORE.result_ready(tag) && `CORE.result_kind[tag] == LD_HIT, "notices full: the waiting load never hit");
    `SMT.no_abort(0, mark, "notices full");
    tabort(0);
    wait_rs(0, RS_IDLE, "notices full");
    quiet();
  endtask

  // ===========================================================================
  // RESET WITH MARKS AND CLEARS OUTSTANDING
  // ===========================================================================
  // A reset that releases the held acknowledgements, then a load of each thread in the first
  // cycle after it, which must hit, and both threads IDLE
  task automatic reset_and_load(input string what, input int unsigned base, input int unsigned set,
                                output bit loads_done);
    int tags[NumThreads];
    @(negedge clk_i);
    `T.rst_no = 1'b0;
    tn_ref_model::dut_reset();
    `L2.hold_clear_acks = 0;
    `L2.hold_notice_acks = 0;
    `T.cycles(3);
    for (int t = 0; t < NumThreads; t++) tags[t] = ld(t, t, addr_of(make_line(base + t, set)) + 8 * t);
    @(negedge clk_i);
    `T.rst_no = 1'b1;
    for (int t = 0; t < NumThreads; t++) begin
      for (int c = 0; c < WaitLimit && !`CORE.result_ready(tags[t]); c++) @(posedge clk_i);
      check(`CORE.result_ready(tags[t]) && `CORE.result_kind[tags[t]] == LD_HIT,
            $sformatf("%s: the load of thread %0d in the first cycle after reset did not end as a HIT", what, t));
    end
    loads_done = `CORE.result_ready(tags[0]) && `CORE.result_ready(tags[1]);
    `T.wait_link();
    expect_rs(0, RS_IDLE, {what, ", after reset"});
    expect_rs(1, RS_IDLE, {what, ", after reset"});
  endtask

  // An RSP_CLEAR_ACK with no clear in flight is bad input
  task automatic expect_stray_ack(input string what);
    logic [31:0] prior;
    `T.counter(EV_BAD_FABRIC, prior);
    `L2.inject_clear_ack();
    expect_logged(ERR_FAB_BAD_OP, prior, what);
  endtask

  task automatic test_reset();
    line_addr_t x0, next0, x1, next1;
    int index0, index1;
    bit loads_done;
    setup();

    // Thread 1's clear held in flight, thread 0 tracking with a marked notice unacknowledged
    `L2.hold_clear_acks = 1;
    tbegin(1);
    prepare_set(1, 520000, 110, x1, next1);
    evict_marked(1, x1, next1, 0, "reset, thread 1", index1);
    wait_entry_acked(index1, 0, "reset, thread 1");
    tabort(1);
    wait_rs(1, RS_CLEAR_SENT, "reset, thread 1");
    `L2.hold_notice_acks = 1;
    tbegin(0);
    prepare_set(0, 521000, 111, x0, next0);
    evict_marked(0, x0, next0, 0, "reset, thread 0", index0);
    expect_rs(0, RS_TRACK, "reset, thread 0 before reset");

    // Reset with traffic on its way, and a load in the first cycle after it
    void'(ld(0, 0, addr_of(make_line(522000, 112)), 1));
    reset_and_load("reset", 523000, 113, loads_done);
    check(`L2.marks_of(x0) == '0 && `L2.marks_of(x1) == '0, "reset: the L2 kept marks of this L1");
    expect_stray_ack("reset");
    reach(CASE_RESET, loads_done, "reset with marks outstanding");
    quiet();
  endtask

  // ===========================================================================
  // RESET IN THE OTHER TRACKING STATES
  // ===========================================================================
  // The reset of rsx_reset with the threads' states swapped (thread 0 in CLEAR_SENT, thread 1 in
  // TRACK), or with both threads in CLEAR_WAIT behind their unacknowledged marked notices
  task automatic test_reset_swapped();
    line_addr_t x0, next0, x1, next1;
    int index0, index1;
    bit loads_done;
    setup();
    `L2.hold_clear_acks = 1;
    tbegin(0);
    prepare_set(0, 530000, 114, x0, next0);
    evict_marked(0, x0, next0, 0, "reset swapped, thread 0", index0);
    wait_entry_acked(index0, 0, "reset swapped, thread 0");
    tabort(0);
    wait_rs(0, RS_CLEAR_SENT, "reset swapped, thread 0");
    `L2.hold_notice_acks = 1;
    tbegin(1);
    prepare_set(1, 531000, 115, x1, next1);
    evict_marked(1, x1, next1, 0, "reset swapped, thread 1", index1);
    expect_rs(1, RS_TRACK, "reset swapped, thread 1 before reset");
    reset_and_load("reset swapped", 533000, 117, loads_done);
    check(`L2.marks_of(x0) == '0 && `L2.marks_of(x1) == '0, "reset swapped: the L2 kept marks of this L1");
    expect_stray_ack("reset swapped");
    quiet();
  endtask

  // Both threads abort with their marked notices held, so each waits in CLEAR_WAIT
  task automatic both_clear_wait(input int unsigned base, input int unsigned set, input string what,
                                 output int index[NumThreads]);
    line_addr_t x, next;
    `L2.hold_notice_acks = 1;
    for (int t = 0; t < NumThreads; t++) begin
      tbegin(thread_t'(t));
      prepare_set(thread_t'(t), base + 1000 * t, set + t, x, next);
      evict_marked(thread_t'(t), x, next, 0, $sformatf("%s, thread %0d", what, t), index[t]);
    end
    for (int t = 0; t < NumThreads; t++) tabort(thread_t'(t));
    for (int t = 0; t < NumThreads; t++)
      expect_rs(thread_t'(t), RS_CLEAR_WAIT, $sformatf("%s, thread %0d with its notice held", what, t));
  endtask

  task automatic test_reset_clear_wait();
    int index[NumThreads];
    bit loads_done;
    setup();
    both_clear_wait(534000, 118, "reset in CLEAR_WAIT", index);
    reset_and_load("reset in CLEAR_WAIT", 533000, 117, loads_done);
    expect_stray_ack("reset in CLEAR_WAIT");
    quiet();
  endtask

  // ===========================================================================
  // ACKNOWLEDGEMENT OF A CLEAR DURING THE NEXT TRANSACTION
  // ===========================================================================
  // Each thread's clear is held while the thread begins its next transaction, so the
  // acknowledgement is taken while that transaction is active and moves the thread from
  // CLEAR_SENT to TRACK
  task automatic test_clear_ack_in_txn();
    line_addr_t x, next;
    int index;
    setup();
    for (int t = 0; t < NumThreads; t++) begin
      string what;
      what = $sformatf("clear acknowledged in a transaction, thread %0d", t);
      `L2.hold_clear_acks = 1;
      tbegin(thread_t'(t));
      prepare_set(thread_t'(t), 540000 + 1000 * t, 122 + t, x, next);
      evict_marked(thread_t'(t), x, next, 0, what, index);
      wait_entry_acked(index, 0, what);
      tabort(thread_t'(t));
      wait_rs(thread_t'(t), RS_CLEAR_SENT, what);
      tbegin(thread_t'(t));
      expect_rs(thread_t'(t), RS_CLEAR_SENT, $sformatf("%s, before the acknowledgement", what));
      `L2.hold_clear_acks = 0;
      wait_rs(thread_t'(t), RS_TRACK, $sformatf("%s, after the acknowledgement", what));
      tabort(thread_t'(t));
      wait_rs(thread_t'(t), RS_IDLE, $sformatf("%s, after the abort", what));
    end
    quiet();
  endtask

  // ===========================================================================
  // NOTICE MARKED WITH BOTH THREADS
  // ===========================================================================
  // Both threads track and hold x in their read sets, and thread 0 holds the other seven ways of
  // the set as W. Thread 0's next install evicts x, whose one notice must carry both marks.
  task automatic test_marked_notice_both();
    line_addr_t x, next;
    longint unsigned start;
    int index;
    setup();
    tbegin(0);
    tbegin(1);
    prepare_set(0, 545000, 124, x, next);
    `SMT.make_r(1, x);
    start = cycle;
    load_txn(0, next, "notice of both");
    index = -1;
    while (index < 0 && cycle - start < WaitLimit) begin
      @(posedge clk_i);
      index = find_marked(marked_notices, x, start);
    end
    if (holds(index >= 0, $sformatf("notice of both: no marked notice of %h", x)))
      check(marked_notices[index].marks == 2'b11,
            $sformatf("notice of both: notice of %h carries marks %b, expected both threads", x,
                      marked_notices[index].marks));
    for (int t = 0; t < NumThreads; t++) tabort(thread_t'(t));
    for (int t = 0; t < NumThreads; t++) wait_rs(thread_t'(t), RS_IDLE, $sformatf("notice of both, thread %0d", t));
    quiet();
  endtask

  // Both threads become ready for their clears while plain misses of both threads hold every REQ
  // credit, so the one clear that goes out once a credit returns carries both
  task automatic test_clear_both();
    int index[NumThreads];
    int unsigned clears_before, sent;
    setup();
    both_clear_wait(536000, 120, "clear of both", index);
    take_req_credits(538000, 1, sent);
    clears_before = clear_masks.size();
    `L2.hold_notice_acks = 0;
    for (int t = 0; t < NumThreads; t++) wait_entry_acked(index[t], 0, $sformatf("clear of both, thread %0d", t));
    `T.cycles(30);
    check(clear_masks.size() == clears_before, "clear of both: a ReadSetClear went out with no REQ credit");
    for (int t = 0; t < NumThreads; t++)
      expect_rs(thread_t'(t), RS_CLEAR_WAIT, $sformatf("clear of both, thread %0d ready with no REQ credit", t));
    `L2.req_stall_pct = 20;
    for (int t = 0; t < NumThreads; t++) wait_rs(thread_t'(t), RS_IDLE, "clear of both");
    check(clear_masks.size() == clears_before + 1 && clear_masks[clears_before] == 2'b11,
          $sformatf("clear of both: %0d clears sent, the first with mask %b, expected one with both threads",
                    clear_masks.size() - clears_before,
                    clear_masks.size() > clears_before ? clear_masks[clears_before] : 2'b00));
    quiet();
  endtask

  // ===========================================================================
  // BAD INPUT
  // ===========================================================================
  task automatic test_bad_input();
    line_addr_t held, x, next;
    logic [31:0] prior, installs_before, installs_after;
    int unsigned mark, tag;
    int index;
    setup();

    // A snoop with the mark of an IDLE thread
    held = make_line(530000, 120);
    load_plain(0, held, "bad mark on a snoop");
    `T.counter(EV_BAD_FABRIC, prior);
    `L2.snoop_marks_next = 2'b10;
    tag = `L2.submit(OP_PEER_READ, 1, held, '0, '0);
    op_wait(tag, "bad mark on a snoop");
    expect_logged(ERR_FAB_BAD_MARK, prior, "bad mark on a snoop");
    reach(CASE_BAD_SNOOP, snoop_of(held, 0) >= 0 && snoops_in[snoop_of(held, 0)].snp.marks == 2'b10,
          "bad mark on a snoop");

    // An answer with the mark of an IDLE thread
    `T.counter(EV_BAD_FABRIC, prior);
    `L2.answer_marks_next = 2'b01;
    load_plain(0, make_line(530001, 121), "bad mark on an answer");
    expect_logged(ERR_FAB_BAD_MARK, prior, "bad mark on an answer");
    reach(CASE_BAD_ANSWER, 1'b1, "bad mark on an answer");

    // Beats of one answer with different marks, thread 0 tracking
    mark = log_mark(0);
    tbegin(0);
    prepare_set(0, 531000, 122, x, next);
    evict_marked(0, x, next, 0, "split marks", index);
    wait_entry_acked(index, 0, "split marks");
    `T.counter(EV_BAD_FABRIC, prior);
    `T.counter(EV_RSX_MARK_INSTALL, installs_before);
    `L2.split_marks_next = 2'b01;
    load_plain(1, x, "split marks");
    expect_logged(ERR_FAB_MARK_SPLIT, prior, "split marks");
    `T.counter(EV_RSX_MARK_INSTALL, installs_after);
    check(installs_after == installs_before, "split marks: the answer set R from its marks");
    reach(CASE_SPLIT, installs_after == installs_before, "split marks");
    tabort(0);
    wait_rs(0, RS_IDLE, "split marks");

    // RSP_CLEAR_ACK with no clear in flight
    `T.counter(EV_BAD_FABRIC, prior);
    `L2.inject_clear_ack();
    expect_logged(ERR_FAB_BAD_OP, prior, "unsolicited clear acknowledgement");
    reach(CASE_UNSOLICITED_ACK, !`L2.clear_in_flight(), "unsolicited clear acknowledgement");
    `T.after_bad_input();
    `T.check_log_clean();
  endtask

  // ===========================================================================
  // BAD MARKS IN THE PULSE CYCLE
  // ===========================================================================
  // Thread 0 tracks without a marked entry, so the pulse of its TABORT or TEND takes it to IDLE.
  // A SnpShared, or the second beat of an answer to a plain load of thread 1, carries the mark of
  // thread 0 and is released from three cycles before the command to eight after it. Every
  // reader sees the state with the pulse applied, so a mark checked in the pulse cycle or later
  // is bad: logged, counted and removed. One checked earlier is the mark of a thread in TRACK.
  // Only the first beat of the answer is free of the mark, so a second beat that keeps it splits
  // the answer, and one whose mark is removed installs the line with no marks.
  typedef enum int unsigned {
    PULSE_SNOOP,
    PULSE_ANSWER
  } pulse_msg_e;

  task automatic end_txn(input bit commit, input int unsigned mark, output txn_rsp_t rsp);
    if (commit) `SMT.tend_now(0, rsp, mark);
    else begin
      `SMT.cmd(0, TCMD_ABORT, rsp);
      for (int c = 0; c < 2000 && tn_ref_model::thread_aborting(0); c++) @(posedge clk_i);
    end
  endtask

  // The cycle of the first COMMIT or ABORT response of thread 0 since mark, 0 if none
  function automatic longint unsigned pulse_cycle(int unsigned mark);
    for (int i = mark; i < `CORE.txn_log.size(); i++)
      if (`CORE.txn_log[i].kind inside {TRSP_COMMIT, TRSP_ABORT}) return `CORE.txn_log_at[i];
    return 0;
  endfunction

  // The cycle of the n-th RDAT beat of id on the port from cycle from, 0 if none
  function automatic longint unsigned beat_cycle(logic [FabIdW-1:0] id, longint unsigned from, int unsigned n);
    int unsigned seen;
    seen = 0;
    foreach (beats_in[i])
      if (beats_in[i].at >= from && beats_in[i].beat.id == id) begin
        seen++;
        if (seen == n) return beats_in[i].at;
      end
    return 0;
  endfunction

  // The id of the read of line that left on REQ, -1 if none
  function automatic int read_id(line_addr_t line);
    foreach (read_addr[i]) if (line_of(read_addr[i]) == line) return i;
    return -1;
  endfunction

  task automatic pulse_round(input pulse_msg_e msg, input bit commit, input int delay, input int unsigned round,
                             output int offset);
    line_addr_t line;
    logic [31:0] bad_before, bad_after, old_before, old_after, log, addr_lo, addr_hi;
    logic [PaW-1:0] want_addr;
    int unsigned mark, tag;
    int load_tag, id;
    longint unsigned from, sent, pulse, start;
    txn_rsp_t rsp;
    bit bad;
    string what, why;
    what = $sformatf("%s %s, release %0d", msg == PULSE_SNOOP ? "snoop" : "answer", commit ? "TEND" : "TABORT",
                     delay);
    offset = -1000;
    line = make_line(540000 + 100 * int'(msg) + round, 20 + round % 8);
    if (msg == PULSE_SNOOP) load_plain(1, line, what);
    `T.reg_write(RegErrLog, 32'h1);
    counter(EV_BAD_FABRIC, bad_before);
    counter(EV_RSX_OLD_MARK, old_before);
    mark = log_mark(0);
    tbegin(0);
    expect_rs(0, RS_TRACK, what);
    from = cycle;

    // The message waits at the L2 until its release
    if (msg == PULSE_SNOOP) begin
      `L2.hold_snoops = 1;
      tag = `L2.submit(OP_PEER_READ, 1, line, '0, '0);
      `T.cycles(12);
      `L2.snoop_marks_next = 2'b01;
    end else begin
      `L2.hold_second_beats = 1;
      `L2.split_marks_next = 2'b01;
      start = cycle;
      load_tag = -1;
      while (load_tag < 0 && cycle - start < WaitLimit) begin
        load_tag = ld(1, 1, addr_of(line) + 8);
        if (load_tag < 0) @(posedge clk_i);
      end
      id = -1;
      while ((id < 0 || beat_cycle(FabIdW'(id), from, 1) == 0) && cycle - start < WaitLimit) begin
        @(posedge clk_i);
        id = read_id(line);
      end
      if (!holds(id >= 0 && beat_cycle(FabIdW'(id), from, 1) != 0, $sformatf("%s: no first beat", what))) begin
        `L2.hold_second_beats = 0;
        return;
      end
      `T.cycles(4);
    end

    // A negative delay holds the command back instead, so that both start from the same edge
    fork
      begin
        `T.cycles(delay < 0 ? -delay : 0);
        end_txn(commit, mark, rsp);
      end
      begin
        `T.cycles(delay < 0 ? 0 : delay);
        if (msg == PULSE_SNOOP) `L2.release_snoops();
        else `L2.hold_second_beats = 0;
      end
    join
    check(rsp.kind == (commit ? TRSP_COMMIT : TRSP_ABORT), $sformatf("%s: the command answered %s %s", what,
                                                                     rsp.kind.name(), rsp.cause.name()));
    if (msg == PULSE_SNOOP) op_wait(tag, what);
    else begin
      start = cycle;
      while (!`CORE.result_ready(load_tag) && cycle - start < WaitLimit) @(posedge clk_i);
      check(`CORE.result_ready(load_tag) && `CORE.result_kind[load_tag] == LD_HIT,
            $sformatf("%s: the load of thread 1 did not end as a HIT", what));
    end
    `T.cycles(10);

    // The check comes in the cycle after the message is on its port
    if (msg == PULSE_SNOOP) begin
      int snoop;
      snoop = snoop_of(line, from);
      sent = snoop >= 0 ? snoops_in[snoop].at : 0;
      want_addr = addr_of(line);
    end else begin
      sent = beat_cycle(FabIdW'(id), from, 2);
      want_addr = PaW'(id);
    end
    pulse = pulse_cycle(mark);
    if (!holds(sent != 0 && pulse != 0, $sformatf("%s: the message or the pulse was not seen", what))) return;
    offset = int'(sent + 1) - int'(pulse);
    bad = offset >= 0;

    counter(EV_BAD_FABRIC, bad_after);
    counter(EV_RSX_OLD_MARK, old_after);
    `T.reg_read(RegErrLog, log);
    `T.reg_read(RegErrAddrLo, addr_lo);
    `T.reg_read(RegErrAddrHi, addr_hi);
    note($sformatf("%s: on the port in cycle %0d, command taken in %0d, pulse in %0d", what, sent,
                   `CORE.cmd_taken_at, pulse));
    what = $sformatf("%s, checked %0d cycles from the pulse", what, offset);
    note($sformatf("%s: EV_BAD_FABRIC +%0d, EV_RSX_OLD_MARK +%0d, ERR_LOG %h", what, bad_after - bad_before,
                   old_after - old_before, log));

    // A bad mark is logged and removed. Only the snoop's mark can be checked before the pulse
    // without an error, and the answer then splits.
    if (bad || msg == PULSE_ANSWER) begin
      err_e want;
      want = bad ? ERR_FAB_BAD_MARK : ERR_FAB_MARK_SPLIT;
      check(bad_after - bad_before == 1, $sformatf("%s: EV_BAD_FABRIC moved by %0d, expected 1", what,
                                                   bad_after - bad_before));
      check(log[0] && log[12:8] == 5'(want), $sformatf("%s: ERR_LOG reads %h, expected %s", what, log,
                                                       want.name()));
      check({addr_hi[15:0], addr_lo} == want_addr, $sformatf("%s: ERR_ADDR reads %h, expected %h", what,
                                                             {addr_hi[15:0], addr_lo}, want_addr));
    end else begin
      check(bad_after == bad_before, $sformatf("%s: EV_BAD_FABRIC moved by %0d", what, bad_after - bad_before));
      check(!log[0], $sformatf("%s: ERR_LOG reads %h", what, log));
    end
    if (bad)
      check(old_after == old_before, $sformatf("%s: EV_RSX_OLD_MARK moved by %0d, so the mark was not removed", what,
                                               old_after - old_before));

    // The model's bounds, which allow both readings while a marked entry may still show
    check(tn_ref_model::rsx_counter_ok(EV_BAD_FABRIC, bad_after, why), $sformatf("%s: %s", what, why));
    check(tn_ref_model::rsx_counter_ok(EV_RSX_OLD_MARK, old_after, why), $sformatf("%s: %s", what, why));
    compare_log(what);
    `T.reg_write(RegErrLog, 32'h1);
    quiet();
    wait_rs(0, RS_IDLE, what);
  endtask

  task automatic test_bad_mark_pulse();
    int unsigned exact[2][2];
    int unsigned early[2][2];
    setup();
    `L2.send_stall_pct = 0;
    for (int msg = 0; msg < 2; msg++)
      for (int commit = 0; commit < 2; commit++)
        for (int delay = -3; delay <= 8; delay++) begin
          int offset;
          pulse_round(pulse_msg_e'(msg), commit[0], delay, 12 * (2 * msg + commit) + delay + 3, offset);
          if (offset == 0) exact[msg][commit]++;
          if (offset == -1) early[msg][commit]++;
        end
    for (int msg = 0; msg < 2; msg++)
      note($sformatf("%s: %0d TABORT and %0d TEND rounds checked in the pulse cycle, %0d and %0d in the cycle before",
                     msg == 0 ? "snoop" : "answer", exact[msg][0], exact[msg][1], early[msg][0], early[msg][1]));
    reach(CASE_PULSE_SNOOP, exact[0][0] != 0 && exact[0][1] != 0 && early[0][0] != 0 && early[0][1] != 0,
          "snoop mark checked in the pulse cycle and in the cycle before");
    reach(CASE_PULSE_ANSWER, exact[1][0] != 0 && exact[1][1] != 0 && early[1][0] != 0 && early[1][1] != 0,
          "answer mark checked in the pulse cycle and in the cycle before");
    `T.after_bad_input();
    `T.check_log_clean();
  endtask

  // ===========================================================================
  // LARGE READ SET
  // ===========================================================================
  // One transaction of thread 0 reads 4,096 lines, four times the cache, over sets 0 to 119.
  // Sixteen lines of sets 120 to 127 are read before it and stay listed. Peers write those
  // throughout (no abort). In each of the first three attempts, once 1,100 lines are read, a
  // peer writes one of the first lines read, which has usually left the cache with its mark by
  // then (abort, conflict). The transaction starts again from its first line after every abort,
  // and once the three writes are done an attempt must read all 4,096 lines and commit. A line is
  // read only once the load of the line before it in its set has retired.
  task automatic test_large_read_set();
    localparam int unsigned Lines = 4 * 1024;
    localparam int unsigned ReadSets = 120;
    line_addr_t reads[$];
    line_addr_t bystanders[$];
    logic [31:0] sig_start, sig_end, track_start, track_end, conflict_start, conflict_end;
    int unsigned planned, other_aborts, other_conflicts, bystander_writes, attempt;
    int tags[Lines];
    bit done;
    longint unsigned window_start, window_fills, window_cycles, window_total;
    real install_rate;
    setup();
    `L2.send_stall_pct = 0;
    `L2.latency_min = 15;
    `L2.latency_max = 30;
    `CORE.retire_min = 1;
    `CORE.retire_max = 4;
    for (int i = 0; i < Lines; i++) reads.push_back(make_line(600000 + i / ReadSets, i % ReadSets));
    for (int i = 0; i < 16; i++) bystanders.push_back(make_line(700000 + i / 8, ReadSets + i % 8));
    foreach (bystanders[i]) load_plain(1, bystanders[i], "large read set, bystanders");
    quiet();
    counter(EV_SIG_INSERT, sig_start);
    counter(EV_RSX_SIG_TRACK, track_start);
    counter(EV_ABT_CONFLICT, conflict_start);
    planned = 0;
    other_aborts = 0;
    other_conflicts = 0;
    done = 0;
    bystander_writes = 0;
    window_start = 0;
    window_fills = 0;
    window_cycles = 0;
    window_total = 0;
    for (attempt = 0; attempt < 10 && !done; attempt++) begin
      int unsigned mark, tag, stop, races;
      bit aborted;
      txn_rsp_t rsp;
      stop = planned < 3 ? 1100 : Lines;
      wait_rs(0, RS_IDLE, "large read set, start of an attempt", 20000);
      races = `CORE.retire_races;
      mark = log_mark(0);
      tbegin(0);
      aborted = 0;
      for (int i = 0; i < Lines && !aborted; i++) begin
        // A fill prefers a victim that is not R, so it would evict the line of an unretired load of
        // the same set, and a retire that meets that eviction aborts the transaction.
        while (`CORE.free_count() < 8 || (i >= ReadSets && `CORE.tag_open(tags[i - ReadSets]))) @(posedge clk_i);
        tags[i] = `CORE.load(i % 2, addr_of(reads[i]) + 8 * (i % 8), SIZE_8, 1);
        if (i == 1100) begin
          window_start = cycle;
          window_fills = fills_seen;
        end
        // A written bystander is read again by thread 1 before its next write
        if (i % 64 == 32) begin
          line_addr_t b;
          b = bystanders[(i / 64) % bystanders.size()];
          if (`L2.dut_listed(b)) begin
            void'(`L2.submit(OP_PEER_WRITE, 1 + i % 3, b, '1, rand_line()));
            bystander_writes++;
          end else void'(ld(1, i % 2, addr_of(b), 0));
        end
        if (i == stop && planned < 3) begin
          line_addr_t target;
          target = reads[planned];
          check(`L2.marks_of(target) == 2'b01 || tn_ref_model::in_read_set(target, 0),
                $sformatf("large read set: %h is neither marked nor held", target));
          tag = `L2.submit(OP_PEER_WRITE, 2, target, '1, rand_line());
          wait_abort(0, mark, CAUSE_CONFLICT, $sformatf("large read set, planned abort %0d", planned));
          aborted = 1;
          planned++;
        end

        // Any other abort must have a cause that the reference model accepts, which it checks on
        // its own. A load noticed in the cycle of its retire or the cycle after is one.
        if (`SMT.aborts_since(0, mark) != 0 && !aborted) begin
          cause_e cause;
          cause = `SMT.first_abort_since(0, mark);
          note($sformatf("large read set: attempt %0d aborted with cause %s at line %0d, %0d retire races in it",
                         attempt, cause.name(), i, `CORE.retire_races - races));
          if (cause == CAUSE_CONFLICT) other_conflicts++;
          other_aborts++;
          aborted = 1;
        end
      end
      if (!aborted) for (int c = 0; c < 20000 && `CORE.open_loads(0) != 0; c++) @(posedge clk_i);
      if (window_start != 0 && cycle > window_start + 100) begin
        window_cycles += cycle - window_start;
        window_total += fills_seen - window_fills;
      end
      window_start = 0;
      if (!aborted) begin
        `SMT.tend(0, rsp, mark);
        check(rsp.kind == TRSP_COMMIT, $sformatf("large read set: the full attempt answered %s %s", rsp.kind.name(),
                                                 rsp.cause.name()));
        done = rsp.kind == TRSP_COMMIT;
      end
      quiet();
    end
    `T.stop_peers();
    quiet();
    counter(EV_SIG_INSERT, sig_end);
    counter(EV_RSX_SIG_TRACK, track_end);
    counter(EV_ABT_CONFLICT, conflict_end);
    note($sformatf("large read set: %0d lines, %0d attempts, %0d aborts by peers' writes, %0d other aborts (EV_ABT_CONFLICT %0d), %0d bystander writes",
                   Lines, attempt, planned, other_aborts, conflict_end - conflict_start, bystander_writes));
    note($sformatf("large read set: EV_SIG_INSERT %0d, EV_RSX_SIG_TRACK %0d", sig_end - sig_start,
                   track_end - track_start));
    // Measured from the 1,100th line of each attempt, once the cache holds only read-set lines
    install_rate = window_cycles == 0 ? 0.0 : real'(window_total) / real'(window_cycles);
    note($sformatf("large read set: %0.3f lines installed per cycle while evicting read-set lines (%0d in %0d cycles)",
                   install_rate, window_total, window_cycles));
    check(window_cycles != 0, "large read set: no attempt went past its 1,100th line");
    check(done, "large read set: no attempt read the whole set and committed");
    check(conflict_end - conflict_start == planned + other_conflicts,
          $sformatf("large read set: EV_ABT_CONFLICT moved by %0d, %0d conflict aborts seen", conflict_end - conflict_start,
                    planned + other_conflicts));
    check(sig_end == sig_start, $sformatf("large read set: %0d signature inserts with every victim marked",
                                          sig_end - sig_start));
    reach(CASE_LARGE, done && planned == 3 && bystander_writes != 0 && marked_notices.size() >= Lines - 1024,
          "large read set");
  endtask

  // ===========================================================================
  // RANDOM RUNS
  // ===========================================================================
  // The released two-thread program runs over 40 lines of one set, so that read-set lines are
  // evicted with marks while the three peers read and write them.
  task automatic test_random();
    line_addr_t lines[$];
    line_addr_t poisoned[$];
    line_addr_t peer_lines[$];
    `T.expect_clean_log = 0;
    `T.reg_write(RegPfCtrl, PfOff);
    rs_ext(1);
    `SMT.shared_bytes = 0;
    `SMT.last_store = '{default: '0};
    `CORE.allow_poison = 1;
    for (int i = 0; i < 40; i++) lines.push_back(make_line(800000 + i, 30));
    for (int i = 0; i < 4; i++) begin
      poisoned.push_back(make_line(801000 + i, 40 + i));
      `L2.poison_lines[poisoned[i]] = 1;
    end
    for (int i = 0; i < 40; i += 3) peer_lines.push_back(lines[i]);
    `T.start_peers(peer_lines, 2, 50, 30);
    `L2.evict_pct = 1;
    for (int t = 0; t < NumThreads; t++) begin
      `SMT.stats[t].commits = 0;
      `SMT.stats[t].aborts = 0;
      `SMT.stats[t].regions = 0;
    end
    `SMT.programs_run = 1;
    fork
      `SMT.run_thread(0, lines, poisoned);
      `SMT.run_thread(1, lines, poisoned);
      begin
        `T.cycles(30000);
        `SMT.programs_run = 0;
      end
    join
    `T.stop_peers();
    `L2.evict_pct = 0;
    `SMT.quiet(40000);
    for (int t = 0; t < NumThreads; t++) begin
      note($sformatf("thread %0d: %0d commits, %0d aborts", t, `SMT.stats[t].commits, `SMT.stats[t].aborts));
      check(`SMT.stats[t].commits != 0, $sformatf("no transaction of thread %0d committed", t));
      wait_rs(thread_t'(t), RS_IDLE, "random, end");
    end
    note($sformatf("random: %0d marked notices, %0d marked WriteBacks, %0d clears", marked_notices.size(),
                   marked_writebacks.size(), clear_masks.size()));
    reach(CASE_RANDOM, marked_notices.size() + marked_writebacks.size() != 0 && clear_masks.size() != 0 &&
          clear_ack_at.size() == clear_masks.size(), "random with marks");
  endtask

  // ===========================================================================
  // SPURIOUS ABORTS
  // ===========================================================================
  // The released measurements with RS_EXT set. The check that the threads tracked runs
  // alongside, from the model's state.
  int unsigned track_cycles[NumThreads];

  task automatic test_spurious(input bit two_threads);
    bit running;
    rs_ext(1);
    running = 1;
    fork
      begin
        if (two_threads) `SMT.test_spurious();
        else `TXN.test_spurious_abort();
        running = 0;
      end
      while (running) begin
        @(posedge clk_i);
        for (int t = 0; t < NumThreads; t++) if (tn_ref_model::rs_state(t) == RS_TRACK) track_cycles[t]++;
      end
    join
    note($sformatf("spurious aborts with RS_EXT: thread 0 tracked %0d cycles, thread 1 %0d", track_cycles[0],
                   track_cycles[1]));
    reach(CASE_SPURIOUS, track_cycles[0] != 0 && (!two_threads || track_cycles[1] != 0),
          "spurious aborts with the threads tracking");
  endtask

endmodule
