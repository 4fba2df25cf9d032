`include "tn_tb_test.svh"

module tn_tb_install_tests
  import tn_pkg::*;
  import tn_tb_pkg::*;
(
  input logic clk_i
);

`define CORE tn_tb_top.u_core
`define L2 tn_tb_top.u_l2
`define T tn_tb_top.u_tests

  // Install priority bounds of the microarchitecture note, and what they give at the ports
  localparam int unsigned PassWait = 16;    // waits of the install candidate in one pass to M0
  localparam int unsigned RepairWait = 15;  // more for each tag repair in the pass
  localparam int unsigned HoldMax = 7;      // cycles in a row that a snoop is held
  localparam int unsigned RepairHold = 8;   // more for each tag repair in that time
  localparam int unsigned InstallM = 9;     // M1 to M6 of an install, with three stall cycles in M1
  localparam int unsigned LoopMax = 2;      // M1 and M2 of the pass that M2 sends back
  localparam int unsigned PeerLines = 24;

  `TN_TEST("install_snoop_stream", test_snoop_stream())
  `TN_TEST("install_snoop_retry", test_snoop_retry())

  // The snoop stream stops on this flag. It is kept here and not in a task, because Verilator
  // hands a forked process its own copy of the task's variables.
  bit stream_on;
  int unsigned stream_snoops;

  // ===========================================================================
  // PORT MONITOR
  // ===========================================================================
  bit              id_known[32];
  line_addr_t      id_line[32];
  int unsigned     id_beats[32];
  longint unsigned last_beat_at[line_addr_t];
  longint unsigned fill_ack_at[line_addr_t];
  longint unsigned snoop_in_at[$];
  longint unsigned snoop_rsp_at[$];
  longint unsigned fill_acks_at[$];
  longint unsigned write_ack_at[$];
  int unsigned     credit_idle;  // cycles of the stream in which the L2 held an SNP credit and no snoop

  always @(posedge clk_i) begin
    if (tn_tb_top.req_valid) begin
      id_known[tn_tb_top.req.id] = 1;
      id_line[tn_tb_top.req.id] = line_of(tn_tb_top.req.addr);
      id_beats[tn_tb_top.req.id] = 0;
    end
    if (tn_tb_top.rdat_valid && id_known[tn_tb_top.rdat.id]) begin
      id_beats[tn_tb_top.rdat.id]++;
      if (id_beats[tn_tb_top.rdat.id] == 2) last_beat_at[id_line[tn_tb_top.rdat.id]] = cycle;
    end
    if (tn_tb_top.srsp_valid) begin
      if (tn_tb_top.srsp.op == SRSP_FILL_ACK) begin
        fill_ack_at[tn_tb_top.srsp.line] = cycle;
        fill_acks_at.push_back(cycle);
      end else begin
        snoop_rsp_at.push_back(cycle);
      end
    end
    if (tn_tb_top.snp_valid) snoop_in_at.push_back(cycle);
    if (tn_tb_top.rsp_valid && tn_tb_top.rsp.op == RSP_WRITE_ACK) write_ack_at.push_back(cycle);
  end

  // The L2 model's queue is read between edges, where the model does not change it
  always @(negedge clk_i) begin
    if (stream_on && `L2.cr_snp != 0 && `L2.snp_queue.size() == 0) credit_idle++;
  end

  // ===========================================================================
  // HELPERS
  // ===========================================================================
  function automatic bit holds(bit ok, string reason);
    check(ok, reason);
    return ok;
  endfunction

  task automatic quiet_link();
    `T.reg_write(12'h004, 32'h0008_0420);
    `L2.credit_stall_pct = 0;
    `L2.req_stall_pct = 0;
    `L2.send_stall_pct = 0;
    `L2.latency_min = 20;
    `L2.latency_max = 20;
  endtask

  // Largest time from a fill's last beat to its load's answer, in idle sets
  task automatic measure_alone(input int unsigned base, output longint unsigned alone);
    alone = 0;
    for (int i = 0; i < 4; i++) begin
      line_addr_t single;
      ld_kind_e kind;
      logic [63:0] data;
      single = make_line(base + i, 30 + i);
      `T.load_wait(i % 2, addr_of(single) + 8 * rnd(8), SIZE_8, kind, data);
      if (!holds(kind == LD_HIT && last_beat_at.exists(single), $sformatf("the load of %h into an idle set answered %s",
                                                                          single, kind.name())))
        return;
      if (cycle - last_beat_at[single] > alone) alone = cycle - last_beat_at[single];
    end
    `T.wait_quiet();
  endtask

  // The L2 model snoops the lines in turn as fast as this L1 returns SNP credits. Each peer
  // write starts at once on a line with no operation open, so the model's queue never runs dry.
  task automatic snoop_stream(line_addr_t lines[$]);
    int tags[$];
    int next;
    int unsigned open;
    foreach (lines[i]) tags.push_back(-1);
    next = 0;
    while (stream_on) begin
      open = 0;
      foreach (tags[i]) if (tags[i] >= 0 && !`L2.op_done(tags[i])) open++;
      for (int tries = 0; tries < lines.size() && open < 12; tries++) begin
        if (tags[next] < 0 || `L2.op_done(tags[next])) begin
          if (chance(75)) tags[next] = `L2.submit(OP_PEER_WRITE, 1 + next % 3, lines[next], '1, rand_line());
          else tags[next] = `L2.submit(OP_PEER_READ, 1 + next % 3, lines[next], '0, '0);
          stream_snoops++;
          open++;
        end
        next = (next + 1) % lines.size();
      end
      @(posedge clk_i);
    end
  endtask

  task automatic start_stream(line_addr_t lines[$]);
    `L2.snoop_unlisted = 1;
    `L2.peer_ready_min = 0;
    `L2.peer_ready_max = 0;
    stream_on = 1;
    fork
      snoop_stream(lines);
    join_none
    `T.cycles(64);
    credit_idle = 0;
  endtask

  task automatic stop_stream();
    stream_on = 0;
    `T.wait_quiet();
    `L2.snoop_unlisted = 0;
    `L2.peer_ready_min = 2;
    `L2.peer_ready_max = 8;
  endtask

  // Snoop responses keep coming while snoops are in this L1. A snoop of the set follows the one
  // before it into S0 within an install's hold and that install's M1 to M6, and the SRSP
  // channel also carries the fill acknowledgements in between. A round with tag repairs allows
  // their share of the hold as well.
  function automatic void check_snoop_flow(string name, longint unsigned from, longint unsigned to,
                                           int unsigned repairs = 0);
    int unsigned gap_max, answered, arrived;
    answered = 0;
    arrived = 0;
    gap_max = 0;
    foreach (snoop_in_at[i]) if (snoop_in_at[i] >= from && snoop_in_at[i] < to) arrived++;
    for (int i = 1; i < snoop_rsp_at.size(); i++) begin
      int unsigned waiting, acks, allowed;
      longint unsigned prev, now;
      prev = snoop_rsp_at[i-1];
      now = snoop_rsp_at[i];
      if (prev < from || now > to) continue;
      answered++;
      // snoops that had arrived and were not yet answered when the earlier response left
      waiting = 0;
      foreach (snoop_in_at[j]) if (snoop_in_at[j] < prev) waiting++;
      if (waiting <= i) continue;
      acks = 0;
      foreach (fill_acks_at[j]) if (fill_acks_at[j] > prev && fill_acks_at[j] <= now) acks++;
      allowed = HoldMax + RepairHold * repairs + InstallM + 1 + acks;
      if (now - prev > gap_max) gap_max = now - prev;
      check(now - prev <= allowed, $sformatf("%s: no snoop response for %0d cycles after cycle %0d, bound %0d", name,
                                             now - prev, prev, allowed));
    end
    check(arrived != 0 && answered != 0, $sformatf("%s: %0d snoops arrived and %0d answers in the stream", name,
                                                   arrived, answered));
    check(snoop_rsp_at.size() == snoop_in_at.size(), $sformatf("%s: %0d snoops reached this L1 and %0d answers left",
                                                               name, snoop_in_at.size(), snoop_rsp_at.size()));
    note($sformatf("%s: %0d snoops in the window, longest wait between answers %0d cycles", name, arrived, gap_max));
  endfunction

  // Answers in order, each within its bound: the later of its fill's last beat plus the idle
  // time, the answer before it plus one, and when given, the first write acknowledgement after
  // the writeback buffer was released plus the idle time of that case, and then a pass.
  function automatic int unsigned check_answers(string name, line_addr_t fills[$], longint unsigned answered[$],
                                                longint unsigned alone, longint unsigned room_at,
                                                longint unsigned extra);
    int order[$];
    longint unsigned previous;
    int unsigned worst;
    for (int k = 0; k < fills.size(); k++) begin
      int at;
      at = 0;
      while (at < order.size() && answered[order[at]] <= answered[k]) at++;
      order.insert(at, k);
    end
    previous = 0;
    worst = 0;
    foreach (order[i]) begin
      int k;
      longint unsigned free_at, last;
      k = order[i];
      if (!holds(last_beat_at.exists(fills[k]), $sformatf("%s: no fill data seen for line %h", name, fills[k])))
        continue;
      last = last_beat_at[fills[k]];
      free_at = last + alone;
      if (room_at > free_at) free_at = room_at;
      if (previous != 0 && previous + 1 > free_at) free_at = previous + 1;
      if (answered[k] > free_at && answered[k] - free_at > worst) worst = answered[k] - free_at;
      note($sformatf("%s: fill %h last beat at %0d, answered %0d cycles later, bound %0d", name, fills[k], last,
                     answered[k] - last, free_at + PassWait + extra - last));
      check(answered[k] <= free_at + PassWait + extra,
            $sformatf("%s: the load of %h returned %0d cycles after its fill's last beat, bound %0d", name, fills[k],
                      answered[k] - last, free_at + PassWait + extra - last));
      previous = answered[k];
    end
    return worst;
  endfunction

  // Loads to the fills, two to each line on both ports, one line at a time, one or two in turn
  // (grouped 1), or all at once (grouped 2). Returns the cycle in which the first load of each
  // line answered.
  task automatic fill_loads(input string name, input line_addr_t fills[$], input int unsigned grouped,
                            output longint unsigned answered[$]);
    int k;
    answered.delete();
    foreach (fills[i]) answered.push_back(0);
    k = 0;
    while (k < fills.size()) begin
      int group;
      int tags[$];
      longint unsigned start;
      bit waiting;
      case (grouped)
        0: group = 1;
        1: group = (k % 3 == 2 && k + 1 < fills.size()) ? 2 : 1;
        default: group = fills.size();
      endcase
      for (int g = 0; g < group; g++)
        for (int p = 0; p < 2; p++) tags.push_back(`CORE.load(p, addr_of(fills[k+g]) + 8 * (4 * p + rnd(4)), SIZE_8));
      start = cycle;
      waiting = 1;
      while (waiting && cycle - start < 3000) begin
        @(posedge clk_i);
        waiting = 0;
        foreach (tags[t]) begin
          int line_index;
          line_index = k + t / 2;
          if (tags[t] < 0) continue;
          if (!`CORE.result_ready(tags[t])) begin
            waiting = 1;
          end else if (answered[line_index] == 0) begin
            answered[line_index] = cycle;
          end
        end
      end
      foreach (tags[t]) begin
        if (!holds(tags[t] >= 0 && `CORE.result_ready(tags[t]),
                   $sformatf("%s: a load of fill line %h was not taken or never returned", name, fills[k+t/2])))
          continue;
        check(`CORE.result_kind[tags[t]] == LD_HIT, $sformatf("%s: a load of %h answered %s", name, fills[k+t/2],
                                                             `CORE.result_kind[tags[t]].name()));
      end
      k += group;
      `T.cycles(rnd_range(4, 20));
    end
  endtask

  // The stream ran around every fill's last beat
  function automatic void check_stream_around(string name, line_addr_t fills[$]);
    foreach (fills[k]) begin
      int unsigned earlier, later;
      if (!last_beat_at.exists(fills[k])) continue;
      earlier = 0;
      later = 0;
      foreach (snoop_in_at[j]) begin
        if (snoop_in_at[j] + 32 >= last_beat_at[fills[k]] && snoop_in_at[j] < last_beat_at[fills[k]]) earlier++;
        if (snoop_in_at[j] >= last_beat_at[fills[k]] && snoop_in_at[j] <= last_beat_at[fills[k]] + 32) later++;
      end
      check(earlier != 0 && later != 0,
            $sformatf("%s: %0d snoops arrived in the 32 cycles before the last beat of fill %h and %0d after", name,
                      earlier, fills[k], later));
    end
  endfunction

  // ===========================================================================
  // INSTALLS UNDER A SNOOP STREAM
  // ===========================================================================
  // The L2 model snoops other lines of one set as fast as SNP credits allow while twelve fills
  // arrive into that set, each with two loads waiting. Eight fills take the free ways and four
  // evict clean lines. Every install must enter M0 within a pass of the rule (PassWait) once
  // its fill has arrived (the idle time, measured first) and the install before it has entered
  // M0, and the snoops must keep being answered.
  task automatic test_snoop_stream();
    longint unsigned alone, from;
    line_addr_t peers[$];
    line_addr_t fills[$];
    longint unsigned answered[$];
    int unsigned worst, set;
    quiet_link();
    measure_alone(69700, alone);
    set = 101;
    for (int i = 0; i < PeerLines; i++) peers.push_back(make_line(69000 + i, set));
    for (int k = 0; k < 12; k++) fills.push_back(make_line(69100 + k, set));

    from = cycle;
    start_stream(peers);
    fill_loads("snoop stream", fills, 1, answered);
    check_stream_around("snoop stream", fills);
    check(credit_idle == 0, $sformatf("the L2 model held an SNP credit with no snoop for %0d cycles", credit_idle));
    stop_stream();
    check_snoop_flow("snoop stream", from, cycle);

    worst = check_answers("snoop stream", fills, answered, alone, 0, 0);
    note($sformatf("snoop stream: %0d snoops, a fill into an idle set answers %0d cycles after its last beat, and the stream added at most %0d",
                   stream_snoops, alone, worst));
    `T.figure("install_snoop_wait_cycles", real'(worst), real'(PassWait));
    `T.sweep(fills);
    `T.sweep(peers[0:3]);
  endtask

  // ===========================================================================
  // INSTALLS SENT BACK UNDER A SNOOP STREAM
  // ===========================================================================
  function automatic int unsigned writebacks_held();
    int unsigned n;
    n = 0;
    foreach (`L2.ops[i]) if (`L2.ops[i].kind == OP_WRITE_BACK && `L2.ops[i].state == ST_WAIT) n++;
    return n;
  endfunction

  // Eight dirty victims of another set fill the writeback buffer while the L2 model holds their
  // WriteBacks. Returns once the eight are held.
  task automatic fill_writeback_buffer(input int unsigned base, input int unsigned set);
    line_addr_t lines[$];
    line_addr_t others[$];
    longint unsigned start;
    for (int i = 0; i < NumWays; i++) lines.push_back(make_line(base + i, set));
    for (int i = 0; i < NumWays; i++) others.push_back(make_line(base + 100 + i, set));
    foreach (lines[i]) `T.st(addr_of(lines[i]) + 8 * rnd(8), 8'hff);
    `T.wait_quiet();
    `L2.hold_writes = 1;
    foreach (others[i]) void'(`CORE.load(i % 2, addr_of(others[i]) + 8 * rnd(8), SIZE_8));
    start = cycle;
    while (writebacks_held() < WbDepth && cycle - start < 2000) @(posedge clk_i);
    check(writebacks_held() == WbDepth, $sformatf("%0d of %0d WriteBacks held", writebacks_held(), WbDepth));
    while (`CORE.outstanding() != 0 && cycle - start < 2000) @(posedge clk_i);
  endtask

  // A set of eight dirty lines, so that every fill into it needs a writeback entry
  task automatic dirty_set(input int unsigned base, input int unsigned set, output line_addr_t lines[$]);
    lines.delete();
    for (int i = 0; i < NumWays; i++) lines.push_back(make_line(base + i, set));
    foreach (lines[i]) `T.st(addr_of(lines[i]) + 8 * rnd(8), 8'hff);
    `T.wait_quiet();
  endtask

  // The first write acknowledgement at or after a cycle
  function automatic longint unsigned first_write_ack(longint unsigned from);
    foreach (write_ack_at[i]) if (write_ack_at[i] >= from) return write_ack_at[i];
    return 0;
  endfunction

  // M2 sends installs back while the writeback buffer is full and M1 sends an install back on
  // a tag parity error in the M pipe's copy, in both cases under the snoop stream of
  // install_snoop_stream. With the buffer full, no fill may land and the snoops must still be
  // answered, because a held snoop never waits for the L2. After the L2 model lets the
  // WriteBacks go, each fill must land within a pass of the first write acknowledgement, as
  // measured without snoops, and of the fill before it. A parity error costs a pass, the M1
  // that finds it and one tag repair.
  task automatic test_snoop_retry();
    longint unsigned alone, alone_wb, from, release_at;
    int unsigned worst;
    quiet_link();
    measure_alone(69800, alone);

    // The time from the first write acknowledgement to the answer, without snoops
    alone_wb = 0;
    for (int round = 0; round < 2; round++) begin
      line_addr_t dirty[$];
      line_addr_t fill;
      ld_kind_e kind;
      logic [63:0] data;
      int tag;
      dirty_set(70000 + 100 * round, 110 + round, dirty);
      fill_writeback_buffer(70500 + 200 * round, 112 + round);
      fill = make_line(70050 + 100 * round, 110 + round);
      tag = `CORE.load(0, addr_of(fill) + 8 * rnd(8), SIZE_8);
      `T.cycles(200);
      check(!fill_ack_at.exists(fill), $sformatf("round %0d: the fill of %h landed with the writeback buffer full",
                                                round, fill));
      release_at = cycle;
      `L2.hold_writes = 0;
      while (tag >= 0 && !`CORE.result_ready(tag) && cycle - release_at < 2000) @(posedge clk_i);
      if (!holds(tag >= 0 && `CORE.result_ready(tag) && first_write_ack(release_at) != 0,
                 $sformatf("round %0d: the load of %h never returned", round, fill)))
        return;
      if (cycle - first_write_ack(release_at) > alone_wb) alone_wb = cycle - first_write_ack(release_at);
      `T.wait_quiet();
    end

    // M2 sends installs back
    begin
      line_addr_t dirty[$];
      line_addr_t peers[$];
      line_addr_t fills[$];
      longint unsigned answered[$];
      longint unsigned held_from;
      dirty_set(71000, 115, dirty);
      fill_writeback_buffer(71500, 116);
      for (int i = 0; i < PeerLines; i++) peers.push_back(make_line(71100 + i, 115));
      for (int k = 0; k < 4; k++) fills.push_back(make_line(71200 + k, 115));
      from = cycle;
      start_stream(peers);
      held_from = cycle;
      fork
        fill_loads("sent back by M2", fills, 2, answered);
        begin
          `T.cycles(400);
          foreach (fills[k])
            check(!fill_ack_at.exists(fills[k]) || fill_ack_at[fills[k]] < held_from,
                  $sformatf("sent back by M2: the fill of %h landed with the writeback buffer full", fills[k]));
          release_at = cycle;
          `L2.hold_writes = 0;
        end
      join
      check_stream_around("sent back by M2", fills);
      check(credit_idle == 0, $sformatf("the L2 model held an SNP credit with no snoop for %0d cycles", credit_idle));
      stop_stream();
      check_snoop_flow("sent back by M2", from, cycle);
      worst = check_answers("sent back by M2", fills, answered, alone, first_write_ack(release_at) + alone_wb,
                            LoopMax);
      `T.figure("install_sent_back_wait_cycles", real'(worst), real'(PassWait + LoopMax));
      `T.sweep({dirty, fills});
    end

    // M1 sends an install back on a parity error in tag copy 3
    for (int round = 0; round < 3; round++) begin
      line_addr_t present[$];
      line_addr_t peers[$];
      line_addr_t fills[$];
      longint unsigned answered[$];
      logic [31:0] repairs_before, repairs_after;
      int way;
      int unsigned set;
      set = 117 + round;
      for (int i = 0; i < 2; i++) present.push_back(make_line(72000 + 100 * round + i, set));
      `T.sweep(present);
      way = tn_inject_pkg::way_of(set_t'(set));
      if (!holds(way >= 0, $sformatf("parity round %0d: no way found for set %0d", round, set))) return;
      for (int i = 0; i < PeerLines; i++) peers.push_back(make_line(72010 + 100 * round + i, set));
      fills.push_back(make_line(72050 + 100 * round, set));
      `T.counter(EV_TAG_REPAIR, repairs_before);
      tn_tb_top.u_err_tests.inject_tag(present[1], way_t'(way), 4'b1000);
      from = cycle;
      start_stream(peers);
      fill_loads($sformatf("parity round %0d", round), fills, 0, answered);
      check_stream_around($sformatf("parity round %0d", round), fills);
      stop_stream();
      check_snoop_flow($sformatf("parity round %0d", round), from, cycle, 1);
      `T.counter(EV_TAG_REPAIR, repairs_after);
      check(repairs_after == repairs_before + 1, $sformatf("parity round %0d: %0d tag repairs, expected one", round,
                                                          repairs_after - repairs_before));
      void'(check_answers($sformatf("parity round %0d", round), fills, answered, alone, 0,
                          1 + 1 + PassWait + RepairWait));
      `T.sweep({present, fills});
    end
  endtask

endmodule
