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

  `TN_TEST("ntc_squash_inflight", test_squash_inflight())
  `TN_TEST("ntc_squash_waiting", test_squash_waiting())

  // PORT MONITOR
  // Cycles are counted here, so that the order of the checks inside one edge is fixed
  bit              watch = 0;
  longint unsigned tick = 0;
  longint unsigned notice_at[LqDepth];
  longint unsigned squash_at[LqDepth];
  longint unsigned accept_at[LqDepth];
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
    end
  end

  task automatic start_watch();
    foreach (notice_at[i]) notice_at[i] = 0;
    foreach (squash_at[i]) squash_at[i] = 0;
    foreach (accept_at[i]) accept_at[i] = 0;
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
