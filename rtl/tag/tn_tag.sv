// Tag copies, line state, replacement, and the S and M pipes.
module tn_tag
  import tn_pkg::*;
  import tn_tag_pkg::*;
(
    input logic clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertions use the reset as their disable condition
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // LOAD PIPES
    input  tag_lookup_req_t [NumLdPorts-1:0] lp_tag_req_i,
    output tag_lookup_rsp_t [NumLdPorts-1:0] lp_tag_rsp_o,
    input  line_ref_t       [NumLdPorts-1:0] lp_pclr_i,
    input  line_ref_t       [NumLdPorts-1:0] lp_poison_i,
    input  line_thr_t       [ NumRetire-1:0] ret_rset_i,
    output loss_t                            s_loss_o,
    output loss_t                            m_loss_o,
    output loss_t                            m_loss_next_o,  // the line of m_loss_o in the next cycle
    output loss_t                            p_loss_o,
    output loss_t           [SibWinDepth-1:0] sib_win_o,
    output logic            [SibWinDepth-1:0] sib_win_txn_o,

    // S PIPE REQUESTERS
    input  s_snp_req_t    snp_req_i,
    output logic          snp_ready_o,
    output s_snp_done_t   snp_done_o,
    input  s_drain_req_t  drain_req_i,
    output logic          drain_ready_o,
    output s_drain_done_t drain_done_o,
    output drain_halt_t   drain_halt_o,
    input  scrub_req_t    scrub_req_i,
    output logic          scrub_ready_o,

    // M PIPE REQUESTERS
    input  inst_req_t                inst_req_i,
    output logic                     inst_ready_o,
    input  logic       [FbDepth-1:0] slot_prefetch_i,
    input  logic       [FbDepth-1:0] slot_nonspec_i,
    output inst_done_t               inst_done_o,
    output fb_rd_req_t               inst_rd_o,
    input  logic       [  BeatW-1:0] inst_rd_data_i,
    input  probe_req_t               own_probe_i,
    output logic                     own_probe_ready_o,
    input  probe_req_t               pf_probe_i,
    output logic                     pf_probe_ready_o,
    output probe_rsp_t               probe_rsp_o,
    output evict_t                   evict_o,
    output line_query_t              evict_next_o,     // the line of evict_o in the next cycle

    // CONFLICT CHECK AND SIGNATURE
    output sig_req_t     sig_s_req_o,
    output s_snp_check_t snp_check_o,
    output sig_req_t     sig_m_req_o,
    input  thread_mask_t sig_m_hit_i,
    output thread_mask_t cap_req_o,
    output logic         cap_sibling_o,

    // WRITEBACK BUFFER
    output clean_t                clean_o,
    output line_query_t           wb_s_query_o,
    input  logic                  wb_s_hit_i,
    output line_query_t           wb_m_query_o,     // asked in M1 for M2, of tn_mshr too
    input  logic                  wb_m_hit_i,
    input  logic                  fb_m_hit_i,       // tn_mshr's answer to wb_m_query_o
    input  logic                  wb_free_next_i,
    input  logic        [WbIdW:0] wb_free_count_i,
    input  logic                  ntc_free_next_i,

    // DATA ARRAY
    output prd_req_t [1:0] prd_req_o,
    input  prd_rsp_t [1:0] prd_rsp_i,
    output dwr_req_t [1:0] dwr_req_o,

    // TRANSACTIONS
    input  txn_state_t [NumThreads-1:0] txn_next_i,   // less this cycle's unit aborts
    // Only the valid bits are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  abort_req_t [NumThreads-1:0] snp_abort_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output abort_req_t [NumThreads-1:0] abort_o,
    input  thread_mask_t                rs_track_next_i,  // tn_conflict's next rs_track_q

    // CONFIGURATION AND STATUS
    input  cfg_t     cfg_i,
    output ev_vec_t  ev_o,
    output err_bundle_t err_o
);

  `include "tn_assert.svh"

  localparam int unsigned NumMStages = 7;
  localparam int unsigned RepDepth = 4;
  localparam int unsigned RepIdxW = $clog2(RepDepth);
  localparam int unsigned RdS = 2;
  localparam int unsigned RdM = 3;

  // ===========================================================================
  // TAG COPIES
  // ===========================================================================
  logic [NumTagCopies-1:0]              tag_rd_en;
  set_t [NumTagCopies-1:0]              tag_rd_set;
  logic [NumTagCopies-1:0][TagRowW-1:0] tag_row;
  logic                                 tag_wr_en;
  set_t                                 tag_wr_set;
  way_t                                 tag_wr_way;
  logic [   TagEntryW-1:0]              tag_wr_entry;
  logic                                 tag_wr_flip0;

  logic                                 s_tag_rd_en;
  set_t                                 s_tag_rd_set;
  logic                                 m_tag_rd_en;
  set_t                                 m_tag_rd_set;
  logic                                 steal;
  set_t                                 steal_set;

  // A repair takes every read port for one cycle
  always_comb begin
    for (int unsigned p = 0; p < NumLdPorts; p++) begin
      tag_rd_en[p]  = steal || lp_tag_req_i[p].valid;
      tag_rd_set[p] = steal ? steal_set : lp_tag_req_i[p].set;
    end
    tag_rd_en[RdS]  = steal || s_tag_rd_en;
    tag_rd_set[RdS] = steal ? steal_set : s_tag_rd_set;
    tag_rd_en[RdM]  = steal || m_tag_rd_en;
    tag_rd_set[RdM] = steal ? steal_set : m_tag_rd_set;
  end

  tn_tag_copies u_copies (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .rd_en_i   (tag_rd_en),
      .rd_set_i  (tag_rd_set),
      .rd_row_o  (tag_row),
      .wr_en_i   (tag_wr_en),
      .wr_set_i  (tag_wr_set),
      .wr_way_i  (tag_wr_way),
      .wr_entry_i(tag_wr_entry),
      .wr_flip0_i(tag_wr_flip0)
  );

  // ===========================================================================
  // TRANSACTION VIEW PER THREAD
  // ===========================================================================
  // tn_txn's state flops are copied here from the values that load them, so that the pulses
  // and the active bits start at flops of this unit and not at a port. The copy must equal
  // tn_txn's txn_o in every cycle, which tn_l1d asserts. txn_next_i leaves out this unit's own
  // abort and capacity requests and the snoop abort of the S1 check, which are applied here from
  // abort_o, cap_req_o and tn_conflict's request, so that none passes through tn_txn on its way
  // back into this unit. Each of them always aborts an active thread, because tn_conflict turns
  // a capacity request of an active thread into its abort.
  txn_state_t   [NumThreads-1:0] txn_q;
  txn_state_t   [NumThreads-1:0] txn_d;
  thread_mask_t                  txn_active;
  thread_mask_t                  txn_commit;
  thread_mask_t                  txn_abort;
  thread_mask_t                  txn_pulse_next;

  always_comb begin
    txn_d = txn_next_i;
    for (int unsigned t = 0; t < NumThreads; t++) begin
      if ((abort_o[t].valid || cap_req_o[t] || snp_abort_i[t].valid) && txn_q[t].active) begin
        txn_d[t].active   = 1'b0;
        txn_d[t].aborting = 1'b1;
        txn_d[t].commit_q = 1'b0;
        txn_d[t].abort_q  = 1'b1;
        txn_d[t].epoch    = txn_q[t].epoch;
        txn_d[t].depth    = '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      txn_q <= '0;
    end else begin
      txn_q <= txn_d;
    end
  end

  // tn_conflict's tracking flops are copied the same way, so that M2's eviction decision
  // starts at flops of this unit alone. tn_l1d asserts that the copy equals rs_track_o.
  thread_mask_t rs_track_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rs_track_q <= '0;
    end else begin
      rs_track_q <= rs_track_next_i;
    end
  end

  always_comb begin
    for (int unsigned t = 0; t < NumThreads; t++) begin
      txn_active[t] = txn_q[t].active;
      txn_commit[t] = txn_q[t].commit_q;
      txn_abort[t]  = txn_q[t].abort_q;
      txn_pulse_next[t] = txn_d[t].commit_q || txn_d[t].abort_q;
    end
  end

  // ===========================================================================
  // LINE STATE AND PSEUDO-LRU
  // ===========================================================================
  set_t        [           0:0]              st_rd_set;
  line_state_t [           0:0][NumWays-1:0] st_rd;
  set_t                                      s_row_set;
  line_state_t [     NumWays-1:0]            s_row;
  logic        [NumLdPorts-1:0]              lp_st_rd_en;
  set_t        [NumLdPorts-1:0]              lp_st_rd_set;
  line_state_t [NumLdPorts-1:0][NumWays-1:0] lp_st_rd;
  line_ref_t                                 s2_ln_ref;
  line_state_t                               s2_ln;
  line_ref_t   [           0:0]              st_ln_ref_next;
  line_ref_t   [           0:0]              st_ln_ref;
  line_state_t [           0:0]              st_ln_next;
  line_state_t [           0:0]              st_ln;
  line_ref_t                                 snp_wr;
  mesi_e                                     snp_mesi;
  line_ref_t                                 drain_wr;
  logic                                      drain_w;
  thread_t                                   drain_owner;
  logic                                      drain_poison;
  line_ref_t                                 s_poison;
  line_ref_t                                 inval_wr;
  line_ref_t                                 inst_wr;
  line_state_t                               inst_state;
  line_ref_t                                 upg_wr;
  ev_cnt_t                                   pf_useful;
  line_ref_t   [           2:0]              plru_touch;
  set_t                                      plru_rd_set;
  logic        [     PlruW-1:0]              plru_bits;

  tn_tag_state #(
      .NumSetRd (1),
      .NumLineRd(1)
  ) u_state (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .commit_i      (txn_commit),
      .abort_i       (txn_abort),
      .active_i      (txn_active),
      .rd_set_i      (st_rd_set),
      .rd_state_o    (st_rd),
      .s_rd_set_i    (s_row_set),
      .s_rd_raw_o    (s_row),
      .s2_ref_i      (s2_ln_ref),
      .s2_state_o    (s2_ln),
      .ln_ref_next_i (st_ln_ref_next),
      .ln_ref_i      (st_ln_ref),
      .ln_state_next_o(st_ln_next),
      .ln_state_o    (st_ln),
      .lp_rd_en_i    (lp_st_rd_en),
      .lp_rd_set_i   (lp_st_rd_set),
      .lp_rd_state_o (lp_st_rd),
      .snp_wr_i      (snp_wr),
      .snp_mesi_i    (snp_mesi),
      .drain_wr_i    (drain_wr),
      .drain_w_i     (drain_w),
      .drain_owner_i (drain_owner),
      .drain_poison_i(drain_poison),
      .s_poison_i    (s_poison),
      .inval_wr_i    (inval_wr),
      .inst_wr_i     (inst_wr),
      .inst_state_i  (inst_state),
      .upg_wr_i      (upg_wr),
      .ret_rset_i    (ret_rset_i),
      .pclr_i        (lp_pclr_i),
      .poison_i      (lp_poison_i),
      .pf_useful_o   (pf_useful)
  );

  tn_tag_plru #(
      .NumTouch(3)
  ) u_plru (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .touch_i  (plru_touch),
      .rd_set_i (plru_rd_set),
      .rd_bits_o(plru_bits)
  );

  // ===========================================================================
  // LOAD PIPE LOOKUPS
  // ===========================================================================
  typedef struct packed {
    logic valid;
    set_t set;
    tag_t tag;
    logic stolen;
  } lp_c1_t;

  lp_c1_t    [NumLdPorts-1:0]              lp_c1_q;
  logic      [NumLdPorts-1:0][NumWays-1:0] lp_valid_ways;
  /* verilator lint_off UNUSEDSIGNAL */  // per-way compare results, the load pipes need only the summary
  logic      [NumLdPorts-1:0][NumWays-1:0] lp_match;
  logic      [NumLdPorts-1:0][NumWays-1:0] lp_perr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [NumLdPorts-1:0]              lp_hit;
  way_t      [NumLdPorts-1:0]              lp_hit_way;
  logic      [NumLdPorts-1:0]              lp_perr_any;
  way_t      [NumLdPorts-1:0]              lp_perr_way;
  logic      [NumLdPorts-1:0]              lp_blocked;
  line_ref_t [NumLdPorts-1:0]              lp_rep_push;
  logic      [           4:0]              blk_valid;
  set_t      [           4:0]              blk_set;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lp_c1_q <= '0;
    end else begin
      for (int unsigned p = 0; p < NumLdPorts; p++) begin
        lp_c1_q[p].valid  <= lp_tag_req_i[p].valid;
        lp_c1_q[p].set    <= lp_tag_req_i[p].set;
        lp_c1_q[p].tag    <= lp_tag_req_i[p].tag;
        lp_c1_q[p].stolen <= steal;
      end
    end
  end

  // State rows are read at C0
  for (genvar p = 0; p < NumLdPorts; p++) begin : g_lp
    assign lp_st_rd_en[p]  = lp_tag_req_i[p].valid;
    assign lp_st_rd_set[p] = lp_tag_req_i[p].set;

    always_comb begin
      for (int unsigned w = 0; w < NumWays; w++) begin
        lp_valid_ways[p][w] = lp_st_rd[p][w].mesi != MESI_I;
      end
      lp_blocked[p] = 1'b0;
      for (int unsigned k = 0; k < 5; k++) begin
        if (blk_valid[k] && blk_set[k] == lp_c1_q[p].set) begin
          lp_blocked[p] = 1'b1;
        end
      end
    end

    tn_tag_cmp u_cmp (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .check_i   (lp_c1_q[p].valid && !lp_c1_q[p].stolen && !lp_blocked[p]),
        .row_i     (tag_row[p]),
        .tag_i     (lp_c1_q[p].tag),
        .valid_i   (lp_valid_ways[p]),
        .match_o   (lp_match[p]),
        .perr_o    (lp_perr[p]),
        .hit_o     (lp_hit[p]),
        .hit_way_o (lp_hit_way[p]),
        .perr_any_o(lp_perr_any[p]),
        .perr_way_o(lp_perr_way[p])
    );

    // A port whose read was taken by a repair answers as a tag replay. A blocked
    // set may pair an old tag with new state, so it reports neither hit nor parity.
    always_comb begin
      lp_tag_rsp_o[p].hit = lp_c1_q[p].valid && lp_hit[p] && !lp_c1_q[p].stolen && !lp_blocked[p];
      lp_tag_rsp_o[p].way = lp_tag_rsp_o[p].hit ? lp_hit_way[p] : '0;
      lp_tag_rsp_o[p].state = lp_tag_rsp_o[p].hit ? lp_st_rd[p][lp_hit_way[p]] : '{
          mesi: MESI_I,
          default: '0
      };
      lp_tag_rsp_o[p].parity_err = lp_c1_q[p].valid
          && (lp_c1_q[p].stolen || (lp_perr_any[p] && !lp_blocked[p]));
      lp_tag_rsp_o[p].set_blocked = lp_c1_q[p].valid && lp_blocked[p];
    end

    assign lp_rep_push[p].valid = lp_c1_q[p].valid && !lp_c1_q[p].stolen && !lp_blocked[p]
        && lp_perr_any[p];
    assign lp_rep_push[p].set = lp_c1_q[p].set;
    assign lp_rep_push[p].way = lp_perr_way[p];

    assign plru_touch[p].valid = lp_c1_q[p].valid && lp_tag_rsp_o[p].hit && !lp_blocked[p];
    assign plru_touch[p].set = lp_c1_q[p].set;
    assign plru_touch[p].way = lp_hit_way[p];
  end

  // ===========================================================================
  // TAG REPAIR QUEUE
  // ===========================================================================
  line_ref_t                  s_rep_push;
  line_ref_t                  m_rep_push;
  line_ref_t                  rep_head;
  logic      [   RepIdxW-1:0] rep_head_idx;
  logic                       rep_pop;
  logic      [   RepIdxW-1:0] rep_pop_idx;
  set_t                       rpl_set;
  logic                       rpl_pend;
  set_t                       rty_set;
  logic      [           1:0] rep_query_hit;
  line_ref_t [NumMStages-1:0] rep_flight;

  tn_tag_repq #(
      .Depth   (RepDepth),
      .NumPush (4),
      .NumQuery(2),
      .NumFlight(NumMStages)
  ) u_repq (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     ({lp_rep_push[1], lp_rep_push[0], m_rep_push, s_rep_push}),
      .flight_i   (rep_flight),
      .head_o     (rep_head),
      .head_idx_o (rep_head_idx),
      .pop_i      (rep_pop),
      .pop_idx_i  (rep_pop_idx),
      .query_set_i({rty_set, rpl_set}),
      .query_hit_o(rep_query_hit)
  );

  assign rpl_pend = rep_query_hit[0];

  // ===========================================================================
  // WRITEBACK ALLOCATION TOKEN
  // ===========================================================================
  // The M pipe holds the token from the check of a free writeback or notice
  // entry to evict_o. It takes it only while no clean-before-write holds a
  // reservation in S2 to S6, and S1 reserves none while the token is held or taken, so a
  // free entry seen at either check is still free at the allocation, and tn_wb never gets
  // clean_o and evict_o in one cycle. When M2 takes the token in the cycle that a drain in S1
  // would reserve, M2 wins and the drain answers RETRY, because M2's decision then needs
  // nothing from the S1 tag compare and the eviction stays off the S1 timing path.
  logic token_q;
  // Only the assertions read the S pipe's take, since M2 waits on held reservations alone
  /* verilator lint_off UNUSEDSIGNAL */
  logic s_token_take;
  /* verilator lint_on UNUSEDSIGNAL */
  logic token_d;
  logic s_reserved;
  logic s_reserved_next;
  logic m_token_take;
  logic m_token_release;

  assign token_d = m_token_take || (token_q && !m_token_release);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      token_q <= 1'b0;
    end else begin
      token_q <= token_d;
    end
  end

  // ===========================================================================
  // S AND M PIPES
  // ===========================================================================
  // The M pipe waits on both S0 picks. Only the assertions read the one taken.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                        s0_valid;
  set_t                        s0_set;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [1:0][      3:0] s0_pick;
  set_t       [           3:0] s0_cand_set;
  logic       [           6:1] s_valid;
  set_t       [           6:1] s_set;
  logic       [NumMStages-1:0] m_valid;
  set_t       [NumMStages-1:0] m_set;
  logic       [NumMStages-1:0] m_data;
  logic                        rep_go;
  logic                        m0_mark;
  logic                        m0_hold;
  set_t                        m0_mark_set;
  /* verilator lint_off UNUSEDSIGNAL */  // read by the wait assertions only
  logic                        m0_wait;
  logic                        m0_wait_cont;
  logic                        rep_wait;
  logic                        rep_mark;
  /* verilator lint_on UNUSEDSIGNAL */
  abort_req_t [NumThreads-1:0] s_drain_abort;
  logic                        ev_snp_shared;
  logic                        ev_snp_inv_peer;
  logic                        ev_snp_inv_evict;
  logic                        ev_fill;
  logic                        ev_mark_install;
  logic                        ev_old_mark;
  logic                        ev_repair;
  logic                        s_ue;
  line_addr_t                  s_ue_line;
  logic                        m_ue;
  line_addr_t                  m_ue_line;
  logic                        lost;
  logic                        dirty_lost;
  thread_mask_t                txn_lost;
  line_addr_t                  lost_line;
  rw_track_t                   s_rw_track;
  rw_track_t                   m_rw_track;
  line_thr_t                   d_loss;
  logic                        d_loss_txn;

  tn_tag_spipe #(
      .NumMStages(NumMStages)
  ) u_spipe (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .snp_req_i         (snp_req_i),
      .snp_ready_o       (snp_ready_o),
      .snp_done_o        (snp_done_o),
      .drain_req_i       (drain_req_i),
      .drain_ready_o     (drain_ready_o),
      .drain_done_o      (drain_done_o),
      .drain_halt_o      (drain_halt_o),
      .drain_abort_o     (s_drain_abort),
      .m0_mark_i         (m0_mark),
      .m0_hold_i         (m0_hold),
      .m0_mark_set_i     (m0_mark_set),
      .scrub_req_i       (scrub_req_i),
      .scrub_ready_o     (scrub_ready_o),
      .tag_rd_en_o       (s_tag_rd_en),
      .tag_rd_set_o      (s_tag_rd_set),
      .tag_row_i         (tag_row[RdS]),
      .st_rd_set_o       (s_row_set),
      .st_rd_i           (s_row),
      .st_ln_ref_o       (s2_ln_ref),
      .st_ln_i           (s2_ln),
      .snp_wr_o          (snp_wr),
      .snp_mesi_o        (snp_mesi),
      .drain_wr_o        (drain_wr),
      .drain_w_o         (drain_w),
      .drain_owner_o     (drain_owner),
      .drain_poison_o    (drain_poison),
      .poison_o          (s_poison),
      .ret_rset_i        (ret_rset_i),
      .s_loss_o          (s_loss_o),
      .d_loss_o          (d_loss),
      .d_loss_txn_o      (d_loss_txn),
      .sig_s_req_o       (sig_s_req_o),
      .snp_check_o       (snp_check_o),
      .evict_valid_i     (evict_o.valid),
      .evict_line_i      (evict_o.line),
      .evict_marks_i     (evict_o.marks),
      .clean_o           (clean_o),
      .wb_s_query_o      (wb_s_query_o),
      .wb_s_hit_i        (wb_s_hit_i),
      .wb_free_count_i   (wb_free_count_i),
      .token_busy_i      (token_q || m_token_take),
      .token_take_o      (s_token_take),
      .reserved_o        (s_reserved),
      .reserved_next_o   (s_reserved_next),
      .prd_req_o         (prd_req_o[0]),
      .prd_rsp_i         (prd_rsp_i[0]),
      .dwr_req_o         (dwr_req_o[0]),
      .m_valid_i         (m_valid),
      .m_set_i           (m_set),
      .m_data_i          (m_data),
      .rep_go_i          (rep_go),
      .s0_valid_o        (s0_valid),
      .s0_set_o          (s0_set),
      .s0_pick_o         (s0_pick),
      .s0_cand_set_o     (s0_cand_set),
      .s_valid_o         (s_valid),
      .s_set_o           (s_set),
      .rep_push_o        (s_rep_push),
      .rpl_set_o         (rpl_set),
      .rpl_pend_i        (rpl_pend),
      .txn_i             (txn_q),
      .cfg_i             (cfg_i),
      .ev_snp_shared_o   (ev_snp_shared),
      .ev_snp_inv_peer_o (ev_snp_inv_peer),
      .ev_snp_inv_evict_o(ev_snp_inv_evict),
      .ue_o              (s_ue),
      .ue_line_o         (s_ue_line),
      .rw_track_o        (s_rw_track)
  );

  tn_tag_mpipe #(
      .RepIdxW(RepIdxW)
  ) u_mpipe (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .inst_req_i       (inst_req_i),
      .inst_ready_o     (inst_ready_o),
      .slot_prefetch_i  (slot_prefetch_i),
      .slot_nonspec_i   (slot_nonspec_i),
      .inst_done_o      (inst_done_o),
      .inst_rd_o        (inst_rd_o),
      .inst_rd_data_i   (inst_rd_data_i),
      .own_probe_i      (own_probe_i),
      .own_probe_ready_o(own_probe_ready_o),
      .pf_probe_i       (pf_probe_i),
      .pf_probe_ready_o (pf_probe_ready_o),
      .probe_rsp_o      (probe_rsp_o),
      .evict_o          (evict_o),
      .evict_next_o     (evict_next_o),
      .sig_m_req_o      (sig_m_req_o),
      .sig_m_hit_i      (sig_m_hit_i),
      .cap_req_o        (cap_req_o),
      .cap_sibling_o    (cap_sibling_o),
      .wb_m_query_o     (wb_m_query_o),
      .wb_m_hit_i       (wb_m_hit_i),
      .fb_m_hit_i       (fb_m_hit_i),
      .wb_free_next_i   (wb_free_next_i),
      .ntc_free_next_i  (ntc_free_next_i),
      .token_busy_i     (token_q || s_reserved),
      .token_busy_next_i(token_d || s_reserved_next),
      .token_take_o     (m_token_take),
      .token_release_o  (m_token_release),
      .prd_req_o        (prd_req_o[1]),
      .prd_rsp_i        (prd_rsp_i[1]),
      .dwr_req_o        (dwr_req_o[1]),
      .tag_rd_en_o      (m_tag_rd_en),
      .tag_rd_set_o     (m_tag_rd_set),
      .steal_o          (steal),
      .steal_set_o      (steal_set),
      .tag_row_i        (tag_row),
      .tag_wr_en_o      (tag_wr_en),
      .tag_wr_set_o     (tag_wr_set),
      .tag_wr_way_o     (tag_wr_way),
      .tag_wr_entry_o   (tag_wr_entry),
      .tag_wr_flip0_o   (tag_wr_flip0),
      .st_rd_set_o      (st_rd_set[0]),
      .st_rd_i          (st_rd[0]),
      .st_ln_ref_next_o (st_ln_ref_next[0]),
      .st_ln_ref_o      (st_ln_ref[0]),
      .st_ln_next_i     (st_ln_next[0]),
      .st_ln_i          (st_ln[0]),
      .inval_wr_o       (inval_wr),
      .inst_wr_o        (inst_wr),
      .inst_state_o     (inst_state),
      .upg_wr_o         (upg_wr),
      .plru_touch_o     (plru_touch[2]),
      .plru_rd_set_o    (plru_rd_set),
      .plru_bits_i      (plru_bits),
      .m_loss_o         (m_loss_o),
      .m_loss_next_o    (m_loss_next_o),
      .rep_head_i       (rep_head),
      .rep_head_idx_i   (rep_head_idx),
      .rep_pop_o        (rep_pop),
      .rep_pop_idx_o    (rep_pop_idx),
      .rep_push_o       (m_rep_push),
      .rep_flight_o     (rep_flight),
      .rty_set_o        (rty_set),
      .rty_pend_i       (rep_query_hit[1]),
      .s0_pick_i        (s0_pick),
      .s0_cand_set_i    (s0_cand_set),
      .s_valid_i        (s_valid),
      .s_set_i          (s_set),
      .m_valid_o        (m_valid),
      .m_set_o          (m_set),
      .m_data_o         (m_data),
      .rep_go_o         (rep_go),
      .m0_mark_o        (m0_mark),
      .m0_hold_o        (m0_hold),
      .m0_mark_set_o    (m0_mark_set),
      .m0_wait_o        (m0_wait),
      .m0_wait_cont_o   (m0_wait_cont),
      .rep_wait_o       (rep_wait),
      .rep_mark_o       (rep_mark),
      .blk_valid_o      (blk_valid),
      .blk_set_o        (blk_set),
      .txn_i            (txn_q),
      .cfg_i            (cfg_i),
      .rs_track_i       (rs_track_q),
      .rs_track_next_i  (rs_track_next_i),
      .pulse_next_i     (txn_pulse_next),
      .ev_fill_o        (ev_fill),
      .ev_mark_install_o(ev_mark_install),
      .ev_old_mark_o    (ev_old_mark),
      .ev_repair_o      (ev_repair),
      .lost_o           (lost),
      .dirty_lost_o     (dirty_lost),
      .txn_lost_o       (txn_lost),
      .lost_line_o      (lost_line),
      .ue_o             (m_ue),
      .ue_line_o        (m_ue_line),
      .rw_track_o       (m_rw_track)
  );

  // ===========================================================================
  // UNCORRECTABLE ERRORS IN THE READ AND WRITE SETS
  // ===========================================================================
  // S2 to S6 for the S pipe, M3 to M5 for a dirty victim
  /* verilator lint_off UNUSEDSIGNAL */  // read by the assertions only
  logic         s_ue_track;
  logic         m_ue_track;
  /* verilator lint_on UNUSEDSIGNAL */
  thread_mask_t s_ue_r;
  logic         s_ue_w;
  thread_t      s_ue_owner;
  thread_mask_t m_ue_r;
  logic         m_ue_w;
  thread_t      m_ue_owner;
  thread_mask_t s_ue_txn;
  thread_mask_t m_ue_txn;

  tn_tag_rwtrack #(
      .NumStages(5)
  ) u_s_rwtrack (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .enter_i   (s_rw_track),
      .ret_rset_i(ret_rset_i),
      .active_i  (txn_active),
      .pulse_i   (txn_commit | txn_abort),
      .valid_o   (s_ue_track),
      .r_o       (s_ue_r),
      .w_o       (s_ue_w),
      .owner_o   (s_ue_owner)
  );

  tn_tag_rwtrack #(
      .NumStages(3)
  ) u_m_rwtrack (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .enter_i   (m_rw_track),
      .ret_rset_i(ret_rset_i),
      .active_i  (txn_active),
      .pulse_i   (txn_commit | txn_abort),
      .valid_o   (m_ue_track),
      .r_o       (m_ue_r),
      .w_o       (m_ue_w),
      .owner_o   (m_ue_owner)
  );

  // Every thread whose R or W the line carries loses it
  assign s_ue_txn = s_ue ? txn_active & (s_ue_r | (s_ue_w ? thread_mask_t'(1) << s_ue_owner : '0))
                         : '0;
  assign m_ue_txn = m_ue ? txn_active & (m_ue_r | (m_ue_w ? thread_mask_t'(1) << m_ue_owner : '0))
                         : '0;

  // A read-set or write-set line that lost its tag can no longer be checked by snoops. A plain
  // drain into the write set with transactional stores behind it, or a suspended one, aborts as
  // a peer's write would, and so does a drain of the other thread into the read or write set.
  always_comb begin
    for (int unsigned t = 0; t < NumThreads; t++) begin
      abort_o[t].valid   = txn_lost[t] || s_ue_txn[t] || m_ue_txn[t] || s_drain_abort[t].valid;
      abort_o[t].cause   = s_drain_abort[t].valid ? CAUSE_CONFLICT : CAUSE_UNCORR;
      abort_o[t].susp    = s_drain_abort[t].susp;
      abort_o[t].sibling = s_drain_abort[t].sibling;
      abort_o[t].mark    = 1'b0;
    end
  end

  // Loads that read a line before its poison see it only when issued again
  assign p_loss_o = '{valid: s_poison.valid, set: s_poison.set, way: s_poison.way, threads: '1};

  // ===========================================================================
  // SIBLING DRAIN WINDOWS
  // ===========================================================================
  // A drain's loss stays open for the other thread from its S1 check to S6, the cycle after its
  // S5 write, one entry per stage. The pipe never stalls, so entry k is the drain now in S(k+1).
  line_thr_t [SibWinDepth-1:1] d_loss_q;
  logic      [SibWinDepth-1:1] d_loss_txn_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d_loss_q     <= '0;
      d_loss_txn_q <= '0;
    end else begin
      d_loss_q     <= {d_loss_q[SibWinDepth-2:1], d_loss};
      d_loss_txn_q <= {d_loss_txn_q[SibWinDepth-2:1], d_loss_txn};
    end
  end

  assign sib_win_txn_o = {d_loss_txn_q, d_loss_txn};

  always_comb begin
    for (int unsigned k = 0; k < SibWinDepth; k++) begin
      line_thr_t stage;
      stage = (k == 0) ? d_loss : d_loss_q[k];
      sib_win_o[k] = '{
          valid: stage.valid,
          set: stage.set,
          way: stage.way,
          threads: ~(thread_mask_t'(1) << stage.thread)
      };
    end
  end

  // ===========================================================================
  // EVENTS
  // ===========================================================================
  // The useful-prefetch count reads the P bits of every line at an index from the load pipes,
  // so it is registered and reaches the counters one cycle after the others.
  ev_cnt_t pf_useful_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pf_useful_q <= '0;
    end else begin
      pf_useful_q <= pf_useful;
    end
  end

  always_comb begin
    ev_o                   = '0;
    ev_o[EV_TAG_REPAIR]    = EvCntW'(ev_repair);
    ev_o[EV_FILL]          = EvCntW'(ev_fill);
    ev_o[EV_PF_USEFUL]     = pf_useful_q;
    ev_o[EV_SNP_SHARED]    = EvCntW'(ev_snp_shared);
    ev_o[EV_SNP_INV_PEER]  = EvCntW'(ev_snp_inv_peer);
    ev_o[EV_SNP_INV_EVICT] = EvCntW'(ev_snp_inv_evict);
    ev_o[EV_RSX_MARK_INSTALL] = EvCntW'(ev_mark_install);
    ev_o[EV_RSX_OLD_MARK]  = EvCntW'(ev_old_mark);
  end

  // ===========================================================================
  // ERROR REPORTS
  // ===========================================================================
  // One report per cycle. Each source holds one pending report, and a second
  // event of the same source while it waits is not logged. The dropped report is
  // still counted, in the next cycle.
  localparam int unsigned NumErr = 4;

  err_rep_t [NumErr-1:0] err_new;
  err_rep_t [NumErr-1:0] err_q;
  err_rep_t [NumErr-1:0] err_d;
  logic     [NumErr-1:0] err_sel;
  logic     [NumErr-1:0] err_drop;
  err_num_t              err_drop_q;

  always_comb begin
    err_new[0] = '{valid: lost, cause: ERR_TAG_LOST, addr: {lost_line, {OffW{1'b0}}}, thread: '0};
    err_new[1] = '{valid: dirty_lost, cause: ERR_DIRTY_LOST, addr: {lost_line, {OffW{1'b0}}}, thread: '0};
    err_new[2] = '{valid: m_ue, cause: ERR_ECC_UNCORR, addr: {m_ue_line, {OffW{1'b0}}}, thread: '0};
    err_new[3] = '{valid: s_ue, cause: ERR_ECC_UNCORR, addr: {s_ue_line, {OffW{1'b0}}}, thread: '0};

    err_sel = '0;
    for (int unsigned i = 0; i < NumErr; i++) begin
      if (err_q[i].valid && err_sel == '0) begin
        err_sel[i] = 1'b1;
      end
    end

    err_d    = err_q;
    err_drop = '0;
    for (int unsigned i = 0; i < NumErr; i++) begin
      if (err_sel[i]) begin
        err_d[i].valid = 1'b0;
      end
      err_drop[i] = err_new[i].valid && err_d[i].valid;
      if (err_new[i].valid && !err_d[i].valid) begin
        err_d[i] = err_new[i];
      end
    end

    err_o = '0;
    for (int unsigned i = 0; i < NumErr; i++) begin
      if (err_sel[i]) begin
        err_o.rep = err_q[i];
      end
    end
    err_o.num = err_drop_q + err_num_t'(err_o.rep.valid);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q      <= '0;
      err_drop_q <= '0;
    end else begin
      err_q      <= err_d;
      err_drop_q <= err_num_t'($countones(err_drop));
    end
  end

  // ASSERTIONS
  `TN_ASSERT_NEVER(CleanWithEvict, clean_o.valid && evict_o.valid)
  // tn_wb leaves the eviction of the cycle out of the S0 and M1 searches
  `TN_ASSERT_NEVER(SQueryMeetsEviction,
                   wb_s_query_o.valid && evict_o.valid && wb_s_query_o.line == evict_o.line)
  `TN_ASSERT_NEVER(MQueryMeetsEviction,
                   wb_m_query_o.valid && evict_o.valid && wb_m_query_o.line == evict_o.line)
  `TN_ASSERT_NEVER(TokenOverlap, (s_token_take || m_token_take) && token_q)
  `TN_ASSERT_NEVER(TokenUnderReservation, m_token_take && s_reserved)
  `TN_ASSERT_NEVER(SameSetInBothPipes, s_valid[1] && m_valid[1] && s_set[1] == m_set[1])
  `TN_ASSERT_NEVER(
      SameBankRead,
      prd_req_o[0].valid && prd_req_o[1].valid && prd_req_o[0].bank == prd_req_o[1].bank)
  `TN_ASSERT_NEVER(
      SameBankWrite,
      dwr_req_o[0].valid && dwr_req_o[1].valid && dwr_req_o[0].bank == dwr_req_o[1].bank)
  `TN_ASSERT_ONEHOT0(OneTokenTake, {s_token_take, m_token_take})
  for (genvar p = 0; p < NumLdPorts; p++) begin : g_lp_known
    `TN_ASSERT(LpRspKnown, lp_c1_q[p].valid |-> !$isunknown(lp_tag_rsp_o[p]))
  end
  // One window entry for each S stage from the check to the cycle after the S5 write
  `TN_ASSERT_INIT(SibWinToS6, SibWinDepth == 6)
  `TN_ASSERT_NEVER(PoisonWithoutError, s_poison.valid && !s_ue)
  `TN_ASSERT_NEVER(SErrorUntracked, s_ue && !s_ue_track)
  `TN_ASSERT_NEVER(MErrorUntracked, m_ue && !m_ue_track)
  `TN_ASSERT_KNOWN(ErrKnown, err_o.rep.valid)
  `TN_ASSERT_INIT(ErrCountFits, NumErr + 1 < (1 << ErrNumW))
  `TN_ASSERT(ErrCountWithReport, err_o.rep.valid |-> err_o.num != '0)
  `TN_ASSERT_KNOWN(EventsKnown, ev_o)
  // Every request reads the state of its own cycle, so it never outlives its transaction
  for (genvar t = 0; t < NumThreads; t++) begin : g_abort_checks
    `TN_ASSERT(AbortOnlyInTxn, abort_o[t].valid |-> txn_active[t])
  end
  `TN_COVER(UncorrInTxnSets, |s_ue_txn)
  `TN_COVER(UncorrReadSetVictim, |m_ue_txn)
  `TN_COVER(UncorrBothThreads, &s_ue_txn)

`ifndef TN_ASSERT_OFF
  // INSTALL WAIT
  // Every cycle in which the M0 install candidate waits counts, whatever it waits on, from the
  // first cycle of its pass. A pass ends within 16 cycles. Each repair slot cycle in it can add
  // 15, and each cycle in which the mark and hold carry a repair's set one more. A new install
  // behind the retry buffer is not the candidate and is not counted.
  localparam int unsigned InstWaitMax = 16;
  localparam int unsigned RepairWaitMax = 15;

  logic [7:0] inst_wait_q;
  logic [7:0] inst_allow_q;
  logic [7:0] inst_wait_base;
  logic [7:0] inst_allow_base;
  logic [7:0] inst_allow_add;

  assign inst_wait_base  = m0_wait_cont ? inst_wait_q : 8'd0;
  assign inst_allow_base = m0_wait_cont ? inst_allow_q : 8'(InstWaitMax);
  assign inst_allow_add  = (rep_go ? 8'(RepairWaitMax) : 8'd0) + (rep_mark ? 8'd1 : 8'd0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inst_wait_q  <= '0;
      inst_allow_q <= 8'(InstWaitMax);
    end else if (!m0_wait) begin
      inst_wait_q  <= '0;
      inst_allow_q <= 8'(InstWaitMax);
    end else begin
      inst_wait_q  <= (inst_wait_base == '1) ? inst_wait_base : inst_wait_base + 8'd1;
      inst_allow_q <= (inst_allow_base <= 8'(255 - RepairWaitMax - 1)) ?
                      inst_allow_base + inst_allow_add : inst_allow_base;
    end
  end

  `TN_ASSERT(InstallSWaitBound, inst_wait_q <= inst_allow_q)
  `TN_COVER(InstallSWaitFull, inst_wait_q >= 8'd13)

  // REPAIR WAIT
  // Every cycle in which the head of the repair queue does not enter M0 counts. The queue is
  // served in order, so the cycles in a row belong to one repair, which enters by its 17th.
  localparam int unsigned RepWaitMax = 16;

  logic [4:0] rep_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rep_wait_q <= '0;
    end else if (!rep_wait) begin
      rep_wait_q <= '0;
    end else if (rep_wait_q != '1) begin
      rep_wait_q <= rep_wait_q + 5'd1;
    end
  end

  `TN_ASSERT(RepairWaitBound, rep_wait_q <= 5'(RepWaitMax))
  `TN_COVER(RepairWaitLong, rep_wait_q >= 5'd12)
  `TN_ASSERT_NEVER(HeldSetTaken, m0_hold && s0_valid && s0_set == m0_mark_set)
  `TN_ASSERT(HoldMarks, m0_hold |-> m0_mark)
`endif

endmodule
