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
    }
  endgroup

  covergroup cg_rsp;
    cp_op: coverpoint rsp_op {
      bins grant = {RSP_GRANT};
      bins write_ack = {RSP_WRITE_ACK};
      bins notice_ack = {RSP_NOTICE_ACK};
      bins reserved = {RSP_RESERVED};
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
  // PROPERTIES
  // ===========================================================================
  // The ILLEGAL answer names the illegal-sequence cause
  IllegalAnswer: cover property (@(posedge clk_i) disable iff (!rst_ni)
    txn_rsp_valid_i && txn_rsp_i.kind == TRSP_ILLEGAL && txn_rsp_i.cause == CAUSE_ILLEGAL);

endmodule
