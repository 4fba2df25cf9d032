// One load pipe, C0 to C4, with its response and correction lanes.
module tn_lsu_pipe
  import tn_pkg::*;
  import tn_lsu_pkg::*;
#(
    parameter int unsigned Port = 0
) (
    input logic clk_i,
    input logic rst_ni,
    input logic ready_en_i,

    // CORE PORT
    input  logic    req_valid_i,
    output logic    req_ready_o,
    input  ld_req_t req_i,
    output logic    rsp_valid_o,
    output ld_rsp_t rsp_o,
    output logic    cor_valid_o,
    output ld_cor_t cor_o,

    // TABLE REPLAYS AND RESULTS
    input  ltt_replay_t               replay_i,
    input  logic                      replay_stale_i,
    output ltt_wr_t                   ltt_wr_o,
    input  logic                      first_i,   // the C3 load is on its first issue
    output slot_ev_t                  slot_hold_o,
    output logic                      take_o,    // a core load is in C1
    output logic        [        1:0] rerun_o,   // table replay in C2, C3 that runs again
    output logic        [  LqIdW-1:0] take_lq_id_o,
    output logic        [LqDepth-1:0] ntc_mask_o,
    input  line_thr_t   [NumRetire-1:0] ret_rset_i,

    // TAG AND DATA
    output tag_lookup_req_t             tag_req_o,
    input  tag_lookup_rsp_t             tag_rsp_i,
    output line_ref_t                   pclr_o,
    output line_ref_t                   poison_o,
    output lp_rd_req_t                  rd_req_o,
    input  logic                        bank_busy_i,
    input  lp_rd_rsp_t                  rd_rsp_i,
    input  logic            [WordW-1:0] cor_data_i,
    output scrub_req_t                  scrub_o,

    // MISSES
    output miss_req_t  miss_req_o,
    output logic       miss_go_o,
    input  miss_rsp_t  miss_rsp_i,
    input  mshr_done_t mshr_done_i,
    output fb_rd_req_t fb_rd_req_o,
    input  fb_rd_rsp_t fb_rd_rsp_i,

    // STORE MERGE BUFFER
    output smb_lookup_t                smb_lookup_o,
    input  smb_match_t                 smb_match_i,
    output logic        [  SmbIdW-1:0] smb_rd_idx_o,
    output logic        [WordSelW-1:0] smb_rd_word_o,
    input  logic        [   WordW-1:0] smb_rd_data_i,

    // UNCACHED ORDER
    input  logic [SmbIdW:0] unc_taken_i,
    input  logic [SmbIdW:0] unc_sent_i,
    input  logic            unc_wait_i,  // an uncached load taken earlier is not yet sent
    output logic            unc_wait_o,
    output logic            unc_hold_o,

    // TRANSACTIONS, SQUASH AND LOSSES
    input  txn_state_t [ NumThreads-1:0] txn_i,
    input  logic                         sq_valid_i,
    input  logic       [    LqDepth-1:0] sq_mask_i,
    input  loss_t                        s_loss_i,
    input  loss_t                        m_loss_i,
    input  loss_t                        p_loss_i,    // poisoned, written in this cycle
    input  loss_t      [SibWinDepth-1:0] sib_win_i,
    input  logic       [SibWinDepth-1:0] sib_win_txn_i,  // the entry's drain is transactional
    input  drain_wr_t                    txn_write_i,
    input  line_ref_t                    snp_line_i,
    output logic                         snp_held_o,

    // STATUS
    output pf_train_t                    train_o,
    output lsu_txn_ev_t [NumThreads-1:0] txn_ev_o,
    output logic        hit_ev_o,
    output logic        miss_ev_o,
    output replay_e     replay_ev_o,
    output err_rep_t    err_o
);

  `include "tn_assert.svh"

  typedef struct packed {
    logic             valid;
    logic             replay;
    logic             kill;
    logic [LqIdW-1:0] lq_id;
    thread_t          thread;
    logic [PaW-1:0]   addr;
    size_e            size;
    logic             txn;
    logic             susp;
    logic             nonspec;
    logic             susp_txn;  // core load with both txn and susp
    logic             exec_txn;  // table replay: judged transactional on its first issue
    logic             uncached;
    logic [PcW-1:0]   pc;
    logic [FbIdW-1:0] slot;
    logic             holds_slot;
    logic             declined;
    logic             unsent;
  } c1_t;

  typedef struct packed {
    logic              valid;
    logic              replay;
    logic              kill;
    logic [LqIdW-1:0]  lq_id;
    thread_t           thread;
    logic [PaW-1:0]    addr;
    size_e             size;
    logic              txn;
    logic              susp;
    logic              nonspec;
    logic              uncached;
    logic [PcW-1:0]    pc;
    path_e             path;
    replay_e           cause;
    ld_err_e           err;
    logic              exec_txn;
    logic              no_txn;
    logic              own_met;   // suspended load met its own transaction's data
    logic              sib_met;   // load met the other thread's W line
    logic              line;      // the load reads a line held in the cache
    way_t              way;
    logic              line_p;
    thread_mask_t      txn_sets;  // threads whose read or write set holds the line
    logic [SmbIdW-1:0] smb_idx;
    logic              noticed;
    logic              ntc_sent;  // notice already given on the way
    logic              win_ntc;   // noticed by a sibling drain, notice after the response
    logic              unsent;
    logic              unc_park;  // uncached load answered MISS to wait for its token
    logic [SmbIdW:0]   unc_token;
    thread_mask_t      w_line;    // the line is W of these threads
  } c2_t;

  typedef struct packed {
    logic               valid;
    logic               replay;
    logic               kill;
    logic [LqIdW-1:0]   lq_id;
    thread_t            thread;
    logic [PaW-1:0]     addr;
    size_e              size;
    logic               txn;
    logic               susp;
    logic               nonspec;
    logic               uncached;
    logic [PcW-1:0]     pc;
    ld_kind_e           kind;
    replay_e            cause;
    ld_err_e            err;
    logic               ce;
    logic [WordW-1:0]   data;
    logic               exec_txn;
    logic               no_txn;
    logic               own_met;
    logic               sib_met;
    logic               line;
    way_t               way;
    logic               line_p;
    thread_mask_t       txn_sets;
    logic               poison_line;  // double-bit error read here
    ltt_wr_e            wr_kind;
    logic [MshrIdW-1:0] wait_id;
    logic               missed;
    logic               noticed;
    logic               ntc_sent;
    logic               win_ntc;
    logic               unsent;
    logic               unc_park;
    logic [SmbIdW:0]    unc_token;
    thread_mask_t       w_line;
  } c3_t;

  typedef struct packed {
    logic             valid;
    logic [LqIdW-1:0] lq_id;
    logic [WordW-1:0] data;
    logic             win_ntc;
  } c4_t;

  c1_t c1_d, c1_q;
  c2_t c2_d, c2_q;
  c3_t c3_d, c3_q;
  c4_t c4_d, c4_q;

  function automatic logic loss_hit(loss_t loss, set_t set, way_t way, thread_t thread);
    return loss.valid && loss.threads[thread] && loss.set == set && loss.way == way;
  endfunction

  function automatic logic snp_hit(line_ref_t line, set_t set, way_t way);
    return line.valid && line.set == set && line.way == way;
  endfunction

  // Each open window of a sibling drain counts as a loss in every cycle it is open
  function automatic logic win_hit(loss_t [SibWinDepth-1:0] win, set_t set, way_t way,
                                   thread_t thread);
    logic hit;
    hit = 1'b0;
    for (int w = 0; w < SibWinDepth; w++) begin
      hit = hit || loss_hit(win[w], set, way, thread);
    end
    return hit;
  endfunction

  function automatic logic win_txn_hit(loss_t [SibWinDepth-1:0] win, logic [SibWinDepth-1:0] txn,
                                       set_t set, way_t way, thread_t thread);
    logic hit;
    hit = 1'b0;
    for (int w = 0; w < SibWinDepth; w++) begin
      hit = hit || (txn[w] && loss_hit(win[w], set, way, thread));
    end
    return hit;
  endfunction

  // READ AND WRITE SETS IN FLIGHT
  // The sets read in C1 are carried to C3 as the S and M pipes carry theirs: a retire of the
  // line adds its thread and a commit or abort clears it, so an error found in C3 never reaches
  // a finished transaction.
  thread_mask_t txn_active;
  thread_mask_t txn_pulse;

  always_comb begin
    for (int t = 0; t < NumThreads; t++) begin
      txn_active[t] = txn_i[t].active;
      txn_pulse[t]  = txn_i[t].commit_q || txn_i[t].abort_q;
    end
  end

  function automatic thread_mask_t retired(line_thr_t [NumRetire-1:0] ret, set_t set, way_t way,
                                           thread_mask_t active);
    thread_mask_t hit;
    hit = '0;
    for (int k = 0; k < NumRetire; k++) begin
      if (ret[k].valid && ret[k].set == set && ret[k].way == way && active[ret[k].thread]) begin
        hit[ret[k].thread] = 1'b1;
      end
    end
    return hit;
  endfunction

  function automatic thread_mask_t line_sets(thread_mask_t r, logic w, thread_t owner);
    return r | (w ? thread_mask_t'(1) << owner : '0);
  endfunction

  // C0
  // A replay picked in the cycle of its squash still leaves the table, so the squash of the
  // cycle before C0 kills it too.
  logic [LqDepth-1:0] sq_prev_q;

  assign req_ready_o = ready_en_i && !replay_i.valid;

  always_comb begin
    c1_d = '0;
    if (replay_i.valid) begin
      c1_d.valid      = 1'b1;
      c1_d.replay     = 1'b1;
      c1_d.lq_id      = replay_i.lq_id;
      c1_d.thread     = replay_i.thread;
      c1_d.addr       = replay_i.addr;
      c1_d.size       = replay_i.size;
      c1_d.txn        = replay_i.txn;
      c1_d.susp       = replay_i.susp;
      c1_d.nonspec    = replay_i.nonspec;
      c1_d.exec_txn   = replay_i.exec_txn;
      c1_d.uncached   = replay_i.uncached;
      c1_d.slot       = replay_i.slot;
      c1_d.holds_slot = replay_i.holds_slot;
      c1_d.declined   = replay_i.declined;
      c1_d.unsent     = replay_i.unsent;
    end else begin
      c1_d.valid    = req_valid_i && req_ready_o;
      c1_d.lq_id    = req_i.lq_id;
      c1_d.thread   = req_i.thread;
      c1_d.addr     = req_i.addr;
      c1_d.size     = req_i.size;
      c1_d.txn      = req_i.txn && !req_i.susp;
      c1_d.susp     = req_i.susp;
      c1_d.nonspec  = req_i.nonspec;
      c1_d.susp_txn = req_i.txn && req_i.susp;
      c1_d.uncached = req_i.uncached;
      c1_d.pc       = req_i.pc;
    end
    c1_d.kill = (sq_valid_i && sq_mask_i[c1_d.lq_id])
                || (replay_i.valid && sq_prev_q[replay_i.lq_id]);
  end

  assign tag_req_o.valid = c1_d.valid && !c1_d.uncached;
  assign tag_req_o.set   = c1_d.addr[OffW+SetW-1:OffW];
  assign tag_req_o.tag   = c1_d.addr[PaW-1:OffW+SetW];

  // C1
  // C1 also checks the losses of the previous cycle. A load in C0 during a loss reads the state
  // a cycle later, and an S pipe loss comes a cycle ahead of its state write, so a load in C1
  // during that write still finds the line present.
  loss_t      s_loss_q;
  loss_t      m_loss_q;
  logic       c1_loss;
  logic       c1_win;
  logic       c1_win_txn;
  set_t       c1_set;
  logic       c1_active;
  logic       c1_aborting;
  logic       c1_exec_txn;
  logic       c1_from_buffer;
  logic       c1_hit;
  logic       c1_txn_w;
  logic       c1_txn_smb;
  logic       c1_own_met;
  logic       c1_sib_w;
  logic       c1_txn_met;
  logic       c1_past_smb;
  logic       c1_forward;
  logic       c1_unc_smb;

  assign c1_set = c1_q.addr[OffW+SetW-1:OffW];
  assign c1_active = txn_i[c1_q.thread].active;
  assign c1_aborting = txn_i[c1_q.thread].aborting;
  // The flags are judged once, on the first issue. A table replay keeps that judgement and can
  // only turn plain, once its transaction has ended.
  assign c1_exec_txn = (c1_q.replay ? c1_q.exec_txn : c1_q.txn) && c1_active;
  assign c1_from_buffer = c1_q.replay && c1_q.uncached && !c1_q.unsent;
  assign c1_hit = tag_rsp_i.hit && !c1_q.uncached;

  // SUSPENDED LOADS
  // A cached suspended load may not see its own active transaction's data, in a W line or in a
  // live transactional entry of its thread in the store merge buffer.
  assign c1_txn_w   = c1_q.susp && c1_active && c1_hit && tag_rsp_i.state.w
                      && tag_rsp_i.state.owner == c1_q.thread;
  assign c1_txn_smb = c1_q.susp && c1_active && !c1_q.uncached && smb_match_i.txn_overlap;
  assign c1_own_met = c1_txn_w || c1_txn_smb;

  // OTHER THREAD'S WRITE SET
  // No load sees the other thread's W line, whatever its flags. A load whose fill was declined
  // is sent back to the core at its replay in the same way.
  assign c1_sib_w   = c1_hit && tag_rsp_i.state.w && tag_rsp_i.state.owner != c1_q.thread;
  assign c1_txn_met = c1_own_met || c1_sib_w || c1_q.declined || c1_win_txn;

  // OTHER THREAD'S TRANSACTIONAL DRAIN
  // From the check to the cycle after the write, the tag state may still be from before the
  // write while C2 already reads the new row, so the load is replayed instead of noticed. The
  // window raises no abort. A load that already finds the W line (from S6, or after an earlier
  // store of the same transaction) still raises the W line's conflict.
  assign c1_win_txn = c1_hit && win_txn_hit(sib_win_i, sib_win_txn_i, c1_set, tag_rsp_i.way,
                                            c1_q.thread);

  // WOKEN LOADS AND YOUNGER STORES
  // A replay that holds its slot is not sent back for a partial overlap. Every store it meets
  // was taken after the load unless the oldest overlapping entry covers it, and such a store
  // can wait for ownership that comes only after the fill acknowledgement. The load forwards
  // from that oldest entry when it covers, and reads the line otherwise.
  assign c1_past_smb = c1_q.holds_slot && smb_match_i.overlap && !smb_match_i.forward;
  assign c1_forward  = smb_match_i.forward || (c1_past_smb && smb_match_i.oldest_covers);

  // WAITING UNCACHED LOADS
  // A core uncached load that overlaps a cached store of its thread is replayed, never parked,
  // so every such store that a waiting load meets was taken after it and the load is sent at its
  // token. Waiting for the store to drain could deadlock, because the load holds the next
  // uncached store and the cached store can sit behind that one in the buffer.
  assign c1_unc_smb = smb_match_i.overlap && !c1_q.unsent;

  // WRITE SETS
  // A line W of a thread is lost at that thread's abort pulse. C1 reads the state with the pulse
  // applied, so only C2 and C3 take it as a loss. A transactional drain is reported a cycle after
  // its write, when C2 and C3 can hold loads that read the line before it.
  thread_mask_t txn_abort;
  thread_mask_t c1_w_line;
  thread_mask_t c2_w_line;
  thread_mask_t c3_w_line;

  function automatic thread_mask_t written(drain_wr_t wr, line_addr_t line);
    return (wr.valid && wr.line == line) ? thread_mask_t'(1) << wr.thread : '0;
  endfunction

  always_comb begin
    for (int t = 0; t < NumThreads; t++) begin
      txn_abort[t] = txn_i[t].abort_q;
    end
  end

  assign c1_w_line = (c1_hit && tag_rsp_i.state.w) ? thread_mask_t'(1) << tag_rsp_i.state.owner
                                                   : '0;
  assign c2_w_line = c2_q.w_line | written(txn_write_i, c2_q.addr[PaW-1:OffW]);
  assign c3_w_line = c3_q.w_line | written(txn_write_i, c3_q.addr[PaW-1:OffW]);

  always_comb begin
    c1_loss = loss_hit(s_loss_i, c1_set, tag_rsp_i.way, c1_q.thread);
    c1_loss = c1_loss || loss_hit(m_loss_i, c1_set, tag_rsp_i.way, c1_q.thread);
    c1_loss = c1_loss || loss_hit(s_loss_q, c1_set, tag_rsp_i.way, c1_q.thread);
    c1_loss = c1_loss || loss_hit(m_loss_q, c1_set, tag_rsp_i.way, c1_q.thread);
    c1_loss = c1_loss || loss_hit(p_loss_i, c1_set, tag_rsp_i.way, c1_q.thread);
    c1_win  = win_hit(sib_win_i, c1_set, tag_rsp_i.way, c1_q.thread);
  end

  assign rd_req_o.valid = c1_q.valid && c1_hit;
  assign rd_req_o.bank = set_bank(c1_set);
  assign rd_req_o.row = row_addr(c1_set, tag_rsp_i.way, c1_q.addr[OffW-1]);
  assign rd_req_o.word = c1_q.addr[OffW-2-:WordSelW];

  assign miss_req_o.valid = c1_q.valid && !c1_from_buffer;
  assign miss_req_o.line = c1_q.addr[PaW-1:OffW];
  assign miss_req_o.lq_id = c1_q.lq_id;
  assign miss_req_o.txn = c1_exec_txn;
  assign miss_req_o.uncached = c1_q.uncached;
  assign miss_req_o.addr = c1_q.addr;
  assign miss_req_o.size = c1_q.size;
  assign miss_req_o.thread = c1_q.thread;
  assign miss_req_o.nonspec = c1_q.nonspec;

  assign fb_rd_req_o.valid = c1_q.valid && c1_from_buffer;
  assign fb_rd_req_o.slot = c1_q.slot;
  assign fb_rd_req_o.word = c1_q.addr[OffW-2-:WordSelW];
  assign fb_rd_req_o.half = c1_q.addr[OffW-1];

  assign smb_lookup_o.valid = c1_q.valid && !c1_from_buffer;
  assign smb_lookup_o.thread = c1_q.thread;
  assign smb_lookup_o.row = c1_q.addr[PaW-1:ByteOffW];
  assign smb_lookup_o.bytes = row_bytes(c1_q.addr[ByteOffW-1:0], c1_q.size);
  assign smb_lookup_o.uncached = c1_q.uncached;

  assign slot_hold_o.valid = c1_q.valid && c1_q.holds_slot;
  assign slot_hold_o.slot = c1_q.slot;

  assign take_o = c1_q.valid && !c1_q.replay;
  assign take_lq_id_o = c1_q.lq_id;

  assign rerun_o[0] = c2_q.valid && c2_q.replay && c2_q.path == PATH_REPLAY
                      && c2_q.cause != RPL_TXN;
  assign rerun_o[1] = c3_q.valid && c3_q.replay && c3_q.wr_kind == LWR_RETRY && !c3_q.missed;

  always_comb begin
    c2_d          = '0;
    c2_d.valid    = c1_q.valid;
    c2_d.replay   = c1_q.replay;
    c2_d.kill     = c1_q.kill || (sq_valid_i && sq_mask_i[c1_q.lq_id]);
    c2_d.lq_id    = c1_q.lq_id;
    c2_d.thread   = c1_q.thread;
    c2_d.addr     = c1_q.addr;
    c2_d.size     = c1_q.size;
    c2_d.txn      = c1_q.txn;
    c2_d.susp     = c1_q.susp;
    c2_d.nonspec  = c1_q.nonspec;
    c2_d.uncached = c1_q.uncached;
    c2_d.pc       = c1_q.pc;
    c2_d.exec_txn = c1_exec_txn;
    c2_d.no_txn   = c1_q.txn && !c1_active && !c1_aborting && !c1_q.replay;
    c2_d.way      = tag_rsp_i.way;
    c2_d.line_p   = tag_rsp_i.state.p;
    c2_d.txn_sets = (line_sets(tag_rsp_i.state.r, tag_rsp_i.state.w, tag_rsp_i.state.owner)
                     | retired(ret_rset_i, c1_set, tag_rsp_i.way, txn_active))
                    & txn_active & ~txn_pulse;
    c2_d.smb_idx  = smb_match_i.idx;
    c2_d.w_line   = c1_w_line;
    c2_d.cause    = RPL_NONE;
    c2_d.err      = LDERR_NONE;
    c2_d.unsent   = c1_q.unsent;

    // Decision order: request errors, uncached, tag faults, transaction data, store buffer, hit
    if (misaligned(c1_q.addr[2:0], c1_q.size)) begin
      c2_d.path = PATH_ERROR;
      c2_d.err  = LDERR_MISALIGNED;
    end else if (c1_exec_txn && c1_q.uncached) begin
      c2_d.path = PATH_ERROR;
      c2_d.err  = LDERR_UNCACHEABLE;
    end else if (c1_from_buffer) begin
      c2_d.path = PATH_BUFFER;
    end else if (c1_q.uncached) begin
      c2_d.path  = c1_unc_smb ? PATH_REPLAY : PATH_MISS;
      c2_d.cause = c1_unc_smb ? RPL_SMB : RPL_NONE;
      // A table replay is sent only once its token is due, and holds the next store
      c2_d.unc_token = c1_q.replay ? unc_sent_i : unc_taken_i;
      c2_d.unc_park  = !c1_q.replay && !smb_match_i.overlap
                       && (unc_taken_i != unc_sent_i || unc_wait_i);
    end else if (tag_rsp_i.parity_err) begin
      c2_d.path  = PATH_REPLAY;
      c2_d.cause = RPL_TAG;
    end else if (tag_rsp_i.set_blocked) begin
      c2_d.path  = PATH_REPLAY;
      c2_d.cause = RPL_INSTALL;
    end else if (c1_txn_met) begin
      c2_d.path    = PATH_REPLAY;
      c2_d.cause   = RPL_TXN;
      c2_d.own_met = c1_own_met && !c1_q.declined;
      c2_d.sib_met = c1_sib_w && !c1_q.declined;
    end else if (smb_match_i.overlap && !smb_match_i.forward && !c1_q.holds_slot) begin
      c2_d.path  = PATH_REPLAY;
      c2_d.cause = RPL_SMB;
    end else if (!c1_hit) begin
      // A covered load on an absent line waits on the line's MSHR and forwards on replay
      c2_d.path = PATH_MISS;
    end else if (c1_forward) begin
      c2_d.path = PATH_FORWARD;
      c2_d.line = 1'b1;
    end else if (tag_rsp_i.state.poison) begin
      c2_d.path = PATH_ERROR;
      c2_d.err  = LDERR_POISON;
    end else if (bank_busy_i) begin
      c2_d.path  = PATH_REPLAY;
      c2_d.cause = RPL_BANK;
    end else begin
      c2_d.path = PATH_READ;
      c2_d.line = 1'b1;
    end

    c2_d.noticed  = c1_q.valid && c2_d.line && (c1_loss || c1_win);
    c2_d.ntc_sent = c1_q.valid && c1_hit && c1_loss;
    c2_d.win_ntc  = c1_q.valid && c2_d.line && c1_win;
  end

  // C2
  set_t             c2_set;
  logic             c2_loss;
  logic             c2_win;
  logic             c2_kill;
  logic [WordW-1:0] c2_raw;

  assign c2_set = c2_q.addr[OffW+SetW-1:OffW];
  always_comb begin
    c2_loss = loss_hit(s_loss_i, c2_set, c2_q.way, c2_q.thread)
              || loss_hit(m_loss_i, c2_set, c2_q.way, c2_q.thread);
    c2_loss = c2_loss || loss_hit(p_loss_i, c2_set, c2_q.way, c2_q.thread);
    c2_loss = c2_loss || |(c2_w_line & txn_abort);
    c2_win  = win_hit(sib_win_i, c2_set, c2_q.way, c2_q.thread);
  end
  assign c2_kill = c2_q.kill || (sq_valid_i && sq_mask_i[c2_q.lq_id]);

  assign miss_go_o = c2_q.valid && !c2_kill && c2_q.path == PATH_MISS && !c2_q.unc_park;
  assign smb_rd_idx_o = c2_q.smb_idx;
  assign smb_rd_word_o = c2_q.addr[OffW-2-:WordSelW];

  always_comb begin
    unique case (c2_q.path)
      PATH_FORWARD: c2_raw = smb_rd_data_i;
      PATH_BUFFER:  c2_raw = fb_rd_rsp_i.data;
      default:      c2_raw = rd_rsp_i.data;
    endcase
  end

  always_comb begin
    c3_d          = '0;
    c3_d.valid    = c2_q.valid;
    c3_d.replay   = c2_q.replay;
    c3_d.kill     = c2_kill;
    c3_d.lq_id    = c2_q.lq_id;
    c3_d.thread   = c2_q.thread;
    c3_d.addr     = c2_q.addr;
    c3_d.size     = c2_q.size;
    c3_d.txn      = c2_q.txn;
    c3_d.susp     = c2_q.susp;
    c3_d.nonspec  = c2_q.nonspec;
    c3_d.uncached = c2_q.uncached;
    c3_d.pc       = c2_q.pc;
    c3_d.exec_txn = c2_q.exec_txn;
    c3_d.no_txn   = c2_q.no_txn;
    c3_d.own_met  = c2_q.own_met;
    c3_d.sib_met  = c2_q.sib_met;
    c3_d.line     = c2_q.line;
    c3_d.way      = c2_q.way;
    c3_d.line_p   = c2_q.line_p;
    c3_d.txn_sets = (c2_q.txn_sets | retired(ret_rset_i, c2_set, c2_q.way, txn_active))
                    & txn_active & ~txn_pulse;
    c3_d.w_line   = c2_w_line & ~txn_pulse;
    c3_d.data     = align_word(c2_raw, c2_q.addr[2:0], c2_q.size);
    c3_d.kind     = LD_HIT;
    c3_d.cause    = RPL_NONE;
    c3_d.err      = LDERR_NONE;
    c3_d.wr_kind  = LWR_EXEC;
    c3_d.unsent   = c2_q.unsent;
    c3_d.unc_park = c2_q.unc_park;
    c3_d.unc_token = c2_q.unc_token;

    unique case (c2_q.path)
      PATH_ERROR: begin
        c3_d.kind    = LD_ERROR;
        c3_d.err     = c2_q.err;
        c3_d.wr_kind = LWR_DONE;
      end
      PATH_REPLAY: begin
        // A table replay that met data it may not see goes back to the core, which holds a
        // MISS for it, so the entry is freed
        c3_d.kind    = LD_REPLAY;
        c3_d.cause   = c2_q.cause;
        c3_d.wr_kind = LWR_KEEP;
        if (c2_q.replay) c3_d.wr_kind = (c2_q.cause == RPL_TXN) ? LWR_FREE : LWR_RETRY;
      end
      PATH_READ: begin
        if (rd_rsp_i.ue) begin
          c3_d.kind        = LD_ERROR;
          c3_d.err         = LDERR_UNCORR;
          c3_d.wr_kind     = LWR_DONE;
          c3_d.line        = 1'b0;
          c3_d.poison_line = 1'b1;
        end else begin
          c3_d.ce = rd_rsp_i.ce;
        end
      end
      PATH_BUFFER: begin
        c3_d.wr_kind = LWR_DONE;
        if (fb_rd_rsp_i.poison) begin
          c3_d.kind = LD_ERROR;
          c3_d.err  = LDERR_POISON;
        end
      end
      PATH_MISS: begin
        c3_d.kind = LD_MISS;
        unique case (miss_rsp_i.result)
          MISS_ALLOC, MISS_MERGE: begin
            // A merged MSHR may finish in this very cycle. A done pulse next to an allocation
            // belongs to the entry's previous miss.
            if (miss_rsp_i.result == MISS_MERGE && mshr_done_i.valid
                && mshr_done_i.mshr == miss_rsp_i.mshr) begin
              c3_d.wr_kind = LWR_WAIT_SLOT;
              c3_d.wait_id = MshrIdW'(mshr_done_i.slot);
            end else begin
              c3_d.wr_kind = LWR_WAIT_MSHR;
              c3_d.wait_id = miss_rsp_i.mshr;
            end
          end
          MISS_FILLING: begin
            c3_d.wr_kind = LWR_WAIT_SLOT;
            c3_d.wait_id = MshrIdW'(miss_rsp_i.slot);
          end
          MISS_MERGE_FULL: begin
            c3_d.kind  = LD_REPLAY;
            c3_d.cause = RPL_MERGE_FULL;
          end
          MISS_WB_WAIT: begin
            c3_d.kind  = LD_REPLAY;
            c3_d.cause = RPL_WB;
          end
          default: begin
            c3_d.kind  = LD_REPLAY;
            c3_d.cause = RPL_MSHR_FULL;
          end
        endcase
        if (c3_d.kind == LD_REPLAY) begin
          c3_d.wr_kind = c2_q.replay ? LWR_RETRY : LWR_KEEP;
          c3_d.missed  = c2_q.replay;
        end
        // An uncached load keeps its token until it is sent
        if (c2_q.unc_park || (c2_q.unsent && c3_d.kind == LD_REPLAY)) begin
          c3_d.kind    = LD_MISS;
          c3_d.cause   = RPL_NONE;
          c3_d.wr_kind = LWR_WAIT_UNC;
          c3_d.wait_id = MshrIdW'(c2_q.unc_token);
        end
      end
      default: ;  // PATH_FORWARD
    endcase

    c3_d.noticed  = c2_q.noticed || (c2_q.valid && c3_d.line && (c2_loss || c2_win));
    c3_d.ntc_sent = c2_q.ntc_sent || (c2_q.valid && c2_q.line && c2_loss);
    c3_d.win_ntc  = c2_q.win_ntc || (c2_q.valid && c3_d.line && c2_win);
  end

  // C3
  set_t c3_set;
  logic c3_live;
  logic c3_loss;
  logic c3_win;
  logic c3_win_ntc;
  logic c3_noticed;
  logic c3_txn_met;
  logic c1_live;
  thread_mask_t c3_uncorr_sets;

  assign c3_set = c3_q.addr[OffW+SetW-1:OffW];
  assign c3_live    = c3_q.valid && !c3_q.kill && !(sq_valid_i && sq_mask_i[c3_q.lq_id])
                      && !(c3_q.replay && replay_stale_i);
  always_comb begin
    c3_loss = loss_hit(s_loss_i, c3_set, c3_q.way, c3_q.thread)
              || loss_hit(m_loss_i, c3_set, c3_q.way, c3_q.thread);
    c3_loss = c3_loss || loss_hit(p_loss_i, c3_set, c3_q.way, c3_q.thread);
    c3_loss = c3_loss || |(c3_w_line & txn_abort);
    c3_win  = win_hit(sib_win_i, c3_set, c3_q.way, c3_q.thread);
  end
  assign c3_noticed = c3_q.noticed || (c3_q.valid && c3_q.line && (c3_loss || c3_win));
  assign c3_win_ntc = c3_q.valid && c3_q.line && (c3_q.win_ntc || c3_win) && !c3_q.ntc_sent;
  assign c3_txn_met = c3_q.kind == LD_REPLAY && c3_q.cause == RPL_TXN;

  // A retire of the line in the cycle of the error is ordered first
  assign c3_uncorr_sets = (c3_q.valid && c3_q.poison_line)
                          ? (c3_q.txn_sets | retired(ret_rset_i, c3_set, c3_q.way, txn_active))
                            & txn_active
                          : '0;

  // The both-flags check is made against the state of C1, like the other flag checks
  assign c1_live = c1_q.valid && !c1_q.replay && !c1_q.kill
                   && !(sq_valid_i && sq_mask_i[c1_q.lq_id]);

  // The core already holds a MISS for a table replay, which answers only with data, an error or
  // RPL_TXN
  assign rsp_valid_o = c3_live && !c3_q.ce
                       && (!c3_q.replay || c3_q.kind == LD_HIT || c3_q.kind == LD_ERROR
                           || c3_txn_met);
  assign rsp_o.lq_id = c3_q.lq_id;
  assign rsp_o.kind = c3_q.kind;
  assign rsp_o.replay = c3_q.cause;
  assign rsp_o.err = c3_q.err;
  assign rsp_o.data = c3_q.data;

  assign ltt_wr_o.valid = c3_live;
  assign ltt_wr_o.replay = c3_q.replay;
  assign ltt_wr_o.kind = c3_q.wr_kind;
  assign ltt_wr_o.lq_id = c3_q.lq_id;
  assign ltt_wr_o.thread = c3_q.thread;
  assign ltt_wr_o.addr = c3_q.addr;
  assign ltt_wr_o.size = c3_q.size;
  assign ltt_wr_o.txn = c3_q.txn;
  assign ltt_wr_o.susp = c3_q.susp;
  assign ltt_wr_o.nonspec = c3_q.nonspec;
  assign ltt_wr_o.uncached = c3_q.uncached;
  assign ltt_wr_o.exec_txn = c3_q.exec_txn;
  assign ltt_wr_o.way = c3_q.way;
  assign ltt_wr_o.noticed = c3_noticed;
  assign ltt_wr_o.wait_id = c3_q.wait_id;
  assign ltt_wr_o.missed = c3_q.missed;
  assign ltt_wr_o.w_line = c3_w_line & ~txn_pulse;

  assign pclr_o.valid = c3_live && c3_q.kind == LD_HIT && c3_q.line && c3_q.line_p;
  assign pclr_o.set = c3_set;
  assign pclr_o.way = c3_q.way;

  // The array error stays whether or not the load survives
  assign poison_o.valid = c3_q.valid && c3_q.poison_line;
  assign poison_o.set = c3_set;
  assign poison_o.way = c3_q.way;

  assign scrub_o.valid = c3_live && c3_q.ce;
  assign scrub_o.line = c3_q.addr[PaW-1:OffW];
  assign scrub_o.way = c3_q.way;
  assign scrub_o.half = c3_q.addr[OffW-1];

  // Every first issue of a cached core load trains, whatever its answer, so the prefetcher sees
  // the program order even while the MSHRs are full. Uncached loads never train, because a
  // prefetch near them could read device memory.
  assign train_o.valid = c3_live && !c3_q.replay && first_i && !c3_q.uncached
                         && (c3_q.kind == LD_HIT || c3_q.kind == LD_MISS || c3_q.kind == LD_REPLAY);
  assign train_o.pc = c3_q.pc;
  assign train_o.line = c3_q.addr[PaW-1:OffW];
  assign train_o.miss = c3_q.kind == LD_MISS;
  assign train_o.txn = c3_q.exec_txn;
  assign train_o.thread = c3_q.thread;

  // TRANSACTION EVENTS
  // Each goes to the load's own thread, except the conflict with the other thread's W line,
  // which goes to the owner, and the uncorrectable error, which goes to every thread whose read
  // or write set holds the line. The epochs are added by the caller. Every request also sets
  // this pipe's bit in its mask, so the two pipes' requests stay apart for the stale count once
  // the caller merges them. The both-flags request comes from the C1 load.
  always_comb begin
    for (int t = 0; t < NumThreads; t++) begin
      logic own;
      own                         = c3_q.thread == thread_t'(t);
      txn_ev_o[t]                 = '0;
      txn_ev_o[t].no_txn_access   = own && c3_live && c3_q.no_txn;
      txn_ev_o[t].uncacheable     = own && c3_live && c3_q.err == LDERR_UNCACHEABLE;
      txn_ev_o[t].uncorr          = (own && c3_live && c3_q.exec_txn && c3_q.err == LDERR_UNCORR)
                                    || c3_uncorr_sets[t];
      txn_ev_o[t].poison          = own && c3_live && c3_q.exec_txn && c3_q.err == LDERR_POISON;
      txn_ev_o[t].susp_conflict   = own && c3_live && c3_txn_met && c3_q.own_met && c3_q.nonspec;
      txn_ev_o[t].susp_txn        = c1_q.thread == thread_t'(t) && c1_live && c1_q.susp_txn;
      txn_ev_o[t].sib_conflict    = !own && c3_live && c3_txn_met && c3_q.sib_met && c3_q.nonspec;
      txn_ev_o[t].own_pipes[Port] = txn_ev_o[t].uncorr || txn_ev_o[t].poison
                                    || txn_ev_o[t].susp_conflict;
      txn_ev_o[t].sib_pipes[Port] = txn_ev_o[t].sib_conflict;
    end
  end

  // Table replays count only where the core sees them
  assign hit_ev_o = c3_live && !c3_q.replay && c3_q.kind == LD_HIT;
  assign miss_ev_o = c3_live && !c3_q.replay && c3_q.kind == LD_MISS;
  assign replay_ev_o = (c3_live && c3_q.kind == LD_REPLAY && (!c3_q.replay || c3_txn_met))
                       ? c3_q.cause : RPL_NONE;

  assign err_o.valid = c3_live && (c3_q.err == LDERR_MISALIGNED || c3_q.err == LDERR_UNCORR);
  assign err_o.cause = (c3_q.err == LDERR_UNCORR) ? ERR_ECC_UNCORR : ERR_LD_MISALIGNED;
  assign err_o.addr = (c3_q.err == LDERR_UNCORR) ? {c3_q.addr[PaW-1:OffW], {OffW{1'b0}}}
                                                 : c3_q.addr;
  assign err_o.thread = c3_q.thread;

  // IN-FLIGHT NOTICES
  // A load that read a line in a sibling drain window gets its notice in the cycle after its
  // response, on either lane, unless a loss has already noticed it on its way. A squashed load
  // gets none.
  always_comb begin
    ntc_mask_o = '0;
    if (c1_q.valid && c1_hit && c1_loss && !c2_d.kill) begin
      ntc_mask_o[c1_q.lq_id] = 1'b1;
    end
    if (c2_q.valid && c2_q.line && c2_loss && !c2_kill) begin
      ntc_mask_o[c2_q.lq_id] = 1'b1;
    end
    if (c3_live && c3_q.line && c3_loss) begin
      ntc_mask_o[c3_q.lq_id] = 1'b1;
    end
    if (c3_live && c3_win_ntc && !c3_q.ce) begin
      ntc_mask_o[c3_q.lq_id] = 1'b1;
    end
    if (cor_valid_o && c4_q.win_ntc) begin
      ntc_mask_o[c4_q.lq_id] = 1'b1;
    end
  end

  // SNOOPED LINE HELD
  // C1 to C3 loads that read the line a snoop finds present and are not squashed
  assign snp_held_o = (c1_q.valid && c2_d.line && !c2_d.kill
                       && snp_hit(snp_line_i, c1_set, tag_rsp_i.way))
                      || (c2_q.valid && c2_q.line && !c2_q.noticed && !c2_kill
                          && snp_hit(snp_line_i, c2_set, c2_q.way))
                      || (c3_live && c3_q.line && !c3_q.noticed
                          && snp_hit(snp_line_i, c3_set, c3_q.way));

  // UNCACHED ORDER
  // A table replay holds the next uncached store from its pick (C0) to its result, and a
  // core load from C2, as no store taken after its C1 can be sent before C2.
  assign unc_wait_o = (replay_i.valid && replay_i.unsent) || (c1_q.valid && c1_q.unsent)
                      || (c2_q.valid && (c2_q.unsent || c2_q.unc_park))
                      || (c3_q.valid && (c3_q.unsent || c3_q.unc_park));
  assign unc_hold_o = (replay_i.valid && replay_i.unsent) || (c1_q.valid && c1_q.unsent)
                      || (c2_q.valid && (c2_q.unsent
                                         || (c2_q.unc_park && c2_q.unc_token == unc_sent_i)))
                      || (c3_q.valid && (c3_q.unsent
                                         || (c3_q.unc_park && c3_q.unc_token == unc_sent_i)));

  // C4
  always_comb begin
    c4_d       = '0;
    c4_d.valid   = c3_live && c3_q.ce;
    c4_d.lq_id   = c3_q.lq_id;
    c4_d.data    = align_word(cor_data_i, c3_q.addr[2:0], c3_q.size);
    c4_d.win_ntc = c3_win_ntc && !c3_loss;
  end

  assign cor_valid_o = c4_q.valid && !(sq_valid_i && sq_mask_i[c4_q.lq_id]);
  assign cor_o.lq_id = c4_q.lq_id;
  assign cor_o.data  = c4_q.data;

  // STAGE REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s_loss_q <= '0;
      m_loss_q <= '0;
      sq_prev_q <= '0;
      c1_q <= '0;
      c2_q <= '0;
      c3_q <= '0;
      c4_q <= '0;
    end else begin
      s_loss_q <= s_loss_i;
      m_loss_q <= m_loss_i;
      sq_prev_q <= sq_valid_i ? sq_mask_i : '0;
      c1_q <= c1_d;
      c2_q <= c2_d;
      c3_q <= c3_d;
      c4_q <= c4_d;
    end
  end

  // ASSERTIONS
  `TN_ASSERT_NEVER(ReplayWhileReady_A, replay_i.valid && req_ready_o)
  `TN_ASSERT_NEVER(ReadyInReset_A, req_ready_o && !ready_en_i)
  `TN_ASSERT_KNOWN(RspValidKnown_A, rsp_valid_o)
  `TN_ASSERT_KNOWN(CorValidKnown_A, cor_valid_o)
  `TN_ASSERT_NEVER(GoWithoutReq_A, miss_go_o && !c2_q.valid)
  `TN_ASSERT_NEVER(RspAndCorrection_A, rsp_valid_o && c4_d.valid)
  `TN_ASSERT_NEVER(ReplayAnswersReplay_A,
                   rsp_valid_o && c3_q.replay && (rsp_o.kind == LD_MISS
                                                  || (rsp_o.kind == LD_REPLAY
                                                      && rsp_o.replay != RPL_TXN)))
  `TN_ASSERT(ReplayTxnFreesEntry_A,
             ltt_wr_o.valid && ltt_wr_o.replay && rsp_valid_o && rsp_o.kind == LD_REPLAY
             |-> ltt_wr_o.kind == LWR_FREE)
  `TN_ASSERT_NEVER(SibConflictOwnThread_A,
                   txn_ev_o[c3_q.thread].sib_conflict || txn_ev_o[~c3_q.thread].susp_conflict)
  // A load raises two requests, one against each thread, only from the suspended check
  `TN_ASSERT_NEVER(ErrorBesideSibling_A, txn_ev_o[~c3_q.thread].sib_conflict
                   && (txn_ev_o[c3_q.thread].uncorr || txn_ev_o[c3_q.thread].poison))
  `TN_ASSERT_INIT(PortInRange_A, Port < NumLdPorts)
  `TN_ASSERT_NEVER(MetOnlyWithTxnReplay_A, c2_q.valid && (c2_q.own_met || c2_q.sib_met)
                   && !(c2_q.path == PATH_REPLAY && c2_q.cause == RPL_TXN))
  `TN_ASSERT(WinNoticeWithHit_A,
             c3_live && c3_win_ntc && !c3_q.ce |-> rsp_valid_o && rsp_o.kind == LD_HIT)
  `TN_ASSERT(SibWinC3Noticed_A,
             c3_q.valid && c3_q.line && win_hit(sib_win_i, c3_set, c3_q.way, c3_q.thread)
             |-> c3_noticed)
  `TN_ASSERT(AbortC3Noticed_A,
             c3_q.valid && c3_q.line && |(c3_q.w_line & txn_abort) |-> c3_noticed)
  `TN_ASSERT_NEVER(NoticeKilled_A, |ntc_mask_o && sq_valid_i && |(ntc_mask_o & sq_mask_i))
  `TN_ASSERT_NEVER(BufferReadCached_A, fb_rd_req_o.valid && !c1_q.uncached)
  `TN_ASSERT_NEVER(UnsentIsUncached_A, c1_q.valid && c1_q.unsent && !(c1_q.replay && c1_q.uncached))
  `TN_ASSERT_NEVER(ParkedGoes_A, miss_go_o && c2_q.unc_park)
  `TN_ASSERT(ParkAnswersMiss_A,
             c3_live && c3_q.unc_park |-> rsp_valid_o && rsp_o.kind == LD_MISS)
  `TN_COVER(UncachedPark_C, c2_q.valid && c2_q.unc_park)
  `TN_COVER(UncachedParkBehindLoad_C, c1_q.valid && !c1_q.replay && c1_q.uncached
            && unc_taken_i == unc_sent_i && unc_wait_i)
  `TN_ASSERT(ReplayCauseOnlyOnReplay_A,
             rsp_valid_o |-> ((rsp_o.kind == LD_REPLAY) == (rsp_o.replay != RPL_NONE)))
  `TN_ASSERT_NEVER(SuspTxnStaysTxn_A, c1_q.valid && c1_q.susp && c1_q.txn)
  `TN_ASSERT_NEVER(HeldReplayStoreWait_A, c1_q.valid && c1_q.holds_slot && c2_d.cause == RPL_SMB)
  `TN_ASSERT(SuspNoTxnEntryHit_A,
             c1_q.valid && c1_q.susp && !c1_q.uncached && smb_match_i.txn_overlap
             |-> ##2 !(rsp_valid_o && rsp_o.kind == LD_HIT) ##1 !cor_valid_o)
  `TN_ASSERT_NEVER(UncachedTrains_A, train_o.valid && c3_q.uncached)
  `TN_ASSERT_NEVER(UncachedReplayTxn_A, c1_q.valid && c1_q.replay && c1_q.uncached && c1_q.exec_txn)
  `TN_COVER(RplTxnW_C, c1_q.valid && !c1_q.replay && c1_txn_w && !c1_q.nonspec
            && c2_d.cause == RPL_TXN)
  `TN_COVER(RplTxnWNonspec_C, c1_q.valid && !c1_q.replay && c1_txn_w && c1_q.nonspec
            && c2_d.cause == RPL_TXN)
  `TN_COVER(RplTxnSmb_C, c1_q.valid && !c1_q.replay && c1_txn_smb && !c1_txn_w && !c1_q.nonspec
            && c2_d.cause == RPL_TXN)
  `TN_COVER(RplTxnSmbNonspec_C, c1_q.valid && !c1_q.replay && c1_txn_smb && !c1_txn_w
            && c1_q.nonspec && c2_d.cause == RPL_TXN)
  `TN_COVER(RplTxnWaiting_C, c3_live && c3_q.replay && c3_txn_met)
  `TN_COVER(SibW_C, c1_q.valid && c1_sib_w && !c1_q.nonspec && c2_d.cause == RPL_TXN)
  `TN_COVER(SibWNonspec_C, c1_q.valid && c1_sib_w && c1_q.nonspec && c2_d.cause == RPL_TXN)
  `TN_COVER(SibWForwardable_C, c1_q.valid && c1_sib_w && smb_match_i.forward
            && c2_d.cause == RPL_TXN)
  `TN_COVER(SibWWaiting_C, c3_live && c3_q.replay && c3_q.sib_met)
  `TN_COVER(Declined_C, c3_live && c3_q.replay && c3_txn_met && !c3_q.own_met && !c3_q.sib_met)
  `TN_COVER(SibWinNotice_C, c1_q.valid && c1_hit && win_hit(sib_win_i, c1_set, tag_rsp_i.way,
                                                              c1_q.thread))
  `TN_COVER(SibWinTxn_C, c1_q.valid && !c1_q.replay && c1_win_txn && !c1_q.nonspec
            && c2_d.cause == RPL_TXN)
  `TN_COVER(SibWinTxnNonspec_C, c1_q.valid && !c1_q.replay && c1_win_txn && c1_q.nonspec
            && c2_d.cause == RPL_TXN)
  `TN_COVER(SibWinTxnWaiting_C, c1_q.valid && c1_q.replay && c1_win_txn && c2_d.cause == RPL_TXN)
  `TN_COVER(SibWinTxnOnW_C, c1_q.valid && c1_win_txn && c1_sib_w && c1_q.nonspec)
  `TN_COVER(SuspConflict_C, txn_ev_o[c3_q.thread].susp_conflict)
  `TN_COVER(SuspTxnLoad_C, txn_ev_o[c1_q.thread].susp_txn)
  `TN_COVER(CorrectionLane_C, cor_valid_o)
  `TN_COVER(WokenPastStore_C, c1_q.valid && c1_past_smb && !smb_match_i.oldest_covers)
  `TN_COVER(WokenOldestForward_C, c1_q.valid && c1_past_smb && smb_match_i.oldest_covers)
  `TN_COVER(Forward_C, c2_q.valid && c2_q.path == PATH_FORWARD)
  `TN_COVER(InflightNotice_C, |ntc_mask_o)
  `TN_COVER(AbortInflightNotice_C, c3_q.valid && c3_q.line && |(c3_q.w_line & txn_abort))

