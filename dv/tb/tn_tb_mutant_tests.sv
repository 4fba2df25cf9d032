`include "tn_tb_test.svh"

module tn_tb_mutant_tests
  import tn_pkg::*;
  import tn_tb_pkg::*;
(
  input logic clk_i
);

`define CORE tn_tb_top.u_core
`define L2 tn_tb_top.u_l2
`define T tn_tb_top.u_tests
`define ERR tn_tb_top.u_err_tests

  localparam logic [ApbAddrW-1:0] RegErrLog = 12'h020;
  localparam logic [ApbAddrW-1:0] RegErrAddrLo = 12'h024;
  localparam logic [ApbAddrW-1:0] RegErrAddrHi = 12'h028;

  `TN_TEST("uncorr_load_poison", test_uncorr_load_poison())
  `TN_TEST("uncorr_victim_addr", test_uncorr_victim_addr())
  `TN_TEST("uncorr_load_addr", test_uncorr_load_addr())

  // ===========================================================================
  // UNCORRECTABLE LOAD
  // ===========================================================================
  // A plain load that reads the bad word itself answers LDERR_UNCORR and poisons the line, so a
  // later load of a good word of the same line answers LDERR_POISON.
  task automatic test_uncorr_load_poison();
    line_addr_t line;
    way_t way;
    int tag;
    logic [31:0] ecc_before;

    `ERR.uncorr_setup();
    line = make_line(43700, 87);
    `ERR.prepare_line(line, 0, way);
    `T.counter(EV_ECC_UNCORR, ecc_before);
    `ERR.inject(line, way, 2, 2);

    tag = `CORE.load(0, addr_of(line) + 16, SIZE_8);
    while (!`CORE.result_ready(tag)) @(posedge clk_i);
    check(`CORE.result_kind[tag] == LD_ERROR && `CORE.result_err.exists(tag)
          && `CORE.result_err[tag] == LDERR_UNCORR,
          $sformatf("load: the load of the bad word answered %s, expected ERROR LDERR_UNCORR",
                    `CORE.result_kind[tag].name()));
    `ERR.expect_uncorr_logged(line, ecc_before, "load");
    `ERR.expect_poison(line, 5, "load");
    `T.wait_quiet();
  endtask

  // ===========================================================================
  // UNCORRECTABLE VICTIM ADDRESS
  // ===========================================================================
  // The dirty victim of uncorr_victim, found by the M pipe. ERR_ADDR must hold the line address,
  // so its six offset bits read zero.
  task automatic test_uncorr_victim_addr();
    line_addr_t line;
    line_addr_t others[$];
    way_t way;
    longint unsigned start;
    longint unsigned at;
    ld_kind_e kind;
    logic [63:0] data;
    logic [31:0] log;
    logic [31:0] low;
    logic [31:0] high;
    logic [PaW-1:0] addr;

    // Setup
    `ERR.uncorr_setup();
    `L2.grant_shared_pct = 0;
    line = make_line(43400, 84);
    `ERR.prepare_line(line, 1, way);
    for (int i = 1; i < NumWays; i++) others.push_back(make_line(43400 + i, 84));
    `T.sweep(others);
    `T.wait_quiet();

    // Read set line, other ways written
    `ERR.read_set_line(line);
    foreach (others[i]) `T.st(addr_of(others[i]) + 8, 8'hff, 1);
    `T.wait_quiet();

    // Evict through the fault
    tn_ref_model::uncorr_seen = 1;
    `ERR.inject(line, way, 2, 2);
    start = cycle;
    `T.load_wait(0, addr_of(make_line(43500, 84)), SIZE_8, kind, data);
    `ERR.expect_abort_after(start, CAUSE_UNCORR, "victim address", at);
    `ERR.after_abort();
    `T.wait_quiet();
    check(`L2.poison_lines.exists(line), "victim address: the WriteBack of the line left without the poison bit");

    // Logged address
    `T.reg_read(RegErrLog, log);
    `T.reg_read(RegErrAddrLo, low);
    `T.reg_read(RegErrAddrHi, high);
    addr = {high[15:0], low};
    check(log[0] && log[12:8] == 5'(ERR_ECC_UNCORR),
          $sformatf("victim address: ERR_LOG reads %h, expected ERR_ECC_UNCORR", log));
    check(addr == addr_of(line), $sformatf("victim address: ERR_ADDR holds %h, expected %h", addr, addr_of(line)));
    `T.reg_write(RegErrLog, 32'h1);
    `L2.grant_shared_pct = 30;
    `T.wait_quiet();
  endtask

  // ===========================================================================
  // UNCORRECTABLE LOAD ADDRESS
  // ===========================================================================
  // A load on each port reads a bad word at a byte offset inside the word. ERR_ADDR must hold
  // the load's line address, which is its byte address with the six offset bits cleared.
  task automatic test_uncorr_load_addr();
    `ERR.uncorr_setup();
    for (int unsigned port = 0; port < NumLdPorts; port++) begin
      line_addr_t line;
      way_t way;
      int tag;
      logic [PaW-1:0] load_addr;
      logic [PaW-1:0] expected;
      logic [PaW-1:0] addr;
      logic [31:0] log;
      logic [31:0] low;
      logic [31:0] high;
      string what;

      what = $sformatf("load address, port %0d", port);
      line = make_line(43800 + port, 88 + port);
      `ERR.prepare_line(line, 0, way);
      `ERR.inject(line, way, 2, 2);
      `T.reg_write(RegErrLog, 32'h1);

      // Bytes 20 to 23, in word 2
      load_addr = addr_of(line) + 20;
      expected = {load_addr[PaW-1:OffW], {OffW{1'b0}}};
      tag = `CORE.load(port, load_addr, SIZE_4);
      while (!`CORE.result_ready(tag)) @(posedge clk_i);
      check(`CORE.result_kind[tag] == LD_ERROR && `CORE.result_err.exists(tag)
            && `CORE.result_err[tag] == LDERR_UNCORR,
            $sformatf("%s: the load of the bad word answered %s, expected ERROR LDERR_UNCORR", what,
                      `CORE.result_kind[tag].name()));

      // Logged address
      `T.cycles(4);
      `T.reg_read(RegErrLog, log);
      `T.reg_read(RegErrAddrLo, low);
      `T.reg_read(RegErrAddrHi, high);
      addr = {high[15:0], low};
      check(log[0] && log[12:8] == 5'(ERR_ECC_UNCORR),
            $sformatf("%s: ERR_LOG reads %h, expected ERR_ECC_UNCORR", what, log));
      check(addr == expected, $sformatf("%s: ERR_ADDR holds %h, expected %h", what, addr, expected));
      `T.reg_write(RegErrLog, 32'h1);
      `T.wait_quiet();
    end
  endtask

endmodule
