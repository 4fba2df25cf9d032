// Load and store side: load pipes, load tracking, store merge buffer, retire and notices.
module tn_lsu
  import tn_pkg::*;
(
    input logic clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertions use the reset as their disable condition
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // LOAD PORTS
    input  logic    [NumLdPorts-1:0] ld_req_valid_i,
    output logic    [NumLdPorts-1:0] ld_req_ready_o,
    input  ld_req_t [NumLdPorts-1:0] ld_req_i,
    output logic    [NumLdPorts-1:0] ld_rsp_valid_o,
    output ld_rsp_t [NumLdPorts-1:0] ld_rsp_o,
    output logic    [NumLdPorts-1:0] ld_cor_valid_o,
    output ld_cor_t [NumLdPorts-1:0] ld_cor_o,

    // STORE PORT
    input  logic         st_req_valid_i,
    output logic         st_req_ready_o,
    input  st_req_t      st_req_i,
    output thread_mask_t st_idle_o,

    // RETIRE, SQUASH AND NOTICES
    input  logic [NumRetire-1:0]            ret_valid_i,
    input  logic [NumRetire-1:0][LqIdW-1:0] ret_lq_id_i,
    input  logic                            sq_valid_i,
    input  logic [  LqDepth-1:0]            sq_mask_i,
    output logic                            ntc_valid_o,
    output logic [  LqDepth-1:0]            ntc_mask_o,

    // TAG PIPE
    output tag_lookup_req_t [NumLdPorts-1:0] lp_tag_req_o,
    input  tag_lookup_rsp_t [NumLdPorts-1:0] lp_tag_rsp_i,
    output line_ref_t       [NumLdPorts-1:0] lp_pclr_o,
    output line_ref_t       [NumLdPorts-1:0] lp_poison_o,
    output line_thr_t       [ NumRetire-1:0] ret_rset_o,
    output s_drain_req_t                     drain_req_o,
    input  logic                             drain_ready_i,
    input  s_drain_done_t                    drain_done_i,
    input  drain_halt_t                      drain_halt_i,
    output probe_req_t                       own_probe_o,
    input  logic                             own_probe_ready_i,
    output scrub_req_t                       scrub_req_o,
    input  logic                             scrub_ready_i,
    input  loss_t                            s_loss_i,
    input  loss_t                            m_loss_i,
    input  loss_t                            m_loss_next_i,  // the line of m_loss_i in the next cycle
    input  loss_t                            p_loss_i,
    input  loss_t           [SibWinDepth-1:0] sib_win_i,   // open sibling drain windows
    input  logic            [SibWinDepth-1:0] sib_win_txn_i,  // of transactional drains
    input  line_ref_t                        snp_line_i,  // line a checked snoop found present
    output logic                             snp_held_o,  // an unretired load has read it

    // DATA ARRAY
    output lp_rd_req_t [NumLdPorts-1:0]            lp_rd_req_o,
    input  logic       [NumLdPorts-1:0]            lp_bank_busy_i,
    input  lp_rd_rsp_t [NumLdPorts-1:0]            lp_rd_rsp_i,
    input  logic       [NumLdPorts-1:0][WordW-1:0] lp_cor_data_i,

    // MISS HANDLING
    output miss_req_t  [NumLdPorts-1:0] lp_miss_req_o,
    output logic       [NumLdPorts-1:0] lp_miss_go_o,
    input  miss_rsp_t  [NumLdPorts-1:0] lp_miss_rsp_i,
    input  own_rsp_t                    own_rsp_i,
    input  mshr_done_t                  mshr_done_i,
    input  own_done_t                   own_done_i,
    input  logic       [   NumMshr-1:0] own_live_i,
    input  slot_ev_t                    slot_ready_i,
    output slot_ev_t                    slot_done_o,
    input  slot_ev_t                    slot_acked_i,
    output logic       [   FbDepth-1:0] slot_nonspec_o,
    input  inst_done_t                  inst_done_i,
    output fb_rd_req_t [NumLdPorts-1:0] fb_rd_req_o,
    input  fb_rd_rsp_t [NumLdPorts-1:0] fb_rd_rsp_i,
    output logic                        unc_st_valid_o,
    output st_req_t                     unc_st_o,
    input  logic                        unc_st_ready_i,
    input  logic                        unc_st_done_i,

    // TRANSACTIONS AND PREFETCH
    input  txn_state_t   [NumThreads-1:0] txn_i,
    output lsu_txn_ev_t  [NumThreads-1:0] txn_ev_o,
    output thread_mask_t                  smb_txn_busy_o,
    output pf_train_t    [NumLdPorts-1:0] pf_train_o,

    // CONFIGURATION AND STATUS
    input  cfg_t     cfg_i,
    output ev_vec_t  ev_o,
    output err_bundle_t err_o
);

  `include "tn_assert.svh"

  import tn_lsu_pkg::*;

  // Ready and credit-like outputs stay low until the first cycle after reset
  logic ready_en_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_en_q <= 1'b0;
    end else begin
      ready_en_q <= 1'b1;
    end
  end

  // LOAD PIPES
  ltt_replay_t [NumLdPorts-1:0]               replay;
  logic        [NumLdPorts-1:0]               replay_stale;
  ltt_wr_t     [NumLdPorts-1:0]               ltt_wr;
  slot_ev_t    [NumLdPorts-1:0]               slot_hold;
  logic        [NumLdPorts-1:0]               take;
  logic        [NumLdPorts-1:0][   LqIdW-1:0] take_lq_id;
  logic        [NumLdPorts-1:0][         1:0] rerun;
  logic        [NumLdPorts-1:0][ LqDepth-1:0] pipe_ntc;
  smb_lookup_t [NumLdPorts-1:0]               smb_lookup;
  smb_match_t  [NumLdPorts-1:0]               smb_match;
  logic        [NumLdPorts-1:0][  SmbIdW-1:0] smb_rd_idx;
  logic        [NumLdPorts-1:0][WordSelW-1:0] smb_rd_word;
  logic        [NumLdPorts-1:0][   WordW-1:0] smb_rd_data;
  scrub_req_t  [NumLdPorts-1:0]               pipe_scrub;
  lsu_txn_ev_t [NumLdPorts-1:0][NumThreads-1:0] pipe_txn_ev;
  logic        [NumLdPorts-1:0]               hit_ev;
  logic        [NumLdPorts-1:0]               miss_ev;
  replay_e     [NumLdPorts-1:0]               replay_ev;
  err_rep_t    [NumLdPorts-1:0]               pipe_err;
  logic        [NumLdPorts-1:0]               ltt_first;
  logic        [NumLdPorts-1:0]               pipe_held;
  drain_wr_t                                  txn_write;

  // UNCACHED ORDER
  logic [SmbIdW:0]        unc_taken;
  logic [SmbIdW:0]        unc_sent;
  logic [NumLdPorts-1:0]  pipe_unc_wait;
  logic [NumLdPorts-1:0]  pipe_unc_hold;
  logic                   ltt_unc_wait;
  logic                   ltt_unc_hold;
  logic                   unc_wait;

  assign unc_wait = ltt_unc_wait || |pipe_unc_wait;

  for (genvar p = 0; p < NumLdPorts; p++) begin : g_pipe
    tn_lsu_pipe #(
        .Port(p)
    ) u_pipe (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .ready_en_i    (ready_en_q),
        .req_valid_i   (ld_req_valid_i[p]),
        .req_ready_o   (ld_req_ready_o[p]),
        .req_i         (ld_req_i[p]),
        .rsp_valid_o   (ld_rsp_valid_o[p]),
        .rsp_o         (ld_rsp_o[p]),
        .cor_valid_o   (ld_cor_valid_o[p]),
        .cor_o         (ld_cor_o[p]),
        .replay_i      (replay[p]),
        .replay_stale_i(replay_stale[p]),
        .ltt_wr_o      (ltt_wr[p]),
        .first_i       (ltt_first[p]),
        .slot_hold_o   (slot_hold[p]),
        .take_o        (take[p]),
        .take_lq_id_o  (take_lq_id[p]),
        .rerun_o       (rerun[p]),
        .ntc_mask_o    (pipe_ntc[p]),
        .ret_rset_i    (ret_rset_o),
        .tag_req_o     (lp_tag_req_o[p]),
        .tag_rsp_i     (lp_tag_rsp_i[p]),
        .pclr_o        (lp_pclr_o[p]),
        .poison_o      (lp_poison_o[p]),
        .rd_req_o      (lp_rd_req_o[p]),
        .bank_busy_i   (lp_bank_busy_i[p]),
        .rd_rsp_i      (lp_rd_rsp_i[p]),
        .cor_data_i    (lp_cor_data_i[p]),
        .scrub_o       (pipe_scrub[p]),
        .miss_req_o    (lp_miss_req_o[p]),
        .miss_go_o     (lp_miss_go_o[p]),
        .miss_rsp_i    (lp_miss_rsp_i[p]),
        .mshr_done_i   (mshr_done_i),
        .fb_rd_req_o   (fb_rd_req_o[p]),
        .fb_rd_rsp_i   (fb_rd_rsp_i[p]),
        .smb_lookup_o  (smb_lookup[p]),
        .smb_match_i   (smb_match[p]),
        .smb_rd_idx_o  (smb_rd_idx[p]),
        .smb_rd_word_o (smb_rd_word[p]),
        .smb_rd_data_i (smb_rd_data[p]),
        .unc_taken_i   (unc_taken),
        .unc_sent_i    (unc_sent),
        .unc_wait_i    (unc_wait),
        .unc_wait_o    (pipe_unc_wait[p]),
        .unc_hold_o    (pipe_unc_hold[p]),
        .txn_i         (txn_i),
        .sq_valid_i    (sq_valid_i),
        .sq_mask_i     (sq_mask_i),
        .s_loss_i      (s_loss_i),
        .m_loss_i      (m_loss_i),
        .p_loss_i      (p_loss_i),
        .sib_win_i     (sib_win_i),
        .sib_win_txn_i (sib_win_txn_i),
        .txn_write_i   (txn_write),
        .snp_line_i    (snp_line_i),
        .snp_held_o    (pipe_held[p]),
        .train_o       (pf_train_o[p]),
        .txn_ev_o      (pipe_txn_ev[p]),
        .hit_ev_o      (hit_ev[p]),
        .miss_ev_o     (miss_ev[p]),
        .replay_ev_o   (replay_ev[p]),
        .err_o         (pipe_err[p])
    );
  end

  // TRANSACTION VIEWS
  thread_mask_t txn_active;
  thread_mask_t txn_aborting;
  thread_mask_t txn_commit;
  thread_mask_t txn_abort;

  always_comb begin
    for (int t = 0; t < NumThreads; t++) begin
      txn_active[t]   = txn_i[t].active;
      txn_aborting[t] = txn_i[t].aborting;
      txn_commit[t]   = txn_i[t].commit_q;
      txn_abort[t]    = txn_i[t].abort_q;
    end
  end

  // LOAD TRACKING TABLE
  logic     [           NumRetire-1:0] noticed_retire;
  thread_t  [           NumRetire-1:0] ret_thread;
  logic     [NumRetire+NumLdPorts-1:0] ltt_bad;  // free retires and busy LQ ids
  err_rep_t                            ltt_err;
  logic                                ltt_held;

  tn_lsu_ltt u_ltt (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .ready_en_i      (ready_en_q),
      .wr_i            (ltt_wr),
      .replay_o        (replay),
      .replay_stale_o  (replay_stale),
      .wr_first_o      (ltt_first),
      .slot_hold_i     (slot_hold),
      .take_i          (take),
      .take_lq_id_i    (take_lq_id),
      .rerun_i         (rerun),
      .pipe_ntc_i      (pipe_ntc),
      .unc_sent_i      (unc_sent),
      .unc_wait_o      (ltt_unc_wait),
      .unc_hold_o      (ltt_unc_hold),
      .ret_valid_i     (ret_valid_i),
      .ret_lq_id_i     (ret_lq_id_i),
      .sq_valid_i      (sq_valid_i),
      .sq_mask_i       (sq_mask_i),
      .ret_rset_o      (ret_rset_o),
      .noticed_retire_o(noticed_retire),
      .ret_thread_o    (ret_thread),
      .mshr_done_i     (mshr_done_i),
      .slot_ready_i    (slot_ready_i),
      .slot_done_o     (slot_done_o),
      .slot_acked_i    (slot_acked_i),
      .slot_nonspec_o  (slot_nonspec_o),
      .inst_done_i     (inst_done_i),
      .s_loss_i        (s_loss_i),
      .m_loss_i        (m_loss_i),
      .m_loss_next_i   (m_loss_next_i),
      .p_loss_i        (p_loss_i),
      .sib_win_i       (sib_win_i),
      .txn_write_i     (txn_write),
      .snp_line_i      (snp_line_i),
      .snp_held_o      (ltt_held),
      .ntc_valid_o     (ntc_valid_o),
      .ntc_mask_o      (ntc_mask_o),
      .txn_active_i    (txn_active),
      .txn_commit_i    (txn_commit),
      .txn_abort_i     (txn_abort),
      .bad_o           (ltt_bad),
      .err_o           (ltt_err)
  );

  // Held line of a snoop
  // The answer leaves from a flop, in the cycle after the check, to keep tn_tag's sibling
  // windows and snoop line off the path into tn_conflict. The assertions read the check cycle.
  logic snp_held;
  logic snp_held_q;

  assign snp_held = ltt_held || |pipe_held;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snp_held_q <= 1'b0;
    end else begin
      snp_held_q <= snp_held;
    end
  end

  assign snp_held_o = snp_held_q;

  // STORE MERGE BUFFER
  logic     st_no_txn;
  logic     st_uncacheable;
  logic     st_susp_txn;
  logic     st_accept;
  err_rep_t smb_err;

  tn_lsu_smb u_smb (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .ready_en_i       (ready_en_q),
      .st_req_valid_i   (st_req_valid_i),
      .st_req_ready_o   (st_req_ready_o),
      .st_req_i         (st_req_i),
      .st_idle_o        (st_idle_o),
      .lookup_i         (smb_lookup),
      .match_o          (smb_match),
      .rd_idx_i         (smb_rd_idx),
      .rd_word_i        (smb_rd_word),
      .rd_data_o        (smb_rd_data),
      .own_probe_o      (own_probe_o),
      .own_probe_ready_i(own_probe_ready_i),
      .own_rsp_i        (own_rsp_i),
      .mshr_done_i      (mshr_done_i),
      .own_done_i       (own_done_i),
      .own_live_i       (own_live_i),
      .slot_ready_i     (slot_ready_i),
      .drain_req_o      (drain_req_o),
      .drain_ready_i    (drain_ready_i),
      .drain_done_i     (drain_done_i),
      .drain_halt_i     (drain_halt_i),
      .txn_write_o      (txn_write),
      .unc_st_valid_o   (unc_st_valid_o),
      .unc_st_o         (unc_st_o),
      .unc_st_ready_i   (unc_st_ready_i),
      .unc_st_done_i    (unc_st_done_i),
      .unc_hold_i       (ltt_unc_hold || |pipe_unc_hold),
      .unc_taken_o      (unc_taken),
      .unc_sent_o       (unc_sent),
      .txn_active_i     (txn_active),
      .txn_aborting_i   (txn_aborting),
      .txn_abort_i      (txn_abort),
      .txn_busy_o       (smb_txn_busy_o),
      .no_txn_o         (st_no_txn),
      .uncacheable_o    (st_uncacheable),
      .susp_txn_o       (st_susp_txn),
      .accept_o         (st_accept),
      .err_o            (smb_err)
  );

  // SCRUB REQUESTS
  // One request is held, and a corrected load that finds it taken is not scrubbed. The word
  // is corrected again on its next read, so only the repair is late.
  scrub_req_t scrub_d, scrub_q;

  always_comb begin
    scrub_d = scrub_q;
    if (scrub_q.valid && scrub_ready_i) scrub_d.valid = 1'b0;
    if (!scrub_d.valid) begin
      if (pipe_scrub[0].valid) begin
        scrub_d = pipe_scrub[0];
      end else if (pipe_scrub[1].valid) begin
        scrub_d = pipe_scrub[1];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_q <= '0;
    end else begin
      scrub_q <= scrub_d;
    end
  end

  assign scrub_req_o = scrub_q;

  // TRANSACTION EVENTS
  // The load pipes raise their requests in C3 from state read in C1, so each thread's epoch of
  // two cycles back goes with them. One epoch per thread serves every pipe, because both pipes
  // read C1 in the same cycle. The request bits are merged for the abort decision, and the pipe
  // masks that the pipes set beside them let tn_txn count two stale requests of one cycle as two.
  thread_mask_t epoch_c2_q;
  thread_mask_t epoch_c3_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_c2_q <= '0;
      epoch_c3_q <= '0;
    end else begin
      for (int t = 0; t < NumThreads; t++) begin
        epoch_c2_q[t] <= txn_i[t].epoch;
      end
      epoch_c3_q <= epoch_c2_q;
    end
  end

  always_comb begin
    for (int t = 0; t < NumThreads; t++) begin
      logic store_own;
      store_own                  = st_req_i.thread == thread_t'(t);
      txn_ev_o[t]                = pipe_txn_ev[0][t] | pipe_txn_ev[1][t];
      txn_ev_o[t].noticed_retire = 1'b0;
      for (int k = 0; k < NumRetire; k++) begin
        if (noticed_retire[k] && ret_thread[k] == thread_t'(t)) txn_ev_o[t].noticed_retire = 1'b1;
      end
      txn_ev_o[t].no_txn_access = txn_ev_o[t].no_txn_access || (store_own && st_no_txn);
      txn_ev_o[t].uncacheable   = txn_ev_o[t].uncacheable || (store_own && st_uncacheable);
      txn_ev_o[t].susp_txn      = txn_ev_o[t].susp_txn || (store_own && st_susp_txn);
      txn_ev_o[t].sib_epoch     = epoch_c3_q[t];
    end
  end

  // EVENTS
  // Counted a cycle late, to keep the retire lookup off the counter inputs
  ev_vec_t                  ev_d;
  ev_vec_t                  ev_q;
  logic    [NumLdPorts-1:0] ld_misaligned;
  logic    [  NumLdPorts:0] txn_bad;  // per load pipe and the store
  logic    [NumLdPorts-1:0] susp_bad;  // C1 load of each pipe, beside its C3 load

  for (genvar p = 0; p < NumLdPorts; p++) begin : g_ev_port
    assign ld_misaligned[p] = pipe_err[p].valid && pipe_err[p].cause == ERR_LD_MISALIGNED;
    always_comb begin
      txn_bad[p] = 1'b0;
      for (int t = 0; t < NumThreads; t++) begin
        txn_bad[p] = txn_bad[p] || pipe_txn_ev[p][t].no_txn_access
                     || pipe_txn_ev[p][t].uncacheable;
      end
    end
    always_comb begin
      susp_bad[p] = 1'b0;
      for (int t = 0; t < NumThreads; t++) begin
        susp_bad[p] = susp_bad[p] || pipe_txn_ev[p][t].susp_txn;
      end
    end
  end
  assign txn_bad[NumLdPorts] = st_no_txn || st_uncacheable || st_susp_txn;

  always_comb begin
    ev_d               = '0;
    ev_d[EV_LD0_HIT]   = EvCntW'(hit_ev[0]);
    ev_d[EV_LD1_HIT]   = EvCntW'(hit_ev[1]);
    ev_d[EV_LD0_MISS]  = EvCntW'(miss_ev[0]);
    ev_d[EV_LD1_MISS]  = EvCntW'(miss_ev[1]);
    ev_d[EV_ST_ACCEPT] = EvCntW'(st_accept);
    ev_d[EV_NOTICE]    = EvCntW'($countones(ntc_mask_o));
    ev_d[EV_BAD_CORE]  = EvCntW'($countones({ld_misaligned, ltt_bad, smb_err.valid}));
    ev_d[EV_BAD_TXN]   = EvCntW'($countones({txn_bad, susp_bad, noticed_retire}));
    for (int p = 0; p < NumLdPorts; p++) begin
      unique case (replay_ev[p])
        RPL_BANK:       ev_d[EV_RPL_BANK] = ev_d[EV_RPL_BANK] + 1'b1;
        RPL_INSTALL:    ev_d[EV_RPL_INSTALL] = ev_d[EV_RPL_INSTALL] + 1'b1;
        RPL_SMB:        ev_d[EV_RPL_SMB] = ev_d[EV_RPL_SMB] + 1'b1;
        RPL_WB:         ev_d[EV_RPL_WB] = ev_d[EV_RPL_WB] + 1'b1;
        RPL_MSHR_FULL:  ev_d[EV_RPL_MSHR_FULL] = ev_d[EV_RPL_MSHR_FULL] + 1'b1;
        RPL_MERGE_FULL: ev_d[EV_RPL_MERGE_FULL] = ev_d[EV_RPL_MERGE_FULL] + 1'b1;
        RPL_TAG:        ev_d[EV_RPL_TAG] = ev_d[EV_RPL_TAG] + 1'b1;
        RPL_TXN:        ev_d[EV_RPL_TXN] = ev_d[EV_RPL_TXN] + 1'b1;
        default:        ;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ev_q <= '0;
    end else begin
      ev_q <= ev_d;
    end
  end

  assign ev_o = ev_q;

  // ERRORS
  // One report a cycle goes on to the log, and every report is counted
  err_rep_t err_d, err_q;
  err_num_t err_num_d, err_num_q;

  assign err_num_d = err_num_t'($countones({pipe_err[0].valid, pipe_err[1].valid, ltt_bad,
                                            smb_err.valid}));

  always_comb begin
    if (pipe_err[0].valid) begin
      err_d = pipe_err[0];
    end else if (pipe_err[1].valid) begin
      err_d = pipe_err[1];
    end else if (ltt_err.valid) begin
      err_d = ltt_err;
    end else if (smb_err.valid) begin
      err_d = smb_err;
    end else begin
      err_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q     <= '0;
      err_num_q <= '0;
    end else begin
      err_q     <= err_d;
      err_num_q <= err_num_d;
    end
  end

  assign err_o = '{num: err_num_q, rep: err_q};

  // Configuration and the depth are not used by the load and store side. Nor is the suspended
  // flag, because an access carries its own mode in susp.
  /* verilator lint_off UNUSEDSIGNAL */
  cfg_t                                unused_cfg;
  logic [NumThreads-1:0][DepthW:0] unused_txn;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_cfg = cfg_i;
  always_comb begin
    for (int t = 0; t < NumThreads; t++) begin
      unused_txn[t] = {txn_i[t].suspended, txn_i[t].depth};
    end
  end

  // ASSERTIONS
  `TN_ASSERT_NEVER(ReadyInReset_A, |ld_req_ready_o && !ready_en_q)
  `TN_ASSERT_NEVER(StoreReadyInReset_A, st_req_ready_o && !ready_en_q)
  `TN_ASSERT_KNOWN(ErrKnown_A, err_o.rep.valid)
  `TN_ASSERT_INIT(ErrCountFits_A, 2 * NumLdPorts + NumRetire + 1 < (1 << ErrNumW))
  `TN_ASSERT(LttReportIsBad_A, ltt_err.valid == (ltt_bad != '0))
  `TN_ASSERT(ErrCountedWithReport_A, err_o.rep.valid == (err_o.num != '0))
  `TN_ASSERT_KNOWN(NoticeKnown_A, ntc_valid_o)
  `TN_ASSERT(HeldLineNoticed_A, snp_held && s_loss_i.valid |=> ntc_valid_o)
  `TN_ASSERT(ScrubHeld_A, scrub_req_o.valid && !scrub_ready_i |=> scrub_req_o.valid)
  `TN_ASSERT(DrainHeld_A,
             drain_req_o.valid && !drain_ready_i && !txn_abort[drain_req_o.thread] |=>
             drain_req_o.valid || drain_halt_i.valid)
  `TN_ASSERT(ProbeHeld_A,
             own_probe_o.valid && !own_probe_ready_i && !txn_abort[own_probe_o.thread]
             |=> own_probe_o.valid)
  `TN_ASSERT(UncStoreHeld_A, unc_st_valid_o && !unc_st_ready_i |=> unc_st_valid_o && $stable
                             (unc_st_o))

`ifndef TN_ASSERT_OFF
  // Each port gives one response a cycle, so at most one replay cause
  ev_cnt_t replay_events;

  always_comb begin
    replay_events = ev_q[EV_RPL_TXN];
    for (int kind = EV_RPL_BANK; kind <= EV_RPL_TAG; kind++) begin
      replay_events = replay_events + ev_q[kind];
    end
  end

  `TN_ASSERT(ReplayEventsPerPort_A, replay_events <= EvCntW'(NumLdPorts))

  // A pipe's load is of one thread, so it raises at most one request against each thread
  for (genvar t = 0; t < NumThreads; t++) begin : g_request_checks
    `TN_ASSERT_NEVER(RequestOwnAndSibling_A, (txn_ev_o[t].own_pipes & txn_ev_o[t].sib_pipes) != '0)
  end
`endif

endmodule
