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
  localparam logic [ApbAddrW-1:0] RegErrInj = 12'h008;
  localparam logic [ApbAddrW-1:0] RegErrLog = 12'h020;
  localparam logic [ApbAddrW-1:0] RegErrAddrLo = 12'h024;
  localparam logic [ApbAddrW-1:0] RegErrAddrHi = 12'h028;
  localparam logic [ApbAddrW-1:0] RegErrCount = 12'h02C;
  localparam logic [31:0] PfOff = 32'h0008_0420;

  // One process a test, so that each test's tasks are expanded in its own process
  `define TN_ERR_TEST(NAME, BODY) \
    initial begin \
      wait (`T.go); \
      if (`T.test_name == NAME) begin \
        `T.claimed = 1; \
        BODY; \
        `T.test_done = 1; \
      end \
    end

  `TN_ERR_TEST("counter_exact", test_counter_exact())

  // ===========================================================================
  // PORT MONITOR
  // ===========================================================================
  // Counts the events that the ports show into the reference model. A HIT that wakes a load
  // after its MISS is the end of a miss, not a hit, so only first answers count as hits.
  longint unsigned first_due[NumLdPorts][$];
  req_op_e     req_op[32];
  line_addr_t  req_line[32];
  longint unsigned snoop_at[line_addr_t];  // last SNP to the line
  longint unsigned filled_at[line_addr_t];  // last fill beat of the line
  logic [1:0]  fill_beats[32];
  int unsigned notice_cycles;
  int unsigned notice_bits;

  // Every SRSP and transaction response, for ordering checks
  typedef struct {
    longint unsigned at;
    fab_srsp_t       srsp;
  } srsp_seen_t;

  srsp_seen_t      srsp_log[$];
  longint unsigned abort_at[$];
  cause_e          abort_cause[$];
  logic [LqDepth-1:0] noticed;  // LQ ids named by a notice since the last clear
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
            if (tn_tb_top.ld_rsp[p].replay != RPL_NONE)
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
          tn_ref_model::count(EV_FILL);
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
        tn_ref_model::count(EV_NOTICE);
        notice_cycles++;
        notice_bits += $countones(tn_tb_top.ntc_mask);
        noticed |= tn_tb_top.ntc_mask;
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
    if (notice_bits != notice_cycles)
      note($sformatf("%s: %0d notice cycles named %0d loads; EV_NOTICE is expected per cycle", when,
                     notice_cycles, notice_bits));
    for (int e = 0; e < int'(EV_COUNT); e++) begin
      `APB.read_counter(event_e'(e), value);
      checks++;
      if (value != 32'(tn_ref_model::ev_expected[e])) begin
        wrong++;
        fail($sformatf("%s: %s reads %0d, the model counts %0d", when, event_e'(e).name(), value,
                       tn_ref_model::ev_expected[e]));
      end
      `T.cycles(1);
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
      int snoop_tag;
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
      snoop_tag = `L2.submit(OP_PEER_READ, 1 + k % 3, absent, '0, '0);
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

endmodule
