`include "tn_tb_test.svh"

module tn_tb_uncached_tests
  import tn_pkg::*;
  import tn_tb_pkg::*;
(
  input logic clk_i
);

`define CORE tn_tb_top.u_core
`define CORE1 tn_tb_top.u_core1
`define T tn_tb_top.u_tests

  `TN_TEST("unc_load_beside_stores", test_load_beside_stores(0))
  `TN_TEST("unc_load_beside_stores_both", test_load_beside_stores(1))

  // ORDER RECORD
  // Uncached stores taken at the store port, first issues of the loads under test, and the
  // uncached REQs in the order the L2 receives them
  longint unsigned st_taken[$];
  longint unsigned ld_taken[NumThreads][$];
  int unsigned     writes_before[NumThreads][$];  // WriteUncached REQs ahead of each ReadUncached
  bit              first_due[NumThreads];
  logic [PaW-1:0]  ld_addr[NumThreads];
  int unsigned     writes_seen;
  bit              recording;

  always @(posedge clk_i) begin
    if (recording) begin
      if (tn_tb_top.st_req_valid && tn_tb_top.st_req_ready && tn_tb_top.st_req.uncached)
        st_taken.push_back(cycle);
      for (int p = 0; p < NumLdPorts; p++) begin
        for (int t = 0; t < NumThreads; t++) begin
          if (tn_tb_top.ld_req_valid[p] && tn_tb_top.ld_req_ready[p] && tn_tb_top.ld_req[p].uncached
              && tn_tb_top.ld_req[p].thread == thread_t'(t) && tn_tb_top.ld_req[p].addr == ld_addr[t]
              && first_due[t]) begin
            ld_taken[t].push_back(cycle);
            first_due[t] = 0;
          end
        end
      end
      if (tn_tb_top.req_valid && tn_tb_top.req.op == REQ_WRITE_UNCACHED) writes_seen++;
      if (tn_tb_top.req_valid && tn_tb_top.req.op == REQ_READ_UNCACHED) begin
        for (int t = 0; t < NumThreads; t++)
          if (tn_tb_top.req.addr == ld_addr[t]) writes_before[t].push_back(writes_seen);
      end
    end
  end

  function automatic int unsigned stores_taken(longint unsigned upto, bit same_cycle);
    int unsigned n;
    n = 0;
    foreach (st_taken[i]) if (st_taken[i] < upto || (same_cycle && st_taken[i] == upto)) n++;
    return n;
  endfunction

  // A thread polls an uncached word while thread 1 writes another one every 12 cycles, so the
  // buffer always holds an uncached store. Every poll must be answered, without RPL_SMB, and
  // its ReadUncached must reach the L2 after the WriteUncached of the stores taken before the
  // poll and before those of the stores taken after it. The writes are sent one at a time, at
  // most 60 cycles apart, and the buffer holds 16, so a poll waits at most about 1000 cycles.
  task automatic test_load_beside_stores(bit both);
    int tag[NumThreads];
    int unsigned polls[NumThreads];
    int unsigned smb_before;
    longint unsigned start;
    longint unsigned issued[NumThreads];
    logic [PaW-1:0] store_addr;

    store_addr = UncachedBase + 48'h2000;
    ld_addr[0] = UncachedBase + 48'h3008;
    ld_addr[1] = UncachedBase + 48'h3108;
    smb_before = `CORE.replay_count[RPL_SMB];
    writes_seen = 0;
    recording = 1;
    start = cycle;
    for (int t = 0; t < NumThreads; t++) begin
      tag[t] = -1;
      polls[t] = 0;
    end

    while (cycle - start < 4000) begin
      if ((cycle - start) % 12 == 0) `CORE1.store(store_addr, rand64(), 8'hff, 0, 1);
      for (int t = 0; t < NumThreads; t++) begin
        if (t == 1 && !both) continue;
        // Both threads' loads are tracked by the lead core model
        if (tag[t] >= 0 && `CORE.result_ready(tag[t])) begin
          ld_kind_e kind;
          kind = `CORE.result_kind[tag[t]];
          check(kind == LD_HIT, $sformatf("uncached poll of thread %0d answered %s", t, kind.name()));
          polls[t]++;
          tag[t] = -1;
        end
        if (tag[t] >= 0 && cycle - issued[t] > 1500) begin
          fail($sformatf("uncached poll of thread %0d unanswered after 1500 cycles", t));
          recording = 0;
          return;
        end
        if (tag[t] < 0) begin
          first_due[t] = 1;
          tag[t] = t == 0 ? `CORE.load(0, ld_addr[t], SIZE_8, 0, 1)
                          : `CORE1.load(1, ld_addr[t], SIZE_8, 0, 1);
          issued[t] = cycle;
        end
      end
      @(posedge clk_i);
    end
    `T.wait_quiet();
    recording = 0;

    check(`CORE.replay_count[RPL_SMB] == smb_before,
          $sformatf("%0d REPLAYs with RPL_SMB", `CORE.replay_count[RPL_SMB] - smb_before));
    for (int t = 0; t < NumThreads; t++) begin
      if (t == 1 && !both) continue;
      check(polls[t] >= 3, $sformatf("thread %0d completed only %0d polls", t, polls[t]));
      check(writes_before[t].size() == ld_taken[t].size(),
            $sformatf("thread %0d: %0d ReadUncached for %0d polls", t, writes_before[t].size(),
                      ld_taken[t].size()));
      foreach (writes_before[t][i]) begin
        int unsigned low, high;
        if (i >= ld_taken[t].size()) break;
        low  = stores_taken(ld_taken[t][i], 0);
        high = stores_taken(ld_taken[t][i], 1);
        check(writes_before[t][i] >= low && writes_before[t][i] <= high,
              $sformatf("thread %0d poll %0d reached the L2 after %0d writes, taken after %0d to %0d stores",
                        t, i, writes_before[t][i], low, high));
      end
    end
  endtask

endmodule
