`include "tn_tb_test.svh"

module tn_tb_txn_tests
  import tn_pkg::*;
  import tn_tb_pkg::*;
(
  input logic clk_i
);

`define CORE tn_tb_top.u_core
`define L2 tn_tb_top.u_l2
`define T tn_tb_top.u_tests

  `TN_TEST("txn_commit", test_commit())
  `TN_TEST("txn_nesting", test_nesting())
  `TN_TEST("txn_explicit", test_explicit())
  `TN_TEST("txn_conflict_read", test_conflict_read())
  `TN_TEST("txn_conflict_write", test_conflict_write())
  `TN_TEST("txn_capacity_fill", test_capacity_fill())
  `TN_TEST("txn_capacity_evict", test_capacity_evict())
  `TN_TEST("txn_signature", test_signature())
  `TN_TEST("txn_uncacheable_load", test_uncacheable(0))
  `TN_TEST("txn_uncacheable_store", test_uncacheable(1))
  `TN_TEST("txn_poison", test_poison())
  `TN_TEST("txn_uncorr_readset", test_uncorr_readset())
  `TN_TEST("txn_illegal_no_begin", test_illegal_no_begin())
  `TN_TEST("txn_illegal_aborting", test_illegal_aborting())
  `TN_TEST("txn_illegal_ack", test_illegal_ack())
  `TN_TEST("txn_illegal_no_txn", test_illegal_no_txn())
  `TN_TEST("txn_illegal_noticed", test_illegal_noticed())
  `TN_TEST("txn_snoop_at_tend", test_snoop_at_tend())
  `TN_TEST("txn_pf_demand_snoop", test_pf_demand_snoop())
  `TN_TEST("txn_wrong_path", test_wrong_path())
  `TN_TEST("txn_random", test_random())
  `TN_TEST("spurious_abort", test_spurious_abort())
  `TN_TEST("sig_accuracy", test_sig_accuracy())
  `TN_TEST("review_notice_late", test_review_notice_late())
  `TN_TEST("review_declined_prefetch", test_review_declined_prefetch())
  `TN_TEST("review_forwarded_load", test_review_forwarded_load())
  `TN_TEST("review_upgrade_lost", test_review_upgrade_lost())
  `TN_TEST("review_install_wb_wait", test_review_install_wb_wait())
  `TN_TEST("review_rdat_interleave", test_review_rdat_interleave())
  `TN_TEST("txn_dirty_victim", test_dirty_victim())
  `TN_TEST("txn_abort_outside", test_abort_outside())
  `TN_TEST("case_notice_upgrade", test_notice_upgrade())
  `TN_TEST("case_promoted_prefetch", test_promoted_prefetch())
  `TN_TEST("case_old_buffer_data", test_old_buffer_data())
  `TN_TEST("case_retire_snoop_sweep", test_retire_snoop_sweep())
  `TN_TEST("snoop_wb_data", test_snoop_wb_data())
  `TN_TEST("merge_limit", test_merge_limit())
  `TN_TEST("pf_useful_count", test_pf_useful_count())

  // ===========================================================================
  // HELPERS
  // ===========================================================================
  task automatic cmd(input txn_cmd_e c, output txn_rsp_t rsp);
    `CORE.txn_command(c, rsp);
  endtask

  task automatic tbegin();
    txn_rsp_t rsp;
    cmd(TCMD_BEGIN, rsp);
    check(rsp.kind == TRSP_BEGIN, $sformatf("TBEGIN answered %s", rsp.kind.name()));
  endtask

  // Outermost TEND; an abort ahead of it turns the answer into ILLEGAL
  task automatic tend(output txn_rsp_t rsp);
    int unsigned mark;
    mark = last_begin();
    cmd(TCMD_END, rsp);
    if (rsp.kind == TRSP_ILLEGAL && aborted_since(mark)) begin
      rsp.kind = TRSP_ABORT;
      rsp.cause = CAUSE_NONE;
      for (int i = mark; i < `CORE.txn_log.size(); i++)
        if (`CORE.txn_log[i].kind == TRSP_ABORT) begin
          rsp.cause = `CORE.txn_log[i].cause;
          break;
        end
    end
    check(rsp.kind inside {TRSP_COMMIT, TRSP_ABORT}, $sformatf("outermost TEND answered %s", rsp.kind.name()));
  endtask

  // Index of the outermost TBEGIN's response in the log
  function automatic int unsigned last_begin();
    for (int i = `CORE.txn_log.size() - 1; i >= 0; i--)
      if (`CORE.txn_log[i].kind == TRSP_BEGIN && `CORE.txn_log[i].depth == 1) return i;
    return 0;
  endfunction

  // The first abort since the outermost TBEGIN must have the cause
  task automatic expect_abort(input cause_e cause, input int unsigned timeout = 3000);
    longint unsigned start;
    int unsigned prior;
    prior = last_begin();
    start = cycle;
    while (cycle - start < timeout) begin
      for (int i = prior; i < `CORE.txn_log.size(); i++)
        if (`CORE.txn_log[i].kind == TRSP_ABORT) begin
          check(`CORE.txn_log[i].cause == cause, $sformatf("abort cause %s, expected %s",
                                                           `CORE.txn_log[i].cause.name(), cause.name()));
          return;
        end
      @(posedge clk_i);
    end
    fail($sformatf("no abort with cause %s", cause.name()));
  endtask

  function automatic bit aborted_since(int unsigned mark);
    for (int i = mark; i < `CORE.txn_log.size(); i++) if (`CORE.txn_log[i].kind == TRSP_ABORT) return 1;
    return 0;
  endfunction

  task automatic txn_load(input int unsigned port, input logic [PaW-1:0] addr, output ld_kind_e kind);
    logic [63:0] data;
    `T.load_wait(port, addr, SIZE_8, kind, data, 1);
  endtask

  // Waits until the BFM has retired every load, so their lines are in the read set
  task automatic settle(int unsigned n = 40);
    `T.cycles(n);
  endtask

  task automatic read_set_of(line_addr_t lines[$]);
    ld_kind_e kind;
    foreach (lines[i]) txn_load(i % 2, addr_of(lines[i]) + 8 * rnd(8), kind);
    settle();
  endtask

  // ===========================================================================
  // COMMIT, NESTING AND ABORT CAUSES
  // ===========================================================================
  task automatic test_commit();
    line_addr_t reads[$];
    line_addr_t writes[$];
    line_addr_t all[$];
    txn_rsp_t rsp;
    for (int i = 0; i < 4; i++) reads.push_back(make_line(30000 + i, 10 + i));
    for (int i = 0; i < 4; i++) writes.push_back(make_line(30100 + i, 20 + i));
    all = {reads, writes};
    `T.sweep(writes);
    `T.st(addr_of(writes[0]), 8'hff);
    `T.wait_quiet();
    for (int round = 0; round < 3; round++) begin
      tbegin();
      read_set_of(reads);
      foreach (writes[i]) `T.st(addr_of(writes[i]) + 8 * rnd(8), 8'hff, 1);
      `T.sweep(writes);
      tend(rsp);
      check(rsp.kind == TRSP_COMMIT, $sformatf("round %0d: a transaction with no conflict answered %s %s", round,
                                               rsp.kind.name(), rsp.cause.name()));
      `T.wait_quiet();
      // Peers read the write set: they must see the committed data
      foreach (writes[i]) void'(`L2.submit(OP_PEER_READ, 1 + i % 3, writes[i], '0, '0));
      `T.wait_quiet();
      `T.sweep(all);
    end
  endtask

  task automatic test_nesting();
    txn_rsp_t rsp;
    for (int d = 1; d <= MaxNest; d++) begin
      cmd(TCMD_BEGIN, rsp);
      check(rsp.kind == TRSP_BEGIN && rsp.depth == d, $sformatf("TBEGIN to depth %0d answered %s depth %0d", d,
                                                                rsp.kind.name(), rsp.depth));
    end
    cmd(TCMD_END, rsp);
    check(rsp.kind == TRSP_NESTED_END && rsp.depth == MaxNest - 1, "inner TEND");
    cmd(TCMD_BEGIN, rsp);
    check(rsp.kind == TRSP_BEGIN && rsp.depth == MaxNest, "TBEGIN back to depth 15");
    cmd(TCMD_BEGIN, rsp);
    check(rsp.kind == TRSP_ABORT && rsp.cause == CAUSE_NEST, $sformatf("TBEGIN at depth 15 answered %s %s",
                                                                       rsp.kind.name(), rsp.cause.name()));
    `T.cycles(30);
    tbegin();
    cmd(TCMD_END, rsp);
    check(rsp.kind == TRSP_COMMIT, "empty transaction did not commit");
  endtask

  task automatic test_explicit();
    line_addr_t lines[$];
    txn_rsp_t rsp;
    for (int i = 0; i < 3; i++) lines.push_back(make_line(31000 + i, 30 + i));
    `T.sweep(lines);
    foreach (lines[i]) `T.st(addr_of(lines[i]), 8'hff);
    `T.wait_quiet();
    tbegin();
    foreach (lines[i]) `T.st(addr_of(lines[i]) + 8, 8'hff, 1);
    `T.sweep(lines);
    tbegin();
    cmd(TCMD_ABORT, rsp);
    check(rsp.kind == TRSP_ABORT && rsp.cause == CAUSE_EXPLICIT, $sformatf("TABORT answered %s %s", rsp.kind.name(),
                                                                           rsp.cause.name()));
    `T.cycles(30);
    `T.sweep(lines);
  endtask

  // A peer writes a retired read-set line
  task automatic test_conflict_read();
    line_addr_t lines[$];
    txn_rsp_t rsp;
    for (int i = 0; i < 4; i++) lines.push_back(make_line(32000 + i, 40 + i));
    tbegin();
    read_set_of(lines);
    void'(`L2.submit(OP_PEER_WRITE, 2, lines[1], '1, rand_line()));
    expect_abort(CAUSE_CONFLICT);
    `T.cycles(30);
    cmd(TCMD_END, rsp);
    check(rsp.kind == TRSP_ILLEGAL, "TEND after the abort was not ILLEGAL");
    `T.expect_clean_log = 0;
    `T.wait_quiet();
    `T.sweep(lines);
  endtask

  // A peer reads a write-set line: abort, and the peer sees the old data
  task automatic test_conflict_write();
    line_addr_t lines[$];
    for (int i = 0; i < 3; i++) lines.push_back(make_line(32100 + i, 50 + i));
    `T.sweep(lines);
    `T.st(addr_of(lines[2]), 8'hff);
    `T.wait_quiet();
    tbegin();
    foreach (lines[i]) `T.st(addr_of(lines[i]) + 16, 8'hff, 1);
    `T.wait_quiet();
    void'(`L2.submit(OP_PEER_READ, 3, lines[2], '0, '0));
    expect_abort(CAUSE_CONFLICT);
    `T.wait_quiet();
    `T.sweep(lines);
  endtask

  // A fill must evict a W line from a full set
  task automatic test_capacity_fill();
    line_addr_t lines[$];
    ld_kind_e kind;
    for (int i = 0; i < 8; i++) lines.push_back(make_line(33000 + i, 60));
    `T.sweep(lines);
    `T.wait_quiet();
    tbegin();
    foreach (lines[i]) `T.st(addr_of(lines[i]), 8'hff, 1);
    `T.wait_quiet();
    txn_load(0, addr_of(make_line(33100, 60)), kind);
    expect_abort(CAUSE_CAPACITY);
    `T.wait_quiet();
    `T.sweep(lines);
  endtask

  task automatic test_capacity_evict();
    line_addr_t lines[$];
    for (int i = 0; i < 3; i++) lines.push_back(make_line(33200 + i, 61 + i));
    tbegin();
    read_set_of(lines);
    void'(`L2.submit(OP_EVICT, 0, lines[0], '0, '0));
    expect_abort(CAUSE_CAPACITY);
    `T.wait_quiet();
    `T.sweep(lines);
  endtask

  // Nine read-set lines in one set: one leaves into the signature. A parked
  // plain load of each line tells which one by its notice.
  task automatic fill_over_set(input int unsigned set, input int unsigned base, output line_addr_t lines[$],
                               output int gone);
    int tags[$];
    lines.delete();
    gone = -1;
    for (int i = 0; i < NumWays + 1; i++) lines.push_back(make_line(base + i, set));
    read_set_of(lines[0:NumWays-1]);
    `CORE.park_next = 1;
    foreach (lines[i]) if (i < NumWays) begin
      ld_kind_e kind;
      logic [63:0] data;
      `T.load_wait(i % 2, addr_of(lines[i]), SIZE_8, kind, data);
      tags.push_back(`CORE.lq_of_tag(`CORE.next_tag - 1));
    end
    `CORE.park_next = 0;
    begin
      ld_kind_e kind;
      txn_load(0, addr_of(lines[NumWays]), kind);
    end
    settle();
    foreach (tags[i]) if (tags[i] >= 0 && `CORE.lq[tags[i]].noticed) gone = i;
    // Squashed rather than retired, so that no reissue brings the line back
    begin
      logic [LqDepth-1:0] mask;
      mask = '0;
      foreach (tags[i]) if (tags[i] >= 0) mask[tags[i]] = 1'b1;
      `CORE.squash(mask);
    end
    `T.cycles(4);
  endtask

  task automatic test_signature();
    line_addr_t lines[$];
    int gone;
    bit seen;
    seen = 0;
    reg_pf_off();
    for (int round = 0; round < 3 && !seen; round++) begin
      tbegin();
      fill_over_set(70 + round, 34000 + 100 * round, lines, gone);
      if (gone < 0) begin
        note("no notice showed which read-set line left");
        begin
          txn_rsp_t rsp;
          cmd(TCMD_ABORT, rsp);
        end
        `T.cycles(30);
        continue;
      end
      void'(`L2.submit(OP_PEER_WRITE, 1, lines[gone], '1, rand_line()));
      expect_abort(CAUSE_SIGNATURE);
      seen = 1;
      `T.wait_quiet();
    end
    check(seen, "no round evicted a read-set line with a notice");
  endtask

  task automatic reg_pf_off();
    `T.reg_write(12'h004, 32'h0008_0420);
  endtask

  task automatic test_uncacheable(bit store);
    ld_kind_e kind;
    logic [63:0] data;
    logic [31:0] prior;
    `T.expect_clean_log = 0;
    `T.counter(EV_BAD_TXN, prior);
    tbegin();
    if (store) `T.st(UncachedBase + 48'h200, 8'hff, 1, 1);
    else begin
      `T.load_wait(0, UncachedBase + 48'h208, SIZE_8, kind, data, 1, 1);
      check(kind == LD_ERROR, "uncached load in a transaction did not fail");
    end
    expect_abort(CAUSE_UNCACHEABLE);
    `T.wait_quiet();
    `T.expect_logged(ERR_UNC_TXN, EV_BAD_TXN, prior);
  endtask

  task automatic test_poison();
    ld_kind_e kind;
    line_addr_t line;
    `T.expect_clean_log = 0;
    line = make_line(35000, 80);
    `L2.poison_lines[line] = 1;
    tbegin();
    txn_load(0, addr_of(line), kind);
    check(kind == LD_ERROR, "transactional load of a poisoned line did not fail");
    expect_abort(CAUSE_POISON);
    `T.wait_quiet();
  endtask

  // A double-bit error in a read-set line
  task automatic test_uncorr_readset();
    ld_kind_e kind;
    line_addr_t line;
    `T.expect_clean_log = 0;
    `T.reg_write(12'h000, 32'h0);
    reg_pf_off();
    `T.reg_write(12'h008, 32'h0);
    `T.reg_write(12'h008, 32'h2);
    line = make_line(35100, 81);
    tbegin();
    txn_load(0, addr_of(line) + 8, kind);
    txn_load(1, addr_of(line) + 40, kind);
    settle();
    `CORE.allow_uncorr = 1;
    `CORE.allow_poison = 1;
    txn_load(0, addr_of(line), kind);
    if (kind != LD_ERROR) txn_load(1, addr_of(line) + 32, kind);
    check(kind == LD_ERROR, "no transactional load failed after a double-bit injection");
    expect_abort(CAUSE_UNCORR);
    `T.reg_write(12'h008, 32'h0);
    `T.wait_quiet();
  endtask

  // ===========================================================================
  // ILLEGAL SEQUENCES
  // ===========================================================================
  task automatic test_illegal_no_begin();
    txn_rsp_t rsp;
    logic [31:0] prior;
    `T.expect_clean_log = 0;
    `T.counter(EV_BAD_TXN, prior);
    cmd(TCMD_END, rsp);
    check(rsp.kind == TRSP_ILLEGAL, $sformatf("TEND with no transaction answered %s", rsp.kind.name()));
    `T.expect_logged(ERR_TXN_NO_BEGIN, EV_BAD_TXN, prior);
    tbegin();
    tend(rsp);
    check(rsp.kind == TRSP_COMMIT, "transaction after the bad TEND did not commit");
  endtask

  task automatic test_illegal_aborting();
    txn_rsp_t rsp;
    logic [31:0] prior;
    `T.expect_clean_log = 0;
    `CORE.auto_ack = 0;
    tbegin();
    cmd(TCMD_ABORT, rsp);
    `T.counter(EV_BAD_TXN, prior);
    cmd(TCMD_BEGIN, rsp);
    check(rsp.kind == TRSP_ILLEGAL, $sformatf("TBEGIN ahead of the acknowledgement answered %s", rsp.kind.name()));
    `T.expect_logged(ERR_TXN_ABORTING, EV_BAD_TXN, prior);
    `CORE.ack_at = cycle;
    `CORE.aborted_wait = 1;
    `CORE.auto_ack = 1;
    `T.cycles(10);
    tbegin();
    tend(rsp);
    check(rsp.kind == TRSP_COMMIT, "transaction after the acknowledgement did not commit");
  endtask

  task automatic test_illegal_ack();
    logic [31:0] prior;
    `T.expect_clean_log = 0;
    `T.counter(EV_BAD_TXN, prior);
    `CORE.ack_at = cycle;
    `CORE.aborted_wait = 1;
    `T.cycles(6);
    `T.expect_logged(ERR_TXN_ACK, EV_BAD_TXN, prior);
  endtask

  task automatic test_illegal_no_txn();
    ld_kind_e kind;
    logic [63:0] data;
    logic [31:0] prior;
    line_addr_t lines[$];
    `T.expect_clean_log = 0;
    lines.push_back(make_line(36000, 90));
    `T.counter(EV_BAD_TXN, prior);
    `T.load_wait(0, addr_of(lines[0]), SIZE_8, kind, data, 1);
    check(kind == LD_HIT, "transactional load with no transaction did not run as a plain load");
    `T.expect_logged(ERR_TXN_NO_TXN, EV_BAD_TXN, prior);
    `T.counter(EV_BAD_TXN, prior);
    `T.st(addr_of(lines[0]), 8'hff, 1);
    `T.wait_quiet();
    `T.expect_logged(ERR_TXN_NO_TXN, EV_BAD_TXN, prior);
    `T.sweep(lines);
  endtask

  // Retire of a noticed transactional load without issuing it again
  task automatic test_illegal_noticed();
    ld_kind_e kind;
    logic [63:0] data;
    logic [31:0] prior;
    line_addr_t line;
    int lq;
    `T.expect_clean_log = 0;
    line = make_line(36100, 91);
    `T.counter(EV_BAD_TXN, prior);
    tbegin();
    `CORE.park_next = 1;
    `T.load_wait(0, addr_of(line), SIZE_8, kind, data, 1);
    `CORE.park_next = 0;
    lq = `CORE.lq_of_tag(`CORE.next_tag - 1);
    void'(`L2.submit(OP_PEER_WRITE, 1, line, '1, rand_line()));
    for (int c = 0; c < 400 && !(lq >= 0 && `CORE.lq[lq].noticed); c++) @(posedge clk_i);
    check(lq >= 0 && `CORE.lq[lq].noticed, "no notice for a transactional load whose line was taken");
    if (lq >= 0) `CORE.retire_now(lq);
    expect_abort(CAUSE_CONFLICT);
    `T.expect_logged(ERR_TXN_NOTICED, EV_BAD_TXN, prior);
  endtask

  // ===========================================================================
  // CORNER CASES OF THE REQUIREMENTS
  // ===========================================================================
  // A snoop in the same cycle as the outermost TEND, over a sweep of offsets
  task automatic test_snoop_at_tend();
    line_addr_t lines[$];
    txn_rsp_t rsp;
    int unsigned commits, aborts;
    commits = 0;
    aborts = 0;
    `L2.send_stall_pct = 0;
    `T.expect_clean_log = 0;  // a TEND can meet the abort it lost to
    for (int offset = 0; offset < 24; offset++) begin
      lines.delete();
      lines.push_back(make_line(37000 + 4 * offset, offset));
      lines.push_back(make_line(37001 + 4 * offset, offset + 1));
      `T.sweep(lines);
      `T.wait_quiet();
      tbegin();
      read_set_of(lines[0:0]);
      `T.st(addr_of(lines[1]), 8'hff, 1);
      `T.wait_quiet();
      begin
        int unsigned tag;
        tag = `L2.submit(OP_PEER_WRITE, 1 + offset % 3, lines[0], '1, rand_line());
        `L2.ops[`L2.ops.size()-1].ready = cycle;
      end
      `T.cycles(offset / 2);
      tend(rsp);
      if (rsp.kind == TRSP_COMMIT) commits++;
      else begin
        aborts++;
        check(rsp.cause == CAUSE_CONFLICT, $sformatf("TEND racing a snoop aborted with %s", rsp.cause.name()));
      end
      `T.wait_quiet();
      `T.sweep(lines);
    end
    note($sformatf("snoop at TEND: %0d commits, %0d aborts", commits, aborts));
    begin
      logic [31:0] stale;
      `T.counter(EV_STALE_CONFLICT, stale);
      note($sformatf("EV_STALE_CONFLICT reads %0d", stale));
    end
    check(commits != 0 && aborts != 0, "the sweep did not reach both orders of snoop and TEND");
  endtask

  // A prefetched line demanded by a transactional load while a snoop to it is in flight
  task automatic test_pf_demand_snoop();
    line_addr_t base;
    ld_kind_e kind;
    logic [63:0] data;
    txn_rsp_t rsp;
    `T.expect_clean_log = 0;  // a TEND can follow an abort of the snoop
    for (int round = 0; round < 6; round++) begin
      base = make_line(38000 + 16 * round, 8 * round);
      `T.load_wait(0, addr_of(base), SIZE_8, kind, data);
      `T.wait_quiet();
      tbegin();
      void'(`L2.submit(OP_PEER_WRITE, 2, base + 1, '1, rand_line()));
      `T.cycles(round * 3);
      txn_load(1, addr_of(base + 1), kind);
      `T.wait_quiet();
      tend(rsp);
      note($sformatf("round %0d: %s %s", round, rsp.kind.name(), rsp.cause.name()));
      `T.wait_quiet();
    end
  endtask

  // A wrong-path load to a line that the right path then reads and retires
  task automatic test_wrong_path();
    line_addr_t line, other;
    ld_kind_e kind;
    txn_rsp_t rsp;
    line = make_line(39000, 100);
    other = make_line(39001, 101);
    tbegin();
    void'(`CORE.load(0, addr_of(line), SIZE_8, 1, 0, 1));
    void'(`CORE.load(1, addr_of(other), SIZE_8, 1, 0, 1));
    `T.cycles(150);
    // Only wrong-path loads touched these: a peer write must not abort
    void'(`L2.submit(OP_PEER_WRITE, 3, other, '1, rand_line()));
    `T.wait_quiet();
    check(!aborted_since(0), "a write to a line touched only by a wrong-path load aborted");
    txn_load(0, addr_of(line) + 8, kind);
    settle();
    void'(`L2.submit(OP_PEER_WRITE, 1, line, '1, rand_line()));
    expect_abort(CAUSE_CONFLICT);
    `T.wait_quiet();
  endtask

  // ===========================================================================
  // RANDOM TRANSACTIONS
  // ===========================================================================
  task automatic test_random();
    line_addr_t lines[$];
    line_addr_t peer_lines[$];
    txn_rsp_t rsp;
    int unsigned commits, aborts;
    commits = 0;
    aborts = 0;
    `T.expect_clean_log = 0;
    for (int i = 0; i < 64; i++) lines.push_back(make_line(40000 + i, (i * 3) % 32));
    for (int i = 0; i < 64; i += 3) peer_lines.push_back(lines[i]);
    `T.start_peers(peer_lines, 2, 50, 30);
    `L2.evict_pct = 1;
    for (int t = 0; t < 40; t++) begin
      int unsigned mark;
      mark = `CORE.txn_log.size();
      tbegin();
      for (int k = 0; k < 12 && !aborted_since(mark); k++) begin
        if (chance(60)) void'(`CORE.load(k % 2, `T.rand_addr(lines, SIZE_8), SIZE_8, 1, 0, chance(10)));
        else `T.st(`T.rand_addr(lines, SIZE_8), 8'hff, 1);
        `T.cycles(rnd_range(1, 12));
      end
      // Like a core, TEND waits until every load of the transaction has retired
      for (int c = 0; c < 2000 && `CORE.outstanding() != 0; c++) @(posedge clk_i);
      if (!aborted_since(mark)) begin
        tend(rsp);
        if (rsp.kind == TRSP_COMMIT) commits++;
        else aborts++;
      end else aborts++;
      `T.cycles(20);
    end
    `T.stop_peers();
    `L2.evict_pct = 0;
    `T.wait_quiet(40000);
    `T.sweep(lines);
    note($sformatf("random transactions: %0d commits, %0d aborts", commits, aborts));
    check(commits != 0, "no random transaction committed");
  endtask

  // Peers write only lines this core touched by prefetch or wrong-path loads. Each round reads
  // 16 lines in a transaction, whose next lines the prefetcher fetches, and sends 96 wrong-path
  // loads to other lines. Every touched line that the L2 lists for this L1 is then written once by
  // a peer, and each SnpInvalid sent while the transaction runs counts.
  task automatic test_spurious_abort();
    localparam int unsigned Target = 10000;
    int unsigned snoops;
    int unsigned aborted;
    int unsigned rounds;
    txn_rsp_t rsp;
    real rate;
    snoops = 0;
    aborted = 0;
    rounds = 0;
    `L2.latency_min = 15;
    `L2.latency_max = 20;
    `L2.send_stall_pct = 0;
    `CORE.retire_min = 1;
    `CORE.retire_max = 4;
    `CORE.squash_delay_max = 4;
    for (int round = 0; round < 400 && snoops < Target; round++) begin
      int unsigned mark;
      line_addr_t own[$];
      line_addr_t candidates[$];
      line_addr_t touched[$];
      int unsigned tags[$];
      rounds++;
      mark = `CORE.txn_log.size();
      tbegin();
      for (int i = 0; i < 16; i++) begin
        own.push_back(make_line(50000 + round, 8 * i));
        candidates.push_back(make_line(50000 + round, 8 * i + 1));  // next-line prefetch
        for (int k = 0; k < 6; k++) candidates.push_back(make_line(60000 + round, 8 * i + 2 + k));
      end
      for (int i = 0; i < 16; i++) begin
        while (`CORE.free_count() < 10) @(posedge clk_i);
        void'(`CORE.load(i % 2, addr_of(own[i]), SIZE_8, 1));
        for (int k = 0; k < 6; k++)
          void'(`CORE.load(k % 2, addr_of(candidates[7 * i + 1 + k]), SIZE_8, 1, 0, 1));
        @(posedge clk_i);
      end
      `T.wait_quiet();
      foreach (candidates[i])
        if (`L2.dut_of(candidates[i]) != MESI_I && `L2.fill_installed.exists(candidates[i]) &&
            `L2.fill_installed[candidates[i]])
          touched.push_back(candidates[i]);
      foreach (touched[i]) begin
        tags.push_back(`L2.submit(OP_PEER_WRITE, 1 + i % 3, touched[i], '1, rand_line()));
        `L2.ops[`L2.ops.size() - 1].ready = cycle + i / 4;
      end
      while (`L2.busy_ops() != 0) begin
        @(posedge clk_i);
        if (tn_tb_top.snp_valid && tn_tb_top.snp.op == SNP_INVALID && !tn_tb_top.snp.evict &&
            tn_ref_model::txn_active)
          snoops++;
      end
      `T.wait_quiet();
      if (aborted_since(mark)) aborted++;
      else begin
        tend(rsp);
        if (rsp.kind != TRSP_COMMIT) aborted++;
      end
      `T.cycles(10);
    end
    rate = snoops == 0 ? 1.0 : real'(aborted) / real'(snoops);
    `T.figure("spurious_abort_rate", rate, 0.001);
    note($sformatf("%0d rounds, %0d snoops to prefetched or wrong-path lines, %0d aborts", rounds, snoops, aborted));
    check(snoops >= Target, $sformatf("only %0d snoops reached lines touched by prefetch or wrong-path loads", snoops));
    check(rate < 0.001, $sformatf("spurious abort rate %0.5f, target below 0.001", rate));
  endtask

  // Read sets of n lines evicted into the signature; peers write lines never read
  task automatic test_sig_accuracy();
    localparam int unsigned Sets = 16;
    localparam int unsigned Extra = 8;
    int unsigned n;
    int unsigned snoops, aborts, model_hits;
    logic [31:0] inserts;
    real rate, target;
    n = Sets * Extra;
    snoops = 0;
    aborts = 0;
    model_hits = 0;
    reg_pf_off();
    `L2.snoop_unlisted = 1;
    `L2.send_stall_pct = 0;
    `CORE.retire_min = 1;
    `CORE.retire_max = 1;
    for (int round = 0; round < 40 && snoops < 10000; round++) begin
      int unsigned mark;
      line_addr_t lines[$];
      mark = `CORE.txn_log.size();
      tbegin();
      for (int s = 0; s < Sets; s++)
        for (int w = 0; w < NumWays + Extra; w++) lines.push_back(make_line(70000 + 1000 * round + 32 * s + w, 2 * s));
      // Eight ways of every set in parallel, then one extra line per set at a
      // time, so that each victim's own load has long retired.
      for (int w = 0; w < NumWays + Extra; w++) begin
        for (int s = 0; s < Sets; s++) begin
          while (`CORE.outstanding() > 12) @(posedge clk_i);
          void'(`CORE.load(s % 2, addr_of(lines[s * (NumWays + Extra) + w]), SIZE_8, 1));
        end
        if (w >= NumWays - 1) `T.wait_quiet();
      end
      `T.counter(EV_SIG_INSERT, inserts);
      while (!aborted_since(mark) && snoops < 10000) begin
        line_addr_t probe;
        probe = make_line(500000 + rnd(1 << 20), rnd(NumSets));
        if (tn_ref_model::signature_hit(probe)) model_hits++;
        void'(`L2.submit(OP_PEER_WRITE, 1 + snoops % 3, probe, '1, rand_line()));
        snoops++;
        while (`L2.busy_ops() > 6) @(posedge clk_i);
      end
      `T.wait_quiet();
      if (aborted_since(mark)) aborts++;
      else begin
        txn_rsp_t rsp;
        cmd(TCMD_ABORT, rsp);
      end
      `T.cycles(20);
    end
    rate = real'(aborts) / real'(snoops);
    target = 1.5 * bloom_rate(n);
    `T.figure("signature_false_positive_rate", rate, target);
    note($sformatf("n %0d, %0d inserts counted, %0d snoops, %0d aborts, %0d hits of the model's superset", n,
                   inserts, snoops, aborts, model_hits));
    check(rate <= target, $sformatf("false-positive rate %0.5f above %0.5f", rate, target));
  endtask

  // ===========================================================================
  // CASES FROM THE SECOND REVIEW OF THE PLAN
  // ===========================================================================
  // A late victim notice must not drop a line the L1 has asked for again
  task automatic test_review_notice_late();
    line_addr_t lines[$];
    line_addr_t victim;
    ld_kind_e kind;
    logic [63:0] data;
    for (int round = 0; round < 4; round++) begin
      lines.delete();
      for (int i = 0; i < NumWays; i++) lines.push_back(make_line(80000 + 16 * round + i, 90 + round));
      `T.sweep(lines);
      `T.wait_quiet();
      for (int i = 1; i < NumWays; i++) `T.load_wait(0, addr_of(lines[i]), SIZE_8, kind, data);
      victim = lines[0];
      for (int i = 0; i < 6; i++) void'(`CORE.load(0, addr_of(make_line(80100 + 16 * round, 90 + round)) + 8 * i,
                                                   SIZE_8));
      for (int c = 0; c < 120; c++) begin
        if (`CORE.free_count() > 8) void'(`CORE.load(1, addr_of(victim), SIZE_8));
        @(posedge clk_i);
      end
      `T.wait_quiet();
      void'(`L2.submit(OP_PEER_WRITE, 2, victim, '1, rand_line()));
      `T.wait_quiet();
      lines.push_back(victim);
      `T.sweep(lines[NumWays:NumWays]);
    end
  endtask

  // A declined prefetch of a read-set line that left into the signature
  task automatic test_review_declined_prefetch();
    line_addr_t lines[$];
    int gone;
    txn_rsp_t rsp;
    ld_kind_e kind;
    logic [63:0] data;
    for (int round = 0; round < 3; round++) begin
      int unsigned mark;
      mark = `CORE.txn_log.size();
      tbegin();
      fill_over_set(20 + 2 * round, 81000 + 100 * round, lines, gone);
      note($sformatf("round %0d: read-set line %0d left the cache", round, gone));
      if (gone >= 0) begin
        // A demand miss on the previous line trains next-line prefetch of it
        `T.load_wait(0, addr_of(lines[gone] - 1), SIZE_8, kind, data);
        `T.cycles(150);
        void'(`L2.submit(OP_PEER_WRITE, 1, lines[gone], '1, rand_line()));
        `T.wait_quiet();
      end
      if (!aborted_since(mark)) begin
        tend(rsp);
        check(gone < 0 || rsp.kind == TRSP_ABORT, "a peer wrote a read-set line and the transaction committed");
      end
      `T.cycles(30);
    end
    note($sformatf("%0d declined prefetch fills, %0d kept listed", `L2.declined, `L2.declined_kept));
    check(`L2.declined_kept != 0, "no declined prefetch of a signature line was seen, so the case was not reached");
  endtask

  // A transactional load forwarded from a plain store to an absent line
  task automatic test_review_forwarded_load();
    line_addr_t line;
    ld_kind_e kind;
    logic [63:0] data;
    txn_rsp_t rsp;
    int unsigned mark;
    `L2.latency_min = 60;
    `L2.latency_max = 60;
    line = make_line(82000, 110);
    `T.st(addr_of(line), 8'hff);
    `T.cycles(2);
    mark = `CORE.txn_log.size();
    tbegin();
    txn_load(0, addr_of(line), kind);
    settle(150);
    `T.wait_quiet();
    void'(`L2.submit(OP_PEER_WRITE, 2, line, '1, rand_line()));
    `T.wait_quiet();
    if (!aborted_since(mark)) begin
      txn_load(1, addr_of(line), kind);
      settle();
    end
    if (!aborted_since(mark)) begin
      tend(rsp);
      check(rsp.kind == TRSP_ABORT, "a forwarded read-set line was written by a peer and the transaction committed");
    end
  endtask

  // The S copy behind an Upgrade in flight is evicted
  task automatic test_review_upgrade_lost();
    line_addr_t lines[$];
    ld_kind_e kind;
    txn_rsp_t rsp;
    `L2.grant_shared_pct = 100;
    for (int round = 0; round < 4; round++) begin
      lines.delete();
      for (int i = 0; i < NumWays; i++) lines.push_back(make_line(83000 + 16 * round + i, 112 + round));
      tbegin();
      read_set_of(lines);
      `L2.latency_min = 60;
      `L2.latency_max = 60;
      `T.st(addr_of(lines[0]), 8'hff, 1);
      for (int c = 0; c < 200 && !upgrade_waiting(lines[0]); c++) @(posedge clk_i);
      `L2.latency_min = 15;
      `L2.latency_max = 20;
      txn_load(0, addr_of(make_line(83100 + round, 112 + round)), kind);
      `T.wait_quiet();
      if (`CORE.model_depth != 0) tend(rsp);
      `T.wait_quiet();
      `L2.latency_min = 15;
      `L2.latency_max = 60;
      `T.sweep(lines);
    end
    note($sformatf("%0d Upgrades granted, %0d lost their S copy", `L2.upgrades_granted, `L2.upgrades_lost));
    check(`L2.upgrades_lost != 0, "no dataless grant found its S copy gone, so the case was not reached");
  endtask

  function automatic bit writeclean_waiting(line_addr_t line);
    foreach (`L2.ops[i]) if (`L2.ops[i].kind == OP_WRITE_CLEAN && line_of(`L2.ops[i].addr) == line) return 1;
    return 0;
  endfunction

  function automatic bit upgrade_waiting(line_addr_t line);
    foreach (`L2.ops[i]) if (`L2.ops[i].kind == OP_UPGRADE && line_of(`L2.ops[i].addr) == line) return 1;
    return 0;
  endfunction

  // An install waits for a writeback entry while a snoop needs the set
  task automatic test_review_install_wb_wait();
    line_addr_t lines[$];
    line_addr_t v;
    txn_rsp_t rsp;
    int tags[$];
    v = make_line(84000, 120);
    lines.push_back(v);
    `T.sweep(lines);
    `T.st(addr_of(v), 8'hff);
    `T.wait_quiet();

    // The WriteClean of V stays unacknowledged for 400 cycles
    `L2.latency_min = 400;
    `L2.latency_max = 400;
    tbegin();
    `T.st(addr_of(v) + 8, 8'hff, 1);
    for (int c = 0; c < 200 && !writeclean_waiting(v); c++) @(posedge clk_i);
    check(writeclean_waiting(v), "the transactional store to an M line sent no WriteClean");
    `L2.latency_min = 15;
    `L2.latency_max = 20;
    `T.cycles(20);
    tend(rsp);

    // Seven read-set lines fill the rest of the set, then an eighth line needs V's way
    tbegin();
    for (int i = 1; i < NumWays; i++) lines.push_back(make_line(84000 + i, 120));
    for (int i = 1; i < NumWays; i++) tags.push_back(`CORE.load(i % 2, addr_of(lines[i]), SIZE_8, 1));
    foreach (tags[i]) while (!`CORE.result_ready(tags[i])) @(posedge clk_i);
    settle();
    check(writeclean_waiting(v), "the WriteClean was answered before the set was full");
    void'(`CORE.load(0, addr_of(make_line(84100, 120)), SIZE_8, 1));
    `T.cycles(10);
    void'(`L2.submit(OP_PEER_WRITE, 3, v, '1, rand_line()));
    `T.wait_quiet(20000);
    check(`L2.writes_dropped != 0, "the snoop did not reach V ahead of its WriteClean");
    if (`CORE.model_depth != 0) tend(rsp);
    `L2.latency_min = 15;
    `L2.latency_max = 60;
    `T.wait_quiet();
    `T.sweep(lines);
  endtask

  // First beats of many fills ahead of any second beat
  task automatic test_review_rdat_interleave();
    line_addr_t lines[$];
    `L2.interleave = 1;
    `L2.send_stall_pct = 0;
    `L2.latency_min = 20;
    `L2.latency_max = 21;
    for (int i = 0; i < 16; i++) lines.push_back(make_line(85000 + i, i));
    foreach (lines[i]) void'(`CORE.load(i % 2, addr_of(lines[i]), SIZE_8));
    `T.wait_quiet();
    `T.sweep(lines);
  endtask

  // ===========================================================================
  // DIRTY READ-SET VICTIM AND TABORT OUTSIDE A TRANSACTION
  // ===========================================================================
  // Eight M lines of one set are read in a transaction; a ninth line evicts one of them
  task automatic test_dirty_victim();
    line_addr_t lines[$];
    line_addr_t victim;
    longint unsigned start;
    int unsigned kept;
    int unsigned mark;
    ld_kind_e kind;
    logic [63:0] data;
    bit known;
    reg_pf_off();
    for (int i = 0; i < NumWays + 1; i++) lines.push_back(make_line(37000 + i, 77));
    `T.sweep(lines[0:NumWays-1]);
    for (int i = 0; i < NumWays; i++) `T.st(addr_of(lines[i]) + 8 * rnd(8), 8'hff);
    `T.wait_quiet();
    for (int i = 0; i < NumWays; i++)
      check(`L2.dut_of(lines[i]) inside {MESI_E, MESI_M}, $sformatf("line %h is %s at the L2 after a store",
                                                                   lines[i], mesi_name(`L2.dut_of(lines[i]))));
    kept = `L2.writebacks_kept;
    tbegin();
    mark = last_begin();
    read_set_of(lines[0:NumWays-1]);
    `T.load_wait(0, addr_of(lines[NumWays]), SIZE_8, kind, data);
    start = cycle;
    while (`L2.writebacks_kept == kept && cycle - start < 2000) @(posedge clk_i);
    check(`L2.writebacks_kept == kept + 1, "the dirty read-set victim gave no WriteBack with keep_sharer");
    victim = `L2.last_kept_line;
    known = 0;
    for (int i = 0; i < NumWays; i++) if (lines[i] == victim) known = 1;
    check(known, $sformatf("WriteBack with keep_sharer for line %h, which is not in the read set", victim));
    check(`L2.dut_of(victim) == MESI_S, $sformatf("the L2 lists this L1 as %s for the victim, expected S",
                                                  mesi_name(`L2.dut_of(victim))));
    check(!aborted_since(mark), "the eviction of a read-set line aborted the transaction");
    void'(`L2.submit(OP_PEER_WRITE, 2, victim, '1, rand_line()));
    expect_abort(CAUSE_SIGNATURE);
    `T.wait_quiet();
    `T.sweep(lines);
  endtask

  // TABORT with no transaction. The interface specification lists it among
  // neither the illegal sequences nor the aborts, so either answer is taken here
  // as long as it is consistent, and nothing in the cache changes.
  task automatic test_abort_outside();
    line_addr_t lines[$];
    txn_rsp_t rsp;
    logic [31:0] bad_before, bad_after, explicit_before, explicit_after, log, status;
    `T.expect_clean_log = 0;
    for (int i = 0; i < 4; i++) lines.push_back(make_line(37100 + i, 60 + i));
    `T.sweep(lines);
    foreach (lines[i]) `T.st(addr_of(lines[i]) + 8, 8'hff);
    `T.wait_quiet();
    `T.counter(EV_BAD_TXN, bad_before);
    `T.counter(EV_ABT_EXPLICIT, explicit_before);
    cmd(TCMD_ABORT, rsp);
    note($sformatf("TABORT with no transaction answered %s cause %s depth %0d", rsp.kind.name(), rsp.cause.name(),
                   rsp.depth));
    `T.cycles(30);
    `T.reg_read(12'h020, log);
    `T.counter(EV_BAD_TXN, bad_after);
    `T.counter(EV_ABT_EXPLICIT, explicit_after);
    case (rsp.kind)
      TRSP_ABORT: begin
        check(rsp.cause == CAUSE_EXPLICIT && rsp.depth == 0, $sformatf("ABORT with cause %s depth %0d",
                                                                      rsp.cause.name(), rsp.depth));
        check(explicit_after == explicit_before + 1, "EV_ABT_EXPLICIT did not count the abort");
        check(!log[0], $sformatf("ERR_LOG reads %h after an abort and its acknowledgement", log));
      end
      TRSP_ILLEGAL: begin
        tn_ref_model::explicit_pending = 0;
        check(rsp.cause == CAUSE_ILLEGAL, $sformatf("ILLEGAL with cause %s", rsp.cause.name()));
        check(log[0] && log[12:8] == 5'(ERR_TXN_NO_BEGIN), $sformatf("ERR_LOG reads %h, expected ERR_TXN_NO_BEGIN",
                                                                     log));
        check(bad_after == bad_before + 1, "EV_BAD_TXN did not count the command");
        check(explicit_after == explicit_before, "EV_ABT_EXPLICIT counted an illegal command");
        `T.reg_write(12'h020, 32'h1);
      end
      default: fail($sformatf("TABORT with no transaction answered %s", rsp.kind.name()));
    endcase
    `T.reg_read(12'h010, status);
    check(status[9:0] == 0, $sformatf("TXN_STATUS reads %h after TABORT with no transaction", status));

    // The lines keep their data, and a transaction then commits
    `T.sweep(lines);
    tbegin();
    foreach (lines[i]) `T.st(addr_of(lines[i]) + 16, 8'hff, 1);
    begin
      txn_rsp_t done;
      tend(done);
      check(done.kind == TRSP_COMMIT, $sformatf("transaction after the TABORT answered %s", done.kind.name()));
    end
    `T.wait_quiet();
    `T.sweep(lines);
    `T.check_log_clean();
  endtask

  // ===========================================================================
  // PROTOCOL MODEL CASES
  // ===========================================================================
  // X in S is the only way outside the read set when a fill evicts it, while its Upgrade waits in the
  // L2. The L2 then evicts X ahead of the Upgrade, which it answers with data.
  task automatic test_notice_upgrade();
    line_addr_t lines[$];
    line_addr_t target;
    line_addr_t other;
    longint unsigned start;
    logic [31:0] inserts_before, inserts_after;
    int unsigned with_data;
    int unsigned snoop_data;
    bit taken;
    ld_kind_e kind;
    logic [63:0] data;
    txn_rsp_t rsp;
    reg_pf_off();
    target = make_line(38000, 100);
    other = make_line(38010, 100);
    for (int i = 0; i < NumWays - 1; i++) lines.push_back(make_line(38001 + i, 100));
    `L2.grant_shared_pct = 100;
    `T.load_wait(0, addr_of(target), SIZE_8, kind, data);
    `T.wait_quiet();
    check(`L2.dut_of(target) == MESI_S, $sformatf("X granted %s, expected S", mesi_name(`L2.dut_of(target))));
    tbegin();
    read_set_of(lines);
    `T.counter(EV_SIG_INSERT, inserts_before);
    with_data = `L2.upgrades_with_data;
    `L2.latency_min = 200;
    `L2.latency_max = 200;
    `T.st(addr_of(target) + 8, 8'hff);
    taken = 0;
    start = cycle;
    while (!taken && cycle - start < 500) begin
      foreach (`L2.ops[i])
        if (`L2.ops[i].agent == AgentDut && `L2.ops[i].kind == OP_UPGRADE && line_of(`L2.ops[i].addr) == target)
          taken = 1;
      @(posedge clk_i);
    end
    check(taken, "no Upgrade for X reached the L2");
    `L2.latency_min = 15;
    `L2.latency_max = 15;
    `T.load_wait(1, addr_of(other), SIZE_8, kind, data);
    `T.cycles(30);
    `T.counter(EV_SIG_INSERT, inserts_after);
    check(inserts_after == inserts_before, "the fill evicted a read-set way although X was outside the read set");
    check(!`L2.notices_for.exists(target), "the fill acknowledgement named X in a victim notice");
    void'(`L2.submit(OP_EVICT, 0, target, '0, '0));
    `T.wait_quiet();
    check(`L2.upgrades_with_data == with_data + 1, "the Upgrade of X was not answered with data");
    check(`L2.dut_of(target) == MESI_M, $sformatf("the L2 lists this L1 as %s for X, expected owner",
                                                  mesi_name(`L2.dut_of(target))));
    check(!`L2.notices_for.exists(target), "a victim notice named X");
    snoop_data = `L2.snoop_data;
    void'(`L2.submit(OP_PEER_READ, 1, target, '0, '0));
    `T.wait_quiet();
    check(`L2.snoop_data == snoop_data + 1, "the peer read of X got no snoop data from this L1");
    tend(rsp);
    check(rsp.kind == TRSP_COMMIT, $sformatf("the transaction answered %s %s", rsp.kind.name(), rsp.cause.name()));
    `L2.latency_min = 15;
    `L2.latency_max = 60;
    `L2.grant_shared_pct = 30;
    `T.wait_quiet();
    `T.sweep({lines, target, other});
  endtask

  // A prefetch of X into a set of read-set lines has its first beat in when a demand load of X
  // promotes it
  task automatic test_promoted_prefetch();
    line_addr_t lines[$];
    line_addr_t target;
    line_addr_t before_target;
    longint unsigned start;
    logic [31:0] inserts_before, inserts_after;
    int unsigned declined;
    int id;
    ld_kind_e kind;
    logic [63:0] data;
    txn_rsp_t rsp;
    int tag;
    `T.reg_write(12'h004, 32'h0008_0441);
    target = make_line(38200, 102);
    before_target = target - 1;
    for (int i = 0; i < NumWays; i++) lines.push_back(make_line(38201 + i, 102));
    tbegin();
    read_set_of(lines);
    `T.counter(EV_SIG_INSERT, inserts_before);
    declined = `L2.declined;
    `L2.hold_second_beats = 1;
    `L2.send_stall_pct = 0;
    void'(`CORE.load(0, addr_of(before_target), SIZE_8));
    id = -1;
    start = cycle;
    while (id < 0 && cycle - start < 1000) begin
      foreach (`L2.ops[i])
        if (`L2.ops[i].agent == AgentDut && line_of(`L2.ops[i].addr) == target)
          foreach (`L2.rdat_jobs[k])
            if (`L2.rdat_jobs[k].head.id == `L2.ops[i].id && `L2.rdat_jobs[k].started) id = `L2.ops[i].id;
      @(posedge clk_i);
    end
    if (id < 0) begin
      `L2.hold_second_beats = 0;
      fail("no prefetch of X started its answer");
      return;
    end
    tag = `CORE.load(1, addr_of(target) + 24, SIZE_8, 1);
    `T.cycles(20);
    `L2.hold_second_beats = 0;
    start = cycle;
    while (!`CORE.result_ready(tag) && cycle - start < 2000) @(posedge clk_i);
    check(`CORE.result_ready(tag) && `CORE.result_kind[tag] == LD_HIT, "the demand load of X did not return a HIT");
    `T.cycles(40);
    check(`L2.fill_installed.exists(target) && `L2.fill_installed[target], "the fill of X was not acknowledged installed");
    check(`L2.declined == declined, "the promoted prefetch was declined");
    `T.counter(EV_SIG_INSERT, inserts_after);
    check(inserts_after > inserts_before, "no read-set line went into the signature for X");
    tend(rsp);
    check(rsp.kind == TRSP_COMMIT, $sformatf("the transaction answered %s %s", rsp.kind.name(), rsp.cause.name()));
    `T.wait_quiet();
    `T.sweep({lines, target});
  endtask

  // The retire of a transactional load is swept over the cycles around a peer's SnpInvalid to its line
  task automatic test_retire_snoop_sweep();
    ld_kind_e kind;
    logic [63:0] data;
    line_addr_t line;
    longint unsigned start;
    txn_rsp_t rsp;
    int unsigned tag;
    int lq;
    bit sent;
    `T.expect_clean_log = 0;
    reg_pf_off();
    for (int offset = 0; offset < 12; offset++) begin
      line = make_line(38300 + offset, 103 + offset % 8);
      tbegin();
      `CORE.park_next = 1;
      `T.load_wait(0, addr_of(line), SIZE_8, kind, data, 1);
      `CORE.park_next = 0;
      lq = `CORE.lq_of_tag(`CORE.next_tag - 1);
      check(lq >= 0, "the parked load has no LQ entry");
      tag = `L2.submit(OP_PEER_WRITE, 1, line, '1, rand_line());
      sent = 0;
      start = cycle;
      `L2.snoop_shared_for.delete(line);
      while (!sent && cycle - start < 500) begin
        foreach (`L2.ops[i]) if (`L2.ops[i].tag == tag && `L2.ops[i].snp_sent != 0) sent = 1;
        if (!sent) @(posedge clk_i);
      end
      check(sent, "the peer write sent no SnpInvalid");
      for (int c = 0; c < 40; c++) begin
        if (c == offset && lq >= 0) `CORE.retire_now(lq);
        @(posedge clk_i);
      end
      check(`L2.snoop_shared_for.exists(line) && !`L2.snoop_shared_for[line],
            $sformatf("retire %0d cycles after the snoop: the snoop was not answered invalid", offset));
      expect_abort(CAUSE_CONFLICT);
      tend(rsp);
      check(rsp.kind != TRSP_COMMIT, $sformatf("retire %0d cycles after the snoop: the transaction committed", offset));
      `T.wait_quiet();
      `T.reg_write(12'h020, 32'h1);
    end
  endtask

  // X is M after a commit while the WriteClean of its older data waits in the L2, so the
  // writeback buffer holds old data and the cache the newest copy. A peer read, and in a second
  // round a peer write, snoops X then, and the data must be the committed data of the cache. An
  // eviction of X would leave only the old data for a snoop, but a line with a writeback entry
  // is never evicted, so the first round checks that a fill which can only take X's way waits
  // for the write acknowledgement.
  task automatic test_old_buffer_data();
    for (int round = 0; round < 2; round++) old_buffer_round(round);
  endtask

  task automatic old_buffer_round(int unsigned round);
    line_addr_t lines[$];
    line_addr_t target;
    line_addr_t other;
    longint unsigned start;
    logic [31:0] inserts_before, inserts_after;
    int unsigned snoop_data;
    int unsigned dropped;
    int unsigned tag;
    int fill;
    bit held;
    ld_kind_e kind;
    logic [63:0] data;
    txn_rsp_t rsp;
    reg_pf_off();
    target = make_line(38400 + 20 * round, 104 + round);
    other = make_line(38410 + 20 * round, 104 + round);
    for (int i = 0; i < NumWays - 1; i++) lines.push_back(make_line(38401 + 20 * round + i, 104 + round));
    `T.sweep({target});
    `T.st(addr_of(target) + 8, 8'hff);
    `T.wait_quiet();
    `L2.grant_shared_pct = 0;
    `T.sweep(lines);
    `T.wait_quiet();

    // Commit with the WriteClean held
    `L2.hold_writes = 1;
    tbegin();
    `T.st(addr_of(target) + 16, 8'hff, 1);
    tend(rsp);
    check(rsp.kind == TRSP_COMMIT, $sformatf("the store to X answered %s %s", rsp.kind.name(), rsp.cause.name()));
    held = 0;
    start = cycle;
    while (!held && cycle - start < 500) begin
      held = writeclean_waiting(target);
      @(posedge clk_i);
    end
    check(held, "no WriteClean of X reached the L2");

    // The snoop meets the old data in the buffer and the new data in the cache
    snoop_data = `L2.snoop_data;
    dropped = `L2.writes_dropped;
    tag = `L2.submit(round == 0 ? OP_PEER_READ : OP_PEER_WRITE, 1, target, 64'h00ff_0000_0000_0000, rand_line());
    start = cycle;
    while (!`L2.op_done(tag) && cycle - start < 1000) @(posedge clk_i);
    check(`L2.op_done(tag), "the peer operation on X did not finish");
    check(`L2.snoop_data == snoop_data + 1, "the snoop of X was answered without data");
    check(writeclean_waiting(target), "the WriteClean of X left the L2 before the snoop was answered");
    check(`L2.line_data(target) == tn_ref_model::global_line(target), "the L2 image of X differs from the model");

    if (round == 0) begin
      // X is the only way outside the write set, so the fill can only take X's way
      tbegin();
      `T.load_wait(0, addr_of(target), SIZE_8, kind, data, 1);
      foreach (lines[i]) `T.st(addr_of(lines[i]) + 24, 8'hff, 1);
      settle(80);
      `T.counter(EV_SIG_INSERT, inserts_before);
      fill = `CORE.load(1, addr_of(other), SIZE_8);
      `T.cycles(300);
      check(!`CORE.result_ready(fill), "a fill evicted X while its WriteClean was outstanding");
      check(writeclean_waiting(target), "the WriteClean of X was answered while held");
      `T.load_wait(0, addr_of(target) + 8, SIZE_8, kind, data);
      check(kind == LD_HIT, $sformatf("a load of X answered %s while its WriteClean was outstanding", kind.name()));
      `T.counter(EV_SIG_INSERT, inserts_after);
      check(inserts_after == inserts_before, "X went into the signature while its WriteClean was outstanding");

      // Released, the WriteClean is dropped and X leaves
      `L2.hold_writes = 0;
      start = cycle;
      while (!`CORE.result_ready(fill) && cycle - start < 2000) @(posedge clk_i);
      check(`CORE.result_ready(fill) && `CORE.result_kind[fill] == LD_HIT,
            "the fill did not complete after the write acknowledgement");
      `T.counter(EV_SIG_INSERT, inserts_after);
      check(inserts_after == inserts_before + 1, "X did not leave into the signature after the acknowledgement");

      // The L2 evicts X, which is absent with no writeback entry
      snoop_data = `L2.snoop_data;
      tag = `L2.submit(OP_EVICT, 0, target, '0, '0);
      start = cycle;
      while (!`L2.op_done(tag) && cycle - start < 1000) @(posedge clk_i);
      check(`L2.op_done(tag), "the L2 eviction of X did not finish");
      expect_abort(CAUSE_CAPACITY);
      check(`L2.snoop_data == snoop_data, "the eviction snoop of an absent X was answered with data");
    end
    `L2.hold_writes = 0;
    `L2.grant_shared_pct = 30;
    `T.wait_quiet();
    check(`L2.writes_dropped == dropped + 1, "the WriteClean of X was not dropped after a snoop took ownership");
    check(`L2.line_data(target) == tn_ref_model::global_line(target), "the L2 image of X differs from the model");
    `T.sweep({target, other});
    `T.sweep(lines);
  endtask

  // SNOOP DATA FROM THE WRITEBACK BUFFER
  // A dirty victim whose WriteBack the L2 holds back is snooped by a peer read. The line is
  // absent, so the data must come from the writeback entry.
  task automatic test_snoop_wb_data();
    line_addr_t target;
    line_addr_t lines[$];
    longint unsigned start;
    int unsigned tag;
    int unsigned snoop_data;
    bit held;
    reg_pf_off();
    target = make_line(39500, 112);
    for (int i = 0; i < NumWays; i++) lines.push_back(make_line(39501 + i, 112));
    `T.sweep({target});
    `T.st(addr_of(target) + 8, 8'hff);
    `T.wait_quiet();

    // Evict X with its WriteBack held
    `L2.hold_writes = 1;
    `T.sweep(lines);
    `T.wait_write_back(target, held);
    check(held, "no WriteBack of X reached the L2");

    // Peer read while the WriteBack waits
    snoop_data = `L2.snoop_data;
    tag = `L2.submit(OP_PEER_READ, 1, target, '0, '0);
    start = cycle;
    while (!`L2.op_done(tag) && cycle - start < 1000) @(posedge clk_i);
    check(`L2.op_done(tag), "the peer read of X did not finish");
    check(`L2.snoop_data == snoop_data + 1, "the SnpShared to X in the writeback buffer was answered without data");

    `L2.hold_writes = 0;
    `T.wait_quiet();
    check(`L2.line_data(target) == tn_ref_model::global_line(target), "the L2 image of X differs from the model");
  endtask

  // MERGE LIMIT
  // Nine loads wait on one missing line. Eight may wait on its MSHR, so the ninth must replay
  // with RPL_MERGE_FULL until the fill arrives.
  task automatic test_merge_limit();
    line_addr_t line;
    int unsigned replays_before;
    reg_pf_off();
    `L2.latency_min = 300;
    `L2.latency_max = 300;
    line = make_line(39600, 113);
    replays_before = `CORE.replay_count[RPL_MERGE_FULL];
    for (int i = 0; i < MergeMax + 1; i++) void'(`CORE.load(i % 2, addr_of(line) + 4 * i, SIZE_4));
    `T.wait_quiet();
    check(`CORE.replay_count[RPL_MERGE_FULL] > replays_before,
          $sformatf("%0d loads to one missing line gave no RPL_MERGE_FULL", MergeMax + 1));
  endtask

  // USEFUL PREFETCH COUNT
  // X is prefetched, then a demand miss to Y in the same set leaves X unused, and EV_PF_USEFUL
  // must not move. The first demand load of X then counts once.
  task automatic test_pf_useful_count();
    line_addr_t target;
    line_addr_t other;
    longint unsigned start;
    logic [31:0] useful_before, useful_after;
    bit fetched;
    ld_kind_e kind;
    logic [63:0] data;
    `T.reg_write(12'h004, 32'h0008_0441);
    target = make_line(39700, 114);
    other = make_line(39701, 114);

    // Prefetch of X
    void'(`CORE.load(0, addr_of(target - 1), SIZE_8));
    fetched = 0;
    start = cycle;
    while (!fetched && cycle - start < 1000) begin
      foreach (`L2.ops[i])
        if (`L2.ops[i].agent == AgentDut && line_of(`L2.ops[i].addr) == target) fetched = 1;
      @(posedge clk_i);
    end
    check(fetched, "no prefetch of X reached the L2");
    `T.wait_quiet();
    reg_pf_off();

    // A demand miss in the set of X
    `T.counter(EV_PF_USEFUL, useful_before);
    `T.load_wait(0, addr_of(other), SIZE_8, kind, data);
    settle(60);
    `T.counter(EV_PF_USEFUL, useful_after);
    check(useful_after == useful_before, $sformatf("EV_PF_USEFUL moved from %0d to %0d with no demand load of X",
                                                   useful_before, useful_after));

    // The first demand load of X
    `T.load_wait(1, addr_of(target) + 8, SIZE_8, kind, data);
    check(kind == LD_HIT, $sformatf("the demand load of X answered %s", kind.name()));
    settle(20);
    `T.counter(EV_PF_USEFUL, useful_after);
    check(useful_after == useful_before + 1, $sformatf("EV_PF_USEFUL moved from %0d to %0d with one demand load of X",
                                                       useful_before, useful_after));
  endtask

endmodule
