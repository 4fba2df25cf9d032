`include "tn_tb_test.svh"

module tn_tb_repair_tests
  import tn_pkg::*;
  import tn_tb_pkg::*;
(
  input logic clk_i
);

`define CORE tn_tb_top.u_core
`define L2 tn_tb_top.u_l2
`define T tn_tb_top.u_tests
`define TXN tn_tb_top.u_txn_tests
`define ERRT tn_tb_top.u_err_tests
`define INST tn_tb_top.u_install_tests

  // Repair and install bounds of the specification, in cycles
  localparam int unsigned RepairWritten = 23;  // from finding the bad entry to the tag write, no repair ahead
  localparam int unsigned RepairHeadWait = 16;  // waits of a repair at the head of the queue
  localparam int unsigned PassWait = 16;  // waits of the install candidate in one pass to M0
  localparam int unsigned RepairWait = 15;  // more in the pass for each repair slot cycle
  localparam int unsigned SentBackM1 = 2;  // M1 and the cycle back of a pass that M1 sends back
  localparam int unsigned HoldMax = 7;  // cycles in a row that a snoop is held
  localparam int unsigned RepairHold = 10;  // more for each tag repair in that time
  localparam int unsigned TagPipeMax = 9;  // the fill or repair ahead of a held snoop in M1 to M6
  localparam int unsigned PeerLines = 24;
  localparam int unsigned StreamRounds = 12;
  localparam int unsigned SentBackRounds = 8;
  localparam int unsigned WaitLimit = 2000;  // cycles a round waits for the load through the bad copy

  `TN_TEST("repair_snoop_stream", test_snoop_stream())
  `TN_TEST("repair_install_sent_back", test_sent_back())

  // ===========================================================================
  // LOAD THROUGH THE BAD COPY
  // ===========================================================================
  // One load at a time is watched. The core model issues it again after every REPLAY, and each
  // answer comes three cycles after the load was taken.
  int              probe_lq = -1;
  int unsigned     probe_port;
  longint unsigned probe_tag_at[$];  // RPL_TAG answers
  longint unsigned probe_hit_at;
  int unsigned     probe_other;  // MISS or ERROR answers while strict
  int unsigned     probe_replays;  // replays of other causes, which the cache may choose
  bit              probe_strict;
  int              fill_lq = -1;  // the load of a fill, answered HIT once the install is done
  int unsigned     fill_port;
  longint unsigned fill_answer_at;

  always @(posedge clk_i) begin
    if (probe_lq >= 0) begin
      if (tn_tb_top.ld_rsp_valid[probe_port] && tn_tb_top.ld_rsp[probe_port].lq_id == LqIdW'(probe_lq) &&
          probe_hit_at == 0) begin
        if (tn_tb_top.ld_rsp[probe_port].kind == LD_REPLAY && tn_tb_top.ld_rsp[probe_port].replay == RPL_TAG)
          probe_tag_at.push_back(cycle);
        else if (tn_tb_top.ld_rsp[probe_port].kind == LD_HIT) probe_hit_at = cycle;
        else if (tn_tb_top.ld_rsp[probe_port].kind == LD_REPLAY) probe_replays++;
        else if (probe_strict) probe_other++;
      end
    end
    if (fill_lq >= 0 && tn_tb_top.ld_rsp_valid[fill_port] && tn_tb_top.ld_rsp[fill_port].lq_id == LqIdW'(fill_lq) &&
        tn_tb_top.ld_rsp[fill_port].kind inside {LD_HIT, LD_ERROR} && fill_answer_at == 0)
      fill_answer_at = cycle;
  end

  // One 8-byte load of a random word of the line, sent again each cycle until the core takes it
  task automatic load_taken(input int unsigned port, input line_addr_t line, input bit txn, output int tag);
    tag = -1;
    while (tag < 0) begin
      tag = `CORE.load(port, addr_of(line) + 8 * rnd(8), SIZE_8, txn);
      if (tag < 0) @(posedge clk_i);
    end
  endtask

  task automatic probe_start(input int unsigned port, input line_addr_t line, input bit txn, output int tag);
    probe_tag_at.delete();
    probe_hit_at = 0;
    probe_other = 0;
    probe_replays = 0;
    probe_strict = 1;
    probe_port = port;
    load_taken(port, line, txn, tag);
    probe_lq = `CORE.lq_of_tag(tag);
  endtask

  task automatic fill_start(input int unsigned port, input line_addr_t line, input bit txn, output int tag);
    fill_answer_at = 0;
    fill_port = port;
    load_taken(port, line, txn, tag);
    fill_lq = `CORE.lq_of_tag(tag);
  endtask

  task automatic result_wait(input int tag, input int unsigned limit);
    longint unsigned start;
    start = cycle;
    while (!`CORE.result_ready(tag) && cycle - start < limit) @(posedge clk_i);
  endtask

  // The load finds the bad entry no later than the cycle of its first RPL_TAG answer, so the tag
  // is written by that cycle plus the bound. We allow one cycle more for a load taken in the
  // cycle after the write, because the ports do not show when the load reads its tag copy. No
  // load taken later may be answered RPL_TAG, and a HIT must follow.
  function automatic void probe_within(string name, int unsigned bound);
    longint unsigned queued, last_taken;
    if (!holds(probe_tag_at.size() != 0, $sformatf("%s: the load through the bad copy gave no RPL_TAG", name)))
      return;
    queued = probe_tag_at[0];
    last_taken = probe_tag_at[probe_tag_at.size()-1] - 3;
    check(probe_other == 0, $sformatf("%s: the load of a present line through the bad copy was answered MISS or ERROR %0d times",
                                      name, probe_other));
    note($sformatf("%s: first RPL_TAG at %0d, %0d RPL_TAG answers, last for the load taken at %0d, %0d other replays, HIT at %0d",
                   name, queued, probe_tag_at.size(), last_taken, probe_replays, probe_hit_at));
    check(probe_hit_at != 0, $sformatf("%s: the load through the bad copy did not hit within %0d cycles of its first RPL_TAG",
                                       name, WaitLimit));
    check(last_taken <= queued + bound + 1,
          $sformatf("%s: a load taken %0d cycles after the first RPL_TAG still answered RPL_TAG, bound %0d", name,
                    last_taken - queued, bound + 1));
  endfunction

  // ===========================================================================
  // HELPERS
  // ===========================================================================
  function automatic bit holds(bit ok, string reason);
    check(ok, reason);
    return ok;
  endfunction

  // Loads a line on port 1, which reads tag copy 1, and returns its way
  task automatic place(input line_addr_t line, output int way);
    ld_kind_e kind;
    logic [63:0] data;
    `T.load_wait(1, addr_of(line) + 8 * rnd(8), SIZE_8, kind, data);
    check(kind == LD_HIT, $sformatf("the load of %h answered %s", line, kind.name()));
    way = tn_inject_pkg::way_of(line_set(line));
    check(way >= 0, $sformatf("no install write seen into set %0d", line_set(line)));
  endtask

  // Snoops that had arrived and were not answered at a cycle
  function automatic int unsigned snoops_inside(longint unsigned at);
    int unsigned arrived, answered;
    arrived = 0;
    answered = 0;
    foreach (`INST.snoop_in_at[i]) if (`INST.snoop_in_at[i] < at) arrived++;
    foreach (`INST.snoop_rsp_at[i]) if (`INST.snoop_rsp_at[i] < at) answered++;
    return arrived > answered ? arrived - answered : 0;
  endfunction

  // While snoops are inside this L1, the next answer comes within the allowed gap, plus one cycle
  // for each fill acknowledgement sent in between, since SRSP carries both
  function automatic void check_snoop_gaps(string name, longint unsigned from, longint unsigned to,
                                           int unsigned allowed);
    int unsigned gap_max, answered;
    gap_max = 0;
    answered = 0;
    for (int i = 1; i < `INST.snoop_rsp_at.size(); i++) begin
      longint unsigned prev, now;
      int unsigned acks;
      prev = `INST.snoop_rsp_at[i-1];
      now = `INST.snoop_rsp_at[i];
      if (prev < from || now > to) continue;
      answered++;
      if (snoops_inside(prev + 1) == 0) continue;
      acks = 0;
      foreach (`INST.fill_acks_at[j]) if (`INST.fill_acks_at[j] > prev && `INST.fill_acks_at[j] <= now) acks++;
      if (now - prev > gap_max) gap_max = now - prev;
      check(now - prev <= allowed + acks, $sformatf("%s: no snoop response for %0d cycles after cycle %0d, bound %0d",
                                                    name, now - prev, prev, allowed + acks));
    end
    check(answered != 0, $sformatf("%s: no snoop answered in the stream", name));
    check(`INST.snoop_rsp_at.size() == `INST.snoop_in_at.size(),
          $sformatf("%s: %0d snoops reached this L1 and %0d answers left", name, `INST.snoop_in_at.size(),
                    `INST.snoop_rsp_at.size()));
    note($sformatf("%s: %0d snoop answers, longest wait between answers %0d cycles", name, answered, gap_max));
  endfunction

  // Time from a load's issue to its fill's last beat, and from the last beat to the answer, in
  // idle sets
  task automatic measure_fill(input int unsigned base, output longint unsigned fill_time,
                              output longint unsigned alone);
    fill_time = 0;
    alone = 0;
    for (int i = 0; i < 4; i++) begin
      line_addr_t line;
      longint unsigned issued;
      int tag;
      line = make_line(base + i, 100 + i);
      issued = cycle;
      tag = `CORE.load(i % 2, addr_of(line) + 8 * rnd(8), SIZE_8);
      while (tag >= 0 && !`CORE.result_ready(tag) && cycle - issued < 1000) @(posedge clk_i);
      if (!holds(tag >= 0 && `CORE.result_ready(tag) && `INST.last_beat_at.exists(line),
                 $sformatf("the load of %h into an idle set never returned", line)))
        return;
      check(`CORE.result_kind[tag] == LD_HIT, $sformatf("the load of %h answered %s", line,
                                                        `CORE.result_kind[tag].name()));
      if (`INST.last_beat_at[line] - issued > fill_time) fill_time = `INST.last_beat_at[line] - issued;
      if (cycle - `INST.last_beat_at[line] > alone) alone = cycle - `INST.last_beat_at[line];
    end
    `T.wait_quiet();
    note($sformatf("idle sets: last fill beat %0d cycles after the load, answer %0d cycles after the last beat",
                   fill_time, alone));
  endtask

  task automatic setup();
    `INST.quiet_link();
    check(tn_inject_pkg::injectors == NumTagCopies + NumBanks,
          $sformatf("%0d RAM injectors found their role, expected %0d", tn_inject_pkg::injectors,
                    NumTagCopies + NumBanks));
  endtask

  // ===========================================================================
  // REPAIR UNDER A SNOOP STREAM
  // ===========================================================================
  // A line sits in a set with its entry bad in tag copy 0, and the L2 model snoops 24 other lines
  // of the set as fast as SNP credits allow. A port 0 load of the line queues the repair and is
  // issued again after each RPL_TAG until the repair has written the tag. Rounds 4 to 7 add a
  // fill into another set whose entry in tag copy 3 is bad, so M1 sends the install back and
  // queues a second repair behind the first. Rounds 8 to 11 add a fill into the stream's set,
  // whose install meets the waiting repair. The rounds sweep the start of the load against the
  // stream and against the fill, and every other round runs the load in a transaction, which
  // must commit.
  task automatic test_snoop_stream();
    longint unsigned fill_time, alone;
    int unsigned reached;
    setup();
    measure_fill(93000, fill_time, alone);
    reached = 0;

    for (int round = 0; round < StreamRounds; round++) begin
      string name;
      line_addr_t line, other, fill;
      line_addr_t peers[$];
      line_addr_t lines[$];
      int way, way_other, tag, fill_tag;
      int unsigned set, offset, repairs, idle_before;
      bit with_fill, same_set, txn, here;
      longint unsigned from, fill_last;
      txn_rsp_t rsp;
      logic [31:0] repairs_before, repairs_after;

      with_fill = round >= 4;
      same_set = round >= 8;
      txn = round % 2 == 1;
      offset = round % 4;
      set = 20 + round;
      name = $sformatf("stream round %0d", round);
      line = make_line(94000 + 100 * round, set);
      other = make_line(94010 + 100 * round, set + 20);
      fill = make_line(94020 + 100 * round, same_set ? set : set + 20);
      for (int i = 0; i < PeerLines; i++) peers.push_back(make_line(94030 + 100 * round + i, set));

      place(line, way);
      if (with_fill && !same_set) place(other, way_other);
      `T.wait_quiet();
      `T.counter(EV_TAG_REPAIR, repairs_before);
      `ERRT.inject_tag(line, way_t'(way), 4'b0001);
      repairs = 1;
      if (with_fill && !same_set) begin
        `ERRT.inject_tag(other, way_t'(way_other), 4'b1000);
        repairs = 2;
      end

      from = cycle;
      `INST.start_stream(peers);
      if (txn) `TXN.tbegin();
      fill_tag = -1;
      if (with_fill) begin
        fill_start(1, fill, txn, fill_tag);
        // The load's first RPL_TAG answer comes about four cycles after the call, so these
        // starts put it from eight cycles before the fill's last beat to five before.
        `T.cycles(fill_time > 12 - offset ? fill_time - 12 + offset : 0);
      end else begin
        `T.cycles(offset);
      end
      idle_before = `INST.credit_idle;
      probe_start(0, line, txn, tag);
      result_wait(tag, WaitLimit);
      if (with_fill) result_wait(fill_tag, WaitLimit);
      here = probe_tag_at.size() != 0 && `INST.credit_idle == idle_before && snoops_inside(probe_tag_at[0]) != 0;
      `INST.stop_stream();
      probe_lq = -1;
      fill_lq = -1;

      probe_within(name, RepairWritten);
      if (with_fill) begin
        fill_last = `INST.last_beat_at.exists(fill) ? `INST.last_beat_at[fill] : 0;
        here = here && fill_last != 0 && probe_tag_at[0] <= fill_last && (probe_hit_at == 0 || fill_last < probe_hit_at);
        if (holds(`CORE.result_ready(fill_tag) && fill_last != 0 && fill_answer_at != 0,
                  $sformatf("%s: the load of fill %h never returned", name, fill))) begin
          longint unsigned answered, bound;
          answered = fill_answer_at;
          if (same_set) bound = fill_last + alone + PassWait + RepairWait + RepairHeadWait;
          else bound = fill_last + alone + 2 * PassWait + SentBackM1 + 2 * (RepairWait + RepairHeadWait);
          note($sformatf("%s: fill %h last beat at %0d, answered %0d cycles later, bound %0d", name, fill, fill_last,
                         answered - fill_last, bound - fill_last));
          check(`CORE.result_kind[fill_tag] == LD_HIT, $sformatf("%s: the load of fill %h answered %s", name, fill,
                                                                `CORE.result_kind[fill_tag].name()));
          check(answered <= bound, $sformatf("%s: the load of fill %h returned %0d cycles after its last beat, bound %0d",
                                             name, fill, answered - fill_last, bound - fill_last));
        end
      end
      if (here) reached++;
      note($sformatf("%s: the repair %s queued under the stream%s", name, here ? "was" : "was not",
                     !with_fill ? "" : same_set ? " and met the fill's install" : " and ahead of the fill's repair"));

      if (txn) begin
        `TXN.tend(rsp);
        check(rsp.kind == TRSP_COMMIT, $sformatf("%s: the transaction answered %s %s", name, rsp.kind.name(),
                                                 rsp.cause.name()));
      end
      check_snoop_gaps(name, from, cycle, HoldMax + RepairHold * repairs + TagPipeMax + 1);
      `T.counter(EV_TAG_REPAIR, repairs_after);
      check(repairs_after - repairs_before == repairs, $sformatf("%s: EV_TAG_REPAIR moved by %0d, expected %0d", name,
                                                                 repairs_after - repairs_before, repairs));
      tn_ref_model::count(EV_TAG_REPAIR, repairs);
      `ERRT.compare_counters(name);
      lines.push_back(line);
      if (with_fill) begin
        if (!same_set) lines.push_back(other);
        lines.push_back(fill);
      end
      `T.sweep({lines, peers[0:3]});
    end

    note($sformatf("repair under a snoop stream: %0d of %0d rounds reached the case", reached, StreamRounds));
    check(reached != 0, "no round queued the repair under the snoop stream");
  endtask

  // ===========================================================================
  // REPAIR BEHIND AN INSTALL SENT BACK BY M2
  // ===========================================================================
  // A set holds eight dirty lines and the writeback buffer is full of WriteBacks that the L2
  // model holds, so M2 sends a fill into the set back on every pass. A port 0 load of a line of
  // the set then meets a bad entry in tag copy 0 and queues its repair. The repair must write the
  // tag while the install keeps coming back, and the fill lands once the L2 lets the WriteBacks
  // go. The rounds sweep the load's start from before to after the install's first pass.
  task automatic test_sent_back();
    longint unsigned fill_time, alone;
    int unsigned reached;
    setup();
    measure_fill(95000, fill_time, alone);
    reached = 0;

    for (int round = 0; round < SentBackRounds; round++) begin
      string name;
      line_addr_t dirty[$];
      line_addr_t fill;
      int way, tag, fill_tag;
      int unsigned set, pick;
      longint unsigned fill_last, release_at, start;
      logic [31:0] repairs_before, repairs_after;
      bit here;

      set = 60 + round;
      name = $sformatf("sent back round %0d", round);
      `INST.dirty_set(96000 + 100 * round, set, dirty);
      way = tn_inject_pkg::way_of(set_t'(set));
      if (!holds(way >= 0, $sformatf("%s: no install write seen into set %0d", name, set))) return;
      `INST.fill_writeback_buffer(96500 + 200 * round, 80 + round);
      `T.counter(EV_TAG_REPAIR, repairs_before);
      `ERRT.inject_tag(dirty[0], way_t'(way), 4'b0001);

      fill = make_line(96050 + 100 * round, set);
      fill_start(1, fill, 0, fill_tag);
      start = cycle;
      while (!`INST.last_beat_at.exists(fill) && cycle - start < 1000) @(posedge clk_i);
      if (!holds(`INST.last_beat_at.exists(fill), $sformatf("%s: no data for fill %h", name, fill))) return;
      fill_last = `INST.last_beat_at[fill];
      `T.cycles(alone > 8 ? alone - 8 + round : round);

      pick = 1 + rnd(NumWays - 1);
      probe_start(0, dirty[pick], 0, tag);
      result_wait(tag, WaitLimit);
      here = probe_tag_at.size() != 0 && probe_tag_at[0] >= fill_last + alone;
      check(!`INST.fill_ack_at.exists(fill), $sformatf("%s: the fill of %h landed with the writeback buffer full", name,
                                                      fill));
      release_at = cycle;
      probe_strict = 0;
      `L2.hold_writes = 0;
      result_wait(tag, WaitLimit);
      result_wait(fill_tag, WaitLimit);
      probe_lq = -1;
      fill_lq = -1;

      probe_within(name, RepairWritten);
      if (holds(`CORE.result_ready(fill_tag), $sformatf("%s: the load of fill %h never returned", name, fill)))
        check(`CORE.result_kind[fill_tag] == LD_HIT, $sformatf("%s: the load of fill %h answered %s", name, fill,
                                                              `CORE.result_kind[fill_tag].name()));
      if (here) reached++;
      note($sformatf("%s: the repair %s queued while M2 sent the install back (first RPL_TAG %0d cycles after the fill's last beat, writes let go at %0d)",
                     name, here ? "was" : "was not", probe_tag_at.size() != 0 ? probe_tag_at[0] - fill_last : 0,
                     release_at));

      `T.wait_quiet();
      `T.counter(EV_TAG_REPAIR, repairs_after);
      check(repairs_after - repairs_before == 1, $sformatf("%s: EV_TAG_REPAIR moved by %0d, expected 1", name,
                                                           repairs_after - repairs_before));
      tn_ref_model::count(EV_TAG_REPAIR);
      `ERRT.compare_counters(name);
      `T.sweep({dirty, fill});
    end

    note($sformatf("repair behind an install sent back: %0d of %0d rounds reached the case", reached, SentBackRounds));
    check(reached != 0, "no round queued the repair while M2 sent the install back");
  endtask

endmodule
