`include "tn_tb_test.svh"

module tn_tb_cover_tests
  import tn_pkg::*;
  import tn_tb_pkg::*;
(
  input logic clk_i
);

`define CORE tn_tb_top.u_core
`define L2 tn_tb_top.u_l2
`define T tn_tb_top.u_tests
`define SU tn_tb_top.u_susp_tests

  localparam logic [ApbAddrW-1:0] RegPfCtrl = 12'h004;
  localparam logic [ApbAddrW-1:0] RegErrLog = 12'h020;
  localparam logic [ApbAddrW-1:0] RegErrCount = 12'h02C;
  localparam logic [31:0] PfOff = 32'h0008_0420;
  localparam logic [31:0] PfNextLine = 32'h0008_0421;
  localparam logic [31:0] PfStride = 32'h0808_0442;
  localparam int unsigned FabricUnit = 5;

  `TN_TEST("cover_fabric_errors", test_fabric_errors())
  `TN_TEST("cover_refused_beside_good", test_refused_beside_good())
  `TN_TEST("cover_credit_wait", test_credit_wait())
  `TN_TEST("cover_notices_full", test_notices_full())
  `TN_TEST("cover_wb_poison_snoop", test_wb_poison_snoop())
  `TN_TEST("cover_susp_outranked", test_susp_outranked())
  `TN_TEST("cover_pf_stop", test_pf_stop())
  `TN_TEST("cover_stride_alloc", test_stride_alloc())
  `TN_TEST("cover_promote_slot", test_promote_slot())
  `TN_TEST("cover_evict_at_retire", test_evict_at_retire())
  `TN_TEST("cover_susp_wakeup", test_susp_wakeup())

  // ===========================================================================
  // PORT MONITOR
  // ===========================================================================
  longint unsigned both_answered_at;  // last cycle with a load response on both ports
  longint unsigned answered_at[NumLdPorts];  // last cycle with a load response, by port
  longint unsigned req_at[line_addr_t];  // last REQ for a line
  logic [FabIdW-1:0] req_id[line_addr_t];
  req_op_e         req_op[line_addr_t];
  int unsigned     rdat_beats[logic [FabIdW-1:0]];
  line_addr_t      id_line[logic [FabIdW-1:0]];
  int unsigned     id_beats[logic [FabIdW-1:0]];
  longint unsigned filled_at[line_addr_t];  // second beat of the answer to a read
  line_addr_t      victim_of[line_addr_t];  // victim notice of the fill acknowledgement of a line
  longint unsigned missed_at[int unsigned];  // last MISS answer, by LQ id

  always @(posedge clk_i) begin
    if (tn_tb_top.ld_rsp_valid == '1) both_answered_at = cycle;
    for (int p = 0; p < NumLdPorts; p++) if (tn_tb_top.ld_rsp_valid[p]) answered_at[p] = cycle;
    for (int p = 0; p < NumLdPorts; p++)
      if (tn_tb_top.ld_rsp_valid[p] && tn_tb_top.ld_rsp[p].kind == LD_MISS) missed_at[tn_tb_top.ld_rsp[p].lq_id] = cycle;
    if (tn_tb_top.req_valid) begin
      req_at[line_of(tn_tb_top.req.addr)] = cycle;
      req_id[line_of(tn_tb_top.req.addr)] = tn_tb_top.req.id;
      req_op[line_of(tn_tb_top.req.addr)] = tn_tb_top.req.op;
      id_line[tn_tb_top.req.id] = line_of(tn_tb_top.req.addr);
      id_beats[tn_tb_top.req.id] = 0;
    end
    if (tn_tb_top.rdat_valid) begin
      logic [FabIdW-1:0] id;
      id = tn_tb_top.rdat.id;
      rdat_beats[id] = rdat_beats.exists(id) ? rdat_beats[id] + 1 : 1;
      if (id_line.exists(id)) begin
        id_beats[id]++;
        if (id_beats[id] == 2) filled_at[id_line[id]] = cycle;
      end
    end
    if (tn_tb_top.srsp_valid && tn_tb_top.srsp.op == SRSP_FILL_ACK && tn_tb_top.srsp.victim_valid)
      victim_of[tn_tb_top.srsp.line] = tn_tb_top.srsp.victim;
  end

  // ===========================================================================
  // HELPERS
  // ===========================================================================
  task automatic log_read(output logic [31:0] log, output logic [31:0] count);
    `T.reg_read(RegErrLog, log);
    `T.reg_read(RegErrCount, count);
  endtask

  task automatic log_clear();
    `T.reg_write(RegErrLog, 32'h1);
  endtask

  // Waits for the REQ of a line sent after a given cycle
  task automatic wait_req(input line_addr_t line, input longint unsigned since, output bit seen,
                          input int unsigned timeout = 2000);
    longint unsigned start;
    start = cycle;
    seen = 0;
    while (!seen && cycle - start < timeout) begin
      @(posedge clk_i);
      seen = req_at.exists(line) && req_at[line] >= since;
    end
  endtask

  // ===========================================================================
  // BAD FABRIC INPUT IN BURSTS
  // ===========================================================================
  // Bad RDAT beats every cycle and bad RSP grants as fast as the RSP credits allow, so both
  // channels are refused in one cycle and the error queues fill. An illegal TEND and a clear of
  // the error log fall inside the burst.
  task automatic test_fabric_errors();
    localparam int unsigned Beats = 48;
    localparam int unsigned Grants = 24;
    logic [31:0] fabric_before, fabric_after, txn_before, txn_after;
    logic [31:0] log, count;
    txn_rsp_t    rsp;
    `T.expect_clean_log = 0;
    `T.reg_write(RegPfCtrl, PfOff);
    `T.counter(EV_BAD_FABRIC, fabric_before);
    `T.counter(EV_BAD_TXN, txn_before);

    // Ids 16 to 23 are read ids with nothing outstanding while the cache is idle
    for (int i = 0; i < Beats; i++) `L2.inject_free_rdat(FabIdW'(16 + i % 8), 1'(i % 2), MESI_E);
    for (int i = 0; i < Grants; i++) `L2.inject_rsp(RSP_GRANT, FabIdW'(16 + i % 8));
    `T.cycles(6);
    `CORE.txn_command(TCMD_END, rsp);
    check(rsp.kind == TRSP_ILLEGAL, $sformatf("TEND with no transaction answered %s during the burst",
                                              rsp.kind.name()));
    log_clear();
    while (`L2.free_rdat.size() != 0 || `L2.raw_rsp.size() != 0) @(posedge clk_i);
    `T.cycles(16);

    // Every refused message counts, whether or not its report reached the log
    `T.counter(EV_BAD_FABRIC, fabric_after);
    check(fabric_after - fabric_before == Beats + Grants,
          $sformatf("EV_BAD_FABRIC moved by %0d for %0d bad messages", fabric_after - fabric_before, Beats + Grants));
    `T.counter(EV_BAD_TXN, txn_after);
    check(txn_after - txn_before == 1, $sformatf("EV_BAD_TXN moved by %0d for one illegal TEND",
                                                 txn_after - txn_before));

    // The clear fell inside the burst, so fabric reports were logged after it
    log_read(log, count);
    check(log[0] && log[18:16] == 3'(FabricUnit) &&
          log[12:8] inside {5'(ERR_FAB_BAD_ID), 5'(ERR_FAB_CREDIT)},
          $sformatf("ERR_LOG reads %h after the burst, expected a fabric cause", log));
    check(count >= 1 && count <= Beats + Grants, $sformatf("ERR_COUNT reads %0d after the burst", count));
    log_clear();

    // The same burst with no clear, against ERR_COUNT
    `T.counter(EV_BAD_FABRIC, fabric_before);
    for (int i = 0; i < Beats; i++) `L2.inject_free_rdat(FabIdW'(16 + i % 8), 1'(i % 2), MESI_E);
    for (int i = 0; i < Grants; i++) `L2.inject_rsp(RSP_GRANT, FabIdW'(16 + i % 8));
    while (`L2.free_rdat.size() != 0 || `L2.raw_rsp.size() != 0) @(posedge clk_i);
    `T.cycles(16);
    `T.counter(EV_BAD_FABRIC, fabric_after);
    check(fabric_after - fabric_before == Beats + Grants,
          $sformatf("EV_BAD_FABRIC moved by %0d for %0d bad messages", fabric_after - fabric_before, Beats + Grants));
    log_read(log, count);
    check(log[0] && log[18:16] == 3'(FabricUnit), $sformatf("ERR_LOG reads %h after the second burst", log));
    check(count >= 1 && count <= Beats + Grants, $sformatf("ERR_COUNT reads %0d after the second burst", count));
    note($sformatf("ERR_COUNT %0d for %0d bad messages", count, Beats + Grants));
    log_clear();
    `T.after_bad_input();
    `T.check_log_clean();
  endtask

  // ===========================================================================
  // REFUSED ANSWER BESIDE THE GOOD ONE
  // ===========================================================================
  // A ReadUnique is answered with state S on its id, and the good answer starts between the two
  // beats of the refused one. The good answer must install and the refused one must be dropped.
  task automatic test_refused_beside_good();
    line_addr_t line;
    logic [FabIdW-1:0] id;
    logic [31:0] fabric_before, fabric_after, log, count;
    fab_rdat_t refused;
    longint unsigned start;
    int unsigned beats;
    bit seen;
    `T.expect_clean_log = 0;
    `T.reg_write(RegPfCtrl, PfOff);
    `T.counter(EV_BAD_FABRIC, fabric_before);
    `L2.latency_min = 40;
    `L2.latency_max = 40;
    `L2.send_stall_pct = 0;
    `L2.hold_second_beats = 1;
    line = make_line(60100, 21);
    start = cycle;
    `T.st(addr_of(line) + 16, 8'hff);
    wait_req(line, start, seen);
    check(seen && req_op[line] == REQ_READ_UNIQUE, "the store sent no ReadUnique");
    if (!seen) return;
    id = req_id[line];
    beats = rdat_beats.exists(id) ? rdat_beats[id] : 0;

    // First refused beat now, well ahead of the good answer
    `L2.inject_rdat(id, 1'b0, MESI_S);
    start = cycle;
    while ((rdat_beats.exists(id) ? rdat_beats[id] : 0) < beats + 2 && cycle - start < 500) @(posedge clk_i);
    check(tn_tb_top.rdat.state != MESI_S, "the good answer did not start after the refused beat");

    // Second refused beat between the two good ones; it needs no credit of its own
    refused.id = id;
    refused.beat = 1'b1;
    refused.state = MESI_S;
    refused.poison = 1'b0;
    refused.data = {4{64'hbad0_bad0_bad0_bad0}};
    refused.marks = '0;
    `L2.dup_rdat.push_back(refused);
    `T.cycles(6);
    `L2.hold_second_beats = 0;
    `T.wait_quiet();

    `T.counter(EV_BAD_FABRIC, fabric_after);
    check(fabric_after - fabric_before == 2, $sformatf("EV_BAD_FABRIC moved by %0d for two refused beats",
                                                       fabric_after - fabric_before));
    log_read(log, count);
    check(log[0] && log[12:8] == 5'(ERR_FAB_BAD_STATE) && log[18:16] == 3'(FabricUnit),
          $sformatf("ERR_LOG reads %h, expected ERR_FAB_BAD_STATE from the fabric", log));
    check(count == 2, $sformatf("ERR_COUNT reads %0d, expected 2", count));
    check(`L2.dut_of(line) inside {MESI_E, MESI_M}, "the line is not owned after the good answer");
    log_clear();
    `T.sweep({line});
    `T.after_bad_input();
    `T.check_log_clean();
  endtask

  // ===========================================================================
  // CREDIT STARVATION
  // ===========================================================================
  // The L2 stops granting WDAT and SRSP credits. Fills use up the SRSP credits and uncached
  // stores the WDAT credits, then a WriteBack, more uncached data and a snoop with data all wait
  // for WDAT while the snoop response waits for SRSP.
  task automatic test_credit_wait();
    line_addr_t fills[$];
    line_addr_t dirty[$];
    line_addr_t snooped;
    line_addr_t extra;
    logic [PaW-1:0] base;
    longint unsigned start;
    `T.reg_write(RegPfCtrl, PfOff);
    base = UncachedBase + 48'h2000;
    snooped = make_line(60200, 30);
    for (int i = 0; i < NumWays; i++) dirty.push_back(make_line(60210 + i, 31));
    extra = make_line(60230, 31);
    for (int i = 0; i < 16; i++) fills.push_back(make_line(60300 + i, 40 + i));

    // Owned and dirty lines first
    `T.sweep({snooped});
    `T.st(addr_of(snooped) + 8, 8'hff);
    `T.sweep(dirty);
    foreach (dirty[i]) `T.st(addr_of(dirty[i]) + 24, 8'hff);
    `T.wait_quiet();

    `L2.credit_stall_pct = 100;
    foreach (fills[i]) void'(`CORE.load(i % 2, addr_of(fills[i]), SIZE_8));
    start = cycle;
    while (`L2.out_srsp != 0 && cycle - start < 3000) @(posedge clk_i);
    check(`L2.out_srsp == 0, "the fills did not use up the SRSP credits");
    for (int i = 0; i < 20; i++) `T.st(base + 8 * i, 8'hff, 0, 1);
    start = cycle;
    while (`L2.out_wdat != 0 && cycle - start < 8000) @(posedge clk_i);
    check(`L2.out_wdat == 0, "the uncached stores did not use up the WDAT credits");

    // A dirty victim and a snoop with data join the waiting uncached data
    void'(`CORE.load(0, addr_of(extra), SIZE_8));
    void'(`L2.submit(OP_PEER_READ, 1, snooped, '0, '0));
    `T.cycles(300);

    `L2.credit_stall_pct = 20;
    `T.wait_quiet();
    check(`L2.line_data(snooped) == tn_ref_model::global_line(snooped), "the L2 image of the snooped line differs");
    `T.sweep({snooped, extra});
    `T.sweep(fills);
  endtask

  // ===========================================================================
  // EVERY NOTICE ENTRY WAITING
  // ===========================================================================
  // Clean victims of one set while the L2 holds its notice acknowledgements back, so every
  // notice entry waits and the next clean victim waits for one of them.
  task automatic test_notices_full();
    line_addr_t lines[$];
    int unsigned notices;
    longint unsigned start;
    `T.reg_write(RegPfCtrl, PfOff);
    for (int i = 0; i < 2 * NumWays + 1; i++) lines.push_back(make_line(60400 + i, 50));
    for (int i = 0; i < NumWays; i++) begin
      ld_kind_e kind;
      logic [63:0] data;
      `T.load_wait(0, addr_of(lines[i]), SIZE_8, kind, data);
    end
    `T.wait_quiet();
    notices = `L2.notices_seen;

    `L2.hold_notice_acks = 1;
    for (int i = NumWays; i < lines.size(); i++) void'(`CORE.load(i % 2, addr_of(lines[i]) + 8, SIZE_8));
    start = cycle;
    while (`L2.notices_seen < notices + NtcDepth && cycle - start < 3000) @(posedge clk_i);
    check(`L2.notices_seen == notices + NtcDepth, $sformatf("%0d victim notices before the acknowledgements, expected %0d",
                                                            `L2.notices_seen - notices, NtcDepth));
    `T.cycles(200);
    check(`L2.notices_seen == notices + NtcDepth, "a victim notice was sent with every notice entry waiting");
    `L2.hold_notice_acks = 0;
    `T.wait_quiet();
    check(`L2.notices_seen == notices + NtcDepth + 1, $sformatf("%0d victim notices in all, expected %0d",
                                                                `L2.notices_seen - notices, NtcDepth + 1));
    `T.sweep(lines[NumWays:lines.size()-1]);
  endtask

  // ===========================================================================
  // SNOOP OF A POISONED WRITEBACK
  // ===========================================================================
  // A dirty line from a poisoned fill is evicted, and a peer read meets its WriteBack in the
  // buffer. The snoop data must carry the poison.
  task automatic test_wb_poison_snoop();
    line_addr_t target;
    line_addr_t lines[$];
    longint unsigned start;
    int unsigned snoop_data;
    int unsigned tag;
    bit held;
    `T.expect_clean_log = 0;
    `T.reg_write(RegPfCtrl, PfOff);
    `CORE.allow_poison = 1;
    target = make_line(60500, 60);
    for (int i = 0; i < NumWays; i++) lines.push_back(make_line(60501 + i, 60));
    `L2.poison_lines[target] = 1;
    `L2.grant_modified_pct = 100;
    `T.st(addr_of(target) + 8, 8'hff);
    `T.wait_quiet();
    check(`L2.dut_of(target) == MESI_M, $sformatf("the poisoned line was granted %s, expected M",
                                                  mesi_name(`L2.dut_of(target))));
    `L2.poison_lines.delete(target);
    log_clear();

    // Evict it with its WriteBack held at the L2
    `L2.hold_writes = 1;
    `T.sweep(lines);
    `T.wait_write_back(target, held);
    check(held, "no WriteBack of the poisoned line reached the L2");

    snoop_data = `L2.snoop_data;
    tag = `L2.submit(OP_PEER_READ, 1, target, '0, '0);
    start = cycle;
    while (!`L2.op_done(tag) && cycle - start < 1000) @(posedge clk_i);
    check(`L2.op_done(tag), "the peer read of the poisoned line did not finish");
    check(`L2.snoop_data == snoop_data + 1, "the snoop of the poisoned line was answered without data");
    check(`L2.poison_lines.exists(target), "the snoop data of the poisoned line came without the poison bit");
    `L2.hold_writes = 0;
    `T.wait_quiet();
    check(`L2.line_data(target) == tn_ref_model::global_line(target), "the L2 image of the line differs from the model");
    `L2.grant_modified_pct = 30;
    log_clear();
  endtask

  // ===========================================================================
  // SUSPENDED ACCESS OUTRANKED
  // ===========================================================================
  // A load with both txn and susp on port 1 raises an illegal-sequence abort in the cycle in
  // which a transactional load of a poisoned line on port 0 raises poison. The first raises its
  // request in C1 and the second in C3, so the load with both flags is taken two cycles later.
  // Poison ranks above the illegal sequence, and EV_ABT_SUSP counts the abort all the same.
  task automatic test_susp_outranked();
    line_addr_t poisoned;
    line_addr_t plain;
    int unsigned mark;
    longint unsigned issued;
    int unsigned tries;
    bit met;
    ld_kind_e kind;
    logic [63:0] data;
    logic [31:0] susp_before, susp_after, poison_before, poison_after, illegal_before, illegal_after;
    logic [31:0] bad_before, bad_after;
    `T.expect_clean_log = 0;
    `T.reg_write(RegPfCtrl, PfOff);
    `CORE.allow_poison = 1;
    met = 0;
    tries = 0;
    while (!met && tries < 8) begin
      poisoned = make_line(60600 + tries, 70 + tries);
      plain = make_line(60700 + tries, 80 + tries);
      `L2.poison_lines[poisoned] = 1;
      `T.load_wait(0, addr_of(poisoned), SIZE_8, kind, data);
      check(kind == LD_ERROR, "the load of the poisoned fill did not fail");
      `T.sweep({plain});
      `T.wait_quiet();
      log_clear();
      `T.counter(EV_ABT_SUSP, susp_before);
      `T.counter(EV_ABT_POISON, poison_before);
      `T.counter(EV_ABT_ILLEGAL, illegal_before);
      `T.counter(EV_BAD_TXN, bad_before);

      `SU.tbegin();
      mark = `CORE.txn_log.size();
      @(posedge clk_i);
      issued = cycle;
      void'(`CORE.load(0, addr_of(poisoned) + 16, SIZE_8, 1));
      repeat (2) @(posedge clk_i);
      void'(`CORE.load(1, addr_of(plain) + 16, SIZE_8, 1, 0, 0, '0, -1, 1));
      `SU.wait_abort(mark, CAUSE_POISON, "poison beside a load with txn and susp");
      `T.wait_quiet();
      met = answered_at[0] > issued && answered_at[1] == answered_at[0] + 2;
      note($sformatf("try %0d: both requests raised in one cycle: %0b", tries, met));

      `T.counter(EV_ABT_SUSP, susp_after);
      `T.counter(EV_ABT_POISON, poison_after);
      `T.counter(EV_ABT_ILLEGAL, illegal_after);
      `T.counter(EV_BAD_TXN, bad_after);
      check(poison_after - poison_before == 1 && illegal_after == illegal_before,
            $sformatf("the abort counted %0d under poison and %0d under illegal sequence",
                      poison_after - poison_before, illegal_after - illegal_before));
      check(susp_after - susp_before == 1, $sformatf("EV_ABT_SUSP moved by %0d", susp_after - susp_before));
      check(bad_after - bad_before == 1, $sformatf("EV_BAD_TXN moved by %0d for the load with txn and susp",
                                                   bad_after - bad_before));
      log_clear();
      tries++;
    end
    check(met, "the two requests were never raised in the same cycle");
  endtask

  // ===========================================================================
  // PREFETCH STOPPED AT TBEGIN
  // ===========================================================================
  // THR_HIGH 0 and one abort in the history stop prefetching in every transaction. TBEGIN lands
  // while a stride stream keeps the prefetch queue busy, and no probe may go out afterwards
  // while the transaction runs.
  task automatic test_pf_stop();
    line_addr_t base_line;
    logic [31:0] issued_at_begin, issued_at_end;
    txn_rsp_t rsp;
    int unsigned mark;
    `T.reg_write(RegPfCtrl, 32'h0800_0042);
    mark = `CORE.txn_log.size();
    `SU.tbegin();
    `CORE.txn_command(TCMD_ABORT, rsp);
    check(rsp.kind == TRSP_ABORT, $sformatf("TABORT answered %s", rsp.kind.name()));
    `T.wait_quiet();

    for (int round = 0; round < 6; round++) begin
      base_line = make_line(61000 + 64 * round, 0);
      for (int i = 0; i < 16; i++) begin
        void'(`CORE.load(i % 2, addr_of(base_line + line_addr_t'(i)), SIZE_8, 0, 0, 0, PcW'(48'h4000 + 16 * round)));
        if (i % 2 == 1) @(posedge clk_i);
      end
      `T.cycles(round);
      `SU.tbegin();
      `T.cycles(12);
      `T.counter(EV_PF_ISSUE, issued_at_begin);
      for (int i = 16; i < 32; i++) begin
        void'(`CORE.load(i % 2, addr_of(base_line + line_addr_t'(i)), SIZE_8, 1, 0, 0, PcW'(48'h4000 + 16 * round)));
        `T.cycles(3);
      end
      `T.wait_quiet();
      `T.counter(EV_PF_ISSUE, issued_at_end);
      check(issued_at_end == issued_at_begin, $sformatf("round %0d: %0d prefetch probes inside a stopped transaction",
                                                       round, issued_at_end - issued_at_begin));
      `CORE.txn_command(TCMD_ABORT, rsp);
      check(rsp.kind == TRSP_ABORT, $sformatf("round %0d: TABORT answered %s", round, rsp.kind.name()));
      `T.wait_quiet();
    end
  endtask

  // ===========================================================================
  // STRIDE ALLOCATION BESIDE AN UPDATE
  // ===========================================================================
  // Sixty-four PCs fill the stride table, so the next allocation falls on the entry of the first
  // PC. Port 1 then trains that PC while port 0 trains a new one in the same cycle.
  task automatic test_stride_alloc();
    line_addr_t lines[$];
    int tags[2];
    ld_kind_e kind;
    logic [63:0] data;
    `T.reg_write(RegPfCtrl, PfStride);
    for (int i = 0; i < PfEntries; i++) begin
      int tag;
      tag = `CORE.load(0, addr_of(make_line(62000 + 3 * i, i % NumSets)), SIZE_8, 0, 0, 0, PcW'(48'h10_0000 + 4 * i));
      while (!`CORE.result_ready(tag)) @(posedge clk_i);
    end
    `T.wait_quiet();
    for (int round = 0; round < 4; round++) begin
      @(posedge clk_i);
      tags[0] = `CORE.load(0, addr_of(make_line(62500 + round, 90 + round)), SIZE_8, 0, 0, 0,
                           PcW'(48'h20_0000 + 4 * round));
      tags[1] = `CORE.load(1, addr_of(make_line(62000 + 7 * (round + 1), 0)), SIZE_8, 0, 0, 0,
                           PcW'(48'h10_0000 + 8 * round));
      `T.wait_quiet();
    end
    `T.sweep({make_line(62500, 90), make_line(62007, 0)});
  endtask

  // ===========================================================================
  // DEMAND LOAD ON A PREFETCH FILL
  // ===========================================================================
  // A next-line prefetch has its first beat in and its second held. A demand load on port 0 is
  // swept over the cycles around the release of the second beat, so one meets the fill buffer
  // slot after the MSHR has finished.
  task automatic test_promote_slot();
    line_addr_t previous;
    line_addr_t target;
    longint unsigned start;
    int id;
    int tag;
    `T.reg_write(RegPfCtrl, PfNextLine);
    `L2.send_stall_pct = 0;
    `L2.interleave = 0;
    for (int offset = 0; offset < 12; offset++) begin
      previous = make_line(63000 + 4 * offset, 2 * offset);
      target = previous + 1;
      `L2.hold_second_beats = 1;
      void'(`CORE.load(1, addr_of(previous), SIZE_8));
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
        fail($sformatf("offset %0d: no prefetch of the next line started its answer", offset));
        return;
      end
      `T.cycles(4);
      `L2.hold_second_beats = 0;
      `T.cycles(offset);
      tag = `CORE.load(0, addr_of(target) + 8, SIZE_8);
      start = cycle;
      while (!`CORE.result_ready(tag) && cycle - start < 2000) @(posedge clk_i);
      check(`CORE.result_ready(tag) && `CORE.result_kind[tag] == LD_HIT,
            $sformatf("offset %0d: the demand load of the prefetched line did not return a HIT", offset));
      `T.wait_quiet();
    end
  endtask

  // ===========================================================================
  // EVICTION IN THE CYCLE OF THE RETIRE
  // ===========================================================================
  // An executed load of the line that a fill will evict is held unretired, and its retire is
  // swept over the cycles after the last beat of that fill.
  task automatic test_evict_at_retire();
    line_addr_t lines[$];
    line_addr_t incoming;
    longint unsigned start;
    int lq;
    int tag;
    int unsigned victims;
    ld_kind_e kind;
    logic [63:0] data;
    `T.reg_write(RegPfCtrl, PfOff);
    `L2.send_stall_pct = 0;
    `L2.interleave = 0;
    victims = 0;
    for (int offset = 0; offset < 16; offset++) begin
      int unsigned set;
      set = 100 + offset;
      lines.delete();
      for (int i = 0; i < NumWays; i++) lines.push_back(make_line(64000 + 16 * offset + i, set));
      incoming = make_line(64000 + 16 * offset + NumWays, set);
      foreach (lines[i]) `T.load_wait(0, addr_of(lines[i]), SIZE_8, kind, data);
      `T.wait_quiet();

      // The held load reads way 0, then every other way is read after it
      `CORE.park_next = 1;
      `T.load_wait(1, addr_of(lines[0]) + 16, SIZE_8, kind, data);
      `CORE.park_next = 0;
      lq = `CORE.lq_of_tag(`CORE.next_tag - 1);
      check(kind == LD_HIT && lq >= 0, $sformatf("offset %0d: the held load answered %s", offset, kind.name()));
      for (int i = 1; i < NumWays; i++) `T.load_wait(0, addr_of(lines[i]) + 8, SIZE_8, kind, data);

      start = cycle;
      tag = `CORE.load(0, addr_of(incoming), SIZE_8);
      while (!(filled_at.exists(incoming) && filled_at[incoming] >= start) && cycle - start < 1000) @(posedge clk_i);
      `T.cycles(offset);
      if (lq >= 0) `CORE.retire_now(lq);
      while (!`CORE.result_ready(tag) && cycle - start < 2000) @(posedge clk_i);
      `T.wait_quiet();
      if (victim_of.exists(incoming) && victim_of[incoming] == lines[0]) victims++;
    end
    note($sformatf("%0d of 16 fills evicted the line of the held load", victims));
    check(victims != 0, "no fill evicted the line of the held load");
  endtask

  // ===========================================================================
  // SUSPENDED LOAD WOKEN ON A WRITE-SET LINE
  // ===========================================================================
  // A suspended load waits on the ReadUnique of a transactional store to other bytes of its
  // line. Fifty-six older loads on the same port wait on seven other fills, all of which land
  // just before that one, so the suspended load is woken last. The store can drain and make the
  // line W in the meantime. The interface then asks for an abort with cause conflict and a HIT
  // with the value from before the transaction. A wake-up ahead of the drain leaves the
  // transaction to commit.
  task automatic test_susp_wakeup();
    line_addr_t target;
    line_addr_t others[$];
    longint unsigned start;
    int unsigned mark;
    int unsigned aborted;
    int tag;
    bit seen;
    cause_e cause;
    `T.reg_write(RegPfCtrl, PfOff);
    `L2.send_stall_pct = 0;
    `L2.interleave = 0;
    `L2.latency_min = 30;
    `L2.latency_max = 30;
    aborted = 0;
    for (int round = 0; round < 4; round++) begin
      target = make_line(65000 + 16 * round, 8 * round);
      others.delete();
      for (int k = 0; k < 7; k++) others.push_back(make_line(65001 + 16 * round + k, 8 * round + 1 + k));
      `T.sweep({target});
      `T.wait_quiet();

      // Take the line away, so the store needs a ReadUnique
      void'(`L2.submit(OP_PEER_WRITE, 2, target, 64'hff00, rand_line()));
      `T.wait_quiet();
      `L2.hold_second_beats = 1;
      start = cycle;
      foreach (others[k])
        for (int j = 0; j < MergeMax; j++)
          void'(`CORE.load(0, addr_of(others[k]) + 8 * j, SIZE_8, 0, 0, 0, '0, MergeMax * k + j));
      while (`CORE.issue_q[0].size() != 0 && cycle - start < 1000) @(posedge clk_i);
      `T.cycles(8);

      `SU.tbegin();
      `T.st(addr_of(target), 8'hff, 1);
      wait_req(target, start, seen);
      check(seen && req_op[target] == REQ_READ_UNIQUE, $sformatf("round %0d: the store sent no ReadUnique", round));
      `SU.suspend();
      mark = `CORE.txn_log.size();
      tag = `CORE.load(0, addr_of(target) + 8, SIZE_8, 0, 0, 0, '0, LqDepth - 1, 1);
      start = cycle;
      while (!(missed_at.exists(LqDepth - 1) && missed_at[LqDepth-1] >= start) && !`CORE.result_ready(tag) &&
             cycle - start < 500)
        @(posedge clk_i);
      check(!`CORE.result_ready(tag) && missed_at.exists(LqDepth - 1) && missed_at[LqDepth-1] >= start,
            $sformatf("round %0d: the suspended load is not waiting on the fill", round));
      while (`L2.rdat_jobs.size() != 0 && !all_started() && cycle - start < 500) @(posedge clk_i);
      `T.cycles(4);
      `L2.hold_second_beats = 0;
      while (!`CORE.result_ready(tag) && cycle - start < 2000) @(posedge clk_i);
      check(`CORE.result_ready(tag) && `CORE.result_kind[tag] == LD_HIT,
            $sformatf("round %0d: the suspended load did not end in a HIT", round));
      `T.cycles(20);
      if (`SU.aborts_since(mark) != 0) begin
        cause = `SU.first_abort_since(mark);
        aborted++;
        check(cause == CAUSE_CONFLICT, $sformatf("round %0d: the wake-up abort has cause %s", round, cause.name()));
      end else begin
        `SU.resume();
        `SU.tend_commit($sformatf("round %0d", round));
      end
      `T.wait_quiet();
      `T.sweep({target});
    end
    note($sformatf("%0d of 4 rounds aborted at the wake-up", aborted));
    check(aborted != 0, "no wake-up of the suspended load met the write-set line");
  endtask

  function automatic bit all_started();
    foreach (`L2.rdat_jobs[k]) if (!`L2.rdat_jobs[k].started) return 0;
    return 1;
  endfunction

endmodule
