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
`define L2 tn_tb_top.u_l2

  `TN_TEST("unc_load_beside_stores", test_load_beside_stores(0))
  `TN_TEST("unc_load_beside_stores_both", test_load_beside_stores(1))
  `TN_TEST("unc_waiting_own_store", test_waiting_load_own_store())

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

  // WAITING LOAD MONITOR
  // The first answer of the watched LQ id, the cycle of its store, the ReadUncached of the
  // watched word with the WriteUncached REQs and write acknowledgements ahead of it
  bit              watching;
  logic [PaW-1:0]  watch_addr;
  logic [LqIdW-1:0] watch_lq;
  bit              watch_missed;
  longint unsigned watch_store_at;
  longint unsigned watch_read_at;
  int unsigned     watch_reads;
  int unsigned     watch_writes;
  int unsigned     watch_acks;
  int unsigned     writes_ahead;
  int unsigned     acks_ahead;

  always @(posedge clk_i) begin
    if (watching) begin
      for (int p = 0; p < NumLdPorts; p++)
        if (tn_tb_top.ld_rsp_valid[p] && tn_tb_top.ld_rsp[p].lq_id == watch_lq &&
            tn_tb_top.ld_rsp[p].kind == LD_MISS)
          watch_missed = 1;
      if (tn_tb_top.st_req_valid && tn_tb_top.st_req_ready && !tn_tb_top.st_req.uncached &&
          tn_tb_top.st_req.addr == watch_addr)
        watch_store_at = cycle;
      if (tn_tb_top.req_valid && tn_tb_top.req.op == REQ_READ_UNCACHED && tn_tb_top.req.addr == watch_addr) begin
        if (watch_reads == 0) begin
          watch_read_at = cycle;
          writes_ahead = watch_writes;
          acks_ahead = watch_acks;
        end
        watch_reads++;
      end
      if (tn_tb_top.req_valid && tn_tb_top.req.op == REQ_WRITE_UNCACHED) watch_writes++;
      if (tn_tb_top.rsp_valid && tn_tb_top.rsp.op == RSP_WRITE_ACK) watch_acks++;
    end
  end

  // Thread 0 buffers two uncached stores, the second behind the first's write acknowledgement,
  // and issues an uncached load that waits for its turn. After its MISS, and with one more
  // uncached store taken in between in odd rounds, a cached store of thread 0 writes half of the
  // loaded word. The load must still be answered HIT with the word the reference model gives
  // for its ReadUncached, which must leave exactly once, after both earlier stores and before
  // the later one. The store cannot drain before the second uncached store is acknowledged, so
  // a ReadUncached ahead of that acknowledgement shows that the load met the store.
  task automatic test_waiting_load_own_store();
    localparam int unsigned Rounds = 4;
    localparam int unsigned Bound = 1000;
    int unsigned latency_min, latency_max;
    latency_min = `L2.latency_min;
    latency_max = `L2.latency_max;
    `L2.latency_min = 60;
    `L2.latency_max = 80;

    for (int round = 0; round < Rounds; round++) begin
      int unsigned port;
      bit store_between;
      logic [PaW-1:0] addr;
      logic [63:0] expected;
      tn_ref_model::value_q_t values;
      longint unsigned start;
      int tag;
      string what;
      port = round / 2;
      store_between = round % 2;
      addr = UncachedBase + 48'h6000 + 64 * round;
      what = $sformatf("round %0d (port %0d, %0s)", round, port,
                       store_between ? "an uncached store between the load and the cached store"
                                     : "no store between");

      `T.wait_quiet();
      `CORE.store(addr, `T.fresh_data(addr, 8'hff), 8'hff, 0, 1);
      `T.wait_quiet();

      watch_addr = addr;
      watch_lq = LqIdW'(8 + round);
      watch_missed = 0;
      watch_store_at = 0;
      watch_reads = 0;
      watch_writes = 0;
      watch_acks = 0;
      watching = 1;
      for (int k = 0; k < 2; k++) begin
        logic [PaW-1:0] store_addr;
        store_addr = UncachedBase + 48'h7000 + 64 * (2 * round + k);
        `CORE.store(store_addr, `T.fresh_data(store_addr, 8'hff), 8'hff, 0, 1);
      end
      start = cycle;
      while (watch_writes == 0 && cycle - start < 200) @(posedge clk_i);
      check(watch_writes != 0, $sformatf("%s: the first uncached store was not sent", what));
      if (watch_writes == 0) break;

      values = tn_ref_model::load_values(addr, SIZE_8, 1, 0, 0);
      expected = values[0];
      tag = `CORE.load(port, addr, SIZE_8, 0, 1, 0, '0, 8 + round, 0, 0, 0);
      start = cycle;
      while (!watch_missed && cycle - start < 50) @(posedge clk_i);
      check(watch_missed, $sformatf("%s: the uncached load was not answered MISS", what));
      if (!watch_missed) break;

      if (store_between) begin
        logic [PaW-1:0] store_addr;
        store_addr = UncachedBase + 48'h7800 + 64 * round;
        `CORE.store(store_addr, `T.fresh_data(store_addr, 8'hff), 8'hff, 0, 1);
      end
      `CORE.store(addr, `T.fresh_data(addr, 8'h0f), 8'h0f, 0, 0);

      start = cycle;
      while (!`CORE.result_ready(tag) && cycle - start < Bound) @(posedge clk_i);
      check(`CORE.result_ready(tag), $sformatf("%s: the load was not answered in %0d cycles", what, Bound));
      if (!`CORE.result_ready(tag)) break;
      `T.wait_quiet();
      watching = 0;

      check(`CORE.result_kind[tag] == LD_HIT && `CORE.result_data[tag] == expected,
            $sformatf("%s: the load answered %s %h, the L2 held %h", what, `CORE.result_kind[tag].name(),
                      `CORE.result_data[tag], expected));
      check(watch_reads == 1, $sformatf("%s: %0d ReadUncached REQs for the load", what, watch_reads));
      if (watch_reads != 0) begin
        check(watch_store_at != 0 && watch_store_at < watch_read_at && acks_ahead < 2,
              $sformatf("%s: the cached store was taken in cycle %0d, the ReadUncached left in cycle %0d after %0d write acknowledgements",
                        what, watch_store_at, watch_read_at, acks_ahead));
        check(writes_ahead == 2, $sformatf("%s: the ReadUncached left after %0d of %0d WriteUncached REQs", what,
                                           writes_ahead, watch_writes));
      end
      check(watch_writes == (store_between ? 3 : 2),
            $sformatf("%s: %0d WriteUncached REQs", what, watch_writes));
    end
    watching = 0;
    `L2.latency_min = latency_min;
    `L2.latency_max = latency_max;
  endtask

endmodule
