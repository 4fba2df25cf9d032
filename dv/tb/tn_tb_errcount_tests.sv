`include "tn_tb_test.svh"

module tn_tb_errcount_tests
  import tn_pkg::*;
  import tn_tb_pkg::*;
(
  input logic clk_i
);

`define CORE tn_tb_top.u_core
`define L2 tn_tb_top.u_l2
`define T tn_tb_top.u_tests
`define ERR tn_tb_top.u_err_tests

  localparam logic [ApbAddrW-1:0] RegCtrl = 12'h000;
  localparam logic [ApbAddrW-1:0] RegPfCtrl = 12'h004;
  localparam logic [ApbAddrW-1:0] RegErrLog = 12'h020;
  localparam logic [ApbAddrW-1:0] RegErrCount = 12'h02C;
  localparam logic [31:0] PfOff = 32'h0008_0420;
  localparam int unsigned LsuUnit = 0;
  localparam int unsigned FabricUnit = 5;

  `TN_TEST("errcount_uncorr_pair", test_uncorr_pair())
  `TN_TEST("errcount_misaligned_pair", test_misaligned_pair())
  `TN_TEST("errcount_misaligned_retire_free", test_misaligned_retire_free())
  `TN_TEST("errcount_fabric_burst", test_fabric_burst())

  // ===========================================================================
  // PORT MONITOR
  // ===========================================================================
  longint unsigned error_at[NumLdPorts][$];  // cycles of ERROR responses
  longint unsigned retire_at[$];             // cycles with a retire on either lane

  always @(posedge clk_i) begin
    if (tn_tb_top.rst_n) begin
      for (int p = 0; p < NumLdPorts; p++)
        if (tn_tb_top.ld_rsp_valid[p] && tn_tb_top.ld_rsp[p].kind == LD_ERROR) error_at[p].push_back(cycle);
      if (tn_tb_top.ret_valid != '0) retire_at.push_back(cycle);
    end
  end

  function automatic void monitor_clear();
    for (int p = 0; p < NumLdPorts; p++) error_at[p].delete();
    retire_at.delete();
  endfunction

  function automatic bit errors_together();
    foreach (error_at[0][i])
      foreach (error_at[1][j])
        if (error_at[0][i] == error_at[1][j]) return 1;
    return 0;
  endfunction

  function automatic bit error_beside_retire();
    foreach (error_at[0][i])
      foreach (retire_at[j])
        if (error_at[0][i] == retire_at[j]) return 1;
    return 0;
  endfunction

  // ===========================================================================
  // STEPS
  // ===========================================================================
  task automatic log_clear();
    logic [31:0] log;
    `T.reg_write(RegErrLog, 32'h1);
    `T.reg_read(RegErrLog, log);
    check(log[0] == 1'b0, "ERR_LOG not cleared by writing 1");
  endtask

  // The log holds the first report, and ERR_COUNT every report since the clear
  task automatic expect_count(input string what, input int unsigned source, input err_e causes[$],
                              input int unsigned expected);
    logic [31:0] log;
    logic [31:0] count;
    bit known;
    `T.cycles(8);
    `T.reg_read(RegErrLog, log);
    known = 0;
    foreach (causes[i]) if (log[12:8] == 5'(causes[i])) known = 1;
    check(log[0] && known && log[18:16] == 3'(source),
          $sformatf("%s: ERR_LOG reads %h, expected a report of unit %0d", what, log, source));
    `T.reg_read(RegErrCount, count);
    check(count == expected, $sformatf("%s: ERR_COUNT reads %0d, expected %0d", what, count, expected));
  endtask

  task automatic expect_moved(input string what, input event_e ev, input logic [31:0] prior,
                              input int unsigned expected);
    logic [31:0] now;
    `T.counter(ev, now);
    check(now - prior == expected, $sformatf("%s: %s moved by %0d, expected %0d", what, ev.name(),
                                              now - prior, expected));
  endtask

  // ===========================================================================
  // TWO UNCORRECTABLE LOADS IN ONE CYCLE
  // ===========================================================================
  // Word 0 of two lines in different banks carries a double-bit error, and both load ports
  // read them in the same cycle.
  task automatic test_uncorr_pair();
    line_addr_t lines[2];
    way_t ways[2];
    logic [31:0] ecc_before;
    int tags[2];
    `T.expect_clean_log = 0;
    `T.reg_write(RegCtrl, 32'h0);
    `T.reg_write(RegPfCtrl, PfOff);
    `L2.send_stall_pct = 0;
    `CORE.allow_poison = 1;
    `CORE.allow_uncorr = 1;
    lines[0] = make_line(47100, 40);
    lines[1] = make_line(47101, 41);
    foreach (lines[i]) `ERR.prepare_line(lines[i], 0, ways[i]);
    foreach (lines[i]) tn_inject_pkg::flip_word(lines[i], ways[i], 0, 2);
    while (!tn_inject_pkg::idle()) @(posedge clk_i);
    @(posedge clk_i);
    `T.counter(EV_ECC_UNCORR, ecc_before);
    log_clear();
    monitor_clear();

    foreach (tags[p]) tags[p] = `CORE.load(p, addr_of(lines[p]), SIZE_8);
    foreach (tags[p]) while (!`CORE.result_ready(tags[p])) @(posedge clk_i);
    foreach (tags[p])
      check(`CORE.result_kind[tags[p]] == LD_ERROR && `CORE.result_err[tags[p]] == LDERR_UNCORR,
            $sformatf("uncorr pair: the load on port %0d answered %s", p, `CORE.result_kind[tags[p]].name()));
    check(errors_together(), "uncorr pair: the two ERROR responses did not come in one cycle");

    expect_count("uncorr pair", LsuUnit, '{ERR_ECC_UNCORR}, 2);
    expect_moved("uncorr pair", EV_ECC_UNCORR, ecc_before, 2);
    log_clear();
    `T.wait_quiet();
  endtask

  // ===========================================================================
  // TWO MISALIGNED LOADS IN ONE CYCLE
  // ===========================================================================
  task automatic test_misaligned_pair();
    logic [31:0] core_before;
    int tags[2];
    `T.expect_clean_log = 0;
    `T.reg_write(RegPfCtrl, PfOff);
    `CORE.hold_retire = 1;
    `T.counter(EV_BAD_CORE, core_before);
    log_clear();
    monitor_clear();

    foreach (tags[p]) tags[p] = `CORE.load(p, addr_of(make_line(47200 + p, 42 + p)) + 2, SIZE_4);
    foreach (tags[p]) while (!`CORE.result_ready(tags[p])) @(posedge clk_i);
    foreach (tags[p])
      check(`CORE.result_kind[tags[p]] == LD_ERROR,
            $sformatf("misaligned pair: the load on port %0d answered %s", p, `CORE.result_kind[tags[p]].name()));
    check(errors_together(), "misaligned pair: the two ERROR responses did not come in one cycle");

    expect_count("misaligned pair", LsuUnit, '{ERR_LD_MISALIGNED}, 2);
    expect_moved("misaligned pair", EV_BAD_CORE, core_before, 2);
    `CORE.hold_retire = 0;
    `T.cycles(20);
    log_clear();
    `T.after_bad_input();
  endtask

  // ===========================================================================
  // MISALIGNED LOAD BESIDE THE RETIRE OF A FREE ENTRY
  // ===========================================================================
  // The retire is sent from zero to six cycles after the load, so that one of the rounds puts
  // it in the cycle of the ERROR response. Every round must count both reports.
  task automatic test_misaligned_retire_free();
    logic [31:0] core_before;
    int tag;
    int id;
    int free;
    bit together;
    `T.expect_clean_log = 0;
    `T.reg_write(RegPfCtrl, PfOff);
    together = 0;
    for (int delay = 0; delay <= 6; delay++) begin
      string what;
      what = $sformatf("misaligned beside free retire %0d cycles later", delay);
      `CORE.hold_retire = 1;
      `T.counter(EV_BAD_CORE, core_before);
      log_clear();
      monitor_clear();

      tag = `CORE.load(0, addr_of(make_line(47300 + delay, 44)) + 4, SIZE_8);
      id = `CORE.lq_of_tag(tag);
      repeat (delay) @(posedge clk_i);
      free = `CORE.free_lq();
      check(free >= 0 && free != id, $sformatf("%s: no free LQ id to retire", what));
      if (free >= 0) `CORE.retire_now(free);
      while (!`CORE.result_ready(tag)) @(posedge clk_i);
      check(`CORE.result_kind[tag] == LD_ERROR, $sformatf("%s: the load answered %s", what,
                                                          `CORE.result_kind[tag].name()));
      `T.cycles(4);
      if (error_beside_retire()) together = 1;

      expect_count(what, LsuUnit, '{ERR_LD_MISALIGNED, ERR_RETIRE_FREE}, 2);
      expect_moved(what, EV_BAD_CORE, core_before, 2);
      `CORE.hold_retire = 0;
      `T.cycles(20);
      log_clear();
    end
    check(together, "no round put the retire in the cycle of the ERROR response");
    `T.after_bad_input();
  endtask

  // ===========================================================================
  // BAD RDAT AND RSP IN EVERY CYCLE
  // ===========================================================================
  // RDAT beats and write acknowledgements with ids that have nothing outstanding, one of each
  // a cycle, so two fabric reports meet in every cycle of the burst.
  task automatic burst(input string what, input int unsigned messages);
    logic [31:0] fabric_before;
    `T.counter(EV_BAD_FABRIC, fabric_before);
    log_clear();
    for (int i = 0; i < messages; i++) begin
      `L2.inject_free_rdat(FabIdW'(16 + i % 8), 1'(i % 2), MESI_E);
      `L2.inject_rsp(RSP_WRITE_ACK, FabIdW'(WbIdBase + i % 8));
    end
    while (`L2.free_rdat.size() != 0 || `L2.raw_rsp.size() != 0) @(posedge clk_i);
    `T.cycles(16);
    expect_count(what, FabricUnit, '{ERR_FAB_BAD_ID, ERR_FAB_CREDIT}, 2 * messages);
    expect_moved(what, EV_BAD_FABRIC, fabric_before, 2 * messages);
    log_clear();
  endtask

  task automatic test_fabric_burst();
    `T.expect_clean_log = 0;
    `T.reg_write(RegPfCtrl, PfOff);
    `T.cycles(40);
    burst("four of each", 4);
    burst("sixteen of each", 16);
    `T.after_bad_input();
    `T.check_log_clean();
  endtask

endmodule
