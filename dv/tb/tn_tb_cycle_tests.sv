`include "tn_tb_test.svh"

module tn_tb_cycle_tests
  import tn_pkg::*;
  import tn_tb_pkg::*;
(
  input logic clk_i
);

`define CORE tn_tb_top.u_core
`define CORE1 tn_tb_top.u_core1
`define L2 tn_tb_top.u_l2
`define T tn_tb_top.u_tests
`define SMT tn_tb_top.u_smt_tests

  localparam logic [ApbAddrW-1:0] RegCtrl = 12'h000;
  localparam logic [ApbAddrW-1:0] RegPfCtrl = 12'h004;
  localparam logic [ApbAddrW-1:0] RegTxnStatus = 12'h010;
  localparam logic [ApbAddrW-1:0] RegErrLog = 12'h020;
  localparam logic [ApbAddrW-1:0] RegTxnStatus1 = 12'h040;
  localparam logic [31:0] CtrlRsExt = 32'h0000_0003;  // SCRUB_EN and RS_EXT
  localparam logic [31:0] CtrlPlain = 32'h0000_0001;
  localparam logic [31:0] PfOff = 32'h0008_0420;
  localparam int Near = 3;  // offsets -Near to +Near around each meeting cycle
  localparam int unsigned Settle = 40;

  `TN_TEST("cyc_retire_snoop", test_retire_snoop())
  `TN_TEST("cyc_retire_evict", test_retire_evict())
  `TN_TEST("cyc_install_chain", test_install_chain())
  `TN_TEST("cyc_decision_snoop", test_decision_snoop())
  `TN_TEST("cyc_drain_snoop", test_drain_snoop())
  `TN_TEST("cyc_drain_evict", test_drain_evict())

  // ===========================================================================
  // PORT MONITOR
  // ===========================================================================
  // Every event is stamped with the cycle count read at the clock edge that samples it. An action
  // that a task takes at a falling edge is driven by its model at the next rising edge and
  // sampled at the one after, so it lands two counts after the count read at the falling edge.
  typedef struct {
    longint unsigned at;
    txn_rsp_e        kind;
    cause_e          cause;
  } rsp_seen_t;

  typedef struct {
    longint unsigned at;
    logic            shared;
    logic            data;
  } snoop_answer_t;

  typedef struct {
    longint unsigned   at;
    logic              installed;
    logic              keep;
    logic              victim_valid;
    line_addr_t        victim;
    logic [NtcIdW-1:0] notice_id;
    thread_mask_t      marks;
  } fill_ack_t;

  typedef struct {
    longint unsigned   at;
    req_op_e           op;
    logic [FabIdW-1:0] id;
    line_addr_t        line;
  } req_seen_t;

  typedef struct {
    longint unsigned   at;
    rsp_op_e           op;
    logic [FabIdW-1:0] id;
  } l2_rsp_t;

  longint unsigned now;
  rsp_seen_t       rsp_seen[NumThreads][$];
  longint unsigned cmd_at[NumThreads];
  longint unsigned retire_at[LqDepth];
  longint unsigned notice_at[LqDepth];  // first notice since the watch was armed
  longint unsigned snoop_at;
  logic [SnpIdW-1:0] snoop_id;
  thread_mask_t    snoop_marks;
  snoop_answer_t   snoop_answer[int unsigned];
  fill_ack_t       fill_ack[line_addr_t];
  req_seen_t       reqs[$];
  l2_rsp_t         l2_rsps[$];
  line_addr_t      id_line[32];
  int unsigned     id_beats[32];
  longint unsigned first_beat_at[line_addr_t];
  longint unsigned last_beat_at[line_addr_t];
  longint unsigned store_at;

  always @(posedge clk_i) begin
    now = cycle;
    for (int r = 0; r < NumRetire; r++)
      if (tn_tb_top.ret_valid[r]) retire_at[tn_tb_top.ret_lq_id[r]] = now;
    if (tn_tb_top.ntc_valid)
      for (int i = 0; i < LqDepth; i++) if (tn_tb_top.ntc_mask[i] && notice_at[i] == 0) notice_at[i] = now;
    if (tn_tb_top.txn_rsp_valid) rsp_seen[0].push_back('{now, tn_tb_top.txn_rsp.kind, tn_tb_top.txn_rsp.cause});
    if (tn_tb_top.txn_rsp_valid_t1)
      rsp_seen[1].push_back('{now, tn_tb_top.txn_rsp_t1.kind, tn_tb_top.txn_rsp_t1.cause});
    if (tn_tb_top.txn_cmd_valid && tn_tb_top.txn_cmd_ready) cmd_at[0] = now;
    if (tn_tb_top.txn_cmd_valid_t1 && tn_tb_top.txn_cmd_ready_t1) cmd_at[1] = now;
    if (tn_tb_top.snp_valid) begin
      snoop_at = now;
      snoop_id = tn_tb_top.snp.id;
      snoop_marks = tn_tb_top.snp.marks;
    end
    if (tn_tb_top.srsp_valid) begin
      fab_srsp_t s;
      s = tn_tb_top.srsp;
      if (s.op == SRSP_SNOOP) snoop_answer[s.snp_id] = '{now, s.shared, s.data};
      else fill_ack[s.line] = '{now, s.installed, s.keep_sharer, s.victim_valid, s.victim, s.notice_id,
                                s.victim_marks};
    end
    if (tn_tb_top.req_valid) begin
      reqs.push_back('{now, tn_tb_top.req.op, tn_tb_top.req.id, line_of(tn_tb_top.req.addr)});
      id_line[tn_tb_top.req.id] = line_of(tn_tb_top.req.addr);
      id_beats[tn_tb_top.req.id] = 0;
    end
    if (tn_tb_top.rsp_valid) l2_rsps.push_back('{now, tn_tb_top.rsp.op, tn_tb_top.rsp.id});
    if (tn_tb_top.rdat_valid) begin
      logic [FabIdW-1:0] id;
      id = tn_tb_top.rdat.id;
      id_beats[id]++;
      if (id_beats[id] == 1) first_beat_at[id_line[id]] = now;
      if (id_beats[id] == 2) last_beat_at[id_line[id]] = now;
    end
    if (tn_tb_top.st_req_valid && tn_tb_top.st_req_ready) store_at = now;
  end

  function automatic void arm();
    foreach (notice_at[i]) notice_at[i] = 0;
    foreach (retire_at[i]) retire_at[i] = 0;
    for (int t = 0; t < NumThreads; t++) begin
      rsp_seen[t].delete();
      cmd_at[t] = 0;
    end
    snoop_at = 0;
    snoop_answer.delete();
    fill_ack.delete();
    reqs.delete();
    l2_rsps.delete();
    first_beat_at.delete();
    last_beat_at.delete();
    store_at = 0;
  endfunction

  // ===========================================================================
  // HELPERS
  // ===========================================================================
  function automatic string label(bit condition, string when_true, string when_false);
    return condition ? when_true : when_false;
  endfunction

  function automatic int unsigned count_kind(thread_t t, txn_rsp_e kind);
    int unsigned n;
    n = 0;
    foreach (rsp_seen[t][i]) if (rsp_seen[t][i].kind == kind) n++;
    return n;
  endfunction

  function automatic rsp_seen_t first_kind(thread_t t, txn_rsp_e kind);
    rsp_seen_t none;
    none = '{0, kind, CAUSE_NONE};
    foreach (rsp_seen[t][i]) if (rsp_seen[t][i].kind == kind) return rsp_seen[t][i];
    return none;
  endfunction

  // Responses other than the BEGIN of the round
  function automatic int unsigned ends_seen(thread_t t);
    return rsp_seen[t].size() - count_kind(t, TRSP_BEGIN);
  endfunction

  function automatic longint unsigned req_after(line_addr_t line, req_op_e op, longint unsigned from);
    foreach (reqs[i]) if (reqs[i].line == line && reqs[i].op == op && reqs[i].at > from) return reqs[i].at;
    return 0;
  endfunction

  function automatic int unsigned reqs_of(req_op_e op);
    int unsigned n;
    n = 0;
    foreach (reqs[i]) if (reqs[i].op == op) n++;
    return n;
  endfunction

  function automatic int unsigned notices_seen();
    int unsigned n;
    n = 0;
    foreach (fill_ack[line]) if (fill_ack[line].victim_valid) n++;
    return n;
  endfunction

  task automatic negedge_at(longint unsigned at, input string what);
    @(negedge clk_i);
    while (now < at) @(negedge clk_i);
    check(now == at, $sformatf("%s: the schedule passed cycle %0d before acting", what, at));
  endtask

  task automatic clear_log();
    `T.reg_write(RegErrLog, 32'h1);
  endtask

  task automatic read_log(output bit valid, output err_e cause, output thread_t thread);
    logic [31:0] value;
    `T.reg_read(RegErrLog, value);
    valid = value[0];
    cause = err_e'(value[12:8]);
    thread = value[24];
  endtask

  task automatic expect_noticed_retire(input bit expected, input thread_t t, input string what);
    bit valid;
    err_e cause;
    thread_t thread;
    read_log(valid, cause, thread);
    if (expected)
      check(valid && cause == ERR_TXN_NOTICED && thread == t,
            $sformatf("%s: ERR_LOG holds %0b/%s/thread %0d, expected ERR_TXN_NOTICED of thread %0d (the retire of a noticed transactional load)",
                      what, valid, cause.name(), thread, t));
    else
      check(!(valid && cause == ERR_TXN_NOTICED),
            $sformatf("%s: ERR_TXN_NOTICED logged, but the retire was ordered before the loss", what));
  endtask

  function automatic void set_hold(thread_t t, longint unsigned at);
    if (t == 0) `CORE.cmd_hold_until = at;
    else `CORE1.cmd_hold_until = at;
  endfunction

  task automatic settle(input thread_t t);
    for (int c = 0; c < 3000 && tn_ref_model::thread_aborting(t); c++) @(posedge clk_i);
    if (tn_ref_model::thread_active(t)) `SMT.tabort(t);
    for (int c = 0; c < 3000 && tn_ref_model::thread_aborting(t); c++) @(posedge clk_i);
    `SMT.quiet();
  endtask

  // A snoop of the line that the L2 model has serialized and holds until released
  task automatic hold_peer_write(input line_addr_t line, input string what, output bit ok);
    longint unsigned start;
    `L2.hold_snoops = 1;
    `SMT.peer_write(line);
    start = cycle;
    while (`L2.snp_queue.size() == 0 && cycle - start < 500) @(posedge clk_i);
    ok = `L2.snp_queue.size() != 0;
    check(ok, $sformatf("%s: the L2 model sent no snoop for the peer's write of %h", what, line));
  endtask

  task automatic wait_answer(input string what);
    longint unsigned start;
    start = cycle;
    while (!(snoop_at != 0 && snoop_answer.exists(snoop_id)) && cycle - start < 1000) @(posedge clk_i);
    check(snoop_at != 0 && snoop_answer.exists(snoop_id), $sformatf("%s: the snoop got no answer", what));
  endtask

  // The RDAT job that answers the line, once its first beat has left
  function automatic int started_job(line_addr_t line);
    foreach (`L2.rdat_jobs[i])
      if (`L2.rdat_jobs[i].started && id_line[`L2.rdat_jobs[i].head.id] == line) return i;
    return -1;
  endfunction

  task automatic wait_first_beat(input line_addr_t line, input string what, output bit ok);
    longint unsigned start;
    start = cycle;
    while (started_job(line) < 0 && cycle - start < 1000) @(posedge clk_i);
    ok = started_job(line) >= 0;
    check(ok, $sformatf("%s: no first beat of the answer for %h", what, line));
  endtask

  function automatic void clean_knobs();
    `L2.hold_snoops = 0;
    `L2.hold_second_beats = 0;
    `L2.hold_writes = 0;
    `L2.hold_notice_acks = 0;
    set_hold(0, 0);
    set_hold(1, 0);
  endfunction

  task automatic common_setup();
    `T.expect_clean_log = 0;
    `T.reg_write(RegPfCtrl, PfOff);
    `L2.send_stall_pct = 0;
    `L2.grant_shared_pct = 0;
    `L2.interleave = 0;
    `CORE.ack_min = 8;
    `CORE.ack_max = 12;
    `CORE1.ack_min = 8;
    `CORE1.ack_max = 12;
  endtask

  task automatic load_hit(input thread_t t, input line_addr_t line, input int unsigned offset, input string what);
    ld_kind_e kind;
    int tag;
    `SMT.load_wait(t, t, addr_of(line) + offset, kind, tag);
    check(kind == LD_HIT, $sformatf("%s: the load of %h by thread %0d answered %s", what, line, t, kind.name()));
  endtask

  function automatic int txn_load(input thread_t t, input logic [PaW-1:0] addr);
    return `CORE.load(t, addr, SIZE_8, 1, 0, 0, '0, -1, 0, 0, t);
  endfunction

  task automatic load_txn_hit(input thread_t t, input line_addr_t line, input string what);
    int tag;
    longint unsigned start;
    start = cycle;
    tag = -1;
    while (tag < 0 && cycle - start < 2000) begin
      tag = txn_load(t, addr_of(line) + 8);
      if (tag < 0) @(posedge clk_i);
    end
    while (tag >= 0 && !`CORE.result_ready(tag) && cycle - start < 4000) @(posedge clk_i);
    check(tag >= 0 && `CORE.result_ready(tag) && `CORE.result_kind[tag] == LD_HIT,
          $sformatf("%s: the transactional load of %h by thread %0d did not end as a HIT", what, line, t));
  endtask

  function automatic int unsigned held_writebacks();
    int unsigned n;
    n = 0;
    foreach (`L2.ops[i])
      if (`L2.ops[i].agent == AgentDut && `L2.ops[i].kind == OP_WRITE_BACK && `L2.ops[i].state == ST_WAIT) n++;
    return n;
  endfunction

  function automatic int unsigned held_notices();
    int unsigned n;
    n = 0;
    foreach (`L2.notice_busy[k]) if (`L2.notice_busy[k]) n++;
    return n;
  endfunction

  task automatic park_txn(input thread_t t, input line_addr_t line, input string what, output int lq);
    int tag;
    `CORE.park_next = 1;
    tag = txn_load(t, addr_of(line) + 16);
    `CORE.park_next = 0;
    lq = tag >= 0 ? `CORE.lq_of_tag(tag) : -1;
    for (int c = 0; c < 2000 && lq >= 0 && !`CORE.answered_hit(lq); c++) @(posedge clk_i);
    check(lq >= 0 && `CORE.answered_hit(lq), $sformatf("%s: the parked transactional load did not hit", what));
  endtask

  // Rounds reached at each offset of a sweep, and the check that every offset was reached
  task automatic expect_reached(input string sweep, input int unsigned reached[int]);
    string line;
    line = "";
    for (int d = -Near; d <= Near; d++) begin
      int unsigned n;
      n = reached.exists(d) ? reached[d] : 0;
      line = {line, $sformatf(" %0d:%0d", d, n)};
      check(n != 0, $sformatf("%s: no round met the event at offset %0d", sweep, d));
    end
    note($sformatf("%s: rounds per offset%s", sweep, line));
  endtask

  // ===========================================================================
  // RETIRE AND SNOOP CHECK
  // ===========================================================================
  // A transactional load of a line in E or M is parked, and a peer's SnpInvalid of the line is
  // released at a fixed cycle. Its retire is placed at -3 to +3 cycles from the snoop's check.
  // The check cycle is the cycle before the ABORT of a round whose retire comes well before the
  // snoop, and every later round whose snoop aborts must show the same distance. A retire in
  // the check cycle or before it sets R first, so the snoop aborts (conflict) in the cycle after
  // the check and the load gets no notice. A later retire finds the load noticed at the check,
  // and its own retire aborts (conflict) with ERR_TXN_NOTICED. The SnpInvalid is answered not
  // shared either way, with data when the line was M.
  int snoop_lag;

  task automatic retire_snoop_round(input thread_t t, input bit dirty, input int offset, input bit calibrate,
                                    input int unsigned n, ref int unsigned reached[int]);
    line_addr_t line;
    int lq;
    bit ok;
    longint unsigned release_at, retire_plan, check_tick, start;
    rsp_seen_t abort_rsp;
    int d;
    string what;
    line = make_line(400000 + n, 4 + n % 100);
    what = $sformatf("retire-snoop thread %0d %s line %h, offset %0d%s", t, label(dirty, "M", "E"), line, offset,
                     label(calibrate, " (calibration)", ""));
    if (dirty) `SMT.own_line(line);
    else begin
      load_hit(0, line, 0, what);
      `SMT.quiet();
    end
    clear_log();
    `SMT.tbegin(t);
    park_txn(t, line, what, lq);
    if (lq < 0) begin
      settle(t);
      return;
    end
    hold_peer_write(line, what, ok);
    arm();
    if (calibrate) begin
      `CORE.retire_now(lq);
      `T.cycles(20);
    end

    // Release at R, snoop on snp_i at R + 2, check at R + 2 + lag, retire driven two cycles ahead
    @(negedge clk_i);
    release_at = now + 6;
    retire_plan = release_at + longint'(snoop_lag + offset);
    if (calibrate) begin
      negedge_at(release_at, what);
      `L2.release_snoops();
    end else if (retire_plan < release_at) begin
      negedge_at(retire_plan, what);
      `CORE.retire_now(lq);
      negedge_at(release_at, what);
      `L2.release_snoops();
    end else begin
      negedge_at(release_at, what);
      `L2.release_snoops();
      if (retire_plan == release_at) `CORE.retire_now(lq);
      else begin
        negedge_at(retire_plan, what);
        `CORE.retire_now(lq);
      end
    end
    wait_answer(what);
    start = cycle;
    while (count_kind(t, TRSP_ABORT) == 0 && cycle - start < 200) @(posedge clk_i);
    `T.cycles(Settle);

    check(snoop_at == release_at + 2, $sformatf("%s: snoop on snp_i at %0d, planned %0d", what, snoop_at,
                                               release_at + 2));
    abort_rsp = first_kind(t, TRSP_ABORT);
    if (calibrate) begin
      check(count_kind(t, TRSP_ABORT) == 1 && abort_rsp.cause == CAUSE_CONFLICT,
            $sformatf("%s: %0d ABORTs, first with cause %s, expected one ABORT (conflict) for a snoop of an R line",
                      what, count_kind(t, TRSP_ABORT), abort_rsp.cause.name()));
      snoop_lag = int'(abort_rsp.at) - 1 - int'(snoop_at);
      check(snoop_lag > 0 && snoop_lag < 20, $sformatf("%s: snoop check %0d cycles after snp_i", what, snoop_lag));
      note($sformatf("%s: the snoop's check is %0d cycles after snp_i", what, snoop_lag));
    end else begin
      check_tick = snoop_at + snoop_lag;
      d = int'(retire_at[lq]) - int'(check_tick);
      reached[d] = reached.exists(d) ? reached[d] + 1 : 1;
      check(count_kind(t, TRSP_ABORT) == 1,
            $sformatf("%s: %0d ABORT responses, expected exactly one", what, count_kind(t, TRSP_ABORT)));
      check(abort_rsp.cause == CAUSE_CONFLICT, $sformatf("%s: abort cause %s, expected conflict", what,
                                                         abort_rsp.cause.name()));
      if (d <= 0) begin
        // Retire ordered first: the snoop sees R (Meeting on one line or resource, retire and snoop check)
        check(abort_rsp.at == check_tick + 1,
              $sformatf("%s: ABORT at %0d, expected %0d, the cycle after the snoop's check, which saw R", what,
                        abort_rsp.at, check_tick + 1));
        check(notice_at[lq] == 0, $sformatf("%s: LQ %0d noticed at %0d, but it retired at %0d, before the loss",
                                            what, lq, notice_at[lq], retire_at[lq]));
        check(snoop_answer[snoop_id].at >= abort_rsp.at,
              $sformatf("%s: the snoop answered at %0d, before its ABORT at %0d", what, snoop_answer[snoop_id].at,
                        abort_rsp.at));
      end else begin
        // Retire after the check: the load was noticed there, and its retire aborts
        check(notice_at[lq] > check_tick && notice_at[lq] <= retire_at[lq],
              $sformatf("%s: LQ %0d noticed at %0d, expected after the check at %0d and by its retire at %0d", what,
                        lq, notice_at[lq], check_tick, retire_at[lq]));
        check(abort_rsp.at == retire_at[lq] + 1,
              $sformatf("%s: ABORT at %0d, expected %0d, the cycle after the retire of the noticed load", what,
                        abort_rsp.at, retire_at[lq] + 1));
      end
      expect_noticed_retire(d > 0, t, what);
    end
    if (snoop_answer.exists(snoop_id))
      check(!snoop_answer[snoop_id].shared && snoop_answer[snoop_id].data == dirty,
            $sformatf("%s: SnpInvalid answered shared %0b data %0b, expected shared 0 data %0b", what,
                      snoop_answer[snoop_id].shared, snoop_answer[snoop_id].data, dirty));
    `L2.hold_snoops = 0;
    settle(t);
    load_hit(t, line, 8, what);
    `SMT.quiet();
  endtask

  task automatic test_retire_snoop();
    int unsigned reached[int];
    int unsigned n;
    common_setup();
    n = 0;
    for (int t = 0; t < NumThreads; t++)
      for (int dirty = 0; dirty < 2; dirty++) begin
        retire_snoop_round(thread_t'(t), dirty, 0, 1, n++, reached);
        for (int offset = -Near; offset <= Near; offset++)
          retire_snoop_round(thread_t'(t), dirty, offset, 0, n++, reached);
      end
    clean_knobs();
    expect_reached("retire-snoop", reached);
  endtask

  // ===========================================================================
  // RETIRE AND EVICTION
  // ===========================================================================
  // A set holds eight clean lines. Thread t parks a transactional load of way 0's line, and the
  // seven other lines are read after it, so that the next fill of the set evicts it. The second
  // beat of that fill is released at a fixed cycle, and the parked load's retire is placed at
  // -3 to +3 cycles from the eviction, which is the cycle before the notice of a load that is
  // still unretired there (calibration round).
  // A retire in the eviction cycle or later is the retire of a noticed load: an ABORT (conflict)
  // in the cycle after the retire, ERR_TXN_NOTICED, and the line leaves with a victim notice. A
  // retire before it sets R, so no abort follows and no victim notice names the line. The line
  // is then either still present or an R victim in the signature, and a peer's write of it must
  // abort the transaction, with cause conflict or signature hit.
  int evict_lag;  // eviction cycle after the last beat of the fill

  task automatic retire_evict_round(input thread_t t, input int offset, input bit calibrate, input int unsigned n,
                                    ref int unsigned reached[int]);
    line_addr_t lines[$];
    line_addr_t incoming;
    int unsigned set;
    int lq, tag, job;
    bit ok;
    longint unsigned release_at, beat_plan, retire_plan, evict_tick, start;
    rsp_seen_t abort_rsp;
    int d;
    string what;
    set = 8 + n % 112;
    for (int i = 0; i < NumWays; i++) lines.push_back(make_line(410000 + 16 * n + i, set));
    incoming = make_line(410000 + 16 * n + NumWays, set);
    what = $sformatf("retire-evict thread %0d set %0d, offset %0d%s", t, set, offset,
                     label(calibrate, " (calibration)", ""));
    foreach (lines[i]) load_hit(0, lines[i], 0, what);
    `SMT.quiet();
    clear_log();
    `SMT.tbegin(t);
    park_txn(t, lines[0], what, lq);
    for (int i = 1; i < NumWays; i++) load_hit(0, lines[i], 8, what);
    `T.cycles(10);
    if (lq < 0) begin
      settle(t);
      return;
    end

    `L2.hold_second_beats = 1;
    arm();
    tag = `SMT.ld(t, 0, addr_of(incoming));
    wait_first_beat(incoming, what, ok);
    @(negedge clk_i);
    release_at = now + 6;
    beat_plan = release_at + 1;  // sent at the edge that reads this count, sampled one later
    job = started_job(incoming);
    if (job >= 0) `L2.rdat_jobs[job].hold_until = beat_plan - 1;
    `L2.hold_second_beats = 0;
    retire_plan = calibrate ? beat_plan + 40 : beat_plan + longint'(evict_lag + offset - 2);
    if (retire_plan <= now) begin
      fail($sformatf("%s: the retire cannot be placed %0d cycles from the eviction", what, offset));
      retire_plan = now + 1;
    end
    negedge_at(retire_plan, what);
    `CORE.retire_now(lq);
    start = cycle;
    while (!(fill_ack.exists(incoming) && `CORE.result_ready(tag)) && cycle - start < 2000) @(posedge clk_i);
    `T.cycles(Settle);

    check(last_beat_at.exists(incoming) && last_beat_at[incoming] == beat_plan,
          $sformatf("%s: the last beat came at %0d, planned %0d", what,
                    last_beat_at.exists(incoming) ? last_beat_at[incoming] : 0, beat_plan));
    check(fill_ack.exists(incoming), $sformatf("%s: no fill acknowledgement for %h", what, incoming));
    abort_rsp = first_kind(t, TRSP_ABORT);
    if (calibrate) begin
      check(fill_ack.exists(incoming) && fill_ack[incoming].victim_valid && fill_ack[incoming].victim == lines[0],
            $sformatf("%s: the fill did not evict way 0's line %h with a victim notice, so the sweep has no aim", what,
                      lines[0]));
      check(notice_at[lq] != 0, $sformatf("%s: the unretired load of the victim got no notice", what));
      evict_lag = int'(notice_at[lq]) - 1 - int'(beat_plan);
      note($sformatf("%s: the eviction is %0d cycles after the last beat", what, evict_lag));
      check(count_kind(t, TRSP_ABORT) == 1 && abort_rsp.cause == CAUSE_CONFLICT,
            $sformatf("%s: the retire of the noticed load gave %0d ABORTs, first cause %s", what,
                      count_kind(t, TRSP_ABORT), abort_rsp.cause.name()));
    end else begin
      evict_tick = beat_plan + evict_lag;
      d = int'(retire_at[lq]) - int'(evict_tick);
      reached[d] = reached.exists(d) ? reached[d] + 1 : 1;
      if (d >= 0) begin
        // The eviction came first, or met the retire (Meetings of the two threads, eviction and a retire)
        check(fill_ack.exists(incoming) && fill_ack[incoming].victim_valid && fill_ack[incoming].victim == lines[0],
              $sformatf("%s: the victim notice names %h, expected way 0's line %h, which was not R at its eviction",
                        what, fill_ack.exists(incoming) ? fill_ack[incoming].victim : '0, lines[0]));
        check(count_kind(t, TRSP_ABORT) == 1 && abort_rsp.cause == CAUSE_CONFLICT,
              $sformatf("%s: %0d ABORTs, first cause %s, expected one ABORT (conflict) for the retire of a noticed load",
                        what, count_kind(t, TRSP_ABORT), abort_rsp.cause.name()));
        check(abort_rsp.at == retire_at[lq] + 1,
              $sformatf("%s: ABORT at %0d, expected %0d, the cycle after the retire", what, abort_rsp.at,
                        retire_at[lq] + 1));
        if (d > 0)
          check(notice_at[lq] > evict_tick && notice_at[lq] <= retire_at[lq],
                $sformatf("%s: LQ %0d noticed at %0d, expected after the eviction at %0d and by its retire at %0d",
                          what, lq, notice_at[lq], evict_tick, retire_at[lq]));
        expect_noticed_retire(1, t, what);
      end else begin
        bit gone;
        cause_e want;
        // R was set before the eviction point: the line never leaves unlisted
        check(count_kind(t, TRSP_ABORT) == 0, $sformatf("%s: the retire before the eviction aborted with cause %s",
                                                        what, abort_rsp.cause.name()));
        check(notice_at[lq] == 0, $sformatf("%s: LQ %0d noticed at %0d after retiring at %0d", what, lq,
                                            notice_at[lq], retire_at[lq]));
        gone = !(fill_ack.exists(incoming) && fill_ack[incoming].victim_valid);
        check(!(fill_ack.exists(incoming) && fill_ack[incoming].victim_valid && fill_ack[incoming].victim == lines[0]),
              $sformatf("%s: a victim notice named %h, a line in the read set of thread %0d", what, lines[0], t));
        expect_noticed_retire(0, t, what);
        want = gone ? CAUSE_SIGNATURE : CAUSE_CONFLICT;
        `SMT.peer_write(lines[0]);
        start = cycle;
        while (count_kind(t, TRSP_ABORT) == 0 && cycle - start < 2000) @(posedge clk_i);
        abort_rsp = first_kind(t, TRSP_ABORT);
        check(count_kind(t, TRSP_ABORT) != 0 && abort_rsp.cause == want,
              $sformatf("%s: the peer's write of the read-set line %s gave %0d ABORTs, cause %s, expected %s", what,
                        label(gone, "(an R victim)", "(still present)"), count_kind(t, TRSP_ABORT),
                        abort_rsp.cause.name(), want.name()));
      end
    end
    settle(t);
  endtask

  task automatic test_retire_evict();
    int unsigned reached[int];
    int unsigned n;
    common_setup();
    n = 0;
    for (int t = 0; t < NumThreads; t++) begin
      retire_evict_round(thread_t'(t), 0, 1, n++, reached);
      for (int round = 0; round < 2; round++)
        for (int offset = -Near; offset <= Near; offset++) retire_evict_round(thread_t'(t), offset, 0, n++, reached);
    end
    clean_knobs();
    expect_reached("retire-evict", reached);
  endtask

  // ===========================================================================
  // INSTALLS BACK TO BACK
  // ===========================================================================
  // Two fills into two full sets A and B land with their last beats 1 to 3 cycles apart, in
  // either order, while the L2 model holds seven of the eight writeback or notice entries. The
  // two victims are both dirty (one writeback entry left), both clean (one notice entry left),
  // dirty and clean (one of each left), or a clean line of A in S with an Upgrade in flight and a
  // clean victim of B (one notice entry left).
  // With one entry for two victims, exactly one fill lands until the L2 acknowledges an entry.
  // The two kinds of entry do not share, so a dirty and a clean victim both land. A clean victim
  // with an Upgrade in flight is evicted with no notice and takes no notice entry, so B lands
  // too, and the grant is then acknowledged not installed with keep-sharer and sent again as
  // ReadUnique with the Upgrade's id (Fills, victims and writebacks).
  typedef enum int unsigned {
    CHAIN_DIRTY,
    CHAIN_CLEAN,
    CHAIN_MIXED,
    CHAIN_UPGRADE
  } chain_e;

  // Seven entries of one kind held at the L2 model: seven dirty victims of seven sets whose
  // WriteBacks wait, or seven clean victims of one set whose notice acknowledgements wait
  task automatic hold_entries(input bit dirty, input int unsigned base, input string what);
    longint unsigned start;
    if (dirty) begin
      for (int s = 0; s < 7; s++)
        for (int i = 0; i < NumWays; i++) `SMT.st(0, addr_of(make_line(base + 16 * s + i, 100 + s)));
      `SMT.quiet();
      `L2.hold_writes = 1;
      for (int s = 0; s < 7; s++) void'(`SMT.ld(0, s % 2, addr_of(make_line(base + 16 * s + NumWays, 100 + s))));
      start = cycle;
      while (held_writebacks() < 7 && cycle - start < 3000) @(posedge clk_i);
      check(held_writebacks() == 7, $sformatf("%s: %0d WriteBacks held, expected 7", what, held_writebacks()));
    end else begin
      for (int i = 0; i < NumWays; i++) load_hit(0, make_line(base + 200 + i, 108), 0, what);
      start = cycle;
      while ((held_notices() != 0 || `CORE.outstanding() != 0) && cycle - start < 3000) @(posedge clk_i);
      `L2.hold_notice_acks = 1;
      for (int i = 0; i < 7; i++) load_hit(0, make_line(base + 300 + i, 108), 0, what);
      start = cycle;
      while (held_notices() < 7 && cycle - start < 3000) @(posedge clk_i);
      check(held_notices() == 7, $sformatf("%s: %0d victim notices held, expected 7", what, held_notices()));
    end
    for (int c = 0; c < 3000 && `CORE.outstanding() != 0; c++) @(posedge clk_i);
  endtask

  task automatic chain_round(input chain_e kind, input int gap, input int unsigned n, ref int unsigned reached[int]);
    line_addr_t a_lines[$];
    line_addr_t b_lines[$];
    line_addr_t a_in, b_in, upgraded;
    int unsigned a_set, b_set, base;
    int job;
    bit ok;
    longint unsigned release_at, a_beat, b_beat, start, upgrade_at;
    logic [FabIdW-1:0] upgrade_id;
    int landed;
    string what;
    base = 420000 + 1000 * n;
    a_set = 20 + 2 * (n % 40);
    b_set = a_set + 1;
    what = $sformatf("install chain %s, B's last beat %0d cycles after A's", kind.name(), gap);
    for (int i = 0; i < NumWays; i++) begin
      a_lines.push_back(make_line(base + i, a_set));
      b_lines.push_back(make_line(base + 16 + i, b_set));
    end
    a_in = make_line(base + NumWays, a_set);
    b_in = make_line(base + 16 + NumWays, b_set);
    upgraded = a_lines[0];

    // The sets are filled before any entry is held
    arm();
    foreach (a_lines[i]) begin
      if (kind inside {CHAIN_DIRTY, CHAIN_MIXED}) `SMT.st(0, addr_of(a_lines[i]));
      else if (kind == CHAIN_UPGRADE && i == 0) begin
        `L2.grant_shared_pct = 100;
        load_hit(0, a_lines[i], 0, what);
        `L2.grant_shared_pct = 0;
      end else load_hit(0, a_lines[i], 0, what);
    end
    foreach (b_lines[i]) begin
      if (kind == CHAIN_DIRTY) `SMT.st(0, addr_of(b_lines[i]));
      else load_hit(0, b_lines[i], 0, what);
    end
    `SMT.quiet();
    if (kind == CHAIN_UPGRADE) begin
      // Way 0's line is read again last but one, so the seven others are newer than it
      for (int i = 1; i < NumWays; i++) load_hit(0, a_lines[i], 8, what);
      check(`L2.dut_of(upgraded) == MESI_S, $sformatf("%s: the line %h is %s at the L2, expected S", what, upgraded,
                                                      mesi_name(`L2.dut_of(upgraded))));
    end

    arm();
    if (kind inside {CHAIN_DIRTY, CHAIN_MIXED}) hold_entries(1, base + 100, what);
    if (kind inside {CHAIN_CLEAN, CHAIN_MIXED, CHAIN_UPGRADE}) hold_entries(0, base + 100, what);
    upgrade_at = 0;
    upgrade_id = '0;
    if (kind == CHAIN_UPGRADE) begin
      `L2.latency_min = 600;
      `L2.latency_max = 600;
      `SMT.st(0, addr_of(upgraded) + 8);
      start = cycle;
      while (req_after(upgraded, REQ_UPGRADE, 0) == 0 && cycle - start < 500) @(posedge clk_i);
      `L2.latency_min = 15;
      `L2.latency_max = 60;
      upgrade_at = req_after(upgraded, REQ_UPGRADE, 0);
      check(upgrade_at != 0, $sformatf("%s: the store to %h in S sent no Upgrade", what, upgraded));
      foreach (reqs[i]) if (reqs[i].op == REQ_UPGRADE && reqs[i].line == upgraded) upgrade_id = reqs[i].id;
    end

    // Both first beats, then the second beats at the planned cycles
    `L2.hold_second_beats = 1;
    void'(`SMT.ld(0, 0, addr_of(a_in)));
    void'(`SMT.ld(0, 1, addr_of(b_in)));
    wait_first_beat(a_in, what, ok);
    wait_first_beat(b_in, what, ok);
    @(negedge clk_i);
    release_at = now + 6;
    a_beat = gap > 0 ? release_at : release_at + longint'(-gap);
    b_beat = gap > 0 ? release_at + longint'(gap) : release_at;
    job = started_job(a_in);
    if (job >= 0) `L2.rdat_jobs[job].hold_until = a_beat - 1;
    job = started_job(b_in);
    if (job >= 0) `L2.rdat_jobs[job].hold_until = b_beat - 1;
    `L2.hold_second_beats = 0;
    `T.cycles(200);

    check(last_beat_at.exists(a_in) && last_beat_at.exists(b_in) &&
          int'(last_beat_at[b_in]) - int'(last_beat_at[a_in]) == gap,
          $sformatf("%s: last beats at %0d and %0d, planned %0d apart", what,
                    last_beat_at.exists(a_in) ? last_beat_at[a_in] : 0,
                    last_beat_at.exists(b_in) ? last_beat_at[b_in] : 0, gap));
    landed = int'(fill_ack.exists(a_in)) + int'(fill_ack.exists(b_in));
    case (kind)
      CHAIN_DIRTY: begin
        check(landed == 1, $sformatf("%s: %0d of two fills landed with one writeback entry free", what, landed));
        check(held_writebacks() == WbDepth, $sformatf("%s: %0d WriteBacks held, expected %0d", what,
                                                      held_writebacks(), WbDepth));
      end
      CHAIN_CLEAN: begin
        check(landed == 1, $sformatf("%s: %0d of two fills landed with one notice entry free", what, landed));
        check(held_notices() == NtcDepth, $sformatf("%s: %0d victim notices held, expected %0d", what,
                                                    held_notices(), NtcDepth));
      end
      CHAIN_MIXED: begin
        check(landed == 2, $sformatf("%s: %0d of two fills landed with a writeback and a notice entry free", what,
                                     landed));
        check(held_writebacks() == WbDepth && held_notices() == NtcDepth,
              $sformatf("%s: %0d WriteBacks and %0d victim notices held, expected eight of each", what,
                        held_writebacks(), held_notices()));
      end
      default: begin
        // B's victim needs the last notice entry, which A's victim never takes. A may still wait
        // for an entry behind B, so only A's landing first requires both.
        check(fill_ack.exists(b_in) || (gap < 0 && fill_ack.exists(a_in)),
              $sformatf("%s: B's fill did not land with one notice entry free", what));
        if (gap > 0)
          check(landed == 2 || (fill_ack.exists(a_in) && fill_ack[a_in].victim_valid),
                $sformatf("%s: %0d of two fills landed, and A's victim took no notice entry", what, landed));
      end
    endcase

    `L2.hold_writes = 0;
    `L2.hold_notice_acks = 0;
    start = cycle;
    while (!(fill_ack.exists(a_in) && fill_ack.exists(b_in)) && cycle - start < 3000) @(posedge clk_i);
    check(fill_ack.exists(a_in) && fill_ack.exists(b_in), $sformatf("%s: a fill never landed after the release", what));
    if (kind != CHAIN_UPGRADE) reached[gap] = reached.exists(gap) ? reached[gap] + 1 : 1;
    else if (fill_ack.exists(a_in) && fill_ack[a_in].victim_valid) begin
      check(fill_ack[a_in].victim != upgraded, $sformatf("%s: a victim notice named %h, whose Upgrade is in flight",
                                                         what, upgraded));
      note($sformatf("%s: A's fill evicted %h, not the Upgrade's line", what, fill_ack[a_in].victim));
    end else if (fill_ack.exists(a_in)) begin
      longint unsigned unique_at;
      // A's victim was the Upgrade's line, evicted with no notice
      reached[gap] = reached.exists(gap) ? reached[gap] + 1 : 1;
      start = cycle;
      while (!(fill_ack.exists(upgraded) && req_after(upgraded, REQ_READ_UNIQUE, upgrade_at) != 0) &&
             cycle - start < 3000)
        @(posedge clk_i);
      check(fill_ack.exists(upgraded) && !fill_ack[upgraded].installed && fill_ack[upgraded].keep,
            $sformatf("%s: the grant of the evicted line %h was not acknowledged not installed with keep-sharer", what,
                      upgraded));
      unique_at = req_after(upgraded, REQ_READ_UNIQUE, upgrade_at);
      check(unique_at != 0, $sformatf("%s: no ReadUnique of %h after its grant", what, upgraded));
      foreach (reqs[i])
        if (reqs[i].op == REQ_READ_UNIQUE && reqs[i].line == upgraded && reqs[i].at == unique_at)
          check(reqs[i].id == upgrade_id, $sformatf("%s: ReadUnique id %0d, the Upgrade had %0d", what, reqs[i].id,
                                                    upgrade_id));
    end
    `SMT.quiet();
    `T.sweep({a_lines, b_lines, a_in, b_in});
    `SMT.quiet();
  endtask

  task automatic test_install_chain();
    chain_e kinds[4] = '{CHAIN_DIRTY, CHAIN_CLEAN, CHAIN_MIXED, CHAIN_UPGRADE};
    int unsigned n;
    common_setup();
    `L2.req_stall_pct = 0;
    n = 0;
    foreach (kinds[k]) begin
      int unsigned reached[int];
      string line;
      for (int gap = -Near; gap <= Near; gap++)
        if (gap != 0) chain_round(kinds[k], gap, n++, reached);
      line = "";
      for (int gap = -Near; gap <= Near; gap++) begin
        int unsigned got;
        if (gap == 0) continue;
        got = reached.exists(gap) ? reached[gap] : 0;
        line = {line, $sformatf(" %0d:%0d", gap, got)};
        check(got != 0, $sformatf("install chain %s: no round reached a gap of %0d", kinds[k].name(), gap));
      end
      note($sformatf("install chain %s: rounds per gap%s", kinds[k].name(), line));
    end
    clean_knobs();
  endtask

  // ===========================================================================
  // COMMIT OR ABORT AND SNOOP CHECK
  // ===========================================================================
  // Thread t holds a read-set line, present or evicted, and a peer's SnpInvalid of it is
  // released at a fixed cycle. TEND or TABORT is taken -3 to +3 cycles from the snoop's check. An
  // evicted line is in the signature with CTRL.RS_EXT clear, and marked at the L2 with it set.
  // Decision before the check: the snoop sees the pulse applied and aborts nothing (COMMIT, or
  // one ABORT with cause explicit). In the check cycle the snoop's conflict wins and answers the
  // command, with the snoop's cause (conflict, or signature hit for an unmarked evicted line,
  // which outranks explicit). After the check the snoop aborts in the cycle after it. A TEND
  // taken in the check cycle is answered by that ABORT, and a command taken after the check is
  // answered ILLEGAL, because the abort waits for its acknowledgement.
  int decision_lag;

  task automatic wait_rs_idle(input thread_t t, input string what);
    logic [31:0] value;
    longint unsigned start;
    start = cycle;
    do begin
      `T.cycles(4);
      `T.reg_read(t == 0 ? RegTxnStatus : RegTxnStatus1, value);
    end while (value[13:12] != 2'(RS_IDLE) && cycle - start < 4000);
    check(value[13:12] == 2'(RS_IDLE), $sformatf("%s: RS_STATE of thread %0d stays %0d", what, t, value[13:12]));
  endtask

  task automatic decision_round(input thread_t t, input bit explicit_abort, input bit absent, input bit rs,
                                input int offset, input bit calibrate, input int unsigned n,
                                ref int unsigned reached[int]);
    line_addr_t lines[$];
    line_addr_t line;
    int parked[$];
    int unsigned set;
    int victim;
    bit ok;
    longint unsigned release_at, decide_at, check_tick, start;
    logic [LqDepth-1:0] mask;
    rsp_seen_t rsp;
    cause_e snoop_cause;
    int d;
    int wait_time;
    string what;
    set = 2 + n % 120;
    what = $sformatf("decision-snoop thread %0d %s, %s line, RS_EXT %0b, offset %0d%s", t,
                     label(explicit_abort, "TABORT", "TEND"), label(absent, "evicted", "present"), rs, offset,
                     label(calibrate, " (calibration)", ""));
    if (rs) wait_rs_idle(t, what);
    for (int i = 0; i <= NumWays; i++) lines.push_back(make_line(430000 + 16 * n + i, set));
    line = lines[0];
    if (!absent) begin
      load_hit(0, line, 0, what);
      `SMT.quiet();
    end
    clear_log();
    `SMT.tbegin(t);
    if (!absent) begin
      `SMT.make_r(t, line);
    end else begin
      // Eight read-set lines fill the set, a parked plain load on each, and a ninth evicts one
      for (int i = 0; i < NumWays; i++) `SMT.make_r(t, lines[i]);
      for (int i = 0; i < NumWays; i++) begin
        int lq;
        `SMT.park(t, addr_of(lines[i]) + 24, lq);
        parked.push_back(lq);
      end
      load_txn_hit(t, lines[NumWays], what);
      `T.cycles(20);
      victim = -1;
      mask = '0;
      foreach (parked[i]) if (parked[i] >= 0) begin
        if (`CORE.lq[parked[i]].noticed && victim < 0) victim = i;
        mask[parked[i]] = 1'b1;
      end
      `CORE.squash(mask);
      `T.cycles(10);
      check(victim >= 0, $sformatf("%s: no read-set line left the set", what));
      if (victim < 0) begin
        settle(t);
        return;
      end
      line = lines[victim];
    end
    hold_peer_write(line, what, ok);
    arm();

    // A TEND with nothing to drain decides its commit in the cycle after it is taken, and a
    // TABORT in the cycle it is taken
    wait_time = explicit_abort ? 0 : 1;
    @(negedge clk_i);
    release_at = now + 6;
    decide_at = release_at + longint'(2 + decision_lag + offset);
    if (!calibrate) begin
      set_hold(t, decide_at - 1 - wait_time);
      fork
        begin
          txn_rsp_t answer;
          `SMT.cmd(t, explicit_abort ? TCMD_ABORT : TCMD_END, answer);
        end
      join_none
    end
    negedge_at(release_at, what);
    `L2.release_snoops();
    wait_answer(what);
    start = cycle;
    while (ends_seen(t) < (calibrate || offset <= wait_time ? 1 : 2) && cycle - start < 400) @(posedge clk_i);
    `T.cycles(Settle);
    set_hold(t, 0);

    snoop_cause = absent && !rs ? CAUSE_SIGNATURE : CAUSE_CONFLICT;
    if (absent && rs)
      check(snoop_marks[t], $sformatf("%s: the snoop carries marks %b, expected thread %0d's", what, snoop_marks, t));
    check(snoop_at == release_at + 2, $sformatf("%s: snoop on snp_i at %0d, planned %0d", what, snoop_at,
                                               release_at + 2));
    rsp = first_kind(t, TRSP_ABORT);
    if (calibrate) begin
      check(count_kind(t, TRSP_ABORT) == 1 && rsp.cause == snoop_cause,
            $sformatf("%s: %0d ABORTs, first cause %s, expected one ABORT with cause %s", what,
                      count_kind(t, TRSP_ABORT), rsp.cause.name(), snoop_cause.name()));
      decision_lag = int'(rsp.at) - 1 - int'(snoop_at);
      note($sformatf("%s: the snoop's check is %0d cycles after snp_i", what, decision_lag));
    end else begin
      check_tick = snoop_at + decision_lag;
      d = int'(cmd_at[t]) + wait_time - int'(check_tick);
      reached[d] = reached.exists(d) ? reached[d] + 1 : 1;
      check(cmd_at[t] + wait_time == decide_at,
            $sformatf("%s: the command was taken at %0d, planned %0d", what, cmd_at[t], decide_at - wait_time));
      if (d < 0) begin
        // The snoop sees the pulse applied: R, the signature and TRACK read clear
        if (explicit_abort)
          check(count_kind(t, TRSP_ABORT) == 1 && rsp.cause == CAUSE_EXPLICIT && rsp.at == cmd_at[t] + 1,
                $sformatf("%s: %0d ABORTs, first cause %s at %0d, expected one ABORT (explicit) at %0d", what,
                          count_kind(t, TRSP_ABORT), rsp.cause.name(), rsp.at, cmd_at[t] + 1));
        else begin
          check(count_kind(t, TRSP_ABORT) == 0, $sformatf("%s: a snoop after the commit decision aborted (%s)", what,
                                                          rsp.cause.name()));
          check(count_kind(t, TRSP_COMMIT) == 1 && first_kind(t, TRSP_COMMIT).at == decide_at + 1,
                $sformatf("%s: %0d COMMITs, first at %0d, expected one at %0d", what, count_kind(t, TRSP_COMMIT),
                          first_kind(t, TRSP_COMMIT).at, decide_at + 1));
        end
      end else begin
        // The conflict wins over the decision of its own cycle, and a command taken once the
        // abort is decided finds it waiting for its acknowledgement
        check(count_kind(t, TRSP_ABORT) == 1 && rsp.cause == snoop_cause && rsp.at == check_tick + 1,
              $sformatf("%s: %0d ABORTs, first cause %s at %0d, expected one ABORT with cause %s at %0d", what,
                        count_kind(t, TRSP_ABORT), rsp.cause.name(), rsp.at, snoop_cause.name(), check_tick + 1));
        check(count_kind(t, TRSP_COMMIT) == 0, $sformatf("%s: COMMIT with a snoop conflict at or before the decision",
                                                         what));
        if (cmd_at[t] <= check_tick)
          check(ends_seen(t) == 1, $sformatf("%s: %0d responses, expected the one ABORT answering the command", what,
                                             ends_seen(t)));
        else
          check(ends_seen(t) == 2 && count_kind(t, TRSP_ILLEGAL) == 1 &&
                first_kind(t, TRSP_ILLEGAL).at == cmd_at[t] + 1,
                $sformatf("%s: %0d responses, %0d ILLEGAL, expected the command answered ILLEGAL at %0d", what,
                          ends_seen(t), count_kind(t, TRSP_ILLEGAL), cmd_at[t] + 1));
      end
    end
    if (snoop_answer.exists(snoop_id))
      check(!snoop_answer[snoop_id].shared && !snoop_answer[snoop_id].data,
            $sformatf("%s: SnpInvalid answered shared %0b data %0b, expected neither", what,
                      snoop_answer[snoop_id].shared, snoop_answer[snoop_id].data));
    `L2.hold_snoops = 0;
    settle(t);
  endtask

  task automatic test_decision_snoop();
    int unsigned n;
    common_setup();
    n = 0;
    for (int absent = 0; absent < 2; absent++)
      for (int rs = 0; rs < 2; rs++) begin
        `T.reg_write(RegCtrl, rs ? CtrlRsExt : CtrlPlain);
        for (int t = 0; t < NumThreads; t++) begin
          int unsigned calibration[int];
          decision_round(thread_t'(t), 0, absent, rs, 0, 1, n++, calibration);
          for (int kind = 0; kind < 2; kind++) begin
            int unsigned reached[int];
            for (int offset = -Near; offset <= Near; offset++)
              decision_round(thread_t'(t), kind, absent, rs, offset, 0, n++, reached);
            expect_reached($sformatf("decision-snoop thread %0d %s, %s line, RS_EXT %0d", t,
                                     label(kind, "TABORT", "TEND"), label(absent, "evicted", "present"), rs), reached);
          end
        end
      end
    `T.reg_write(RegCtrl, CtrlPlain);
    clean_knobs();
  endtask

  // ===========================================================================
  // STORE DRAIN AND SNOOP OR EVICTION
  // ===========================================================================
  // A store of thread t to a line in E and a peer's SnpInvalid of the line, or a fill that evicts
  // it, placed at cycles from -4 to +8 of the store's acceptance. The S pipe orders the drain and
  // the snoop, and the fill's victim choice orders the drain and the eviction. The order shows at
  // the ports: a snoop after the drain answers with data, and an eviction after it leaves as a
  // WriteBack, while a snoop or eviction first takes the clean line and the store asks for
  // ownership again. Either way the store is never lost (the L2 image and every later load are
  // checked against the reference model), and the sweep must see both orders, so that it crosses
  // the cycle in which they meet.
  task automatic drain_snoop_round(input thread_t t, input int offset, input int unsigned n, ref int unsigned orders[int]);
    line_addr_t line;
    bit ok;
    longint unsigned store_plan, release_at;
    string what;
    line = make_line(440000 + n, 3 + n % 120);
    what = $sformatf("drain-snoop thread %0d, snoop %0d cycles after the store", t, offset);
    load_hit(0, line, 0, what);
    `SMT.quiet();
    check(`L2.dut_of(line) == MESI_E, $sformatf("%s: line %h is %s, expected E", what, line,
                                                mesi_name(`L2.dut_of(line))));
    hold_peer_write(line, what, ok);
    arm();
    @(negedge clk_i);
    store_plan = now + 8;
    release_at = store_plan + longint'(offset);
    if (offset < 0) begin
      negedge_at(release_at, what);
      `L2.release_snoops();
      negedge_at(store_plan, what);
      `SMT.st(t, addr_of(line) + 24);
    end else begin
      negedge_at(store_plan, what);
      `SMT.st(t, addr_of(line) + 24);
      if (offset == 0) `L2.release_snoops();
      else begin
        negedge_at(release_at, what);
        `L2.release_snoops();
      end
    end
    wait_answer(what);
    `SMT.fence(t, what);
    `SMT.quiet();
    check(store_at == store_plan + 2, $sformatf("%s: store taken at %0d, planned %0d", what, store_at, store_plan + 2));
    check(snoop_at == release_at + 2, $sformatf("%s: snoop at %0d, planned %0d", what, snoop_at, release_at + 2));
    if (snoop_answer.exists(snoop_id)) begin
      check(!snoop_answer[snoop_id].shared, $sformatf("%s: SnpInvalid answered shared", what));
      orders[offset] = snoop_answer[snoop_id].data;
      if (!snoop_answer[snoop_id].data)
        check(req_after(line, REQ_READ_UNIQUE, snoop_at) != 0,
              $sformatf("%s: the snoop took the clean line first, and the store asked for no ownership after it",
                        what));
    end
    void'(`L2.submit(OP_PEER_READ, 2, line, '0, '0));
    `SMT.quiet();
    check(!tn_ref_model::has_pending(line), $sformatf("%s: the store to %h never reached the L2", what, line));
    for (int r = 0; r < NumThreads; r++) load_hit(thread_t'(r), line, 24, what);
    `SMT.quiet();
  endtask

  task automatic drain_evict_round(input thread_t t, input int offset, input int unsigned n, ref int unsigned orders[int]);
    line_addr_t lines[$];
    line_addr_t incoming;
    int unsigned set;
    int job, tag;
    bit ok;
    longint unsigned store_plan, beat_plan, start, writeback_at;
    string what;
    set = 3 + n % 120;
    for (int i = 0; i < NumWays; i++) lines.push_back(make_line(450000 + 16 * n + i, set));
    incoming = make_line(450000 + 16 * n + NumWays, set);
    what = $sformatf("drain-evict thread %0d, last fill beat %0d cycles after the store", t, offset);
    foreach (lines[i]) load_hit(0, lines[i], 0, what);
    `SMT.quiet();
    arm();
    `L2.hold_second_beats = 1;
    tag = `SMT.ld(0, 1, addr_of(incoming));
    wait_first_beat(incoming, what, ok);
    @(negedge clk_i);
    store_plan = now + 8;
    beat_plan = store_plan + longint'(2 + offset);
    job = started_job(incoming);
    if (job >= 0) `L2.rdat_jobs[job].hold_until = beat_plan - 1;
    `L2.hold_second_beats = 0;
    negedge_at(store_plan, what);
    `SMT.st(t, addr_of(lines[0]) + 40);
    start = cycle;
    while (!fill_ack.exists(incoming) && cycle - start < 2000) @(posedge clk_i);
    `SMT.fence(t, what);
    `SMT.quiet();
    check(store_at == store_plan + 2, $sformatf("%s: store taken at %0d, planned %0d", what, store_at, store_plan + 2));
    check(last_beat_at.exists(incoming) && last_beat_at[incoming] == beat_plan,
          $sformatf("%s: last beat at %0d, planned %0d", what, last_beat_at.exists(incoming) ? last_beat_at[incoming] : 0,
                    beat_plan));
    if (fill_ack.exists(incoming)) begin
      bit evicted_first;
      evicted_first = fill_ack[incoming].victim_valid && fill_ack[incoming].victim == lines[0];
      orders[offset] = !evicted_first;
      writeback_at = req_after(lines[0], REQ_WRITE_BACK, 0);
      if (evicted_first)
        check(req_after(lines[0], REQ_READ_UNIQUE, fill_ack[incoming].at) != 0,
              $sformatf("%s: the eviction took the clean line first, and the store asked for no ownership after it",
                        what));
      else if (!fill_ack[incoming].victim_valid)
        check(writeback_at != 0, $sformatf("%s: the fill left no victim notice and no WriteBack of the written line",
                                           what));
    end else check(0, $sformatf("%s: the fill never landed", what));
    void'(`L2.submit(OP_PEER_READ, 2, lines[0], '0, '0));
    `SMT.quiet();
    check(!tn_ref_model::has_pending(lines[0]), $sformatf("%s: the store to %h never reached the L2", what, lines[0]));
    for (int r = 0; r < NumThreads; r++) load_hit(thread_t'(r), lines[0], 40, what);
    `SMT.quiet();
  endtask

  // Both orders seen, and the offsets where they meet
  function automatic void expect_orders(string sweep, int unsigned orders[int]);
    string line;
    bit seen[2];
    line = "";
    seen = '{0, 0};
    foreach (orders[o]) begin
      seen[orders[o]] = 1;
      line = {line, $sformatf(" %0d:%s", o, orders[o] ? "drain" : "other")};
    end
    note($sformatf("%s: first in each round%s", sweep, line));
    check(seen[0] && seen[1], $sformatf("%s: the sweep saw only one order, so it never met the drain", sweep));
  endfunction

  task automatic test_drain_snoop();
    int unsigned n;
    common_setup();
    n = 0;
    for (int t = 0; t < NumThreads; t++) begin
      int unsigned orders[int];
      for (int offset = -4; offset <= 8; offset++) drain_snoop_round(thread_t'(t), offset, n++, orders);
      expect_orders($sformatf("drain-snoop thread %0d", t), orders);
    end
    clean_knobs();
  endtask

  task automatic test_drain_evict();
    int unsigned n;
    common_setup();
    n = 0;
    for (int t = 0; t < NumThreads; t++) begin
      int unsigned orders[int];
      for (int offset = -4; offset <= 8; offset++) drain_evict_round(thread_t'(t), offset, n++, orders);
      expect_orders($sformatf("drain-evict thread %0d", t), orders);
    end
    clean_knobs();
  endtask

endmodule