`ifndef TN_ASSERT_OFF
  // C1 met an open window of the other thread's transactional drain on the load's line. Marked
  // from the inputs alone and carried to C3 and C4, since the pipe never stalls.
  logic       c1_txn_window;
  logic [2:0] txn_window_q;  // C2, C3, C4
  logic [1:0] txn_window_w_q;  // C2, C3: the state read in C1 was already W of the other thread
  logic       c3_sib_conflict;

  always_comb begin
    c3_sib_conflict = 1'b0;
    for (int t = 0; t < NumThreads; t++) begin
      c3_sib_conflict = c3_sib_conflict || txn_ev_o[t].sib_conflict;
    end
  end

  always_comb begin
    c1_txn_window = 1'b0;
    for (int w = 0; w < SibWinDepth; w++) begin
      if (sib_win_txn_i[w] && sib_win_i[w].valid && sib_win_i[w].threads[c1_q.thread]
          && sib_win_i[w].set == c1_set && sib_win_i[w].way == tag_rsp_i.way) begin
        c1_txn_window = 1'b1;
      end
    end
    c1_txn_window = c1_txn_window && c1_q.valid && !c1_q.uncached && tag_rsp_i.hit;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      txn_window_q   <= '0;
      txn_window_w_q <= '0;
    end else begin
      txn_window_q   <= {txn_window_q[1:0], c1_txn_window};
      txn_window_w_q <= {txn_window_w_q[0], c1_txn_window && tag_rsp_i.state.w
                                            && tag_rsp_i.state.owner != c1_q.thread};
    end
  end

  `TN_ASSERT_NEVER(SibWinTxnHit_A, txn_window_q[1] && rsp_valid_o && rsp_o.kind == LD_HIT)
  `TN_ASSERT_NEVER(SibWinTxnCorrected_A, txn_window_q[2] && cor_valid_o)
  `TN_ASSERT_NEVER(SibWinTxnNotice_A, txn_window_q[1] && c3_win_ntc)
  `TN_ASSERT_NEVER(SibWinTxnAbort_A, txn_window_q[1] && !txn_window_w_q[1] && c3_sib_conflict)
  `TN_COVER(SibWinTxnAnswered_C, txn_window_q[1] && rsp_valid_o && rsp_o.kind == LD_REPLAY
            && rsp_o.replay == RPL_TXN)

  // Sets of the line read in C1, with no retire added, and the threads that have ended a
  // transaction since. A double-bit error in C3 on such a line must abort every thread whose
  // transaction held it all along.
  thread_mask_t [1:0] c1_sets_q;  // C2, C3
  thread_mask_t [1:0] ended_q;    // C2, C3

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c1_sets_q <= '0;
      ended_q   <= '0;
    end else begin
      c1_sets_q <= {c1_sets_q[0], c1_hit ? line_sets(tag_rsp_i.state.r, tag_rsp_i.state.w,
                                                      tag_rsp_i.state.owner)
                                         : thread_mask_t'(0)};
      ended_q   <= {ended_q[0] | txn_pulse | ~txn_active, txn_pulse | ~txn_active};
    end
  end

  for (genvar t = 0; t < NumThreads; t++) begin : g_uncorr_sets
    `TN_ASSERT(UncorrSetAborts_A,
               c3_q.valid && c3_q.poison_line && c1_sets_q[1][t] && !ended_q[1][t]
               && txn_i[t].active |-> txn_ev_o[t].uncorr && txn_ev_o[t].own_pipes[Port])
  end
  `TN_COVER(UncorrSibling_C, c3_q.valid && c3_q.poison_line && txn_ev_o[~c3_q.thread].uncorr)
  `TN_COVER(UncorrPlainOwn_C, c3_q.valid && c3_q.poison_line && !c3_q.exec_txn
            && txn_ev_o[c3_q.thread].uncorr)
  `TN_COVER(UncorrRetiredInFlight_C, c3_q.valid && c3_q.poison_line
            && (c3_uncorr_sets & ~c1_sets_q[1]) != '0)
`endif

endmodule
