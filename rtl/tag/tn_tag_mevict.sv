// M1 and M2 of the M pipe: tag compare, victim choice, probes and the eviction point.
module tn_tag_mevict
  import tn_pkg::*;
  import tn_tag_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // STAGES
    /* verilator lint_off UNUSEDSIGNAL */  // M3 and M4 are read for their bank use and eviction
    input  mop_t m1_i,
    input  mop_t m2_i,
    input  mop_t m3_i,
    input  mop_t m4_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output mop_t m1_hold_o,   // M1 while it stalls
    output mop_t m2_o,
    output mop_t m3_o,
    output logic m1_stall_o,
    output logic m1_retry_o,
    output logic m2_retry_o,
    output logic m1_fill_o,

    // REQUESTERS AND SIGNATURE
    input  logic         [FbDepth-1:0] slot_prefetch_i,
    input  logic         [FbDepth-1:0] slot_nonspec_i,  // a nonspec load waits on the slot
    output probe_rsp_t                 probe_rsp_o,
    input  thread_mask_t               sig_m_hit_i,
    output thread_mask_t               cap_req_o,
    output logic                       cap_sibling_o,   // the W victim is the other thread's

    // TAG COPIES, LINE STATE AND PSEUDO-LRU
    input  logic        [NumTagCopies-1:0][TagRowW-1:0] tag_row_i,
    input  line_state_t [     NumWays-1:0]              st_rd_i,         // row of the M1 set
    output line_ref_t                                   st_ln_ref_next_o, // the line of M2, in M1
    output line_ref_t                                   st_ln_ref_o,
    /* verilator lint_off UNUSEDSIGNAL */  // M1 reads only MESI and R
    input  line_state_t                                 st_ln_next_i,    // M2's line, in M1
    /* verilator lint_on UNUSEDSIGNAL */
    input  line_state_t                                 st_ln_i,         // with the pulse view
    output set_t                                        plru_rd_set_o,
    input  logic        [       PlruW-1:0]              plru_bits_i,
    output line_ref_t                                   inval_wr_o,
    output loss_t                                       m_loss_o,
    output loss_t                                       m_loss_next_o,   // m_loss_o of the next cycle
    output line_ref_t                                   rep_push_o,

    // WRITEBACK BUFFER
    output line_query_t wb_m_query_o,     // the victim line that M2 will check
    input  logic        wb_m_hit_i,       // its entry in the next cycle
    input  logic        fb_m_hit_i,       // its fill acknowledgement is owed in the next cycle
    input  logic        wb_free_next_i,
    input  logic        ntc_free_next_i,
    input  logic        token_busy_i,
    input  logic        token_busy_next_i,
    output logic        token_take_o,
    output line_query_t evict_next_o,     // the line of evict_o in the next cycle

    // S PIPE BANKS
    input logic [6:1] s_valid_i,
    input set_t [6:1] s_set_i,

    // TRANSACTIONS AND STATUS
    /* verilator lint_off UNUSEDSIGNAL */  // only the active bits and the pulses are used
    input  txn_state_t   [NumThreads-1:0] txn_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  thread_mask_t                  rs_track_i,   // registered, before the pulses
    input  thread_mask_t                  rs_track_next_i,
    input  thread_mask_t                  pulse_next_i,  // the pulses of the next cycle
    output logic                          lost_o,
    output logic                          dirty_lost_o,
    output thread_mask_t                  txn_lost_o,   // threads whose R or W the lost line had
    output line_addr_t                    lost_line_o
);

  `include "tn_assert.svh"

  // ===========================================================================
  // M1: TAG COMPARE, VICTIM CHOICE, PROBES
  // ===========================================================================
  logic [NumWays-1:0] m1_valid_ways;
  /* verilator lint_off UNUSEDSIGNAL */  // per-way compare results, only the summary is used
  logic [NumWays-1:0] m1_match;
  logic [NumWays-1:0] m1_perr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic               m1_hit;
  way_t               m1_hit_way;
  logic               m1_perr_any;
  way_t               m1_perr_way;
  thread_mask_t       m1_sig_hit;
  logic               m1_room;
  logic               m1_all_w;
  logic               m1_own_w;
  way_t               m1_victim;
  logic               m1_prefetch;
  logic               m1_demand;
  logic               m1_sib_ok;
  logic               m1_w_victim;
  logic               m1_declined;
  thread_t            m1_victim_owner;
  thread_mask_t       m1_active;
  logic               m1_bank_busy;

  assign plru_rd_set_o = op_set(m1_i);

  always_comb begin
    for (int unsigned w = 0; w < NumWays; w++) begin
      m1_valid_ways[w] = st_rd_i[w].mesi != MESI_I;
    end
  end

  tn_tag_cmp u_cmp (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .check_i   (m1_i.valid && m1_i.kind != MOP_REPAIR),
      .row_i     (tag_row_i[NumTagCopies-1]),
      .tag_i     (line_tag(m1_i.line)),
      .valid_i   (m1_valid_ways),
      .match_o   (m1_match),
      .perr_o    (m1_perr),
      .hit_o     (m1_hit),
      .hit_way_o (m1_hit_way),
      .perr_any_o(m1_perr_any),
      .perr_way_o(m1_perr_way)
  );

  tn_tag_victim u_victim (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .check_i (m1_i.valid && m1_i.kind == MOP_INST && m1_i.ikind == INST_FILL),
      .state_i (st_rd_i),
      .plru_i  (plru_bits_i),
      .thread_i(m1_i.thread),
      .victim_o(m1_victim),
      .room_o  (m1_room),
      .all_w_o (m1_all_w),
      .own_w_o (m1_own_w)
  );

  assign m1_sig_hit  = m1_i.first ? sig_m_hit_i : m1_i.sig_hit;

  always_comb begin
    for (int unsigned t = 0; t < NumThreads; t++) begin
      m1_active[t] = txn_i[t].active;
    end
  end
  assign m1_fill_o   = m1_i.valid && m1_i.kind == MOP_INST && m1_i.ikind == INST_FILL;

  // The install request carries the kind it had when it left the slot. A demand load that
  // joined the slot since then has cleared the slot's flag, and M1 must see that.
  assign m1_prefetch = m1_i.prefetch && slot_prefetch_i[m1_i.slot];

  // Row reads and writes of an install must miss the S pipe's on the same bank
  always_comb begin
    // An install two behind a dirty eviction would find the token still held at M2
    m1_bank_busy = (m2_i.valid && m2_i.install && m2_i.ikind == INST_FILL)
                 || (m3_i.valid && m3_i.dirty) || (m4_i.valid && m4_i.dirty);
    for (int unsigned k = 1; k <= 3; k++) begin
      if (s_valid_i[k] && set_bank(s_set_i[k]) == set_bank(op_set(m1_i))) begin
        m1_bank_busy = 1'b1;
      end
    end
  end

  // VICTIMS IN THE WRITE SETS
  // The fill's own thread's W ways go first. The other thread's W way is taken only when the
  // fill carries a store's ownership or a nonspec load, because a wrong-path load of one thread
  // must not abort the other. Any other fill that comes to it is declined. The slot's nonspec
  // flag is read now, as its prefetch flag is, so only a nonspec load that still waits counts,
  // one that joined since the install request included.
  assign m1_demand       = m1_fill_o && !m1_prefetch;
  assign m1_sib_ok       = m1_i.sib_evict || slot_nonspec_i[m1_i.slot];
  assign m1_w_victim     = m1_demand && m1_all_w && (m1_own_w || m1_sib_ok);
  assign m1_declined     = m1_demand && m1_all_w && !m1_own_w && !m1_sib_ok;
  assign m1_victim_owner = m1_own_w ? m1_i.thread : ~m1_i.thread;
  assign cap_req_o       = m1_w_victim ? thread_mask_t'(1) << m1_victim_owner : '0;
  assign cap_sibling_o   = m1_w_victim && !m1_own_w;

  assign m1_stall_o = m1_fill_o && (|cap_req_o || m1_bank_busy);

  // A parity error anywhere in the set sends the op back to wait for its repair
  assign m1_retry_o = m1_i.valid && !m1_stall_o && m1_i.kind != MOP_REPAIR && m1_perr_any;

  assign rep_push_o.valid = m1_i.valid && m1_i.kind != MOP_REPAIR && m1_perr_any;
  assign rep_push_o.set = op_set(m1_i);
  assign rep_push_o.way = m1_perr_way;

  always_comb begin
    probe_rsp_o         = '0;
    probe_rsp_o.valid   = m1_i.valid && m1_i.kind inside {MOP_OWN, MOP_PF} && !m1_perr_any;
    probe_rsp_o.kind    = (m1_i.kind == MOP_PF) ? PROBE_PF : PROBE_OWN;
    probe_rsp_o.line    = m1_i.line;
    probe_rsp_o.smb     = m1_i.smb;
    probe_rsp_o.txn     = m1_i.txn;
    probe_rsp_o.present = m1_hit;
    probe_rsp_o.mesi    = m1_hit ? st_rd_i[m1_hit_way].mesi : MESI_I;
    probe_rsp_o.thread  = m1_i.thread;
  end

  // REPAIR SOURCE
  logic [NumTagCopies-1:0] rep_good;
  logic [TagEntryW-1:0]    rep_entry;

  always_comb begin
    rep_entry = '0;
    for (int unsigned c = 0; c < NumTagCopies; c++) begin
      rep_good[c] = !(^tag_row_i[c][m1_i.way*TagEntryW+:TagEntryW]);
      if (rep_good[c]) begin
        rep_entry = tag_row_i[c][m1_i.way*TagEntryW+:TagEntryW];
      end
    end
  end

  // WRITEBACK BUFFER SEARCH
  // M1 asks for the victim that M2 will hold, and M2 reads the answer and the free entries
  // from registers, so that its go waits on no input of the unit. An op that stalls or is
  // sent back asks again, or never reaches M2. An invalid way may hold an unwritten tag, so
  // it asks nothing.
  assign wb_m_query_o.valid = m1_fill_o && m1_valid_ways[m1_victim];
  assign wb_m_query_o.line  = {tag_row_i[NumTagCopies-1][m1_victim*TagEntryW+:TagW], op_set(m1_i)};

  // M2 LINE
  // M2's line is registered in M1, with the writes of M1 applied
  assign st_ln_ref_next_o.valid = m1_i.valid;
  assign st_ln_ref_next_o.set   = op_set(m1_i);
  assign st_ln_ref_next_o.way   = m2_o.way;

  // M1 RESULT
  always_comb begin
    m1_hold_o = m1_i;
    m1_hold_o.first = 1'b0;
    m1_hold_o.sig_hit = m1_sig_hit;

    m2_o = m1_i;
    m2_o.sig_hit = m1_sig_hit & m1_active;
    m2_o.install = 1'b0;
    m2_o.upgrade = 1'b0;
    m2_o.keep_sharer = 1'b0;
    m2_o.declined = 1'b0;
    m2_o.evict = 1'b0;
    m2_o.dirty = 1'b0;
    m2_o.token = 1'b0;
    m2_o.fix = 1'b0;
    m2_o.lost = 1'b0;
    m2_o.prefetch = m1_prefetch;
    m2_o.valid = m1_i.valid && !m1_stall_o && !m1_retry_o && m1_i.kind inside {MOP_INST, MOP_REPAIR};

    if (m1_i.kind == MOP_INST) begin
      unique case (m1_i.ikind)
        INST_FILL: begin
          if (m1_prefetch && !m1_room) begin
            // A prefetch never displaces a transactional line
            m2_o.keep_sharer = |m1_sig_hit;
          end else if (m1_declined) begin
            m2_o.keep_sharer = |m1_sig_hit;
            m2_o.declined    = 1'b1;
          end else begin
            m2_o.install = 1'b1;
            m2_o.way     = m1_victim;
            m2_o.evict   = m1_valid_ways[m1_victim];
            m2_o.vstate  = st_rd_i[m1_victim];
            m2_o.vtag    = tag_row_i[NumTagCopies-1][m1_victim*TagEntryW+:TagW];
          end
        end
        INST_UPGRADE: begin
          if (m1_hit && st_rd_i[m1_hit_way].mesi == MESI_S) begin
            m2_o.upgrade = 1'b1;
            m2_o.way     = m1_hit_way;
          end else begin
            m2_o.keep_sharer = 1'b1;
          end
        end
      endcase
    end

    if (m1_i.kind == MOP_REPAIR) begin
      m2_o.fix    = m1_valid_ways[m1_i.way] && |rep_good;
      m2_o.lost   = m1_valid_ways[m1_i.way] && !(|rep_good);
      m2_o.entry  = rep_entry;
      m2_o.vstate = st_rd_i[m1_i.way];
      m2_o.vtag   = tag_row_i[NumTagCopies-1][m1_i.way*TagEntryW+:TagW];
    end
  end

  // M2'S GO, ONE CYCLE AHEAD
  // M1 decides M2's go from the next values of everything that M2's check reads, so that
  // m_loss_o, the state write and the token leave M2 from flops. Every term of m2_ok has its next
  // value here, and GoDecidedAhead checks that the two agree. The pulses of M2 come last: a clean
  // victim without a free notice entry goes only while a thread that does not track keeps its R
  // bit, so that part waits for M2's own copy of the pulses. The victim of an eviction is never
  // in a write set, so no pulse changes its MESI state.
  logic         next_dirty;
  logic         next_evict;
  logic         next_sure;
  logic         m2_sure_q;      // goes whatever the pulses of M2
  logic         m2_loss_q;      // the same, or a lost tag
  thread_mask_t m2_cond_q;      // goes unless each of these threads has a pulse
  thread_mask_t m2_pulse_q;     // copy of the pulses for M2 alone
  logic         m2_cond_go;
  set_t         m2_loss_set_q;
  way_t         m2_loss_way_q;

  assign next_dirty = st_ln_next_i.mesi == MESI_M;
  assign next_evict = m2_o.valid && m2_o.install && m2_o.evict
                    && !wb_m_hit_i && !fb_m_hit_i && !token_busy_next_i;
  assign next_sure  = next_evict && (next_dirty ? wb_free_next_i : ntc_free_next_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m2_sure_q  <= 1'b0;
      m2_loss_q  <= 1'b0;
      m2_cond_q  <= '0;
      m2_pulse_q <= '0;
    end else begin
      m2_sure_q  <= next_sure;
      m2_loss_q  <= next_sure || (m2_o.valid && m2_o.lost);
      m2_cond_q  <= (next_evict && !next_dirty && !ntc_free_next_i)
                  ? st_ln_next_i.r & ~rs_track_next_i : '0;
      m2_pulse_q <= pulse_next_i;
    end
  end

  assign m2_cond_go = (m2_cond_q & ~m2_pulse_q) != '0;

  // m_loss_o takes its line from flops of its own, loaded with each op that enters M2, because
  // the stage register's set and way fan out widely. They hold the last line while M2 is empty.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m2_loss_set_q <= '0;
      m2_loss_way_q <= '0;
    end else if (m2_o.valid) begin
      m2_loss_set_q <= op_set(m2_o);
      m2_loss_way_q <= m2_o.way;
    end
  end

  // The loads compare the line of the next cycle's loss with their entries a cycle ahead. Its
  // valid is any eviction or lost tag that enters M2, a superset of the loss that waits on no
  // answer from the writeback or fill buffer.
  assign m_loss_next_o = '{
          valid: m2_o.valid && ((m2_o.install && m2_o.evict) || m2_o.lost),
          set: op_set(m2_o),
          way: m2_o.way,
          threads: '1
      };

  // ===========================================================================
  // M2: EVICTION POINT
  // ===========================================================================
  logic         m2_evict;
  logic         m2_alloc;
  logic         m2_dirty;
  /* verilator lint_off UNUSEDSIGNAL */  // M2's own check, read by the assertion only
  logic         m2_ok;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         m2_go;
  thread_mask_t m2_untracked;
  thread_mask_t m2_marks;

  assign m2_evict = m2_i.valid && m2_i.install && m2_i.evict;

  assign st_ln_ref_o.valid = m2_i.valid;
  assign st_ln_ref_o.set = op_set(m2_i);
  assign st_ln_ref_o.way = m2_i.way;

  // VICTIM MARKS
  // A victim whose R bits all belong to tracking threads is marked with them. A clean victim
  // with an R bit of a thread that does not track needs no entry, its line goes to the
  // signature. A victim that is not R passes the same test, so the entry check is one AND
  // away from the released one. The line's view already has the pulses of this cycle applied,
  // so a pulsed thread has no R bit left to test, and the tracking flags are read without the
  // pulses to keep the decision off the pulse flops' fanout.
  assign m2_untracked = st_ln_i.r & ~rs_track_i;
  assign m2_marks     = (m2_untracked == '0) ? st_ln_i.r : '0;

  assign m2_dirty = st_ln_i.mesi == MESI_M;
  assign m2_alloc = m2_dirty || m2_untracked == '0;

  logic m2_wb_hit_q;
  logic m2_fb_hit_q;  // the victim's woken loads may still read it
  logic wb_free_q;
  logic ntc_free_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m2_wb_hit_q <= 1'b0;
      m2_fb_hit_q <= 1'b0;
      wb_free_q   <= 1'b1;
      ntc_free_q  <= 1'b1;
    end else begin
      m2_wb_hit_q <= wb_m_hit_i;
      m2_fb_hit_q <= fb_m_hit_i;
      wb_free_q   <= wb_free_next_i;
      ntc_free_q  <= ntc_free_next_i;
    end
  end

  // Every eviction holds the token to its evict_o, because tn_wb takes evict_o
  // and clean_o in different cycles even when the victim needs no entry.
  assign m2_ok = !m2_wb_hit_q && !m2_fb_hit_q && !token_busy_i
                 && (!m2_alloc || (m2_dirty ? wb_free_q : ntc_free_q));

  // An install that cannot get its entry releases the set and starts again, unchanged
  assign m2_go = m2_sure_q || m2_cond_go;
  assign m2_retry_o = m2_evict && !m2_go;

  assign token_take_o = m2_go;

  assign inval_wr_o.valid = m2_go || (m2_i.valid && m2_i.lost);
  assign inval_wr_o.set = op_set(m2_i);
  assign inval_wr_o.way = m2_i.way;
  assign m_loss_o = '{
          valid: m2_loss_q || m2_cond_go,
          set: m2_loss_set_q,
          way: m2_loss_way_q,
          threads: '1
      };

  assign lost_o = m2_i.valid && m2_i.lost;
  assign dirty_lost_o = lost_o && st_ln_i.mesi == MESI_M && !st_ln_i.w;
  assign txn_lost_o = lost_o ? st_ln_i.r | (st_ln_i.w ? thread_mask_t'(1) << st_ln_i.owner : '0)
                             : '0;
  assign lost_line_o = {m2_i.vtag, op_set(m2_i)};

  // A clean victim leaves in M3 and a dirty one in M5, and the token keeps them apart
  always_comb begin
    evict_next_o = '0;
    if (m4_i.valid && m4_i.install && m4_i.evict && m4_i.dirty) begin
      evict_next_o.valid = 1'b1;
      evict_next_o.line  = {m4_i.vtag, op_set(m4_i)};
    end else if (m2_go && !m2_dirty) begin
      evict_next_o.valid = 1'b1;
      evict_next_o.line  = {m2_i.vtag, op_set(m2_i)};
    end
  end

  always_comb begin
    m3_o        = m2_i;
    m3_o.valid  = m2_i.valid && !m2_retry_o;
    m3_o.vstate = st_ln_i;
    m3_o.dirty  = m2_evict && m2_dirty;
    m3_o.token  = m2_go;
    m3_o.vmarks = m2_evict ? m2_marks : '0;
  end

  // ASSERTIONS
`ifndef TN_ASSERT_OFF
  thread_mask_t m2_pulse;
  thread_mask_t m2_track;  // tracking threads with the pulses applied

  always_comb begin
    for (int unsigned t = 0; t < NumThreads; t++) begin
      m2_pulse[t] = txn_i[t].commit_q || txn_i[t].abort_q;
      m2_track[t] = rs_track_i[t] && !m2_pulse[t];
    end
  end
