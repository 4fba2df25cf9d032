// S pipe: snoops, scrubs and store drains on tag copy 2.
module tn_tag_spipe
  import tn_pkg::*;
  import tn_tag_pkg::*;
#(
    parameter int unsigned NumMStages = 7  // M0 to M6
) (
    input logic clk_i,
    input logic rst_ni,

    // REQUESTERS
    input  s_snp_req_t    snp_req_i,
    output logic          snp_ready_o,
    output s_snp_done_t   snp_done_o,
    input  s_drain_req_t  drain_req_i,
    output logic          drain_ready_o,
    output s_drain_done_t drain_done_o,
    output drain_halt_t   drain_halt_o,
    output abort_req_t    [NumThreads-1:0] drain_abort_o,
    input  logic          m0_mark_i,
    input  logic          m0_hold_i,
    input  set_t          m0_mark_set_i,
    input  scrub_req_t    scrub_req_i,
    output logic          scrub_ready_o,

    // TAG COPY 2
    output logic               tag_rd_en_o,
    output set_t               tag_rd_set_o,
    input  logic [TagRowW-1:0] tag_row_i,

    // LINE STATE
    output set_t                        st_rd_set_o,  // S0
    input  line_state_t [  NumWays-1:0] st_rd_i,      // S1 stored rows, without the pulse view
    output line_ref_t                   st_ln_ref_o,
    input  line_state_t                 st_ln_i,
    output line_ref_t                   snp_wr_o,
    output mesi_e                       snp_mesi_o,
    output line_ref_t                   drain_wr_o,
    output logic                        drain_w_o,
    output thread_t                     drain_owner_o,
    output logic                        drain_poison_o,
    output line_ref_t                   poison_o,
    input  line_thr_t   [NumRetire-1:0] ret_rset_i,
    output loss_t                       s_loss_o,
    output line_thr_t                   d_loss_o,  // a drain writes: the other thread's loss
    output logic                        d_loss_txn_o,  // and the drain is transactional

    // CONFLICT CHECK
    output sig_req_t     sig_s_req_o,
    output s_snp_check_t snp_check_o,
    input  logic         evict_valid_i,  // M pipe eviction, for the marks of replayed snoops
    input  line_addr_t   evict_line_i,
    input  thread_mask_t evict_marks_i,

    // WRITEBACK BUFFER
    output clean_t                clean_o,
    output line_query_t           wb_s_query_o,     // S0, for the drain entering S1
    input  logic                  wb_s_hit_i,       // for the entries of the next cycle
    input  logic        [WbIdW:0] wb_free_count_i,  // from a register of tn_wb
    input  logic                  token_busy_i,     // held by the M pipe
    output logic                  token_take_o,     // a clean-before-write reserves an entry
    output logic                  reserved_o,       // a drain in S2 to S6 holds a reservation
    output logic                  reserved_next_o,  // reserved_o of the next cycle

    // DATA ARRAY
    output prd_req_t prd_req_o,
    input  prd_rsp_t prd_rsp_i,
    output dwr_req_t dwr_req_o,

    // INTERLOCKS
    input  logic [NumMStages-1:0] m_valid_i,
    input  set_t [NumMStages-1:0] m_set_i,
    input  logic [NumMStages-1:0] m_data_i,
    input  logic                  rep_go_i,
    output logic                  s0_valid_o,
    output set_t                  s0_set_o,
    output logic [1:0][3:0]       s0_pick_o,       // each S0 pick, by candidate
    output set_t [3:0]            s0_cand_set_o,   // replay, snoop, scrub, drain
    output logic [           6:1] s_valid_o,
    output set_t [           6:1] s_set_o,

    // TAG REPAIR
    output line_ref_t rep_push_o,
    output set_t      rpl_set_o,
    input  logic      rpl_pend_i,

    // TRANSACTIONS AND STATUS
    /* verilator lint_off UNUSEDSIGNAL */  // only some fields are used
    input  txn_state_t [NumThreads-1:0] txn_i,
    input  cfg_t       cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic       ev_snp_shared_o,
    output logic       ev_snp_inv_peer_o,
    output logic       ev_snp_inv_evict_o,
    output logic       ue_o,
    output line_addr_t ue_line_o,
    output rw_track_t  rw_track_o
);

  `include "tn_assert.svh"

  localparam int unsigned NumRpl = 2;

  typedef enum logic [1:0] {
    SOP_SNOOP = 2'd0,
    SOP_SCRUB = 2'd1,
    SOP_DRAIN = 2'd2
  } sop_e;

  typedef struct packed {
    logic                 valid;
    sop_e                 kind;
    line_addr_t           line;
    way_t                 way;      // scrub way, then the hit way
    logic                 half;
    logic [SnpQDepth-1:0] slot;
    snp_op_e              snp_op;
    logic                 evict;
    thread_mask_t         marks;        // marks of the snoop
    thread_mask_t         entry_marks;  // marks of the line's notice and WriteBack entries
    logic [SmbIdW-1:0]    smb;
    logic                 txn;
    logic                 susp;     // suspended store
    thread_t              thread;   // thread of a drain
    logic                 behind;   // drain with a live transactional entry behind it
    logic                 epoch;
    logic [BeatBytes-1:0] mask;
    logic [BeatW-1:0]     data;
    logic                 hit;
    logic                 act;      // the op goes on to read or write the line
    logic                 clean;
    logic                 token;    // holds a writeback entry reservation
    logic                 drop;
    logic                 rd0;      // row read in S2, own half (row 0 for a snoop)
    logic                 rd1;      // row read in S3, the other half
    drain_result_e        result;
    logic                 present;
    line_state_t          state;
    logic                 keep;     // line still present after the op
  } sop_t;

  typedef struct packed {
    logic [BeatW-1:0]    data;
    logic [RowWords-1:0] ce;
    logic [RowWords-1:0] ue;
  } row_t;

  function automatic logic partial_mask(logic [BeatBytes-1:0] mask);
    logic part;
    part = 1'b0;
    for (int unsigned i = 0; i < RowWords; i++) begin
      if (|mask[i*8+:8] && !(&mask[i*8+:8])) begin
        part = 1'b1;
      end
    end
    return part;
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */  // the helpers look at a few fields of the op
  function automatic logic may_rd0(sop_t op);
    return op.kind != SOP_DRAIN || op.txn || partial_mask(op.mask);
  endfunction

  // Last stage in which the op still writes state or data
  function automatic int unsigned last_write(sop_t op);
    return (op.kind == SOP_SNOOP) ? 2 : 5;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  sop_t s1_q, s2_q, s3_q, s4_q, s5_q, s6_q;
  sop_t s1_d, s2_d, s3_d, s4_d, s5_d, s6_d;
  sop_t [6:1] stage;

  assign stage = {s6_q, s5_q, s4_q, s3_q, s2_q, s1_q};

  // TRANSACTION VIEW PER THREAD
  thread_mask_t txn_active;
  thread_mask_t txn_susp;
  thread_mask_t txn_commit;
  thread_mask_t txn_abort;

  always_comb begin
    for (int unsigned t = 0; t < NumThreads; t++) begin
      txn_active[t] = txn_i[t].active;
      txn_susp[t]   = txn_i[t].suspended;
      txn_commit[t] = txn_i[t].commit_q;
      txn_abort[t]  = txn_i[t].abort_q;
    end
  end

  // ===========================================================================
  // S0: ARBITRATION AND INTERLOCKS
  // ===========================================================================
  s_snp_req_t [NumRpl-1:0] rpl_q;
  logic                    rpl_push;
  logic                    rpl_pop;
  sop_t                    cand_rpl;
  sop_t                    cand_snp;
  sop_t                    cand_scrub;
  sop_t                    cand_drain;
  logic                    ok_rpl;
  logic                    ok_snp;
  logic                    ok_scrub;
  logic                    ok_drain;
  logic                    s1_rd1;
  sop_t                    s0;

  function automatic sop_t snoop_op(s_snp_req_t req);
    sop_t op;
    op        = '0;
    op.valid  = req.valid;
    op.kind   = SOP_SNOOP;
    op.line   = req.line;
    op.slot   = req.slot;
    op.snp_op = req.op;
    op.evict  = req.evict;
    op.marks  = req.marks;
    op.entry_marks = req.entry_marks;
    return op;
  endfunction

  // Snoops of the set of an install that holds it wait
  logic rpl_held;
  logic snp_held;

  assign rpl_held = m0_hold_i && m0_mark_set_i == line_set(rpl_q[0].line);
  assign snp_held = m0_hold_i && m0_mark_set_i == line_set(snp_req_i.line);

  always_comb begin
    cand_rpl         = snoop_op(rpl_q[0]);
    cand_rpl.valid   = rpl_q[0].valid && !rpl_pend_i && !rpl_held;

    cand_snp         = snoop_op(snp_req_i);
    cand_snp.valid   = snp_req_i.valid && !rpl_q[0].valid && !snp_held;

    cand_scrub       = '0;
    cand_scrub.valid = scrub_req_i.valid && cfg_i.scrub_en;
    cand_scrub.kind  = SOP_SCRUB;
    cand_scrub.line  = scrub_req_i.line;
    cand_scrub.way   = scrub_req_i.way;
    cand_scrub.half  = scrub_req_i.half;

    cand_drain       = '0;
    cand_drain.valid = drain_req_i.valid;
    cand_drain.kind  = SOP_DRAIN;
    cand_drain.line  = drain_req_i.line;
    cand_drain.half  = drain_req_i.half;
    cand_drain.smb   = drain_req_i.smb;
    cand_drain.txn   = drain_req_i.txn;
    cand_drain.susp  = drain_req_i.susp;
    cand_drain.thread = drain_req_i.thread;
    cand_drain.behind = drain_req_i.txn_behind;
    cand_drain.epoch = drain_req_i.epoch;
    cand_drain.mask  = drain_req_i.mask;
    cand_drain.data  = drain_req_i.data;
  end

  function automatic logic s0_free(sop_t cand, sop_t [6:1] stages, logic ahead_rd1,
                                   logic [NumMStages-1:0] m_valid, set_t [NumMStages-1:0] m_set,
                                   logic [NumMStages-1:0] m_data, logic rep_go);
    set_t set;
    logic free;
    set  = line_set(cand.line);
    free = cand.valid && !rep_go;
    for (int unsigned k = 1; k < NumMStages; k++) begin
      if (m_valid[k] && m_set[k] == set) begin
        free = 1'b0;
      end
      if (k <= 5 && m_valid[k] && m_data[k] && set_bank(m_set[k]) == set_bank(set)) begin
        free = 1'b0;
      end
    end
    for (int unsigned k = 1; k <= 5; k++) begin
      if (stages[k].valid && line_set(stages[k].line) == set && k <= last_write(stages[k])) begin
        free = 1'b0;
      end
    end
    // An S3 read of the op ahead blocks an S2 read, one S pipe row read per cycle
    if (ahead_rd1 && may_rd0(cand)) begin
      free = 1'b0;
    end
    return free;
  endfunction

  // S0 PICK
  // The pick is made twice, without and with an S3 read of the op in S1, and the S1 decision
  // only selects between them. The M pipe waits on both picks, so that M0 never waits on the S1
  // tag compare.
  logic [1:0] ok_rpl_by;
  logic [1:0] ok_snp_by;
  logic [1:0] ok_scrub_by;
  logic [1:0] ok_drain_by;
  sop_t [1:0] s0_by;

  always_comb begin
    for (int unsigned rd = 0; rd < 2; rd++) begin
      ok_rpl_by[rd] = s0_free(cand_rpl, stage, rd == 1, m_valid_i, m_set_i, m_data_i, rep_go_i);
      ok_snp_by[rd] = s0_free(cand_snp, stage, rd == 1, m_valid_i, m_set_i, m_data_i, rep_go_i) &&
          !ok_rpl_by[rd];
      ok_scrub_by[rd] = s0_free(cand_scrub, stage, rd == 1, m_valid_i, m_set_i, m_data_i,
                                rep_go_i) && !ok_rpl_by[rd] && !ok_snp_by[rd] &&
          !(m0_mark_i && m0_mark_set_i == line_set(cand_scrub.line));
      ok_drain_by[rd] = s0_free(cand_drain, stage, rd == 1, m_valid_i, m_set_i, m_data_i,
                                rep_go_i) && !ok_rpl_by[rd] && !ok_snp_by[rd] &&
          !ok_scrub_by[rd] && !(m0_mark_i && m0_mark_set_i == line_set(cand_drain.line));

      s0_by[rd] = '0;
      if (ok_rpl_by[rd]) begin
        s0_by[rd] = cand_rpl;
      end else if (ok_snp_by[rd]) begin
        s0_by[rd] = cand_snp;
      end else if (ok_scrub_by[rd]) begin
        s0_by[rd] = cand_scrub;
      end else if (ok_drain_by[rd]) begin
        s0_by[rd] = cand_drain;
      end
    end

    ok_rpl   = ok_rpl_by[s1_rd1];
    ok_snp   = ok_snp_by[s1_rd1];
    ok_scrub = ok_scrub_by[s1_rd1];
    ok_drain = ok_drain_by[s1_rd1];
    s0       = s0_by[s1_rd1];
  end

  assign rpl_pop           = ok_rpl;
  assign snp_ready_o       = ok_snp;
  assign drain_ready_o     = ok_drain;
  // Scrubs are dropped while scrubbing is off
  assign scrub_ready_o     = ok_scrub || !cfg_i.scrub_en;

  assign tag_rd_en_o       = s0.valid;
  assign tag_rd_set_o      = line_set(s0.line);
  assign st_rd_set_o       = line_set(s0.line);

  assign sig_s_req_o.valid = s0.valid && s0.kind == SOP_SNOOP;
  assign sig_s_req_o.line  = s0.line;

  assign s0_valid_o        = s0.valid;
  assign s0_set_o          = line_set(s0.line);

  // The M pipe compares each candidate's own set and is given the picks, so that the pick mux
  // is not in series with M0. At most one candidate is picked in each S0 pick.
  for (genvar rd = 0; rd < 2; rd++) begin : g_s0_pick
    assign s0_pick_o[rd] = {ok_drain_by[rd], ok_scrub_by[rd], ok_snp_by[rd], ok_rpl_by[rd]};
  end

  assign s0_cand_set_o = {line_set(cand_drain.line), line_set(cand_scrub.line),
                          line_set(cand_snp.line), line_set(cand_rpl.line)};

  // The drain that S1 will check asks tn_wb now. The line is taken from the candidate rather
  // than from the pick mux, which it equals whenever the drain is picked.
  assign wb_s_query_o.valid = ok_drain;
  assign wb_s_query_o.line  = cand_drain.line;

  for (genvar k = 1; k <= 6; k++) begin : g_stage_out
    assign s_valid_o[k] = stage[k].valid;
    assign s_set_o[k]   = line_set(stage[k].line);
  end

  // ===========================================================================
  // S1: TAG COMPARE, CONFLICT CHECK, OWNERSHIP
  // ===========================================================================
  logic        [NumWays-1:0] s1_valid_ways;
  logic        [NumWays-1:0] s1_match;
  /* verilator lint_off UNUSEDSIGNAL */  // per-way parity, only the summary is used
  logic        [NumWays-1:0] s1_perr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                      s1_hit_stored;
  logic                      s1_hit;
  way_t                      s1_hit_way;
  logic                      s1_perr_any;
  way_t                      s1_perr_way;
  line_state_t               s1_state;
  logic                      s1_partial;
  thread_t                   s1_sibling;
  logic                      s1_own_w;
  logic                      s1_sib_w;
  logic                      s1_clean_stored;  // the stored row calls for a clean-before-write

  // The tag compare works on the stored rows, and the pulse view of tn_txn's commit and abort is
  // applied to the hit way alone. The pulses arrive late in the cycle, and a W line that the
  // abort invalidates is the only way whose presence they change, because no set holds a tag
  // twice. A parity error on such a way is still reported.
  always_comb begin
    for (int unsigned w = 0; w < NumWays; w++) begin
      s1_valid_ways[w] = st_rd_i[w].mesi != MESI_I;
    end
  end

  tn_tag_cmp u_cmp (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .check_i   (s1_q.valid),
      .row_i     (tag_row_i),
      .tag_i     (line_tag(s1_q.line)),
      .valid_i   (s1_valid_ways),
      .match_o   (s1_match),
      .perr_o    (s1_perr),
      .hit_o     (s1_hit_stored),
      .hit_way_o (s1_hit_way),
      .perr_any_o(s1_perr_any),
      .perr_way_o(s1_perr_way)
  );

  assign s1_hit = s1_hit_stored
                  && !(st_rd_i[s1_hit_way].w && txn_abort[st_rd_i[s1_hit_way].owner]);

  // A retire in this cycle is ordered before the snoop or the drain
  always_comb begin
    s1_state = s1_hit ? eff_view(st_rd_i[s1_hit_way], txn_commit, txn_abort) :
        '{mesi: MESI_I, default: '0};
    for (int unsigned k = 0; k < NumRetire; k++) begin
      if (ret_rset_i[k].valid && ret_rset_i[k].set == line_set(
              s1_q.line
          ) && ret_rset_i[k].way == s1_hit_way && s1_hit && txn_active[ret_rset_i[k].thread]) begin
        s1_state.r[ret_rset_i[k].thread] = 1'b1;
      end
    end
  end

  // The W owner is compared beside the W bit, so both W rules of the drain decision stay one
  // gate level from the released W check
  assign s1_sibling = ~s1_q.thread;
  assign s1_own_w   = s1_state.w && s1_state.owner == s1_q.thread;
  assign s1_sib_w   = s1_state.w && s1_state.owner != s1_q.thread;

  assign s1_partial          = partial_mask(s1_q.mask);

  assign snp_check_o.valid   = s1_q.valid && s1_q.kind == SOP_SNOOP && !s1_perr_any;
  assign snp_check_o.slot    = s1_q.slot;
  assign snp_check_o.op      = s1_q.snp_op;
  assign snp_check_o.evict   = s1_q.evict;
  assign snp_check_o.line    = s1_q.line;
  assign snp_check_o.present = s1_hit;
  assign snp_check_o.way     = s1_hit_way;
  assign snp_check_o.state   = s1_state;
  assign snp_check_o.marks   = s1_q.marks;
  assign snp_check_o.entry_marks = s1_q.entry_marks;

  // Notices of an invalidating snoop go out now, because a retire after this cycle would
  // otherwise set R on the line before its state write in S2 and lose the conflict.
  assign s_loss_o.valid      = snp_check_o.valid && s1_hit && s1_q.snp_op == SNP_INVALID;
  assign s_loss_o.set        = line_set(s1_q.line);
  assign s_loss_o.way        = s1_hit_way;
  assign s_loss_o.threads    = '1;

  assign ev_snp_shared_o     = snp_check_o.valid && s1_q.snp_op == SNP_SHARED;
  assign ev_snp_inv_peer_o   = snp_check_o.valid && s1_q.snp_op == SNP_INVALID && !s1_q.evict;
  assign ev_snp_inv_evict_o  = snp_check_o.valid && s1_q.snp_op == SNP_INVALID && s1_q.evict;

  // A transactional drain sets W in S5, so its line counts as W from here
  assign rw_track_o.valid    = s2_d.valid;
  assign rw_track_o.set      = line_set(s1_q.line);
  assign rw_track_o.way      = s2_d.way;
  assign rw_track_o.r        = s1_state.r;
  assign rw_track_o.w        = s1_state.w || (s1_q.kind == SOP_DRAIN && s1_q.txn);
  assign rw_track_o.owner    = (s1_q.kind == SOP_DRAIN && s1_q.txn) ? s1_q.thread
                                                                     : s1_state.owner;

  assign rep_push_o.valid    = s1_q.valid && s1_perr_any;
  assign rep_push_o.set      = line_set(s1_q.line);
  assign rep_push_o.way      = s1_perr_way;

  // A snoop that meets a parity error waits in the replay buffer for the repair
  assign rpl_push            = s1_q.valid && s1_q.kind == SOP_SNOOP && s1_perr_any;

  // DRAIN HALT
  drain_halt_t halt_q;
  drain_halt_t halt_d;
  logic        s1_drain;
  logic        s1_halted;
  logic        s1_cancel;
  logic        s1_fail;

  // A drain of the halted epoch leaves the halt alone even when an abort drops it, because
  // younger drains of that epoch may still follow it before the rewind
  assign s1_drain  = s1_q.valid && s1_q.kind == SOP_DRAIN;
  assign s1_halted = s1_drain && halt_q.valid && halt_q.epoch == s1_q.epoch;
  assign s1_cancel = s1_halted && !(s1_q.txn && !txn_active[s1_q.thread]);
  assign s1_fail   = s1_drain && s2_d.result inside {DRAIN_NOT_OWNED, DRAIN_RETRY};

  always_comb begin
    halt_d = halt_q;
    if (s1_drain && !s1_halted) begin
      halt_d.valid = s1_fail;
      halt_d.epoch = s1_q.epoch;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      halt_q <= '0;
    end else begin
      halt_q <= halt_d;
    end
  end

  assign drain_halt_o = halt_q;

  // RESERVATIONS
  // Reservations held in S2 to S6 are counted from the next stages and registered. S6 still
  // counts, because its clean_o takes the entry at the end of this cycle and wb_free_count_i
  // has not yet dropped. M1 decides M2's eviction from the reservations of the next cycle.
  logic [WbIdW:0] held_d;
  logic [WbIdW:0] held_q;

  always_comb begin
    sop_t [6:2] next;
    next            = {s6_d, s5_d, s4_d, s3_d, s2_d};
    held_d          = '0;
    reserved_next_o = 1'b0;
    for (int unsigned k = 2; k <= 6; k++) begin
      held_d          = held_d + (WbIdW + 1)'(next[k].valid && next[k].token);
      reserved_next_o = reserved_next_o || (next[k].valid && next[k].token);
    end
  end

  assign reserved_o = held_q != '0;

  // WRITEBACK ENTRY CHECK
  // The registered answer covers the entries of this cycle except the WriteClean that S6 hands
  // to tn_wb now, whose line is compared here.
  logic s1_wb_hit_q;
  logic s1_wb_hit;

  assign s1_wb_hit = s1_drain && (s1_wb_hit_q || (clean_o.valid && s6_q.line == s1_q.line));

  always_comb begin
    s2_d          = s1_q;
    s2_d.hit      = s1_hit;
    drain_abort_o = '0;
    for (int unsigned t = 0; t < NumThreads; t++) begin
      drain_abort_o[t].cause = CAUSE_CONFLICT;
    end
    s2_d.way     = (s1_q.kind == SOP_SCRUB) ? s1_q.way : s1_hit_way;
    s2_d.state   = s1_state;
    s2_d.act     = 1'b0;
    s2_d.clean   = 1'b0;
    s2_d.token   = 1'b0;
    s2_d.drop    = 1'b0;
    s2_d.rd0     = 1'b0;
    s2_d.rd1     = 1'b0;
    s2_d.result  = DRAIN_DONE;
    token_take_o = 1'b0;

    unique case (s1_q.kind)
      SOP_SNOOP: begin
        s2_d.valid = s1_q.valid && !s1_perr_any;
        s2_d.act   = s1_hit;
      end
      SOP_SCRUB: begin
        s2_d.act = !s1_perr_any && s1_match[s1_q.way];
        s2_d.rd0 = s2_d.act;
      end
      SOP_DRAIN: begin
        if (s1_q.txn && !txn_active[s1_q.thread]) begin
          s2_d.result = DRAIN_DROPPED;
          s2_d.drop   = 1'b1;
        end else if (s1_cancel) begin
          s2_d.result = DRAIN_CANCELLED;
        end else if (s1_perr_any) begin
          s2_d.result = DRAIN_RETRY;
        end else if (!s1_hit || !(s1_state.mesi inside {MESI_E, MESI_M})) begin
          s2_d.result = DRAIN_NOT_OWNED;
        end else if (s1_sib_w) begin
          // The other thread's write set is invisible to this store, as a peer's would be, so
          // its owner aborts. Sent again, the drain finds the line invalid.
          s2_d.result                     = DRAIN_RETRY;
          drain_abort_o[s1_sibling].valid = s1_q.valid && txn_active[s1_sibling];
          drain_abort_o[s1_sibling].sibling = 1'b1;
        end else if (s1_own_w && !s1_q.txn) begin
          // A plain store never lands on speculative data, so it waits for the commit or abort.
          // With transactional entries behind it the commit cannot come, and while the core is
          // suspended no TEND can come before a resume that a fence on this store would hold
          // back, so these abort instead. A suspended store never waits, by its own bit.
          s2_d.result = DRAIN_RETRY;
          drain_abort_o[s1_q.thread].valid =
              s1_q.valid && (s1_q.behind || s1_q.susp || txn_susp[s1_q.thread])
              && txn_active[s1_q.thread];
          drain_abort_o[s1_q.thread].susp = s1_q.valid && s1_q.susp && txn_active[s1_q.thread];
        end else if (s1_q.txn && s1_state.mesi == MESI_M && !s1_state.w) begin
          // The second row is held only when the stored row already called for the clean. A
          // commit pulse of the other thread can turn its W line into M here, and such a drain
          // tries again.
          if (s1_clean_stored && !s1_wb_hit && !token_busy_i && wb_free_count_i > held_q) begin
            s2_d.act     = 1'b1;
            s2_d.clean   = 1'b1;
            s2_d.token   = 1'b1;
            s2_d.rd0     = 1'b1;
            s2_d.rd1     = 1'b1;
            token_take_o = s1_q.valid;
          end else begin
            s2_d.result = DRAIN_RETRY;
          end
        end else begin
          s2_d.act = 1'b1;
          s2_d.rd0 = s1_partial;
        end

        // A drain that writes a line in the other thread's read set aborts that thread
        if (s2_d.act && s1_state.r[s1_sibling]) begin
          drain_abort_o[s1_sibling].valid   = s1_q.valid && txn_active[s1_sibling];
          drain_abort_o[s1_sibling].sibling = 1'b1;
        end
      end
      default: begin
        s2_d.valid = 1'b0;
      end
    endcase
  end

  // SIBLING DRAIN NOTICE
  // Every drain that S1 lets write is a loss of its line for the other thread's loads, as an
  // invalidating snoop is, so that no load of that thread keeps the old data unnoticed.
  assign d_loss_o.valid  = s1_drain && s2_d.act;
  assign d_loss_o.set    = line_set(s1_q.line);
  assign d_loss_o.way    = s1_hit_way;
  assign d_loss_o.thread = s1_q.thread;
  assign d_loss_txn_o    = d_loss_o.valid && s1_q.txn;

  // ROW-READ RULE OF S0
  // A snoop always reads its second row in S3. Only a transactional drain can read one too, and
  // only while its thread's transaction is active, when no pulse of that thread is pending, so
  // the stored row decides it. The writeback entry and token checks are left out, and a drain
  // that they turn into RETRY still holds the row for a cycle. That keeps the late pulses, the
  // writeback buffer's answers and M2's token take off the path into the S0 pick.
  assign s1_clean_stored = s1_drain && s1_q.txn && !s1_halted && !s1_perr_any && s1_hit_stored
                           && st_rd_i[s1_hit_way].mesi == MESI_M && !st_rd_i[s1_hit_way].w;
  assign s1_rd1 = s1_q.valid
                  && (s1_q.kind == SOP_SNOOP || (s1_clean_stored && txn_active[s1_q.thread]));

  // ===========================================================================
  // S2: ABORT VIEW, SNOOP ACTION, ROW READS
  // ===========================================================================
  logic  s2_present;
  mesi_e s2_mesi;
  logic  s2_data;
  logic  s2_drop;

  assign st_ln_ref_o.valid = s2_q.valid && s2_q.hit;
  assign st_ln_ref_o.set   = line_set(s2_q.line);
  assign st_ln_ref_o.way   = s2_q.way;

  // The abort raised by this snoop's check lands now, so the action is decided here
  always_comb begin
    s2_present = s2_q.hit && st_ln_i.mesi != MESI_I;
    s2_mesi    = st_ln_i.mesi;
    s2_data    = 1'b0;
    if (s2_present) begin
      if (s2_q.snp_op == SNP_SHARED && !st_ln_i.w) begin
        s2_mesi = MESI_S;
        s2_data = st_ln_i.mesi == MESI_M;
      end else begin
        s2_mesi = MESI_I;
        s2_data = st_ln_i.mesi == MESI_M && !st_ln_i.w;
      end
    end
  end

  // A failed drain keeps its answer under an abort, so that the buffer still rewinds
  assign s2_drop = s2_q.drop
                   || (s2_q.kind == SOP_DRAIN && s2_q.act && s2_q.txn && !txn_active[s2_q.thread]);

  assign snp_wr_o.valid = s2_q.valid && s2_q.kind == SOP_SNOOP && s2_present;
  assign snp_wr_o.set   = line_set(s2_q.line);
  assign snp_wr_o.way   = s2_q.way;
  assign snp_mesi_o     = s2_mesi;

  always_comb begin
    s3_d = s2_q;
    if (s2_q.kind == SOP_SNOOP) begin
      s3_d.present = s2_present;
      s3_d.state   = s2_present ? st_ln_i : '{mesi: MESI_I, default: '0};
      s3_d.act     = s2_present;
      s3_d.rd0     = s2_data;
      s3_d.rd1     = s2_data;
      s3_d.keep    = s2_present && s2_mesi != MESI_I;
    end else begin
      s3_d.drop = s2_drop;
      s3_d.rd0  = s2_q.rd0 && !s2_drop;
      s3_d.rd1  = s2_q.rd1 && !s2_drop;
      s3_d.keep = s2_q.act;
    end
  end

  // ROW READ PORT
  logic s2_rd;
  logic s3_rd;

  assign s2_rd = s3_d.valid && s3_d.rd0;
  assign s3_rd = s3_q.valid && s3_q.rd1;

  always_comb begin
    prd_req_o = '0;
    if (s2_rd) begin
      prd_req_o.valid = 1'b1;
      prd_req_o.bank = set_bank(line_set(s2_q.line));
      prd_req_o.row =
          row_addr(line_set(s2_q.line), s2_q.way, (s2_q.kind == SOP_SNOOP) ? 1'b0 : s2_q.half);
    end else if (s3_rd) begin
      prd_req_o.valid = 1'b1;
      prd_req_o.bank = set_bank(line_set(s3_q.line));
      prd_req_o.row =
          row_addr(line_set(s3_q.line), s3_q.way, (s3_q.kind == SOP_SNOOP) ? 1'b1 : !s3_q.half);
    end
  end

  // ===========================================================================
  // S3 TO S5: ROW DATA, DRAIN AND SCRUB WRITES
  // ===========================================================================
  row_t row_a_s5_q;
  /* verilator lint_off UNUSEDSIGNAL */  // correctable flags matter only to the S5 write
  row_t row_a_s6_q;
  row_t row_b_s6_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic s3_drop;
  logic s4_drop;
  logic s5_drop;

  assign s3_drop = s3_q.drop
                 || (s3_q.kind == SOP_DRAIN && s3_q.act && s3_q.txn && !txn_active[s3_q.thread]);
  assign s4_drop = s4_q.drop
                 || (s4_q.kind == SOP_DRAIN && s4_q.act && s4_q.txn && !txn_active[s4_q.thread]);
  assign s5_drop = s5_q.drop
                 || (s5_q.kind == SOP_DRAIN && s5_q.act && s5_q.txn && !txn_active[s5_q.thread]);

  // Drains that are still to write, by stage
  /* verilator lint_off UNUSEDSIGNAL */  // read by the assertions only
  logic [5:2] stage_drain_wr;
  /* verilator lint_on UNUSEDSIGNAL */

  assign stage_drain_wr = {
    s5_q.valid && s5_q.kind == SOP_DRAIN && s5_q.act && !s5_drop,
    s4_q.valid && s4_q.kind == SOP_DRAIN && s4_q.act && !s4_drop,
    s3_q.valid && s3_q.kind == SOP_DRAIN && s3_q.act && !s3_drop,
    s2_q.valid && s2_q.kind == SOP_DRAIN && s2_q.act && !s2_drop
  };

  always_comb begin
    s4_d      = s3_q;
    s4_d.drop = s3_drop;
    s5_d      = s4_q;
    s5_d.drop = s4_drop;
    s6_d      = s5_q;
    s6_d.drop = s5_drop;
  end

  // Merge a drain into its row: whole words need no read, partial words take
  // the corrected old bytes, and words the store does not touch are not written.
  logic [RowWords-1:0] s5_touch;
  logic [RowWords-1:0] s5_partial;
  logic [   BeatW-1:0] s5_merged;
  logic                s5_write;
  logic                s5_poison;

  always_comb begin
    for (int unsigned i = 0; i < RowWords; i++) begin
      s5_touch[i]   = |s5_q.mask[i*8+:8];
      s5_partial[i] = s5_touch[i] && !(&s5_q.mask[i*8+:8]);
    end
    for (int unsigned b = 0; b < BeatBytes; b++) begin
      s5_merged[b*8+:8] = s5_q.mask[b] ? s5_q.data[b*8+:8] : row_a_s5_q.data[b*8+:8];
    end
    s5_poison = |(s5_partial & row_a_s5_q.ue);
  end

  assign s5_write = s5_q.valid && s5_q.act && !s5_drop;

  always_comb begin
    dwr_req_o      = '0;
    dwr_req_o.bank = set_bank(line_set(s5_q.line));
    dwr_req_o.row  = row_addr(line_set(s5_q.line), s5_q.way, s5_q.half);
    if (s5_write && s5_q.kind == SOP_DRAIN) begin
      dwr_req_o.valid = |s5_touch;
      dwr_req_o.data  = s5_merged;
      dwr_req_o.words = s5_touch;
    end else if (s5_write && s5_q.kind == SOP_SCRUB) begin
      // A scrub writes back only the words still holding a correctable error
      dwr_req_o.valid = |(row_a_s5_q.ce & ~row_a_s5_q.ue);
      dwr_req_o.data  = row_a_s5_q.data;
      dwr_req_o.words = row_a_s5_q.ce & ~row_a_s5_q.ue;
    end
  end

  assign drain_wr_o.valid = s5_write && s5_q.kind == SOP_DRAIN;
  assign drain_wr_o.set   = line_set(s5_q.line);
  assign drain_wr_o.way   = s5_q.way;
  assign drain_w_o        = s5_q.txn;
  assign drain_owner_o    = s5_q.thread;
  assign drain_poison_o   = s5_poison;

  // ===========================================================================
  // S6: RESULTS
  // ===========================================================================
  logic                s6_ue;
  logic [LineBits-1:0] s6_line_data;

  assign s6_ue = (s6_q.rd0 && |row_a_s6_q.ue) || (s6_q.rd1 && |row_b_s6_q.ue);

  // Row A holds the own half and row B the other one. A snoop reads row 0 first.
  assign s6_line_data = (s6_q.kind == SOP_DRAIN && s6_q.half) ?
                        {row_a_s6_q.data, row_b_s6_q.data} : {row_b_s6_q.data, row_a_s6_q.data};

  always_comb begin
    snp_done_o            = '0;
    snp_done_o.valid      = s6_q.valid && s6_q.kind == SOP_SNOOP;
    snp_done_o.slot       = s6_q.slot;
    snp_done_o.present    = s6_q.present;
    snp_done_o.state      = s6_q.state;
    snp_done_o.data_valid = s6_q.rd0;
    snp_done_o.poison     = s6_q.rd0 && (s6_ue || s6_q.state.poison);
    snp_done_o.data       = s6_q.rd0 ? s6_line_data : '0;
  end

  always_comb begin
    drain_done_o        = '0;
    drain_done_o.valid  = s6_q.valid && s6_q.kind == SOP_DRAIN;
    drain_done_o.smb    = s6_q.smb;
    drain_done_o.epoch  = s6_q.epoch;
    drain_done_o.result = s6_q.drop ? DRAIN_DROPPED : s6_q.act ? DRAIN_DONE : s6_q.result;
  end

  always_comb begin
    clean_o        = '0;
    clean_o.valid  = s6_q.valid && s6_q.kind == SOP_DRAIN && s6_q.clean && !s6_q.drop;
    clean_o.line   = s6_q.line;
    clean_o.poison = s6_ue || s6_q.state.poison;
    clean_o.data   = s6_line_data;
  end

  // A double-bit error marks a line that stays present
  assign poison_o.valid  = s6_q.valid && s6_q.keep && s6_ue;
  assign poison_o.set    = line_set(s6_q.line);
  assign poison_o.way    = s6_q.way;

  assign ue_o            = s6_q.valid && s6_ue;
  assign ue_line_o       = s6_q.line;

  // ===========================================================================
  // STAGE REGISTERS
  // ===========================================================================
  always_comb begin
    s1_d = s0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_q        <= '0;
      s2_q        <= '0;
      s3_q        <= '0;
      s4_q        <= '0;
      s5_q        <= '0;
      s6_q        <= '0;
      s1_wb_hit_q <= 1'b0;
      held_q      <= '0;
    end else begin
      s1_q        <= s1_d;
      s2_q        <= s2_d;
      s3_q        <= s3_d;
      s4_q        <= s4_d;
      s5_q        <= s5_d;
      s6_q        <= s6_d;
      s1_wb_hit_q <= wb_s_hit_i;
      held_q      <= held_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_a_s5_q <= '0;
      row_a_s6_q <= '0;
      row_b_s6_q <= '0;
    end else begin
      if (s4_q.valid && s4_q.rd0) begin
        row_a_s5_q <= prd_rsp_i;
      end
      row_a_s6_q <= row_a_s5_q;
      if (s5_q.valid && s5_q.rd1) begin
        row_b_s6_q <= prd_rsp_i;
      end
    end
  end

  // REPLAY BUFFER
  // A replayed snoop keeps the marks of its first take, and an eviction of its line while it
  // waits adds the victim's marks. The search of tn_wb serves only the snoop queue's head, and
  // the L2 holds back the acknowledgement of a marked entry until this snoop is answered.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rpl_q <= '0;
    end else begin
      s_snp_req_t [NumRpl-1:0] next;
      s_snp_req_t              entry;
      next = rpl_q;
      if (rpl_pop) begin
        next[0] = next[1];
        next[1] = '0;
      end
      if (rpl_push) begin
        entry       = '0;
        entry.valid = 1'b1;
        entry.slot  = s1_q.slot;
        entry.op    = s1_q.snp_op;
        entry.evict = s1_q.evict;
        entry.line  = s1_q.line;
        entry.marks = s1_q.marks;
        entry.entry_marks = s1_q.entry_marks;
        if (!next[0].valid) begin
          next[0] = entry;
        end else begin
          next[1] = entry;
        end
      end
      for (int unsigned e = 0; e < NumRpl; e++) begin
        if (evict_valid_i && next[e].valid && next[e].line == evict_line_i) begin
          next[e].entry_marks = next[e].entry_marks | evict_marks_i;
        end
      end
      rpl_q <= next;
    end
  end

  assign rpl_set_o = line_set(rpl_q[0].line);

  // ASSERTIONS
  `TN_ASSERT_NEVER(ReadPortClash, s2_rd && s3_rd)
  `TN_ASSERT_NEVER(ReplayOverflow, rpl_push && rpl_q[1].valid && !rpl_pop)
  `TN_ASSERT_NEVER(SnoopWhileReplaying, snp_ready_o && rpl_q[0].valid)
  `TN_ASSERT_NEVER(SnoopDataFromWriteSet, snp_wr_o.valid && s2_data && st_ln_i.w)
  `TN_ASSERT_NEVER(SharedSnoopOnWriteSet, snp_wr_o.valid && s2_q.snp_op == SNP_SHARED && st_ln_i.w)
  `TN_ASSERT_NEVER(InvalidationWithoutNotice,
                   snp_wr_o.valid && s2_mesi == MESI_I && s2_q.snp_op != SNP_INVALID)
  for (genvar t = 0; t < NumThreads; t++) begin : g_commit_assert
    `TN_ASSERT_NEVER(
        CommitUnderTxnDrain,
        txn_commit[t] && (
            (s1_q.valid && s1_q.kind == SOP_DRAIN && s1_q.txn && s1_q.thread == thread_t'(t))
            || (s2_q.valid && s2_q.kind == SOP_DRAIN && s2_q.txn && s2_q.act
                && s2_q.thread == thread_t'(t))
            || (s5_q.valid && s5_q.kind == SOP_DRAIN && s5_q.txn && s5_q.act
                && s5_q.thread == thread_t'(t))))
  end
  `TN_ASSERT(SecondRowCovered, s1_q.valid && s1_q.kind == SOP_DRAIN && s2_d.rd1 |-> s1_rd1)
  `TN_ASSERT(SecondRowHeldOnlyForRetry,
             s1_rd1 && s1_q.kind == SOP_DRAIN && !s2_d.rd1 |-> s2_d.result == DRAIN_RETRY)
  `TN_ASSERT_NEVER(TokenTakenTwice, token_take_o && token_busy_i)
  `TN_ASSERT_NEVER(ReservedBeyondFree, token_take_o && wb_free_count_i <= held_q)
  `TN_ASSERT_NEVER(HeldMiscounted,
                   held_q != (WbIdW + 1)'($countones({s6_q.valid && s6_q.token,
                                                      s5_q.valid && s5_q.token,
                                                      s4_q.valid && s4_q.token,
                                                      s3_q.valid && s3_q.token,
                                                      s2_q.valid && s2_q.token})))
  `TN_ASSERT(SQueryOfS1, 1'b1 |=> s1_drain == $past(wb_s_query_o.valid)
                                   && (!s1_drain || s1_q.line == $past(wb_s_query_o.line)))
  `TN_ASSERT_NEVER(SuspendedDrainOnWriteSet,
                   s5_write && s5_q.kind == SOP_DRAIN && s5_q.susp && s5_q.state.w)
  `TN_ASSERT(SuspendedDrainAborts,
             s1_drain && s1_q.susp && !s1_q.txn && s1_own_w && txn_active[s1_q.thread]
             && s2_d.result == DRAIN_RETRY && !s1_perr_any
             |-> drain_abort_o[s1_q.thread].valid && drain_abort_o[s1_q.thread].susp)
  `TN_ASSERT(SiblingWriteSetAborts,
             s1_drain && !s1_cancel && !s1_perr_any && s1_sib_w && txn_active[s1_sibling]
             && !(s1_q.txn && !txn_active[s1_q.thread])
             |-> drain_abort_o[s1_sibling].valid && s2_d.result == DRAIN_RETRY && !s2_d.act)
  `TN_ASSERT_NEVER(SiblingAbortWithoutWrite,
                   drain_abort_o[s1_sibling].valid && !s1_sib_w && !s2_d.act)
  `TN_ASSERT_NEVER(OwnAbortOnSibling, s1_drain && drain_abort_o[s1_q.thread].valid && !s1_own_w)
  `TN_ASSERT_NEVER(SiblingLossOnWriteSet, d_loss_o.valid && s1_sib_w)
  `TN_ASSERT_NEVER(SiblingLossWithSnoopLoss, d_loss_o.valid && s_loss_o.valid)
  `TN_ASSERT_NEVER(CancelledTakesToken, s1_cancel && (token_take_o || s2_d.act || s2_d.rd0))
  `TN_ASSERT_NEVER(CancelledWrites,
                   s5_write && s5_q.kind == SOP_DRAIN && s5_q.result == DRAIN_CANCELLED)
  `TN_ASSERT(HaltHeld, halt_q.valid && !s1_drain |=> halt_q.valid && $stable(halt_q.epoch))
  `TN_ASSERT(FailedAnswerKept,
             drain_done_o.valid && s6_q.result inside {DRAIN_NOT_OWNED, DRAIN_RETRY}
             |-> drain_done_o.result == s6_q.result)
  `TN_ASSERT_KNOWN(SnoopReadyKnown, snp_ready_o)
  `TN_ASSERT_KNOWN(DrainReadyKnown, drain_ready_o)
  `TN_ASSERT_KNOWN(ScrubReadyKnown, scrub_ready_o)
  `TN_ASSERT_ONEHOT0(OneGrant, {ok_rpl, ok_snp, ok_scrub, ok_drain})
  `TN_ASSERT_ONEHOT0(SnoopSlotOneHot, snp_req_i.slot & {SnpQDepth{snp_req_i.valid}})
  `TN_COVER(DrainClean, clean_o.valid)
  `TN_COVER(DrainDropped, drain_done_o.valid && drain_done_o.result == DRAIN_DROPPED)
  `TN_ASSERT_NEVER(DrainOnMarkedSet,
                   drain_ready_o && m0_mark_i && m0_mark_set_i == line_set(drain_req_i.line))
  `TN_COVER(DrainCancelled, drain_done_o.valid && drain_done_o.result == DRAIN_CANCELLED)
  `TN_COVER(InstallMarkHolds, drain_req_i.valid && m0_mark_i
            && m0_mark_set_i == line_set(drain_req_i.line))
  `TN_COVER(DrainWriteSetAbort, s1_drain && drain_abort_o[s1_q.thread].valid)
  `TN_COVER(SuspendedDrainAbort, s1_drain && drain_abort_o[s1_q.thread].susp)
  `TN_COVER(SuspendedDrainReadSet,
            s5_write && s5_q.kind == SOP_DRAIN && s5_q.susp && s5_q.state.r[s5_q.thread]
            && txn_active[s5_q.thread])
  `TN_COVER(SiblingDrainWriteSet, s1_drain && s1_sib_w && drain_abort_o[s1_sibling].valid)
  `TN_COVER(SiblingDrainReadSet, s1_drain && s2_d.act && drain_abort_o[s1_sibling].valid)
  `TN_COVER(SiblingLossWithRead, d_loss_o.valid && s1_state.r[s1_sibling])
  `TN_COVER(SiblingLossAfterCheck,
            d_loss_o.valid && s2_q.valid && s2_q.kind == SOP_DRAIN && s2_q.act)
  `TN_COVER(CleansInFlight, token_take_o && held_q != '0)
  `TN_COVER(TxnDrainsBackToBack, s1_drain && s1_q.txn && s2_q.valid && s2_q.kind == SOP_DRAIN
            && s2_q.txn && s2_q.act)
  `TN_COVER(SnoopReplayed, rpl_push)
  `TN_COVER(SnoopWithMarks, snp_check_o.valid && |(snp_check_o.marks | snp_check_o.entry_marks))
  `TN_COVER(ReplayedLineEvicted, evict_valid_i && rpl_q[0].valid && rpl_q[0].line == evict_line_i)

`ifndef TN_ASSERT_OFF
  // SNOOP HOLD
  // Cycles in a row in which the hold of an install or a repair keeps a snoop out of S0. The S
  // pipe is free of the set six cycles after an install's hold begins and the install goes
  // then. Each repair slot cycle can add ten, a repair's own hold up to its slot or a repair
  // given the slot while an install holds.
  localparam int unsigned HoldMax = 7;
  localparam int unsigned RepairHoldMax = 10;

  logic       snp_kept;
  logic [7:0] kept_q;
  logic [7:0] kept_allow_q;
  logic [7:0] kept_allow_base;

  assign snp_kept = (snp_req_i.valid && !rpl_q[0].valid && snp_held)
                 || (rpl_q[0].valid && !rpl_pend_i && rpl_held);
  assign kept_allow_base = (kept_q == '0) ? 8'(HoldMax) : kept_allow_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kept_q       <= '0;
      kept_allow_q <= 8'(HoldMax);
    end else if (!snp_kept) begin
      kept_q       <= '0;
      kept_allow_q <= 8'(HoldMax);
    end else begin
      kept_q       <= (kept_q == '1) ? kept_q : kept_q + 8'd1;
      kept_allow_q <= (rep_go_i && kept_allow_base <= 8'(255 - RepairHoldMax)) ?
                      kept_allow_base + 8'(RepairHoldMax) : kept_allow_base;
    end
  end

  `TN_ASSERT(SnoopHoldBound, kept_q <= kept_allow_q)
  `TN_ASSERT_NEVER(SnoopOnHeldSet, snp_ready_o && snp_held)
  `TN_ASSERT(ReservedAhead, 1'b1 |=> reserved_o == $past(reserved_next_o))
  `TN_COVER(SnoopHeld, snp_kept)
  `TN_COVER(SnoopHeldFull, kept_q == 8'(HoldMax))
`endif

endmodule
