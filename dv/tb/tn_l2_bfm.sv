module tn_l2_bfm
  import tn_pkg::*;
  import tn_tb_pkg::*;
(
  input  logic      clk_i,
  input  logic      rst_ni,

  // FROM THE L1
  input  logic      req_valid_i,
  input  fab_req_t  req_i,
  output logic      req_credit_o,
  input  logic      wdat_valid_i,
  input  fab_wdat_t wdat_i,
  output logic      wdat_credit_o,
  input  logic      srsp_valid_i,
  input  fab_srsp_t srsp_i,
  output logic      srsp_credit_o,

  // TO THE L1
  output logic      snp_valid_o,
  output fab_snp_t  snp_o,
  input  logic      snp_credit_i,
  output logic      rsp_valid_o,
  output fab_rsp_t  rsp_o,
  input  logic      rsp_credit_i,
  output logic      rdat_valid_o,
  output fab_rdat_t rdat_o,
  input  logic      rdat_credit_i
);

  // ===========================================================================
  // KNOBS
  // ===========================================================================
  int unsigned latency_min = 15;
  int unsigned latency_max = 60;
  int unsigned credit_stall_pct = 20;  // REQ, WDAT and SRSP credit grants
  int unsigned req_stall_pct = 20;
  int unsigned send_stall_pct = 10;  // SNP, RSP and RDAT sends
  int unsigned grant_shared_pct = 30;  // ReadShared answered S with no peer copy
  int unsigned grant_modified_pct = 30;  // ReadUnique answered M
  int unsigned snoop_s_pct = 20;  // SnpShared to an S copy on a peer read
  bit          snoop_unlisted = 0;  // snoop this L1 even where it is not listed
  bit          interleave = 1;
  int unsigned evict_pct = 0;  // L2 evictions per thousand cycles
  int unsigned peer_ready_min = 2;  // cycles from a submit to its serialization
  int unsigned peer_ready_max = 8;
  bit          poison_lines[line_addr_t];
  bit          quiet_checks = 0;  // bad-input tests send what the checks would refuse
  bit          hold_notice_acks = 0;  // a notice acknowledgement at the head of RSP waits
  bit          acks_at_latency = 0;  // notices and clears are answered after a latency drawn as for reads
  longint unsigned hold_reads[line_addr_t];  // reads of the line from this L1 are served from this cycle on

  // MARK KNOBS
  bit           early_marked_apply = 0;  // marked notices and WriteBacks skip the wait for earlier snoops
  bit           early_clear_ack = 0;  // RSP_CLEAR_ACK as soon as the clear is taken
  bit           drop_dropped_marks = 0;  // a WriteBack dropped after a snoop sets no marks
  bit           peer_e_when_marked = 0;  // a peer read of a marked, unlisted line is granted E
  bit           skip_marked_snoops = 0;  // no SnpInvalid for a marked line this L1 is not listed for
  thread_mask_t snoop_marks_next = '0;  // added to the next snoop sent
  thread_mask_t answer_marks_next = '0;  // added to the next read answer formed
  thread_mask_t split_marks_next = '0;  // flips marks on the second beat of the next answer
  bit           hold_snoops = 0;  // serialized snoops stay queued
  bit           hold_snoop_answers = 0;  // answered snoops stay open at the L2
  bit           hold_marked_apply = 0;  // marked notices and WriteBacks wait, without holding their line
  bit           hold_clear_acks = 0;

  localparam int unsigned CreditMax = 16;
  localparam int unsigned SnpCredits = SnpQDepth;
  localparam int unsigned RspCredits = RspQDepth;
  localparam int unsigned RdatCreditsL1 = RdatCredits;



  typedef struct {
    int unsigned     tag;
    l2_op_e        kind;
    op_state_e       state;
    int unsigned     agent;
    logic [FabIdW-1:0] id;
    logic [PaW-1:0]  addr;
    logic [7:0]      be;
    bit              keep;
    line_data_t      data;
    logic [63:0]     mask;
    bit              poison;
    int unsigned     beats;
    int unsigned     beats_needed;
    longint unsigned ready;
    longint unsigned taken;  // cycle the L2 took the request
    int unsigned     snp_id;
    longint unsigned snp_sent;
    bit              snp_data;
    bit              snp_shared;
    bit              snp_answered;
    int unsigned     snp_beats;
    thread_mask_t    marks;  // WriteBack marks
    longint unsigned formed;  // cycle the read answer was formed
  } op_t;

  typedef struct {
    fab_rdat_t       head;
    line_data_t      data;
    bit              two;
    bit              started;
    int unsigned     sent;
    bit              first_beat;
    bit              bad;  // answer that the L1 must drop; its id stays busy
    longint unsigned hold_until;  // second beat not before this cycle
    bit              grant_after_first;
    thread_mask_t    split;  // marks of the second beat differ by these
  } rdat_job_t;

  typedef struct {
    line_addr_t      line;
    thread_mask_t    marks;
    logic [NtcIdW-1:0] id;
    longint unsigned taken;
    longint unsigned ready;  // not applied before this cycle
  } marked_notice_t;

  // ===========================================================================
  // STATE
  // ===========================================================================
  line_data_t mem[line_addr_t];
  mesi_e      dut_state[line_addr_t];
  logic [3:0] peer_has[line_addr_t];
  op_t        ops[$];
  int unsigned next_tag;
  bit         done_tags[int unsigned];
  bit         id_busy[32];
  bit         snp_busy[64];
  bit         notice_busy[8];

  fab_snp_t   snp_queue[$];
  fab_rsp_t   rsp_queue[$];
  rdat_job_t  rdat_jobs[$];
  fab_rdat_t  raw_rdat[$];  // bad input, sent as it is
  fab_rsp_t   raw_rsp[$];
  fab_snp_t   raw_snp[$];  // sent back to back, with or without credit
  fab_rdat_t  dup_rdat[$];
  int unsigned beyond_credit;
  bit          dup_next_beat;
  bit          bad_state_next;
  line_addr_t notice_line[8];
  fab_rdat_t   free_rdat[$];  // bad input, sent with or without credit
  bit          hold_second_beats;
  bit          hold_writes;  // WriteBacks and WriteCleans wait, without holding their line
  int unsigned snoop_data_dropped;
  bit          grant_in_upgrade_data;  // a GRANT after the first beat of an Upgrade answered with data
  bit          wrong_unc_beat_next;  // the next ReadUncached answer starts with a beat of the wrong number
  int unsigned writebacks_kept;
  int unsigned notices_for[line_addr_t];  // victim notices seen, per line
  bit          fill_installed[line_addr_t];  // installed flag of the last fill acknowledgement
  bit          snoop_shared_for[line_addr_t];  // shared flag of the last snoop response
  line_addr_t  last_kept_line;

  // MARKS OF THIS L1
  thread_mask_t   marks[line_addr_t];
  bit             evicted[line_addr_t];  // evicted by the L2 since the last read answer to this L1
  int unsigned    peer_owner[line_addr_t];  // peer granted E, or M by its write
  bit             peer_dirty[line_addr_t];
  marked_notice_t marked_notices[$];  // waiting for earlier snoops of their line
  marked_notice_t timed_notices[$];  // waiting for their latency, with acks_at_latency
  thread_mask_t   notice_marks[8];
  thread_mask_t   wb_marks[32];
  bit             clear_busy;  // taken, acknowledgement not yet sent
  bit             clear_ack_queued;
  thread_mask_t   clear_threads;
  longint unsigned clear_taken;
  longint unsigned clear_ready;

  int unsigned give_req, give_wdat, give_srsp;
  int unsigned out_req, out_wdat, out_srsp;
  int unsigned cr_snp, cr_rsp, cr_rdat;
  int unsigned extra_credit_returns;
  int unsigned release_wait;
  bit          in_reset;

  // STATISTICS
  longint unsigned fill_bytes;
  longint unsigned first_fill_cycle, last_fill_cycle;
  int unsigned snoops_sent[3];  // shared, invalid from a peer, eviction
  int unsigned snoop_data;
  int unsigned reads_seen, writebacks_seen, writecleans_seen, notices_seen, fill_acks_seen;
  int unsigned upgrades_granted, upgrades_with_data;
  int unsigned upgrades_lost, declined, declined_kept;
  int unsigned writebacks_taken;
  int unsigned writes_dropped;
  int unsigned clears_seen, clear_acks_sent, clear_acks_injected;
  int unsigned marked_notices_seen, marked_writebacks_seen;
  int unsigned marks_set_dropped, marks_after_evict;
  int unsigned marked_snoops_sent, marked_answers_sent, marked_evictions, marked_peer_reads;
  bit          log_order = 0;

  initial begin
    if ($test$plusargs("L2LOG")) log_order = 1;
  end

  function automatic line_data_t line_data(line_addr_t line);
    if (!mem.exists(line)) mem[line] = tn_ref_model::initial_line(line);
    return mem[line];
  endfunction

  function automatic mesi_e dut_of(line_addr_t line);
    return dut_state.exists(line) ? dut_state[line] : MESI_I;
  endfunction

  function automatic void log(string text);
    if (log_order) $display("[%0d] L2 %s", cycle, text);
  endfunction

  function automatic bit dut_listed(line_addr_t line);
    return dut_of(line) != MESI_I;
  endfunction

  // ===========================================================================
  // MARKS
  // ===========================================================================
  function automatic thread_mask_t marks_of(line_addr_t line);
    return marks.exists(line) ? marks[line] : '0;
  endfunction

  function automatic void add_marks(line_addr_t line, thread_mask_t more);
    if (more == 0) return;
    marks[line] = marks_of(line) | more;
    tn_ref_model::l2_marks_set(line, more);
    log($sformatf("marks line %h now %b", line, marks[line]));
  endfunction

  function automatic void plant_marks(line_addr_t line, thread_mask_t more);
    add_marks(line, more);
  endfunction

  // The L2 drops the line, so it keeps no mark of it
  function automatic void evict_marks(line_addr_t line);
    if (marks.exists(line)) begin
      marked_evictions++;
      log($sformatf("eviction removes marks %b of line %h", marks[line], line));
      tn_ref_model::l2_marks_removed(line, marks[line], "evict");
      marks.delete(line);
    end
    evicted[line] = 1;
  endfunction

  function automatic int unsigned evict(line_addr_t line);
    return submit(OP_EVICT, 0, line, '0, '0);
  endfunction

  function automatic void release_snoops();
    hold_snoops = 0;
  endfunction

  function automatic void release_snoop_answers();
    hold_snoop_answers = 0;
  endfunction

  function automatic mesi_e peer_state(int unsigned agent, line_addr_t line);
    if (!peer_has.exists(line) || !peer_has[line][agent]) return MESI_I;
    if (peer_owner.exists(line) && peer_owner[line] == agent) return peer_dirty.exists(line) ? MESI_M : MESI_E;
    return MESI_S;
  endfunction

  function automatic bit clear_in_flight();
    return clear_busy;
  endfunction

  function automatic int unsigned marked_notices_pending();
    return marked_notices.size();
  endfunction

  // A snoop of the line sent to this L1 before the given cycle and still open
  function automatic bit snoop_open_before(longint unsigned limit, bit any_line, line_addr_t line);
    foreach (ops[i])
      if (ops[i].state == ST_SNOOP && ops[i].snp_sent != 0 && ops[i].snp_sent < limit &&
          (any_line || line_of(ops[i].addr) == line))
        return 1;
    return 0;
  endfunction

  function automatic void apply_notice(line_addr_t line, thread_mask_t notice_marks_in, logic [NtcIdW-1:0] id);
    fab_rsp_t r = '0;
    if (dut_of(line) inside {MESI_E, MESI_M}) begin
      // The L2 granted E or M and takes the notice as a clean drop.
      log($sformatf("notice for owned line %h", line));
    end
    dut_state[line] = MESI_I;
    if (notice_marks_in != 0) begin
      if (evicted.exists(line)) marks_after_evict++;
      else add_marks(line, notice_marks_in);
    end
    log($sformatf("victim notice line %h id %0d marks %b", line, id, notice_marks_in));
    r.op = RSP_NOTICE_ACK;
    r.id = FabIdW'(id);
    rsp_queue.push_back(r);
  endfunction

  // Marked notices wait for the snoops of their line sent before them, and the
  // clear waits for every earlier snoop and for the fill acknowledgements of
  // every answer formed before it.
  function automatic void settle_marks();
    for (int k = 0; k < timed_notices.size(); k++)
      if (timed_notices[k].ready <= cycle) begin
        if (timed_notices[k].marks == 0 || early_marked_apply)
          apply_notice(timed_notices[k].line, timed_notices[k].marks, timed_notices[k].id);
        else marked_notices.push_back(timed_notices[k]);
        timed_notices.delete(k);
        k--;
      end
    for (int k = 0; k < marked_notices.size() && !hold_marked_apply; k++)
      if (!snoop_open_before(marked_notices[k].taken, 0, marked_notices[k].line)) begin
        apply_notice(marked_notices[k].line, marked_notices[k].marks, marked_notices[k].id);
        marked_notices.delete(k);
        k--;
      end
    if (clear_busy && !clear_ack_queued && !hold_clear_acks && clear_ready <= cycle) begin
      bit wait_fill;
      wait_fill = 0;
      foreach (ops[i])
        if (ops[i].state == ST_FILL_ACK && ops[i].agent == AgentDut && ops[i].formed < clear_taken) wait_fill = 1;
      if (!wait_fill && !snoop_open_before(clear_taken, 1, '0)) queue_clear_ack();
    end
  endfunction

  function automatic void queue_clear_ack();
    fab_rsp_t r = '0;
    r.op = RSP_CLEAR_ACK;
    r.id = '0;
    rsp_queue.push_back(r);
    clear_ack_queued = 1;
    log($sformatf("clear of threads %b acknowledged", clear_threads));
  endfunction

  function automatic void take_clear(fab_req_t r);
    if (!quiet_checks) begin
      if (r.marks == 0) fail("ReadSetClear with no thread");
      if (r.id != 0 || r.addr != 0 || r.be != 0 || r.keep_sharer)
        fail($sformatf("ReadSetClear with id %0d, address %h, be %h, keep-sharer %0b", r.id, r.addr, r.be,
                       r.keep_sharer));
      if (clear_busy) fail("ReadSetClear while another is in flight");
      foreach (notice_busy[k])
        if (notice_busy[k] && (notice_marks[k] & r.marks) != 0)
          fail($sformatf("ReadSetClear of threads %b before the acknowledgement of marked notice %0d (line %h)",
                         r.marks, k, notice_line[k]));
      foreach (id_busy[k])
        if (id_busy[k] && k >= WbIdBase && (wb_marks[k] & r.marks) != 0)
          fail($sformatf("ReadSetClear of threads %b before the acknowledgement of marked WriteBack id %0d",
                         r.marks, k));
    end
    clears_seen++;
    tn_ref_model::l2_clear_taken(r.marks);
    begin
      line_addr_t empty[$];
      foreach (marks[line])
        if ((marks[line] & r.marks) != 0) begin
          tn_ref_model::l2_marks_removed(line, marks[line] & r.marks, "clear");
          marks[line] &= ~r.marks;
          if (marks[line] == 0) empty.push_back(line);
        end
      foreach (empty[k]) marks.delete(empty[k]);
    end
    clear_busy = 1;
    clear_ack_queued = 0;
    clear_threads = r.marks;
    clear_taken = cycle;
    clear_ready = acks_at_latency ? cycle + rnd_range(latency_min, latency_max) : 0;
    log($sformatf("takes ReadSetClear of threads %b", r.marks));
    if (early_clear_ack) queue_clear_ack();
  endfunction

  function automatic void inject_clear_ack();
    fab_rsp_t r = '0;
    r.op = RSP_CLEAR_ACK;
    r.id = '0;
    raw_rsp.push_back(r);
    clear_acks_injected++;
  endfunction

  // ===========================================================================
  // REQUESTS FROM PEERS AND TESTS
  // ===========================================================================
  function automatic int unsigned submit(l2_op_e kind, int unsigned agent, line_addr_t line, logic [63:0] mask,
                                         line_data_t data);
    op_t op;
    op.tag = next_tag++;
    op.kind = kind;
    op.state = ST_WAIT;
    op.agent = agent;
    op.id = '0;
    op.addr = addr_of(line);
    op.be = '0;
    op.keep = 0;
    op.data = data;
    op.mask = mask;
    op.poison = 0;
    op.beats = 0;
    op.beats_needed = 0;
    op.ready = cycle + rnd_range(peer_ready_min, peer_ready_max);
    op.taken = cycle;
    op.snp_answered = 0;
    op.snp_data = 0;
    op.snp_shared = 0;
    op.snp_beats = 0;
    op.snp_id = 0;
    op.snp_sent = 0;
    op.marks = '0;
    op.formed = 0;
    ops.push_back(op);
    return op.tag;
  endfunction

  function automatic bit op_done(int unsigned tag);
    return done_tags.exists(tag);
  endfunction

  // Ops still working on lines, for tests that wait for quiet
  function automatic int unsigned busy_ops();
    return ops.size() + snp_queue.size() + rsp_queue.size() + rdat_jobs.size() + marked_notices.size() +
           timed_notices.size() + clear_busy;
  endfunction

  // ===========================================================================
  // BAD INPUT
  // ===========================================================================
  function automatic void inject_rsp(rsp_op_e op, logic [FabIdW-1:0] id);
    fab_rsp_t r = '0;
    r.op = op;
    r.id = id;
    raw_rsp.push_back(r);
  endfunction

  function automatic void inject_snp(snp_op_e op, line_addr_t line, int unsigned id);
    fab_snp_t s = '0;
    s.op = op;
    s.evict = 0;
    s.id = SnpIdW'(id);
    s.line = line;
    raw_snp.push_back(s);
  endfunction

  function automatic void inject_rdat(logic [FabIdW-1:0] id, logic beat, mesi_e state);
    fab_rdat_t r = '0;
    r.id = id;
    r.beat = beat;
    r.state = state;
    r.poison = 0;
    r.data = {4{64'hbad0_bad0_bad0_bad0}};
    raw_rdat.push_back(r);
  endfunction

  function automatic void inject_free_rdat(logic [FabIdW-1:0] id, logic beat, mesi_e state);
    fab_rdat_t r = '0;
    r.id = id;
    r.beat = beat;
    r.state = state;
    r.poison = 0;
    r.data = {4{64'hbad0_bad0_bad0_bad0}};
    free_rdat.push_back(r);
  endfunction

  function automatic void inject_credit_return(int unsigned channel);
    extra_credit_returns |= (1 << channel);
  endfunction

  // ===========================================================================
  // RECEIVE FROM THE L1
  // ===========================================================================
  function automatic void take_req(fab_req_t r);
    op_t op;
    if (out_req == 0) fail($sformatf("REQ %s id %0d sent with no credit", r.op.name(), r.id));
    else out_req--;
    give_req++;
    if (r.op == REQ_READ_SET_CLEAR) begin
      take_clear(r);
      return;
    end
    reads_seen++;
    op.tag = next_tag++;
    op.agent = AgentDut;
    op.id = r.id;
    op.addr = r.addr;
    op.be = r.be;
    op.keep = r.keep_sharer;
    op.state = ST_WAIT;
    op.beats = 0;
    op.poison = 0;
    op.data = '0;
    op.mask = '0;
    op.snp_answered = 0;
    op.snp_data = 0;
    op.snp_shared = 0;
    op.snp_beats = 0;
    op.snp_id = 0;
    op.snp_sent = 0;
    op.marks = r.marks;
    op.formed = 0;
    op.ready = cycle + rnd_range(latency_min, latency_max);
    op.taken = cycle;
    case (r.op)
      REQ_READ_SHARED: op.kind = OP_READ_SHARED;
      REQ_READ_UNIQUE: op.kind = OP_READ_UNIQUE;
      REQ_UPGRADE: op.kind = OP_UPGRADE;
      REQ_READ_UNCACHED: op.kind = OP_READ_UNC;
      REQ_WRITE_UNCACHED: op.kind = OP_WRITE_UNC;
      REQ_WRITE_BACK: op.kind = OP_WRITE_BACK;
      REQ_WRITE_CLEAN: op.kind = OP_WRITE_CLEAN;
      default: begin
        fail($sformatf("REQ with reserved opcode %0d", r.op));
        return;
      end
    endcase
    op.beats_needed = (op.kind == OP_WRITE_UNC) ? 1 : (op.kind inside {OP_WRITE_BACK, OP_WRITE_CLEAN}) ? 2 : 0;
    if (op.kind inside {OP_WRITE_BACK, OP_WRITE_CLEAN}) begin
      if (r.id < WbIdBase) fail($sformatf("%s uses id %0d, below the writeback ids", r.op.name(), r.id));
      if (r.addr[OffW-1:0] != 0) fail($sformatf("%s address %h is not line aligned", r.op.name(), r.addr));
    end else begin
      if (r.id >= WbIdBase) fail($sformatf("%s uses writeback id %0d", r.op.name(), r.id));
      if (op.kind inside {OP_READ_SHARED, OP_READ_UNIQUE, OP_UPGRADE} && r.addr[OffW-1:0] != 0)
        fail($sformatf("%s address %h is not line aligned", r.op.name(), r.addr));
      if (op.kind inside {OP_READ_UNC, OP_WRITE_UNC} && r.addr[2:0] != 0)
        fail($sformatf("%s address %h is not 8-byte aligned", r.op.name(), r.addr));
    end
    foreach (notice_busy[k])
      if (notice_busy[k] && notice_line[k] == line_of(r.addr) &&
          r.op inside {REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_UPGRADE})
        fail($sformatf("%s for line %h before its victim notice was acknowledged", r.op.name(), line_of(r.addr)));
    if (r.marks != 0 && !quiet_checks) begin
      if (r.op != REQ_WRITE_BACK) fail($sformatf("%s id %0d carries marks %b", r.op.name(), r.id, r.marks));
      else if (!r.keep_sharer) fail($sformatf("WriteBack id %0d with marks %b and no keep-sharer", r.id, r.marks));
    end
    if (r.op == REQ_WRITE_BACK) writebacks_taken++;
    if (r.op == REQ_WRITE_BACK && r.marks != 0) marked_writebacks_seen++;
    if (id_busy[r.id]) fail($sformatf("REQ id %0d reused before its answer", r.id));
    id_busy[r.id] = 1;
    wb_marks[r.id] = r.op == REQ_WRITE_BACK ? r.marks : '0;
    log($sformatf("takes %s id %0d line %h", r.op.name(), r.id, line_of(r.addr)));
    ops.push_back(op);
  endfunction

  function automatic void take_wdat(fab_wdat_t w);
    if (out_wdat == 0) fail("WDAT beat sent with no credit");
    else out_wdat--;
    give_wdat++;
    if (w.snoop) begin
      foreach (ops[i])
        if (ops[i].state == ST_SNOOP && ops[i].snp_id == w.id && ops[i].snp_answered && ops[i].snp_data) begin
          ops[i].data[w.beat*BeatW+:BeatW] = w.data;
          ops[i].poison |= w.poison;
          ops[i].snp_beats++;
          return;
        end
      fail($sformatf("snoop data beat for snoop id %0d with no data response", w.id));
      return;
    end
    foreach (ops[i])
      if (ops[i].agent == AgentDut && ops[i].id == w.id[FabIdW-1:0] && ops[i].beats < ops[i].beats_needed &&
          ops[i].state == ST_WAIT) begin
        if (ops[i].kind == OP_WRITE_UNC) ops[i].data[63:0] = w.data[ops[i].addr[4:3]*64+:64];
        else ops[i].data[w.beat*BeatW+:BeatW] = w.data;
        ops[i].poison |= w.poison;
        ops[i].beats++;
        return;
      end
    fail($sformatf("WDAT beat for id %0d with no write waiting for it", w.id));
  endfunction

  function automatic void take_srsp(fab_srsp_t s);
    if (out_srsp == 0) fail("SRSP sent with no credit");
    else out_srsp--;
    give_srsp++;
    if (s.op == SRSP_FILL_ACK) begin
      fill_ack(s);
      return;
    end
    if (s.victim_marks != 0 && !quiet_checks)
      fail($sformatf("snoop response for snoop id %0d carries victim marks %b", s.snp_id, s.victim_marks));
    foreach (ops[i])
      if (ops[i].state == ST_SNOOP && ops[i].snp_id == s.snp_id && !ops[i].snp_answered && ops[i].snp_sent != 0) begin
        ops[i].snp_answered = 1;
        ops[i].snp_data = s.data;
        ops[i].snp_shared = s.shared;
        snoop_shared_for[line_of(ops[i].addr)] = s.shared;
        if (s.data) snoop_data++;
        return;
      end
    if (!quiet_checks) fail($sformatf("snoop response for snoop id %0d that was not sent", s.snp_id));
  endfunction

  function automatic void fill_ack(fab_srsp_t s);
    bit found;
    found = 0;
    fill_acks_seen++;
    foreach (ops[i])
      if (ops[i].state == ST_FILL_ACK && line_of(ops[i].addr) == s.line) begin
        found = 1;
        if (!s.installed && !s.keep_sharer) dut_state[s.line] = MESI_I;
        else if (!s.installed) dut_state[s.line] = MESI_S;
        if (!s.installed && ops[i].kind == OP_UPGRADE) upgrades_lost++;
        if (!s.installed && ops[i].kind == OP_READ_SHARED) declined++;
        if (!s.installed && s.keep_sharer && ops[i].kind == OP_READ_SHARED) declined_kept++;
        fill_installed[s.line] = s.installed;
        log($sformatf("fill ack line %h installed %0b keep %0b", s.line, s.installed, s.keep_sharer));
        ops[i].state = ST_DONE;
        break;
      end
    if (!found) fail($sformatf("fill acknowledgement for line %h with no answer outstanding", s.line));
    if (s.victim_valid) begin
      notices_seen++;
      notices_for[s.victim] = notices_for.exists(s.victim) ? notices_for[s.victim] + 1 : 1;
      if (notice_busy[s.notice_id]) fail($sformatf("victim notice id %0d reused before its acknowledgement", s.notice_id));
      notice_busy[s.notice_id] = 1;
      notice_line[s.notice_id] = s.victim;
      notice_marks[s.notice_id] = s.victim_marks;
      if (s.victim_marks != 0) marked_notices_seen++;
      if (acks_at_latency) begin
        marked_notice_t n;
        n.line = s.victim;
        n.marks = s.victim_marks;
        n.id = s.notice_id;
        n.taken = cycle;
        n.ready = cycle + rnd_range(latency_min, latency_max);
        timed_notices.push_back(n);
        log($sformatf("notice line %h id %0d waits until cycle %0d", s.victim, s.notice_id, n.ready));
      end else if (s.victim_marks != 0 && !early_marked_apply) begin
        marked_notice_t n;
        n.line = s.victim;
        n.marks = s.victim_marks;
        n.id = s.notice_id;
        n.taken = cycle;
        n.ready = 0;
        marked_notices.push_back(n);
        log($sformatf("marked notice line %h id %0d waits for earlier snoops", s.victim, s.notice_id));
      end else apply_notice(s.victim, s.victim_marks, s.notice_id);
    end else if (s.victim_marks != 0 && !quiet_checks) begin
      fail($sformatf("fill acknowledgement of line %h carries victim marks %b with no notice", s.line,
                     s.victim_marks));
    end
  endfunction

  // ===========================================================================
  // SERIALIZATION
  // ===========================================================================
  function automatic void send_snoop(int i, snp_op_e op, bit evict);
    fab_snp_t s = '0;
    int id;
    id = -1;
    for (int k = 0; k < 64; k++) if (!snp_busy[k]) begin
      id = k;
      break;
    end
    if (id < 0) return;
    snp_busy[id] = 1;
    s.op = op;
    s.evict = evict;
    s.id = SnpIdW'(id);
    s.line = line_of(ops[i].addr);
    ops[i].snp_id = id;
    ops[i].snp_sent = 0;
    ops[i].state = ST_SNOOP;
    snp_queue.push_back(s);
    snoops_sent[op == SNP_SHARED ? 0 : (evict ? 2 : 1)]++;
    log($sformatf("snoops %s%s line %h id %0d", op.name(), evict ? " evict" : "", s.line, id));
  endfunction

  function automatic void queue_fill(int i, mesi_e state);
    rdat_job_t job;
    line_addr_t line;
    line = line_of(ops[i].addr);
    job.head.id = ops[i].id;
    job.head.state = state;
    job.head.poison = poison_lines.exists(line);
    job.head.beat = 0;
    job.head.data = '0;
    job.head.marks = marks_of(line) | answer_marks_next;
    job.data = line_data(line);
    job.two = 1;
    job.started = 0;
    job.sent = 0;
    job.first_beat = chance(25);
    job.bad = 0;
    job.split = split_marks_next;
    answer_marks_next = '0;
    split_marks_next = '0;
    if (job.head.marks != 0) marked_answers_sent++;
    ops[i].formed = cycle;
    evicted.delete(line);
    rdat_jobs.push_back(job);
    if (tn_ref_model::global_line(line) != job.data)
      fail($sformatf("the L2 image of line %h differs from the reference model", line));
  endfunction

  function automatic void start_op(int i);
    line_addr_t line;
    bit silent_write;
    line = line_of(ops[i].addr);
    silent_write = peer_e_when_marked && ops[i].kind == OP_PEER_WRITE && peer_owner.exists(line) &&
                   peer_owner[line] == ops[i].agent;
    if (ops[i].agent == AgentDut && ops[i].kind inside {OP_READ_SHARED, OP_READ_UNIQUE, OP_UPGRADE}) begin
      peer_owner.delete(line);
      peer_dirty.delete(line);
    end
    case (ops[i].kind)
      OP_READ_SHARED: begin
        mesi_e grant;
        grant = (peer_has.exists(line) && peer_has[line] != 0) || chance(grant_shared_pct) ? MESI_S : MESI_E;
        if (dut_of(line) inside {MESI_E, MESI_M}) grant = MESI_E;
        dut_state[line] = grant;
        queue_fill(i, grant);
        ops[i].state = ST_FILL_ACK;
        log($sformatf("serializes ReadShared line %h as %s", line, grant.name()));
      end
      OP_READ_UNIQUE: begin
        mesi_e grant;
        grant = chance(grant_modified_pct) ? MESI_M : MESI_E;
        peer_has[line] = '0;
        dut_state[line] = grant;
        if (bad_state_next) begin
          bad_state_next = 0;
          queue_fill(i, MESI_S);
          rdat_jobs[rdat_jobs.size()-1].bad = 1;
        end
        queue_fill(i, grant);
        ops[i].state = ST_FILL_ACK;
        log($sformatf("serializes ReadUnique line %h as %s", line, grant.name()));
      end
      OP_UPGRADE: begin
        peer_has[line] = '0;
        if (dut_of(line) == MESI_S) begin
          fab_rsp_t r = '0;
          r.op = RSP_GRANT;
          r.id = ops[i].id;
          rsp_queue.push_back(r);
          upgrades_granted++;
          ops[i].formed = cycle;
        end else begin
          queue_fill(i, MESI_M);
          upgrades_with_data++;
          if (grant_in_upgrade_data) begin
            grant_in_upgrade_data = 0;
            rdat_jobs[rdat_jobs.size()-1].grant_after_first = 1;
          end
        end
        dut_state[line] = MESI_M;
        ops[i].state = ST_FILL_ACK;
        log($sformatf("serializes Upgrade line %h", line));
      end
      OP_READ_UNC: begin
        rdat_job_t job;
        job.head.id = ops[i].id;
        job.head.state = MESI_I;
        job.head.poison = poison_lines.exists(line);
        job.head.beat = ops[i].addr[5];
        job.head.data = '0;
        job.head.marks = '0;
        job.data = line_data(line);
        job.two = 0;
        job.started = 0;
        job.sent = 0;
        job.first_beat = ops[i].addr[5];
        job.bad = 0;
        job.split = '0;
        if (wrong_unc_beat_next) begin
          rdat_job_t wrong;
          wrong_unc_beat_next = 0;
          wrong = job;
          wrong.head.beat = !job.head.beat;
          wrong.first_beat = !job.first_beat;
          wrong.bad = 1;
          rdat_jobs.push_back(wrong);
        end
        rdat_jobs.push_back(job);
        ops[i].state = ST_DONE;
        log($sformatf("serializes ReadUncached %h", ops[i].addr));
      end
      OP_WRITE_UNC: begin
        fab_rsp_t r = '0;
        line_data_t d;
        d = line_data(line);
        for (int b = 0; b < 8; b++) if (ops[i].be[b]) d[(int'(ops[i].addr[5:3])*8+b)*8+:8] = ops[i].data[b*8+:8];
        mem[line] = d;
        tn_ref_model::uncached_write(ops[i].addr, ops[i].be, ops[i].data[63:0]);
        r.op = RSP_WRITE_ACK;
        r.id = ops[i].id;
        rsp_queue.push_back(r);
        ops[i].state = ST_DONE;
        log($sformatf("serializes WriteUncached %h be %h", ops[i].addr, ops[i].be));
      end
      OP_WRITE_BACK, OP_WRITE_CLEAN: begin
        fab_rsp_t r = '0;
        bit dropped;
        dropped = !(dut_of(line) inside {MESI_E, MESI_M});
        if (!dropped) begin
          mem[line] = ops[i].data;
          if (ops[i].poison) poison_lines[line] = 1;
          if (ops[i].poison)
            tn_ref_model::poisoned_line(line, ops[i].data, ops[i].kind == OP_WRITE_BACK ? "WriteBack" : "WriteClean");
          else
            tn_ref_model::dut_line(line, ops[i].data, ops[i].kind == OP_WRITE_BACK ? "WriteBack" : "WriteClean",
                                   ops[i].taken);
          if (ops[i].kind == OP_WRITE_BACK) begin
            dut_state[line] = ops[i].keep ? MESI_S : MESI_I;
            if (ops[i].keep) begin
              writebacks_kept++;
              last_kept_line = line;
            end
          end else begin
            dut_state[line] = MESI_E;
          end
        end else begin
          writes_dropped++;
        end

        // A dropped WriteBack still sets its marks, unless the line was evicted since
        if (ops[i].marks != 0) begin
          if (evicted.exists(line)) marks_after_evict++;
          else if (!(dropped && drop_dropped_marks)) begin
            add_marks(line, ops[i].marks);
            if (dropped) marks_set_dropped++;
          end
        end
        if (ops[i].kind == OP_WRITE_BACK) writebacks_seen++;
        else writecleans_seen++;
        r.op = RSP_WRITE_ACK;
        r.id = ops[i].id;
        rsp_queue.push_back(r);
        ops[i].state = ST_DONE;
        log($sformatf("serializes %s line %h", ops[i].kind == OP_WRITE_BACK ? "WriteBack" : "WriteClean", line));
      end
      OP_PEER_READ: begin
        if (dut_of(line) inside {MESI_E, MESI_M} || (dut_of(line) == MESI_S && chance(snoop_s_pct)) ||
            (snoop_unlisted && !dut_listed(line)))
          send_snoop(i, SNP_SHARED, 0);
        else finish_peer(i);
      end
      OP_PEER_WRITE: begin
        if (dut_listed(line) || snoop_unlisted || (marks_of(line) != 0 && !skip_marked_snoops && !silent_write))
          send_snoop(i, SNP_INVALID, 0);
        else finish_peer(i);
      end
      OP_EVICT: begin
        if (skip_marked_snoops && marks_of(line) != 0 && !dut_listed(line)) begin
          evict_marks(line);
          finish_peer(i);
        end else send_snoop(i, SNP_INVALID, 1);
      end
      default: ;
    endcase
  endfunction

  // The snoop answered, or none was needed
  function automatic void finish_peer(int i);
    line_addr_t line;
    line = line_of(ops[i].addr);
    if (ops[i].state == ST_SNOOP) begin
      snp_busy[ops[i].snp_id] = 0;
      // Snoop data is taken only from the owner, as writes are
      if (ops[i].snp_data && !(dut_of(line) inside {MESI_E, MESI_M})) snoop_data_dropped++;
      else if (ops[i].snp_data) begin
        mem[line] = ops[i].data;
        if (ops[i].poison) poison_lines[line] = 1;
        if (ops[i].poison) tn_ref_model::poisoned_line(line, ops[i].data, "snoop data");
        else tn_ref_model::dut_line(line, ops[i].data, "snoop data", ops[i].snp_sent);
      end
      if (ops[i].kind == OP_PEER_READ) begin
        dut_state[line] = ops[i].snp_shared ? MESI_S : MESI_I;
      end else begin
        dut_state[line] = MESI_I;
        tn_tb_top.u_core.line_lost(line);
      end
    end
    case (ops[i].kind)
      OP_PEER_READ: begin
        if (!peer_has.exists(line)) peer_has[line] = '0;
        // Only S while marked, so the peer's write snoops this L1 again
        if (marks_of(line) != 0) marked_peer_reads++;
        if (!peer_owner.exists(line) || peer_owner[line] != ops[i].agent) begin
          peer_dirty.delete(line);
          if (!dut_listed(line) && peer_has[line] == 0 && (marks_of(line) == 0 || peer_e_when_marked))
            peer_owner[line] = ops[i].agent;
          else peer_owner.delete(line);
        end
        peer_has[line][ops[i].agent] = 1'b1;
      end
      OP_PEER_WRITE: begin
        line_data_t d;
        d = line_data(line);
        for (int b = 0; b < 64; b++) if (ops[i].mask[b]) d[b*8+:8] = ops[i].data[b*8+:8];
        mem[line] = d;
        if (poison_lines.exists(line) && ops[i].mask == '1) poison_lines.delete(line);
        peer_has[line] = '0;
        peer_has[line][ops[i].agent] = 1'b1;
        peer_owner[line] = ops[i].agent;
        peer_dirty[line] = 1;
        tn_ref_model::peer_write(line, ops[i].mask, ops[i].data, ops[i].state == ST_SNOOP ? ops[i].snp_sent : 0);
        log($sformatf("serializes peer %0d write line %h", ops[i].agent, line));
      end
      OP_EVICT: begin
        peer_has[line] = '0;
        peer_owner.delete(line);
        peer_dirty.delete(line);
      end
      default: ;
    endcase
    ops[i].state = ST_DONE;
  endfunction

  function automatic void schedule();
    bit busy[line_addr_t];
    bit uncached_blocked;

    // Ops in progress hold their line
    foreach (ops[i]) begin
      if (ops[i].state == ST_SNOOP && ops[i].snp_answered && (!ops[i].snp_data || ops[i].snp_beats == 2) &&
          !hold_snoop_answers)
        finish_peer(i);
      if (ops[i].state inside {ST_SNOOP, ST_FILL_ACK}) busy[line_of(ops[i].addr)] = 1;
    end
    settle_marks();

    // Ops whose time has come start in arrival order, one at a time per line
    uncached_blocked = 0;
    foreach (ops[i]) begin
      line_addr_t line;
      bit go;
      line = line_of(ops[i].addr);
      if (ops[i].state != ST_WAIT) continue;
      if (ops[i].agent == AgentDut && ops[i].kind inside {OP_READ_SHARED, OP_READ_UNIQUE, OP_UPGRADE} &&
          hold_reads.exists(line) && cycle < hold_reads[line]) begin
        busy[line] = 1;
        continue;
      end
      if (hold_writes && ops[i].agent == AgentDut && ops[i].kind inside {OP_WRITE_BACK, OP_WRITE_CLEAN}) continue;
      if (hold_marked_apply && ops[i].kind == OP_WRITE_BACK && ops[i].marks != 0) continue;
      if (ops[i].kind inside {OP_READ_UNC, OP_WRITE_UNC}) begin
        // Uncached accesses keep the order in which they arrived
        go = !uncached_blocked;
        uncached_blocked = 1;
      end else go = 1;
      if (ops[i].ready > cycle) continue;
      go = go && ops[i].beats == ops[i].beats_needed &&
           (!busy.exists(line) || (early_marked_apply && ops[i].kind == OP_WRITE_BACK && ops[i].marks != 0));
      if (go) start_op(i);
      busy[line] = 1;
    end
    for (int i = ops.size() - 1; i >= 0; i--)
      if (ops[i].state == ST_DONE) begin
        done_tags[ops[i].tag] = 1;
        ops.delete(i);
      end
  endfunction

  // A line the L2 has just taken shows a store of this core. Every older store
  // must be in a line this L1 owns, where it is already visible.
  function automatic void check_store_order();
    while (tn_ref_model::shown_lines.size() != 0) begin
      line_addr_t line;
      line_addr_t older[$];
      line = tn_ref_model::shown_lines.pop_front();
      older = tn_ref_model::older_store_lines(line);
      foreach (older[k])
        if (!(dut_of(older[k]) inside {MESI_E, MESI_M}))
          fail($sformatf("line %h shows a store of this core younger than one to line %h, which this L1 does not own",
                         line, older[k]));
    end
  endfunction

  // An id is free once its answer has fully left
  function automatic void answer_left(logic [FabIdW-1:0] id);
    id_busy[id] = 0;
  endfunction

  // ===========================================================================
  // RESET OF THIS L1'S PORT
  // ===========================================================================
  function automatic void port_reset();
    for (int i = ops.size() - 1; i >= 0; i--) begin
      if (ops[i].agent == AgentDut && ops[i].kind inside {OP_READ_SHARED, OP_READ_UNIQUE, OP_UPGRADE, OP_READ_UNC,
                                                         OP_WRITE_UNC, OP_WRITE_BACK, OP_WRITE_CLEAN}) begin
        ops.delete(i);
        continue;
      end
      if (ops[i].state == ST_SNOOP) begin
        ops[i].snp_answered = 1;
        ops[i].snp_data = 0;
        ops[i].snp_shared = 0;
      end
    end
    dut_state.delete();
    foreach (marks[line]) tn_ref_model::l2_marks_removed(line, marks[line], "reset");
    marks.delete();
    evicted.delete();
    marked_notices.delete();
    timed_notices.delete();
    clear_busy = 0;
    clear_ack_queued = 0;
    snp_queue.delete();
    rsp_queue.delete();
    raw_rsp.delete();
    raw_snp.delete();
    dup_rdat.delete();
    rdat_jobs.delete();
    raw_rdat.delete();
    free_rdat.delete();
    foreach (id_busy[k]) id_busy[k] = 0;
    foreach (notice_busy[k]) notice_busy[k] = 0;
    give_req = 0;
    give_wdat = 0;
    give_srsp = 0;
    out_req = 0;
    out_wdat = 0;
    out_srsp = 0;
    cr_snp = 0;
    cr_rsp = 0;
    cr_rdat = 0;
    extra_credit_returns = 0;
  endfunction

  // ===========================================================================
  // CYCLE
  // ===========================================================================
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      if (!in_reset) port_reset();
      in_reset <= 1'b1;
      release_wait <= 2;
      req_credit_o <= 1'b0;
      wdat_credit_o <= 1'b0;
      srsp_credit_o <= 1'b0;
      snp_valid_o <= 1'b0;
      rsp_valid_o <= 1'b0;
      rdat_valid_o <= 1'b0;
      snp_o <= '0;
      rsp_o <= '0;
      rdat_o <= '0;
    end else begin
      if (in_reset) begin
        // The port waits out the L1's reset synchronizer, then grants its credits.
        if (release_wait != 0) release_wait <= release_wait - 1;
        else begin
          in_reset <= 1'b0;
          give_req = CreditMax;
          give_wdat = CreditMax;
          give_srsp = CreditMax;
        end
      end
      cycle_work();
    end
  end

  task automatic cycle_work();
    // Inputs of the edge
    if (req_valid_i) take_req(req_i);
    if (wdat_valid_i) take_wdat(wdat_i);
    if (srsp_valid_i) take_srsp(srsp_i);
    if (snp_credit_i) begin
      cr_snp++;
      if (cr_snp > SnpCredits) fail("SNP credits beyond the four granted");
    end
    if (rsp_credit_i) begin
      cr_rsp++;
      if (cr_rsp > RspCredits) fail("RSP credits beyond the four granted");
    end
    if (rdat_credit_i) begin
      cr_rdat++;
      if (cr_rdat > RdatCreditsL1) fail("RDAT credits beyond the eight granted");
    end

    // L2 evictions of lines this L1 holds
    if (evict_pct != 0 && rnd(1000) < evict_pct && dut_state.size() != 0) begin
      line_addr_t lines[$];
      foreach (dut_state[l]) if (dut_state[l] != MESI_I) lines.push_back(l);
      foreach (marks[l]) if (dut_of(l) == MESI_I) lines.push_back(l);
      if (lines.size() != 0) void'(submit(OP_EVICT, 0, lines[rnd(lines.size())], '0, '0));
    end

    schedule();
    check_store_order();

    // Credit grants, one pulse per channel per cycle
    req_credit_o <= 1'b0;
    wdat_credit_o <= 1'b0;
    srsp_credit_o <= 1'b0;
    if (!in_reset) begin
      if (give_req != 0 && !chance(req_stall_pct)) begin
        req_credit_o <= 1'b1;
        give_req--;
        out_req++;
      end else if (extra_credit_returns[0]) begin
        req_credit_o <= 1'b1;
        extra_credit_returns[0] = 1'b0;
      end
      if (give_wdat != 0 && !chance(credit_stall_pct)) begin
        wdat_credit_o <= 1'b1;
        give_wdat--;
        out_wdat++;
      end else if (extra_credit_returns[1]) begin
        wdat_credit_o <= 1'b1;
        extra_credit_returns[1] = 1'b0;
      end
      if (give_srsp != 0 && !chance(credit_stall_pct)) begin
        srsp_credit_o <= 1'b1;
        give_srsp--;
        out_srsp++;
      end else if (extra_credit_returns[2]) begin
        srsp_credit_o <= 1'b1;
        extra_credit_returns[2] = 1'b0;
      end
    end

    // SNP
    snp_valid_o <= 1'b0;
    if (raw_snp.size() != 0) begin
      fab_snp_t s = '0;
      s = raw_snp.pop_front();
      s.marks |= snoop_marks_next;
      snoop_marks_next = '0;
      snp_valid_o <= 1'b1;
      snp_o <= s;
      tn_ref_model::snoop_sent(s.line, s.op, s.evict);
      if (cr_snp == 0) beyond_credit++;
      else cr_snp--;
    end else if (snp_queue.size() != 0 && cr_snp != 0 && !hold_snoops && !chance(send_stall_pct)) begin
      fab_snp_t s = '0;
      s = snp_queue.pop_front();
      s.marks = marks_of(s.line) | snoop_marks_next;
      snoop_marks_next = '0;
      if (s.marks != 0) marked_snoops_sent++;
      if (s.evict) evict_marks(s.line);
      snp_valid_o <= 1'b1;
      snp_o <= s;
      cr_snp--;
      foreach (ops[i]) if (ops[i].state == ST_SNOOP && ops[i].snp_id == s.id && ops[i].snp_sent == 0)
        ops[i].snp_sent = cycle;
      tn_ref_model::snoop_sent(s.line, s.op, s.evict);
    end

    // RSP
    rsp_valid_o <= 1'b0;
    if (rsp_queue.size() != 0 && cr_rsp != 0 && !chance(send_stall_pct) &&
        !(hold_notice_acks && rsp_queue[0].op == RSP_NOTICE_ACK)) begin
      fab_rsp_t r = '0;
      r = rsp_queue.pop_front();
      rsp_valid_o <= 1'b1;
      rsp_o <= r;
      cr_rsp--;
      if (r.op == RSP_NOTICE_ACK) notice_busy[r.id[NtcIdW-1:0]] = 0;
      if (r.op == RSP_CLEAR_ACK) begin
        clear_busy = 0;
        clear_ack_queued = 0;
        clear_acks_sent++;
        tn_ref_model::l2_clear_acked(clear_threads);
      end
      if (r.op inside {RSP_WRITE_ACK, RSP_GRANT}) answer_left(r.id);
    end else if (raw_rsp.size() != 0 && cr_rsp != 0) begin
      rsp_valid_o <= 1'b1;
      rsp_o <= raw_rsp.pop_front();
      cr_rsp--;
    end

    // RDAT
    rdat_valid_o <= 1'b0;
    if (dup_rdat.size() != 0) begin
      rdat_valid_o <= 1'b1;
      rdat_o <= dup_rdat.pop_front();
    end else if (free_rdat.size() != 0) begin
      rdat_valid_o <= 1'b1;
      rdat_o <= free_rdat.pop_front();
      if (cr_rdat == 0) beyond_credit++;
      else cr_rdat--;
    end else if (raw_rdat.size() != 0 && cr_rdat != 0) begin
      rdat_valid_o <= 1'b1;
      rdat_o <= raw_rdat.pop_front();
      cr_rdat--;
    end else if (rdat_jobs.size() != 0 && !chance(send_stall_pct)) send_rdat();

    tn_ref_model::tick();
  endtask

  function automatic void send_rdat();
    int pick;
    int started[$];
    int fresh;
    fab_rdat_t beat = '0;
    fresh = -1;
    foreach (rdat_jobs[i]) begin
      bit behind;
      // A second answer for one id waits until the first has left
      behind = 0;
      for (int k = 0; k < i; k++) if (rdat_jobs[k].head.id == rdat_jobs[i].head.id) behind = 1;
      if (rdat_jobs[i].started) begin
        if (!hold_second_beats && rdat_jobs[i].hold_until <= cycle) started.push_back(i);
      end else if (fresh < 0 && !behind) fresh = i;
    end
    pick = -1;
    if (started.size() != 0 && (!interleave || fresh < 0 || cr_rdat == 0 || chance(50)))
      pick = started[interleave ? rnd(started.size()) : 0];
    else if (fresh >= 0 && cr_rdat != 0) begin
      pick = fresh;
      cr_rdat--;
      rdat_jobs[pick].started = 1;
    end
    if (pick < 0) return;
    beat = rdat_jobs[pick].head;
    if (rdat_jobs[pick].two) beat.beat = rdat_jobs[pick].first_beat ^ (rdat_jobs[pick].sent == 1);
    beat.data = rdat_jobs[pick].data[beat.beat*BeatW+:BeatW];
    if (rdat_jobs[pick].sent == 1) beat.marks ^= rdat_jobs[pick].split;
    rdat_valid_o <= 1'b1;
    rdat_o <= beat;
    rdat_jobs[pick].sent++;
    if (rdat_jobs[pick].grant_after_first && rdat_jobs[pick].sent == 1) begin
      fab_rsp_t r = '0;
      r.op = RSP_GRANT;
      r.id = beat.id;
      raw_rsp.push_back(r);
      rdat_jobs[pick].hold_until = cycle + 20;
    end
    if (dup_next_beat && rdat_jobs[pick].two && rdat_jobs[pick].sent == 1) begin
      dup_next_beat = 0;
      dup_rdat.push_back(beat);
    end
    if (rdat_jobs[pick].two) begin
      fill_bytes += BeatBytes;
      if (first_fill_cycle == 0) first_fill_cycle = cycle;
      last_fill_cycle = cycle;
    end
    if (rdat_jobs[pick].sent == (rdat_jobs[pick].two ? 2 : 1)) begin
      if (!rdat_jobs[pick].bad) answer_left(beat.id);
      rdat_jobs.delete(pick);
    end
  endfunction

endmodule
