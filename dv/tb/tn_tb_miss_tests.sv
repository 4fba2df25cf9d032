`include "tn_tb_test.svh"

module tn_tb_miss_tests
  import tn_pkg::*;
  import tn_tb_pkg::*;
(
  input logic clk_i
);

`define CORE tn_tb_top.u_core
`define L2 tn_tb_top.u_l2
`define APB tn_tb_top.u_apb
`define T tn_tb_top.u_tests
`define TXN tn_tb_top.u_txn_tests

  localparam logic [ApbAddrW-1:0] RegPfCtrl = 12'h004;
  localparam logic [ApbAddrW-1:0] RegErrInj = 12'h008;
  localparam logic [ApbAddrW-1:0] RegErrLog = 12'h020;
  localparam logic [ApbAddrW-1:0] RegErrCount = 12'h02C;
  localparam logic [31:0] PfOff = 32'h0008_0420;
  localparam logic [31:0] PfNextLine = 32'h0008_0421;

  localparam int unsigned UncachedBound = 1000;  // cycles from a load's first issue to its answer
  localparam int unsigned StorePeriod = 12;
  localparam logic [PaW-1:0] StoreBase = UncachedBase + 48'h10_0000;
  localparam logic [PaW-1:0] LoadBase = UncachedBase + 48'h20_0000;

  `TN_TEST("uncached_load_behind_stores", test_uncached_order(1, 0))
  `TN_TEST("uncached_load_behind_own_stores", test_uncached_order(0, 0))
  `TN_TEST("uncached_loads_both_ports_behind_stores", test_uncached_order(1, 1))

  // ===========================================================================
  // PORT MONITOR
  // ===========================================================================
  // Uncached accesses in the order the ports took them, and uncached REQs in the order they
  // left. A load answered REPLAY is taken again when it is issued again, so only the issue
  // answered MISS or HIT counts.
  typedef struct {
    bit              load;
    logic [PaW-1:0]  addr;  // 8-byte word
    longint unsigned at;
    int              req;  // index in unc_req_log, -1 while unmatched
  } unc_access_t;

  typedef struct {
    int unsigned       port;
    logic [LqIdW-1:0]  lq;
    logic [PaW-1:0]    addr;
    longint unsigned   at;
  } unc_issue_t;

  unc_access_t     unc_taken[$];
  unc_issue_t      unc_issued[$];
  unc_access_t     unc_req_log[$];

  // Loads waiting after a MISS, by LQ id, for the merge-full check
  bit              lq_uncached[LqDepth];
  line_addr_t      lq_line[LqDepth];
  bit              waiting[LqDepth];
  line_addr_t      wait_line[LqDepth];
  longint unsigned wait_end[LqDepth];
  int unsigned     merge_full_seen;
  int unsigned     merge_full_bad;

  // Squashed loads stay counted for this long, in case the MSHR frees their slot late
  localparam int unsigned SquashGrace = 16;

  initial foreach (wait_end[i]) wait_end[i] = 0;

  function automatic int unsigned waiting_on(line_addr_t line, int unsigned except, longint unsigned since);
    int unsigned n;
    n = 0;
    for (int i = 0; i < LqDepth; i++)
      if (i != except && !lq_uncached[i] && wait_line[i] == line && (waiting[i] || wait_end[i] >= since)) n++;
    return n;
  endfunction

  always @(posedge clk_i) begin
    if (!tn_tb_top.rst_n) begin
      unc_issued.delete();
      foreach (waiting[i]) waiting[i] = 0;
    end else begin
      // UNCACHED ANSWERS OF THE SLOT
      for (int k = 0; k < unc_issued.size(); k++)
        if (unc_issued[k].at + 3 == cycle) begin
          int unsigned p;
          p = unc_issued[k].port;
          if (tn_tb_top.ld_rsp_valid[p] && tn_tb_top.ld_rsp[p].lq_id == unc_issued[k].lq &&
              tn_tb_top.ld_rsp[p].kind inside {LD_MISS, LD_HIT}) begin
            unc_access_t a;
            a.load = 1;
            a.addr = unc_issued[k].addr;
            a.at = unc_issued[k].at;
            a.req = -1;
            unc_taken.push_back(a);
          end
        end
      while (unc_issued.size() != 0 && unc_issued[0].at + 3 <= cycle) void'(unc_issued.pop_front());

      // WAITING LOADS
      for (int p = 0; p < NumLdPorts; p++)
        if (tn_tb_top.ld_cor_valid[p] && waiting[tn_tb_top.ld_cor[p].lq_id]) begin
          waiting[tn_tb_top.ld_cor[p].lq_id] = 0;
          wait_end[tn_tb_top.ld_cor[p].lq_id] = cycle;
        end
      for (int p = 0; p < NumLdPorts; p++)
        if (tn_tb_top.ld_rsp_valid[p]) begin
          int unsigned i;
          i = tn_tb_top.ld_rsp[p].lq_id;
          if (waiting[i]) begin
            waiting[i] = 0;
            wait_end[i] = cycle;
          end
          if (tn_tb_top.ld_rsp[p].kind == LD_MISS) begin
            waiting[i] = 1;
            wait_line[i] = lq_line[i];
          end
        end
      for (int p = 0; p < NumLdPorts; p++)
        if (tn_tb_top.ld_rsp_valid[p] && tn_tb_top.ld_rsp[p].kind == LD_REPLAY &&
            tn_tb_top.ld_rsp[p].replay == RPL_MERGE_FULL) begin
          int unsigned i;
          int unsigned n;
          i = tn_tb_top.ld_rsp[p].lq_id;
          n = waiting_on(lq_line[i], i, cycle > 3 ? cycle - 3 : 0);
          merge_full_seen++;
          if (n < MergeMax) begin
            merge_full_bad++;
            fail($sformatf("LQ %0d of line %h answered RPL_MERGE_FULL with %0d loads waiting on the line", i,
                           lq_line[i], n));
          end
        end
      if (tn_tb_top.sq_valid)
        for (int i = 0; i < LqDepth; i++)
          if (tn_tb_top.sq_mask[i] && waiting[i]) begin
            waiting[i] = 0;
            wait_end[i] = cycle + SquashGrace;
          end

      // ACCESSES TAKEN
      if (tn_tb_top.st_req_valid && tn_tb_top.st_req_ready && tn_tb_top.st_req.uncached) begin
        unc_access_t a;
        a.load = 0;
        a.addr = {tn_tb_top.st_req.addr[PaW-1:3], 3'b000};
        a.at = cycle;
        a.req = -1;
        unc_taken.push_back(a);
      end
      for (int p = 0; p < NumLdPorts; p++)
        if (tn_tb_top.ld_req_valid[p] && tn_tb_top.ld_req_ready[p]) begin
          int unsigned i;
          i = tn_tb_top.ld_req[p].lq_id;
          lq_uncached[i] = tn_tb_top.ld_req[p].uncached;
          lq_line[i] = line_of(tn_tb_top.ld_req[p].addr);
          if (waiting[i]) begin
            waiting[i] = 0;
            wait_end[i] = cycle;
          end
          if (tn_tb_top.ld_req[p].uncached) begin
            unc_issue_t u;
            u.port = p;
            u.lq = tn_tb_top.ld_req[p].lq_id;
            u.addr = {tn_tb_top.ld_req[p].addr[PaW-1:3], 3'b000};
            u.at = cycle;
            unc_issued.push_back(u);
          end
        end

      // UNCACHED REQS
      if (tn_tb_top.req_valid && tn_tb_top.req.op inside {REQ_READ_UNCACHED, REQ_WRITE_UNCACHED}) begin
        unc_access_t r;
        r.load = tn_tb_top.req.op == REQ_READ_UNCACHED;
        r.addr = {tn_tb_top.req.addr[PaW-1:3], 3'b000};
        r.at = cycle;
        r.req = -1;
        unc_req_log.push_back(r);
      end
    end
  end

  // ===========================================================================
  // UNCACHED ORDER
  // ===========================================================================
  // The stream stops on this flag. It is kept here and not in a task, because Verilator hands a
  // forked process its own copy of the task's variables.
  bit          stream_on;
  thread_t     stream_thread;
  int unsigned stream_count;

  function automatic void unc_clear();
    unc_taken.delete();
    unc_req_log.delete();
  endfunction

  // One uncached store every StorePeriod cycles, each to a line of its own so that none merge
  task automatic store_stream();
    while (stream_on) begin
      logic [PaW-1:0] addr;
      addr = StoreBase + 64 * stream_count;
      `CORE.store(addr, `T.fresh_data(addr, 8'hff), 8'hff, 0, 1, 0, stream_thread);
      stream_count++;
      `T.cycles(StorePeriod);
    end
  endtask

  // Every uncached REQ belongs to one access taken, every access taken left as one REQ, and two
  // accesses taken in different cycles left in that order. Accesses taken in one cycle may
  // leave in either order.
  function automatic void check_uncached_order(string what);
    int unsigned wrong;
    int unsigned unsent;
    for (int r = 0; r < unc_req_log.size(); r++) begin
      int found;
      found = -1;
      foreach (unc_taken[k])
        if (unc_taken[k].req < 0 && unc_taken[k].load == unc_req_log[r].load && unc_taken[k].addr == unc_req_log[r].addr &&
            (found < 0 || unc_taken[k].at < unc_taken[found].at))
          found = k;
      check(found >= 0, $sformatf("%s: %s of %h in cycle %0d belongs to no access taken", what,
                                  unc_req_log[r].load ? "ReadUncached" : "WriteUncached", unc_req_log[r].addr,
                                  unc_req_log[r].at));
      if (found >= 0) unc_taken[found].req = r;
    end
    unsent = 0;
    foreach (unc_taken[k])
      if (unc_taken[k].req < 0) begin
        unsent++;
        if (unsent == 1)
          fail($sformatf("%s: uncached %s of %h taken in cycle %0d never went to the L2", what,
                         unc_taken[k].load ? "load" : "store", unc_taken[k].addr, unc_taken[k].at));
      end
    wrong = 0;
    foreach (unc_taken[a])
      foreach (unc_taken[b])
        if (unc_taken[a].req >= 0 && unc_taken[b].req >= 0 && unc_taken[a].at < unc_taken[b].at &&
            unc_taken[a].req > unc_taken[b].req) begin
          wrong++;
          if (wrong == 1)
            fail($sformatf("%s: uncached %s of %h taken in cycle %0d left after the %s of %h taken in cycle %0d",
                           what, unc_taken[a].load ? "load" : "store", unc_taken[a].addr, unc_taken[a].at,
                           unc_taken[b].load ? "load" : "store", unc_taken[b].addr, unc_taken[b].at));
        end
    checks++;
    note($sformatf("%s: %0d uncached accesses taken, %0d REQs, %0d pairs out of order, %0d never sent", what,
                   unc_taken.size(), unc_req_log.size(), wrong, unsent));
  endfunction

  // An uncached load, or one on each port in the same cycle, is issued while a stream of uncached
  // stores keeps the store buffer from ever being empty. Each load must be answered within the
  // bound, and every access must reach the L2 in the order it was taken.
  task automatic test_uncached_order(bit store_thread, bit two_ports);
    localparam int unsigned Rounds = 6;
    int tags[$];
    longint unsigned start;
    bit stuck;
    unc_clear();
    stream_thread = thread_t'(store_thread);
    stream_count = 0;
    stream_on = 1;
    fork
      store_stream();
    join_none
    `T.cycles(40);

    stuck = 0;
    for (int round = 0; round < Rounds && !stuck; round++) begin
      tags.delete();
      tags.push_back(`CORE.load(two_ports ? 0 : round % 2, LoadBase + 8 * round, SIZE_8, 0, 1, 0, '0, -1, 0, 0, 0));
      if (two_ports) tags.push_back(`CORE.load(1, LoadBase + 48'h800 + 8 * round, SIZE_8, 0, 1, 0, '0, -1, 0, 0, 0));
      start = cycle;
      foreach (tags[i])
        while (!`CORE.result_ready(tags[i]) && cycle - start < UncachedBound) @(posedge clk_i);
      foreach (tags[i]) begin
        if (!`CORE.result_ready(tags[i])) begin
          stuck = 1;
          fail($sformatf("round %0d: uncached load %0d not answered %0d cycles after its first issue, %0d replays with RPL_SMB so far",
                         round, i, UncachedBound, `CORE.replay_count[RPL_SMB]));
        end else
          check(`CORE.result_kind[tags[i]] == LD_HIT, $sformatf("round %0d: uncached load %0d answered %s", round, i,
                                                               `CORE.result_kind[tags[i]].name()));
      end
      `T.cycles(rnd(2 * StorePeriod));
    end

    stream_on = 0;
    `T.wait_quiet();
    check_uncached_order("uncached order");
    note($sformatf("%0d uncached stores of thread %0d, %0d RPL_SMB replays", stream_count, store_thread,
                   `CORE.replay_count[RPL_SMB]));
  endtask

endmodule