`endif

  `TN_ASSERT_NEVER(FillLinePresent, m1_fill_o && !m1_perr_any && m1_hit)
  `TN_ASSERT_NEVER(WriteSetVictim, m2_go && st_ln_i.w)
  `TN_ASSERT_NEVER(WriteSetLeavesM1, m2_o.valid && m2_o.install && m2_o.evict && m2_o.vstate.w)
  `TN_ASSERT_ONEHOT0(OneCapOwner, cap_req_o)
  for (genvar t = 0; t < NumThreads; t++) begin : g_cap_assert
    `TN_ASSERT(CapOnlyInTxn, cap_req_o[t] |-> txn_i[t].active)
  end
  `TN_COVER(SiblingWriteSetVictim, m1_w_victim && !m1_own_w)
  `TN_COVER(SiblingFillDeclined, m2_o.valid && m2_o.declined)
  `TN_ASSERT_NEVER(UntrackedOfView, m2_untracked != (st_ln_i.r & ~m2_track))
  `TN_ASSERT_NEVER(MarkWithoutTrack, m3_o.valid && |(m3_o.vmarks & ~m2_track))
  `TN_ASSERT_NEVER(MarkWithoutRead, m3_o.valid && |(m3_o.vmarks & ~st_ln_i.r))
  `TN_ASSERT(M2LineFromM1, m2_i.valid |-> $past(st_ln_ref_next_o.valid)
                                         && $past(st_ln_ref_next_o.set) == op_set(m2_i)
                                         && $past(st_ln_ref_next_o.way) == m2_i.way)
  `TN_ASSERT_NEVER(GoDecidedAhead, m2_go != (m2_evict && m2_ok))
  `TN_ASSERT_NEVER(LossIsStateWrite, m_loss_o.valid != inval_wr_o.valid)
  `TN_ASSERT_NEVER(LossLine, m_loss_o.valid
                   && (m_loss_o.set != inval_wr_o.set || m_loss_o.way != inval_wr_o.way))
  `TN_ASSERT(LossAnnounced, m_loss_o.valid |-> $past(m_loss_next_o) == m_loss_o)
  `TN_ASSERT_NEVER(EvictFromWriteSet, m2_o.valid && m2_o.install && m2_o.evict && st_ln_next_i.w)
  `TN_ASSERT_NEVER(PulseCopy, m2_pulse_q != m2_pulse)
  `TN_ASSERT(M2AskedInM1, m2_evict |-> $past(wb_m_query_o.valid)
                                     && $past(wb_m_query_o.line) == {m2_i.vtag, op_set(m2_i)})
  `TN_ASSERT_NEVER(TwoEvictionsNext, m2_go && !m2_dirty && m4_i.valid && m4_i.install
                   && m4_i.evict && m4_i.dirty)
  `TN_COVER(MarkedVictim, m2_go && m2_marks != '0)
  `TN_COVER(MarkedDirtyVictim, m2_go && m2_dirty && m2_marks != '0)
  `TN_COVER(MarkedVictimNoNotice, m2_retry_o && !m2_dirty && m2_marks != '0 && !ntc_free_q)
  `TN_COVER(OwedVictimRetried, m2_retry_o && m2_fb_hit_q)

endmodule
