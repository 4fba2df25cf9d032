// Tannat-HTM L1 data cache top level.
module tn_l1d
  import tn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // LOAD PORTS
    input  logic    [NumLdPorts-1:0] ld_req_valid_i,
    output logic    [NumLdPorts-1:0] ld_req_ready_o,
    input  ld_req_t [NumLdPorts-1:0] ld_req_i,
    output logic    [NumLdPorts-1:0] ld_rsp_valid_o,
    output ld_rsp_t [NumLdPorts-1:0] ld_rsp_o,
    output logic    [NumLdPorts-1:0] ld_cor_valid_o,
    output ld_cor_t [NumLdPorts-1:0] ld_cor_o,

    // STORE PORT
    input  logic    st_req_valid_i,
    output logic    st_req_ready_o,
    input  st_req_t st_req_i,
    output logic    [NumThreads-1:0] st_idle_o,

    // RETIRE, SQUASH AND NOTICES
    input  logic [NumRetire-1:0]            ret_valid_i,
    input  logic [NumRetire-1:0][LqIdW-1:0] ret_lq_id_i,
    input  logic                            sq_valid_i,
    input  logic [  LqDepth-1:0]            sq_mask_i,
    output logic                            ntc_valid_o,
    output logic [  LqDepth-1:0]            ntc_mask_o,

    // TRANSACTIONS
    input  logic     [NumThreads-1:0] txn_cmd_valid_i,
    output logic     [NumThreads-1:0] txn_cmd_ready_o,
    input  txn_cmd_t [NumThreads-1:0] txn_cmd_i,
    output logic     [NumThreads-1:0] txn_rsp_valid_o,
    output txn_rsp_t [NumThreads-1:0] txn_rsp_o,
    input  logic     [NumThreads-1:0] txn_abort_ack_i,

    // L2 LINK
    output logic      req_valid_o,
    output fab_req_t  req_o,
    input  logic      req_credit_i,
    output logic      wdat_valid_o,
    output fab_wdat_t wdat_o,
    input  logic      wdat_credit_i,
    output logic      srsp_valid_o,
    output fab_srsp_t srsp_o,
    input  logic      srsp_credit_i,
    input  logic      snp_valid_i,
    input  fab_snp_t  snp_i,
    output logic      snp_credit_o,
    input  logic      rsp_valid_i,
    input  fab_rsp_t  rsp_i,
    output logic      rsp_credit_o,
    input  logic      rdat_valid_i,
    input  fab_rdat_t rdat_i,
    output logic      rdat_credit_o,

    // APB
    input  logic                psel_i,
    input  logic                penable_i,
    input  logic                pwrite_i,
    input  logic [ApbAddrW-1:0] paddr_i,
    input  logic [ApbDataW-1:0] pwdata_i,
    output logic [ApbDataW-1:0] prdata_o,
    output logic                pready_o,
    output logic                pslverr_o,
    output logic                irq_o
);

  `include "tn_assert.svh"

  // RESET
  logic rst_n;

  tn_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // LOAD PIPES TO TAG, DATA AND MISSES
  tag_lookup_req_t [NumLdPorts-1:0]            lp_tag_req;
  tag_lookup_rsp_t [NumLdPorts-1:0]            lp_tag_rsp;
  line_ref_t       [NumLdPorts-1:0]            lp_pclr;
  line_ref_t       [NumLdPorts-1:0]            lp_poison;
  line_thr_t       [ NumRetire-1:0]            ret_rset;
  loss_t                                       s_loss;
  loss_t                                       m_loss;
  loss_t                                       m_loss_next;
  loss_t                                       p_loss;
  loss_t           [SibWinDepth-1:0]           sib_win;
  logic            [SibWinDepth-1:0]           sib_win_txn;
  lp_rd_req_t      [NumLdPorts-1:0]            lp_rd_req;
  logic            [NumLdPorts-1:0]            lp_bank_busy;
  lp_rd_rsp_t      [NumLdPorts-1:0]            lp_rd_rsp;
  logic            [NumLdPorts-1:0][WordW-1:0] lp_cor_data;
  miss_req_t       [NumLdPorts-1:0]            lp_miss_req;
  logic            [NumLdPorts-1:0]            lp_miss_go;
  miss_rsp_t       [NumLdPorts-1:0]            lp_miss_rsp;
  fb_rd_req_t      [NumLdPorts-1:0]            fb_rd_req;
  fb_rd_rsp_t      [NumLdPorts-1:0]            fb_rd_rsp;
  pf_train_t       [NumLdPorts-1:0]            pf_train;

  // STORES AND OWNERSHIP
  s_drain_req_t                                drain_req;
  logic                                        drain_ready;
  s_drain_done_t                               drain_done;
  drain_halt_t                                 drain_halt;
  probe_req_t                                  own_probe;
  logic                                        own_probe_ready;
  own_rsp_t                                    own_rsp;
  scrub_req_t                                  scrub_req;
  logic                                        scrub_ready;
  logic                                        unc_st_valid;
  st_req_t                                     unc_st;
  logic                                        unc_st_ready;
  logic                                        unc_st_done;

  // FILLS
  mshr_done_t                                  mshr_done;
  own_done_t                                   own_done;
  logic                        [  NumMshr-1:0] own_live;
  slot_ev_t                                    slot_ready;
  slot_ev_t                                    slot_done;
  inst_req_t                                   inst_req;
  logic                                        inst_ready;
  inst_done_t                                  inst_done;
  logic            [   FbDepth-1:0]            slot_nonspec;
  fb_rd_req_t                                  inst_rd;
  logic            [     BeatW-1:0]            inst_rd_data;
  probe_req_t                                  pf_probe;
  logic                                        pf_probe_ready;
  probe_rsp_t                                  probe_rsp;
  evict_t                                      evict;
  line_query_t                                 evict_next;
  logic                                        evict_upgrade;
  logic            [   FbDepth-1:0]            slot_prefetch;

  // SNOOPS, CONFLICTS AND THE SIGNATURE
  s_snp_req_t                                  snp_s_req;
  logic                                        snp_s_ready;
  s_snp_done_t                                 snp_s_done;
  sig_req_t                                    sig_s_req;
  s_snp_check_t                                snp_check;
  line_ref_t                                   snp_line;
  logic                                        snp_held;
  snp_verdict_t                                snp_verdict;
  sig_req_t                                    sig_m_req;
  thread_mask_t                                sig_m_hit;
  thread_mask_t                                cap_req;
  logic                                        cap_sibling;
  abort_req_t      [NumThreads-1:0]            snp_abort;
  abort_req_t      [NumThreads-1:0]            cap_abort;
  abort_req_t      [NumThreads-1:0]            tag_abort;

  // WRITEBACK BUFFER
  clean_t                                      clean;
  line_query_t                                 wb_s_query;
  logic                                        wb_s_hit;
  line_query_t                                 wb_m_query;
  logic                                        wb_m_hit;
  logic                                        fb_m_hit;
  slot_ev_t                                    slot_acked;
  logic                                        wb_free_next;
  logic        [                    WbIdW:0]   wb_free_count;
  logic                                        ntc_free_next;
  logic            [    NtcIdW-1:0]            ntc_next_id;
  line_query_t     [           2:0]            wb_srch;
  logic            [           2:0]            wb_srch_hit;
  line_query_t                                 wb_snp_query;
  wb_snp_rsp_t                                 wb_snp_rsp;

  // DATA ARRAY PIPE PORTS
  prd_req_t        [           1:0]            prd_req;
  prd_rsp_t        [           1:0]            prd_rsp;
  dwr_req_t        [           1:0]            dwr_req;

  // FABRIC ENDPOINTS
  logic                                        mshr_req_valid;
  fab_req_t                                    mshr_req;
  logic                                        mshr_req_ready;
  logic                                        mshr_wdat_valid;
  fab_wdat_t                                   mshr_wdat;
  logic                                        mshr_wdat_ready;
  logic                                        mshr_srsp_valid;
  fab_srsp_t                                   mshr_srsp;
  logic                                        mshr_srsp_ready;
  logic                                        mshr_rdat_valid;
  fab_rdat_t                                   mshr_rdat;
  logic                                        mshr_rsp_valid;
  fab_rsp_t                                    mshr_rsp;
  logic                                        slot_free;
  logic                                        wb_req_valid;
  fab_req_t                                    wb_req;
  logic                                        wb_req_ready;
  logic                                        wb_wdat_valid;
  fab_wdat_t                                   wb_wdat;
  logic                                        wb_wdat_ready;
  logic                                        wb_rsp_valid;
  fab_rsp_t                                    wb_rsp;
  logic                                        snp_q_valid;
  fab_snp_t                                    snp_q;
  logic                                        snp_q_pop;
  logic                                        snp_srsp_valid;
  fab_srsp_t                                   snp_srsp;
  logic                                        snp_srsp_ready;
  logic                                        snp_wdat_valid;
  fab_wdat_t                                   snp_wdat;
  logic                                        snp_wdat_ready;

  // TRANSACTIONS, CONFIGURATION AND STATUS
  txn_state_t      [NumThreads-1:0]            txn;
  txn_state_t      [NumThreads-1:0]            txn_next;
  lsu_txn_ev_t     [NumThreads-1:0]            lsu_txn_ev;
  thread_mask_t                                smb_txn_busy;
  logic            [NumThreads-1:0][HistW-1:0] abort_hist;
  cause_e          [NumThreads-1:0]            last_cause;
  sev_vec_t                                    sev_txn;
  cfg_t                                        cfg;
  ev_vec_t                                     ev_lsu;
  ev_vec_t                                     ev_tag;
  ev_vec_t                                     ev_data;
  ev_vec_t                                     ev_mshr;
  ev_vec_t                                     ev_pf;
  ev_vec_t                                     ev_txn;
  ev_vec_t                                     ev_conflict;
  ev_vec_t                                     ev_wb;
  ev_vec_t                                     ev_snoop;
  ev_vec_t                                     ev_fabric;
  ev_vec_t                                     ev_all;
  /* verilator lint_off UNUSEDSIGNAL */  // the testbench's cover points read every report
  err_rep_t        [ NumErrSrc-1:0]            err;       // report offered to the log
  /* verilator lint_on UNUSEDSIGNAL */
  err_bundle_t     [ NumErrSrc-1:0]            err_unit;  // with the count of the cycle

  // READ-SET EXTENSION
  thread_mask_t                                rs_track;
  thread_mask_t                                rs_track_next;
  thread_mask_t                                rs_idle;
  logic                                        rs_clear_busy;
  rs_state_e       [NumThreads-1:0]            rs_state;
  thread_mask_t                                rs_clear_req;
  logic                                        rs_clear_gnt;
  logic                                        rs_clear_ack;
  thread_mask_t                                wb_mark_alloc;
  thread_mask_t                                wb_held;
  thread_mask_t    [  NtcDepth-1:0]            ntc_marks;
  line_query_t                                 snp_mark_query;
  thread_mask_t                                snp_mark_rsp;

  // EVENT SUM
  // Each kind has one or two source units, so the other terms are constant zero and
  // synthesis keeps at most one small adder per kind.
  localparam int unsigned NumEvUnits = 10;

  ev_vec_t [NumEvUnits-1:0] ev_unit;

  assign ev_unit = {
    ev_lsu, ev_tag, ev_data, ev_mshr, ev_pf, ev_txn, ev_conflict, ev_wb, ev_snoop, ev_fabric
  };

  always_comb begin
    ev_all = '0;
    for (int unsigned kind = 0; kind < EV_COUNT; kind++) begin
      for (int unsigned unit = 0; unit < NumEvUnits; unit++) begin
        ev_all[kind] = ev_all[kind] + ev_unit[unit][kind];
      end
    end
  end

  // LOAD AND STORE SIDE
  tn_lsu u_lsu (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .ld_req_valid_i   (ld_req_valid_i),
      .ld_req_ready_o   (ld_req_ready_o),
      .ld_req_i         (ld_req_i),
      .ld_rsp_valid_o   (ld_rsp_valid_o),
      .ld_rsp_o         (ld_rsp_o),
      .ld_cor_valid_o   (ld_cor_valid_o),
      .ld_cor_o         (ld_cor_o),
      .st_req_valid_i   (st_req_valid_i),
      .st_req_ready_o   (st_req_ready_o),
      .st_req_i         (st_req_i),
      .st_idle_o        (st_idle_o),
      .ret_valid_i      (ret_valid_i),
      .ret_lq_id_i      (ret_lq_id_i),
      .sq_valid_i       (sq_valid_i),
      .sq_mask_i        (sq_mask_i),
      .ntc_valid_o      (ntc_valid_o),
      .ntc_mask_o       (ntc_mask_o),
      .lp_tag_req_o     (lp_tag_req),
      .lp_tag_rsp_i     (lp_tag_rsp),
      .lp_pclr_o        (lp_pclr),
      .lp_poison_o      (lp_poison),
      .ret_rset_o       (ret_rset),
      .drain_req_o      (drain_req),
      .drain_ready_i    (drain_ready),
      .drain_done_i     (drain_done),
      .drain_halt_i     (drain_halt),
      .own_probe_o      (own_probe),
      .own_probe_ready_i(own_probe_ready),
      .scrub_req_o      (scrub_req),
      .scrub_ready_i    (scrub_ready),
      .s_loss_i         (s_loss),
      .m_loss_i         (m_loss),
      .m_loss_next_i    (m_loss_next),
      .p_loss_i         (p_loss),
      .sib_win_i        (sib_win),
      .sib_win_txn_i    (sib_win_txn),
      .snp_line_i       (snp_line),
      .snp_held_o       (snp_held),
      .lp_rd_req_o      (lp_rd_req),
      .lp_bank_busy_i   (lp_bank_busy),
      .lp_rd_rsp_i      (lp_rd_rsp),
      .lp_cor_data_i    (lp_cor_data),
      .lp_miss_req_o    (lp_miss_req),
      .lp_miss_go_o     (lp_miss_go),
      .lp_miss_rsp_i    (lp_miss_rsp),
      .own_rsp_i        (own_rsp),
      .mshr_done_i      (mshr_done),
      .own_done_i       (own_done),
      .own_live_i       (own_live),
      .slot_ready_i     (slot_ready),
      .slot_done_o      (slot_done),
      .slot_acked_i     (slot_acked),
      .slot_nonspec_o   (slot_nonspec),
      .inst_done_i      (inst_done),
      .fb_rd_req_o      (fb_rd_req),
      .fb_rd_rsp_i      (fb_rd_rsp),
      .unc_st_valid_o   (unc_st_valid),
      .unc_st_o         (unc_st),
      .unc_st_ready_i   (unc_st_ready),
      .unc_st_done_i    (unc_st_done),
      .txn_i            (txn),
      .txn_ev_o         (lsu_txn_ev),
      .smb_txn_busy_o   (smb_txn_busy),
      .pf_train_o       (pf_train),
      .cfg_i            (cfg),
      .ev_o             (ev_lsu),
      .err_o            (err_unit[0])
  );

  // TAGS, LINE STATE AND THE S AND M PIPES
  tn_tag u_tag (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .lp_tag_req_i     (lp_tag_req),
      .lp_tag_rsp_o     (lp_tag_rsp),
      .lp_pclr_i        (lp_pclr),
      .lp_poison_i      (lp_poison),
      .ret_rset_i       (ret_rset),
      .s_loss_o         (s_loss),
      .m_loss_o         (m_loss),
      .m_loss_next_o    (m_loss_next),
      .p_loss_o         (p_loss),
      .sib_win_o        (sib_win),
      .sib_win_txn_o    (sib_win_txn),
      .snp_req_i        (snp_s_req),
      .snp_ready_o      (snp_s_ready),
      .snp_done_o       (snp_s_done),
      .drain_req_i      (drain_req),
      .drain_ready_o    (drain_ready),
      .drain_done_o     (drain_done),
      .drain_halt_o     (drain_halt),
      .scrub_req_i      (scrub_req),
      .scrub_ready_o    (scrub_ready),
      .inst_req_i       (inst_req),
      .inst_ready_o     (inst_ready),
      .slot_prefetch_i  (slot_prefetch),
      .slot_nonspec_i   (slot_nonspec),
      .inst_done_o      (inst_done),
      .inst_rd_o        (inst_rd),
      .inst_rd_data_i   (inst_rd_data),
      .own_probe_i      (own_probe),
      .own_probe_ready_o(own_probe_ready),
      .pf_probe_i       (pf_probe),
      .pf_probe_ready_o (pf_probe_ready),
      .probe_rsp_o      (probe_rsp),
      .evict_o          (evict),
      .evict_next_o     (evict_next),
      .sig_s_req_o      (sig_s_req),
      .snp_check_o      (snp_check),
      .sig_m_req_o      (sig_m_req),
      .sig_m_hit_i      (sig_m_hit),
      .cap_req_o        (cap_req),
      .cap_sibling_o    (cap_sibling),
      .clean_o          (clean),
      .wb_s_query_o     (wb_s_query),
      .wb_s_hit_i       (wb_s_hit),
      .wb_m_query_o     (wb_m_query),
      .wb_m_hit_i       (wb_m_hit),
      .fb_m_hit_i       (fb_m_hit),
      .wb_free_next_i   (wb_free_next),
      .wb_free_count_i  (wb_free_count),
      .ntc_free_next_i  (ntc_free_next),
      .prd_req_o        (prd_req),
      .prd_rsp_i        (prd_rsp),
      .dwr_req_o        (dwr_req),
      .txn_next_i       (txn_next),
      .snp_abort_i      (snp_abort),
      .abort_o          (tag_abort),
      .rs_track_next_i  (rs_track_next),
      .cfg_i            (cfg),
      .ev_o             (ev_tag),
      .err_o            (err_unit[1])
  );

  // DATA ARRAY
  tn_data u_data (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .lp_rd_req_i   (lp_rd_req),
      .lp_bank_busy_o(lp_bank_busy),
      .lp_rd_rsp_o   (lp_rd_rsp),
      .lp_cor_data_o (lp_cor_data),
      .prd_req_i     (prd_req),
      .prd_rsp_o     (prd_rsp),
      .dwr_req_i     (dwr_req),
      .cfg_i         (cfg),
      .ev_o          (ev_data)
  );

  // MISSES AND FILLS
  tn_mshr u_mshr (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .lp_miss_req_i  (lp_miss_req),
      .lp_miss_go_i   (lp_miss_go),
      .lp_miss_rsp_o  (lp_miss_rsp),
      .own_rsp_o      (own_rsp),
      .mshr_done_o    (mshr_done),
      .own_done_o     (own_done),
      .own_live_o     (own_live),
      .slot_ready_o   (slot_ready),
      .slot_done_i    (slot_done),
      .slot_acked_o   (slot_acked),
      .fb_rd_req_i    (fb_rd_req),
      .fb_rd_rsp_o    (fb_rd_rsp),
      .unc_st_valid_i (unc_st_valid),
      .unc_st_i       (unc_st),
      .unc_st_ready_o (unc_st_ready),
      .unc_st_done_o  (unc_st_done),
      .inst_req_o     (inst_req),
      .inst_ready_i   (inst_ready),
      .inst_done_i    (inst_done),
      .inst_rd_i      (inst_rd),
      .inst_rd_data_o (inst_rd_data),
      .probe_rsp_i    (probe_rsp),
      .evict_i        (evict),
      .evict_next_i   (evict_next),
      .evict_upgrade_o(evict_upgrade),
      .slot_prefetch_o(slot_prefetch),
      .m_query_i      (wb_m_query),
      .m_owed_o       (fb_m_hit),
      .wb_srch_o      (wb_srch),
      .wb_srch_hit_i  (wb_srch_hit),
      .ntc_next_id_i  (ntc_next_id),
      .req_valid_o    (mshr_req_valid),
      .req_o          (mshr_req),
      .req_ready_i    (mshr_req_ready),
      .wdat_valid_o   (mshr_wdat_valid),
      .wdat_o         (mshr_wdat),
      .wdat_ready_i   (mshr_wdat_ready),
      .srsp_valid_o   (mshr_srsp_valid),
      .srsp_o         (mshr_srsp),
      .srsp_ready_i   (mshr_srsp_ready),
      .rdat_valid_i   (mshr_rdat_valid),
      .rdat_i         (mshr_rdat),
      .rsp_valid_i    (mshr_rsp_valid),
      .rsp_i          (mshr_rsp),
      .slot_free_o    (slot_free),
      .txn_i          (txn),
      .rs_track_i     (rs_track),
      .ntc_marks_i    (ntc_marks),
      .cfg_i          (cfg),
      .ev_o           (ev_mshr),
      .err_o          (err_unit[2])
  );

  // PREFETCHER
  tn_pf u_pf (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .train_i      (pf_train),
      .probe_o      (pf_probe),
      .probe_ready_i(pf_probe_ready),
      .txn_i        (txn),
      .abort_hist_i (abort_hist),
      .cfg_i        (cfg),
      .ev_o         (ev_pf)
  );

  // TRANSACTIONS
  tn_txn u_txn (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .cmd_valid_i   (txn_cmd_valid_i),
      .cmd_ready_o   (txn_cmd_ready_o),
      .cmd_i         (txn_cmd_i),
      .rsp_valid_o   (txn_rsp_valid_o),
      .rsp_o         (txn_rsp_o),
      .abort_ack_i   (txn_abort_ack_i),
      .lsu_ev_i      (lsu_txn_ev),
      .snp_abort_i   (snp_abort),
      .cap_abort_i   (cap_abort),
      .tag_abort_i   (tag_abort),
      .smb_txn_busy_i(smb_txn_busy),
      .txn_o         (txn),
      .txn_next_o    (txn_next),
      .abort_hist_o  (abort_hist),
      .last_cause_o  (last_cause),
      .ev_o          (ev_txn),
      .sev_o         (sev_txn),
      .err_o         (err[6])
  );

  // CONFLICTS AND SIGNATURE
  assign snp_line = '{
          valid: snp_check.valid && snp_check.present,
          set: line_set(snp_check.line),
          way: snp_check.way
      };

  tn_conflict u_conflict (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .sig_s_req_i  (sig_s_req),
      .snp_check_i  (snp_check),
      .snp_held_i   (snp_held),
      .snp_verdict_o(snp_verdict),
      .sig_m_req_i  (sig_m_req),
      .sig_m_hit_o  (sig_m_hit),
      .evict_i      (evict),
      .cap_req_i    (cap_req),
      .cap_sibling_i(cap_sibling),
      .txn_i        (txn),
      .snp_abort_o  (snp_abort),
      .cap_abort_o  (cap_abort),
      .evict_upgrade_i(evict_upgrade),
      .cfg_i        (cfg),
      .wb_mark_alloc_i(wb_mark_alloc),
      .wb_held_i    (wb_held),
      .rs_clear_req_o(rs_clear_req),
      .rs_clear_gnt_i(rs_clear_gnt),
      .rs_clear_ack_i(rs_clear_ack),
      .rs_track_o   (rs_track),
      .rs_track_next_o(rs_track_next),
      .rs_idle_o    (rs_idle),
      .clear_busy_o (rs_clear_busy),
      .rs_state_o   (rs_state),
      .ev_o         (ev_conflict)
  );

  // WRITEBACK BUFFER
  tn_wb u_wb (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .evict_i        (evict),
      .evict_upgrade_i(evict_upgrade),
      .clean_i        (clean),
      .wb_free_next_o (wb_free_next),
      .wb_free_count_o(wb_free_count),
      .ntc_free_next_o(ntc_free_next),
      .ntc_next_id_o  (ntc_next_id),
      .s_query_i      (wb_s_query),
      .s_hit_o        (wb_s_hit),
      .m_query_i      (wb_m_query),
      .m_hit_o        (wb_m_hit),
      .srch_i         (wb_srch),
      .srch_hit_o     (wb_srch_hit),
      .snp_query_i    (wb_snp_query),
      .snp_rsp_o      (wb_snp_rsp),
      .req_valid_o    (wb_req_valid),
      .req_o          (wb_req),
      .req_ready_i    (wb_req_ready),
      .wdat_valid_o   (wb_wdat_valid),
      .wdat_o         (wb_wdat),
      .wdat_ready_i   (wb_wdat_ready),
      .rsp_valid_i    (wb_rsp_valid),
      .rsp_i          (wb_rsp),
      .txn_i          (txn),
      .mark_alloc_o   (wb_mark_alloc),
      .held_o         (wb_held),
      .ntc_marks_o    (ntc_marks),
      .snp_mark_query_i(snp_mark_query),
      .snp_mark_rsp_o (snp_mark_rsp),
      .ev_o           (ev_wb),
      .err_o          (err[3])
  );

  // SNOOPS
  tn_snoop u_snoop (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .snp_valid_i (snp_q_valid),
      .snp_i       (snp_q),
      .snp_pop_o   (snp_q_pop),
      .s_req_o     (snp_s_req),
      .s_ready_i   (snp_s_ready),
      .verdict_i   (snp_verdict),
      .s_done_i    (snp_s_done),
      .wb_query_o  (wb_snp_query),
      .wb_rsp_i    (wb_snp_rsp),
      .srsp_valid_o(snp_srsp_valid),
      .srsp_o      (snp_srsp),
      .srsp_ready_i(snp_srsp_ready),
      .wdat_valid_o(snp_wdat_valid),
      .wdat_o      (snp_wdat),
      .wdat_ready_i(snp_wdat_ready),
      .mark_query_o(snp_mark_query),
      .mark_rsp_i  (snp_mark_rsp),
      .ev_o        (ev_snoop),
      .err_o       (err[4])
  );

  // FABRIC
  tn_fabric u_fabric (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .req_valid_o      (req_valid_o),
      .req_o            (req_o),
      .req_credit_i     (req_credit_i),
      .wdat_valid_o     (wdat_valid_o),
      .wdat_o           (wdat_o),
      .wdat_credit_i    (wdat_credit_i),
      .srsp_valid_o     (srsp_valid_o),
      .srsp_o           (srsp_o),
      .srsp_credit_i    (srsp_credit_i),
      .snp_valid_i      (snp_valid_i),
      .snp_i            (snp_i),
      .snp_credit_o     (snp_credit_o),
      .rsp_valid_i      (rsp_valid_i),
      .rsp_i            (rsp_i),
      .rsp_credit_o     (rsp_credit_o),
      .rdat_valid_i     (rdat_valid_i),
      .rdat_i           (rdat_i),
      .rdat_credit_o    (rdat_credit_o),
      .mshr_req_valid_i (mshr_req_valid),
      .mshr_req_i       (mshr_req),
      .mshr_req_ready_o (mshr_req_ready),
      .mshr_wdat_valid_i(mshr_wdat_valid),
      .mshr_wdat_i      (mshr_wdat),
      .mshr_wdat_ready_o(mshr_wdat_ready),
      .mshr_srsp_valid_i(mshr_srsp_valid),
      .mshr_srsp_i      (mshr_srsp),
      .mshr_srsp_ready_o(mshr_srsp_ready),
      .mshr_rdat_valid_o(mshr_rdat_valid),
      .mshr_rdat_o      (mshr_rdat),
      .mshr_rsp_valid_o (mshr_rsp_valid),
      .mshr_rsp_o       (mshr_rsp),
      .slot_free_i      (slot_free),
      .wb_req_valid_i   (wb_req_valid),
      .wb_req_i         (wb_req),
      .wb_req_ready_o   (wb_req_ready),
      .wb_wdat_valid_i  (wb_wdat_valid),
      .wb_wdat_i        (wb_wdat),
      .wb_wdat_ready_o  (wb_wdat_ready),
      .wb_rsp_valid_o   (wb_rsp_valid),
      .wb_rsp_o         (wb_rsp),
      .snp_q_valid_o    (snp_q_valid),
      .snp_q_o          (snp_q),
      .snp_q_pop_i      (snp_q_pop),
      .snp_srsp_valid_i (snp_srsp_valid),
      .snp_srsp_i       (snp_srsp),
      .snp_srsp_ready_o (snp_srsp_ready),
      .snp_wdat_valid_i (snp_wdat_valid),
      .snp_wdat_i       (snp_wdat),
      .snp_wdat_ready_o (snp_wdat_ready),
      .rs_idle_i        (rs_idle),
      .clear_busy_i     (rs_clear_busy),
      .rs_clear_req_i   (rs_clear_req),
      .rs_clear_gnt_o   (rs_clear_gnt),
      .rs_clear_ack_o   (rs_clear_ack),
      .ev_o             (ev_fabric),
      .err_o            (err_unit[5])
  );

  // ERROR REPORTS
  // The writeback, snoop and transaction units send at most one report a cycle
  assign err[0] = err_unit[0].rep;
  assign err[1] = err_unit[1].rep;
  assign err[2] = err_unit[2].rep;
  assign err[5] = err_unit[5].rep;
  assign err_unit[3] = '{num: err_num_t'(err[3].valid), rep: err[3]};
  assign err_unit[4] = '{num: err_num_t'(err[4].valid), rep: err[4]};
  assign err_unit[6] = '{num: err_num_t'(err[6].valid), rep: err[6]};

  // REGISTERS
  tn_regs u_regs (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .psel_i      (psel_i),
      .penable_i   (penable_i),
      .pwrite_i    (pwrite_i),
      .paddr_i     (paddr_i),
      .pwdata_i    (pwdata_i),
      .prdata_o    (prdata_o),
      .pready_o    (pready_o),
      .pslverr_o   (pslverr_o),
      .irq_o       (irq_o),
      .cfg_o       (cfg),
      .ev_i        (ev_all),
      .sev_i       (sev_txn),
      .err_i       (err_unit),
      .txn_i       (txn),
      .last_cause_i(last_cause),
      .st_idle_i   (st_idle_o),
      .rs_state_i  (rs_state)
  );

  // ASSERTIONS
`ifndef TN_ASSERT_OFF
  // The tag unit's copy comes from txn_next, which cannot know a TBEGIN of the next cycle
  txn_state_t [NumThreads-1:0] txn_copy;

  always_comb begin
    txn_copy = txn;
    for (int unsigned t = 0; t < NumThreads; t++) begin
      txn_copy[t].outer_begin = 1'b0;
    end
  end

  `TN_ASSERT_CLK(TagTxnCopy, u_tag.txn_q == txn_copy, clk_i, rst_n)
  `TN_ASSERT_CLK(TagTrackCopy, u_tag.rs_track_q == rs_track, clk_i, rst_n)

  // tn_wb leaves an eviction of the cycle out of its miss searches. A load that searches the
  // victim's line then has its set blocked in C1 and never goes, and a probe is searched in
  // the cycle after its M1, when no eviction of its set can leave.
  logic [NumLdPorts-1:0] srch_meets_evict_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      srch_meets_evict_q <= '0;
    end else begin
      for (int p = 0; p < NumLdPorts; p++) begin
        srch_meets_evict_q[p] <= wb_srch[p].valid && evict.valid && wb_srch[p].line == evict.line;
      end
    end
  end

  for (genvar p = 0; p < NumLdPorts; p++) begin : g_srch_evict
    `TN_ASSERT_CLK(EvictMeetsLoadSearch, !(srch_meets_evict_q[p] && lp_miss_go[p]), clk_i, rst_n)
  end
  `TN_ASSERT_CLK(EvictMeetsProbeSearch,
                 !(wb_srch[2].valid && evict.valid && wb_srch[2].line == evict.line), clk_i,
                 rst_n)
`endif

endmodule
