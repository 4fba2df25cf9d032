`include "tn_tb_test.svh"

module tn_tb_tests
  import tn_pkg::*;
  import tn_tb_pkg::*;
(
  input  logic clk_i,
  output logic rst_no
);

`define CORE tn_tb_top.u_core
`define L2 tn_tb_top.u_l2
`define APB tn_tb_top.u_apb

  // APB OFFSETS
  localparam logic [ApbAddrW-1:0] RegCtrl = 12'h000;
  localparam logic [ApbAddrW-1:0] RegPfCtrl = 12'h004;
  localparam logic [ApbAddrW-1:0] RegErrInj = 12'h008;
  localparam logic [ApbAddrW-1:0] RegTxnStatus = 12'h010;
  localparam logic [ApbAddrW-1:0] RegStStatus = 12'h014;
  localparam logic [ApbAddrW-1:0] RegErrLog = 12'h020;
  localparam logic [ApbAddrW-1:0] RegErrAddrLo = 12'h024;
  localparam logic [ApbAddrW-1:0] RegErrAddrHi = 12'h028;
  localparam logic [ApbAddrW-1:0] RegErrCount = 12'h02C;
  localparam logic [ApbAddrW-1:0] RegIrqEnable = 12'h030;
  localparam logic [ApbAddrW-1:0] RegIrqStatus = 12'h034;
  localparam logic [ApbAddrW-1:0] RegCntBase = 12'h100;

  string       test_name;
  int unsigned seed;
  bit          ended;
  string       figures[$];
  bit          expect_clean_log = 1;
  bit          go;  // reset done, the selected test starts
  bit          claimed;
  bit          test_done;

  // ===========================================================================
  // RUN CONTROL
  // ===========================================================================
  initial begin
    // Reset falls after time zero. A design started from random two-state values sees no edge
    // when reset is low from the start, and its asynchronous resets then wait for the first clock.
    rst_no = 1'b1;
    rst_no <= 1'b0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($value$plusargs("TRACE_LINE=%h", tn_ref_model::trace_line));
    if ($test$plusargs("TRACE_ALL")) tn_ref_model::trace_all = 1;
    seed_rng(seed);
    tn_ref_model::init_salt ^= {32'h0, seed};
    note($sformatf("test %s seed %0d", test_name, seed));
    if (test_name != "reset_first_access") begin
      repeat (8) @(posedge clk_i);
      rst_no <= 1'b1;
      wait_link();
    end
    go = 1;
    @(posedge clk_i);
    @(posedge clk_i);
    if (!claimed) finish_test($sformatf("unknown test %s", test_name));
    wait (test_done);
    if (!ended) begin
      wait_quiet(40000);
      if (expect_clean_log) check_log_clean();
      finish_test("");
    end
  end

  function automatic void figure(string name, real value, real target);
    figures.push_back($sformatf("FIGURE %s %0.4g %0.4g", name, value, target));
  endfunction

  task automatic finish_test(string reason);
    if (ended) return;
    ended = 1;
    if (reason != "") fail(reason);
    tn_ref_model::tick();
    foreach (figures[i]) $display("%s", figures[i]);
    note($sformatf("%0d checks, %0d loads checked by the reference model, %0d hits, %0d misses, %0d notices",
                   checks, tn_ref_model::loads_checked, `CORE.hits, `CORE.misses, `CORE.notices));
    note($sformatf("replays: bank %0d install %0d smb %0d wb %0d mshr %0d merge %0d tag %0d; corrections %0d",
                   `CORE.replay_count[RPL_BANK], `CORE.replay_count[RPL_INSTALL], `CORE.replay_count[RPL_SMB],
                   `CORE.replay_count[RPL_WB], `CORE.replay_count[RPL_MSHR_FULL],
                   `CORE.replay_count[RPL_MERGE_FULL], `CORE.replay_count[RPL_TAG], `CORE.corrections));
    note($sformatf("L2: %0d requests, %0d WriteBacks, %0d WriteCleans, %0d dropped, %0d notices, %0d fill acks, snoops %0d/%0d/%0d, %0d with data",
                   `L2.reads_seen, `L2.writebacks_seen, `L2.writecleans_seen, `L2.writes_dropped, `L2.notices_seen,
                   `L2.fill_acks_seen, `L2.snoops_sent[0], `L2.snoops_sent[1], `L2.snoops_sent[2], `L2.snoop_data));
    if (failures == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %s", first_failure);
    $finish;
  endtask

  task automatic cycles(int unsigned n);
    repeat (n) @(posedge clk_i);
  endtask

  // The L1 has granted its initial SNP, RSP and RDAT credits
  task automatic wait_link();
    int unsigned waited;
    waited = 0;
    while (!(`L2.cr_snp == SnpQDepth && `L2.cr_rsp == RspQDepth && `L2.cr_rdat == RdatCredits) && waited < 200) begin
      @(posedge clk_i);
      waited++;
    end
    if (waited >= 200)
      fail($sformatf("initial credits not granted: SNP %0d RSP %0d RDAT %0d", `L2.cr_snp, `L2.cr_rsp, `L2.cr_rdat));
  endtask

  function automatic bit peers_busy();
    return `L2.busy_ops() != 0 || tn_tb_top.u_peer1.open_tags.size() != 0 ||
           tn_tb_top.u_peer2.open_tags.size() != 0 || tn_tb_top.u_peer3.open_tags.size() != 0;
  endfunction

  task automatic wait_quiet(int unsigned timeout = 20000);
    longint unsigned start;
    start = cycle;
    while ((`CORE.outstanding() != 0 || !tn_tb_top.st_idle || peers_busy()) && cycle - start < timeout)
      @(posedge clk_i);
    if (cycle - start >= timeout)
      fail($sformatf("no quiet after %0d cycles: %0d loads or stores, store idle %0b, %0d L2 operations",
                     timeout, `CORE.outstanding(), tn_tb_top.st_idle, `L2.busy_ops()));
    cycles(8);
  endtask

  task automatic stop_peers();
    tn_tb_top.u_peer1.enable = 0;
    tn_tb_top.u_peer2.enable = 0;
    tn_tb_top.u_peer3.enable = 0;
  endtask

  task automatic start_peers(line_addr_t lines[$], int unsigned op_pct, int unsigned write_pct, int unsigned txn_pct);
    tn_tb_top.u_peer1.lines = lines;
    tn_tb_top.u_peer2.lines = lines;
    tn_tb_top.u_peer3.lines = lines;
    tn_tb_top.u_peer1.op_pct = op_pct;
    tn_tb_top.u_peer2.op_pct = op_pct;
    tn_tb_top.u_peer3.op_pct = op_pct;
    tn_tb_top.u_peer1.write_pct = write_pct;
    tn_tb_top.u_peer2.write_pct = write_pct;
    tn_tb_top.u_peer3.write_pct = write_pct;
    tn_tb_top.u_peer1.txn_pct = txn_pct;
    tn_tb_top.u_peer2.txn_pct = txn_pct;
    tn_tb_top.u_peer3.txn_pct = txn_pct;
    tn_tb_top.u_peer1.enable = 1;
    tn_tb_top.u_peer2.enable = 1;
    tn_tb_top.u_peer3.enable = 1;
  endtask

  // ===========================================================================
  // ACCESSES
  // ===========================================================================
  function automatic logic [PaW-1:0] rand_addr(line_addr_t lines[$], size_e size);
    logic [PaW-1:0] a;
    a = addr_of(lines[rnd(lines.size())]);
    a[OffW-1:0] = OffW'(rnd(64) & ~(size_bytes(size) - 1));
    return a;
  endfunction

  function automatic size_e rand_size();
    return size_e'(rnd(4));
  endfunction

  function automatic line_addr_t rand_line_addr();
    return make_line(rnd_range(1, 1 << 20), rnd(NumSets));
  endfunction

  task automatic load_wait(input int unsigned port, input logic [PaW-1:0] addr, input size_e size,
                           output ld_kind_e kind, output logic [63:0] data, input bit txn = 0,
                           input bit uncached = 0, input int unsigned timeout = 5000,
                           input bit susp = 0);
    int tag;
    longint unsigned start;
    tag = -1;
    start = cycle;
    while (tag < 0 && cycle - start < timeout) begin
      tag = `CORE.load(port, addr, size, txn, uncached, 0, '0, -1, susp);
      if (tag < 0) @(posedge clk_i);
    end
    while (tag >= 0 && !`CORE.result_ready(tag) && cycle - start < timeout) @(posedge clk_i);
    if (tag < 0 || !`CORE.result_ready(tag)) begin
      fail($sformatf("load of %h got no final response", addr));
      kind = LD_REPLAY;
      data = '0;
      return;
    end
    kind = `CORE.result_kind[tag];
    data = `CORE.result_data[tag];
  endtask

  function automatic logic [63:0] fresh_data(logic [PaW-1:0] addr, logic [7:0] be);
    logic [63:0] now;
    logic [63:0] data;
    now = tn_ref_model::core_value({addr[PaW-1:3], 3'b000}, SIZE_8);
    foreach (`CORE.store_q[i])
      if (`CORE.store_q[i].addr[PaW-1:3] == addr[PaW-1:3])
        for (int b = 0; b < 8; b++) if (`CORE.store_q[i].be[b]) now[b*8+:8] = `CORE.store_q[i].data[b*8+:8];
    data = rand64();
    for (int b = 0; b < 8; b++) if (data[b*8+:8] == now[b*8+:8]) data[b*8+:8] = now[b*8+:8] ^ 8'ha5;
    return data;
  endfunction

  function automatic void st(logic [PaW-1:0] addr, logic [7:0] be, bit txn = 0, bit uncached = 0);
    `CORE.store({addr[PaW-1:3], 3'b000}, fresh_data(addr, be), be, txn, uncached);
  endfunction

  // Loads every line of a list again, so the model checks what it holds
  task automatic sweep(line_addr_t lines[$]);
    ld_kind_e kind;
    logic [63:0] data;
    foreach (lines[i]) begin
      load_wait(i % 2, addr_of(lines[i]) + 8 * rnd(8), SIZE_8, kind, data);
      check(kind == LD_HIT, $sformatf("sweep load of line %h answered %s", lines[i], kind.name()));
    end
  endtask

  // Waits up to 1,000 cycles for a WriteBack of the line from this L1 to reach the L2 model
  task automatic wait_write_back(line_addr_t line, output bit seen);
    longint unsigned start;
    seen = 0;
    start = cycle;
    while (!seen && cycle - start < 1000) begin
      foreach (`L2.ops[i])
        if (`L2.ops[i].agent == AgentDut && `L2.ops[i].kind == OP_WRITE_BACK && line_of(`L2.ops[i].addr) == line)
          seen = 1;
      @(posedge clk_i);
    end
  endtask

  // ===========================================================================
  // REGISTERS
  // ===========================================================================
  task automatic reg_read(input logic [ApbAddrW-1:0] addr, output logic [31:0] data);
    `APB.read(addr, data);
  endtask

  task automatic reg_write(input logic [ApbAddrW-1:0] addr, input logic [31:0] data);
    `APB.write(addr, data);
  endtask

  task automatic counter(input event_e ev, output logic [31:0] value);
    cycles(2);
    `APB.read_counter(ev, value);
  endtask

  task automatic check_log_clean();
    logic [31:0] log;
    reg_read(RegErrLog, log);
    if (log[0] && log[12:8] == 5'(ERR_TXN_NOTICED) && `CORE.retire_races != 0)
      note("ERR_TXN_NOTICED logged after a notice met its retire");
    else if (log[0])
      fail($sformatf("error log holds cause %0d from unit %0d in a test without bad input", log[12:8], log[18:16]));
  endtask

  // The log holds the cause; the counter and ERR_COUNT moved. Then clear it.
  task automatic expect_logged(input err_e cause, input event_e ev, input logic [31:0] ev_before);
    logic [31:0] log;
    logic [31:0] count;
    logic [31:0] ev_now;
    cycles(4);
    reg_read(RegErrLog, log);
    check(log[0] == 1'b1 && log[12:8] == 5'(cause), $sformatf("ERR_LOG reads %h, expected %s logged", log,
                                                              cause.name()));
    reg_read(RegErrCount, count);
    check(count != 0, $sformatf("ERR_COUNT is zero after %s", cause.name()));
    counter(ev, ev_now);
    check(ev_now > ev_before, $sformatf("counter %s did not move for %s", ev.name(), cause.name()));
    reg_write(RegErrLog, 32'h1);
    reg_read(RegErrLog, log);
    check(log[0] == 1'b0, "ERR_LOG not cleared by writing 1");
  endtask

  // The log holds one of the causes, from the unit given; the counter and ERR_COUNT moved
  task automatic expect_logged_any(input err_e causes[$], input int unsigned source, input event_e ev,
                                   input logic [31:0] ev_before);
    logic [31:0] log;
    logic [31:0] count;
    logic [31:0] ev_now;
    bit known;
    string names;
    cycles(4);
    reg_read(RegErrLog, log);
    known = 0;
    names = "";
    foreach (causes[i]) begin
      if (log[12:8] == 5'(causes[i])) known = 1;
      names = {names, i == 0 ? "" : " or ", causes[i].name()};
    end
    check(log[0] == 1'b1 && known, $sformatf("ERR_LOG reads %h, expected %s logged", log, names));
    check(log[18:16] == 3'(source), $sformatf("ERR_LOG source %0d, expected %0d", log[18:16], source));
    if (log[0]) note($sformatf("logged cause %0d", log[12:8]));
    reg_read(RegErrCount, count);
    check(count != 0, $sformatf("ERR_COUNT is zero after %s", names));
    counter(ev, ev_now);
    check(ev_now > ev_before, $sformatf("counter %s did not move for %s", ev.name(), names));
    reg_write(RegErrLog, 32'h1);
    reg_read(RegErrLog, log);
    check(log[0] == 1'b0, "ERR_LOG not cleared by writing 1");
  endtask

  task automatic reg_access(input bit write, input logic [ApbAddrW-1:0] addr, input logic [31:0] wdata,
                            output logic [31:0] rdata, output bit err);
    `APB.access(write, addr, wdata, rdata, err);
  endtask

  task automatic reg_expect(input logic [ApbAddrW-1:0] addr, input logic [31:0] expected, input string what);
    logic [31:0] value;
    reg_read(addr, value);
    check(value == expected, $sformatf("%s: register %h reads %h, expected %h", what, addr, value, expected));
  endtask

  // ===========================================================================
  // DISPATCH
  // ===========================================================================
  `TN_TEST("smoke", test_smoke())
  `TN_TEST("hit_latency", test_hit_latency())
  `TN_TEST("merge_replays", test_merge_replays())
  `TN_TEST("replay_wb", test_replay_wb())
  `TN_TEST("replay_install", test_replay_install())
  `TN_TEST("replay_tag", test_replay_tag())
  `TN_TEST("fill_victims", test_fill_victims())
  `TN_TEST("store_merge", test_store_merge())
  `TN_TEST("ownership_stream", test_ownership_stream())
  `TN_TEST("snoop_states", test_snoop_states())
  `TN_TEST("uncached", test_uncached())
  `TN_TEST("poison", test_poison())
  `TN_TEST("ecc_uncorr", test_ecc_uncorr())
  `TN_TEST("bad_fab_id", test_bad_fab_id())
  `TN_TEST("bad_fab_op", test_bad_fab_op())
  `TN_TEST("bad_dup_beat", test_bad_dup_beat())
  `TN_TEST("bad_credit", test_bad_credit())
  `TN_TEST("bad_credit_return", test_bad_credit_return())
  `TN_TEST("bad_state", test_bad_state())
  `TN_TEST("bad_core", test_bad_core())
  `TN_TEST("reset_mid_traffic", test_reset_mid_traffic())
  `TN_TEST("reset_first_access", test_reset_first_access())
  `TN_TEST("random_init", test_mixed_random(6000))
  `TN_TEST("mixed_random", test_mixed_random(20000))
  `TN_TEST("stream_bw", test_stream_bw())
  `TN_TEST("ld1_correction", test_ld1_correction())
  `TN_TEST("regs_map", test_regs_map())
  `TN_TEST("regs_status", test_regs_status())
  `TN_TEST("bad_rdat_credit", test_bad_rdat_credit())
  `TN_TEST("bad_rdat_write_id", test_bad_rdat_write_id())
  `TN_TEST("bad_rsp_idle_id", test_bad_rsp_idle_id())
  `TN_TEST("bad_grant_upgrade_data", test_bad_grant_upgrade_data())
  `TN_TEST("bad_write_ack_read", test_bad_write_ack_read())
  `TN_TEST("bad_unc_beat", test_bad_unc_beat())
  `TN_TEST("scrub_rewrite", test_scrub_rewrite())
  `TN_TEST("tag_repair_once", test_tag_repair_once())
  `TN_TEST("snoop_spec_safe", test_snoop_spec_safe())

  // ===========================================================================
  // MAIN PATH
  // ===========================================================================
  // A load miss fills and returns a HIT with the L2's value
  task automatic test_smoke();
    ld_kind_e kind;
    logic [63:0] data;
    line_addr_t line;
    line = make_line(12345, 17);
    load_wait(0, addr_of(line) + 8, SIZE_8, kind, data);
    check(kind == LD_HIT, $sformatf("first load answered %s", kind.name()));
    check(data == line_bytes(`L2.line_data(line), 8, SIZE_8),
          $sformatf("first load returned %h, the L2 holds %h", data, line_bytes(`L2.line_data(line), 8, SIZE_8)));
    check(`CORE.misses == 1, $sformatf("expected one MISS, saw %0d", `CORE.misses));
    load_wait(1, addr_of(line) + 16, SIZE_4, kind, data);
    check(kind == LD_HIT, "second load did not hit");
    st(addr_of(line) + 8, 8'hff);
    cycles(2);
    load_wait(0, addr_of(line) + 8, SIZE_8, kind, data);
    check(kind == LD_HIT, "load after store did not hit");
  endtask

  task automatic test_hit_latency();
    ld_kind_e kind;
    logic [63:0] data;
    line_addr_t line;
    int unsigned worst;
    int unsigned cor_before;
    int tag;
    bit seen;

    reg_write(RegCtrl, 32'h0);
    // Prefetch off, so that the one-shot injection lands in the line under test
    reg_write(RegPfCtrl, 32'h0008_0420);
    `L2.send_stall_pct = 0;
    line = make_line(777, 5);
    load_wait(0, addr_of(line), SIZE_8, kind, data);
    wait_quiet();
    worst = 0;
    for (int i = 0; i < 32; i++) begin
      tag = `CORE.load(i % 2, addr_of(line) + 8 * (i % 8), SIZE_8);
      while (!`CORE.result_ready(tag)) @(posedge clk_i);
      check(`CORE.result_kind[tag] == LD_HIT, "resident line did not hit");
      if (`CORE.result_latency[tag] > worst) worst = `CORE.result_latency[tag];
      cycles(rnd(3));
    end
    check(worst == 3, $sformatf("hit latency %0d, expected 3", worst));
    figure("hit_latency_cycles", worst, 3);

    // A single-bit error in word 0 of an install row
    reg_write(RegErrInj, 32'h0);
    reg_write(RegErrInj, 32'h1);
    line = make_line(778, 6);
    load_wait(0, addr_of(line) + 8, SIZE_8, kind, data);
    wait_quiet();
    seen = 0;
    for (int half = 0; half < 2; half++) begin
      cor_before = `CORE.corrections;
      tag = `CORE.load(half, addr_of(line) + 32 * half, SIZE_8);
      while (!`CORE.result_ready(tag)) @(posedge clk_i);
      check(`CORE.result_kind[tag] == LD_HIT, "load of the injected word did not hit");
      if (`CORE.corrections != cor_before) begin
        seen = 1;
        check(`CORE.result_latency[tag] == 4, $sformatf("corrected load took %0d cycles", `CORE.result_latency[tag]));
        figure("hit_latency_corrected_cycles", `CORE.result_latency[tag], 4);
      end
    end
    check(seen, "no load came back on the correction lane after a single-bit injection");
    reg_write(RegErrInj, 32'h0);
  endtask

  task automatic test_merge_replays();
    ld_kind_e kind;
    logic [63:0] data;
    line_addr_t line;
    line_addr_t lines[$];
    logic [31:0] ev_bank, ev_mshr, ev_merge, ev_smb;

    // Bank: same set, same way, other half
    line = make_line(900, 9);
    load_wait(0, addr_of(line), SIZE_8, kind, data);
    wait_quiet();
    for (int i = 0; i < 8; i++) begin
      void'(`CORE.load(0, addr_of(line), SIZE_8));
      void'(`CORE.load(1, addr_of(line) + 32, SIZE_8));
      wait_quiet();
    end
    check(`CORE.replay_count[RPL_BANK] != 0, "two loads to one bank and other rows gave no RPL_BANK");

    // Same row on both ports: both hit
    void'(`CORE.load(0, addr_of(line), SIZE_8));
    void'(`CORE.load(1, addr_of(line) + 8, SIZE_8));
    wait_quiet();

    // Merge full: ten loads wait on one line
    `L2.latency_min = 60;
    `L2.latency_max = 60;
    line = make_line(901, 10);
    for (int i = 0; i < 10; i++) void'(`CORE.load(i % 2, addr_of(line) + 4 * i, SIZE_4));
    wait_quiet();
    check(`CORE.replay_count[RPL_MERGE_FULL] != 0, "ten loads to one missing line gave no RPL_MERGE_FULL");

    // MSHR full: twenty misses at once
    for (int i = 0; i < 20; i++) void'(`CORE.load(i % 2, addr_of(make_line(1000 + i, i)), SIZE_8));
    wait_quiet();
    check(`CORE.replay_count[RPL_MSHR_FULL] != 0, "twenty misses gave no RPL_MSHR_FULL");

    // Store buffer: a partial overlap replays, a full cover is forwarded
    line = make_line(902, 11);
    st(addr_of(line), 8'h0f);
    cycles(2);
    void'(`CORE.load(0, addr_of(line), SIZE_8));
    void'(`CORE.load(1, addr_of(line), SIZE_4));
    wait_quiet();
    check(`CORE.replay_count[RPL_SMB] != 0, "a load over part of a buffered store gave no RPL_SMB");

    // The counters agree with the responses seen
    counter(EV_RPL_BANK, ev_bank);
    counter(EV_RPL_MSHR_FULL, ev_mshr);
    counter(EV_RPL_MERGE_FULL, ev_merge);
    counter(EV_RPL_SMB, ev_smb);
    check(ev_bank == `CORE.replay_count[RPL_BANK], $sformatf("EV_RPL_BANK %0d, responses %0d", ev_bank,
                                                             `CORE.replay_count[RPL_BANK]));
    check(ev_mshr == `CORE.replay_count[RPL_MSHR_FULL], $sformatf("EV_RPL_MSHR_FULL %0d, responses %0d", ev_mshr,
                                                                  `CORE.replay_count[RPL_MSHR_FULL]));
    check(ev_merge == `CORE.replay_count[RPL_MERGE_FULL], $sformatf("EV_RPL_MERGE_FULL %0d, responses %0d",
                                                                    ev_merge, `CORE.replay_count[RPL_MERGE_FULL]));
    check(ev_smb == `CORE.replay_count[RPL_SMB], $sformatf("EV_RPL_SMB %0d, responses %0d", ev_smb,
                                                           `CORE.replay_count[RPL_SMB]));
  endtask

  // A dirty victim sits in the writeback buffer; a miss to it replays
  task automatic test_replay_wb();
    ld_kind_e kind;
    logic [63:0] data;
    line_addr_t victim;
    line_addr_t lines[$];
    int unsigned wb_before;
    `L2.latency_min = 60;
    `L2.latency_max = 60;
    for (int attempt = 0; attempt < 6 && `CORE.replay_count[RPL_WB] == 0; attempt++) begin
      victim = make_line(3000 + attempt, 20 + attempt);
      st(addr_of(victim), 8'hff);
      wait_quiet();
      wb_before = `L2.writebacks_taken;
      for (int i = 0; i < 12 && `L2.writebacks_taken == wb_before; i++) begin
        int tag;
        tag = `CORE.load(0, addr_of(make_line(3100 + 16 * attempt + i, 20 + attempt)), SIZE_8);
        while (!`CORE.result_ready(tag) && `L2.writebacks_taken == wb_before) @(posedge clk_i);
      end
      // The WriteBack waits 60 cycles in the L2: load the victim meanwhile
      for (int i = 0; i < 30; i++) begin
        void'(`CORE.load(1, addr_of(victim), SIZE_8));
        cycles(2);
      end
      wait_quiet();
    end
    check(`CORE.replay_count[RPL_WB] != 0, "a miss to a line in the writeback buffer gave no RPL_WB");
    check(`L2.writebacks_seen != 0, "no WriteBack of a dirty victim");
  endtask

  // Loads hammer a set while lines are installed into it
  task automatic test_replay_install();
    line_addr_t keep;
    `L2.latency_min = 15;
    `L2.latency_max = 30;
    keep = make_line(4000, 33);
    begin
      ld_kind_e kind;
      logic [63:0] data;
      load_wait(0, addr_of(keep), SIZE_8, kind, data);
    end
    for (int round = 0; round < 40 && `CORE.replay_count[RPL_INSTALL] == 0; round++) begin
      void'(`CORE.load(0, addr_of(make_line(4100 + round, 33)), SIZE_8));
      for (int i = 0; i < 60; i++) begin
        if (`CORE.free_count() > 8) void'(`CORE.load(1, addr_of(keep) + 8 * (i % 8), SIZE_8));
        @(posedge clk_i);
      end
    end
    wait_quiet();
    check(`CORE.replay_count[RPL_INSTALL] != 0, "loads to a set during installs gave no RPL_INSTALL");
  endtask

  task automatic test_replay_tag();
    ld_kind_e kind;
    logic [63:0] data;
    line_addr_t line;
    logic [31:0] repairs;
    reg_write(RegPfCtrl, 32'h0008_0420);
    reg_write(RegErrInj, 32'h0);
    reg_write(RegErrInj, 32'h10);
    line = make_line(5000, 44);
    load_wait(1, addr_of(line), SIZE_8, kind, data);
    wait_quiet();
    load_wait(0, addr_of(line) + 8, SIZE_8, kind, data);
    check(kind == LD_HIT, "load after a tag repair did not hit");
    load_wait(0, addr_of(line) + 16, SIZE_8, kind, data);
    check(`CORE.replay_count[RPL_TAG] != 0, "a load through a bad tag copy gave no RPL_TAG");
    counter(EV_TAG_REPAIR, repairs);
    check(repairs != 0, "EV_TAG_REPAIR did not count the repair");
    reg_write(RegErrInj, 32'h0);
  endtask

  // Clean and dirty victims from one set
  task automatic test_fill_victims();
    line_addr_t lines[$];
    ld_kind_e kind;
    logic [63:0] data;
    for (int i = 0; i < 12; i++) lines.push_back(make_line(6000 + i, 50));
    sweep(lines);
    wait_quiet();
    check(`L2.notices_seen != 0, "clean victims gave no victim notice");
    for (int i = 0; i < 12; i += 2) st(addr_of(lines[i]) + 8 * rnd(8), 8'hff);
    wait_quiet();
    for (int i = 0; i < 10; i++) lines.push_back(make_line(6100 + i, 50));
    sweep(lines);
    wait_quiet();
    check(`L2.writebacks_seen != 0, "dirty victims gave no WriteBack");
    sweep(lines);
  endtask

  // Stores that merge into the youngest entry, and a partial word
  task automatic test_store_merge();
    line_addr_t line;
    line_addr_t lines[$];
    logic [31:0] status;
    line = make_line(7000, 60);
    lines.push_back(line);
    sweep(lines);
    wait_quiet();
    for (int w = 0; w < 4; w++) st(addr_of(line) + 8 * w, 8'hff);
    st(addr_of(line) + 8, 8'h3c);
    st(addr_of(line) + 40, 8'h81);
    st(addr_of(line), 8'h01);
    cycles(1);
    reg_read(RegStStatus, status);
    for (int i = 0; i < 8; i++) void'(`CORE.load(i % 2, addr_of(line) + 8 * i, SIZE_8));
    wait_quiet();
    check(tn_tb_top.st_idle, "store side not idle after the stores drained");
    reg_read(RegStStatus, status);
    check(status[0] == 1'b1, "ST_STATUS.IDLE low with the store side idle");
    sweep(lines);
  endtask

  // Stores to lines not held keep many ownership misses in flight
  task automatic test_ownership_stream();
    line_addr_t lines[$];
    int unsigned peak;
    `L2.latency_min = 40;
    `L2.latency_max = 40;
    for (int i = 0; i < 24; i++) lines.push_back(make_line(7100 + i, i));
    foreach (lines[i]) st(addr_of(lines[i]) + 8 * rnd(8), 8'hff);
    peak = 0;
    for (int c = 0; c < 300; c++) begin
      int unsigned n;
      n = 0;
      foreach (`L2.ops[k]) if (`L2.ops[k].agent == AgentDut && `L2.ops[k].kind inside {OP_READ_UNIQUE, OP_UPGRADE}) n++;
      if (n > peak) peak = n;
      @(posedge clk_i);
    end
    wait_quiet();
    figure("ownership_misses_in_flight", peak, 16);
    check(peak >= 8, $sformatf("a store stream kept only %0d ownership misses in flight", peak));
    sweep(lines);
  endtask

  // Every snoop type against every line state
  task automatic test_snoop_states();
    string states[5] = '{"absent", "S", "E", "M", "writeback"};
    l2_op_e kinds[3] = '{OP_PEER_READ, OP_PEER_WRITE, OP_EVICT};
    logic [31:0] shared_count, inv_count, evict_count;
    int unsigned n;
    n = 0;
    `L2.snoop_s_pct = 100;
    `L2.snoop_unlisted = 1;
    foreach (states[s])
      foreach (kinds[k]) begin
        line_addr_t line;
        line_addr_t lines[$];
        ld_kind_e kind;
        logic [63:0] data;
        line = make_line(8000 + n, 70 + (n % 8));
        n++;
        lines.push_back(line);
        case (states[s])
          "S": begin
            `L2.grant_shared_pct = 100;
            sweep(lines);
          end
          "E": begin
            `L2.grant_shared_pct = 0;
            sweep(lines);
          end
          "M": begin
            sweep(lines);
            st(addr_of(line) + 16, 8'hff);
          end
          "writeback": begin
            `L2.latency_min = 60;
            `L2.latency_max = 60;
            st(addr_of(line) + 16, 8'hff);
            wait_quiet();
            // Evict the dirty line, then snoop it while its WriteBack waits in the L2
            for (int i = 0; i < 12 && !writeback_waiting(line); i++) begin
              line_addr_t other[$];
              other.push_back(make_line(8100 + 16 * n + i, line_set(line)));
              sweep(other);
            end
            check(writeback_waiting(line), $sformatf("line %h never reached the writeback buffer", line));
            void'(`L2.submit(kinds[k], 1, line, '1, rand_line()));
            wait_quiet();
            `L2.latency_min = 15;
            `L2.latency_max = 60;
            sweep(lines);
            wait_quiet();
            continue;
          end
          default: ;
        endcase
        wait_quiet();
        void'(`L2.submit(kinds[k], 1, line, '1, rand_line()));
        wait_quiet();
        `L2.latency_min = 15;
        `L2.latency_max = 60;
        `L2.grant_shared_pct = 30;
        sweep(lines);
        wait_quiet();
      end
    check(`L2.writes_dropped != 0, "no WriteBack was dropped after a snoop took its line");
    counter(EV_SNP_SHARED, shared_count);
    counter(EV_SNP_INV_PEER, inv_count);
    counter(EV_SNP_INV_EVICT, evict_count);
    check(shared_count == `L2.snoops_sent[0], $sformatf("EV_SNP_SHARED %0d, sent %0d", shared_count, `L2.snoops_sent[0]));
    check(inv_count == `L2.snoops_sent[1], $sformatf("EV_SNP_INV_PEER %0d, sent %0d", inv_count, `L2.snoops_sent[1]));
    check(evict_count == `L2.snoops_sent[2], $sformatf("EV_SNP_INV_EVICT %0d, sent %0d", evict_count,
                                                       `L2.snoops_sent[2]));
  endtask

  function automatic bit writeback_waiting(line_addr_t line);
    foreach (`L2.ops[i])
      if (`L2.ops[i].kind == OP_WRITE_BACK && line_of(`L2.ops[i].addr) == line && `L2.ops[i].state == ST_WAIT)
        return 1;
    return 0;
  endfunction

  task automatic test_uncached();
    ld_kind_e kind;
    logic [63:0] data;
    logic [PaW-1:0] base;
    base = UncachedBase + 48'h1000;
    for (int i = 0; i < 6; i++) st(base + 8 * i, i == 3 ? 8'h0f : 8'hff, 0, 1);
    wait_quiet();
    for (int i = 0; i < 6; i++) begin
      load_wait(i % 2, base + 8 * i, SIZE_8, kind, data, 0, 1);
      check(kind == LD_HIT, $sformatf("uncached load answered %s", kind.name()));
    end
    load_wait(0, base + 4, SIZE_4, kind, data, 0, 1);
    load_wait(1, base + 2, SIZE_2, kind, data, 0, 1);
  endtask

  task automatic test_poison();
    ld_kind_e kind;
    logic [63:0] data;
    line_addr_t line;
    logic [31:0] prior;
    line_addr_t lines[$];
    expect_clean_log = 0;
    counter(EV_BAD_FABRIC, prior);
    line = make_line(9000, 90);
    `L2.poison_lines[line] = 1;
    load_wait(0, addr_of(line), SIZE_8, kind, data);
    check(kind == LD_ERROR && `CORE.result_err.size() != 0, "load of a poisoned fill did not fail");
    load_wait(1, addr_of(line) + 40, SIZE_8, kind, data);
    check(kind == LD_ERROR, "second load of a poisoned line did not fail");
    reg_read(RegErrLog, prior);
    check(prior[0] && prior[12:8] == 5'(ERR_POISON_FILL), $sformatf("ERR_LOG reads %h, expected ERR_POISON_FILL",
                                                                       prior));
    reg_write(RegErrLog, 32'h1);
    // A peer writes the whole line, which clears the poison
    void'(`L2.submit(OP_PEER_WRITE, 2, line, '1, rand_line()));
    wait_quiet();
    lines.push_back(line);
    sweep(lines);
  endtask

  task automatic test_ecc_uncorr();
    ld_kind_e kind;
    logic [63:0] data;
    line_addr_t line;
    logic [31:0] log, prior;
    bit failed;
    expect_clean_log = 0;
    reg_write(RegCtrl, 32'h0);
    reg_write(RegPfCtrl, 32'h0008_0420);
    counter(EV_ECC_UNCORR, prior);
    reg_write(RegErrInj, 32'h0);
    reg_write(RegErrInj, 32'h2);
    line = make_line(9100, 91);
    load_wait(0, addr_of(line) + 8, SIZE_8, kind, data);
    wait_quiet();
    `CORE.allow_uncorr = 1;
    `CORE.allow_poison = 1;
    failed = 0;
    for (int half = 0; half < 2; half++) begin
      load_wait(half, addr_of(line) + 32 * half, SIZE_8, kind, data);
      if (kind == LD_ERROR) failed = 1;
    end
    check(failed, "no load failed after a double-bit injection");
    reg_read(RegErrLog, log);
    check(log[0] && log[12:8] == 5'(ERR_ECC_UNCORR), $sformatf("ERR_LOG reads %h, expected ERR_ECC_UNCORR", log));
    counter(EV_ECC_UNCORR, log);
    check(log > prior, "EV_ECC_UNCORR did not count");
    reg_write(RegErrInj, 32'h0);
  endtask

  // ===========================================================================
  // BAD INPUT
  // ===========================================================================
  // Normal traffic after bad input must still pass the model
  task automatic after_bad_input();
    line_addr_t lines[$];
    for (int i = 0; i < 8; i++) lines.push_back(rand_line_addr());
    sweep(lines);
    foreach (lines[i]) st(addr_of(lines[i]), 8'hff);
    wait_quiet();
    sweep(lines);
  endtask

  task automatic test_bad_fab_id();
    logic [31:0] prior;
    expect_clean_log = 0;
    counter(EV_BAD_FABRIC, prior);
    `L2.inject_rdat(5'd7, 1'b0, MESI_E);
    expect_logged(ERR_FAB_BAD_ID, EV_BAD_FABRIC, prior);
    after_bad_input();
    check_log_clean();
  endtask

  task automatic test_bad_fab_op();
    logic [31:0] prior;
    expect_clean_log = 0;
    counter(EV_BAD_FABRIC, prior);
    `L2.inject_rsp(RSP_RESERVED, 5'd3);
    expect_logged(ERR_FAB_BAD_OP, EV_BAD_FABRIC, prior);
    counter(EV_BAD_FABRIC, prior);
    `L2.inject_rsp(RSP_NOTICE_ACK, 5'd2);
    expect_logged(ERR_FAB_BAD_OP, EV_BAD_FABRIC, prior);
    after_bad_input();
    check_log_clean();
  endtask

  task automatic test_bad_dup_beat();
    logic [31:0] prior;
    ld_kind_e kind;
    logic [63:0] data;
    expect_clean_log = 0;
    counter(EV_BAD_FABRIC, prior);
    `L2.dup_next_beat = 1;
    `L2.interleave = 0;
    load_wait(0, addr_of(make_line(9300, 3)), SIZE_8, kind, data);
    check(kind == LD_HIT, "load whose fill had a duplicate beat did not hit");
    expect_logged(ERR_FAB_DUP_BEAT, EV_BAD_FABRIC, prior);
    after_bad_input();
    check_log_clean();
  endtask

  // Snoops sent back to back with no regard to credits
  task automatic test_bad_credit();
    logic [31:0] prior;
    logic [31:0] log;
    expect_clean_log = 0;
    counter(EV_BAD_FABRIC, prior);
    `L2.quiet_checks = 1;
    for (int i = 0; i < 16; i++) `L2.inject_snp(SNP_SHARED, make_line(9400 + i, i), 40 + i);
    cycles(300);
    note($sformatf("%0d snoops went beyond the credits", `L2.beyond_credit));
    if (`L2.beyond_credit != 0) expect_logged(ERR_FAB_CREDIT, EV_BAD_FABRIC, prior);
    else fail("the L1 returned SNP credits fast enough that no snoop went beyond them");
    `L2.quiet_checks = 0;
    `L2.cr_snp = 0;
    wait_link_snp();
    after_bad_input();
    check_log_clean();
  endtask

  task automatic wait_link_snp();
    cycles(20);
    // Credits counted from here on
    `L2.cr_snp = SnpQDepth;
  endtask

  task automatic test_bad_credit_return();
    logic [31:0] prior;
    expect_clean_log = 0;
    counter(EV_BAD_FABRIC, prior);
    cycles(40);
    `L2.inject_credit_return(0);
    cycles(4);
    expect_logged(ERR_FAB_CREDIT_RET, EV_BAD_FABRIC, prior);
    after_bad_input();
    check_log_clean();
  endtask

  task automatic test_bad_state();
    logic [31:0] prior;
    line_addr_t lines[$];
    expect_clean_log = 0;
    counter(EV_BAD_FABRIC, prior);
    `L2.bad_state_next = 1;
    lines.push_back(make_line(9500, 7));
    st(addr_of(lines[0]), 8'hff);
    wait_quiet();
    expect_logged(ERR_FAB_BAD_STATE, EV_BAD_FABRIC, prior);
    sweep(lines);
    after_bad_input();
    check_log_clean();
  endtask

  task automatic test_bad_core();
    logic [31:0] prior;
    ld_kind_e kind;
    logic [63:0] data;
    line_addr_t line;
    int tag;
    expect_clean_log = 0;

    // Misaligned load
    counter(EV_BAD_CORE, prior);
    load_wait(0, addr_of(make_line(9600, 1)) + 2, SIZE_4, kind, data);
    check(kind == LD_ERROR, "misaligned load did not fail");
    expect_logged(ERR_LD_MISALIGNED, EV_BAD_CORE, prior);

    // Misaligned store and a store with no byte enable
    counter(EV_BAD_CORE, prior);
    `CORE.store(addr_of(make_line(9600, 1)) + 4, 64'h1234, 8'hff);
    wait_quiet();
    expect_logged(ERR_ST_MISALIGNED, EV_BAD_CORE, prior);
    counter(EV_BAD_CORE, prior);
    `CORE.store(addr_of(make_line(9600, 1)) + 8, 64'h1234, 8'h00);
    wait_quiet();
    expect_logged(ERR_ST_MISALIGNED, EV_BAD_CORE, prior);

    // Retire of a free entry
    counter(EV_BAD_CORE, prior);
    `CORE.hold_retire = 1;
    begin
      int id;
      id = `CORE.free_lq();
      `CORE.retire_now(id);
    end
    cycles(4);
    `CORE.hold_retire = 0;
    expect_logged(ERR_RETIRE_FREE, EV_BAD_CORE, prior);

    // A load whose LQ id is still waiting
    counter(EV_BAD_CORE, prior);
    `L2.latency_min = 60;
    `L2.latency_max = 60;
    line = make_line(9601, 2);
    tag = `CORE.load(0, addr_of(line), SIZE_8, 0, 0, 0, '0, 33);
    cycles(10);
    void'(`CORE.load(1, addr_of(line) + 8, SIZE_8, 0, 0, 0, '0, 33));
    wait_quiet();
    expect_logged(ERR_LQ_BUSY, EV_BAD_CORE, prior);
    after_bad_input();
    check_log_clean();
  endtask

  // ===========================================================================
  // RESET
  // ===========================================================================
  task automatic mixed_traffic(line_addr_t lines[$], int unsigned n_cycles, bit wrong_path = 1);
    for (int c = 0; c < n_cycles && !ended; c++) begin
      for (int p = 0; p < NumLdPorts; p++)
        if (chance(35) && `CORE.free_count() > 8) begin
          size_e size;
          size = rand_size();
          void'(`CORE.load(p, rand_addr(lines, size), size, 0, 0, wrong_path && chance(15), 48'(rnd(16))));
        end
      if (chance(15) && `CORE.store_q.size() < 4) begin
        logic [PaW-1:0] a;
        a = rand_addr(lines, SIZE_8);
        st(a, chance(70) ? 8'hff : 8'(rnd(255) + 1));
      end
      if (chance(1) && `CORE.store_q.size() < 4) st(UncachedBase + 8 * rnd(32), 8'hff, 0, 1);
      @(posedge clk_i);
    end
  endtask

  task automatic shared_lines(output line_addr_t lines[$], input int unsigned n, input int unsigned sets);
    lines.delete();
    for (int i = 0; i < n; i++) lines.push_back(make_line(20000 + i, (i * 5) % sets));
  endtask

  task automatic test_mixed_random(int unsigned n_cycles);
    line_addr_t lines[$];
    line_addr_t peer_lines[$];
    shared_lines(lines, 160, 16);
    for (int i = 0; i < 80; i++) peer_lines.push_back(lines[i * 2]);
    `L2.evict_pct = 3;
    start_peers(peer_lines, 3, 50, 20);
    mixed_traffic(lines, n_cycles);
    stop_peers();
    `L2.evict_pct = 0;
    wait_quiet(40000);
    sweep(lines);
    check(`L2.snoops_sent[0] != 0 && `L2.snoops_sent[1] != 0 && `L2.snoops_sent[2] != 0,
          "random traffic did not send every kind of snoop");
    check(`L2.writebacks_seen != 0, "random traffic evicted no dirty line");
  endtask

  task automatic reset_now(int unsigned low_cycles);
    @(negedge clk_i);
    rst_no = 1'b0;
    tn_ref_model::dut_reset();
    cycles(low_cycles);
    @(negedge clk_i);
    rst_no = 1'b1;
  endtask

  task automatic test_reset_mid_traffic();
    line_addr_t lines[$];
    line_addr_t peer_lines[$];
    shared_lines(lines, 64, 16);
    for (int i = 0; i < 32; i++) peer_lines.push_back(lines[i * 2]);
    for (int round = 0; round < 3; round++) begin
      start_peers(peer_lines, 3, 50, 10);
      mixed_traffic(lines, 1500 + rnd(500));
      reset_now(3 + rnd(5));
      wait_link();
      note($sformatf("reset %0d done", round));
    end
    mixed_traffic(lines, 2000);
    stop_peers();
    wait_quiet(40000);
    sweep(lines);
  endtask

  // Requests wait at the ports through reset and go in the first cycle ready is high
  task automatic test_reset_first_access();
    ld_kind_e kind;
    logic [63:0] data;
    int tag;
    line_addr_t line;
    longint unsigned released;
    line = make_line(9700, 12);
    repeat (4) @(posedge clk_i);
    tag = `CORE.load(0, addr_of(line) + 16, SIZE_8);
    repeat (4) @(posedge clk_i);
    @(negedge clk_i);
    rst_no = 1'b1;
    released = cycle;
    while (!tn_tb_top.ld_req_ready[0] && cycle - released < 50) @(posedge clk_i);
    check(tn_tb_top.ld_req_ready[0], "load port never ready after reset");
    while (!`CORE.result_ready(tag) && cycle - released < 3000) @(posedge clk_i);
    check(`CORE.result_ready(tag) && `CORE.result_kind[tag] == LD_HIT, "first load after reset did not return a HIT");
    wait_link();
    // Once more in mid-traffic, then an access in the first cycle
    st(addr_of(line) + 16, 8'hff);
    cycles(3);
    @(negedge clk_i);
    rst_no = 1'b0;
    tn_ref_model::dut_reset();
    cycles(4);
    tag = `CORE.load(1, addr_of(line) + 16, SIZE_8);
    released = cycle;
    @(negedge clk_i);
    rst_no = 1'b1;
    while (!`CORE.result_ready(tag) && cycle - released < 6000) @(posedge clk_i);
    check(`CORE.result_ready(tag) && `CORE.result_kind[tag] == LD_HIT, "load in the first cycle after reset failed");
  endtask

  // ===========================================================================
  // STREAMING
  // ===========================================================================
  task automatic test_stream_bw();
    longint unsigned start, stop;
    longint unsigned bytes_start;
    int unsigned next;
    real rate;
    `L2.latency_min = 40;
    `L2.latency_max = 40;
    `L2.credit_stall_pct = 0;
    `L2.send_stall_pct = 0;
    `L2.req_stall_pct = 20;
    `CORE.retire_min = 1;
    `CORE.retire_max = 3;
    next = 0;
    start = 0;
    bytes_start = 0;
    for (int c = 0; c < 6000; c++) begin
      if (c == 1000) begin
        start = cycle;
        bytes_start = `L2.fill_bytes;
      end
      // The core keeps every LQ id it has free in flight, up to all 64
      if (`CORE.free_count() > 0) begin
        check(`CORE.load(next % 2, 48'h10_0000_0000 + 64 * next, SIZE_8, 0, 0, 0, 48'h400) >= 0,
              "stream load found no free LQ id");
        next++;
      end
      @(posedge clk_i);
    end
    stop = cycle;
    rate = real'(`L2.fill_bytes - bytes_start) / real'(stop - start);
    figure("stream_fill_bytes_per_cycle", rate, 28.8);
    check(rate >= 28.8, $sformatf("streaming filled %0.2f bytes per cycle, target 28.8", rate));
    wait_quiet(40000);
  endtask

  // ===========================================================================
  // LOAD PORT 1
  // ===========================================================================
  // A single-bit error read through port 1 comes back on its correction lane
  task automatic test_ld1_correction();
    ld_kind_e kind;
    logic [63:0] data;
    line_addr_t line;
    int unsigned earlier;
    int tag;
    bit seen;

    reg_write(RegCtrl, 32'h0);
    reg_write(RegPfCtrl, 32'h0008_0420);
    `L2.send_stall_pct = 0;
    for (int round = 0; round < 3; round++) begin
      reg_write(RegErrInj, 32'h0);
      reg_write(RegErrInj, 32'h1);
      line = make_line(9800 + round, 14 + round);
      load_wait(0, addr_of(line) + 8, SIZE_8, kind, data);
      wait_quiet();
      seen = 0;
      for (int half = 0; half < 2; half++) begin
        earlier = `CORE.corrections;
        tag = `CORE.load(1, addr_of(line) + 32 * half, SIZE_8);
        while (!`CORE.result_ready(tag)) @(posedge clk_i);
        check(`CORE.result_kind[tag] == LD_HIT, "port 1 load of the injected line did not hit");
        if (`CORE.corrections != earlier) begin
          seen = 1;
          check(`CORE.result_latency[tag] == 4, $sformatf("corrected load on port 1 took %0d cycles",
                                                          `CORE.result_latency[tag]));
        end
      end
      check(seen, $sformatf("round %0d: no port 1 load came back on the correction lane", round));

      // Both ports read the bad word in one cycle, and scrubbing is off, so each lane corrects it
      earlier = `CORE.corrections;
      void'(`CORE.load(0, addr_of(line), SIZE_8));
      void'(`CORE.load(1, addr_of(line), SIZE_8));
      wait_quiet();
      check(`CORE.corrections == earlier + 2, $sformatf("two loads of the bad word gave %0d corrections",
                                                       `CORE.corrections - earlier));
    end
    reg_write(RegErrInj, 32'h0);
  endtask

  // ===========================================================================
  // SCRUB AND TAG REPAIR
  // ===========================================================================
  // Issues one load and waits for its final response
  task automatic timed_load(input int unsigned port, input logic [PaW-1:0] addr, output int tag);
    tag = `CORE.load(port, addr, SIZE_8);
    while (tag < 0) begin
      @(posedge clk_i);
      tag = `CORE.load(port, addr, SIZE_8);
    end
    while (!`CORE.result_ready(tag)) @(posedge clk_i);
  endtask

  // Checks one final response: HIT with the image's value, on the lane and latency given
  // A negative cor_delta skips the lane count, for loads issued together
  function automatic void expect_hit(int tag, logic [PaW-1:0] addr, bit corrected, int cor_delta,
                                     string what);
    logic [63:0] want;
    int unsigned lat;
    want = tn_ref_model::core_value(addr, SIZE_8);
    lat = corrected ? 4 : 3;
    check(`CORE.result_kind[tag] == LD_HIT, $sformatf("%s: load of %h answered %s", what, addr,
                                                      `CORE.result_kind[tag].name()));
    check(`CORE.result_data[tag] == want, $sformatf("%s: load of %h returned %h, expected %h", what, addr,
                                                    `CORE.result_data[tag], want));
    check(`CORE.result_latency[tag] == lat, $sformatf("%s: load of %h took %0d cycles, expected %0d", what, addr,
                                                      `CORE.result_latency[tag], lat));
    if (cor_delta >= 0)
      check(cor_delta == (corrected ? 1 : 0), $sformatf("%s: load of %h gave %0d corrections, expected %0d", what,
                                                        addr, cor_delta, corrected ? 1 : 0));
  endfunction

  // Fills a line with ERR_INJ.DATA = 1 and returns the word that comes back on the correction lane
  task automatic inject_and_find(input line_addr_t line, input string what, output logic [PaW-1:0] bad);
    ld_kind_e kind;
    logic [63:0] data;
    logic [31:0] ecc_before;
    logic [31:0] ecc_after;
    int unsigned earlier;
    int unsigned found;
    int tag;
    reg_write(RegErrInj, 32'h0);
    reg_write(RegErrInj, 32'h1);
    load_wait(1, addr_of(line) + 8, SIZE_8, kind, data);
    check(kind == LD_HIT, $sformatf("%s: fill load answered %s", what, kind.name()));
    wait_quiet();
    reg_write(RegErrInj, 32'h0);
    counter(EV_ECC_CORR, ecc_before);
    found = 0;
    bad = addr_of(line);
    // Word 0 of either row, whichever install beat was written first
    for (int half = 0; half < 2; half++) begin
      earlier = `CORE.corrections;
      timed_load(0, addr_of(line) + 32 * half, tag);
      if (`CORE.corrections != earlier) begin
        found++;
        bad = addr_of(line) + 32 * half;
        expect_hit(tag, bad, 1, int'(`CORE.corrections - earlier), what);
      end else begin
        expect_hit(tag, addr_of(line) + 32 * half, 0, 0, what);
      end
      wait_quiet();
    end
    check(found == 1, $sformatf("%s: %0d words came back on the correction lane, expected 1", what, found));
    counter(EV_ECC_CORR, ecc_after);
    check(ecc_after >= ecc_before + 1, $sformatf("%s: EV_ECC_CORR went from %0d to %0d after a corrected load",
                                                 what, ecc_before, ecc_after));
  endtask

  // Scrub on: the corrected word is written back and later loads are plain hits.
  // Scrub off: every later load of the word is corrected again.
  task automatic test_scrub_rewrite();
    logic [PaW-1:0] bad;
    logic [31:0] ecc_before;
    logic [31:0] ecc_after;
    int unsigned earlier;
    int tag[2];
    bit corrected;
    string what;

    reg_expect(RegCtrl, 32'h1, "CTRL at reset");
    reg_write(RegPfCtrl, 32'h0008_0420);
    `L2.send_stall_pct = 0;
    for (int phase = 0; phase < 2; phase++) begin
      corrected = phase == 1;
      what = corrected ? "scrub off" : "scrub on";
      if (corrected) reg_write(RegCtrl, 32'h0);
      inject_and_find(make_line(9900 + phase, 21 + phase), what, bad);
      // the scrub
      cycles(64);
      wait_quiet();
      for (int round = 0; round < 4; round++) begin
        counter(EV_ECC_CORR, ecc_before);
        earlier = `CORE.corrections;
        // Even rounds: both ports in one cycle, sharing the row read. Odd rounds: one cycle apart.
        tag[0] = `CORE.load(0, bad, SIZE_8);
        if (round % 2 == 1) @(posedge clk_i);
        tag[1] = `CORE.load(1, bad, SIZE_8);
        check(tag[0] >= 0 && tag[1] >= 0, $sformatf("%s: no free LQ entry", what));
        if (tag[0] < 0 || tag[1] < 0) break;
        while (!`CORE.result_ready(tag[0]) || !`CORE.result_ready(tag[1])) @(posedge clk_i);
        wait_quiet();
        for (int p = 0; p < 2; p++)
          expect_hit(tag[p], bad, corrected, -1, $sformatf("%s round %0d port %0d", what, round, p));
        check(`CORE.corrections - earlier == (corrected ? 2 : 0),
              $sformatf("%s round %0d: %0d corrections from two loads of the word, expected %0d", what, round,
                        `CORE.corrections - earlier, corrected ? 2 : 0));
        counter(EV_ECC_CORR, ecc_after);
        check(ecc_after - ecc_before == (corrected ? 2 : 0),
              $sformatf("%s round %0d: EV_ECC_CORR moved by %0d, expected %0d", what, round,
                        ecc_after - ecc_before, corrected ? 2 : 0));
      end
    end
    reg_write(RegCtrl, 32'h1);
  endtask

  // One tag parity injection is found once, repaired once, and the set hits afterwards
  task automatic test_tag_repair_once();
    ld_kind_e kind;
    logic [63:0] data;
    line_addr_t lines[$];
    logic [31:0] repairs_before;
    logic [31:0] repairs;
    int unsigned rpl_before[8];
    int tag;

    reg_write(RegPfCtrl, 32'h0008_0420);
    `L2.send_stall_pct = 0;
    for (int i = 0; i < 4; i++) lines.push_back(make_line(6100 + i, 45));
    // Three clean lines in the set, on port 1 so that no load reads tag copy 0
    for (int i = 0; i < 3; i++) begin
      load_wait(1, addr_of(lines[i]), SIZE_8, kind, data);
      check(kind == LD_HIT, $sformatf("fill of line %h answered %s", lines[i], kind.name()));
    end
    wait_quiet();
    counter(EV_TAG_REPAIR, repairs_before);
    reg_write(RegErrInj, 32'h0);
    reg_write(RegErrInj, 32'h10);
    load_wait(1, addr_of(lines[3]), SIZE_8, kind, data);
    check(kind == LD_HIT, $sformatf("fill of the injected line answered %s", kind.name()));
    wait_quiet();
    reg_write(RegErrInj, 32'h0);

    // Port 0 reads tag copy 0: REPLAY with RPL_TAG until the repair has written the tag, then HIT
    rpl_before = `CORE.replay_count;
    timed_load(0, addr_of(lines[3]) + 8, tag);
    expect_hit(tag, addr_of(lines[3]) + 8, 0, 0, "load through the bad tag");
    foreach (rpl_before[c])
      if (c == int'(RPL_TAG))
        check(`CORE.replay_count[c] - rpl_before[c] >= 1,
              "load through the bad tag: no RPL_TAG replay");
      else
        check(`CORE.replay_count[c] == rpl_before[c],
              $sformatf("load through the bad tag: %0d replays with cause %0d, expected none",
                        `CORE.replay_count[c] - rpl_before[c], c));
    wait_quiet();
    counter(EV_TAG_REPAIR, repairs);
    check(repairs - repairs_before == 1, $sformatf("EV_TAG_REPAIR moved by %0d, expected 1",
                                                   repairs - repairs_before));

    // Every line of the set, both ports
    rpl_before = `CORE.replay_count;
    for (int round = 0; round < 2; round++)
      foreach (lines[i])
        for (int p = 0; p < 2; p++) begin
          timed_load(p, addr_of(lines[i]) + 8 * ((i + p + round) % 8), tag);
          check(`CORE.result_kind[tag] == LD_HIT, $sformatf("port %0d load of line %h after the repair answered %s",
                                                             p, lines[i], `CORE.result_kind[tag].name()));
        end
    check(`CORE.replay_count[RPL_TAG] == rpl_before[RPL_TAG],
          $sformatf("%0d RPL_TAG replays after the repair", `CORE.replay_count[RPL_TAG] - rpl_before[RPL_TAG]));
    wait_quiet();
    counter(EV_TAG_REPAIR, repairs);
    check(repairs - repairs_before == 1, $sformatf("EV_TAG_REPAIR moved by %0d after later loads, expected 1",
                                                   repairs - repairs_before));
  endtask

  // ===========================================================================
  // REGISTERS
  // ===========================================================================
  // Reset values, field masks, unmapped and misaligned accesses, counter clear
  task automatic test_regs_map();
    logic [ApbAddrW-1:0] bad[$];
    logic [31:0] value;
    logic [31:0] earlier;
    ld_kind_e kind;
    logic [63:0] data;
    line_addr_t line;
    bit err;

    // Reset values
    reg_expect(RegCtrl, 32'h0000_0001, "CTRL after reset");
    reg_expect(RegPfCtrl, 32'h0808_0443, "PF_CTRL after reset");
    reg_expect(RegErrInj, 32'h0, "ERR_INJ after reset");
    reg_expect(RegTxnStatus, 32'h0, "TXN_STATUS after reset");
    reg_expect(RegStStatus, 32'h0000_0001, "ST_STATUS after reset");
    reg_expect(RegErrLog, 32'h0, "ERR_LOG after reset");
    reg_expect(RegErrAddrLo, 32'h0, "ERR_ADDR_LO after reset");
    reg_expect(RegErrAddrHi, 32'h0, "ERR_ADDR_HI after reset");
    reg_expect(RegErrCount, 32'h0, "ERR_COUNT after reset");
    reg_expect(RegIrqEnable, 32'h0, "IRQ_ENABLE after reset");
    reg_expect(RegIrqStatus, 32'h0, "IRQ_STATUS after reset");
    for (int i = 0; i < int'(EV_COUNT); i++)
      reg_expect(RegCntBase + ApbAddrW'(4 * i), 32'h0, $sformatf("CNT[%0d] after reset", i));
    check(tn_tb_top.irq == 1'b0, "irq_o high after reset");

    // Field masks and write rules
    reg_write(RegCtrl, 32'hffff_ffff);
    reg_expect(RegCtrl, 32'h0000_0003, "CTRL written with ones");
    reg_write(RegCtrl, 32'hffff_fffe);
    reg_expect(RegCtrl, 32'h0000_0002, "CTRL written with SCRUB_EN clear");
    reg_write(RegCtrl, 32'h0000_0002);
    reg_expect(RegCtrl, 32'h0000_0002, "CTRL written with RS_EXT alone");
    reg_write(RegCtrl, 32'hffff_fffd);
    reg_expect(RegCtrl, 32'h0000_0001, "CTRL written with RS_EXT clear");
    reg_write(RegCtrl, 32'h1);
    reg_write(RegPfCtrl, 32'hffff_ffff);
    reg_expect(RegPfCtrl, 32'h1f1f_1f43, "PF_CTRL written with ones (DEGREE 7 stores 4)");
    reg_write(RegPfCtrl, 32'h0008_0403);
    reg_expect(RegPfCtrl, 32'h0108_0413, "PF_CTRL written with DEGREE and DISTANCE 0 (each stores 1)");
    reg_write(RegPfCtrl, 32'h0808_0443);
    reg_write(RegErrInj, 32'hffff_ffec);
    reg_expect(RegErrInj, 32'h0, "ERR_INJ written with every unlisted bit");
    reg_write(RegIrqEnable, 32'hffff_ffff);
    reg_expect(RegIrqEnable, 32'h3, "IRQ_ENABLE written with ones");
    reg_write(RegIrqEnable, 32'h0);
    reg_write(RegIrqStatus, 32'hffff_ffff);
    reg_expect(RegIrqStatus, 32'h0, "IRQ_STATUS written with ones and nothing set");
    reg_write(RegErrLog, 32'hffff_ffff);
    reg_expect(RegErrLog, 32'h0, "ERR_LOG written with ones and nothing logged");
    reg_write(RegTxnStatus, 32'hffff_ffff);
    reg_expect(RegTxnStatus, 32'h0, "TXN_STATUS after a write");
    reg_write(RegStStatus, 32'h0);
    reg_expect(RegStStatus, 32'h1, "ST_STATUS after a write");
    reg_write(RegErrAddrLo, 32'hffff_ffff);
    reg_expect(RegErrAddrLo, 32'h0, "ERR_ADDR_LO after a write");
    reg_write(RegErrAddrHi, 32'hffff_ffff);
    reg_expect(RegErrAddrHi, 32'h0, "ERR_ADDR_HI after a write");
    reg_write(RegErrCount, 32'hffff_ffff);
    reg_expect(RegErrCount, 32'h0, "ERR_COUNT after a write");

    // Hits on port 0 count in CNT[EV_LD0_HIT] only, and a write clears it
    line = make_line(9850, 21);
    load_wait(0, addr_of(line), SIZE_8, kind, data);
    wait_quiet();
    counter(EV_LD0_HIT, earlier);
    for (int i = 0; i < 5; i++) begin
      load_wait(0, addr_of(line) + 8 * i, SIZE_8, kind, data);
      check(kind == LD_HIT, "load of a resident line did not hit");
    end
    counter(EV_LD0_HIT, value);
    check(value == earlier + 5, $sformatf("EV_LD0_HIT moved from %0d to %0d over five hits", earlier, value));
    counter(EV_LD1_HIT, value);
    check(value == 0, $sformatf("EV_LD1_HIT reads %0d with no load on port 1", value));
    reg_write(RegCntBase + ApbAddrW'(4 * int'(EV_LD0_HIT)), 32'h1234_5678);
    counter(EV_LD0_HIT, value);
    check(value == 0, $sformatf("EV_LD0_HIT reads %0d after a clearing write", value));

    // Unmapped, past the last counter, and misaligned
    bad = '{12'h00c, 12'h018, 12'h01c, 12'h038, 12'h0fc, 12'h1d0, 12'h1fc, 12'h200, 12'hffc,
            12'h001, 12'h002, 12'h003, 12'h036, 12'h101};
    load_wait(0, addr_of(line), SIZE_8, kind, data);
    foreach (bad[i]) begin
      reg_access(0, bad[i], '0, value, err);
      check(err, $sformatf("read of %h completed without pslverr", bad[i]));
      check(value == 0, $sformatf("read of %h returned %h, expected zero", bad[i], value));
      cycles(1);
      reg_access(1, bad[i], 32'h0, value, err);
      check(err, $sformatf("write of %h completed without pslverr", bad[i]));
      cycles(1);
    end
    reg_expect(RegCtrl, 32'h1, "CTRL after a misaligned write of zero");
    counter(EV_LD0_HIT, value);
    check(value == 1, $sformatf("EV_LD0_HIT reads %0d after a misaligned write beside it", value));
    reg_access(0, RegCtrl, '0, value, err);
    check(!err, "pslverr on a mapped read after the bad accesses");
  endtask

  // TXN_STATUS through a transaction and an abort, error address, interrupt
  task automatic test_regs_status();
    txn_rsp_t rsp;
    logic [31:0] value;
    logic [PaW-1:0] first;
    logic [PaW-1:0] second;
    ld_kind_e kind;
    logic [63:0] data;
    expect_clean_log = 0;

    // Transaction status
    `CORE.txn_command(TCMD_BEGIN, rsp);
    reg_expect(RegTxnStatus, 32'h0000_0101, "TXN_STATUS at depth 1");
    `CORE.txn_command(TCMD_BEGIN, rsp);
    reg_expect(RegTxnStatus, 32'h0000_0102, "TXN_STATUS at depth 2");
    `CORE.txn_command(TCMD_END, rsp);
    reg_expect(RegTxnStatus, 32'h0000_0101, "TXN_STATUS after the inner TEND");
    `CORE.txn_command(TCMD_END, rsp);
    check(rsp.kind == TRSP_COMMIT, $sformatf("empty transaction answered %s", rsp.kind.name()));
    reg_expect(RegTxnStatus, 32'h0, "TXN_STATUS after a commit with no abort since reset");
    `CORE.auto_ack = 0;
    `CORE.txn_command(TCMD_BEGIN, rsp);
    `CORE.txn_command(TCMD_ABORT, rsp);
    check(rsp.kind == TRSP_ABORT && rsp.cause == CAUSE_EXPLICIT, "TABORT in a transaction");
    reg_read(RegTxnStatus, value);
    check(value[9:8] == 2'b10 && value[23:16] == 8'(CAUSE_EXPLICIT) && value[31:24] == 0 && value[7:4] == 0,
          $sformatf("TXN_STATUS reads %h before the acknowledgement", value));
    note($sformatf("TXN_STATUS depth while aborting: %0d", value[3:0]));
    `CORE.ack_at = cycle;
    `CORE.aborted_wait = 1;
    `CORE.auto_ack = 1;
    cycles(10);
    reg_expect(RegTxnStatus, 32'h0009_0000, "TXN_STATUS after the acknowledgement");
    `CORE.txn_command(TCMD_BEGIN, rsp);
    reg_expect(RegTxnStatus, 32'h0009_0101, "TXN_STATUS in the next transaction");
    `CORE.txn_command(TCMD_END, rsp);
    check(rsp.kind == TRSP_COMMIT, "transaction after the abort did not commit");
    reg_expect(RegTxnStatus, 32'h0009_0000, "TXN_STATUS after its commit");

    // Two errors: the first is logged with its address, both are counted
    first = addr_of(make_line(32'h5a5a_5a5, 33)) + 6;
    second = addr_of(make_line(32'h1234_567, 34)) + 12;
    load_wait(0, first, SIZE_4, kind, data);
    check(kind == LD_ERROR, "misaligned load did not fail");
    load_wait(1, second, SIZE_8, kind, data);
    check(kind == LD_ERROR, "second misaligned load did not fail");
    cycles(4);
    reg_read(RegErrLog, value);
    check(value == {13'h0, 3'd0, 3'h0, 5'(ERR_LD_MISALIGNED), 7'h0, 1'b1},
          $sformatf("ERR_LOG reads %h, expected ERR_LD_MISALIGNED from unit 0", value));
    reg_expect(RegErrAddrLo, first[31:0], "ERR_ADDR_LO of the first error");
    reg_expect(RegErrAddrHi, {16'h0, first[47:32]}, "ERR_ADDR_HI of the first error");
    reg_expect(RegErrCount, 32'h2, "ERR_COUNT after two errors");

    // Interrupt: status set by the error, irq_o follows the enable
    reg_expect(RegIrqStatus, 32'h1, "IRQ_STATUS after an error");
    check(tn_tb_top.irq == 1'b0, "irq_o high with IRQ_ENABLE clear");
    reg_write(RegIrqEnable, 32'h1);
    cycles(2);
    check(tn_tb_top.irq == 1'b1, "irq_o low with ERR set and enabled");
    reg_write(RegIrqStatus, 32'h1);
    cycles(2);
    reg_expect(RegIrqStatus, 32'h0, "IRQ_STATUS after writing 1");
    check(tn_tb_top.irq == 1'b0, "irq_o high after the status was cleared");
    reg_write(RegErrLog, 32'h1);
    reg_expect(RegErrLog, 32'h0, "ERR_LOG after writing 1");
    reg_expect(RegErrCount, 32'h0, "ERR_COUNT after the log was cleared");
    load_wait(0, second, SIZE_8, kind, data);
    cycles(4);
    reg_expect(RegIrqStatus, 32'h1, "IRQ_STATUS after a third error");
    check(tn_tb_top.irq == 1'b1, "irq_o low after an enabled error");
    reg_expect(RegErrAddrLo, second[31:0], "ERR_ADDR_LO after the log was cleared and refilled");
    reg_expect(RegErrAddrHi, {16'h0, second[47:32]}, "ERR_ADDR_HI after the log was cleared and refilled");
    reg_write(RegIrqEnable, 32'h0);
    cycles(2);
    check(tn_tb_top.irq == 1'b0, "irq_o high with IRQ_ENABLE clear and ERR set");
    reg_write(RegIrqStatus, 32'h1);
    reg_write(RegErrLog, 32'h1);
    reg_expect(RegIrqStatus, 32'h0, "IRQ_STATUS at the end");
  endtask

  // ===========================================================================
  // BAD FABRIC INPUT
  // ===========================================================================
  // Eight fills hold every RDAT credit with only their first beat sent; a ninth response then starts
  task automatic test_bad_rdat_credit();
    logic [31:0] prior;
    line_addr_t lines[$];
    longint unsigned start;
    int unsigned beyond;
    int id;
    expect_clean_log = 0;
    reg_write(RegPfCtrl, 32'h0008_0420);
    counter(EV_BAD_FABRIC, prior);
    `L2.send_stall_pct = 0;
    `L2.latency_min = 20;
    `L2.latency_max = 20;
    `L2.hold_second_beats = 1;
    for (int i = 0; i < 10; i++) begin
      lines.push_back(make_line(10000 + i, 5 * i));
      void'(`CORE.load(i % 2, addr_of(lines[i]), SIZE_8));
    end
    id = -1;
    start = cycle;
    while (id < 0 && cycle - start < 3000) begin
      if (`L2.cr_rdat == 0)
        foreach (`L2.rdat_jobs[i]) if (!`L2.rdat_jobs[i].started && id < 0) id = `L2.rdat_jobs[i].head.id;
      @(posedge clk_i);
    end
    if (id < 0) begin
      fail("the RDAT credits were never used up by first beats");
      `L2.hold_second_beats = 0;
      return;
    end
    beyond = `L2.beyond_credit;
    `L2.inject_free_rdat(id, 1'b0, MESI_E);
    cycles(3);
    check(`L2.beyond_credit == beyond + 1, "the RDAT beat went out within the credits");
    expect_logged(ERR_FAB_CREDIT, EV_BAD_FABRIC, prior);
    `L2.hold_second_beats = 0;
    wait_quiet();
    sweep(lines);
    after_bad_input();
    check_log_clean();
  endtask

  // RDAT on a writeback id with no write outstanding
  task automatic test_bad_rdat_write_id();
    logic [31:0] prior;
    expect_clean_log = 0;
    counter(EV_BAD_FABRIC, prior);
    `L2.inject_rdat(5'(WbIdBase + 2), 1'b0, MESI_E);
    expect_logged(ERR_FAB_BAD_ID, EV_BAD_FABRIC, prior);
    counter(EV_BAD_FABRIC, prior);
    `L2.inject_rdat(5'(WbIdBase + 7), 1'b1, MESI_M);
    expect_logged(ERR_FAB_BAD_ID, EV_BAD_FABRIC, prior);
    after_bad_input();
    check_log_clean();
  endtask

  // A grant for a read id with nothing outstanding
  task automatic test_bad_rsp_idle_id();
    logic [31:0] prior;
    expect_clean_log = 0;
    counter(EV_BAD_FABRIC, prior);
    `L2.inject_rsp(RSP_GRANT, 5'd11);
    expect_logged(ERR_FAB_BAD_ID, EV_BAD_FABRIC, prior);
    counter(EV_BAD_FABRIC, prior);
    `L2.inject_rsp(RSP_GRANT, 5'd0);
    expect_logged(ERR_FAB_BAD_ID, EV_BAD_FABRIC, prior);
    after_bad_input();
    check_log_clean();
  endtask

  // An Upgrade whose S copy a peer write took first is answered with data; a grant follows its first beat
  task automatic test_bad_grant_upgrade_data();
    logic [31:0] prior;
    line_addr_t lines[$];
    line_addr_t line;
    longint unsigned start;
    int unsigned with_data;
    bit taken;
    expect_clean_log = 0;
    reg_write(RegPfCtrl, 32'h0008_0420);
    line = make_line(10100, 40);
    lines.push_back(line);
    `L2.grant_shared_pct = 100;
    sweep(lines);
    wait_quiet();
    check(`L2.dut_of(line) == MESI_S, $sformatf("line granted %s, expected S", mesi_name(`L2.dut_of(line))));
    counter(EV_BAD_FABRIC, prior);
    with_data = `L2.upgrades_with_data;
    `L2.latency_min = 80;
    `L2.latency_max = 80;
    `L2.grant_in_upgrade_data = 1;
    st(addr_of(line) + 8, 8'hff);
    taken = 0;
    start = cycle;
    while (!taken && cycle - start < 500) begin
      foreach (`L2.ops[i]) if (`L2.ops[i].agent == AgentDut && `L2.ops[i].kind == OP_UPGRADE) taken = 1;
      @(posedge clk_i);
    end
    check(taken, "no Upgrade reached the L2");
    void'(`L2.submit(OP_PEER_WRITE, 1, line, 64'h00ff_0000_0000_ff00, rand_line()));
    start = cycle;
    while (`L2.upgrades_with_data == with_data && cycle - start < 1000) @(posedge clk_i);
    check(`L2.upgrades_with_data != with_data, "the Upgrade was not answered with data");
    cycles(6);
    expect_logged_any('{ERR_FAB_BAD_OP, ERR_FAB_BAD_ID}, 5, EV_BAD_FABRIC, prior);
    `L2.grant_in_upgrade_data = 0;
    `L2.latency_min = 15;
    `L2.latency_max = 60;
    `L2.grant_shared_pct = 30;
    wait_quiet();
    sweep(lines);
    after_bad_input();
    check_log_clean();
  endtask

  // A write acknowledgement on the id of a read in flight
  task automatic test_bad_write_ack_read();
    logic [31:0] prior;
    line_addr_t lines[$];
    longint unsigned start;
    int tag;
    int id;
    expect_clean_log = 0;
    reg_write(RegPfCtrl, 32'h0008_0420);
    counter(EV_BAD_FABRIC, prior);
    `L2.latency_min = 80;
    `L2.latency_max = 80;
    lines.push_back(make_line(10200, 41));
    tag = `CORE.load(0, addr_of(lines[0]) + 16, SIZE_8);
    id = -1;
    start = cycle;
    while (id < 0 && cycle - start < 500) begin
      foreach (`L2.ops[i])
        if (`L2.ops[i].agent == AgentDut && `L2.ops[i].kind inside {OP_READ_SHARED, OP_READ_UNIQUE}) id = `L2.ops[i].id;
      @(posedge clk_i);
    end
    if (id < 0) begin
      fail("no read reached the L2");
      return;
    end
    `L2.inject_rsp(RSP_WRITE_ACK, 5'(id));
    expect_logged(ERR_FAB_BAD_OP, EV_BAD_FABRIC, prior);
    start = cycle;
    while (!`CORE.result_ready(tag) && cycle - start < 2000) @(posedge clk_i);
    check(`CORE.result_ready(tag) && `CORE.result_kind[tag] == LD_HIT, "the read did not complete after the bad RSP");
    `L2.latency_min = 15;
    `L2.latency_max = 60;
    wait_quiet();
    sweep(lines);
    after_bad_input();
    check_log_clean();
  endtask

  // A ReadUncached answered first with the beat number of the other half
  task automatic test_bad_unc_beat();
    logic [31:0] prior;
    ld_kind_e kind;
    logic [63:0] data;
    expect_clean_log = 0;
    st(UncachedBase + 48'h1008, 8'hff, 0, 1);
    st(UncachedBase + 48'h1028, 8'hff, 0, 1);
    wait_quiet();
    for (int half = 0; half < 2; half++) begin
      counter(EV_BAD_FABRIC, prior);
      `L2.wrong_unc_beat_next = 1;
      load_wait(half, UncachedBase + 48'h1008 + 32 * half, SIZE_8, kind, data, 0, 1);
      check(kind == LD_HIT, $sformatf("uncached load answered %s", kind.name()));
      expect_logged_any('{ERR_FAB_BAD_OP, ERR_FAB_BAD_ID, ERR_FAB_DUP_BEAT}, 5, EV_BAD_FABRIC, prior);
    end
    after_bad_input();
    check_log_clean();
  endtask

  // ===========================================================================
  // SPECULATION-SAFE SNOOPS
  // ===========================================================================
  // While snoop_spec_safe runs, this monitor reports to the reference model what
  // the ports show of lines held through prefetch or unretired loads. A ReadShared
  // sent while no load of its line waits for an answer is a prefetch.
  bit              spec_watch;
  bit              spec_waiting[LqDepth];  // accepted, final answer still to come
  line_addr_t      spec_lq_line[LqDepth];
  bit              spec_pf_sent[line_addr_t];
  int unsigned     spec_counted, spec_uncounted;
  line_addr_t      spec_snoop_line;
  longint unsigned spec_snoop_at;

  always @(posedge clk_i) begin
    if (spec_watch && tn_tb_top.rst_n) begin
      for (int p = 0; p < NumLdPorts; p++) begin
        if (tn_tb_top.ld_req_valid[p] && tn_tb_top.ld_req_ready[p]) begin
          int unsigned lq;
          lq = tn_tb_top.ld_req[p].lq_id;
          tn_ref_model::spec_load_released(lq);
          spec_waiting[lq] = 1;
          spec_lq_line[lq] = line_of(tn_tb_top.ld_req[p].addr);
          tn_ref_model::spec_demand(spec_lq_line[lq]);
          spec_pf_sent.delete(spec_lq_line[lq]);
        end
        if (tn_tb_top.ld_rsp_valid[p]) begin
          int unsigned lq;
          lq = tn_tb_top.ld_rsp[p].lq_id;
          if (spec_waiting[lq] && tn_tb_top.ld_rsp[p].kind == LD_HIT) tn_ref_model::spec_load_read(lq, spec_lq_line[lq]);
          if (tn_tb_top.ld_rsp[p].kind != LD_MISS) spec_waiting[lq] = 0;
        end
        if (tn_tb_top.ld_cor_valid[p] && spec_waiting[tn_tb_top.ld_cor[p].lq_id]) begin
          tn_ref_model::spec_load_read(tn_tb_top.ld_cor[p].lq_id, spec_lq_line[tn_tb_top.ld_cor[p].lq_id]);
          spec_waiting[tn_tb_top.ld_cor[p].lq_id] = 0;
        end
      end
      for (int r = 0; r < NumRetire; r++)
        if (tn_tb_top.ret_valid[r]) begin
          tn_ref_model::spec_load_released(tn_tb_top.ret_lq_id[r]);
          spec_waiting[tn_tb_top.ret_lq_id[r]] = 0;
        end
      for (int i = 0; i < LqDepth; i++) begin
        if (tn_tb_top.sq_valid && tn_tb_top.sq_mask[i]) begin
          tn_ref_model::spec_load_released(i);
          spec_waiting[i] = 0;
        end
        if (tn_tb_top.ntc_valid && tn_tb_top.ntc_mask[i]) tn_ref_model::spec_load_released(i);
      end

      if (tn_tb_top.req_valid && tn_tb_top.req.op == REQ_READ_SHARED) begin
        bit demanded;
        demanded = 0;
        foreach (spec_waiting[i]) if (spec_waiting[i] && spec_lq_line[i] == line_of(tn_tb_top.req.addr)) demanded = 1;
        if (!demanded) spec_pf_sent[line_of(tn_tb_top.req.addr)] = 1;
      end
      if (tn_tb_top.req_valid && tn_tb_top.req.op == REQ_WRITE_BACK)
        tn_ref_model::spec_line_left(line_of(tn_tb_top.req.addr));
      if (tn_tb_top.srsp_valid && tn_tb_top.srsp.op == SRSP_FILL_ACK) begin
        if (tn_tb_top.srsp.installed && spec_pf_sent.exists(tn_tb_top.srsp.line))
          tn_ref_model::spec_prefetch_installed(tn_tb_top.srsp.line);
        spec_pf_sent.delete(tn_tb_top.srsp.line);
        if (tn_tb_top.srsp.victim_valid) tn_ref_model::spec_line_left(tn_tb_top.srsp.victim);
      end

      if (tn_tb_top.snp_valid) begin
        if (tn_ref_model::spec_snoop(tn_tb_top.snp.line, `L2.dut_of(tn_tb_top.snp.line) != MESI_I)) spec_counted++;
        else spec_uncounted++;
        spec_snoop_line = tn_tb_top.snp.line;
        spec_snoop_at = cycle;
        if (tn_tb_top.snp.op == SNP_INVALID) tn_ref_model::spec_line_left(tn_tb_top.snp.line);
      end
    end
  end

  // The L2 and its snoops are done; loads may still be parked
  task automatic wait_l2_idle();
    longint unsigned start;
    start = cycle;
    while ((`L2.busy_ops() != 0 || !tn_tb_top.st_idle) && cycle - start < 5000) @(posedge clk_i);
    check(`L2.busy_ops() == 0 && tn_tb_top.st_idle, "the L2 or the store side did not go idle");
    cycles(8);
  endtask

  // One snoop from the L2, then EV_SNP_SPEC_SAFE against the model. Counts is what
  // the case is written for, and the model must agree, so that a case the
  // monitor misreads cannot pass unseen.
  task automatic spec_case(input string what, input l2_op_e op, input line_addr_t line, input bit counts);
    logic [31:0] at_start, at_end;
    longint unsigned model_before, model_moved, sent;
    int unsigned tag;
    counter(EV_SNP_SPEC_SAFE, at_start);
    model_before = tn_ref_model::ev_expected[EV_SNP_SPEC_SAFE];
    sent = cycle;
    tag = `L2.submit(op, 1 + rnd(3), line, op == OP_PEER_WRITE ? '1 : '0, rand_line());
    while (!`L2.op_done(tag) && cycle - sent < 3000) @(posedge clk_i);
    check(`L2.op_done(tag), $sformatf("%s: the L2 operation did not finish", what));
    check(spec_snoop_line == line && spec_snoop_at >= sent, $sformatf("%s: no snoop of %h reached the L1", what, line));
    cycles(8);
    counter(EV_SNP_SPEC_SAFE, at_end);
    model_moved = tn_ref_model::ev_expected[EV_SNP_SPEC_SAFE] - model_before;
    check(model_moved == longint'(counts), $sformatf("%s: the model counts %0d, the case is written for %0d", what,
                                                     model_moved, counts));
    check(at_end - at_start == 32'(model_moved), $sformatf("%s: EV_SNP_SPEC_SAFE moved by %0d, the model counts %0d",
                                                       what, at_end - at_start, model_moved));
    note($sformatf("%s: EV_SNP_SPEC_SAFE moved by %0d, the model counts %0d", what, at_end - at_start, model_moved));
  endtask

  // A parked load; returns its LQ id
  task automatic park(input int unsigned port, input line_addr_t line, input bit txn, output int lq);
    ld_kind_e kind;
    logic [63:0] data;
    `CORE.park_next = 1;
    load_wait(port, addr_of(line) + 8 * rnd(8), SIZE_8, kind, data, txn);
    `CORE.park_next = 0;
    lq = `CORE.lq_of_tag(`CORE.next_tag - 1);
    check(kind == LD_HIT && lq >= 0, $sformatf("the parked load of %h answered %s", line, kind.name()));
  endtask

  task automatic unpark(int lq[$]);
    logic [LqDepth-1:0] mask;
    mask = '0;
    foreach (lq[i]) if (lq[i] >= 0) mask[lq[i]] = 1'b1;
    `CORE.squash(mask);
    cycles(12);
  endtask

  // Snoops of every kind to prefetched lines and to lines read only by unretired
  // loads inside a transaction must count. Snoops outside a transaction, to R, W
  // or absent lines, to lines that nothing holds and to lines whose loads
  // retired, were squashed or were noticed must not.
  task automatic test_snoop_spec_safe();
    localparam logic [31:0] PfNextLine = 32'h0808_0441;
    localparam logic [31:0] PfOff = 32'h0008_0420;
    line_addr_t demand[$];
    line_addr_t prefetched[$];
    line_addr_t held[$];
    line_addr_t read_line, squashed_line, retired_line, written_line, conflict_line;
    int parked[$];
    int lq;
    ld_kind_e kind;
    logic [63:0] data;
    txn_rsp_t rsp;
    int unsigned mark;
    logic [31:0] total;

    spec_watch = 1;
    `L2.snoop_s_pct = 100;
    `L2.peer_ready_min = 0;
    `L2.peer_ready_max = 2;
    `L2.latency_min = 15;
    `L2.latency_max = 20;

    // PREFETCHED LINES
    reg_write(RegPfCtrl, PfNextLine);
    for (int k = 0; k < 6; k++) begin
      demand.push_back(make_line(71000 + k, 4 + 8 * k));
      load_wait(k % 2, addr_of(demand[k]) + 8 * rnd(8), SIZE_8, kind, data);
      check(kind == LD_HIT, $sformatf("the load of %h answered %s", demand[k], kind.name()));
      wait_quiet();
      if (tn_ref_model::spec_prefetched.exists(demand[k] + 1)) prefetched.push_back(demand[k] + 1);
    end
    reg_write(RegPfCtrl, PfOff);
    note($sformatf("%0d of 6 next lines prefetched", prefetched.size()));
    if (prefetched.size() < 4) begin
      fail($sformatf("only %0d of 6 next-line prefetches were installed, 4 are needed", prefetched.size()));
      return;
    end

    // OUTSIDE A TRANSACTION
    spec_case("SnpShared to a prefetched line, no transaction", OP_PEER_READ, prefetched[0], 0);

    // HELD THROUGH PREFETCH OR UNRETIRED LOADS
    for (int i = 0; i < 4; i++) held.push_back(make_line(72000 + i, 6 + 8 * i));
    tn_tb_top.u_txn_tests.tbegin();
    mark = tn_tb_top.u_txn_tests.last_begin();
    for (int i = 0; i < 4; i++) begin
      park(i % 2, held[i], i < 3, lq);
      parked.push_back(lq);
    end
    wait_l2_idle();
    spec_case("SnpShared to a prefetched line", OP_PEER_READ, prefetched[1], 1);
    spec_case("SnpInvalid from a peer to a prefetched line", OP_PEER_WRITE, prefetched[2], 1);
    spec_case("SnpInvalid for an L2 eviction of a prefetched line", OP_EVICT, prefetched[3], 1);
    spec_case("SnpShared to a line read by an unretired transactional load", OP_PEER_READ, held[0], 1);
    spec_case("SnpInvalid from a peer to a line read by an unretired transactional load", OP_PEER_WRITE, held[1], 1);
    spec_case("SnpInvalid for an L2 eviction of a line read by an unretired load", OP_EVICT, held[2], 1);
    spec_case("SnpShared to a line read by an unretired plain load", OP_PEER_READ, held[3], 1);

    // PRESENT OR ABSENT WITH NOTHING HOLDING THEM
    spec_case("SnpShared to a present line that nothing holds", OP_PEER_READ, demand[1], 0);
    spec_case("SnpInvalid from a peer to a present line that nothing holds", OP_PEER_WRITE, demand[2], 0);
    spec_case("SnpInvalid for an L2 eviction of an absent line", OP_EVICT, make_line(72100, 50), 0);
    `L2.snoop_unlisted = 1;
    spec_case("SnpShared to an absent line", OP_PEER_READ, make_line(72101, 51), 0);
    spec_case("SnpInvalid from a peer to an absent line", OP_PEER_WRITE, make_line(72102, 52), 0);
    `L2.snoop_unlisted = 0;

    // READ SET, AND LOADS THAT NO LONGER HOLD THEIR LINE
    read_line = make_line(72200, 60);
    load_wait(0, addr_of(read_line), SIZE_8, kind, data, 1);
    cycles(40);
    check(tn_ref_model::read_set.exists(read_line), $sformatf("the transactional load of %h did not retire", read_line));
    spec_case("SnpShared to a read-set line", OP_PEER_READ, read_line, 0);
    squashed_line = make_line(72201, 61);
    park(1, squashed_line, 1, lq);
    unpark('{lq});
    spec_case("SnpShared to a line whose transactional load was squashed", OP_PEER_READ, squashed_line, 0);
    retired_line = make_line(72202, 62);
    load_wait(0, addr_of(retired_line), SIZE_8, kind, data);
    cycles(40);
    spec_case("SnpShared to a line whose plain load retired", OP_PEER_READ, retired_line, 0);
    load_wait(1, addr_of(held[1]) + 8 * rnd(8), SIZE_8, kind, data);
    cycles(40);
    spec_case("SnpShared to a line read again after its parked load was noticed", OP_PEER_READ, held[1], 0);
    unpark(parked);
    check(!tn_tb_top.u_txn_tests.aborted_since(mark), "the transaction aborted on a snoop that must not abort");
    tn_tb_top.u_txn_tests.tend(rsp);
    check(rsp.kind == TRSP_COMMIT, $sformatf("the transaction answered %s %s", rsp.kind.name(), rsp.cause.name()));
    wait_quiet();

    // WRITE SET: THE SNOOP ABORTS
    written_line = make_line(72300, 70);
    st(addr_of(written_line), 8'hff);
    wait_quiet();
    tn_tb_top.u_txn_tests.tbegin();
    st(addr_of(written_line) + 8, 8'hff, 1);
    wait_l2_idle();
    spec_case("SnpShared to a write-set line", OP_PEER_READ, written_line, 0);
    tn_tb_top.u_txn_tests.expect_abort(CAUSE_CONFLICT);
    wait_quiet();

    // READ SET: A PEER WRITE ABORTS
    conflict_line = make_line(72301, 71);
    tn_tb_top.u_txn_tests.tbegin();
    tn_tb_top.u_txn_tests.read_set_of('{conflict_line});
    spec_case("SnpInvalid from a peer to a read-set line", OP_PEER_WRITE, conflict_line, 0);
    tn_tb_top.u_txn_tests.expect_abort(CAUSE_CONFLICT);
    wait_quiet();

    counter(EV_SNP_SPEC_SAFE, total);
    note($sformatf("%0d snoops counted by the model and %0d not, EV_SNP_SPEC_SAFE reads %0d", spec_counted,
                   spec_uncounted, total));
    check(total == 32'(tn_ref_model::ev_expected[EV_SNP_SPEC_SAFE]),
          $sformatf("EV_SNP_SPEC_SAFE reads %0d, the model counts %0d", total,
                    tn_ref_model::ev_expected[EV_SNP_SPEC_SAFE]));
    check(spec_counted >= 7 && spec_uncounted >= 12, $sformatf("%0d counted and %0d uncounted snoops, expected 7 and 12",
                                                               spec_counted, spec_uncounted));
  endtask

endmodule
