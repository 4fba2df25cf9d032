`include "tn_tb_test.svh"

module tn_tb_err_tests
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

  localparam logic [ApbAddrW-1:0] RegCtrl = 12'h000;
  localparam logic [ApbAddrW-1:0] RegPfCtrl = 12'h004;
  localparam logic [ApbAddrW-1:0] RegErrLog = 12'h020;
  localparam logic [ApbAddrW-1:0] RegErrAddrLo = 12'h024;
  localparam logic [ApbAddrW-1:0] RegErrAddrHi = 12'h028;
  localparam logic [ApbAddrW-1:0] RegErrCount = 12'h02C;
  localparam logic [31:0] PfOff = 32'h0008_0420;

  `TN_TEST("counter_exact", test_counter_exact())
  `TN_TEST("uncorr_scrub", test_uncorr_scrub())
  `TN_TEST("uncorr_snoop", test_uncorr_snoop())
  `TN_TEST("uncorr_victim", test_uncorr_victim())
  `TN_TEST("uncorr_clean", test_uncorr_clean())
  `TN_TEST("uncorr_drain", test_uncorr_drain())
  `TN_TEST("uncorr_write_set", test_uncorr_write_set())
  `TN_TEST("uncorr_plain", test_uncorr_plain())
  `TN_TEST("tag_copy_repair", test_tag_copy_repair())
  `TN_TEST("tag_lost_clean", test_tag_lost(0, 0))
  `TN_TEST("tag_lost_dirty", test_tag_lost(1, 0))
  `TN_TEST("tag_lost_txn", test_tag_lost(0, 1))
  `TN_TEST("reset_stale_state", test_reset_stale_state())

  // ===========================================================================
  // PORT MONITOR
  // ===========================================================================
  // Counts the events that the ports show into the reference model. A HIT that wakes a load
  // after its MISS was counted as a miss, so only first answers count as hits. A notice counts
  // once per LQ id it names, and a fill once its acknowledgement says installed.
  longint unsigned first_due[NumLdPorts][$];
  req_op_e     req_op[32];
  line_addr_t  req_line[32];
  longint unsigned snoop_at[line_addr_t];  // last SNP to the line
  longint unsigned filled_at[line_addr_t];  // last fill beat of the line
  bit          fill_waiting[line_addr_t];  // data in, fill acknowledgement not yet seen
  logic [1:0]  fill_beats[32];

  // Every SRSP and transaction response, for ordering checks
  typedef struct {
    longint unsigned at;
    fab_srsp_t       srsp;
  } srsp_seen_t;

  srsp_seen_t      srsp_log[$];
  longint unsigned abort_at[$];
  cause_e          abort_cause[$];
  logic [LqDepth-1:0] noticed;  // LQ ids named by a notice since the last clear
  longint unsigned notice_at[LqDepth];  // last notice of each LQ id
  err_rep_t        err_log[$];

  always @(posedge clk_i) begin
    if (tn_tb_top.rst_n) begin
      for (int p = 0; p < NumLdPorts; p++) begin
        bit first;
        while (first_due[p].size() != 0 && first_due[p][0] + 1 < cycle) void'(first_due[p].pop_front());
        first = first_due[p].size() != 0 && first_due[p][0] == cycle;
        if (first && tn_tb_top.ld_rsp_valid[p]) void'(first_due[p].pop_front());
        if (tn_tb_top.ld_req_valid[p] && tn_tb_top.ld_req_ready[p]) first_due[p].push_back(cycle + 3);
        if (tn_tb_top.ld_rsp_valid[p])
          case (tn_tb_top.ld_rsp[p].kind)
            LD_HIT: if (first) tn_ref_model::count(p == 0 ? EV_LD0_HIT : EV_LD1_HIT);
            LD_MISS: tn_ref_model::count(p == 0 ? EV_LD0_MISS : EV_LD1_MISS);
            LD_REPLAY:
            if (tn_tb_top.ld_rsp[p].replay == RPL_TXN) tn_ref_model::count(EV_RPL_TXN);
            else if (tn_tb_top.ld_rsp[p].replay != RPL_NONE)
              tn_ref_model::count(event_e'(int'(EV_RPL_BANK) + int'(tn_tb_top.ld_rsp[p].replay) - 1));
            default: ;
          endcase
        if (tn_tb_top.ld_cor_valid[p] && first_due[p].size() != 0 && first_due[p][0] + 1 == cycle) begin
          void'(first_due[p].pop_front());
          tn_ref_model::count(p == 0 ? EV_LD0_HIT : EV_LD1_HIT);
        end
      end
      if (tn_tb_top.st_req_valid && tn_tb_top.st_req_ready) tn_ref_model::count(EV_ST_ACCEPT);
      if (tn_tb_top.req_valid) begin
        req_op[tn_tb_top.req.id] = tn_tb_top.req.op;
        req_line[tn_tb_top.req.id] = line_of(tn_tb_top.req.addr);
        fill_beats[tn_tb_top.req.id] = '0;
        if (tn_tb_top.req.op == REQ_WRITE_BACK) tn_ref_model::count(EV_WRITEBACK);
        if (tn_tb_top.req.op == REQ_WRITE_CLEAN) tn_ref_model::count(EV_WRITECLEAN);
      end
      if (tn_tb_top.rdat_valid && req_op[tn_tb_top.rdat.id] inside {REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_UPGRADE}) begin
        fill_beats[tn_tb_top.rdat.id][tn_tb_top.rdat.beat] = 1'b1;
        if (fill_beats[tn_tb_top.rdat.id] == 2'b11) begin
          fill_waiting[req_line[tn_tb_top.rdat.id]] = 1;
          filled_at[req_line[tn_tb_top.rdat.id]] = cycle;
          fill_beats[tn_tb_top.rdat.id] = '0;
        end
      end
      if (tn_tb_top.snp_valid) snoop_at[tn_tb_top.snp.line] = cycle;
      if (tn_tb_top.snp_valid)
        tn_ref_model::count(tn_tb_top.snp.op == SNP_SHARED ? EV_SNP_SHARED :
                            tn_tb_top.snp.evict ? EV_SNP_INV_EVICT : EV_SNP_INV_PEER);
      if (tn_tb_top.srsp_valid) begin
        srsp_seen_t s;
        s.at = cycle;
        s.srsp = tn_tb_top.srsp;
        srsp_log.push_back(s);
        if (tn_tb_top.srsp.op == SRSP_SNOOP && tn_tb_top.srsp.data) tn_ref_model::count(EV_SNP_DATA);
        if (tn_tb_top.srsp.op == SRSP_FILL_ACK && fill_waiting.exists(tn_tb_top.srsp.line)) begin
          if (tn_tb_top.srsp.installed) tn_ref_model::count(EV_FILL);
          fill_waiting.delete(tn_tb_top.srsp.line);
        end
      end
      if (tn_tb_top.txn_rsp_valid)
        case (tn_tb_top.txn_rsp.kind)
          TRSP_BEGIN: if (tn_tb_top.txn_rsp.depth == 1) tn_ref_model::count(EV_TXN_BEGIN);
          TRSP_COMMIT: tn_ref_model::count(EV_TXN_COMMIT);
          TRSP_ABORT: begin
            abort_at.push_back(cycle);
            abort_cause.push_back(tn_tb_top.txn_rsp.cause);
            if (tn_tb_top.txn_rsp.cause inside {[CAUSE_CONFLICT : CAUSE_EXPLICIT]})
              tn_ref_model::count(event_e'(int'(EV_TXN_COMMIT) + int'(tn_tb_top.txn_rsp.cause)));
          end
          default: ;
        endcase
      if (tn_tb_top.ntc_valid) begin
        tn_ref_model::count(EV_NOTICE, $countones(tn_tb_top.ntc_mask));
        noticed |= tn_tb_top.ntc_mask;
        for (int i = 0; i < LqDepth; i++) if (tn_tb_top.ntc_mask[i]) notice_at[i] = cycle;
      end
      for (int src = 0; src < NumErrSrc; src++)
        if (tn_tb_top.u_cover.err_i[src].valid) err_log.push_back(tn_tb_top.u_cover.err_i[src]);
    end
  end

  // ===========================================================================
  // HELPERS
  // ===========================================================================
  // Every counter against the model, read while nothing moves
  task automatic compare_counters(string when);
    logic [31:0] value;
    int unsigned wrong;
    wrong = 0;
    `T.wait_quiet();
    for (int e = 0; e < int'(EV_COUNT); e++) begin
      event_e ev;
      ev = event_e'(e);
      `APB.read_counter(ev, value);
      checks++;
      if (value != 32'(tn_ref_model::ev_expected[e])) begin
        wrong++;
        fail($sformatf("%s: %s reads %0d, the model counts %0d", when, ev.name(), value,
                       tn_ref_model::ev_expected[e]));
      end
    end
    note($sformatf("%s: %0d of %0d counters differ from the model", when, wrong, int'(EV_COUNT)));
  endtask

  task automatic queue_pair(input logic [PaW-1:0] addr0, input logic [PaW-1:0] addr1);
    while (`CORE.free_count() < 4) @(posedge clk_i);
    void'(`CORE.load(0, addr0, SIZE_8));
    void'(`CORE.load(1, addr1, SIZE_8));
  endtask

  // ===========================================================================
  // COUNTER EXACTNESS
  // ===========================================================================
  // Both ports hit, miss and replay in the same cycles, then an install and a snoop look up the
  // signature close together. Each counter must hold the number of events, not of cycles.
  task automatic test_counter_exact();
    line_addr_t hot;
    line_addr_t lines[$];
    ld_kind_e kind;
    logic [63:0] data;
    int unsigned pairs;
    `T.reg_write(RegPfCtrl, PfOff);
    `L2.send_stall_pct = 0;
    `L2.interleave = 0;
    `CORE.retire_min = 1;
    `CORE.retire_max = 2;

    // Hits: both ports read one row every cycle
    hot = make_line(41000, 3);
    `T.load_wait(0, addr_of(hot), SIZE_8, kind, data);
    `T.wait_quiet();
    for (int i = 0; i < 200; i++) queue_pair(addr_of(hot) + 8 * (i % 4), addr_of(hot) + 8 * ((i + 1) % 4));
    `T.wait_quiet();

    // Misses: both ports miss in one cycle, on other banks
    for (int i = 0; i < 16; i++) lines.push_back(make_line(41100 + i, 16 + i));
    for (int i = 0; i < 8; i++) queue_pair(addr_of(lines[i]), addr_of(lines[i + 8]));
    `T.wait_quiet();
    compare_counters("after hits and misses");

    // Replays: sixteen misses hold every demand MSHR, then both ports replay together
    `L2.latency_min = 300;
    `L2.latency_max = 300;
    lines.delete();
    for (int i = 0; i < 18; i++) lines.push_back(make_line(41200 + i, 32 + i));
    for (int i = 0; i < 8; i++) queue_pair(addr_of(lines[i]), addr_of(lines[i + 8]));
    `T.cycles(30);
    pairs = `CORE.replay_count[RPL_MSHR_FULL];
    queue_pair(addr_of(lines[16]), addr_of(lines[17]));
    `T.wait_quiet();
    note($sformatf("%0d MSHR-full replays in %0d cycles with one", `CORE.replay_count[RPL_MSHR_FULL] - pairs,
                   `CORE.replay_cycles[RPL_MSHR_FULL]));
    check(`CORE.replay_count[RPL_MSHR_FULL] - pairs > `CORE.replay_cycles[RPL_MSHR_FULL],
          "the two ports never replayed with RPL_MSHR_FULL in the same cycle");
    `L2.latency_min = 15;
    `L2.latency_max = 60;
    compare_counters("after paired replays");

    signature_pairs();
    compare_counters("after signature lookups");
  endtask

  // Lines of several sets leave the cache as read-set victims. Each round installs one of them
  // again while a peer read snoops another, absent one, with the snoop moved a cycle later each
  // round, so that both look the signature up in one cycle in some round.
  task automatic signature_pairs();
    localparam int unsigned Rounds = 32;
    line_addr_t sets[Rounds + 1][$];
    line_addr_t gone_line[Rounds + 1];
    int unsigned present_mask;
    int gone;
    int unsigned shared_seen;
    txn_rsp_t rsp;
    `L2.snoop_s_pct = 100;
    `L2.latency_min = 40;
    `L2.latency_max = 40;
    `TXN.tbegin();
    for (int k = 0; k <= Rounds; k++) begin
      line_addr_t lines[$];
      `TXN.fill_over_set(64 + k, 42000 + 20 * k, lines, gone);
      foreach (lines[i]) void'(tn_ref_model::sig_lookup(lines[i]));
      if (gone < 0) begin
        fail($sformatf("set %0d: no notice showed which read-set line left", 64 + k));
        `TXN.cmd(TCMD_ABORT, rsp);
        return;
      end
      tn_ref_model::sig_insert(lines[gone]);
      sets[k] = lines;
      gone_line[k] = lines[gone];
    end

    shared_seen = 0;
    for (int k = 0; k < Rounds; k++) begin
      int tags[$];
      int lq_of[$];
      int load_tag;
      longint unsigned start;
      logic [LqDepth-1:0] squash;
      line_addr_t absent;
      line_addr_t set_lines[$];
      absent = gone_line[Rounds];
      set_lines = sets[k];

      // Parked loads on the present lines of the set tell which one the install evicts
      `CORE.park_next = 1;
      foreach (set_lines[i]) if (set_lines[i] != gone_line[k]) begin
        ld_kind_e kind;
        logic [63:0] data;
        `T.load_wait(i % 2, addr_of(set_lines[i]), SIZE_8, kind, data);
        lq_of.push_back(`CORE.lq_of_tag(`CORE.next_tag - 1));
        tags.push_back(i);
      end
      `CORE.park_next = 0;
      noticed = '0;

      start = cycle;
      load_tag = `CORE.load(k % 2, addr_of(gone_line[k]) + 8, SIZE_8);
      void'(`L2.submit(OP_PEER_READ, 1 + k % 3, absent, '0, '0));
      `L2.ops[`L2.ops.size() - 1].ready = start + 34 + k;
      while ((!`CORE.result_ready(load_tag) || `L2.busy_ops() != 0) && cycle - start < 2000) @(posedge clk_i);
      check(`CORE.result_ready(load_tag) && `CORE.result_kind[load_tag] == LD_HIT,
            $sformatf("round %0d: the load of the signature line %h did not return a HIT", k, gone_line[k]));
      `T.cycles(20);
      if (snoop_at.exists(absent) && filled_at.exists(gone_line[k]))
        note($sformatf("round %0d: SnpShared %0d cycles after the last fill beat", k,
                       longint'(snoop_at[absent]) - longint'(filled_at[gone_line[k]])));
      void'(tn_ref_model::sig_lookup(gone_line[k]));
      if (tn_ref_model::sig_lookup(absent)) shared_seen += `L2.snoop_shared_for.exists(absent) &&
                                                           `L2.snoop_shared_for[absent];
      gone = -1;
      foreach (lq_of[i]) if (lq_of[i] >= 0 && noticed[lq_of[i]]) gone = tags[i];
      check(gone >= 0, $sformatf("round %0d: no parked load was noticed after the install", k));
      if (gone >= 0) tn_ref_model::sig_insert(set_lines[gone]);
      squash = '0;
      foreach (lq_of[i]) if (lq_of[i] >= 0) squash[lq_of[i]] = 1'b1;
      `CORE.squash(squash);
      `T.cycles(12);
    end
    note($sformatf("signature hits expected %0d, inserts %0d", tn_ref_model::ev_expected[EV_SIG_HIT],
                   tn_ref_model::ev_expected[EV_SIG_INSERT]));
    check(shared_seen == Rounds, $sformatf("%0d of %0d SnpShared to an absent signature line were answered shared",
                                           shared_seen, Rounds));
    check(!`TXN.aborted_since(`TXN.last_begin()), "the transaction aborted during the signature rounds");
    `TXN.cmd(TCMD_ABORT, rsp);
    `T.cycles(30);
    `L2.latency_min = 15;
    `L2.latency_max = 60;
  endtask

  // ===========================================================================
  // UNCORRECTABLE ERRORS FOUND BY THE S AND M PIPES
  // ===========================================================================
  // Loads a line into a set of its own and returns the way it was installed in. A plain store
  // of a whole word makes it dirty.
  task automatic prepare_line(input line_addr_t line, input bit dirty, output way_t way);
    ld_kind_e kind;
    logic [63:0] data;
    int found;
    `T.load_wait(0, addr_of(line) + 56, SIZE_8, kind, data);
    check(kind == LD_HIT, $sformatf("fill of line %h answered %s", line, kind.name()));
    found = tn_inject_pkg::way_of(line_set(line));
    check(found >= 0, $sformatf("no install write seen for line %h", line));
    way = way_t'(found < 0 ? 0 : found);
    if (dirty) `T.st(addr_of(line) + 56, 8'hff);
    `T.wait_quiet();
  endtask

  // A plain load that has executed and stays unretired
  task automatic park_load(input line_addr_t line, input int unsigned word, output int lq);
    ld_kind_e kind;
    logic [63:0] data;
    `CORE.park_next = 1;
    `T.load_wait(1, addr_of(line) + 8 * word, SIZE_8, kind, data);
    `CORE.park_next = 0;
    lq = `CORE.lq_of_tag(`CORE.next_tag - 1);
    check(kind == LD_HIT && lq >= 0, $sformatf("the parked load of line %h answered %s", line, kind.name()));
    if (lq >= 0) notice_at[lq] = 0;
  endtask

  task automatic release_load(int lq);
    logic [LqDepth-1:0] mask;
    if (lq < 0) return;
    mask = '0;
    mask[lq] = 1'b1;
    `CORE.squash(mask);
    `T.cycles(12);
  endtask

  // Flips the codeword of one word of a line; the injector applies it at the next edge
  task automatic inject(input line_addr_t line, input way_t way, input int unsigned word, input int unsigned bits);
    tn_inject_pkg::flip_word(line, way, word, bits);
    while (!tn_inject_pkg::idle()) @(posedge clk_i);
    @(posedge clk_i);
  endtask

  task automatic expect_notice(input int lq, input longint unsigned since, input string what);
    longint unsigned start;
    start = cycle;
    while (lq >= 0 && notice_at[lq] < since && cycle - start < 300) @(posedge clk_i);
    check(lq >= 0 && notice_at[lq] >= since, $sformatf("%s: the executed load of the line got no notice", what));
  endtask

  // The notice goes out in the cycle the error is found, and the ABORT follows in the next
  task automatic expect_notice_with_abort(input int lq, input longint unsigned since, input longint unsigned at,
                                          input string what);
    expect_notice(lq, since, what);
    if (lq >= 0 && at != 0 && notice_at[lq] >= since)
      check(notice_at[lq] + 4 >= at && notice_at[lq] <= at + 4,
            $sformatf("%s: notice at cycle %0d and ABORT at cycle %0d are more than four cycles apart", what,
                      notice_at[lq], at));
  endtask

  // The first abort after a cycle, with the cycle it was seen in
  task automatic expect_abort_after(input longint unsigned since, input cause_e cause, input string what,
                                    output longint unsigned at);
    longint unsigned start;
    int found;
    start = cycle;
    found = -1;
    at = 0;
    while (found < 0 && cycle - start < 1000) begin
      foreach (abort_at[i]) if (found < 0 && abort_at[i] >= since) found = i;
      if (found < 0) @(posedge clk_i);
    end
    if (found < 0) begin
      fail($sformatf("%s: no abort with cause %s", what, cause.name()));
      return;
    end
    at = abort_at[found];
    check(abort_cause[found] == cause, $sformatf("%s: abort cause %s, expected %s", what,
                                                 abort_cause[found].name(), cause.name()));
  endtask

  function automatic bit aborted_after(longint unsigned since);
    foreach (abort_at[i]) if (abort_at[i] >= since) return 1;
    return 0;
  endfunction

  // ERR_ECC_UNCORR in the log with the line's address, EV_ECC_UNCORR moved; the log is cleared
  task automatic expect_uncorr_logged(input line_addr_t line, input logic [31:0] ecc_before, input string what);
    logic [31:0] log;
    logic [31:0] lo;
    logic [31:0] hi;
    logic [31:0] now;
    logic [PaW-1:0] addr;
    `T.cycles(4);
    `T.reg_read(RegErrLog, log);
    check(log[0] && log[12:8] == 5'(ERR_ECC_UNCORR), $sformatf("%s: ERR_LOG reads %h, expected ERR_ECC_UNCORR",
                                                               what, log));
    `T.reg_read(RegErrAddrLo, lo);
    `T.reg_read(RegErrAddrHi, hi);
    addr = {hi[15:0], lo};
    check(line_of(addr) == line, $sformatf("%s: ERR_ADDR holds %h, expected an address in line %h", what, addr, line));
    `T.counter(EV_ECC_UNCORR, now);
    check(now > ecc_before, $sformatf("%s: EV_ECC_UNCORR did not move", what));
    `T.reg_write(RegErrLog, 32'h1);
  endtask

  task automatic expect_poison(input line_addr_t line, input int unsigned word, input string what);
    ld_kind_e kind;
    logic [63:0] data;
    int tag;
    `T.load_wait(0, addr_of(line) + 8 * word, SIZE_8, kind, data);
    tag = `CORE.next_tag - 1;
    check(kind == LD_ERROR && `CORE.result_err[tag] == LDERR_POISON,
          $sformatf("%s: the next load of the line answered %s %s, expected ERROR LDERR_POISON", what, kind.name(),
                    `CORE.result_err.exists(tag) ? `CORE.result_err[tag].name() : "-"));
  endtask

  task automatic uncorr_setup();
    `T.expect_clean_log = 0;
    `T.reg_write(RegPfCtrl, PfOff);
    `L2.send_stall_pct = 0;
    `CORE.allow_poison = 1;
    `CORE.allow_uncorr = 1;
    check(tn_inject_pkg::injectors == NumTagCopies + NumBanks,
          $sformatf("%0d RAM injectors found their role, expected %0d", tn_inject_pkg::injectors,
                    NumTagCopies + NumBanks));
  endtask

  task automatic read_set_line(input line_addr_t line);
    ld_kind_e kind;
    `TXN.tbegin();
    `TXN.txn_load(0, addr_of(line), kind);
    check(kind == LD_HIT, $sformatf("the transactional load of line %h answered %s", line, kind.name()));
    `TXN.settle();
  endtask

  task automatic after_abort();
    `T.cycles(20);
    check(!`CORE.aborted_wait, "the abort was not acknowledged");
  endtask

  // Scrub: a corrected load of word 1 asks for a scrub of its row, and the scrub finds
  // word 2 uncorrectable in a read-set line
  task automatic test_uncorr_scrub();
    line_addr_t line;
    way_t way;
    int lq;
    int tag;
    longint unsigned start;
    longint unsigned at;
    logic [31:0] ecc_before;
    uncorr_setup();
    `T.reg_write(RegCtrl, 32'h1);
    line = make_line(43000, 80);
    prepare_line(line, 0, way);
    read_set_line(line);
    park_load(line, 5, lq);
    `T.counter(EV_ECC_UNCORR, ecc_before);
    tn_ref_model::uncorr_seen = 1;
    inject(line, way, 1, 1);
    inject(line, way, 2, 2);
    start = cycle;
    tag = `CORE.load(0, addr_of(line) + 8, SIZE_8);
    while (!`CORE.result_ready(tag)) @(posedge clk_i);
    check(`CORE.result_kind[tag] == LD_HIT && `CORE.result_latency[tag] == 4,
          $sformatf("scrub: the load of the word with one flipped bit answered %s after %0d cycles, expected a corrected HIT",
                    `CORE.result_kind[tag].name(), `CORE.result_latency[tag]));
    expect_abort_after(start, CAUSE_UNCORR, "scrub", at);
    expect_notice_with_abort(lq, start, at, "scrub");
    after_abort();
    expect_uncorr_logged(line, ecc_before, "scrub");
    release_load(lq);
    expect_poison(line, 3, "scrub");
    `T.wait_quiet();
  endtask

  // Snoop data: a peer read of a dirty read-set line reads the uncorrectable word. The abort must
  // come no later than the snoop's response, and the data leaves poisoned.
  task automatic test_uncorr_snoop();
    line_addr_t line;
    way_t way;
    int lq;
    int unsigned tag;
    int snoop_id;
    longint unsigned start;
    longint unsigned at;
    longint unsigned answered;
    logic [31:0] ecc_before;
    uncorr_setup();
    line = make_line(43100, 81);
    prepare_line(line, 1, way);
    read_set_line(line);
    park_load(line, 5, lq);
    `T.counter(EV_ECC_UNCORR, ecc_before);
    tn_ref_model::uncorr_seen = 1;
    inject(line, way, 2, 2);
    start = cycle;
    tag = `L2.submit(OP_PEER_READ, 2, line, '0, '0);
    `L2.ops[`L2.ops.size() - 1].ready = cycle;
    snoop_id = -1;
    while (!`L2.op_done(tag) && cycle - start < 1000) begin
      foreach (`L2.ops[i]) if (`L2.ops[i].tag == tag && `L2.ops[i].snp_sent != 0) snoop_id = `L2.ops[i].snp_id;
      @(posedge clk_i);
    end
    check(`L2.op_done(tag) && snoop_id >= 0, "snoop: the peer read did not snoop this L1 and finish");
    answered = 0;
    foreach (srsp_log[i])
      if (answered == 0 && srsp_log[i].at >= start && srsp_log[i].srsp.op == SRSP_SNOOP &&
          srsp_log[i].srsp.snp_id == SnpIdW'(snoop_id)) begin
        answered = srsp_log[i].at;
        check(srsp_log[i].srsp.data, "snoop: the SnpShared to a dirty line was answered without data");
      end
    expect_abort_after(start, CAUSE_UNCORR, "snoop", at);
    check(answered != 0 && at != 0 && at <= answered,
          $sformatf("snoop: ABORT at cycle %0d, snoop response at cycle %0d", at, answered));
    check(`L2.poison_lines.exists(line), "snoop: the snoop data left without the poison bit");
    expect_notice_with_abort(lq, start, at, "snoop");
    after_abort();
    expect_uncorr_logged(line, ecc_before, "snoop");
    release_load(lq);
    expect_poison(line, 3, "snoop");
    `T.wait_quiet();
  endtask

  // Dirty victim: the line is the only read-set way of a set whose other ways are W, so the
  // next fill evicts it and its WriteBack reads the uncorrectable word
  task automatic test_uncorr_victim();
    line_addr_t line;
    line_addr_t others[$];
    way_t way;
    int lq;
    longint unsigned start;
    longint unsigned at;
    logic [31:0] ecc_before;
    ld_kind_e kind;
    logic [63:0] data;
    uncorr_setup();
    `L2.grant_shared_pct = 0;
    line = make_line(43200, 82);
    prepare_line(line, 1, way);
    for (int i = 1; i < NumWays; i++) others.push_back(make_line(43200 + i, 82));
    `T.sweep(others);
    `T.wait_quiet();
    read_set_line(line);
    foreach (others[i]) `T.st(addr_of(others[i]) + 8, 8'hff, 1);
    `T.wait_quiet();
    park_load(line, 5, lq);
    `T.counter(EV_ECC_UNCORR, ecc_before);
    tn_ref_model::uncorr_seen = 1;
    inject(line, way, 2, 2);
    start = cycle;
    `T.load_wait(0, addr_of(make_line(43300, 82)), SIZE_8, kind, data);
    expect_abort_after(start, CAUSE_UNCORR, "victim", at);
    expect_notice(lq, start, "victim");
    after_abort();
    release_load(lq);
    `T.wait_quiet();
    check(`L2.poison_lines.exists(line), "victim: the WriteBack of the line left without the poison bit");
    expect_uncorr_logged(line, ecc_before, "victim");
    expect_poison(line, 3, "victim");
    `L2.grant_shared_pct = 30;
    `T.wait_quiet();
  endtask

  // Clean-before-write: the first transactional store to a dirty line reads the old line for its
  // WriteClean and finds the uncorrectable word. The line is W from that store on.
  task automatic test_uncorr_clean();
    line_addr_t line;
    way_t way;
    int lq;
    longint unsigned start;
    longint unsigned at;
    logic [31:0] ecc_before;
    uncorr_setup();
    line = make_line(43700, 87);
    prepare_line(line, 1, way);
    `TXN.tbegin();
    park_load(line, 5, lq);
    `T.counter(EV_ECC_UNCORR, ecc_before);
    tn_ref_model::uncorr_seen = 1;
    inject(line, way, 2, 2);
    start = cycle;
    `T.st(addr_of(line), 8'hff, 1);
    expect_abort_after(start, CAUSE_UNCORR, "clean", at);
    expect_notice_with_abort(lq, start, at, "clean");
    after_abort();
    release_load(lq);
    `T.wait_quiet();
    check(`L2.writecleans_seen != 0 && `L2.poison_lines.exists(line),
          "clean: no WriteClean of the line left with the poison bit");
    expect_uncorr_logged(line, ecc_before, "clean");
    expect_poison(line, 3, "clean");
    `T.wait_quiet();
  endtask

  // Store drain: a plain partial store into the uncorrectable word of a read-set line
  task automatic test_uncorr_drain();
    line_addr_t line;
    way_t way;
    int lq;
    longint unsigned start;
    longint unsigned at;
    logic [31:0] ecc_before;
    uncorr_setup();
    line = make_line(43400, 83);
    prepare_line(line, 0, way);
    read_set_line(line);
    park_load(line, 5, lq);
    `T.counter(EV_ECC_UNCORR, ecc_before);
    tn_ref_model::uncorr_seen = 1;
    inject(line, way, 2, 2);
    start = cycle;
    `T.st(addr_of(line) + 16, 8'h0f);
    expect_abort_after(start, CAUSE_UNCORR, "drain", at);
    expect_notice_with_abort(lq, start, at, "drain");
    after_abort();
    expect_uncorr_logged(line, ecc_before, "drain");
    release_load(lq);
    expect_poison(line, 3, "drain");
    `T.wait_quiet();
  endtask

  // Write set: a second transactional store, partial, into the uncorrectable word of a W line.
  // The abort invalidates the line, so a later load sees the data from before the transaction.
  task automatic test_uncorr_write_set();
    line_addr_t line;
    way_t way;
    int lq;
    longint unsigned start;
    longint unsigned at;
    logic [31:0] ecc_before;
    ld_kind_e kind;
    logic [63:0] data;
    uncorr_setup();
    line = make_line(43500, 84);
    prepare_line(line, 0, way);
    `TXN.tbegin();
    `T.st(addr_of(line), 8'hff, 1);
    `T.wait_quiet();
    park_load(line, 5, lq);
    `T.counter(EV_ECC_UNCORR, ecc_before);
    tn_ref_model::uncorr_seen = 1;
    inject(line, way, 2, 2);
    start = cycle;
    `T.st(addr_of(line) + 16, 8'h0f, 1);
    expect_abort_after(start, CAUSE_UNCORR, "write set", at);
    expect_notice_with_abort(lq, start, at, "write set");
    after_abort();
    expect_uncorr_logged(line, ecc_before, "write set");
    release_load(lq);
    check(!`L2.poison_lines.exists(line), "write set: poisoned data of the line reached the L2");
    `T.load_wait(0, addr_of(line) + 16, SIZE_8, kind, data);
    check(kind == LD_HIT, $sformatf("write set: the load after the abort answered %s", kind.name()));
    `T.wait_quiet();
  endtask

  // Plain line in a running transaction: the scrub finds the error, the line is poisoned and the
  // transaction still commits
  task automatic test_uncorr_plain();
    line_addr_t line;
    line_addr_t other;
    way_t way;
    int lq;
    int tag;
    longint unsigned start;
    logic [31:0] ecc_before;
    txn_rsp_t rsp;
    ld_kind_e kind;
    uncorr_setup();
    `T.reg_write(RegCtrl, 32'h1);
    line = make_line(43600, 85);
    other = make_line(43601, 86);
    prepare_line(line, 0, way);
    `TXN.tbegin();
    `TXN.txn_load(1, addr_of(other), kind);
    `TXN.settle();
    park_load(line, 5, lq);
    `T.counter(EV_ECC_UNCORR, ecc_before);
    inject(line, way, 1, 1);
    inject(line, way, 2, 2);
    start = cycle;
    tag = `CORE.load(0, addr_of(line) + 8, SIZE_8);
    while (!`CORE.result_ready(tag)) @(posedge clk_i);
    check(`CORE.result_kind[tag] == LD_HIT && `CORE.result_latency[tag] == 4,
          $sformatf("plain: the load of the word with one flipped bit answered %s after %0d cycles",
                    `CORE.result_kind[tag].name(), `CORE.result_latency[tag]));
    expect_notice(lq, start, "plain");
    `T.cycles(20);
    check(!aborted_after(start), "plain: an error in a line outside the read and write sets aborted the transaction");
    expect_uncorr_logged(line, ecc_before, "plain");
    release_load(lq);
    expect_poison(line, 3, "plain");
    `TXN.tend(rsp);
    check(rsp.kind == TRSP_COMMIT, $sformatf("plain: the transaction answered %s %s", rsp.kind.name(),
                                             rsp.cause.name()));
    `T.wait_quiet();
  endtask

  // ===========================================================================
  // TAG PARITY IN EVERY COPY
  // ===========================================================================
  task automatic inject_tag(input line_addr_t line, input way_t way, input logic [3:0] copies);
    for (int c = 0; c < NumTagCopies; c++) if (copies[c]) tn_inject_pkg::flip_tag(c, line_set(line), way);
    while (!tn_inject_pkg::idle()) @(posedge clk_i);
    @(posedge clk_i);
  endtask

  task automatic log_clear();
    `T.reg_write(RegErrLog, 32'h1);
    err_log.delete();
  endtask

  // Every copy is repaired from the others. Copies 0 and 1 are found by the load port that reads
  // them, copy 2 by a snoop in the S pipe and copy 3 by an install into the set in the M pipe.
  task automatic test_tag_copy_repair();
    ld_kind_e kind;
    logic [63:0] data;
    logic [31:0] repairs_before;
    logic [31:0] repairs;
    logic [31:0] log;
    int unsigned tag_replays;
    int tag;
    `T.reg_write(RegPfCtrl, PfOff);
    `L2.send_stall_pct = 0;
    `L2.snoop_s_pct = 100;
    for (int copy = 0; copy < NumTagCopies; copy++) begin
      line_addr_t line;
      line_addr_t lines[$];
      way_t way;
      string what;
      what = $sformatf("copy %0d", copy);
      line = make_line(44000 + 16 * copy, 88 + copy);
      prepare_line(line, copy == 2, way);
      `T.counter(EV_TAG_REPAIR, repairs_before);
      inject_tag(line, way, 4'(1 << copy));
      tag_replays = `CORE.replay_count[RPL_TAG];
      case (copy)
        0, 1: begin
          tag = `CORE.load(copy, addr_of(line) + 16, SIZE_8);
          while (!`CORE.result_ready(tag)) @(posedge clk_i);
          check(`CORE.result_kind[tag] == LD_HIT, $sformatf("%s: the load through the bad copy answered %s", what,
                                                            `CORE.result_kind[tag].name()));
          check(`CORE.replay_count[RPL_TAG] > tag_replays,
                $sformatf("%s: a load on port %0d through the bad copy gave no RPL_TAG", what, copy));
        end
        2: begin
          int unsigned snoop;
          snoop = `L2.submit(OP_PEER_READ, 1, line, '0, '0);
          while (!`L2.op_done(snoop)) @(posedge clk_i);
        end
        default: begin
          lines.push_back(make_line(44100, 88 + copy));
          `T.sweep(lines);
        end
      endcase
      `T.wait_quiet();
      `T.counter(EV_TAG_REPAIR, repairs);
      check(repairs - repairs_before == 1, $sformatf("%s: EV_TAG_REPAIR moved by %0d, expected 1", what,
                                                      repairs - repairs_before));
      tag_replays = `CORE.replay_count[RPL_TAG];
      lines.delete();
      lines.push_back(line);
      for (int p = 0; p < 2; p++) begin
        `T.load_wait(p, addr_of(line) + 8 * (p + 2), SIZE_8, kind, data);
        check(kind == LD_HIT, $sformatf("%s: port %0d load after the repair answered %s", what, p, kind.name()));
      end
      check(`CORE.replay_count[RPL_TAG] == tag_replays, $sformatf("%s: RPL_TAG after the repair", what));
      `T.reg_read(RegErrLog, log);
      check(!log[0], $sformatf("%s: a repaired tag was logged as an error (ERR_LOG %h)", what, log));
    end
  endtask

  // No good copy left. The way is invalidated, the executed load of the line is noticed and a
  // later load fetches the line again. A dirty line's data is lost and reported, and a read-set
  // or write-set line aborts the transaction with cause uncorrectable.
  task automatic test_tag_lost(bit dirty, bit in_txn);
    int unsigned rounds;
    `T.expect_clean_log = 0;
    `T.reg_write(RegPfCtrl, PfOff);
    `L2.send_stall_pct = 0;
    `CORE.allow_poison = 0;
    rounds = in_txn ? 2 : 1;
    for (int round = 0; round < rounds; round++) begin
      line_addr_t line;
      way_t way;
      int lq;
      int tag;
      longint unsigned start;
      longint unsigned at;
      logic [31:0] count;
      string what;
      bit lost_seen;
      bit dirty_seen;
      ld_kind_e kind;
      what = in_txn ? (round == 0 ? "read-set line" : "write-set line") : (dirty ? "dirty line" : "clean line");
      line = make_line(44200 + 16 * round + 64 * dirty + 128 * in_txn, 96 + round + 2 * dirty + 4 * in_txn);
      prepare_line(line, dirty, way);
      if (in_txn && round == 0) read_set_line(line);
      if (in_txn && round == 1) begin
        `TXN.tbegin();
        `T.st(addr_of(line) + 24, 8'hff, 1);
        `T.wait_quiet();
      end
      park_load(line, 5, lq);
      log_clear();
      if (in_txn) tn_ref_model::uncorr_seen = 1;
      inject_tag(line, way, 4'b1111);
      start = cycle;
      tag = `CORE.load(0, addr_of(line) + 16, SIZE_8);
      while (!`CORE.result_ready(tag) && cycle - start < 3000) @(posedge clk_i);
      check(`CORE.result_ready(tag) && `CORE.result_kind[tag] == LD_HIT,
            $sformatf("%s: the load after the lost tag did not return a HIT", what));
      if (dirty) tn_ref_model::dirty_lost(line);
      expect_notice(lq, start, what);
      if (in_txn) begin
        expect_abort_after(start, CAUSE_UNCORR, what, at);
        after_abort();
      end else check(!aborted_after(start), $sformatf("%s: an abort with no transaction", what));
      release_load(lq);
      `T.wait_quiet();
      lost_seen = 0;
      dirty_seen = 0;
      foreach (err_log[i]) begin
        if (err_log[i].cause == ERR_TAG_LOST) lost_seen = 1;
        if (err_log[i].cause == ERR_DIRTY_LOST) dirty_seen = 1;
      end
      check(lost_seen, $sformatf("%s: no ERR_TAG_LOST was reported", what));
      check(dirty_seen == dirty, $sformatf("%s: ERR_DIRTY_LOST %s", what, dirty ? "was not reported" :
                                           "was reported for a clean line"));
      `T.reg_read(RegErrLog, count);
      check(count[0] && count[12:8] inside {5'(ERR_TAG_LOST), 5'(ERR_DIRTY_LOST)},
            $sformatf("%s: ERR_LOG reads %h, expected ERR_TAG_LOST or ERR_DIRTY_LOST", what, count));
      `T.reg_read(RegErrCount, count);
      check(count == 32'(1 + dirty), $sformatf("%s: ERR_COUNT reads %0d, expected %0d", what, count, 1 + dirty));
      log_clear();

      // The line comes back from the L2 on both ports, without the lost store of word 7
      for (int p = 0; p < 2; p++) begin
        logic [63:0] data;
        `T.load_wait(p, addr_of(line) + (p == 0 ? 56 : 8), SIZE_8, kind, data);
        check(kind == LD_HIT, $sformatf("%s: port %0d load after the loss answered %s", what, p, kind.name()));
      end
    end
  endtask

  // ===========================================================================
  // STATE LEFT FROM BEFORE A RESET
  // ===========================================================================
  // Misses wait on MSHRs and on fill buffer slots that hold a first beat when reset comes. In the
  // first cycle after reset the same LQ ids load the same lines on both ports. Each must miss,
  // and return only after its own fill has arrived after the reset.
  task automatic test_reset_stale_state();
    localparam int unsigned Loads = 16;
    line_addr_t lines[$];
    int unsigned ids[$];
    int tags[$];
    longint unsigned released;
    longint unsigned first_ready;
    int unsigned waiting;
    int unsigned started;
    logic [31:0] log;
    `T.reg_write(RegPfCtrl, PfOff);
    `L2.send_stall_pct = 0;
    for (int round = 0; round < 3; round++) begin
      lines.delete();
      ids.delete();
      tags.delete();
      for (int i = 0; i < Loads; i++) lines.push_back(make_line(45000 + 32 * round + i, 16 * round + i));

      // Misses in flight, eight of them with a first beat in a fill buffer slot
      `L2.latency_min = 20;
      `L2.latency_max = 40;
      `L2.hold_second_beats = round != 2;
      for (int i = 0; i < Loads; i++) begin
        int tag;
        tag = `CORE.load(i % 2, addr_of(lines[i]) + 8 * (i % 8), SIZE_8);
        ids.push_back(int'(`CORE.lq_of_tag(tag)));
      end
      `T.cycles(30 + 10 * round);
      for (int c = 0; c < 200; c++) begin
        started = 0;
        foreach (`L2.rdat_jobs[k]) if (`L2.rdat_jobs[k].started) started++;
        if (round == 2 || started >= RdatCredits) break;
        @(posedge clk_i);
      end
      waiting = `CORE.in_flight();
      note($sformatf("round %0d: reset with %0d loads waiting and %0d fills started", round, waiting, started));
      check(waiting != 0, $sformatf("round %0d: no load waited on a miss when reset came", round));
      if (round != 2) check(started != 0, $sformatf("round %0d: no fill had started when reset came", round));

      // Reset, with the same LQ ids and lines queued for the first cycle after it
      @(negedge clk_i);
      `T.rst_no = 1'b0;
      tn_ref_model::dut_reset();
      `T.cycles(3);
      `L2.hold_second_beats = 0;
      for (int i = 0; i < Loads; i++)
        tags.push_back(`CORE.load(i % 2, addr_of(lines[i]) + 8 * ((i + 3) % 8), SIZE_8, 0, 0, 0, '0,
                                  ids[i] >= 0 ? ids[i] : -1));
      @(negedge clk_i);
      `T.rst_no = 1'b1;
      released = cycle;
      first_ready = 0;
      while (first_ready == 0 && cycle - released < 50) begin
        @(posedge clk_i);
        if (tn_tb_top.ld_req_ready[0]) begin
          first_ready = cycle;
          check(tn_tb_top.ld_req_valid == 2'b11 && tn_tb_top.ld_req_ready == 2'b11,
                $sformatf("round %0d: the first loads after reset were not taken in the first ready cycle", round));
        end
      end
      check(first_ready != 0, $sformatf("round %0d: load port 0 never ready after reset", round));
      `T.wait_link();
      foreach (tags[i]) begin
        int lq;
        longint unsigned start;
        start = cycle;
        while (!`CORE.result_ready(tags[i]) && cycle - start < 3000) @(posedge clk_i);
        check(`CORE.result_ready(tags[i]) && `CORE.result_kind[tags[i]] == LD_HIT,
              $sformatf("round %0d: load %0d after reset did not return a HIT", round, i));
      end
      `T.wait_quiet();
      foreach (tags[i]) begin
        longint unsigned answered;
        answered = ids[i] >= 0 ? `CORE.lq[ids[i]].answered : 0;
        check(`CORE.result_latency[tags[i]] > 3,
              $sformatf("round %0d: load %0d of line %h hit in %0d cycles although every line is invalid after reset",
                        round, i, lines[i], `CORE.result_latency[tags[i]]));
        check(filled_at.exists(lines[i]) && filled_at[lines[i]] > released && answered > filled_at[lines[i]],
              $sformatf("round %0d: load %0d of line %h answered at cycle %0d, before its fill after the reset",
                        round, i, lines[i], answered));
      end
      check(`CORE.misses != 0, "no load missed");
      `T.reg_read(RegErrLog, log);
      check(!log[0], $sformatf("round %0d: ERR_LOG reads %h after the loads that followed reset", round, log));
    end
  endtask

endmodule
