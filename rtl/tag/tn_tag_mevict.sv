// M1 and M2 of the M pipe: tag compare, victim choice, probes and the eviction point.
module tn_tag_mevict
  import tn_pkg::*;
  import tn_tag_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // STAGES
    /* verilator lint_off UNUSEDSIGNAL */  // M3 and M4 are read for their bank use only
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
    input  logic       [FbDepth-1:0] slot_prefetch_i,
    output probe_rsp_t               probe_rsp_o,
    input  logic                     sig_m_hit_i,
    output logic                     cap_req_o,

    // TAG COPIES, LINE STATE AND PSEUDO-LRU
    input  logic        [NumTagCopies-1:0][TagRowW-1:0] tag_row_i,
    output set_t                                        st_rd_set_o,
    input  line_state_t [     NumWays-1:0]              st_rd_i,
    output line_ref_t                                   st_ln_ref_o,
    input  line_state_t                                 st_ln_i,
    output set_t                                        plru_rd_set_o,
    input  logic        [       PlruW-1:0]              plru_bits_i,
    output line_ref_t                                   inval_wr_o,
    output line_ref_t                                   m_loss_o,
    output line_ref_t                                   rep_push_o,

    // WRITEBACK BUFFER
    output line_query_t wb_m_query_o,
    input  logic        wb_m_hit_i,
    input  logic        wb_free_i,
    input  logic        ntc_free_i,
    input  logic        token_busy_i,
    output logic        token_take_o,

    // S PIPE BANKS
    input logic [6:1] s_valid_i,
    input set_t [6:1] s_set_i,

    // TRANSACTIONS AND STATUS
    /* verilator lint_off UNUSEDSIGNAL */  // only the active bit is used
    input  txn_state_t txn_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic       lost_o,
    output logic       dirty_lost_o,
    output logic       txn_lost_o,
    output line_addr_t lost_line_o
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
  logic               m1_sig_hit;
  logic               m1_room;
  logic               m1_all_w;
  way_t               m1_victim;
  logic               m1_prefetch;
  logic               m1_bank_busy;

  assign st_rd_set_o   = op_set(m1_i);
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
      .victim_o(m1_victim),
      .room_o  (m1_room),
      .all_w_o (m1_all_w)
  );

  assign m1_sig_hit  = m1_i.first ? sig_m_hit_i : m1_i.sig_hit;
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

  assign cap_req_o = m1_fill_o && !m1_prefetch && m1_all_w;
  assign m1_stall_o = m1_fill_o && (cap_req_o || m1_bank_busy);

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

  // M1 RESULT
  always_comb begin
    m1_hold_o = m1_i;
    m1_hold_o.first = 1'b0;
    m1_hold_o.sig_hit = m1_sig_hit;

    m2_o = m1_i;
    m2_o.sig_hit = m1_sig_hit && txn_i.active;
    m2_o.install = 1'b0;
    m2_o.upgrade = 1'b0;
    m2_o.keep_sharer = 1'b0;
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
            m2_o.keep_sharer = m1_sig_hit;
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

  // ===========================================================================
  // M2: EVICTION POINT
  // ===========================================================================
  logic m2_evict;
  logic m2_alloc;
  logic m2_dirty;
  logic m2_ok;
  logic m2_go;

  assign m2_evict = m2_i.valid && m2_i.install && m2_i.evict;

  assign st_ln_ref_o.valid = m2_i.valid;
  assign st_ln_ref_o.set = op_set(m2_i);
  assign st_ln_ref_o.way = m2_i.way;

  // A clean R victim needs no entry, its line goes to the signature
  assign m2_dirty = st_ln_i.mesi == MESI_M;
  assign m2_alloc = m2_dirty || !(|st_ln_i.r);

  assign wb_m_query_o.valid = m2_evict;
  assign wb_m_query_o.line = {m2_i.vtag, op_set(m2_i)};

  // Every eviction holds the token to its evict_o, because tn_wb takes evict_o
  // and clean_o in different cycles even when the victim needs no entry.
  assign m2_ok = !wb_m_hit_i && !token_busy_i && (!m2_alloc || (m2_dirty ? wb_free_i : ntc_free_i));

  // An install that cannot get its entry releases the set and starts again, unchanged
  assign m2_retry_o = m2_evict && !m2_ok;
  assign m2_go = m2_evict && m2_ok;

  assign token_take_o = m2_go;

  assign inval_wr_o.valid = m2_go || (m2_i.valid && m2_i.lost);
  assign inval_wr_o.set = op_set(m2_i);
  assign inval_wr_o.way = m2_i.way;
  assign m_loss_o = inval_wr_o;

  assign lost_o = m2_i.valid && m2_i.lost;
  assign dirty_lost_o = lost_o && st_ln_i.mesi == MESI_M && !st_ln_i.w;
  assign txn_lost_o = lost_o && (|st_ln_i.r || st_ln_i.w);
  assign lost_line_o = {m2_i.vtag, op_set(m2_i)};

  always_comb begin
    m3_o        = m2_i;
    m3_o.valid  = m2_i.valid && !m2_retry_o;
    m3_o.vstate = st_ln_i;
    m3_o.dirty  = m2_evict && m2_dirty;
    m3_o.token  = m2_go;
  end

  // ASSERTIONS
  `TN_ASSERT_NEVER(FillLinePresent, m1_fill_o && !m1_perr_any && m1_hit)
  `TN_ASSERT_NEVER(WriteSetVictim, m2_go && st_ln_i.w)
  `TN_ASSERT(CapOnlyInTxn, cap_req_o |-> txn_i.active)

endmodule
