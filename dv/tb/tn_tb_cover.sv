module tn_tb_cover
  import tn_pkg::*;
(
    input logic                                clk_i,
    input logic                                rst_ni,
    input logic         [NumLdPorts-1:0]       ld_rsp_valid_i,
    input ld_rsp_t      [NumLdPorts-1:0]       ld_rsp_i,
    input logic         [NumLdPorts-1:0]       ld_cor_valid_i,
    input logic                                txn_rsp_valid_i,
    input txn_rsp_t                            txn_rsp_i,
    input logic                                req_valid_i,
    input fab_req_t                            req_i,
    input logic                                srsp_valid_i,
    input fab_srsp_t                           srsp_i,
    input logic                                snp_valid_i,
    input fab_snp_t                            snp_i,
    input logic                                rsp_valid_i,
    input fab_rsp_t                            rsp_i,
    input err_rep_t     [NumErrSrc-1:0]        err_i  // error reports on their way to the error log
);

  typedef enum logic [1:0] {
    SNOOP_SHARED,
    SNOOP_INV_PEER,
    SNOOP_INV_EVICT
  } snoop_kind_e;

  typedef enum logic [2:0] {
    LINE_ABSENT,
    LINE_S,
    LINE_E,
    LINE_M,
    LINE_WB
  } line_kind_e;

  typedef enum logic [1:0] {
    VICTIM_CLEAN,
    VICTIM_DIRTY,
    VICTIM_DIRTY_KEEP
  } victim_e;

  // SAMPLED VALUES
  logic        port;
  ld_kind_e    ld_kind;
  replay_e     replay;
  snoop_kind_e snoop_kind;
  line_kind_e  line_kind;
  cause_e      abort_cause;
  err_e        err_cause;
  req_op_e     req_op;
  rsp_op_e     rsp_op;
  snp_op_e     snp_op;
  srsp_op_e    srsp_op;
  victim_e     victim;

  // ===========================================================================
  // COVERGROUPS
  // ===========================================================================
  covergroup cg_load;
    cp_port: coverpoint port {bins port[] = {0, 1};}
    cp_kind: coverpoint ld_kind {
      bins hit = {LD_HIT};
      bins miss = {LD_MISS};
      bins replay = {LD_REPLAY};
      bins error = {LD_ERROR};
    }
    port_kind: cross cp_port, cp_kind;
  endgroup

  covergroup cg_replay;
    cp_port: coverpoint port {bins port[] = {0, 1};}
    cp_cause: coverpoint replay {
      bins bank = {RPL_BANK};
      bins install = {RPL_INSTALL};
      bins smb = {RPL_SMB};
      bins wb = {RPL_WB};
      bins mshr_full = {RPL_MSHR_FULL};
      bins merge_full = {RPL_MERGE_FULL};
      bins tag = {RPL_TAG};
      bins txn = {RPL_TXN};
    }
    port_cause: cross cp_port, cp_cause;
  endgroup

  covergroup cg_correction;
    cp_port: coverpoint port {bins port[] = {0, 1};}
  endgroup

  covergroup cg_snoop;
    cp_snoop: coverpoint snoop_kind {
      bins shared = {SNOOP_SHARED};
      bins invalid_peer = {SNOOP_INV_PEER};
      bins invalid_evict = {SNOOP_INV_EVICT};
    }
    cp_line: coverpoint line_kind {
      bins absent = {LINE_ABSENT};
      bins s = {LINE_S};
      bins e = {LINE_E};
      bins m = {LINE_M};
      bins writeback = {LINE_WB};
    }
    snoop_line: cross cp_snoop, cp_line;
  endgroup

  covergroup cg_abort;
    cp_cause: coverpoint abort_cause {
      bins uncorr = {CAUSE_UNCORR};
      bins poison = {CAUSE_POISON};
      bins conflict = {CAUSE_CONFLICT};
      bins signature = {CAUSE_SIGNATURE};
      bins capacity = {CAUSE_CAPACITY};
      bins uncacheable = {CAUSE_UNCACHEABLE};
      bins nest = {CAUSE_NEST};
      bins explicit = {CAUSE_EXPLICIT};
    }
  endgroup

  // The illegal sequences are told apart by the cause they log
  covergroup cg_illegal;
    cp_cause: coverpoint err_cause {
      bins no_begin = {ERR_TXN_NO_BEGIN};
      bins aborting = {ERR_TXN_ABORTING};
      bins ack = {ERR_TXN_ACK};
      bins no_txn = {ERR_TXN_NO_TXN};
      bins noticed = {ERR_TXN_NOTICED};
      bins uncached = {ERR_UNC_TXN};
      bins suspend = {ERR_TXN_SUSPEND};
      bins resume = {ERR_TXN_RESUME};
      bins suspended = {ERR_TXN_SUSPENDED};
    }
  endgroup

  covergroup cg_bad_input;
    cp_cause: coverpoint err_cause {
      bins fab_bad_id = {ERR_FAB_BAD_ID};
      bins fab_bad_op = {ERR_FAB_BAD_OP};
      bins fab_dup_beat = {ERR_FAB_DUP_BEAT};
      bins fab_credit = {ERR_FAB_CREDIT};
      bins fab_credit_ret = {ERR_FAB_CREDIT_RET};
      bins fab_bad_state = {ERR_FAB_BAD_STATE};
      bins poison_fill = {ERR_POISON_FILL};
      bins ecc_uncorr = {ERR_ECC_UNCORR};
      bins tag_lost = {ERR_TAG_LOST};
      bins dirty_lost = {ERR_DIRTY_LOST};
      bins ld_misaligned = {ERR_LD_MISALIGNED};
      bins st_misaligned = {ERR_ST_MISALIGNED};
      bins retire_free = {ERR_RETIRE_FREE};
      bins lq_busy = {ERR_LQ_BUSY};
      bins fab_bad_mark = {ERR_FAB_BAD_MARK};
      bins fab_mark_split = {ERR_FAB_MARK_SPLIT};
    }
  endgroup

  covergroup cg_req;
    cp_op: coverpoint req_op {
      bins read_shared = {REQ_READ_SHARED};
      bins read_unique = {REQ_READ_UNIQUE};
      bins upgrade = {REQ_UPGRADE};
      bins read_uncached = {REQ_READ_UNCACHED};
      bins write_uncached = {REQ_WRITE_UNCACHED};
      bins write_back = {REQ_WRITE_BACK};
      bins write_clean = {REQ_WRITE_CLEAN};
      bins read_set_clear = {REQ_READ_SET_CLEAR};
    }
  endgroup

  covergroup cg_rsp;
    cp_op: coverpoint rsp_op {
      bins grant = {RSP_GRANT};
      bins write_ack = {RSP_WRITE_ACK};
      bins notice_ack = {RSP_NOTICE_ACK};
      bins clear_ack = {RSP_CLEAR_ACK};
    }
  endgroup

  covergroup cg_snp;
    cp_op: coverpoint snp_op {
      bins shared = {SNP_SHARED};
      bins invalid = {SNP_INVALID};
    }
  endgroup

  covergroup cg_srsp;
    cp_op: coverpoint srsp_op {
      bins snoop = {SRSP_SNOOP};
      bins fill_ack = {SRSP_FILL_ACK};
    }
  endgroup

  covergroup cg_victim;
    cp_victim: coverpoint victim {
      bins clean = {VICTIM_CLEAN};
      bins dirty = {VICTIM_DIRTY};
      bins dirty_keep_sharer = {VICTIM_DIRTY_KEEP};
    }
  endgroup

  // Rows of the legality table of suspend and resume, as the reference model judged them
  typedef enum logic [3:0] {
    ROW_SUSPEND_ACTIVE,
    ROW_SUSPEND_ABORTING,
    ROW_SUSPEND_NO_TXN,
    ROW_SUSPEND_SUSPENDED,
    ROW_RESUME_ACTIVE,
    ROW_RESUME_ENDED,
    ROW_RESUME_NOT_SUSPENDED,
    ROW_BEGIN_SUSPENDED_ACTIVE,
    ROW_END_SUSPENDED_ACTIVE,
    ROW_BEGIN_SUSPENDED_NO_TXN,
    ROW_END_SUSPENDED_NO_TXN,
    ROW_ABORT_SUSPENDED_ACTIVE,
    ROW_ABORT_SUSPENDED_ABORTING,
    ROW_OTHER
  } mode_row_e;

  // Same-cycle cases of the meeting table for TSUSPEND and TRESUME
  typedef enum logic [2:0] {
    MEET_ABORT,
    MEET_RETIRE,
    MEET_COMMIT_WAIT,
    MEET_ACK,
    MEET_ILLEGAL_ABORT
  } meet_e;

  mode_row_e mode_row;
  meet_e     meet;
  logic      meet_resume;

  covergroup cg_mode_row;
    cp_row: coverpoint mode_row {
      bins suspend_active = {ROW_SUSPEND_ACTIVE};
      bins suspend_aborting = {ROW_SUSPEND_ABORTING};
      bins suspend_no_txn = {ROW_SUSPEND_NO_TXN};
      bins suspend_suspended = {ROW_SUSPEND_SUSPENDED};
      bins resume_active = {ROW_RESUME_ACTIVE};
      bins resume_ended = {ROW_RESUME_ENDED};
      bins resume_not_suspended = {ROW_RESUME_NOT_SUSPENDED};
      bins begin_suspended_active = {ROW_BEGIN_SUSPENDED_ACTIVE};
      bins end_suspended_active = {ROW_END_SUSPENDED_ACTIVE};
      bins begin_suspended_no_txn = {ROW_BEGIN_SUSPENDED_NO_TXN};
      bins end_suspended_no_txn = {ROW_END_SUSPENDED_NO_TXN};
      bins abort_suspended_active = {ROW_ABORT_SUSPENDED_ACTIVE};
      bins abort_suspended_aborting = {ROW_ABORT_SUSPENDED_ABORTING};
    }
  endgroup

  covergroup cg_mode_meet;
    cp_cmd: coverpoint meet_resume {bins suspend = {1'b0}; bins resume = {1'b1};}
    cp_meet: coverpoint meet {
      bins abort = {MEET_ABORT};
      bins retire = {MEET_RETIRE};
      bins commit_wait = {MEET_COMMIT_WAIT};
      bins ack = {MEET_ACK};
      bins illegal_abort = {MEET_ILLEGAL_ABORT};
    }
    cmd_meet: cross cp_cmd, cp_meet;
  endgroup

  cg_load       cov_load = new;
  cg_replay     cov_replay = new;
  cg_correction cov_correction = new;
  cg_snoop      cov_snoop = new;
  cg_abort      cov_abort = new;
  cg_illegal    cov_illegal = new;
  cg_bad_input  cov_bad_input = new;
  cg_req        cov_req = new;
  cg_rsp        cov_rsp = new;
  cg_snp        cov_snp = new;
  cg_srsp       cov_srsp = new;
  cg_victim     cov_victim = new;
  cg_mode_row   cov_mode_row = new;
  cg_mode_meet  cov_mode_meet = new;

  // ===========================================================================
  // SNOOP TRACKING
  // ===========================================================================
  // The line state is the one the L2 model granted when the snoop was sent,
  // told apart by the response: data marks M, and a WriteBack of the line that
  // is sent but not yet acknowledged marks the writeback buffer.
  typedef struct {
    bit          busy;
    snoop_kind_e kind;
    mesi_e       granted;
    bit          in_wb;
  } snoop_rec_t;

  snoop_rec_t snoops    [2**SnpIdW];
  bit         wb_busy   [WbDepth];
  line_addr_t wb_line   [WbDepth];

  function automatic bit line_in_wb(line_addr_t line);
    foreach (wb_busy[i]) if (wb_busy[i] && wb_line[i] == line) return 1;
    return 0;
  endfunction

  function automatic line_kind_e line_of(snoop_rec_t rec, fab_srsp_t answer);
    if (answer.data && (rec.in_wb || rec.granted == MESI_I)) return LINE_WB;
    if (answer.data && rec.kind == SNOOP_SHARED && !answer.shared) return LINE_WB;
    if (rec.granted == MESI_I || rec.in_wb) return LINE_ABSENT;
    if (answer.data) return LINE_M;
    if (rec.granted == MESI_S) return LINE_S;
    if (rec.kind == SNOOP_SHARED && !answer.shared) return LINE_ABSENT;
    return LINE_E;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      foreach (snoops[i]) snoops[i].busy = 0;
      foreach (wb_busy[i]) wb_busy[i] = 0;
    end else begin
      if (req_valid_i && req_i.op == REQ_WRITE_BACK && req_i.id >= WbIdBase) begin
        wb_busy[req_i.id-WbIdBase] = 1;
        wb_line[req_i.id-WbIdBase] = req_i.addr[PaW-1:OffW];
      end
      if (rsp_valid_i && rsp_i.op == RSP_WRITE_ACK && rsp_i.id >= WbIdBase) wb_busy[rsp_i.id-WbIdBase] = 0;

      if (snp_valid_i) begin
        snoops[snp_i.id].busy    = 1;
        snoops[snp_i.id].kind    = snp_i.op == SNP_SHARED ? SNOOP_SHARED : snp_i.evict ? SNOOP_INV_EVICT : SNOOP_INV_PEER;
        snoops[snp_i.id].granted = tn_tb_top.u_l2.dut_of(snp_i.line);
        snoops[snp_i.id].in_wb   = line_in_wb(snp_i.line);
      end
      if (srsp_valid_i && srsp_i.op == SRSP_SNOOP && snoops[srsp_i.snp_id].busy) begin
        snoops[srsp_i.snp_id].busy = 0;
        snoop_kind = snoops[srsp_i.snp_id].kind;
        line_kind  = line_of(snoops[srsp_i.snp_id], srsp_i);
        cov_snoop.sample();
      end
    end
  end

  // ===========================================================================
  // SAMPLING
  // ===========================================================================
  always @(posedge clk_i) begin
    if (rst_ni) begin
      // LOAD PORTS
      for (int p = 0; p < NumLdPorts; p++) begin
        port = p[0];
        if (ld_rsp_valid_i[p]) begin
          ld_kind = ld_rsp_i[p].kind;
          cov_load.sample();
          if (ld_rsp_i[p].kind == LD_REPLAY) begin
            replay = ld_rsp_i[p].replay;
            cov_replay.sample();
          end
        end
        if (ld_cor_valid_i[p]) cov_correction.sample();
      end

      // TRANSACTIONS
      if (txn_rsp_valid_i && txn_rsp_i.kind == TRSP_ABORT) begin
        abort_cause = txn_rsp_i.cause;
        cov_abort.sample();
      end

      // ERROR REPORTS
      for (int src = 0; src < NumErrSrc; src++) begin
        if (err_i[src].valid) begin
          err_cause = err_i[src].cause;
          cov_illegal.sample();
          cov_bad_input.sample();
        end
      end

      // FABRIC
      if (req_valid_i) begin
        req_op = req_i.op;
        cov_req.sample();
        if (req_i.op == REQ_WRITE_BACK) begin
          victim = req_i.keep_sharer ? VICTIM_DIRTY_KEEP : VICTIM_DIRTY;
          cov_victim.sample();
        end
      end
      if (rsp_valid_i) begin
        rsp_op = rsp_i.op;
        cov_rsp.sample();
      end
      if (snp_valid_i) begin
        snp_op = snp_i.op;
        cov_snp.sample();
      end
      if (srsp_valid_i) begin
        srsp_op = srsp_i.op;
        cov_srsp.sample();
        if (srsp_i.op == SRSP_FILL_ACK && srsp_i.victim_valid) begin
          victim = VICTIM_CLEAN;
          cov_victim.sample();
        end
      end
    end
  end

  // ===========================================================================
  // SUSPEND AND RESUME
  // ===========================================================================
  function automatic mode_row_e row_of(tn_ref_model::cmd_expect_t e);
    case (e.cmd)
      TCMD_SUSPEND:
      if (e.kind == TRSP_SUSPEND) return e.active ? ROW_SUSPEND_ACTIVE : ROW_SUSPEND_ABORTING;
      else return e.flag_before ? ROW_SUSPEND_SUSPENDED : ROW_SUSPEND_NO_TXN;
      TCMD_RESUME:
      if (e.kind == TRSP_RESUME) return e.active ? ROW_RESUME_ACTIVE : ROW_RESUME_ENDED;
      else return ROW_RESUME_NOT_SUSPENDED;
      TCMD_BEGIN, TCMD_END:
      if (!e.flag_before) return ROW_OTHER;
      else if (e.active) return e.cmd == TCMD_BEGIN ? ROW_BEGIN_SUSPENDED_ACTIVE : ROW_END_SUSPENDED_ACTIVE;
      else return e.cmd == TCMD_BEGIN ? ROW_BEGIN_SUSPENDED_NO_TXN : ROW_END_SUSPENDED_NO_TXN;
      default:
      if (!e.flag_before) return ROW_OTHER;
      else return e.active ? ROW_ABORT_SUSPENDED_ACTIVE : ROW_ABORT_SUSPENDED_ABORTING;
    endcase
  endfunction

  int unsigned rows_seen;
  int unsigned illegal_aborts_seen;
  always @(posedge clk_i) begin
    if (rst_ni) begin
      while (rows_seen < tn_ref_model::cmd_history.size()) begin
        mode_row = row_of(tn_ref_model::cmd_history[rows_seen]);
        rows_seen++;
        if (mode_row != ROW_OTHER) cov_mode_row.sample();
      end
      if (tn_tb_top.txn_cmd_valid && tn_tb_top.txn_cmd.cmd inside {TCMD_SUSPEND, TCMD_RESUME}) begin
        meet_resume = tn_tb_top.txn_cmd.cmd == TCMD_RESUME;
        // Ready is low only in the commit wait, once the two cycles after reset are over
        if (!tn_tb_top.txn_cmd_ready && tn_tb_top.since_release >= 2) begin
          meet = MEET_COMMIT_WAIT;
          cov_mode_meet.sample();
        end else if (tn_tb_top.txn_cmd_ready) begin
          if (tn_tb_top.ret_valid != '0) begin
            meet = MEET_RETIRE;
            cov_mode_meet.sample();
          end
          if (tn_tb_top.txn_abort_ack) begin
            meet = MEET_ACK;
            cov_mode_meet.sample();
          end
        end
      end
      if (txn_rsp_valid_i && txn_rsp_i.kind == TRSP_ABORT && txn_rsp_i.mode != TMODE_NONE) begin
        meet_resume = txn_rsp_i.mode == TMODE_RESUMED;
        meet = MEET_ABORT;
        cov_mode_meet.sample();
      end
      if (tn_tb_top.u_core.illegal_mode_aborts != illegal_aborts_seen) begin
        illegal_aborts_seen = tn_tb_top.u_core.illegal_mode_aborts;
        meet_resume = tn_tb_top.u_core.expected.cmd == TCMD_RESUME;
        meet = MEET_ILLEGAL_ABORT;
        cov_mode_meet.sample();
      end
    end
  end

  // ===========================================================================
  // TWO THREADS
  // ===========================================================================
  // Cells of the isolation table, as the reference model classed each access of one thread
  // against the other thread's sets
  tn_ref_model::iso_row_e    iso_row;
  tn_ref_model::iso_column_e iso_column;
  tn_ref_model::iso_kind_e   iso_kind;

  covergroup cg_isolation;
    cp_row: coverpoint iso_row {
      bins load = {tn_ref_model::ISO_LOAD};
      bins load_nonspec = {tn_ref_model::ISO_LOAD_NONSPEC};
      bins drain = {tn_ref_model::ISO_DRAIN};
    }
    cp_column: coverpoint iso_column {
      bins w_of_other = {tn_ref_model::ISO_W};
      bins r_of_other = {tn_ref_model::ISO_R};
      bins no_set = {tn_ref_model::ISO_NONE};
    }
    cp_kind: coverpoint iso_kind {
      bins plain = {tn_ref_model::ISO_PLAIN};
      bins txn = {tn_ref_model::ISO_TXN};
      bins susp = {tn_ref_model::ISO_SUSP};
    }
    row_column: cross cp_row, cp_column;
    kind_column: cross cp_kind, cp_column;
  endgroup

  // Rows of the table of meetings of the two threads. The drain and snoop checks and the installs
  // happen inside the block, so their bins count the port events that bring them within a few
  // cycles of each other (the NEAR bins), not the meeting itself.
  typedef enum logic [5:0] {
    MEET2_ABORT_IN_COMMIT_WAIT,
    MEET2_COMMIT_COMMIT,
    MEET2_COMMIT_ABORT,
    MEET2_ABORT_ABORT,
    MEET2_ONE_EVENT_BOTH,
    MEET2_DECISION_RETIRE_OWN,
    MEET2_DECISION_RETIRE_OTHER,
    MEET2_RETIRES_ONE_LINE,
    MEET2_STORE_NEAR_COMMIT_SET,
    MEET2_STORE_NEAR_COMMIT_NONE,
    MEET2_STORE_NEAR_ABORT,
    MEET2_TXN_STORE_NEAR_OWN_ABORT,
    MEET2_STORE_NEAR_RETIRE,
    MEET2_STORE_NEAR_SQUASH,
    MEET2_STORE_NEAR_LOAD,
    MEET2_DRAINS_ONE_LINE,
    MEET2_LOAD_C1_DECISION,
    MEET2_LOAD_C1_AFTER_DECISION,
    MEET2_NONSPEC_AT_DECISION,
    MEET2_NONSPEC_AFTER_COMMIT,
    MEET2_NONSPEC_AFTER_NEXT_BEGIN,
    MEET2_LOADS_ONE_LINE,
    MEET2_LOAD_C1_RETIRE,
    MEET2_SNOOP_NEAR_DECISION,
    MEET2_SNOOP_NEAR_RETIRE,
    MEET2_SNOOP_NEAR_LOAD,
    MEET2_FILL_NEAR_DECISION,
    MEET2_CAPACITY_AT_TEND,
    MEET2_DECLINED_FILL,
    MEET2_COMMANDS,
    MEET2_ACK_COMMAND,
    MEET2_STORE_OTHER_YOUNGEST
  } meet2_e;

  meet2_e meet2;

  covergroup cg_meeting2;
    cp_row: coverpoint meet2 {
      bins abort_in_commit_wait = {MEET2_ABORT_IN_COMMIT_WAIT};
      bins commit_commit = {MEET2_COMMIT_COMMIT};
      bins commit_abort = {MEET2_COMMIT_ABORT};
      bins abort_abort = {MEET2_ABORT_ABORT};
      bins one_event_both = {MEET2_ONE_EVENT_BOTH};
      bins decision_retire_own = {MEET2_DECISION_RETIRE_OWN};
      bins decision_retire_other = {MEET2_DECISION_RETIRE_OTHER};
      bins retires_one_line = {MEET2_RETIRES_ONE_LINE};
      bins store_near_commit_set = {MEET2_STORE_NEAR_COMMIT_SET};
      bins store_near_commit_none = {MEET2_STORE_NEAR_COMMIT_NONE};
      bins store_near_abort = {MEET2_STORE_NEAR_ABORT};
      bins txn_store_near_own_abort = {MEET2_TXN_STORE_NEAR_OWN_ABORT};
      bins store_near_retire = {MEET2_STORE_NEAR_RETIRE};
      bins store_near_squash = {MEET2_STORE_NEAR_SQUASH};
      bins store_near_load = {MEET2_STORE_NEAR_LOAD};
      bins drains_one_line = {MEET2_DRAINS_ONE_LINE};
      bins load_c1_decision = {MEET2_LOAD_C1_DECISION};
      bins load_c1_after_decision = {MEET2_LOAD_C1_AFTER_DECISION};
      bins nonspec_at_decision = {MEET2_NONSPEC_AT_DECISION};
      bins nonspec_after_commit = {MEET2_NONSPEC_AFTER_COMMIT};
      bins nonspec_after_next_begin = {MEET2_NONSPEC_AFTER_NEXT_BEGIN};
      bins loads_one_line = {MEET2_LOADS_ONE_LINE};
      bins load_c1_retire = {MEET2_LOAD_C1_RETIRE};
      bins snoop_near_decision = {MEET2_SNOOP_NEAR_DECISION};
      bins snoop_near_retire = {MEET2_SNOOP_NEAR_RETIRE};
      bins snoop_near_load = {MEET2_SNOOP_NEAR_LOAD};
      bins fill_near_decision = {MEET2_FILL_NEAR_DECISION};
      bins capacity_at_tend = {MEET2_CAPACITY_AT_TEND};
      bins declined_fill = {MEET2_DECLINED_FILL};
      bins commands = {MEET2_COMMANDS};
      bins ack_command = {MEET2_ACK_COMMAND};
      bins store_other_youngest = {MEET2_STORE_OTHER_YOUNGEST};
    }
  endgroup

  cg_isolation cov_isolation = new;
  cg_meeting2  cov_meeting2 = new;

  // PORT HISTORY
  // Port events of both threads with the edge that sampled them, kept for eight cycles
  typedef struct {
    longint unsigned at;
    thread_t         thread;
    line_addr_t      line;
    bit              flag;  // nonspec for loads and replays, txn for stores
  } port_event_t;

  port_event_t loads_seen[$];
  port_event_t retires_seen[$];
  port_event_t stores_seen[$];
  port_event_t squashes_seen[$];
  port_event_t snoops_seen[$];
  port_event_t fills_seen[$];
  port_event_t nonspec_replays[$];
  port_event_t decisions[$];  // edge of the response; flag set for a commit
  longint unsigned begin_at[NumThreads];
  logic [NumThreads-1:0] tend_waiting;

  function automatic void prune(ref port_event_t events[$]);
    while (events.size() != 0 && events[0].at + 8 < tn_tb_pkg::cycle) void'(events.pop_front());
  endfunction

  function automatic line_addr_t addr_line(logic [PaW-1:0] addr);
    return addr[PaW-1:OffW];
  endfunction

  function automatic port_event_t event_of(thread_t thread, line_addr_t line, bit flag);
    port_event_t e;
    e.at = tn_tb_pkg::cycle;
    e.thread = thread;
    e.line = line;
    e.flag = flag;
    return e;
  endfunction

  function automatic void meet2_sample(meet2_e row);
    meet2 = row;
    cov_meeting2.sample();
  endfunction

  function automatic bit in_sets(line_addr_t line, thread_t t);
    return tn_ref_model::in_read_set(line, t) || tn_ref_model::in_write_set(line, t);
  endfunction

  always @(posedge clk_i) begin
    if (rst_ni) begin
      logic [NumThreads-1:0] rsp_valid;
      txn_rsp_t              rsp[NumThreads];
      logic [NumThreads-1:0] cmd_taken;

      // ISOLATION CELLS
      while (tn_ref_model::iso_events.size() != 0) begin
        tn_ref_model::iso_event_t e;
        e = tn_ref_model::iso_events.pop_front();
        iso_row = e.row;
        iso_column = e.column;
        iso_kind = e.kind;
        cov_isolation.sample();
      end

      // PORT EVENTS OF THIS EDGE
      rsp_valid = {tn_tb_top.txn_rsp_valid_t1, tn_tb_top.txn_rsp_valid};
      rsp[0] = tn_tb_top.txn_rsp;
      rsp[1] = tn_tb_top.txn_rsp_t1;
      cmd_taken = {tn_tb_top.txn_cmd_valid_t1 && tn_tb_top.txn_cmd_ready_t1,
                   tn_tb_top.txn_cmd_valid && tn_tb_top.txn_cmd_ready};
      for (int p = 0; p < NumLdPorts; p++) begin
        if (tn_tb_top.ld_req_valid[p] && tn_tb_top.ld_req_ready[p])
          loads_seen.push_back(event_of(tn_tb_top.ld_req[p].thread, addr_line(tn_tb_top.ld_req[p].addr),
                                        tn_tb_top.ld_req[p].nonspec));
        if (ld_rsp_valid_i[p] && ld_rsp_i[p].kind == LD_REPLAY && ld_rsp_i[p].replay == RPL_TXN &&
            tn_tb_top.u_core.lq[ld_rsp_i[p].lq_id].nonspec)
          nonspec_replays.push_back(event_of(tn_tb_top.u_core.lq[ld_rsp_i[p].lq_id].thread,
                                             addr_line(tn_tb_top.u_core.lq[ld_rsp_i[p].lq_id].addr), 1));
      end
      for (int r = 0; r < NumRetire; r++)
        if (tn_tb_top.ret_valid[r])
          retires_seen.push_back(event_of(tn_tb_top.u_core.lq[tn_tb_top.ret_lq_id[r]].thread,
                                          addr_line(tn_tb_top.u_core.lq[tn_tb_top.ret_lq_id[r]].addr), 0));
      if (tn_tb_top.sq_valid)
        for (int i = 0; i < LqDepth; i++)
          if (tn_tb_top.sq_mask[i])
            squashes_seen.push_back(event_of(tn_tb_top.u_core.lq[i].thread, addr_line(tn_tb_top.u_core.lq[i].addr), 0));
      if (tn_tb_top.st_req_valid && tn_tb_top.st_req_ready) begin
        port_event_t e;
        e = event_of(tn_tb_top.st_req.thread, addr_line(tn_tb_top.st_req.addr), tn_tb_top.st_req.txn);
        if (stores_seen.size() != 0 && stores_seen[$].at + 1 == tn_tb_pkg::cycle && stores_seen[$].thread != e.thread)
          meet2_sample(MEET2_STORE_OTHER_YOUNGEST);
        foreach (stores_seen[i])
          if (stores_seen[i].thread != e.thread && stores_seen[i].line == e.line) meet2_sample(MEET2_DRAINS_ONE_LINE);
        foreach (loads_seen[i])
          if (loads_seen[i].thread != e.thread && loads_seen[i].line == e.line && loads_seen[i].at + 4 >= tn_tb_pkg::cycle)
            meet2_sample(MEET2_STORE_NEAR_LOAD);
        foreach (retires_seen[i])
          if (retires_seen[i].thread != e.thread && retires_seen[i].line == e.line && retires_seen[i].at + 4 >= tn_tb_pkg::cycle)
            meet2_sample(MEET2_STORE_NEAR_RETIRE);
        foreach (squashes_seen[i])
          if (squashes_seen[i].thread != e.thread && squashes_seen[i].line == e.line && squashes_seen[i].at + 4 >= tn_tb_pkg::cycle)
            meet2_sample(MEET2_STORE_NEAR_SQUASH);
        stores_seen.push_back(e);
      end
      if (snp_valid_i) begin
        snoops_seen.push_back(event_of(0, snp_i.line, 0));
        foreach (retires_seen[i]) if (retires_seen[i].line == snp_i.line && retires_seen[i].at + 3 >= tn_tb_pkg::cycle)
          meet2_sample(MEET2_SNOOP_NEAR_RETIRE);
        foreach (loads_seen[i]) if (loads_seen[i].line == snp_i.line && loads_seen[i].at + 3 >= tn_tb_pkg::cycle)
          meet2_sample(MEET2_SNOOP_NEAR_LOAD);
      end
      if (srsp_valid_i && srsp_i.op == SRSP_FILL_ACK) begin
        fills_seen.push_back(event_of(0, srsp_i.line, srsp_i.installed));
        // A demand fill declined: a load of the line was answered RPL_TXN after its MISS
        if (!srsp_i.installed)
          foreach (tn_tb_top.u_core.lq[i])
            if (addr_line(tn_tb_top.u_core.lq[i].addr) == srsp_i.line &&
                tn_tb_top.u_core.result_woke.exists(tn_tb_top.u_core.lq[i].tag) &&
                tn_tb_top.u_core.result_rpl_txn.exists(tn_tb_top.u_core.lq[i].tag)) begin
              meet2_sample(MEET2_DECLINED_FILL);
              break;
            end
      end

      // SAME-CYCLE LOADS AND RETIRES
      foreach (loads_seen[i])
        foreach (loads_seen[j])
          if (i < j && loads_seen[i].at == tn_tb_pkg::cycle && loads_seen[j].at == tn_tb_pkg::cycle &&
              loads_seen[i].thread != loads_seen[j].thread && loads_seen[i].line == loads_seen[j].line)
            meet2_sample(MEET2_LOADS_ONE_LINE);
      foreach (loads_seen[i])
        if (loads_seen[i].at + 1 == tn_tb_pkg::cycle && tn_tb_top.ret_valid != '0) begin
          meet2_sample(MEET2_LOAD_C1_RETIRE);
          break;
        end
      foreach (retires_seen[i])
        foreach (retires_seen[j])
          if (i < j && retires_seen[i].at == tn_tb_pkg::cycle && retires_seen[j].at == tn_tb_pkg::cycle &&
              retires_seen[i].thread != retires_seen[j].thread && retires_seen[i].line == retires_seen[j].line)
            meet2_sample(MEET2_RETIRES_ONE_LINE);

      // COMMANDS
      if (cmd_taken == '1) meet2_sample(MEET2_COMMANDS);
      if ((cmd_taken[0] && tn_tb_top.txn_abort_ack_t1) || (cmd_taken[1] && tn_tb_top.txn_abort_ack))
        meet2_sample(MEET2_ACK_COMMAND);
      for (int t = 0; t < NumThreads; t++) begin
        txn_cmd_e c;
        c = t == 0 ? tn_tb_top.txn_cmd.cmd : tn_tb_top.txn_cmd_t1.cmd;
        if (cmd_taken[t] && c == TCMD_BEGIN) begin_at[t] = tn_tb_pkg::cycle;
        if (cmd_taken[t] && c == TCMD_END && tn_ref_model::thread_depth(thread_t'(t)) == 1) tend_waiting[t] = 1;
      end

      // DECISIONS
      if (rsp_valid == '1 && rsp[0].kind inside {TRSP_COMMIT, TRSP_ABORT} && rsp[1].kind inside {TRSP_COMMIT, TRSP_ABORT})
      begin
        if (rsp[0].kind == TRSP_COMMIT && rsp[1].kind == TRSP_COMMIT) meet2_sample(MEET2_COMMIT_COMMIT);
        else if (rsp[0].kind != rsp[1].kind) meet2_sample(MEET2_COMMIT_ABORT);
        else begin
          meet2_sample(MEET2_ABORT_ABORT);
          if (rsp[0].cause != CAUSE_EXPLICIT && rsp[1].cause != CAUSE_EXPLICIT) meet2_sample(MEET2_ONE_EVENT_BOTH);
        end
      end
      for (int t = 0; t < NumThreads; t++) begin
        thread_t b;
        b = t == 0 ? 1'b1 : 1'b0;
        if (!rsp_valid[t] || !(rsp[t].kind inside {TRSP_COMMIT, TRSP_ABORT})) continue;
        if (rsp[t].kind == TRSP_ABORT && tend_waiting[t]) begin
          meet2_sample(MEET2_ABORT_IN_COMMIT_WAIT);
          if (rsp[t].cause == CAUSE_CAPACITY) meet2_sample(MEET2_CAPACITY_AT_TEND);
        end
        tend_waiting[t] = 0;
        foreach (retires_seen[i])
          if (retires_seen[i].at + 1 == tn_tb_pkg::cycle)
            meet2_sample(retires_seen[i].thread == t ? MEET2_DECISION_RETIRE_OWN : MEET2_DECISION_RETIRE_OTHER);
        foreach (loads_seen[i])
          if (loads_seen[i].thread == b && tn_ref_model::in_write_set(loads_seen[i].line, thread_t'(t))) begin
            if (loads_seen[i].at + 2 == tn_tb_pkg::cycle) meet2_sample(MEET2_LOAD_C1_DECISION);
            if (loads_seen[i].at + 1 == tn_tb_pkg::cycle) meet2_sample(MEET2_LOAD_C1_AFTER_DECISION);
          end
        foreach (nonspec_replays[i])
          if (nonspec_replays[i].thread == b && nonspec_replays[i].at + 1 == tn_tb_pkg::cycle && rsp[t].kind == TRSP_ABORT)
            meet2_sample(MEET2_NONSPEC_AT_DECISION);
        foreach (stores_seen[i])
          if (stores_seen[i].thread == b && stores_seen[i].at + 5 >= tn_tb_pkg::cycle) begin
            if (rsp[t].kind == TRSP_COMMIT)
              meet2_sample(in_sets(stores_seen[i].line, thread_t'(t)) ? MEET2_STORE_NEAR_COMMIT_SET :
                           MEET2_STORE_NEAR_COMMIT_NONE);
            else if (rsp[t].cause != CAUSE_CONFLICT) meet2_sample(MEET2_STORE_NEAR_ABORT);
          end
        foreach (stores_seen[i])
          if (stores_seen[i].thread == t && stores_seen[i].flag && stores_seen[i].at + 5 >= tn_tb_pkg::cycle &&
              rsp[t].kind == TRSP_ABORT)
            meet2_sample(MEET2_TXN_STORE_NEAR_OWN_ABORT);
        foreach (snoops_seen[i]) if (snoops_seen[i].at + 4 >= tn_tb_pkg::cycle) meet2_sample(MEET2_SNOOP_NEAR_DECISION);
        foreach (fills_seen[i]) if (fills_seen[i].at + 4 >= tn_tb_pkg::cycle) meet2_sample(MEET2_FILL_NEAR_DECISION);
        decisions.push_back(event_of(thread_t'(t), '0, rsp[t].kind == TRSP_COMMIT));
      end
      foreach (nonspec_replays[i])
        if (nonspec_replays[i].at == tn_tb_pkg::cycle)
          foreach (decisions[j])
            if (decisions[j].thread != nonspec_replays[i].thread && decisions[j].flag && decisions[j].at <= tn_tb_pkg::cycle) begin
              meet2_sample(MEET2_NONSPEC_AFTER_COMMIT);
              // The next TBEGIN can be taken in the cycle of the commit response at the earliest
              if (begin_at[decisions[j].thread] >= decisions[j].at && begin_at[decisions[j].thread] < tn_tb_pkg::cycle)
                meet2_sample(MEET2_NONSPEC_AFTER_NEXT_BEGIN);
            end

      prune(loads_seen);
      prune(retires_seen);
      prune(stores_seen);
      prune(squashes_seen);
      prune(snoops_seen);
      prune(fills_seen);
      prune(nonspec_replays);
      prune(decisions);
    end else tend_waiting = '0;
  end

  // ===========================================================================
  // READ-SET EXTENSION
  // ===========================================================================
  // Tracking moves of each thread, from the state the reference model follows at the ports
  typedef enum logic [3:0] {
    RS_MOVE_IDLE_TRACK,
    RS_MOVE_TRACK_CLEAR_WAIT,
    RS_MOVE_TRACK_IDLE,
    RS_MOVE_CLEAR_WAIT_SENT,
    RS_MOVE_SENT_TRACK,
    RS_MOVE_SENT_IDLE,
    RS_MOVE_RESET_TRACK,
    RS_MOVE_RESET_CLEAR_WAIT,
    RS_MOVE_RESET_CLEAR_SENT,
    RS_MOVE_OTHER
  } rs_move_e;

  rs_move_e  rs_move;
  logic      rs_thread;
  rs_state_e rs_last[NumThreads];

  covergroup cg_rs_move;
    cp_thread: coverpoint rs_thread {bins thread[] = {0, 1};}
    cp_move: coverpoint rs_move {
      bins idle_track = {RS_MOVE_IDLE_TRACK};
      bins track_clear_wait = {RS_MOVE_TRACK_CLEAR_WAIT};
      bins track_idle = {RS_MOVE_TRACK_IDLE};
      bins clear_wait_sent = {RS_MOVE_CLEAR_WAIT_SENT};
      bins sent_track = {RS_MOVE_SENT_TRACK};
      bins sent_idle = {RS_MOVE_SENT_IDLE};
      bins reset_track = {RS_MOVE_RESET_TRACK};
      bins reset_clear_wait = {RS_MOVE_RESET_CLEAR_WAIT};
      bins reset_clear_sent = {RS_MOVE_RESET_CLEAR_SENT};
    }
    thread_move: cross cp_thread, cp_move;
  endgroup

  cg_rs_move cov_rs_move = new;

  function automatic rs_move_e move_of(rs_state_e from, rs_state_e to);
    case ({from, to})
      {RS_IDLE, RS_TRACK}: return RS_MOVE_IDLE_TRACK;
      {RS_TRACK, RS_CLEAR_WAIT}: return RS_MOVE_TRACK_CLEAR_WAIT;
      {RS_TRACK, RS_IDLE}: return RS_MOVE_TRACK_IDLE;
      {RS_CLEAR_WAIT, RS_CLEAR_SENT}: return RS_MOVE_CLEAR_WAIT_SENT;
      {RS_CLEAR_SENT, RS_TRACK}: return RS_MOVE_SENT_TRACK;
      {RS_CLEAR_SENT, RS_IDLE}: return RS_MOVE_SENT_IDLE;
      default: return RS_MOVE_OTHER;
    endcase
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int t = 0; t < NumThreads; t++) begin
        rs_thread = t[0];
        if (rs_last[t] != RS_IDLE) begin
          rs_move = rs_last[t] == RS_TRACK ? RS_MOVE_RESET_TRACK :
                    rs_last[t] == RS_CLEAR_WAIT ? RS_MOVE_RESET_CLEAR_WAIT : RS_MOVE_RESET_CLEAR_SENT;
          cov_rs_move.sample();
        end
        rs_last[t] = RS_IDLE;
      end
    end else begin
      for (int t = 0; t < NumThreads; t++) begin
        rs_state_e now;
        now = tn_ref_model::rs_state(t);
        if (now != rs_last[t] && tn_ref_model::rs_state_known(t)) begin
          rs_thread = t[0];
          rs_move = move_of(rs_last[t], now);
          // A move that the tracking states do not have is an error, not a bin to reach
          if (rs_move == RS_MOVE_OTHER)
            $error("thread %0d moved from %s to %s, which is no move of the tracking states", t, rs_last[t].name(),
                   now.name());
          cov_rs_move.sample();
          rs_last[t] = now;
        end
      end
    end
  end

  // Marks at the ports
  ClearOneThread: cover property (@(posedge clk_i) disable iff (!rst_ni)
    req_valid_i && req_i.op == REQ_READ_SET_CLEAR && $onehot(req_i.marks));
  ClearBothThreads: cover property (@(posedge clk_i) disable iff (!rst_ni)
    req_valid_i && req_i.op == REQ_READ_SET_CLEAR && req_i.marks == 2'b11);
  MarkedWriteBack: cover property (@(posedge clk_i) disable iff (!rst_ni)
    req_valid_i && req_i.op == REQ_WRITE_BACK && req_i.marks != '0);
  MarkedNotice: cover property (@(posedge clk_i) disable iff (!rst_ni)
    srsp_valid_i && srsp_i.op == SRSP_FILL_ACK && srsp_i.victim_valid && srsp_i.victim_marks != '0);
  MarkedNoticeBoth: cover property (@(posedge clk_i) disable iff (!rst_ni)
    srsp_valid_i && srsp_i.op == SRSP_FILL_ACK && srsp_i.victim_valid && srsp_i.victim_marks == 2'b11);
  SnpSharedMarked: cover property (@(posedge clk_i) disable iff (!rst_ni)
    snp_valid_i && snp_i.op == SNP_SHARED && snp_i.marks != '0);
  SnpInvalidMarked: cover property (@(posedge clk_i) disable iff (!rst_ni)
    snp_valid_i && snp_i.op == SNP_INVALID && !snp_i.evict && snp_i.marks != '0);
  SnpEvictMarked: cover property (@(posedge clk_i) disable iff (!rst_ni)
    snp_valid_i && snp_i.op == SNP_INVALID && snp_i.evict && snp_i.marks != '0);
  AnswerMarked: cover property (@(posedge clk_i) disable iff (!rst_ni)
    tn_tb_top.rdat_valid && tn_tb_top.rdat.marks != '0);
  ClearAck: cover property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_valid_i && rsp_i.op == RSP_CLEAR_ACK);

  // Cases of the extension's directed tests, by their index in case_e of tn_tb_rsx_tests
  RsxRx1Clean: cover property (@(posedge clk_i) tn_tb_top.u_rsx_tests.reached[0]);
  RsxRx1Dirty: cover property (@(posedge clk_i) tn_tb_top.u_rsx_tests.reached[1]);
  RsxRx2: cover property (@(posedge clk_i) tn_tb_top.u_rsx_tests.reached[2]);
  RsxRx3: cover property (@(posedge clk_i) tn_tb_top.u_rsx_tests.reached[3]);
  RsxRx4: cover property (@(posedge clk_i) tn_tb_top.u_rsx_tests.reached[4]);
  RsxRx5: cover property (@(posedge clk_i) tn_tb_top.u_rsx_tests.reached[5]);
  RsxInvBefore: cover property (@(posedge clk_i) tn_tb_top.u_rsx_tests.reached[6]);
  RsxInvNear: cover property (@(posedge clk_i) tn_tb_top.u_rsx_tests.reached[7]);
  RsxInvAfter: cover property (@(posedge clk_i) tn_tb_top.u_rsx_tests.reached[8]);
  RsxInvAcked: cover property (@(posedge clk_i) tn_tb_top.u_rsx_tests.reached[9]);
  RsxOldMarkClear: cover property (@(posedge clk_i) tn_tb_top.u_rsx_tests.reached[10]);
  RsxSigNewTxn: cover property (@(posedge clk_i) tn_tb_top.u_rsx_tests.reached[11]);
  RsxL2Evict: cover property (@(posedge clk_i) tn_tb_top.u_rsx_tests.reached[12]);
  RsxSiblingInstall: cover property (@(posedge clk_i) tn_tb_top.u_rsx_tests.reached[13]);
  RsxRsExtSetLate: cover property (@(posedge clk_i) tn_tb_top.u_rsx_tests.reached[14]);
  RsxRsExtClearLate: cover property (@(posedge clk_i) tn_tb_top.u_rsx_tests.reached[15]);
  RsxDecisionInv: cover property (@(posedge clk_i) tn_tb_top.u_rsx_tests.reached[16]);
  RsxDecisionShared: cover property (@(posedge clk_i) tn_tb_top.u_rsx_tests.reached[17]);
  RsxSuspended: cover property (@(posedge clk_i) tn_tb_top.u_rsx_tests.reached[18]);
  RsxNoticesFull: cover property (@(posedge clk_i) tn_tb_top.u_rsx_tests.reached[19]);
  RsxReset: cover property (@(posedge clk_i) tn_tb_top.u_rsx_tests.reached[20]);
  RsxBadSnoop: cover property (@(posedge clk_i) tn_tb_top.u_rsx_tests.reached[21]);
  RsxBadAnswer: cover property (@(posedge clk_i) tn_tb_top.u_rsx_tests.reached[22]);
  RsxSplit: cover property (@(posedge clk_i) tn_tb_top.u_rsx_tests.reached[23]);
  RsxUnsolicitedAck: cover property (@(posedge clk_i) tn_tb_top.u_rsx_tests.reached[24]);
  RsxLarge: cover property (@(posedge clk_i) tn_tb_top.u_rsx_tests.reached[25]);
  RsxRandom: cover property (@(posedge clk_i) tn_tb_top.u_rsx_tests.reached[26]);
  RsxSpurious: cover property (@(posedge clk_i) tn_tb_top.u_rsx_tests.reached[27]);
  RsxClearCredit: cover property (@(posedge clk_i) tn_tb_top.u_rsx_tests.reached[28]);
  RsxPulseSnoop: cover property (@(posedge clk_i) tn_tb_top.u_rsx_tests.reached[29]);
  RsxPulseAnswer: cover property (@(posedge clk_i) tn_tb_top.u_rsx_tests.reached[30]);

  // ===========================================================================
  // PROPERTIES
  // ===========================================================================
  // The ILLEGAL answer names the illegal-sequence cause
  IllegalAnswer: cover property (@(posedge clk_i) disable iff (!rst_ni)
    txn_rsp_valid_i && txn_rsp_i.kind == TRSP_ILLEGAL && txn_rsp_i.cause == CAUSE_ILLEGAL);

endmodule
