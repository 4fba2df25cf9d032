// M pipe: installs, tag repairs and probes on tag copy 3.
module tn_tag_mpipe
  import tn_pkg::*;
  import tn_tag_pkg::*;
#(
    parameter int unsigned RepIdxW = 2,
    localparam int unsigned NumMStages = 7
) (
    input logic clk_i,
    input logic rst_ni,

    // REQUESTERS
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

    // SIGNATURE AND CAPACITY
    output sig_req_t     sig_m_req_o,
    input  thread_mask_t sig_m_hit_i,
    output thread_mask_t cap_req_o,
    output logic         cap_sibling_o,

    // WRITEBACK BUFFER
    output line_query_t wb_m_query_o,
    input  logic        wb_m_hit_i,
    input  logic        fb_m_hit_i,
    input  logic        wb_free_next_i,
    input  logic        ntc_free_next_i,
    input  logic        token_busy_i,
    input  logic        token_busy_next_i,
    output logic        token_take_o,
    output logic        token_release_o,
    output line_query_t evict_next_o,

    // DATA ARRAY
    output prd_req_t prd_req_o,
    input  prd_rsp_t prd_rsp_i,
    output dwr_req_t dwr_req_o,

    // TAG COPIES
    output logic                                 tag_rd_en_o,
    output set_t                                 tag_rd_set_o,
    output logic                                 steal_o,         // repair reads all four copies
    output set_t                                 steal_set_o,
    input  logic [NumTagCopies-1:0][TagRowW-1:0] tag_row_i,
    output logic                                 tag_wr_en_o,
    output set_t                                 tag_wr_set_o,
    output way_t                                 tag_wr_way_o,
    output logic [   TagEntryW-1:0]              tag_wr_entry_o,
    output logic                                 tag_wr_flip0_o,

    // LINE STATE AND PSEUDO-LRU
    output set_t                      st_rd_set_o,
    input  line_state_t [NumWays-1:0] st_rd_i,
    output line_ref_t                 st_ln_ref_next_o,
    output line_ref_t                 st_ln_ref_o,
    input  line_state_t               st_ln_next_i,
    input  line_state_t               st_ln_i,
    output line_ref_t                 inval_wr_o,
    output line_ref_t                 inst_wr_o,
    output line_state_t               inst_state_o,
    output line_ref_t                 upg_wr_o,
    output line_ref_t                 plru_touch_o,
    output set_t                      plru_rd_set_o,
    input  logic        [  PlruW-1:0] plru_bits_i,
    output loss_t                     m_loss_o,
    output loss_t                     m_loss_next_o,  // the line of m_loss_o in the next cycle

    // TAG REPAIR
    input  line_ref_t                  rep_head_i,
    input  logic      [   RepIdxW-1:0] rep_head_idx_i,
    output logic                       rep_pop_o,
    output logic      [   RepIdxW-1:0] rep_pop_idx_o,
    output line_ref_t                  rep_push_o,
    output line_ref_t [NumMStages-1:0] rep_flight_o,
    output set_t                       rty_set_o,
    input  logic                       rty_pend_i,

    // INTERLOCKS
    input  logic [1:0][      3:0] s0_pick_i,   // either S0 pick may take the set
    input  set_t [           3:0] s0_cand_set_i,
    input  logic [           6:1] s_valid_i,
    input  set_t [           6:1] s_set_i,
    output logic [NumMStages-1:0] m_valid_o,
    output set_t [NumMStages-1:0] m_set_o,
    output logic [NumMStages-1:0] m_data_o,
    output logic                  rep_go_o,
    output logic                  m0_mark_o,    // an install waits on the S pipe
    output logic                  m0_hold_o,    // and holds snoops of its set as well
    output set_t                  m0_mark_set_o,
    output logic                  m0_wait_o,    // the install candidate waits at M0
    output logic                  m0_wait_cont_o,  // and it waited in the last cycle too
    output logic                  rep_wait_o,   // the head of the repair queue waits
    output logic                  rep_mark_o,   // the mark and hold carry the repair's set
    output logic [           4:0] blk_valid_o,  // sets between eviction and install
    output set_t [           4:0] blk_set_o,

    // TRANSACTIONS AND STATUS
    /* verilator lint_off UNUSEDSIGNAL */  // only some fields are used
    input  txn_state_t   [NumThreads-1:0] txn_i,
    input  cfg_t                          cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  thread_mask_t                  rs_track_i,  // registered, before the pulses
    input  thread_mask_t                  rs_track_next_i,
    input  thread_mask_t                  pulse_next_i,  // the pulses of the next cycle
    output logic                          ev_fill_o,
    output logic                          ev_mark_install_o,
    output logic                          ev_old_mark_o,
    output logic                          ev_repair_o,
    output logic                          lost_o,
    output logic                          dirty_lost_o,
    output thread_mask_t                  txn_lost_o,
    output line_addr_t                    lost_line_o,
    output logic                          ue_o,
    output line_addr_t                    ue_line_o,
    output rw_track_t                     rw_track_o
);

  `include "tn_assert.svh"

  localparam int unsigned RtyDepth = 4;

  mop_t m1_q, m2_q, m3_q, m4_q, m5_q, m6_q;
  mop_t m1_d, m2_d, m3_d;
  mop_t                     m0;
  thread_mask_t             pulse;

  logic                     m1_stall;
  logic                     m1_accept;
  logic                     m1_retry;
  logic                     m2_retry;
  logic                     m1_fill;

  // ===========================================================================
  // M0: ARBITRATION AND INTERLOCKS
  // ===========================================================================
  mop_t      [RtyDepth-1:0] rty_q;
  logic                     rep_go_q;
  logic                     m0_closed_q;  // the repair holds the slot or its hold is set
  logic      [ RepIdxW-1:0] rep_idx_q;
  line_ref_t                rep_q;
  logic                     rep_enter;
  logic                     rty_go;
  logic                     inst_go;
  logic                     own_go;
  logic                     pf_go;
  mop_t                     cand_inst;
  mop_t                     cand_own;
  mop_t                     cand_pf;
  mop_t                     cand_rep;
  logic                     cand_aged;

  always_comb begin
    for (int unsigned t = 0; t < NumThreads; t++) begin
      pulse[t] = txn_i[t].commit_q || txn_i[t].abort_q;
    end
  end

  // S0 may take the set
  function automatic logic s0_takes(set_t set, logic [1:0][3:0] pick, set_t [3:0] cand_set);
    logic taken;
    taken = 1'b0;
    for (int unsigned c = 0; c < 4; c++) begin
      if ((pick[0][c] || pick[1][c]) && cand_set[c] == set) begin
        taken = 1'b1;
      end
    end
    return taken;
  endfunction

  function automatic logic m0_free(set_t set, logic [1:0][3:0] s0_pick, set_t [3:0] s0_cand_set,
                                   logic [6:1] s_valid, set_t [6:1] s_set, mop_t m1, mop_t m2,
                                   mop_t m3, mop_t m4, mop_t m5, mop_t m6);
    logic free;
    free = !s0_takes(set, s0_pick, s0_cand_set);
    for (int unsigned k = 1; k <= 6; k++) begin
      if (s_valid[k] && s_set[k] == set) begin
        free = 1'b0;
      end
    end
    if ((m1.valid && op_set(
            m1
        ) == set) || (m2.valid && op_set(
            m2
        ) == set) || (m3.valid && op_set(
            m3
        ) == set) || (m4.valid && op_set(
            m4
        ) == set) || (m5.valid && op_set(
            m5
        ) == set) || (m6.valid && op_set(
            m6
        ) == set)) begin
      free = 1'b0;
    end
    return free;
  endfunction

  always_comb begin
    cand_inst          = '0;
    cand_inst.valid    = inst_req_i.valid;
    cand_inst.kind     = MOP_INST;
    cand_inst.ikind    = inst_req_i.kind;
    cand_inst.slot     = inst_req_i.slot;
    cand_inst.mshr     = inst_req_i.mshr;
    cand_inst.line     = inst_req_i.line;
    cand_inst.grant    = inst_req_i.state;
    cand_inst.poison   = inst_req_i.poison;
    cand_inst.prefetch = inst_req_i.prefetch;
    cand_inst.thread    = inst_req_i.thread;
    cand_inst.sib_evict = inst_req_i.sib_evict;
    cand_inst.marks     = (inst_req_i.kind == INST_UPGRADE) ? '0 : inst_req_i.marks;
    cand_inst.rs_bit    = inst_req_i.rs_bit;
    cand_inst.first     = 1'b1;

    cand_own           = '0;
    cand_own.valid     = own_probe_i.valid;
    cand_own.kind      = MOP_OWN;
    cand_own.line      = own_probe_i.line;
    cand_own.smb       = own_probe_i.smb;
    cand_own.txn       = own_probe_i.txn;
    cand_own.thread    = own_probe_i.thread;
    cand_own.first     = 1'b1;

    cand_pf            = '0;
    cand_pf.valid      = pf_probe_i.valid;
    cand_pf.kind       = MOP_PF;
    cand_pf.line       = pf_probe_i.line;
    cand_pf.smb        = pf_probe_i.smb;
    cand_pf.txn        = pf_probe_i.txn;
    cand_pf.thread     = pf_probe_i.thread;
    cand_pf.first      = 1'b1;

    // A repair names only its set and way
    cand_rep           = '0;
    cand_rep.valid     = rep_go_q;
    cand_rep.kind      = MOP_REPAIR;
    cand_rep.line      = {{TagW{1'b0}}, rep_q.set};
    cand_rep.way       = rep_q.way;
    cand_rep.first     = 1'b1;
  end

  assign m1_accept = !m1_stall;

  // A repair was promised M0 and every tag read port for this cycle
  assign rep_enter = rep_go_q && rep_q.valid && m1_accept && m0_free(
      rep_q.set, s0_pick_i, s0_cand_set_i, s_valid_i, s_set_i, m1_q, m2_q, m3_q, m4_q, m5_q, m6_q
  );

  always_comb begin
    logic rty_ok;
    rty_ok = rty_q[0].valid && (!rty_q[0].parity_wait || !rty_pend_i);
    rty_go = !m0_closed_q && m1_accept && rty_ok &&
        m0_free(op_set(rty_q[0]), s0_pick_i, s0_cand_set_i, s_valid_i, s_set_i, m1_q, m2_q, m3_q,
                m4_q, m5_q, m6_q);
    inst_go = !m0_closed_q && m1_accept && !rty_q[0].valid && cand_inst.valid && m0_free(
      op_set(
        cand_inst
      ),
      s0_pick_i,
      s0_cand_set_i,
      s_valid_i,
      s_set_i,
      m1_q,
      m2_q,
      m3_q,
      m4_q,
      m5_q,
      m6_q
    );
    own_go = !m0_closed_q && m1_accept && !rty_q[0].valid && !inst_go && cand_own.valid &&
        m0_free(op_set(cand_own), s0_pick_i, s0_cand_set_i, s_valid_i, s_set_i, m1_q, m2_q, m3_q,
                m4_q, m5_q, m6_q);
    pf_go = !m0_closed_q && m1_accept && !rty_q[0].valid && !inst_go && !own_go && cand_pf.valid
          && m0_free(op_set(cand_pf), s0_pick_i, s0_cand_set_i, s_valid_i, s_set_i, m1_q, m2_q,
                     m3_q, m4_q, m5_q, m6_q);

    m0 = '0;
    if (rep_enter) begin
      m0 = cand_rep;
    end else if (rty_go) begin
      m0 = rty_q[0];
      m0.first = 1'b1;
      m0.parity_wait = 1'b0;
      m0.aged = cand_aged;
    end else if (inst_go) begin
      m0 = cand_inst;
      m0.aged = cand_aged;
    end else if (own_go) begin
      m0 = cand_own;
    end else if (pf_go) begin
      m0 = cand_pf;
    end
  end

  assign inst_ready_o      = inst_go;
  assign own_probe_ready_o = own_go;
  assign pf_probe_ready_o  = pf_go;

  assign rep_pop_o         = rep_enter;
  assign rep_pop_idx_o     = rep_idx_q;
  assign steal_o           = rep_enter;
  assign steal_set_o       = rep_q.set;

  // Copy 3 is read again while M1 waits, so its row is there when M1 moves on
  assign tag_rd_en_o       = (m0.valid && m0.kind != MOP_REPAIR) || (m1_q.valid && m1_stall);
  assign tag_rd_set_o      = m1_stall ? op_set(m1_q) : op_set(m0);
  assign st_rd_set_o       = tag_rd_set_o;

  assign sig_m_req_o.valid = m0.valid && m0.kind == MOP_INST && m0.ikind != INST_UPGRADE;
  // The line does not wait for the M0 pick, because an install in M0 is either the retry at the
  // head or the MSHR's request behind an empty retry queue
  assign sig_m_req_o.line  = rty_q[0].valid ? rty_q[0].line : cand_inst.line;

  assign rty_set_o         = op_set(rty_q[0]);

  // REPAIR SLOT
  // The repair is given M0 one cycle ahead, so that S0 and the load pipes can
  // leave the tag read ports free without a combinational path back to them.
  logic rep_go_d;

  always_comb begin
    set_t set;
    set = rep_head_i.set;
    rep_go_d = rep_head_i.valid && !rep_go_q
             && !s0_takes(set, s0_pick_i, s0_cand_set_i)
             && !(m0.valid && op_set(m0) == set);
    for (int unsigned k = 1; k <= 5; k++) begin
      if (s_valid_i[k] && s_set_i[k] == set) begin
        rep_go_d = 1'b0;
      end
    end
    if ((m1_q.valid && op_set(
            m1_q
        ) == set) || (m2_q.valid && op_set(
            m2_q
        ) == set) || (m3_q.valid && op_set(
            m3_q
        ) == set) || (m4_q.valid && op_set(
            m4_q
        ) == set) || (m5_q.valid && op_set(
            m5_q
        ) == set)) begin
      rep_go_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rep_go_q  <= 1'b0;
      rep_idx_q <= '0;
      rep_q     <= '0;
    end else begin
      rep_go_q <= rep_go_d;
      if (rep_go_d) begin
        rep_idx_q <= rep_head_idx_i;
        rep_q     <= rep_head_i;
      end
    end
  end

  assign rep_go_o = rep_go_q;

  // INSTALL MARK AND HOLD
  // A stream of drains or snoops into one set would keep an install out of M0 for as long as
  // it runs. The candidate is the head of the retry buffer when that is an install, else the
  // new install while the retry buffer is empty. Once it has waited on the S pipe it marks its
  // set, and S0 takes no new drain or scrub there. Once it has also waited seven cycles, in
  // this pass or an earlier one, S0 takes no snoop of the set either. Both are registers and
  // start empty in each pass, so S0 can take a snoop in the first cycle of a pass. An install
  // that M2 sent back for a writeback or notice entry waits on the L2, which may wait on that
  // snoop.
  localparam logic [2:0] HoldAge = 3'd6;

  mop_t       cand;
  logic       cand_retry;
  logic       cand_valid;
  logic       cand_go;
  logic       cand_wait;
  logic       cand_cont;
  logic [2:0] cand_age;
  logic       inst_s_wait;
  logic       mark_q;
  logic       mark_d;
  logic       hold_d;
  logic       wait_q;
  logic       retry_q;
  logic [2:0] age_q;

  assign cand_retry = rty_q[0].valid;
  assign cand       = cand_retry ? rty_q[0] : cand_inst;
  assign cand_valid = cand_retry ? rty_q[0].kind == MOP_INST : cand_inst.valid;
  assign cand_go    = cand_retry ? rty_go : inst_go;
  assign cand_wait  = cand_valid && !cand_go;

  // The head changes only when it goes or when an op enters the empty buffer, so a candidate
  // that waited in the last cycle from the same source is the same op
  assign cand_cont  = wait_q && retry_q == cand_retry;
  assign cand_age   = cand_cont ? age_q : 3'd0;
  assign cand_aged  = cand.aged || cand_age == 3'd7;

  always_comb begin
    set_t set;
    set = op_set(cand);
    inst_s_wait = s0_takes(set, s0_pick_i, s0_cand_set_i);
    for (int unsigned k = 1; k <= 6; k++) begin
      if (s_valid_i[k] && s_set_i[k] == set) begin
        inst_s_wait = 1'b1;
      end
    end
    mark_d = cand_wait && (inst_s_wait || (mark_q && cand_cont));
    hold_d = mark_d && (cand.aged || cand_age >= HoldAge);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mark_q  <= 1'b0;
      wait_q  <= 1'b0;
      retry_q <= 1'b0;
      age_q   <= '0;
    end else begin
      mark_q  <= mark_d;
      wait_q  <= cand_wait;
      retry_q <= cand_retry;
      age_q   <= (cand_age == 3'd7) ? cand_age : cand_age + 3'd1;
    end
  end

  // REPAIR MARK AND HOLD
  // A stream of snoops of its set, or an install of its set that M2 keeps sending back, would
  // keep a repair from its slot. After two cycles at the head the repair marks its set, and
  // after seven it also holds snoops of the set and closes M0 to everything else. The repair
  // waits only on the S pipe, on the op of its set in M1 to M5 and on M1 stalls, none of which
  // waits on the L2. Neither register waits on the slot decision, which comes late from the S0
  // and M0 picks.
  localparam logic [2:0] RepHoldAge = 3'd6;

  logic       rep_wait;
  logic       rep_mark_d;
  logic       rep_hold_d;
  logic       rep_mark_q;
  logic       rep_wait_q;
  logic [2:0] rep_age;
  logic [2:0] rep_age_q;

  // The queue is served in order, so a head that waited in the last cycle is the same repair
  assign rep_wait   = rep_head_i.valid && !rep_enter;
  assign rep_age    = rep_wait_q ? rep_age_q : 3'd0;
  assign rep_mark_d = rep_wait && rep_age != 3'd0;
  assign rep_hold_d = rep_mark_d && rep_age >= RepHoldAge;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rep_mark_q  <= 1'b0;
      rep_wait_q  <= 1'b0;
      rep_age_q   <= '0;
      m0_closed_q <= 1'b0;
    end else begin
      rep_mark_q  <= rep_mark_d;
      rep_wait_q  <= rep_wait;
      rep_age_q   <= (rep_age == 3'd7) ? rep_age : rep_age + 3'd1;
      m0_closed_q <= rep_go_d || rep_hold_d;
    end
  end

  // MARK AND HOLD FOR S0
  // S0 compares one set. It carries the repair's while the repair has its mark, and the
  // install candidate's otherwise. A candidate of the repair's set keeps holding snoops, so
  // that a retry sent back by M1 for the repair of its set does not lose its hold to it.
  logic s0_mark_q;
  logic s0_hold_q;
  set_t s0_set_q;
  logic rep_same_set;

  assign rep_same_set = rep_head_i.set == op_set(cand);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s0_mark_q <= 1'b0;
      s0_hold_q <= 1'b0;
      s0_set_q  <= '0;
    end else begin
      s0_mark_q <= rep_mark_d || mark_d;
      s0_hold_q <= rep_mark_d ? rep_hold_d || (hold_d && rep_same_set) : hold_d;
      s0_set_q  <= rep_mark_d ? rep_head_i.set : op_set(cand);
    end
  end

  assign m0_mark_o      = s0_mark_q;
  assign m0_hold_o      = s0_hold_q;
  assign m0_mark_set_o  = s0_set_q;
  assign m0_wait_o      = cand_wait;
  assign m0_wait_cont_o = cand_cont;
  assign rep_wait_o     = rep_wait;
  assign rep_mark_o     = rep_mark_q;

  // ===========================================================================
  // M1 AND M2: COMPARE, VICTIM CHOICE, EVICTION POINT
  // ===========================================================================
  tn_tag_mevict u_mevict (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .m1_i           (m1_q),
      .m2_i           (m2_q),
      .m3_i           (m3_q),
      .m4_i           (m4_q),
      .m1_hold_o      (m1_d),
      .m2_o           (m2_d),
      .m3_o           (m3_d),
      .m1_stall_o     (m1_stall),
      .m1_retry_o     (m1_retry),
      .m2_retry_o     (m2_retry),
      .m1_fill_o      (m1_fill),
      .slot_prefetch_i(slot_prefetch_i),
      .slot_nonspec_i (slot_nonspec_i),
      .probe_rsp_o    (probe_rsp_o),
      .sig_m_hit_i    (sig_m_hit_i),
      .cap_req_o      (cap_req_o),
      .cap_sibling_o  (cap_sibling_o),
      .tag_row_i      (tag_row_i),
      .st_rd_i        (st_rd_i),
      .st_ln_ref_next_o(st_ln_ref_next_o),
      .st_ln_ref_o    (st_ln_ref_o),
      .st_ln_next_i   (st_ln_next_i),
      .st_ln_i        (st_ln_i),
      .plru_rd_set_o  (plru_rd_set_o),
      .plru_bits_i    (plru_bits_i),
      .inval_wr_o     (inval_wr_o),
      .m_loss_o       (m_loss_o),
      .m_loss_next_o  (m_loss_next_o),
      .rep_push_o     (rep_push_o),
      .wb_m_query_o   (wb_m_query_o),
      .wb_m_hit_i     (wb_m_hit_i),
      .fb_m_hit_i     (fb_m_hit_i),
      .wb_free_next_i (wb_free_next_i),
      .ntc_free_next_i(ntc_free_next_i),
      .token_busy_i   (token_busy_i),
      .token_busy_next_i(token_busy_next_i),
      .token_take_o   (token_take_o),
      .evict_next_o   (evict_next_o),
      .s_valid_i      (s_valid_i),
      .s_set_i        (s_set_i),
      .txn_i          (txn_i),
      .rs_track_i     (rs_track_i),
      .rs_track_next_i(rs_track_next_i),
      .pulse_next_i   (pulse_next_i),
      .lost_o         (lost_o),
      .dirty_lost_o   (dirty_lost_o),
      .txn_lost_o     (txn_lost_o),
      .lost_line_o    (lost_line_o)
  );

  // ===========================================================================
  // M2 TO M5: VICTIM READS, FILL WRITES, EVICTION
  // ===========================================================================
  logic m5_ue;
  logic m3_evict;
  logic m5_evict;

  // A clean victim needs no rows, so its evict_o goes out in M3 and its token
  // is back in time for the next install two cycles behind.
  assign m3_evict = m3_q.valid && m3_q.install && m3_q.evict && !m3_q.dirty;
  assign m5_evict = m5_q.valid && m5_q.install && m5_q.evict && m5_q.dirty;

  tn_tag_mdata u_mdata (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .victim_rd0_i  ('{valid: m3_d.valid && m3_d.dirty, set: op_set(m2_q), way: m2_q.way}),
      .victim_rd1_i  ('{valid: m3_q.valid && m3_q.dirty, set: op_set(m3_q), way: m3_q.way}),
      .fill_m3_i     (m3_q.valid && m3_q.install),
      .slot_m3_i     (m3_q.slot),
      .fill_m4_i     ('{valid: m4_q.valid && m4_q.install, set: op_set(m4_q), way: m4_q.way}),
      .slot_m4_i     (m4_q.slot),
      .fill_m5_i     ('{valid: m5_q.valid && m5_q.install, set: op_set(m5_q), way: m5_q.way}),
      .dirty_m4_i    (m4_q.valid && m4_q.dirty),
      .evict_i       (m3_evict || m5_evict),
      .dirty_i       (m5_evict),
      .vline_i       (m5_evict ? {m5_q.vtag, op_set(m5_q)} : {m3_q.vtag, op_set(m3_q)}),
      .vway_i        (m5_evict ? m5_q.way : m3_q.way),
      .vstate_i      (m5_evict ? m5_q.vstate : m3_q.vstate),
      .vmarks_i      ((m5_evict ? m5_q.vmarks : m3_q.vmarks) & ~pulse),
      .slot_i        (m5_evict ? m5_q.slot : m3_q.slot),
      .inst_rd_o     (inst_rd_o),
      .inst_rd_data_i(inst_rd_data_i),
      .prd_req_o     (prd_req_o),
      .prd_rsp_i     (prd_rsp_i),
      .dwr_req_o     (dwr_req_o),
      .evict_o       (evict_o),
      .ue_o          (m5_ue)
  );

  assign token_release_o = (m3_q.valid && m3_q.token && !m3_q.dirty)
                         || (m5_q.valid && m5_q.token && m5_q.dirty);
  assign ue_o = m5_ue;
  assign ue_line_o = evict_o.line;

  // ===========================================================================
  // M6: INSTALL POINT
  // ===========================================================================
  logic         inj_armed_q;
  logic         inj_tag_q;
  logic         m6_install;
  thread_mask_t m6_active;
  thread_mask_t m6_rset;
  thread_mask_t m6_rs_bit;
  thread_mask_t m6_mark_rset;
  thread_mask_t m6_old_marks;

  always_comb begin
    for (int unsigned t = 0; t < NumThreads; t++) begin
      m6_active[t] = txn_i[t].active;
    end
  end

  assign m6_install          = m6_q.valid && m6_q.install;
  // A signature hit counts only for a thread whose transaction is still live now
  assign m6_rset             = m6_q.sig_hit & m6_active;

  // Marks of the answer set R only for threads whose bit survived every pulse up to now. Such a
  // thread is always active, and the active term keeps a wrong bit from the MSHRs off the state.
  assign m6_rs_bit           = m6_q.rs_bit & ~pulse;
  assign m6_mark_rset        = m6_q.marks & m6_rs_bit & m6_active;
  assign m6_old_marks        = m6_q.marks & ~m6_rs_bit;

  assign tag_wr_en_o         = m6_install || (m6_q.valid && m6_q.fix);
  assign tag_wr_set_o        = op_set(m6_q);
  assign tag_wr_way_o        = m6_q.way;
  assign tag_wr_entry_o      = m6_q.fix ? m6_q.entry : {^line_tag(m6_q.line), line_tag(m6_q.line)};
  assign tag_wr_flip0_o      = m6_install && inj_armed_q;

  assign inst_wr_o.valid     = m6_install;
  assign inst_wr_o.set       = op_set(m6_q);
  assign inst_wr_o.way       = m6_q.way;
  assign inst_state_o.mesi   = m6_q.grant;
  assign inst_state_o.r      = m6_rset | m6_mark_rset;
  assign inst_state_o.w      = 1'b0;
  assign inst_state_o.owner  = '0;
  assign inst_state_o.p      = m6_q.prefetch && !(|(m6_rset | m6_mark_rset));
  assign inst_state_o.poison = m6_q.poison;

  assign upg_wr_o.valid      = m6_q.valid && m6_q.upgrade;
  assign upg_wr_o.set        = op_set(m6_q);
  assign upg_wr_o.way        = m6_q.way;

  assign plru_touch_o        = inst_wr_o;

  always_comb begin
    inst_done_o             = '0;
    inst_done_o.valid       = m6_q.valid && m6_q.kind == MOP_INST;
    inst_done_o.kind        = m6_q.ikind;
    inst_done_o.slot        = m6_q.slot;
    inst_done_o.mshr        = m6_q.mshr;
    inst_done_o.line        = m6_q.line;
    inst_done_o.installed   = m6_q.install || m6_q.upgrade;
    inst_done_o.keep_sharer  = m6_q.keep_sharer;
    inst_done_o.sib_declined = m6_q.declined;
    inst_done_o.way          = m6_q.way;
  end

  assign ev_fill_o         = m6_install;
  assign ev_mark_install_o = m6_install && |m6_mark_rset;
  assign ev_old_mark_o     = m6_install && |m6_old_marks;
  assign ev_repair_o = m6_q.valid && m6_q.fix;

  // One flipped copy per rising edge of the injection bit
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inj_armed_q <= 1'b0;
      inj_tag_q   <= 1'b0;
    end else begin
      inj_tag_q <= cfg_i.inj_tag;
      if (cfg_i.inj_tag && !inj_tag_q) begin
        inj_armed_q <= 1'b1;
      end else if (tag_wr_flip0_o) begin
        inj_armed_q <= 1'b0;
      end
    end
  end

  // SET BLOCKING FOR LOADS
  logic m7_valid_q;
  set_t m7_set_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m7_valid_q <= 1'b0;
      m7_set_q   <= '0;
    end else begin
      m7_valid_q <= m6_install;
      m7_set_q   <= op_set(m6_q);
    end
  end

  // A load that read its tag in the install cycle still sees the old tag
  assign blk_valid_o = {
    m7_valid_q,
    m6_install,
    m5_q.valid && m5_q.install,
    m4_q.valid && m4_q.install,
    m3_q.valid && m3_q.install
  };
  assign blk_set_o = {m7_set_q, op_set(m6_q), op_set(m5_q), op_set(m4_q), op_set(m3_q)};

  // ===========================================================================
  // STAGE REGISTERS AND RETRY BUFFER
  // ===========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m1_q <= '0;
      m2_q <= '0;
      m3_q <= '0;
      m4_q <= '0;
      m5_q <= '0;
      m6_q <= '0;
    end else begin
      m1_q <= op_pulse(m1_stall ? m1_d : m0, pulse);
      m2_q <= op_pulse(m2_d, pulse);
      m3_q <= op_pulse(m3_d, pulse);
      m4_q <= op_pulse(m3_q, pulse);
      m5_q <= op_pulse(m4_q, pulse);
      m6_q <= op_pulse(m5_q, pulse);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rty_q <= '0;
    end else begin
      mop_t [RtyDepth-1:0] next;
      mop_t                back;
      next = rty_q;
      if (rty_go) begin
        for (int unsigned e = 0; e + 1 < RtyDepth; e++) begin
          next[e] = next[e+1];
        end
        next[RtyDepth-1] = '0;
      end
      // The older op, from M2, goes in first
      if (m2_retry) begin
        back = m2_q;
        back.install = 1'b0;
        back.evict = 1'b0;
        back.parity_wait = 1'b0;
        for (int unsigned e = 0; e < RtyDepth; e++) begin
          if (!next[e].valid) begin
            next[e] = back;
            break;
          end
        end
      end
      if (m1_retry) begin
        back = m1_q;
        back.parity_wait = 1'b1;
        for (int unsigned e = 0; e < RtyDepth; e++) begin
          if (!next[e].valid) begin
            next[e] = back;
            break;
          end
        end
      end
      for (int unsigned e = 0; e < RtyDepth; e++) begin
        next[e] = op_pulse(next[e], pulse);
      end
      rty_q <= next;
    end
  end

  // REPAIRS IN FLIGHT
  // M1 to M6, and the cycle after M6, whose reads still returned the old row
  logic m7_fix_q;
  set_t m7_fix_set_q;
  way_t m7_fix_way_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m7_fix_q     <= 1'b0;
      m7_fix_set_q <= '0;
      m7_fix_way_q <= '0;
    end else begin
      m7_fix_q     <= m6_q.valid && m6_q.kind == MOP_REPAIR;
      m7_fix_set_q <= op_set(m6_q);
      m7_fix_way_q <= m6_q.way;
    end
  end

  always_comb begin
    mop_t [6:1] flight;
    flight = {m6_q, m5_q, m4_q, m3_q, m2_q, m1_q};
    rep_flight_o[0] = '{valid: m7_fix_q, set: m7_fix_set_q, way: m7_fix_way_q};
    for (int unsigned k = 1; k <= 6; k++) begin
      rep_flight_o[k].valid = flight[k].valid && flight[k].kind == MOP_REPAIR;
      rep_flight_o[k].set   = op_set(flight[k]);
      rep_flight_o[k].way   = flight[k].way;
    end
  end

  // VICTIM READ-SET VIEW
  assign rw_track_o.valid = m3_d.valid && m3_d.dirty;
  assign rw_track_o.set = op_set(m2_q);
  assign rw_track_o.way = m2_q.way;
  assign rw_track_o.r     = m3_d.vstate.r;
  assign rw_track_o.w     = m3_d.vstate.w;
  assign rw_track_o.owner = m3_d.vstate.owner;

  // INTERLOCK VIEW
  assign m_valid_o = {
    m6_q.valid, m5_q.valid, m4_q.valid, m3_q.valid, m2_q.valid, m1_q.valid, m0.valid
  };
  assign m_set_o = {
    op_set(m6_q), op_set(m5_q), op_set(m4_q), op_set(m3_q), op_set(m2_q), op_set(m1_q), op_set(m0)
  };
  assign m_data_o = {
    m6_q.install, m5_q.install, m4_q.install, m3_q.install, m2_q.install, m1_fill, 1'b0
  };

  // ASSERTIONS
  `TN_ASSERT_NEVER(SigLineNotM0, sig_m_req_o.valid && sig_m_req_o.line != m0.line)
  `TN_ASSERT(M1RowOfItsSet, 1'b1 |=> !m1_q.valid || op_set(m1_q) == $past(st_rd_set_o))
  `TN_ASSERT_NEVER(RetryOverflow, (m1_retry || m2_retry) && rty_q[RtyDepth-1].valid)
  `TN_ASSERT_NEVER(RowReadClash, m3_d.valid && m3_d.dirty && m3_q.valid && m3_q.dirty)
  `TN_ASSERT_NEVER(RowWriteClash, m4_q.valid && m4_q.install && m5_q.valid && m5_q.install)
  `TN_ASSERT_NEVER(TwoWbAllocs, token_take_o && token_busy_i)
  `TN_ASSERT_NEVER(RepairWithoutSlot, rep_enter && !rep_go_q)
  `TN_ASSERT(RepairHeadKept, rep_wait_q |-> rep_head_i == $past(rep_head_i))
  `TN_COVER(RepairMarks, rep_mark_q && !s0_hold_q && rep_head_i.valid)
  `TN_COVER(RepairHolds, rep_mark_q && s0_hold_q)
  `TN_COVER(RepairHoldsInstall, rep_mark_q && s0_hold_q && cand_wait)
  `TN_ASSERT_ONEHOT0(OneGrant, {rep_enter, rty_go, inst_go, own_go, pf_go})
  `TN_ASSERT_KNOWN(InstReadyKnown, inst_ready_o)
  `TN_ASSERT_KNOWN(InstDoneKnown, inst_done_o.valid)
  `TN_ASSERT_KNOWN(EvictKnown, evict_o.valid)
  `TN_ASSERT(EvictAnnounced, evict_o.valid |-> $past(evict_next_o.valid)
                                           && $past(evict_next_o.line) == evict_o.line)
  `TN_ASSERT(AnnouncedEvicts, evict_next_o.valid |=> evict_o.valid)
  `TN_COVER(InstallRetried, m2_retry)
  `TN_COVER(CapacityWait, cap_req_o)
  `TN_COVER(PrefetchDeclined,
            inst_done_o.valid && !inst_done_o.installed && inst_done_o.kind == INST_FILL)
  `TN_ASSERT_NEVER(DeclinedInstalled, inst_done_o.valid && inst_done_o.sib_declined
                   && (inst_done_o.installed || m6_q.prefetch || m6_q.ikind != INST_FILL))
  `TN_COVER(InstallBothReadSets, inst_wr_o.valid && &inst_state_o.r)
  `TN_ASSERT_NEVER(ReadSetFromMarksWithoutBit,
                   inst_wr_o.valid && |(inst_state_o.r & ~m6_rset & ~m6_rs_bit))
  `TN_ASSERT_NEVER(EvictMarksOutsideReadSet, evict_o.valid && |(evict_o.marks & ~evict_o.state.r))
  `TN_COVER(InstallReadSetFromMarks, ev_mark_install_o)
  `TN_COVER(InstallOldMarks, ev_old_mark_o)
  `TN_COVER(InstallMarksAndSignature, inst_wr_o.valid && |(m6_mark_rset & m6_rset))
  `TN_COVER(MarkedEvictCutByPulse, (m5_evict ? |m5_q.vmarks : m3_evict && |m3_q.vmarks)
            && evict_o.marks == '0)
  `TN_COVER(TagLost, lost_o)

endmodule
