`include "tn_tb_test.svh"

module tn_tb_judge_tests
  import tn_pkg::*;
  import tn_tb_pkg::*;
(
  input logic clk_i
);

`define CORE tn_tb_top.u_core
`define L2 tn_tb_top.u_l2
`define T tn_tb_top.u_tests
`define SMT tn_tb_top.u_smt_tests
`define ERR tn_tb_top.u_err_tests

  `TN_TEST("judge_uncorr_sets", test_uncorr_sets())
  `TN_TEST("judge_flags_uncached_begin", test_flags_uncached_begin())
  `TN_TEST("judge_flags_miss_begin", test_flags_miss_begin())
  `TN_TEST("judge_flags_susp_txn_begin", test_flags_susp_txn_begin())
  `TN_TEST("judge_uncached_no_train", test_uncached_no_train())

  // ===========================================================================
  // PORT MONITORS
  // ===========================================================================
  longint unsigned ld_taken_at[NumLdPorts];  // last load with txn and susp taken on the port
  longint unsigned begin_taken_at;            // last TBEGIN of thread 0 taken
  int unsigned     cacheable_reads[line_addr_t];

  always @(posedge clk_i) begin
    for (int p = 0; p < NumLdPorts; p++)
      if (tn_tb_top.ld_req_valid[p] && tn_tb_top.ld_req_ready[p] && tn_tb_top.ld_req[p].txn
          && tn_tb_top.ld_req[p].susp)
        ld_taken_at[p] <= cycle;
    if (tn_tb_top.txn_cmd_valid && tn_tb_top.txn_cmd_ready && tn_tb_top.txn_cmd.cmd == TCMD_BEGIN)
      begin_taken_at <= cycle;
    if (tn_tb_top.req_valid && tn_tb_top.req.op inside {REQ_READ_SHARED, REQ_READ_UNIQUE})
      cacheable_reads[tn_tb_top.req.addr[PaW-1:OffW]]++;
  end

  // Waits for a queued load's final answer and returns its cycle
  task automatic answer_of(input int tag, output longint unsigned at, input int unsigned timeout = 5000);
    longint unsigned start;
    start = cycle;
    while (!`CORE.result_ready(tag) && cycle - start < timeout) @(posedge clk_i);
    check(`CORE.result_ready(tag), $sformatf("load %0d got no final answer", tag));
    at = cycle;
  endtask

  // ===========================================================================
  // UNCORRECTABLE ERROR IN A READ OR WRITE SET, FOUND BY ANY LOAD
  // ===========================================================================
  // Thread 0 holds the line as R (a retired transactional load of another word) or W (a
  // transactional store to another row). A double-bit error is then put in word 0, and a plain
  // load of thread 0 or a load of thread 1 reads it. Thread 0 aborts with cause uncorrectable in
  // the cycle after the load's ERROR, and thread 1 stays outside any transaction.
  task automatic test_uncorr_sets();
    bit      round_w[3] = '{0, 0, 1};
    thread_t round_reader[3] = '{0, 1, 0};
    `SMT.error_test_config();
    foreach (round_w[r]) begin
      line_addr_t line;
      way_t way;
      int unsigned mark;
      int tag;
      longint unsigned at;
      string what;
      what = $sformatf("%s of thread 0, load of thread %0d", round_w[r] ? "W" : "R", round_reader[r]);
      line = make_line(700100 + r, 60 + r);
      `ERR.prepare_line(line, 0, way);
      mark = `SMT.log_size(0);
      `SMT.tbegin(0);
      if (round_w[r]) `SMT.make_w(0, line, 40);
      else `SMT.make_r(0, line);
      `ERR.inject(line, way, 0, 2);
      tn_ref_model::uncorr_allowed(0);
      tag = `SMT.ld(round_reader[r], 1, addr_of(line));
      check(tag >= 0, $sformatf("%s: no LQ id for the load", what));
      answer_of(tag, at);
      check(`CORE.result_kind[tag] == LD_ERROR && `CORE.result_err[tag] == LDERR_UNCORR,
            $sformatf("%s: the load of the bad word answered %s %s", what, `CORE.result_kind[tag].name(),
                      `CORE.result_err[tag].name()));
      `SMT.wait_abort(0, mark, CAUSE_UNCORR, what, 50);
      check(`SMT.abort_cycle(0, mark) != 0 && `SMT.abort_cycle(0, mark) <= at + 1,
            $sformatf("%s: the abort came in cycle %0d, the load's ERROR in cycle %0d", what,
                      `SMT.abort_cycle(0, mark), at));
      check(`SMT.log_size(1) == 0 || `SMT.aborts_since(1, 0) == 0,
            $sformatf("%s: thread 1, with no transaction, got an abort", what));
      `SMT.quiet();
      `T.reg_write(12'h020, 32'h1);
    end
  endtask

  // ===========================================================================
  // FLAGS JUDGED ONCE, ON THE FIRST ISSUE
  // ===========================================================================
  // An uncached load with txn and no transaction runs as plain. A TBEGIN while its ReadUncached is
  // out does not make its answer an ERROR, and the new transaction goes on to commit.
  task automatic test_flags_uncached_begin();
    int tag;
    int unsigned mark;
    longint unsigned at;
    logic [31:0] prior;
    `T.expect_clean_log = 0;
    `L2.send_stall_pct = 0;
    `T.counter(EV_BAD_TXN, prior);
    tag = `CORE.load(0, UncachedBase + 48'h3008, SIZE_8, 1, 1);
    check(tag >= 0, "no LQ id for the uncached load");
    while (!`CORE.is_waiting(tag) && !`CORE.result_ready(tag)) @(posedge clk_i);
    mark = `SMT.log_size(0);
    `SMT.tbegin(0);
    check(!`CORE.result_ready(tag), "the uncached load was answered before the TBEGIN, so the case was not made");
    answer_of(tag, at);
    check(`CORE.result_kind[tag] == LD_HIT,
          $sformatf("the uncached load with txn and no transaction answered %s %s after a TBEGIN",
                    `CORE.result_kind[tag].name(), `CORE.result_err[tag].name()));
    `T.cycles(20);
    `SMT.no_abort(0, mark, "uncached load taken before the TBEGIN");
    `SMT.tend_commit(0, mark, "uncached load taken before the TBEGIN");
    `T.expect_logged(ERR_TXN_NO_TXN, EV_BAD_TXN, prior);
    begin
      logic [31:0] now;
      `T.counter(EV_BAD_TXN, now);
      check(now - prior == 1, $sformatf("EV_BAD_TXN moved by %0d, expected 1", now - prior));
    end
    `SMT.quiet();
  endtask

  // A cached load with txn and no transaction misses, and a TBEGIN comes while it waits. It runs as
  // plain and retires outside the read set, so a peer's write of its line does not abort the new
  // transaction.
  task automatic test_flags_miss_begin();
    int tag;
    int unsigned mark;
    longint unsigned at;
    line_addr_t line;
    `T.expect_clean_log = 0;
    `T.reg_write(12'h004, 32'h0008_0420);
    line = make_line(700200, 70);
    tag = `CORE.load(0, addr_of(line) + 8, SIZE_8, 1);
    check(tag >= 0, "no LQ id for the load");
    while (!`CORE.is_waiting(tag) && !`CORE.result_ready(tag)) @(posedge clk_i);
    check(`CORE.is_waiting(tag), "the load with txn was not answered MISS, so the case was not made");
    mark = `SMT.log_size(0);
    `SMT.tbegin(0);
    check(!`CORE.result_ready(tag), "the load was answered before the TBEGIN, so the case was not made");
    answer_of(tag, at);
    check(`CORE.result_kind[tag] == LD_HIT, $sformatf("the waiting load answered %s",
                                                      `CORE.result_kind[tag].name()));
    `T.cycles(40);
    `SMT.peer_write(line);
    `T.cycles(200);
    `SMT.no_abort(0, mark, "peer write of the line of a plain load retired in the transaction");
    `SMT.tend_commit(0, mark, "peer write of the line of a plain load retired in the transaction");
    `SMT.quiet();
  endtask

  // A load with txn and susp taken one to four cycles before thread 0's TBEGIN is judged against
  // the state of the cycle after it is taken, before the BEGIN response, so it aborts nothing.
  task automatic test_flags_susp_txn_begin();
    bit gaps[int unsigned];
    int unsigned wanted[4] = '{3, 1, 2, 4};
    int unsigned offset = 1;
    `T.expect_clean_log = 0;
    `T.reg_write(12'h004, 32'h0008_0420);
    // The cycles from the core model's queue to the ports differ between simulators, so each
    // round learns the offset between its delay and the gap it made, and aims the next at its gap
    foreach (wanted[round]) begin
      int unsigned d;
      int tag;
      int unsigned mark;
      longint unsigned at;
      longint unsigned load_at;
      longint unsigned begin_at;
      line_addr_t line;
      txn_rsp_t rsp;
      d = wanted[round] + offset;
      line = make_line(700300 + round, 80 + round);
      ld_taken_at[0] = 0;
      begin_taken_at = 0;
      mark = `SMT.log_size(0);
      fork
        begin
          `T.cycles(d);
          `SMT.cmd(0, TCMD_BEGIN, rsp);
        end
        tag = `CORE.load(0, addr_of(line), SIZE_8, 1, 0, 0, '0, -1, 1);
      join
      answer_of(tag, at);
      `T.cycles(20);
      load_at = ld_taken_at[0];
      begin_at = begin_taken_at;
      note($sformatf("delay %0d: load taken in cycle %0d, TBEGIN in cycle %0d", d, load_at, begin_at));
      check(load_at != 0 && begin_at > load_at,
            $sformatf("delay %0d: load taken in cycle %0d, TBEGIN in cycle %0d, so the case was not made", d,
                      load_at, begin_at));
      gaps[int'(begin_at - load_at)] = 1;
      if (load_at != 0 && begin_at > load_at && d >= begin_at - load_at) offset = d - int'(begin_at - load_at);
      `SMT.no_abort(0, mark, $sformatf("load with txn and susp taken %0d cycles before the TBEGIN",
                                        begin_at - load_at));
      if (`SMT.aborts_since(0, mark) == 0) `SMT.tend_commit(0, mark, $sformatf("delay %0d", d));
      `SMT.quiet();
      `T.reg_write(12'h020, 32'h1);
    end
    check(gaps.exists(1) && gaps.exists(2), "no load was taken one and two cycles before its TBEGIN");
  endtask

  // ===========================================================================
  // UNCACHED LOADS DO NOT TRAIN THE PREFETCHER
  // ===========================================================================
  // PF_CTRL keeps its reset value. Twelve uncached loads from one PC step three lines at a time
  // through a window that no cached access touches, and twelve more from other PCs miss the lines
  // between. No ReadShared or ReadUnique may name a line of the window.
  task automatic test_uncached_no_train();
    localparam logic [PaW-1:0] Window = UncachedBase + 48'h4_0000;
    int tags[$];
    int unsigned reads;
    `L2.send_stall_pct = 0;
    cacheable_reads.delete();
    for (int i = 0; i < 12; i++) begin
      int tag;
      do begin
        tag = `CORE.load(i % 2, Window + 48'(3 * 64 * i) + 8, SIZE_8, 0, 1, 0, PcW'(32'h4400));
        if (tag < 0) @(posedge clk_i);
      end while (tag < 0);
      tags.push_back(tag);
      do begin
        tag = `CORE.load((i + 1) % 2, Window + 48'(3 * 64 * i + 64) + 16, SIZE_8, 0, 1, 0,
                         PcW'(32'h5000 + 4 * i));
        if (tag < 0) @(posedge clk_i);
      end while (tag < 0);
      tags.push_back(tag);
      `T.cycles(4);
    end
    foreach (tags[i]) begin
      longint unsigned at;
      answer_of(tags[i], at);
      check(`CORE.result_kind[tags[i]] == LD_HIT, $sformatf("uncached load %0d answered %s", i,
                                                            `CORE.result_kind[tags[i]].name()));
    end
    `T.cycles(300);
    reads = 0;
    foreach (cacheable_reads[line])
      if (line >= Window[PaW-1:OffW] && line < Window[PaW-1:OffW] + 64) reads += cacheable_reads[line];
    check(reads == 0, $sformatf("%0d cacheable reads of lines that the core read only uncached", reads));
    `T.wait_quiet();
  endtask

endmodule
