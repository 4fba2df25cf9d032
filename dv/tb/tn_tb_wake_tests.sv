`include "tn_tb_test.svh"

module tn_tb_wake_tests
  import tn_pkg::*;
  import tn_lsu_pkg::*;
  import tn_tb_pkg::*;
(
  input logic clk_i
);

`define CORE tn_tb_top.u_core
`define L2 tn_tb_top.u_l2
`define T tn_tb_top.u_tests
`define LTT tn_tb_top.u_dut.u_lsu.u_ltt

  localparam logic [ApbAddrW-1:0] RegPfCtrl = 12'h004;
  localparam logic [31:0] PfOff = 32'h0008_0420;

  `TN_TEST("wake_ack_after_partial_store", test_ack_after_partial_store())
  `TN_TEST("wake_replaced_in_flight", test_replaced_in_flight())
  `TN_TEST("wake_victim_before_ack", test_victim_before_ack())

  // ===========================================================================
  // PORT MONITOR
  // ===========================================================================
  longint unsigned fill_ack_at[line_addr_t];

  longint unsigned victim_at[line_addr_t];  // first fill acknowledgement naming it as victim

  always @(posedge clk_i) begin
    if (tn_tb_top.srsp_valid && tn_tb_top.srsp.op == SRSP_FILL_ACK
        && !fill_ack_at.exists(tn_tb_top.srsp.line))
      fill_ack_at[tn_tb_top.srsp.line] = cycle;
    if (tn_tb_top.srsp_valid && tn_tb_top.srsp.op == SRSP_FILL_ACK && tn_tb_top.srsp.victim_valid
        && !victim_at.exists(tn_tb_top.srsp.victim))
      victim_at[tn_tb_top.srsp.victim] = cycle;
  end

  // Cycle in which each core load of an LQ id was taken
  longint unsigned take_at[NumLdPorts][LqDepth];

  always @(posedge clk_i) begin
    for (int p = 0; p < NumLdPorts; p++) begin
      if (tn_tb_top.ld_req_valid[p] && tn_tb_top.ld_req_ready[p])
        take_at[p][tn_tb_top.ld_req[p].lq_id] = cycle;
    end
  end

  // ===========================================================================
  // HELPERS
  // ===========================================================================
  task automatic wait_answer(input int tag, input string what, output longint unsigned at);
    at = 0;
    for (int c = 0; c < 2000 && !`CORE.result_ready(tag); c++) @(posedge clk_i);
    if (!`CORE.result_ready(tag)) begin
      fail($sformatf("%s got no final response", what));
      return;
    end
    at = cycle;
  endtask

  // ===========================================================================
  // ACKNOWLEDGEMENT AFTER THE WAITING LOADS
  // ===========================================================================
  // Loads wait on an absent line, and a store taken after them overlaps them in part, so their
  // replays meet it in the store buffer. The store needs an Upgrade, which leaves only after
  // the fill acknowledgement. Every waiting load must be answered before the acknowledgement.
  // In the second case an older store covers the load, and a younger one overlaps it in part.
  task automatic test_ack_after_partial_store();
    `T.reg_write(RegPfCtrl, PfOff);
    `L2.latency_min = 20;
    `L2.latency_max = 20;
    for (int round = 0; round < 6; round++) begin
      line_addr_t line;
      int tags[$];
      longint unsigned answered[$];
      bit covered;
      covered = round >= 3;
      line = make_line(610000 + round, 40 + round);
      if (covered) begin
        `T.st(addr_of(line), 8'h0c);
        `T.st(addr_of(make_line(611000 + round, 50 + round)), 8'hff);
        `T.cycles(2);
      end
      tags.push_back(`CORE.load(0, addr_of(line) + 2, SIZE_2, 0, 0, 0, '0, 7));
      for (int k = 0; k < round % 3; k++) begin
        tags.push_back(`CORE.load(k % 2, addr_of(line) + 16 + 8 * k, SIZE_8));
      end
      `T.cycles(4);
      `T.st(addr_of(line), 8'h08);
      foreach (tags[k]) begin
        longint unsigned at;
        wait_answer(tags[k], $sformatf("round %0d: load %0d of line %h", round, k, line), at);
        answered.push_back(at);
        check(`CORE.result_kind[tags[k]] == LD_HIT,
              $sformatf("round %0d: load %0d of line %h ended %s", round, k, line,
                        `CORE.result_kind[tags[k]].name()));
      end
      `T.wait_quiet();
      check(fill_ack_at.exists(line), $sformatf("round %0d: no fill acknowledgement of %h", round, line));
      foreach (answered[k]) begin
        check(!fill_ack_at.exists(line) || answered[k] <= fill_ack_at[line],
              $sformatf("round %0d: load %0d of %h answered in cycle %0d, after the acknowledgement in %0d",
                        round, k, line, answered[k], fill_ack_at[line]));
      end
    end
  endtask

  // ===========================================================================
  // VICTIM CHOSEN WHILE ITS LOADS WAIT
  // ===========================================================================
  // Seven ways of a set are in the read set and the eighth is empty. Eight plain loads wait on
  // line L of the set and one on line M, whose fill comes a few cycles after L's, so that M's victim
  // choice can only take L while L's woken loads are still replaying. Every load must be
  // answered HIT, L's fill acknowledgement must follow all of L's answers, and no victim notice
  // of L may leave before L's own acknowledgement. Each round delays the load of M by one more
  // cycle.
  task automatic test_victim_before_ack();
    txn_rsp_t rsp;
    `T.reg_write(RegPfCtrl, PfOff);
    `L2.send_stall_pct = 0;
    for (int round = 0; round < 10; round++) begin
      int unsigned set;
      line_addr_t l_line, m_line;
      int l_tags[$];
      int m_tag;
      longint unsigned answered[$];
      string what;
      set = 70 + round;
      l_line = make_line(630000 + round, set);
      m_line = make_line(631000 + round, set);
      what = $sformatf("round %0d", round);
      `L2.latency_min = 20;
      `L2.latency_max = 20;

      `CORE.txn_command(TCMD_BEGIN, rsp);
      for (int w = 0; w < NumWays - 1; w++) begin
        ld_kind_e kind;
        logic [63:0] data;
        `T.load_wait(w % 2, addr_of(make_line(632000 + 10 * round + w, set)), SIZE_8, kind, data, 1);
        check(kind == LD_HIT, $sformatf("%s: read-set load %0d ended %s", what, w, kind.name()));
      end
      for (int c = 0; c < 200 && `CORE.open_loads(0) != 0; c++) @(posedge clk_i);
      check(`CORE.open_loads(0) == 0, $sformatf("%s: the read-set loads did not retire", what));

      `L2.latency_min = 30;
      `L2.latency_max = 30;
      for (int w = 0; w < 8; w++) begin
        l_tags.push_back(`CORE.load(w % 2, addr_of(l_line) + 8 * w, SIZE_8, 0, 0, 0, '0, 10 + w));
      end
      repeat (4 + round) @(posedge clk_i);
      m_tag = `CORE.load(0, addr_of(m_line), SIZE_8, 0, 0, 0, '0, 20);

      foreach (l_tags[k]) begin
        longint unsigned at;
        wait_answer(l_tags[k], $sformatf("%s: load %0d of L", what, k), at);
        answered.push_back(at);
        check(`CORE.result_kind[l_tags[k]] == LD_HIT,
              $sformatf("%s: load %0d of L ended %s", what, k, `CORE.result_kind[l_tags[k]].name()));
      end
      begin
        longint unsigned at;
        wait_answer(m_tag, $sformatf("%s: the load of M", what), at);
        check(`CORE.result_kind[m_tag] == LD_HIT,
              $sformatf("%s: the load of M ended %s", what, `CORE.result_kind[m_tag].name()));
      end
      `T.wait_quiet();
      `CORE.txn_command(TCMD_END, rsp);
      `T.wait_quiet();

      check(fill_ack_at.exists(l_line), $sformatf("%s: no fill acknowledgement of L", what));
      foreach (answered[k]) begin
        check(!fill_ack_at.exists(l_line) || answered[k] <= fill_ack_at[l_line],
              $sformatf("%s: load %0d of L answered in cycle %0d, after L's acknowledgement in %0d",
                        what, k, answered[k], fill_ack_at[l_line]));
      end
      check(!victim_at.exists(l_line)
            || (fill_ack_at.exists(l_line) && victim_at[l_line] > fill_ack_at[l_line]),
            $sformatf("%s: victim notice of L in cycle %0d, before L's acknowledgement", what,
                      victim_at.exists(l_line) ? victim_at[l_line] : 0));
    end
  endtask

  // ===========================================================================
  // REPLACEMENT OF A WAITING LOAD WHILE ITS REPLAY IS IN FLIGHT
  // ===========================================================================
  // A load waits on LQ id 3. A hit with the same LQ id is sent, on either port, so that it is
  // taken one, two or three cycles after the wake-up replay is picked, before the replay
  // reaches C3. Only the new load may be answered, with its own data, which the core model
  // checks against the reference model. The pick is watched inside the table, because a new
  // load sent later than this is answered after the old one, which is the core's own race.
  task automatic test_replaced_in_flight();
    bit window_seen[NumLdPorts][4];
    line_addr_t hit_line;
    `T.expect_clean_log = 0;
    `T.reg_write(RegPfCtrl, PfOff);
    `L2.send_stall_pct = 0;
    hit_line = make_line(620000, 3);
    begin
      ld_kind_e kind;
      logic [63:0] data;
      `T.load_wait(0, addr_of(hit_line), SIZE_8, kind, data);
    end
    `L2.latency_min = 30;
    `L2.latency_max = 30;
    for (int old_port = 0; old_port < NumLdPorts; old_port++) begin
      for (int new_port = 0; new_port < NumLdPorts; new_port++) begin
        for (int offset = 0; offset < 3; offset++) begin
          line_addr_t line;
          int old_tag, new_tag;
          longint unsigned at;
          longint unsigned picked;
          string what;
          line = make_line(621000 + 100 * old_port + 10 * new_port + offset, 20 + offset);
          what = $sformatf("old port %0d, new port %0d, offset %0d", old_port, new_port, offset);
          `CORE.park_next = 1;
          old_tag = `CORE.load(old_port, addr_of(line) + 8, SIZE_8, 0, 0, 0, '0, 3);
          `CORE.park_next = 0;
          for (int c = 0; c < 200 && !`CORE.is_waiting(old_tag); c++) @(posedge clk_i);
          check(`CORE.is_waiting(old_tag), $sformatf("%s: the old load did not wait", what));
          picked = 0;
`ifdef TN_GATE_NETLIST
          $fatal(1, "wake_replaced_in_flight watches the load tracking table, which a netlist lacks");
`else
          for (int c = 0; c < 400 && picked == 0; c++) begin
            @(negedge clk_i);
            if (`LTT.pick_valid[old_port] && `LTT.pick[old_port] == 3) picked = cycle;
          end
`endif
          check(picked != 0, $sformatf("%s: the old load was never replayed", what));
          repeat (offset) @(negedge clk_i);
          new_tag = `CORE.load(new_port, addr_of(hit_line) + 8 * offset, SIZE_8, 0, 0, 0, '0, 3);
          wait_answer(new_tag, $sformatf("%s: the new load", what), at);
          check(`CORE.result_kind[new_tag] == LD_HIT,
                $sformatf("%s: the new load ended %s", what, `CORE.result_kind[new_tag].name()));
          if (take_at[new_port][3] > picked && take_at[new_port][3] <= picked + 3)
            window_seen[new_port][take_at[new_port][3] - picked] = 1;
          else
            fail($sformatf("%s: the new load was taken %0d cycles after the pick", what,
                           longint'(take_at[new_port][3]) - longint'(picked)));
          `T.wait_quiet();
        end
      end
    end
    for (int w = 1; w <= 3; w++) begin
      check(window_seen[0][w] || window_seen[1][w],
            $sformatf("no new load was taken %0d cycles after the replay pick", w));
    end
  endtask

endmodule
