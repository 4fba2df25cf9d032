`include "tn_tb_test.svh"

module tn_tb_store_tests
  import tn_pkg::*;
  import tn_tb_pkg::*;
(
  input logic clk_i
);

`define CORE tn_tb_top.u_core
`define L2 tn_tb_top.u_l2
`define T tn_tb_top.u_tests
`define TX tn_tb_top.u_txn_tests

  // A store leaves the buffer within this many cycles of the answer that makes
  // its line owned. The install of the answer in the M pipe and the drain from
  // S0 to its answer in S6 are about twenty stages, and the bound leaves room
  // for the port registers and an arbitration loss in each pipe.
  localparam int unsigned OwnBound = 32;
  localparam int unsigned StreamStores = 1024;

  `TN_TEST("store_bw_rows", test_bw_rows())
  `TN_TEST("store_bw_row", test_bw_row())
  `TN_TEST("store_bw_line", test_bw_line())
  `TN_TEST("store_bw_sequential", test_bw_sequential())
  `TN_TEST("store_bw_mixed", test_bw_mixed())
  `TN_TEST("store_bw_txn", test_bw_txn())
  `TN_TEST("store_bw_txn_clean", test_bw_txn_clean())
  `TN_TEST("drain_order_loss", test_order_loss())
  `TN_TEST("drain_abort", test_drain_abort())
  `TN_TEST("drain_snoop_between", test_snoop_between())
  `TN_TEST("drain_evict", test_drain_evict())
  `TN_TEST("store_upgrade_dataless", test_upgrade_dataless())
  `TN_TEST("upgrade_stream", test_upgrade_stream())
  `TN_TEST("upgrade_lost_snoop", test_upgrade_lost_snoop())
  `TN_TEST("upgrade_lost_evict", test_upgrade_lost_evict())
  `TN_TEST("store_plain_write_set", test_plain_write_set())
  `TN_TEST("store_row_cross_probe", test_row_cross_probe())
  `TN_TEST("store_probe_filling", test_probe_filling())
  `TN_TEST("store_install_starve", test_install_starve())
  `TN_TEST("store_clean_token", test_clean_token())
  `TN_TEST("store_bw_txn_written", test_bw_txn_written())
  `TN_TEST("store_txn_clean_burst", test_txn_clean_burst())
  `TN_TEST("store_bw_txn_clean_long", test_bw_txn_clean_long())
  `TN_TEST("store_install_stream", test_install_stream())
  `TN_TEST("store_clean_second", test_clean_second())

  // The side traffic of store_bw_mixed stops on this flag. It is kept here and not in the task,
  // because Verilator hands a process forked with join_any its own copy of the task's variables.
  bit side_running;
  int unsigned side_ops;

  // ===========================================================================
  // PORT MONITOR
  // ===========================================================================
  bit                id_known[32];
  line_addr_t        id_line[32];
  req_op_e           id_op[32];
  int unsigned       id_beats[32];
  longint unsigned   own_at[line_addr_t];  // dataless grant, or last beat of an ownership answer with data
  bit                own_data[line_addr_t];
  longint unsigned   grant_at[line_addr_t];
  longint unsigned   first_beat_at[line_addr_t];
  longint unsigned   last_beat_at[line_addr_t];
  longint unsigned   upgrade_sent_at[line_addr_t];
  logic [FabIdW-1:0] upgrade_id[line_addr_t];
  longint unsigned   unique_sent_at[line_addr_t];
  logic [FabIdW-1:0] unique_id[line_addr_t];
  int unsigned       own_requests[line_addr_t];  // Upgrades and ReadUniques
  bit                ack_installed[line_addr_t];
  bit                ack_keep[line_addr_t];
  int unsigned       writebacks[line_addr_t];
  int unsigned       writecleans[line_addr_t];
  longint unsigned   taken_at[$];  // every accepted store
  longint unsigned   snoop_at[$];

  always @(posedge clk_i) begin
    if (tn_tb_top.req_valid) begin
      fab_req_t   r;
      line_addr_t line;
      r = tn_tb_top.req;
      line = line_of(r.addr);
      id_known[r.id] = 1;
      id_line[r.id] = line;
      id_op[r.id] = r.op;
      id_beats[r.id] = 0;
      case (r.op)
        REQ_UPGRADE: begin
          upgrade_sent_at[line] = cycle;
          upgrade_id[line] = r.id;
        end
        REQ_READ_UNIQUE: begin
          unique_sent_at[line] = cycle;
          unique_id[line] = r.id;
        end
        REQ_WRITE_BACK: writebacks[line] = writebacks.exists(line) ? writebacks[line] + 1 : 1;
        REQ_WRITE_CLEAN: writecleans[line] = writecleans.exists(line) ? writecleans[line] + 1 : 1;
        default: ;
      endcase
      if (r.op inside {REQ_UPGRADE, REQ_READ_UNIQUE})
        own_requests[line] = own_requests.exists(line) ? own_requests[line] + 1 : 1;
    end

    if (tn_tb_top.rsp_valid && tn_tb_top.rsp.op == RSP_GRANT && id_known[tn_tb_top.rsp.id] &&
        id_op[tn_tb_top.rsp.id] == REQ_UPGRADE) begin
      own_at[id_line[tn_tb_top.rsp.id]] = cycle;
      own_data[id_line[tn_tb_top.rsp.id]] = 0;
      grant_at[id_line[tn_tb_top.rsp.id]] = cycle;
    end

    if (tn_tb_top.rdat_valid && id_known[tn_tb_top.rdat.id]) begin
      logic [FabIdW-1:0] id;
      id = tn_tb_top.rdat.id;
      id_beats[id]++;
      if (id_beats[id] == 1) first_beat_at[id_line[id]] = cycle;
      if (id_beats[id] == 2) last_beat_at[id_line[id]] = cycle;
      if (id_beats[id] == 2 && id_op[id] inside {REQ_UPGRADE, REQ_READ_UNIQUE}) begin
        own_at[id_line[id]] = cycle;
        own_data[id_line[id]] = 1;
      end
    end

    if (tn_tb_top.srsp_valid && tn_tb_top.srsp.op == SRSP_FILL_ACK) begin
      ack_installed[tn_tb_top.srsp.line] = tn_tb_top.srsp.installed;
      ack_keep[tn_tb_top.srsp.line] = tn_tb_top.srsp.keep_sharer;
    end

    if (tn_tb_top.st_req_valid && tn_tb_top.st_req_ready) taken_at.push_back(cycle);
    if (tn_tb_top.snp_valid) snoop_at.push_back(cycle);
  end

  // ===========================================================================
  // HELPERS
  // ===========================================================================
  function automatic bit holds(bit ok, string reason);
    check(ok, reason);
    return ok;
  endfunction

  function automatic int unsigned taken();
    return taken_at.size();
  endfunction

  function automatic int unsigned pending_on(line_addr_t line);
    int unsigned n;
    n = 0;
    foreach (tn_ref_model::pending[i])
      if (!tn_ref_model::pending[i].uncached && line_of(tn_ref_model::pending[i].addr) == line) n++;
    return n;
  endfunction

  task automatic wait_taken(int unsigned count, int unsigned timeout = 2000);
    longint unsigned start;
    start = cycle;
    while (taken() < count && cycle - start < timeout) @(posedge clk_i);
    check(taken() >= count, $sformatf("store %0d not taken in %0d cycles", count, timeout));
  endtask

  // Returns the cycle in which the store side was first seen idle
  task automatic wait_idle(output longint unsigned at, input int unsigned timeout = 4000);
    longint unsigned start;
    start = cycle;
    while (!tn_tb_top.st_idle && cycle - start < timeout) @(posedge clk_i);
    check(tn_tb_top.st_idle, $sformatf("store side not idle after %0d cycles", timeout));
    at = cycle;
  endtask

  task automatic wait_op(int unsigned tag, int unsigned timeout = 3000);
    longint unsigned start;
    start = cycle;
    while (!`L2.op_done(tag) && cycle - start < timeout) @(posedge clk_i);
    check(`L2.op_done(tag), $sformatf("L2 operation %0d not done after %0d cycles", tag, timeout));
  endtask

  task automatic wait_own(line_addr_t line, bit data, int unsigned timeout = 1000);
    longint unsigned start;
    start = cycle;
    while (!(own_at.exists(line) && (!data || own_data[line])) && cycle - start < timeout) @(posedge clk_i);
    check(own_at.exists(line) && (!data || own_data[line]),
          $sformatf("no ownership answer%s for line %h after %0d cycles", data ? " with data" : "", line, timeout));
  endtask

  task automatic pf_off();
    `T.reg_write(12'h004, 32'h0008_0420);
  endtask

  task automatic quiet_link();
    `L2.credit_stall_pct = 0;
    `L2.req_stall_pct = 0;
    `L2.send_stall_pct = 0;
  endtask

  task automatic set_latency(int unsigned low, int unsigned high);
    `L2.latency_min = low;
    `L2.latency_max = high;
  endtask

  // A store to each line, so that every line is held in E or M
  task automatic own(line_addr_t lines[$]);
    foreach (lines[i]) `T.st(addr_of(lines[i]) + 8 * rnd(8), 8'hff);
    `T.wait_quiet();
    foreach (lines[i])
      check(`L2.dut_of(lines[i]) inside {MESI_E, MESI_M}, $sformatf("line %h is %s at the L2 after a store",
                                                                   lines[i], mesi_name(`L2.dut_of(lines[i]))));
  endtask

  // A load of each line with every grant in S
  task automatic share(line_addr_t lines[$]);
    int unsigned shared_pct;
    shared_pct = `L2.grant_shared_pct;
    `L2.grant_shared_pct = 100;
    `T.sweep(lines);
    `T.wait_quiet();
    `L2.grant_shared_pct = shared_pct;
    foreach (lines[i])
      check(`L2.dut_of(lines[i]) == MESI_S, $sformatf("line %h is %s at the L2 after a shared read", lines[i],
                                                     mesi_name(`L2.dut_of(lines[i]))));
  endtask

  // Loads show what the cache holds. The first two lines leave as WriteBacks of
  // dirty victims, and peers read or the L2 evicts every other line, so that the
  // lines reach the L2 with their stores.
  task automatic expose(line_addr_t lines[$], int unsigned base);
    int unsigned wb_before;
    `T.wait_quiet();
    `T.sweep(lines);
    wb_before = `L2.writebacks_seen;
    for (int k = 0; k < 2 && k < lines.size(); k++) begin
      line_addr_t others[$];
      for (int i = 0; i < NumWays; i++) others.push_back(make_line(base + 8 * k + i, line_set(lines[k])));
      `T.sweep(others);
    end
    `T.wait_quiet();
    check(`L2.writebacks_seen > wb_before, "no dirty line left as a WriteBack");
    for (int i = 2; i < lines.size(); i++)
      case (i % 2)
        0: void'(`L2.submit(OP_PEER_READ, 1 + i % 3, lines[i], '0, '0));
        default: void'(`L2.submit(OP_EVICT, 0, lines[i], '0, '0));
      endcase
    `T.wait_quiet();
    `T.sweep(lines);
    `T.wait_quiet();
  endtask

  // ===========================================================================
  // STORE BANDWIDTH
  // ===========================================================================
  // The core offers one store a cycle from the list. The figure is the stores
  // taken over the cycles from the first to the last taken, less two cycles for
  // every snoop that arrived in between: a snoop takes S0 for one cycle, and
  // in the next the row-read rule of S0 can hold a partial-word drain behind
  // a snoop that reads both rows. The test fails below target stores per
  // cycle. A caller that gives no target only drives the stores.
  task automatic stream(input string name, input logic [PaW-1:0] addrs[$], input int unsigned cycles_per_store = 1,
                        input bit txn = 0);
    int unsigned base, next, snoops, slots;
    longint unsigned first, last, start;
    logic [31:0] counted_before, counted_after;
    real rate;

    `T.counter(EV_ST_ACCEPT, counted_before);
    base = taken();
    next = 0;
    start = cycle;
    while (taken() - base < addrs.size() && cycle - start < 40 * addrs.size()) begin
      while (`CORE.store_q.size() < 4 && next < addrs.size()) begin
        `T.st(addrs[next], chance(12) ? 8'(rnd_range(1, 254)) : 8'hff, txn);
        next++;
      end
      @(posedge clk_i);
    end
    if (!holds(taken() - base == addrs.size(), $sformatf("%s: %0d of %0d stores taken", name, taken() - base,
                                                         addrs.size())))
      return;
    first = taken_at[base];
    last = taken_at[base+addrs.size()-1];
    snoops = 0;
    foreach (snoop_at[i]) if (snoop_at[i] >= first && snoop_at[i] <= last) snoops++;
    slots = int'(last - first + 1) > 2 * snoops ? int'(last - first + 1) - 2 * snoops : 1;
    rate = real'(addrs.size()) / real'(slots);
    note($sformatf("%s: %0d stores in %0d cycles with %0d snoops, %0.3f stores per cycle", name, addrs.size(),
                   last - first + 1, snoops, rate));
    if (cycles_per_store == 0) return;
    `T.figure({name, "_stores_per_cycle"}, rate, 1.0 / real'(cycles_per_store));
    check(slots <= cycles_per_store * addrs.size(), $sformatf("%s: %0.3f stores per cycle, target %0.3f", name, rate,
                                                              1.0 / real'(cycles_per_store)));
    `T.counter(EV_ST_ACCEPT, counted_after);
    check(counted_after - counted_before == addrs.size(), $sformatf("EV_ST_ACCEPT moved by %0d for %0d stores",
                                                                    counted_after - counted_before, addrs.size()));
  endtask

  // Every store to another row: 256 owned lines, two in each set, in turn
  task automatic test_bw_rows();
    line_addr_t lines[$];
    logic [PaW-1:0] addrs[$];
    pf_off();
    for (int i = 0; i < 2 * NumSets; i++) lines.push_back(make_line(50000 + i / NumSets, i % NumSets));
    own(lines);
    for (int i = 0; i < StreamStores; i++) addrs.push_back(addr_of(lines[i % lines.size()]) + 8 * rnd(8));
    stream("store_bw_rows", addrs);
    expose(lines, 50100);
  endtask

  // Every store to the same 32-byte row of one owned line
  task automatic test_bw_row();
    line_addr_t lines[$];
    logic [PaW-1:0] addrs[$];
    pf_off();
    lines.push_back(make_line(51000, 9));
    own(lines);
    for (int i = 0; i < StreamStores; i++) addrs.push_back(addr_of(lines[0]) + 32 + 8 * rnd(4));
    stream("store_bw_row", addrs);
    lines.push_back(make_line(51001, 10));
    lines.push_back(make_line(51002, 11));
    lines.push_back(make_line(51003, 12));
    own(lines[1:3]);
    expose(lines, 51100);
  endtask

  // The two rows of one owned line in turn, so no store merges and every drain
  // waits for the drain before it on the same set. The buffer falls behind
  // here, and the target is one store per six cycles.
  task automatic test_bw_line();
    line_addr_t lines[$];
    logic [PaW-1:0] addrs[$];
    pf_off();
    for (int i = 0; i < 4; i++) lines.push_back(make_line(52000 + i, 13 + i));
    own(lines);
    for (int i = 0; i < StreamStores; i++) addrs.push_back(addr_of(lines[0]) + 32 * (i % 2) + 8 * rnd(4));
    stream("store_bw_line", addrs, 6);
    expose(lines, 52100);
  endtask

  // 8-byte stores to consecutive addresses through 128 owned lines
  task automatic test_bw_sequential();
    line_addr_t lines[$];
    logic [PaW-1:0] addrs[$];
    pf_off();
    for (int i = 0; i < NumSets; i++) lines.push_back(make_line(52200, i));
    own(lines);
    for (int i = 0; i < StreamStores; i++) addrs.push_back(addr_of(lines[(8 * i / 64) % lines.size()]) + 8 * (i % 8));
    stream("store_bw_sequential", addrs);
    expose(lines, 52300);
  endtask

  // The stream of store_bw_rows in sets 0 to 63, with loads of its lines and of
  // lines in sets 64 to 127, and peer reads, peer writes and L2 evictions of
  // those other lines, so that no snoop waits on the set of a drain
  task automatic test_bw_mixed();
    line_addr_t lines[$];
    line_addr_t shared_lines[$];
    line_addr_t taken_lines[$];
    line_addr_t loaded[$];
    logic [PaW-1:0] addrs[$];
    pf_off();
    for (int i = 0; i < NumSets; i++) lines.push_back(make_line(53000 + i / 64, i % 64));
    for (int i = 0; i < 32; i++) shared_lines.push_back(make_line(53010, 64 + i));
    for (int i = 0; i < 32; i++) taken_lines.push_back(make_line(53011, 96 + i));
    own(lines);
    own(shared_lines);
    own(taken_lines);
    loaded = {lines, shared_lines};
    for (int i = 0; i < StreamStores; i++) addrs.push_back(addr_of(lines[i % lines.size()]) + 8 * rnd(8));

    side_running = 1;
    side_ops = 0;
    fork
      stream("store_bw_mixed", addrs);
      while (side_running) begin
        if (chance(40)) begin
          size_e size;
          size = `T.rand_size();
          void'(`CORE.load(rnd(2), `T.rand_addr(loaded, size), size));
        end
        if (chance(6)) begin
          int unsigned k;
          k = rnd(32);
          case (rnd(3))
            0: void'(`L2.submit(OP_PEER_READ, 1 + rnd(3), shared_lines[k], '0, '0));
            1: void'(`L2.submit(OP_PEER_WRITE, 1 + rnd(3), taken_lines[k], rand64(), rand_line()));
            default: void'(`L2.submit(OP_EVICT, 0, taken_lines[k], '0, '0));
          endcase
          side_ops++;
        end
        @(posedge clk_i);
      end
    join_any
    side_running = 0;
    @(posedge clk_i);
    note($sformatf("%0d peer operations and L2 evictions during the stream", side_ops));
    check(snoop_at.size() != 0, "no snoop reached the L1 during the stream");
    expose(lines, 53100);
    `T.sweep(shared_lines);
  endtask

  // Transactional stores, each to another row, into 256 lines held in E, so
  // that no drain is a clean-before-write. The target is the port rate.
  task automatic test_bw_txn();
    line_addr_t lines[$];
    logic [PaW-1:0] addrs[$];
    txn_rsp_t rsp;
    pf_off();
    for (int i = 0; i < 2 * NumSets; i++) lines.push_back(make_line(53200 + i / NumSets, i % NumSets));
    `L2.grant_shared_pct = 0;
    `T.sweep(lines);
    `T.wait_quiet();
    foreach (lines[i])
      check(`L2.dut_of(lines[i]) == MESI_E, $sformatf("line %h is %s after a read with no sharer", lines[i],
                                                     mesi_name(`L2.dut_of(lines[i]))));
    for (int i = 0; i < StreamStores; i++) addrs.push_back(addr_of(lines[i % lines.size()]) + 8 * rnd(8));
    `TX.tbegin();
    stream("store_bw_txn", addrs, 1, 1);
    `TX.tend(rsp);
    check(rsp.kind == TRSP_COMMIT, $sformatf("the transaction answered %s %s", rsp.kind.name(), rsp.cause.name()));
    expose(lines, 53300);
  endtask

  // The first transactional store to each of 256 lines held in M, so that
  // every drain is a clean-before-write. The target is one per nine cycles.
  task automatic test_bw_txn_clean();
    line_addr_t lines[$];
    logic [PaW-1:0] addrs[$];
    txn_rsp_t rsp;
    int unsigned cleans;
    pf_off();
    for (int i = 0; i < 2 * NumSets; i++) lines.push_back(make_line(53400 + i / NumSets, i % NumSets));
    own(lines);
    foreach (lines[i]) addrs.push_back(addr_of(lines[i]) + 8 * rnd(8));
    cleans = `L2.writecleans_seen;
    `TX.tbegin();
    stream("store_bw_txn_clean", addrs, 9, 1);
    `TX.tend(rsp);
    check(rsp.kind == TRSP_COMMIT, $sformatf("the transaction answered %s %s", rsp.kind.name(), rsp.cause.name()));
    `T.wait_quiet();
    check(`L2.writecleans_seen - cleans == lines.size(), $sformatf("%0d WriteCleans for %0d first stores to M lines",
                                                                  `L2.writecleans_seen - cleans, lines.size()));
    expose(lines, 53500);
  endtask

  // ===========================================================================
  // DRAIN CASES
  // ===========================================================================
  // A peer write takes line A while the store to A and the younger stores to B
  // and C drain. The store to A then waits 60 cycles for the line, and peers
  // read B and C meanwhile: they must not see B or C written.
  task automatic test_order_loss();
    int unsigned lost_rounds, order_rounds;
    pf_off();
    quiet_link();
    `L2.peer_ready_min = 0;
    `L2.peer_ready_max = 0;
    lost_rounds = 0;
    order_rounds = 0;
    for (int round = 0; round < 16; round++) begin
      line_addr_t lines[$];
      int unsigned base, tag;
      int unsigned reads[$];
      lines.push_back(make_line(54000 + round, 8 + round));
      lines.push_back(make_line(54000 + round, 40 + round));
      lines.push_back(make_line(54000 + round, 72 + round));
      set_latency(15, 20);
      own(lines);
      set_latency(60, 60);
      base = taken();
      foreach (lines[i]) `T.st(addr_of(lines[i]) + 8 * rnd(8), 8'hff);
      wait_taken(base + 1);
      `T.cycles(round);
      tag = `L2.submit(OP_PEER_WRITE, 1, lines[0], rand64(), rand_line());
      wait_op(tag);
      if (tn_ref_model::has_pending(lines[0])) begin
        lost_rounds++;
        reads.push_back(`L2.submit(OP_PEER_READ, 2, lines[1], '0, '0));
        reads.push_back(`L2.submit(OP_PEER_READ, 3, lines[2], '0, '0));
        foreach (reads[i]) wait_op(reads[i]);
        if (tn_ref_model::has_pending(lines[0])) begin
          order_rounds++;
          check(tn_ref_model::has_pending(lines[1]) && tn_ref_model::has_pending(lines[2]),
                $sformatf("round %0d: a peer saw a younger store while the store to %h waited for its line", round,
                          lines[0]));
        end
      end
      `T.wait_quiet();
      set_latency(15, 20);
      `T.sweep(lines);
      foreach (lines[i]) void'(`L2.submit(OP_PEER_READ, 1 + i, lines[i], '0, '0));
      `T.wait_quiet();
      foreach (lines[i])
        check(!tn_ref_model::has_pending(lines[i]), $sformatf("round %0d: the store to %h never reached the L2", round,
                                                             lines[i]));
    end
    note($sformatf("%0d rounds lost A before its store, %0d of them read B and C meanwhile", lost_rounds,
                   order_rounds));
    check(lost_rounds != 0 && order_rounds != 0, "no round took line A ahead of its store");
  endtask

  // TABORT swept over the drains of a transaction's stores
  task automatic test_drain_abort();
    int unsigned early_rounds, late_rounds;
    pf_off();
    quiet_link();
    early_rounds = 0;
    late_rounds = 0;
    for (int round = 0; round < 32; round++) begin
      line_addr_t plain[$];
      line_addr_t written[$];
      line_addr_t all[$];
      txn_rsp_t rsp;
      int unsigned base, cleans;
      for (int i = 0; i < 2; i++) plain.push_back(make_line(55000 + round, 4 * round + i));
      for (int i = 2; i < 4; i++) written.push_back(make_line(55000 + round, 4 * round + i));
      written.push_back(make_line(55100 + round, 4 * round + 2));
      all = {plain, written};
      own(plain);
      own(written[0:1]);
      `L2.grant_shared_pct = 0;
      `T.sweep(written[2:2]);
      `T.wait_quiet();
      check(`L2.dut_of(written[2]) == MESI_E, $sformatf("line %h is %s after a read with no sharer", written[2],
                                                       mesi_name(`L2.dut_of(written[2]))));

      foreach (plain[i]) `T.st(addr_of(plain[i]) + 8 * rnd(8), 8'hff);
      `TX.tbegin();
      cleans = `L2.writecleans_seen;
      base = taken();
      foreach (written[i]) `T.st(addr_of(written[i]) + 8 * rnd(8), 8'hff, 1);
      `T.st(addr_of(plain[0]) + 8 * rnd(8), 8'hff, 1);
      wait_taken(base + 1);
      `T.cycles(round);
      `TX.cmd(TCMD_ABORT, rsp);
      check(rsp.kind == TRSP_ABORT, $sformatf("round %0d: TABORT answered %s", round, rsp.kind.name()));
      `T.wait_quiet();
      if (`L2.writecleans_seen != cleans) late_rounds++;
      else early_rounds++;

      // The plain stores reach the L2, the transaction's never do
      `T.sweep(all);
      foreach (all[i]) void'(`L2.submit(OP_PEER_READ, 1 + i % 3, all[i], '0, '0));
      `T.wait_quiet();
      foreach (plain[i])
        check(!tn_ref_model::has_pending(plain[i]), $sformatf("round %0d: the plain store to %h never reached the L2",
                                                             round, plain[i]));
      `T.sweep(all);
    end
    note($sformatf("%0d rounds aborted before any WriteClean, %0d after", early_rounds, late_rounds));
    check(early_rounds != 0 && late_rounds != 0, "the abort did not fall both before and after the first drain");
  endtask

  // A snoop swept over two drains of one line, SnpShared and then SnpInvalid
  task automatic test_snoop_between();
    int unsigned between[2];
    pf_off();
    quiet_link();
    `L2.peer_ready_min = 0;
    `L2.peer_ready_max = 0;
    between = '{0, 0};
    for (int kind = 0; kind < 2; kind++)
      for (int round = 0; round < 16; round++) begin
        line_addr_t lines[$];
        int unsigned base, tag;
        lines.push_back(make_line(56000 + 100 * kind + round, 16 * kind + round));
        own(lines);
        base = taken();
        `T.st(addr_of(lines[0]) + 8 * rnd(4), 8'hff);
        `T.st(addr_of(lines[0]) + 32 + 8 * rnd(4), 8'hff);
        wait_taken(base + 1);
        `T.cycles(round);
        if (kind == 0) tag = `L2.submit(OP_PEER_READ, 1, lines[0], '0, '0);
        else tag = `L2.submit(OP_PEER_WRITE, 2, lines[0], rand64(), rand_line());
        wait_op(tag);
        if (pending_on(lines[0]) == 1) between[kind]++;
        `T.wait_quiet();
        `T.sweep(lines);
        void'(`L2.submit(OP_PEER_READ, 3, lines[0], '0, '0));
        `T.wait_quiet();
        check(!tn_ref_model::has_pending(lines[0]), $sformatf("the stores to %h never reached the L2", lines[0]));
      end
    note($sformatf("snoop data between the two drains: %0d SnpShared, %0d SnpInvalid", between[0], between[1]));
    check(between[0] != 0 && between[1] != 0, "no snoop fell between the two drains of its kind");
  endtask

  // A store to V drains while a fill into V's full set evicts V. The other
  // seven ways are in the read set, so V is the only victim the fill can take.
  // The fill's second beat is held and released at a swept offset from the store.
  task automatic test_drain_evict();
    int unsigned before_rounds, after_rounds;
    pf_off();
    quiet_link();
    set_latency(15, 20);
    before_rounds = 0;
    after_rounds = 0;
    for (int round = 0; round < 16; round++) begin
      line_addr_t victim;
      line_addr_t readers[$];
      line_addr_t fill;
      line_addr_t lines[$];
      int offset, base;
      txn_rsp_t rsp;
      offset = round - 6;
      victim = make_line(57000 + 16 * round, 20 + round);
      for (int i = 1; i < NumWays; i++) readers.push_back(make_line(57000 + 16 * round + i, 20 + round));
      fill = make_line(57000 + 16 * round + NumWays, 20 + round);
      lines.push_back(victim);
      own(lines);

      `TX.tbegin();
      `TX.read_set_of(readers);
      `L2.hold_second_beats = 1;
      void'(`CORE.load(0, addr_of(fill), SIZE_8));
      for (int c = 0; c < 500 && !first_beat_at.exists(fill); c++) @(posedge clk_i);
      check(first_beat_at.exists(fill), $sformatf("round %0d: no data for the fill of %h", round, fill));
      base = taken();
      if (offset >= 0) begin
        `T.st(addr_of(victim) + 8 * rnd(8), 8'hff);
        wait_taken(base + 1);
        `T.cycles(offset);
        `L2.hold_second_beats = 0;
      end else begin
        `L2.hold_second_beats = 0;
        `T.cycles(-offset);
        `T.st(addr_of(victim) + 8 * rnd(8), 8'hff);
      end
      `T.wait_quiet();
      check(writebacks.exists(victim), $sformatf("round %0d: the fill into the full set did not evict %h", round,
                                                 victim));
      if (tn_ref_model::has_pending(victim)) after_rounds++;
      else before_rounds++;
      `TX.tend(rsp);
      check(rsp.kind == TRSP_COMMIT, $sformatf("round %0d: the transaction answered %s %s", round, rsp.kind.name(),
                                               rsp.cause.name()));
      `T.wait_quiet();
      `T.sweep(lines);
      void'(`L2.submit(OP_PEER_READ, 1, victim, '0, '0));
      `T.wait_quiet();
      check(!tn_ref_model::has_pending(victim), $sformatf("round %0d: the store to %h never reached the L2", round,
                                                         victim));
    end
    note($sformatf("the WriteBack held the store in %0d rounds and left before it in %0d", before_rounds,
                   after_rounds));
    check(before_rounds != 0 && after_rounds != 0, "the eviction did not fall both before and after the drain");
  endtask

  // ===========================================================================
  // UPGRADES
  // ===========================================================================
  // One store at a time to a line in S; the L2 grants without data
  task automatic test_upgrade_dataless();
    longint unsigned worst;
    pf_off();
    quiet_link();
    set_latency(20, 20);
    worst = 0;
    for (int round = 0; round < 16; round++) begin
      line_addr_t lines[$];
      longint unsigned idle_at;
      int unsigned base;
      lines.push_back(make_line(58000 + round, 30 + round));
      share(lines);
      base = taken();
      `T.st(addr_of(lines[0]) + 8 * rnd(8), 8'hff);
      wait_taken(base + 1);
      wait_own(lines[0], 0);
      if (!holds(grant_at.exists(lines[0]), $sformatf("the store to %h in S got no dataless grant", lines[0])))
        continue;
      wait_idle(idle_at);
      if (idle_at - grant_at[lines[0]] > worst) worst = idle_at - grant_at[lines[0]];
      check(idle_at - grant_at[lines[0]] <= OwnBound,
            $sformatf("round %0d: the store side went idle %0d cycles after the grant, bound %0d", round,
                      idle_at - grant_at[lines[0]], OwnBound));
      `T.sweep(lines);
      void'(`L2.submit(OP_PEER_READ, 1, lines[0], '0, '0));
      `T.wait_quiet();
      check(!tn_ref_model::has_pending(lines[0]), $sformatf("the store to %h never reached the L2", lines[0]));
    end
    `T.figure("upgrade_grant_to_idle_cycles", real'(worst), real'(OwnBound));
  endtask

  // Stores to 48 lines in S, offered back to back. Entry k must leave by
  // C(k) = max(own(k) + OwnBound, C(k - 1) + 1), with own(k) its grant.
  task automatic test_upgrade_stream();
    line_addr_t lines[$];
    longint unsigned idle_at, due, first;
    int unsigned base, granted;
    pf_off();
    quiet_link();
    set_latency(20, 20);
    for (int i = 0; i < 48; i++) lines.push_back(make_line(59000, i));
    share(lines);
    granted = `L2.upgrades_granted;
    base = taken();
    foreach (lines[i]) `T.st(addr_of(lines[i]) + 8 * rnd(8), 8'hff);
    wait_taken(base + lines.size(), 8000);
    wait_idle(idle_at, 8000);
    check(`L2.upgrades_granted - granted == lines.size(), $sformatf("%0d of %0d Upgrades granted without data",
                                                                    `L2.upgrades_granted - granted, lines.size()));
    due = 0;
    foreach (lines[i]) begin
      if (!holds(grant_at.exists(lines[i]), $sformatf("no grant for line %h", lines[i]))) return;
      due = (grant_at[lines[i]] + OwnBound > due + 1) ? grant_at[lines[i]] + OwnBound : due + 1;
    end
    first = taken_at[base];
    note($sformatf("48 Upgrade stores idle after %0d cycles, bound %0d", idle_at - first, due - first));
    `T.figure("upgrade_stream_cycles", real'(idle_at - first), real'(due - first));
    check(idle_at <= due, $sformatf("48 Upgrade stores went idle %0d cycles after the first was taken, bound %0d",
                                    idle_at - first, due - first));
    expose(lines, 59100);
  endtask

  // A peer write takes the S copy while the Upgrade waits in the L2, so the
  // Upgrade is answered with data and installed
  task automatic test_upgrade_lost_snoop();
    pf_off();
    quiet_link();
    `L2.peer_ready_min = 0;
    `L2.peer_ready_max = 0;
    for (int round = 0; round < 8; round++) begin
      line_addr_t lines[$];
      longint unsigned idle_at;
      int unsigned tag;
      lines.push_back(make_line(60000 + round, 60 + round));
      set_latency(15, 20);
      share(lines);
      set_latency(60, 60);
      `T.st(addr_of(lines[0]) + 8 * rnd(8), 8'hff);
      for (int c = 0; c < 300 && !upgrade_sent_at.exists(lines[0]); c++) @(posedge clk_i);
      if (!holds(upgrade_sent_at.exists(lines[0]), $sformatf("the store to %h in S sent no Upgrade", lines[0])))
        return;
      tag = `L2.submit(OP_PEER_WRITE, 2, lines[0], rand64(), rand_line());
      wait_own(lines[0], 1);
      check(`L2.op_done(tag), "the peer write was not ordered ahead of the Upgrade");
      wait_idle(idle_at);
      check(idle_at - own_at[lines[0]] <= OwnBound,
            $sformatf("round %0d: the store side went idle %0d cycles after the Upgrade data, bound %0d", round,
                      idle_at - own_at[lines[0]], OwnBound));
      check(own_requests[lines[0]] == 1, $sformatf("round %0d: %0d ownership requests for %h, expected the Upgrade alone",
                                                   round, own_requests[lines[0]], lines[0]));
      set_latency(15, 20);
      `T.sweep(lines);
      void'(`L2.submit(OP_PEER_READ, 1, lines[0], '0, '0));
      `T.wait_quiet();
      check(!tn_ref_model::has_pending(lines[0]), $sformatf("the store to %h never reached the L2", lines[0]));
    end
  endtask

  // X in S is the only way outside the read set when a fill evicts it, while
  // its Upgrade waits in the L2. The dataless grant finds no S copy and the
  // same id goes out again as ReadUnique.
  task automatic test_upgrade_lost_evict();
    int unsigned lost_before;
    pf_off();
    quiet_link();
    lost_before = `L2.upgrades_lost;
    for (int round = 0; round < 6; round++) begin
      line_addr_t target;
      line_addr_t lines[$];
      line_addr_t readers[$];
      longint unsigned idle_at;
      txn_rsp_t rsp;
      target = make_line(61000 + 16 * round, 100 + round);
      lines.push_back(target);
      for (int i = 1; i < NumWays; i++) readers.push_back(make_line(61000 + 16 * round + i, 100 + round));
      set_latency(15, 20);
      share(lines);
      `TX.tbegin();
      `TX.read_set_of(readers);
      set_latency(60, 60);
      `T.st(addr_of(target) + 8 * rnd(8), 8'hff);
      for (int c = 0; c < 300 && !upgrade_sent_at.exists(target); c++) @(posedge clk_i);
      if (!holds(upgrade_sent_at.exists(target), $sformatf("the store to %h in S sent no Upgrade", target))) return;
      set_latency(15, 20);
      void'(`CORE.load(0, addr_of(make_line(61000 + 16 * round + NumWays, 100 + round)), SIZE_8));

      wait_own(target, 0);
      if (!holds(grant_at.exists(target), $sformatf("round %0d: the Upgrade of %h got no dataless grant", round,
                                                    target)))
        return;
      for (int c = 0; c < 200 && !unique_sent_at.exists(target); c++) @(posedge clk_i);
      if (!holds(unique_sent_at.exists(target), $sformatf("round %0d: no ReadUnique of %h after the grant", round,
                                                          target)))
        return;
      check(!ack_installed[target] && ack_keep[target],
            $sformatf("round %0d: the grant was acknowledged installed %0b keep-sharer %0b", round,
                      ack_installed[target], ack_keep[target]));
      check(unique_id[target] == upgrade_id[target], $sformatf("round %0d: ReadUnique id %0d, the Upgrade had %0d",
                                                               round, unique_id[target], upgrade_id[target]));
      check(unique_sent_at[target] - grant_at[target] <= OwnBound,
            $sformatf("round %0d: ReadUnique sent %0d cycles after the grant, bound %0d", round,
                      unique_sent_at[target] - grant_at[target], OwnBound));
      wait_own(target, 1);
      wait_idle(idle_at);
      check(idle_at - own_at[target] <= OwnBound,
            $sformatf("round %0d: the store side went idle %0d cycles after the ReadUnique data, bound %0d", round,
                      idle_at - own_at[target], OwnBound));
      `TX.tend(rsp);
      check(rsp.kind == TRSP_COMMIT, $sformatf("round %0d: the transaction answered %s %s", round, rsp.kind.name(),
                                               rsp.cause.name()));
      `T.wait_quiet();
      `T.sweep(lines);
      void'(`L2.submit(OP_PEER_READ, 1, target, '0, '0));
      `T.wait_quiet();
      check(!tn_ref_model::has_pending(target), $sformatf("the store to %h never reached the L2", target));
    end
    check(`L2.upgrades_lost - lost_before == 6, $sformatf("%0d of 6 dataless grants found the S copy gone",
                                                          `L2.upgrades_lost - lost_before));
  endtask

  // ===========================================================================
  // CASES OF THE STORE DRAIN REVIEW
  // ===========================================================================
  // A plain store to a write-set line inside a transaction. With a transactional
  // store behind it the transaction aborts with cause conflict and the plain
  // store is then written. With none it is written after the commit.
  task automatic test_plain_write_set();
    pf_off();
    for (int round = 0; round < 8; round++) begin
      line_addr_t lines[$];
      txn_rsp_t rsp;
      int unsigned mark;
      bit behind;
      behind = round % 2 == 0;
      lines.push_back(make_line(62000 + round, 2 * round));
      lines.push_back(make_line(62000 + round, 2 * round + 1));
      own(lines);
      `TX.tbegin();
      mark = `TX.last_begin();
      `T.st(addr_of(lines[0]) + 8 * rnd(4), 8'hff, 1);
      `T.st(addr_of(lines[0]) + 8 * rnd(4), 8'hff);
      if (behind) begin
        `T.st(addr_of(lines[1]) + 8 * rnd(8), 8'hff, 1);
        `TX.expect_abort(CAUSE_CONFLICT);
        if (!holds(`TX.aborted_since(mark), $sformatf("round %0d: no abort", round))) return;
      end else begin
        `TX.tend(rsp);
        if (!holds(rsp.kind == TRSP_COMMIT, $sformatf("round %0d: the transaction answered %s %s", round,
                                                      rsp.kind.name(), rsp.cause.name())))
          return;
      end
      `T.wait_quiet();
      `T.sweep(lines);
      foreach (lines[i]) void'(`L2.submit(OP_PEER_READ, 1 + i, lines[i], '0, '0));
      `T.wait_quiet();
      foreach (lines[i])
        check(!tn_ref_model::has_pending(lines[i]), $sformatf("round %0d: a store to %h never reached the L2", round,
                                                             lines[i]));
    end
  endtask

  // Stores to row 0 and then row 1 of one line, a cycle apart, with the line
  // absent and then in S. The second entry takes the first one's ownership
  // state, and both must leave within OwnBound of the answer.
  task automatic test_row_cross_probe();
    pf_off();
    quiet_link();
    set_latency(20, 20);
    for (int round = 0; round < 8; round++) begin
      line_addr_t lines[$];
      longint unsigned idle_at;
      bit shared;
      shared = round % 2 == 1;
      lines.push_back(make_line(63000 + round, 40 + round));
      if (shared) share(lines);
      `T.st(addr_of(lines[0]) + 8 * rnd(4), 8'hff);
      `T.st(addr_of(lines[0]) + 32 + 8 * rnd(4), 8'hff);
      wait_own(lines[0], !shared);
      wait_idle(idle_at);
      check(idle_at - own_at[lines[0]] <= OwnBound,
            $sformatf("round %0d (%s): the store side went idle %0d cycles after the ownership answer, bound %0d", round,
                      shared ? "S" : "absent", idle_at - own_at[lines[0]], OwnBound));
      `T.sweep(lines);
      void'(`L2.submit(OP_PEER_READ, 1, lines[0], '0, '0));
      `T.wait_quiet();
      check(!tn_ref_model::has_pending(lines[0]), $sformatf("the stores to %h never reached the L2", lines[0]));
    end
  endtask

  // Entries on X, Y and X. The first takes a ReadUnique for X, and the third
  // enters around the end of that answer. The answer's second beat is held and
  // released at a swept offset from the third store.
  task automatic test_probe_filling();
    pf_off();
    quiet_link();
    set_latency(20, 20);
    for (int round = 0; round < 12; round++) begin
      line_addr_t target;
      line_addr_t other[$];
      line_addr_t lines[$];
      longint unsigned idle_at;
      int offset, base;
      offset = round - 4;
      target = make_line(64000 + round, 50 + round);
      other.push_back(make_line(64100 + round, 70 + round));
      own(other);
      lines = {target, other[0]};
      `L2.hold_second_beats = 1;
      `T.st(addr_of(target) + 8 * rnd(8), 8'hff);
      `T.st(addr_of(other[0]) + 8 * rnd(8), 8'hff);
      for (int c = 0; c < 500 && !first_beat_at.exists(target); c++) @(posedge clk_i);
      check(first_beat_at.exists(target), $sformatf("round %0d: no data for the ReadUnique of %h", round, target));
      base = taken();
      if (offset >= 0) begin
        `T.st(addr_of(target) + 8 * rnd(8), 8'hff);
        wait_taken(base + 1);
        `T.cycles(offset);
        `L2.hold_second_beats = 0;
      end else begin
        `L2.hold_second_beats = 0;
        `T.cycles(-offset);
        `T.st(addr_of(target) + 8 * rnd(8), 8'hff);
      end
      wait_own(target, 1);
      wait_idle(idle_at);
      check(idle_at - own_at[target] <= OwnBound,
            $sformatf("round %0d: the store side went idle %0d cycles after the ReadUnique data, bound %0d", round,
                      idle_at - own_at[target], OwnBound));
      `T.sweep(lines);
      foreach (lines[i]) void'(`L2.submit(OP_PEER_READ, 1 + i, lines[i], '0, '0));
      `T.wait_quiet();
      foreach (lines[i])
        check(!tn_ref_model::has_pending(lines[i]), $sformatf("round %0d: a store to %h never reached the L2", round,
                                                             lines[i]));
    end
  endtask

  // A load miss to a set while stores stream into one row of that set, and then
  // into its two rows in turn. The install must not wait for the stream, so the
  // load returns within OwnBound of the fill's last beat.
  task automatic test_install_starve();
    pf_off();
    quiet_link();
    set_latency(20, 20);
    for (int kind = 0; kind < 2; kind++) begin
      line_addr_t lines[$];
      line_addr_t fill;
      logic [PaW-1:0] addrs[$];
      bit running;
      int tag;
      longint unsigned answered;
      lines.push_back(make_line(65000 + kind, 90 + kind));
      fill = make_line(65100 + kind, 90 + kind);
      own(lines);
      for (int i = 0; i < 512; i++) addrs.push_back(addr_of(lines[0]) + 32 * (kind * (i % 2)) + 8 * rnd(4));
      running = 1;
      answered = 0;
      tag = -1;
      fork
        begin
          stream(kind == 0 ? "store_install_starve_row" : "store_install_starve_set", addrs, 0);
          running = 0;
        end
        begin
          `T.cycles(64);
          tag = `CORE.load(1, addr_of(fill) + 8 * rnd(8), SIZE_8);
          while (running && !`CORE.result_ready(tag)) @(posedge clk_i);
          if (`CORE.result_ready(tag)) answered = cycle;
        end
      join
      if (!holds(answered != 0, $sformatf("kind %0d: the load of %h waited until the stream ended, its fill's last beat %s",
                                          kind, fill, last_beat_at.exists(fill) ?
                                          $sformatf("came %0d cycles before", cycle - last_beat_at[fill]) :
                                          "never came")))
        continue;
      check(`CORE.result_kind[tag] == LD_HIT, $sformatf("the load of %h answered %s", fill,
                                                       `CORE.result_kind[tag].name()));
      check(last_beat_at.exists(fill) && answered - last_beat_at[fill] <= OwnBound,
            $sformatf("kind %0d: the load returned %0d cycles after the last beat of its fill, bound %0d", kind,
                      answered - last_beat_at[fill], OwnBound));
      lines.push_back(fill);
      expose(lines, 65200 + 100 * kind);
    end
  endtask

  function automatic int unsigned writebacks_held();
    int unsigned n;
    n = 0;
    foreach (`L2.ops[i]) if (`L2.ops[i].kind == OP_WRITE_BACK && `L2.ops[i].state == ST_WAIT) n++;
    return n;
  endfunction

  // Seven dirty victims hold seven of the eight writeback entries, because the
  // L2 holds their WriteBacks. A transactional store to X in M then needs the
  // last entry for its WriteClean while a fill into a set of dirty lines needs
  // it for its victim, the fill starting at a swept offset from the store. The
  // transaction is aborted 40 cycles after the store, or at once so that the
  // drain is dropped. X must keep its data from before TBEGIN, and a later
  // transaction with a WriteClean must still commit.
  task automatic test_clean_token();
    int unsigned sent_rounds, dropped_rounds;
    pf_off();
    set_latency(15, 20);
    sent_rounds = 0;
    dropped_rounds = 0;
    for (int round = 0; round < 14; round++) begin
      line_addr_t sets[$];
      line_addr_t target[$];
      line_addr_t later[$];
      line_addr_t all[$];
      int offset, mark;
      txn_rsp_t rsp;
      offset = round / 2 - 3;
      for (int k = 0; k < 8; k++)
        for (int i = 0; i < NumWays; i++) sets.push_back(make_line(66000 + 16 * round + i, 9 * round + k));
      target.push_back(make_line(66000 + 16 * round, 9 * round + 8));
      later.push_back(make_line(66001 + 16 * round, 9 * round + 8));
      all = {sets, target, later};
      own(all);

      `L2.hold_writes = 1;
      for (int k = 0; k < 7; k++)
        void'(`CORE.load(k % 2, addr_of(make_line(66010 + 16 * round, 9 * round + k)), SIZE_8));
      for (int c = 0; c < 2000 && writebacks_held() < 7; c++) @(posedge clk_i);
      if (!holds(writebacks_held() == 7, $sformatf("round %0d: %0d WriteBacks held, expected 7", round,
                                                   writebacks_held()))) begin
        `L2.hold_writes = 0;
        return;
      end

      `TX.tbegin();
      mark = `TX.last_begin();
      if (offset < 0) begin
        void'(`CORE.load(0, addr_of(make_line(66010 + 16 * round, 9 * round + 7)), SIZE_8));
        `T.cycles(-offset);
      end
      `T.st(addr_of(target[0]) + 8 * rnd(8), 8'hff, 1);
      if (offset >= 0) begin
        `T.cycles(offset);
        void'(`CORE.load(0, addr_of(make_line(66010 + 16 * round, 9 * round + 7)), SIZE_8));
      end
      if (round % 2 == 0) `T.cycles(40);
      `TX.cmd(TCMD_ABORT, rsp);
      check(rsp.kind == TRSP_ABORT, $sformatf("round %0d: TABORT answered %s", round, rsp.kind.name()));
      `L2.hold_writes = 0;
      `T.wait_quiet();
      if (writecleans.exists(target[0])) sent_rounds++;
      else dropped_rounds++;
      `T.sweep(target);

      `TX.tbegin();
      `T.st(addr_of(later[0]) + 8 * rnd(8), 8'hff, 1);
      `TX.tend(rsp);
      check(rsp.kind == TRSP_COMMIT, $sformatf("round %0d: the transaction after the abort answered %s %s", round,
                                               rsp.kind.name(), rsp.cause.name()));
      `T.wait_quiet();
      `T.sweep({target, later});
      void'(`L2.submit(OP_PEER_READ, 1, target[0], '0, '0));
      void'(`L2.submit(OP_PEER_READ, 2, later[0], '0, '0));
      `T.wait_quiet();
      check(!tn_ref_model::has_pending(target[0]) && !tn_ref_model::has_pending(later[0]),
            $sformatf("round %0d: a store never reached the L2", round));
    end
    note($sformatf("the WriteClean of X left in %0d rounds and was dropped in %0d", sent_rounds, dropped_rounds));
    check(sent_rounds != 0 && dropped_rounds != 0, "the abort did not fall both before and after the WriteClean");
  endtask

  // ===========================================================================
  // TRANSACTIONAL DRAIN RATES
  // ===========================================================================
  longint unsigned clean_req_at[$];   // every WriteClean REQ
  longint unsigned clean_data_at[$];  // second WDAT beat of every WriteClean
  bit              wb_clean[WbDepth];  // the writeback id carries a WriteClean
  int unsigned     wb_beats[WbDepth];

  always @(posedge clk_i) begin
    if (tn_tb_top.req_valid && int'(tn_tb_top.req.id) >= WbIdBase) begin
      int unsigned entry;
      entry = int'(tn_tb_top.req.id) - WbIdBase;
      wb_clean[entry] = tn_tb_top.req.op == REQ_WRITE_CLEAN;
      wb_beats[entry] = 0;
      if (tn_tb_top.req.op == REQ_WRITE_CLEAN) clean_req_at.push_back(cycle);
    end
    if (tn_tb_top.wdat_valid && !tn_tb_top.wdat.snoop && int'(tn_tb_top.wdat.id) >= WbIdBase &&
        int'(tn_tb_top.wdat.id) < WbIdBase + WbDepth) begin
      int unsigned entry;
      entry = int'(tn_tb_top.wdat.id) - WbIdBase;
      wb_beats[entry]++;
      if (wb_clean[entry] && wb_beats[entry] == 2) clean_data_at.push_back(cycle);
    end
  end

  // Loads, peer reads and L2 evictions hand every line to the L2, which must then
  // hold every store
  task automatic settle_lines(line_addr_t lines[$], string name);
    `T.wait_quiet();
    `T.sweep(lines);
    foreach (lines[i])
      case (i % 2)
        0: void'(`L2.submit(OP_PEER_READ, 1 + i % 3, lines[i], '0, '0));
        default: void'(`L2.submit(OP_EVICT, 0, lines[i], '0, '0));
      endcase
    `T.wait_quiet();
    foreach (lines[i])
      check(!tn_ref_model::has_pending(lines[i]), $sformatf("%s: a store to %h never reached the L2", name,
                                                           lines[i]));
  endtask

  // Transactional stores, each to another row of another set, into 256 lines
  // that the transaction has already written. No drain needs a clean copy, so
  // they must keep up with the port, one store per cycle.
  task automatic test_bw_txn_written();
    line_addr_t lines[$];
    logic [PaW-1:0] addrs[$];
    longint unsigned idle_at;
    int unsigned base;
    txn_rsp_t rsp;
    pf_off();
    for (int i = 0; i < 2 * NumSets; i++) lines.push_back(make_line(67000 + i / NumSets, i % NumSets));
    `L2.grant_shared_pct = 0;
    `T.sweep(lines);
    `T.wait_quiet();
    foreach (lines[i])
      check(`L2.dut_of(lines[i]) == MESI_E, $sformatf("line %h is %s after a read with no sharer", lines[i],
                                                     mesi_name(`L2.dut_of(lines[i]))));
    `TX.tbegin();
    base = taken();
    foreach (lines[i]) `T.st(addr_of(lines[i]) + 8 * rnd(8), 8'hff, 1);
    wait_taken(base + lines.size());
    wait_idle(idle_at);
    check(!`TX.aborted_since(`TX.last_begin()), "the transaction aborted while its first stores drained");
    for (int i = 0; i < StreamStores; i++) addrs.push_back(addr_of(lines[i % lines.size()]) + 8 * rnd(8));
    stream("store_bw_txn_written", addrs, 1, 1);
    `TX.tend(rsp);
    check(rsp.kind == TRSP_COMMIT, $sformatf("the transaction answered %s %s", rsp.kind.name(), rsp.cause.name()));
    expose(lines, 67100);
  endtask

  // Eight first transactional stores, offered back to back, to lines held in M
  // in eight sets of eight banks, with every writeback entry free. Every drain
  // is a clean-before-write. A round is timed from the first store taken to the
  // second WDAT beat of its eighth WriteClean.
  // The drain rate notes give one clean-before-write per two cycles, which is
  // also what WDAT carries at two beats a WriteClean, so the eight take 16
  // cycles. The eighth WriteClean request and its last beat must therefore come
  // at most 14 cycles after the first one's. The wait for the first WriteClean
  // is pipeline latency, which the notes do not give, so it is printed only.
  task automatic test_txn_clean_burst();
    localparam int unsigned Rounds = 8;
    localparam int unsigned BurstCycles = 16;
    localparam int unsigned BurstGap = BurstCycles - 2;
    longint unsigned worst_req, worst_data, worst_gap;
    pf_off();
    quiet_link();
    set_latency(40, 40);
    worst_req = 0;
    worst_data = 0;
    worst_gap = 0;
    for (int round = 0; round < Rounds; round++) begin
      line_addr_t lines[$];
      int unsigned base, reqs, datas;
      longint unsigned start, span_req, span_data, gap_req, gap_data;
      txn_rsp_t rsp;
      for (int k = 0; k < 8; k++) lines.push_back(make_line(67200 + round, 16 * round + 2 * k));
      own(lines);
      reqs = clean_req_at.size();
      datas = clean_data_at.size();
      `TX.tbegin();
      base = taken();
      foreach (lines[i]) `T.st(addr_of(lines[i]) + 8 * rnd(8), 8'hff, 1);
      start = cycle;
      while (clean_data_at.size() < datas + 8 && cycle - start < 2000) @(posedge clk_i);
      if (!holds(clean_data_at.size() == datas + 8 && clean_req_at.size() == reqs + 8,
                 $sformatf("round %0d: %0d WriteClean requests and %0d with both beats for 8 first stores to M lines",
                           round, clean_req_at.size() - reqs, clean_data_at.size() - datas)))
        return;
      span_req = clean_req_at[reqs+7] - taken_at[base] + 1;
      span_data = clean_data_at[datas+7] - taken_at[base] + 1;
      note($sformatf("round %0d: eighth WriteClean sent %0d cycles and its data done %0d cycles from the first store",
                     round, span_req, span_data));
      if (span_req > worst_req) worst_req = span_req;
      if (span_data > worst_data) worst_data = span_data;
      gap_req = clean_req_at[reqs+7] - clean_req_at[reqs];
      gap_data = clean_data_at[datas+7] - clean_data_at[datas];
      if (gap_req > worst_gap) worst_gap = gap_req;
      if (gap_data > worst_gap) worst_gap = gap_data;
      check(gap_req <= BurstGap && gap_data <= BurstGap,
            $sformatf("round %0d: the eighth WriteClean left %0d cycles and its data %0d cycles after the first's, bound %0d",
                      round, gap_req, gap_data, BurstGap));
      `TX.tend(rsp);
      check(rsp.kind == TRSP_COMMIT, $sformatf("round %0d: the transaction answered %s %s", round, rsp.kind.name(),
                                               rsp.cause.name()));
      settle_lines(lines, $sformatf("round %0d", round));
    end
    note($sformatf("worst of %0d rounds: eighth WriteClean sent after %0d cycles, its data done after %0d", Rounds,
                   worst_req, worst_data));
    note($sformatf("worst of %0d rounds: eighth WriteClean %0d cycles after the first, bound %0d", Rounds, worst_gap,
                   BurstGap));
    `T.figure("store_txn_clean_burst_cycles", real'(worst_gap + 2), real'(BurstCycles));
  endtask

  // The first transactional store to each of 512 lines held in M, four in each
  // set, with every L2 answer after 40 cycles and no credit stalls. Every drain
  // is a clean-before-write, and each writeback entry stays taken until its
  // write acknowledgement.
  task automatic test_bw_txn_clean_long();
    line_addr_t lines[$];
    logic [PaW-1:0] addrs[$];
    txn_rsp_t rsp;
    int unsigned cleans;
    pf_off();
    quiet_link();
    set_latency(40, 40);
    for (int i = 0; i < 4 * NumSets; i++) lines.push_back(make_line(67300 + i / NumSets, i % NumSets));
    own(lines);
    foreach (lines[i]) addrs.push_back(addr_of(lines[i]) + 8 * rnd(8));
    cleans = `L2.writecleans_seen;
    `TX.tbegin();
    stream("store_bw_txn_clean_long", addrs, 9, 1);
    `TX.tend(rsp);
    check(rsp.kind == TRSP_COMMIT, $sformatf("the transaction answered %s %s", rsp.kind.name(), rsp.cause.name()));
    `T.wait_quiet();
    check(`L2.writecleans_seen - cleans == lines.size(), $sformatf("%0d WriteCleans for %0d first stores to M lines",
                                                                  `L2.writecleans_seen - cleans, lines.size()));
    expose(lines, 67400);
  endtask

  // ===========================================================================
  // SECOND CLEAN-BEFORE-WRITE WHILE THE FIRST IS UNACKNOWLEDGED
  // ===========================================================================
  int unsigned     cleans_open[line_addr_t];  // WriteCleans sent and not yet acknowledged
  longint unsigned clean_ack_at[line_addr_t];
  longint unsigned clean_sent_at[line_addr_t];
  int unsigned     clean_overlaps;
  int unsigned     requests_behind_write;

  always @(posedge clk_i) begin
    if (tn_tb_top.req_valid) begin
      line_addr_t line;
      line = line_of(tn_tb_top.req.addr);
      if (cleans_open.exists(line) && cleans_open[line] != 0 &&
          tn_tb_top.req.op inside {REQ_WRITE_CLEAN, REQ_WRITE_BACK, REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_UPGRADE}) begin
        requests_behind_write++;
        if (tn_tb_top.req.op == REQ_WRITE_CLEAN) clean_overlaps++;
      end
      if (tn_tb_top.req.op == REQ_WRITE_CLEAN) begin
        cleans_open[line] = cleans_open.exists(line) ? cleans_open[line] + 1 : 1;
        clean_sent_at[line] = cycle;
      end
    end
    if (tn_tb_top.rsp_valid && tn_tb_top.rsp.op == RSP_WRITE_ACK && id_known[tn_tb_top.rsp.id] &&
        id_op[tn_tb_top.rsp.id] == REQ_WRITE_CLEAN) begin
      line_addr_t line;
      line = id_line[tn_tb_top.rsp.id];
      if (cleans_open.exists(line) && cleans_open[line] != 0) cleans_open[line]--;
      clean_ack_at[line] = cycle;
    end
  end

  // T1's first store to X in M sends a WriteClean whose acknowledgement the L2
  // holds, T1 commits, and T2 stores to X. No second WriteClean of X may leave
  // before the acknowledgement. In odd rounds a peer reads X during the wait,
  // and every other pair of rounds ends T2 with TABORT, after which X must
  // still hold T1's data.
  task automatic test_clean_second();
    pf_off();
    set_latency(15, 20);
    for (int round = 0; round < 8; round++) begin
      line_addr_t line;
      txn_rsp_t rsp;
      int unsigned mark;
      int unsigned cleans;
      int unsigned overlaps;
      int unsigned behind;
      longint unsigned released_at;
      longint unsigned idle_at;
      bit snooped;
      bit abort_second;
      string what;
      what = $sformatf("round %0d", round);
      snooped = round % 2 == 1;
      abort_second = round % 4 >= 2;
      line = make_line(68000 + round, 12 + 5 * round);
      own({line});
      cleans = writecleans.exists(line) ? writecleans[line] : 0;
      overlaps = clean_overlaps;
      behind = requests_behind_write;

      // T1 and its WriteClean, held
      `L2.hold_writes = 1;
      `TX.tbegin();
      `T.st(addr_of(line) + 8 * rnd(8), 8'hff, 1);
      for (int c = 0; c < 500 && !(writecleans.exists(line) && writecleans[line] == cleans + 1); c++)
        @(posedge clk_i);
      if (!holds(writecleans.exists(line) && writecleans[line] == cleans + 1,
                 $sformatf("%s: no WriteClean for T1's first store to X in M", what))) begin
        `L2.hold_writes = 0;
        return;
      end
      `TX.tend(rsp);
      check(rsp.kind == TRSP_COMMIT, $sformatf("%s: T1 answered %s %s with its WriteClean held", what,
                                               rsp.kind.name(), rsp.cause.name()));

      // T2 stores to X and must wait for the acknowledgement
      `TX.tbegin();
      mark = `TX.last_begin();
      `T.st(addr_of(line) + 8 * rnd(8), rnd(2) == 0 ? 8'hff : 8'h0f, 1);
      `T.cycles(60);
      if (snooped) begin
        int unsigned tag;
        int unsigned data_before;
        data_before = `L2.snoop_data;
        tag = `L2.submit(OP_PEER_READ, 1 + round % 3, line, '0, '0);
        wait_op(tag, 500);
        check(`L2.snoop_data == data_before + 1, $sformatf("%s: the snoop of X during the wait carried no data", what));
        `T.cycles(20);
      end
      check(writecleans[line] == cleans + 1, $sformatf("%s: %0d WriteCleans of X while the first was unacknowledged",
                                                       what, writecleans[line] - cleans));
      check(!tn_tb_top.st_idle, $sformatf("%s: T2's store was written while the WriteClean of X was held", what));
      check(!`TX.aborted_since(mark), $sformatf("%s: T2 aborted while it waited", what));

      // The acknowledgement lets T2's store go on
      released_at = cycle;
      `L2.hold_writes = 0;
      wait_idle(idle_at, 1000);
      check(clean_ack_at.exists(line) && clean_ack_at[line] >= released_at,
            $sformatf("%s: no acknowledgement of the first WriteClean", what));
      // The WriteClean request queues behind the drain's answer, so it may follow st_idle_o
      for (int c = 0; c < 100 && !snooped && writecleans[line] < cleans + 2; c++) @(posedge clk_i);
      if (!snooped)
        check(writecleans[line] == cleans + 2 && clean_sent_at[line] > clean_ack_at[line],
              $sformatf("%s: %0d WriteCleans of X, the last sent in cycle %0d, the acknowledgement in %0d", what,
                        writecleans[line] - cleans, clean_sent_at[line], clean_ack_at[line]));
      if (abort_second) begin
        `TX.cmd(TCMD_ABORT, rsp);
        check(rsp.kind == TRSP_ABORT, $sformatf("%s: TABORT of T2 answered %s", what, rsp.kind.name()));
      end else begin
        `TX.tend(rsp);
        check(rsp.kind == TRSP_COMMIT, $sformatf("%s: T2 answered %s %s", what, rsp.kind.name(), rsp.cause.name()));
      end
      check(clean_overlaps == overlaps, $sformatf("%s: a WriteClean of X left while another was unacknowledged",
                                                  what));
      check(requests_behind_write == behind,
            $sformatf("%s: %0d requests for X left while its WriteClean was unacknowledged", what,
                      requests_behind_write - behind));
      settle_lines({line}, what);
      `T.sweep({line});
    end
  endtask

  // ===========================================================================
  // INSTALLS BEHIND A STORE STREAM
  // ===========================================================================
  // Stores stream into the four rows of two owned lines of one set while load
  // misses to other lines of that set fill, one or two at a time. In the first
  // kind six fills take the free ways. In the second, a transaction has read
  // the two stream lines, so that twelve fills evict one another and never a
  // stream line. The cycles from a fill's last beat to its load's answer are
  // first measured in idle sets (alone). Under the stream an install may wait
  // on the S pipe for SWait more cycles, and an install behind another of its
  // set enters M0 at most MWait + SWait cycles after that one. So the k-th answer
  // must come by max(last(k) + alone, previous answer + MWait) + SWait, and the
  // stream must be taking stores around every last beat.
  task automatic test_install_stream();
    localparam int unsigned SWait = 7;  // S-pipe wait of an install without snoops of its set
    localparam int unsigned MWait = 7;  // M0 to M0 of two installs of one set
    longint unsigned worst_wait, alone;
    pf_off();
    quiet_link();
    set_latency(20, 20);
    worst_wait = 0;

    // The same misses into idle sets, for comparison
    alone = 0;
    for (int i = 0; i < 4; i++) begin
      line_addr_t single;
      ld_kind_e kind;
      logic [63:0] data;
      single = make_line(67700 + i, 79 + i);
      `T.load_wait(i % 2, addr_of(single) + 8 * rnd(8), SIZE_8, kind, data);
      if (!holds(kind == LD_HIT && last_beat_at.exists(single), $sformatf("the load of %h into an idle set answered %s",
                                                                          single, kind.name())))
        return;
      if (cycle - last_beat_at[single] > alone) alone = cycle - last_beat_at[single];
    end
    `T.wait_quiet();

    for (int kind = 0; kind < 2; kind++) begin
      int unsigned fill_count, set;
      line_addr_t stream_lines[$];
      line_addr_t fills[$];
      logic [PaW-1:0] addrs[$];
      int tags[$];
      longint unsigned answered[$];
      longint unsigned last[$];
      int order[$];
      longint unsigned previous;
      txn_rsp_t rsp;
      fill_count = kind == 0 ? 6 : 12;
      set = 77 + kind;
      for (int i = 0; i < 2; i++) stream_lines.push_back(make_line(67500 + 100 * kind + i, set));
      for (int k = 0; k < fill_count; k++) fills.push_back(make_line(67510 + 100 * kind + k, set));
      own(stream_lines);
      if (kind == 1) begin
        `TX.tbegin();
        `TX.read_set_of(stream_lines);
      end
      for (int i = 0; i < 768; i++)
        addrs.push_back(addr_of(stream_lines[(i / 2) % 2]) + 32 * (i % 2) + 8 * rnd(4));
      for (int k = 0; k < fill_count; k++) begin
        tags.push_back(-1);
        answered.push_back(0);
        last.push_back(0);
      end

      fork
        stream($sformatf("store_install_stream_%0d", kind), addrs, 0);
        begin
          int k;
          `T.cycles(64);
          k = 0;
          while (k < fill_count) begin
            int group;
            longint unsigned start;
            bit waiting;
            group = (k % 3 == 2 && k + 1 < fill_count) ? 2 : 1;
            for (int g = 0; g < group; g++)
              tags[k+g] = `CORE.load((k + g) % 2, addr_of(fills[k+g]) + 8 * rnd(8), SIZE_8);
            start = cycle;
            waiting = 1;
            while (waiting && cycle - start < 3000) begin
              @(posedge clk_i);
              waiting = 0;
              for (int g = 0; g < group; g++)
                if (tags[k+g] >= 0 && answered[k+g] == 0) begin
                  if (`CORE.result_ready(tags[k+g])) answered[k+g] = cycle;
                  else waiting = 1;
                end
            end
            k += group;
            `T.cycles(rnd_range(4, 20));
          end
        end
      join

      // Every miss returned HIT
      for (int k = 0; k < fill_count; k++) begin
        if (!holds(tags[k] >= 0 && answered[k] != 0, $sformatf("kind %0d: the load of fill line %h never returned",
                                                               kind, fills[k])))
          return;
        check(`CORE.result_kind[tags[k]] == LD_HIT, $sformatf("kind %0d: the load of %h answered %s", kind, fills[k],
                                                             `CORE.result_kind[tags[k]].name()));
        if (!holds(last_beat_at.exists(fills[k]), $sformatf("kind %0d: no fill data seen for line %h", kind,
                                                            fills[k])))
          return;
        last[k] = last_beat_at[fills[k]];
      end

      // In order of answer, each within its bound, with the stream running around its last beat
      for (int k = 0; k < fill_count; k++) begin
        int at;
        at = 0;
        while (at < order.size() && answered[order[at]] <= answered[k]) at++;
        order.insert(at, k);
      end
      previous = 0;
      foreach (order[i]) begin
        int k;
        int unsigned earlier, later;
        longint unsigned free_at;
        k = order[i];
        free_at = last[k] + alone;
        if (previous != 0 && previous + MWait > free_at) free_at = previous + MWait;
        if (answered[k] > free_at && answered[k] - free_at > worst_wait) worst_wait = answered[k] - free_at;
        note($sformatf("kind %0d: fill %h last beat at %0d, answered %0d cycles later, bound %0d", kind, fills[k],
                       last[k], answered[k] - last[k], free_at + SWait - last[k]));
        check(answered[k] <= free_at + SWait,
              $sformatf("kind %0d: the load of %h returned %0d cycles after its fill's last beat, bound %0d", kind,
                        fills[k], answered[k] - last[k], free_at + SWait - last[k]));
        previous = answered[k];
        earlier = 0;
        later = 0;
        foreach (taken_at[j]) begin
          if (taken_at[j] + 32 >= last[k] && taken_at[j] < last[k]) earlier++;
          if (taken_at[j] >= last[k] && taken_at[j] <= last[k] + 32) later++;
        end
        check(earlier != 0 && later != 0,
              $sformatf("kind %0d: %0d stores taken in the 32 cycles before the last beat of fill %h and %0d after",
                        kind, earlier, fills[k], later));
      end
      if (kind == 1)
        check(!writebacks.exists(stream_lines[0]) && !writebacks.exists(stream_lines[1]),
              "a fill evicted a stream line of the read set");
      if (kind == 1) begin
        `TX.tend(rsp);
        check(rsp.kind == TRSP_COMMIT, $sformatf("the transaction answered %s %s", rsp.kind.name(), rsp.cause.name()));
      end
      settle_lines({stream_lines, fills}, $sformatf("kind %0d", kind));
    end
    note($sformatf("a fill into an idle set answers %0d cycles after its last beat, and the stream added at most %0d",
                   alone, worst_wait));
    `T.figure("install_stream_wait_cycles", real'(worst_wait), real'(SWait));
  endtask

endmodule
