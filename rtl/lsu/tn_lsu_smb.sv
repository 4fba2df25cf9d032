// Store merge buffer: in-order entries of one data row, ownership probes, drains and forwarding.
module tn_lsu_smb
  import tn_pkg::*;
  import tn_lsu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic ready_en_i,

    // STORE PORT
    input  logic         st_req_valid_i,
    output logic         st_req_ready_o,
    input  st_req_t      st_req_i,
    output thread_mask_t st_idle_o,

    // LOAD LOOKUPS
    input  smb_lookup_t [NumLdPorts-1:0]               lookup_i,
    output smb_match_t  [NumLdPorts-1:0]               match_o,
    input  logic        [NumLdPorts-1:0][  SmbIdW-1:0] rd_idx_i,
    input  logic        [NumLdPorts-1:0][WordSelW-1:0] rd_word_i,
    output logic        [NumLdPorts-1:0][   WordW-1:0] rd_data_o,

    // OWNERSHIP AND DRAINS
    output probe_req_t    own_probe_o,
    input  logic          own_probe_ready_i,
    input  own_rsp_t      own_rsp_i,
    input  mshr_done_t    mshr_done_i,
    input  own_done_t     own_done_i,
    input  logic          [NumMshr-1:0] own_live_i,
    input  slot_ev_t      slot_ready_i,
    output s_drain_req_t  drain_req_o,
    input  logic          drain_ready_i,
    input  s_drain_done_t drain_done_i,
    input  drain_halt_t   drain_halt_i,
    output drain_wr_t     txn_write_o,     // a transactional drain wrote its line
    output logic          unc_st_valid_o,
    output st_req_t       unc_st_o,
    input  logic          unc_st_ready_i,
    input  logic          unc_st_done_i,
    input  logic          unc_hold_i,     // an uncached load taken before the next store waits
    output logic [SmbIdW:0] unc_taken_o,  // uncached stores taken, modulo 2 * SmbDepth
    output logic [SmbIdW:0] unc_sent_o,   // uncached stores sent on unc_st_o

    // TRANSACTIONS AND STATUS
    input  thread_mask_t txn_active_i,
    input  thread_mask_t txn_aborting_i,
    input  thread_mask_t txn_abort_i,
    output thread_mask_t txn_busy_o,
    output logic         no_txn_o,
    output logic         uncacheable_o,
    output logic         susp_txn_o,
    output logic         accept_o,
    output err_rep_t     err_o
);

  `include "tn_assert.svh"

  localparam int unsigned CountW = SmbIdW + 1;
  localparam int unsigned WordBytes = WordW / 8;
  /* verilator lint_off UNUSEDPARAM */  // read by the assertions
  localparam int unsigned MaxInFlight = 6;  // S0 to S5 behind an answer in S6
  /* verilator lint_on UNUSEDPARAM */

  smb_entry_t [SmbDepth-1:0] entry_d, entry_q;
  logic [SmbIdW-1:0] head_d, head_q;
  logic [SmbIdW-1:0] send_d, send_q;  // oldest entry without a drain in flight
  logic [SmbIdW-1:0] tail_d, tail_q;
  logic [CountW-1:0] count_d, count_q;
  logic [CountW-1:0] flight_d, flight_q;  // entries from head_q to send_q
  logic epoch_d, epoch_q;

  // Youngest entry of each thread, valid while that entry is still held by the thread
  logic [NumThreads-1:0][SmbIdW-1:0] young_d, young_q;

  logic       [SmbIdW-1:0] youngest;
  logic       [SmbIdW-1:0] merge_idx;
  /* verilator lint_off UNUSEDSIGNAL */  // only some fields of these entry views are read
  smb_entry_t              head_entry;
  smb_entry_t              send_entry;
  smb_entry_t              young_entry;
  /* verilator lint_on UNUSEDSIGNAL */

  assign youngest    = tail_q - SmbIdW'(1);
  assign merge_idx   = young_q[st_req_i.thread];
  assign head_entry  = entry_q[head_q];
  assign send_entry  = entry_q[send_q];
  assign young_entry = entry_q[merge_idx];

  // LOAD LOOKUPS
  // An uncached load never forwards and is ordered behind the uncached stores by unc_taken_o,
  // so only cached entries count as its overlaps.
  // Lookups skip the transactional entries of a thread in its abort pulse cycle as well. The
  // entries are marked dead only in the cycle after, and a load must already see them dropped.
  logic [SmbDepth-1:0] unc_vec;
  logic [SmbDepth-1:0] txn_vec;
  logic [SmbDepth-1:0] visible_vec;

  always_comb begin
    for (int e = 0; e < SmbDepth; e++) begin
      unc_vec[e]     = entry_q[e].valid && entry_q[e].uncached;
      txn_vec[e]     = entry_q[e].txn;
      visible_vec[e] = entry_q[e].valid && !entry_q[e].dead
                       && !(entry_q[e].txn && txn_abort_i[entry_q[e].thread]);
    end
  end

  always_comb begin
    for (int p = 0; p < NumLdPorts; p++) begin
      logic [SmbDepth-1:0] overlap;
      logic [SmbDepth-1:0] covered;
      for (int e = 0; e < SmbDepth; e++) begin
        logic                 same_row;
        logic [BeatBytes-1:0] common;
        same_row = visible_vec[e] && entry_q[e].row == lookup_i[p].row
                   && entry_q[e].thread == lookup_i[p].thread;
        common = entry_q[e].mask & lookup_i[p].bytes;
        overlap[e] = lookup_i[p].valid && same_row && |common;
        covered[e]   = overlap[e] && common == lookup_i[p].bytes && !entry_q[e].uncached
                     && !lookup_i[p].uncached;
      end
      match_o[p].overlap = lookup_i[p].uncached ? |(overlap & ~unc_vec) : |overlap;
      match_o[p].forward = overlap != '0 && (overlap & (overlap - 1'b1)) == '0 && |covered;
      match_o[p].txn_overlap = |(overlap & txn_vec);
      match_o[p].idx     = '0;
      for (int k = SmbDepth - 1; k >= 0; k--) begin
        if (overlap[head_q+SmbIdW'(k)]) match_o[p].idx = head_q + SmbIdW'(k);
      end
      match_o[p].oldest_covers = covered[match_o[p].idx];
    end
  end

  always_comb begin
    for (int p = 0; p < NumLdPorts; p++) begin
      rd_data_o[p] = entry_q[rd_idx_i[p]].data[rd_word_i[p]*WordW+:WordW];
    end
  end

  // STORE CLASSIFICATION
  logic st_fire;
  logic st_bad;
  logic st_exec_txn;
  logic st_keep;
  logic st_merge;
  logic st_alloc;
  logic [BeatBytes-1:0] st_mask;
  logic [BeatW-1:0] st_data;
  logic young_offered;

  assign st_req_ready_o = ready_en_i && count_q != CountW'(SmbDepth);
  assign st_fire = st_req_valid_i && st_req_ready_o;
  assign st_bad = st_req_i.addr[2:0] != 3'd0 || st_req_i.be == '0;
  assign st_exec_txn = st_req_i.txn && txn_active_i[st_req_i.thread];

  // A store with both txn and susp is dropped and reported as that alone
  assign susp_txn_o = st_fire && !st_bad && st_req_i.txn && st_req_i.susp;
  assign no_txn_o = st_fire && !st_bad && st_req_i.txn && !st_req_i.susp
                    && !txn_active_i[st_req_i.thread] && !txn_aborting_i[st_req_i.thread];
  assign uncacheable_o = st_fire && !st_bad && st_exec_txn && !st_req_i.susp && st_req_i.uncached;
  assign st_keep = st_fire && !st_bad
                   && (!st_req_i.txn || (st_exec_txn && !st_req_i.susp && !st_req_i.uncached));

  assign st_mask = BeatBytes'(st_req_i.be) << {st_req_i.addr[ByteOffW-1:3], 3'b000};
  assign st_data = BeatW'(st_req_i.data) << {st_req_i.addr[ByteOffW-1:3], 6'b000000};

  // Merging into an offered entry would lose the new bytes if the offer is taken. A store merges
  // into its own thread's youngest entry even where the other thread has younger ones, so that
  // two threads storing at once do not split each other's rows.
  assign young_offered = merge_idx == send_q && (drain_req_o.valid || unc_st_valid_o);

  assign st_merge = st_keep && count_q != '0 && young_entry.valid && !young_entry.dead
                    && young_entry.thread == st_req_i.thread
                    && !young_entry.uncached && !st_req_i.uncached
                    && young_entry.row == st_req_i.addr[PaW-1:ByteOffW]
                    && young_entry.txn == st_exec_txn && young_entry.susp == st_req_i.susp
                    && !(young_entry.state inside {SMB_DRAINING, SMB_UNC_SENT})
                    && !young_offered;
  assign st_alloc = st_keep && !st_merge;
  assign accept_o = st_keep;

  assign err_o.valid = st_fire && st_bad;
  assign err_o.cause = ERR_ST_MISALIGNED;
  assign err_o.addr = st_req_i.addr;
  assign err_o.thread = st_req_i.thread;

  // OWNERSHIP PROBES
  logic [SmbDepth-1:0] probe_vec;
  logic [  SmbIdW-1:0] probe_idx;

  always_comb begin
    for (int e = 0; e < SmbDepth; e++) begin
      probe_vec[e] = entry_q[e].valid && !entry_q[e].dead && entry_q[e].state == SMB_PROBE;
    end
    probe_idx = '0;
    for (int e = SmbDepth - 1; e >= 0; e--) begin
      if (probe_vec[e]) probe_idx = SmbIdW'(e);
    end
  end

  assign own_probe_o.valid = |probe_vec;
  assign own_probe_o.line  = entry_q[probe_idx].row[RowTagW-1:1];
  assign own_probe_o.smb   = probe_idx;
  assign own_probe_o.txn   = entry_q[probe_idx].txn;
  assign own_probe_o.thread = entry_q[probe_idx].thread;

  // OWNERSHIP ANSWERS AND SHARED PROBES
  // An OWN_MSHR answer that names an MSHR which has already reported its completion (an
  // Upgrade installed before the probe merged) would wait forever, so it probes again.
  logic                own_answer;
  own_result_e         own_result;
  logic [SmbDepth-1:0] share_lost;

  assign own_answer = own_rsp_i.valid && entry_q[own_rsp_i.smb].state == SMB_PROBING;

  always_comb begin
    own_result = own_rsp_i.result;
    if (own_rsp_i.result == OWN_MSHR && (own_live_i & mshr_onehot(own_rsp_i.mshr)) == '0
        && !(mshr_done_i.valid && mshr_done_i.mshr == own_rsp_i.mshr)) begin
      own_result = OWN_RETRY;
    end
  end

  // A sharer probes for itself when the entry it waits on will send no probe
  always_comb begin
    for (int e = 0; e < SmbDepth; e++) begin
      logic       [SmbIdW-1:0] target;
      smb_state_e              target_state;
      target        = entry_q[e].wait_id[SmbIdW-1:0];
      target_state  = entry_q[target].state;
      share_lost[e] = !entry_q[target].valid || !(target_state inside {SMB_PROBE, SMB_PROBING})
                    || (entry_q[target].dead && target_state == SMB_PROBE);
    end
  end

  // OFFER
  logic                head_live;
  logic                send_live;
  logic                halted;
  logic                head_pop;
  logic                answer;
  logic                rewind;
  logic [SmbDepth-1:0] behind_vec;
  logic [WordSelW-1:0] head_word;

  assign head_live = count_q != '0 && head_entry.valid;
  assign send_live = count_q != flight_q && send_entry.valid;
  assign halted    = drain_halt_i.valid && drain_halt_i.epoch == epoch_q;

  // Live transactional entries of the same thread younger than the one offered
  always_comb begin
    for (int e = 0; e < SmbDepth; e++) begin
      logic [SmbIdW-1:0] age;
      age           = SmbIdW'(e) - head_q;
      behind_vec[e] = entry_q[e].valid && entry_q[e].txn && !entry_q[e].dead
                    && entry_q[e].thread == send_entry.thread
                    && CountW'(age) > flight_q && CountW'(age) < count_q;
    end
  end

  assign drain_req_o.valid      = send_live && !send_entry.dead && !send_entry.uncached
                                  && send_entry.state == SMB_OWNED && !halted;
  assign drain_req_o.smb        = send_q;
  assign drain_req_o.line       = send_entry.row[RowTagW-1:1];
  assign drain_req_o.half       = send_entry.row[0];
  assign drain_req_o.data       = send_entry.data;
  assign drain_req_o.mask       = send_entry.mask;
  assign drain_req_o.txn        = send_entry.txn;
  assign drain_req_o.susp       = send_entry.susp;
  assign drain_req_o.txn_behind = |behind_vec;
  assign drain_req_o.epoch      = epoch_q;
  assign drain_req_o.thread     = send_entry.thread;

  // UNCACHED WRITE
  always_comb begin
    head_word = '0;
    for (int w = RowWords - 1; w >= 0; w--) begin
      if (|head_entry.mask[w*WordBytes+:WordBytes]) head_word = WordSelW'(w);
    end
  end

  assign unc_st_valid_o    = head_live && flight_q == '0 && head_entry.uncached
                             && head_entry.state == SMB_OWNED && !unc_hold_i;
  assign unc_st_o.addr     = {head_entry.row, head_word, 3'b000};
  assign unc_st_o.data     = head_entry.data[head_word*WordW+:WordW];
  assign unc_st_o.be       = head_entry.mask[head_word*WordBytes+:WordBytes];
  assign unc_st_o.txn      = 1'b0;
  assign unc_st_o.susp     = head_entry.susp;
  assign unc_st_o.uncached = 1'b1;
  assign unc_st_o.thread   = head_entry.thread;

  // UNCACHED ORDER
  // The count of uncached stores taken is the order token of an uncached load. The load goes
  // once the count sent reaches its token, and holds the next store until then.
  logic [CountW-1:0] unc_taken_q;
  logic [CountW-1:0] unc_sent_q;

  assign unc_taken_o = unc_taken_q;
  assign unc_sent_o  = unc_sent_q;

  // ANSWERS
  // Answers of the other epoch come from cancelled drains and are ignored.
  assign answer = drain_done_i.valid && drain_done_i.epoch == epoch_q;
  assign rewind = answer && drain_done_i.result inside {DRAIN_NOT_OWNED, DRAIN_RETRY};

  // The answer comes in S6, a cycle after the write. Only answers of the current epoch write,
  // because every drain behind a failed one is cancelled.
  assign txn_write_o.valid  = answer && drain_done_i.result == DRAIN_DONE
                              && entry_q[drain_done_i.smb].txn;
  assign txn_write_o.line   = entry_q[drain_done_i.smb].row[RowTagW-1:1];
  assign txn_write_o.thread = entry_q[drain_done_i.smb].thread;

  always_comb begin
    head_pop = 1'b0;
    if (head_live) begin
      if (answer && (drain_done_i.result inside {DRAIN_DONE, DRAIN_DROPPED} || head_entry.dead)) begin
        head_pop = 1'b1;
      end
      if (head_entry.uncached && head_entry.state == SMB_UNC_SENT && unc_st_done_i) begin
        head_pop = 1'b1;
      end
      // A dropped entry leaves once nothing is in flight for it
      if (head_entry.dead && flight_q == '0
          && !(head_entry.state inside {SMB_PROBING, SMB_DRAINING})) begin
        head_pop = 1'b1;
      end
    end
  end

  // An entry that waits on an MSHR follows its completion in the cycle it is reported: the last
  // beat of a fill moves the wait to the slot, and an installed Upgrade owns the line.
  function automatic smb_entry_t wait_on_mshr(smb_entry_t entry, logic [MshrIdW-1:0] mshr,
                                              mshr_done_t done, own_done_t own_done);
    smb_entry_t next;
    next = entry;
    if (done.valid && done.mshr == mshr) begin
      next.state   = SMB_WAIT_SLOT;
      next.wait_id = MshrIdW'(done.slot);
    end else if (own_done.valid && own_done.mshr == mshr) begin
      next.state = SMB_OWNED;
    end else begin
      next.state   = SMB_WAIT_MSHR;
      next.wait_id = mshr;
    end
    return next;
  endfunction

  // ENTRY UPDATE
  always_comb begin
    entry_d = entry_q;
    head_d  = head_q;
    tail_d  = tail_q;
    count_d = count_q;

    for (int e = 0; e < SmbDepth; e++) begin
      unique case (entry_q[e].state)
        SMB_WAIT_MSHR: begin
          entry_d[e] = wait_on_mshr(entry_d[e], entry_q[e].wait_id, mshr_done_i, own_done_i);
        end
        SMB_WAIT_SLOT: begin
          if (slot_ready_i.valid && slot_ready_i.slot == entry_q[e].wait_id[FbIdW-1:0]) begin
            entry_d[e].state = SMB_OWNED;
          end
        end
        SMB_SHARE: begin
          if (share_lost[e]) entry_d[e].state = SMB_PROBE;
        end
        default: ;
      endcase
      if (txn_abort_i[entry_q[e].thread] && entry_q[e].valid && entry_q[e].txn) begin
        entry_d[e].dead = 1'b1;
      end
    end

    if (own_probe_o.valid && own_probe_ready_i) entry_d[probe_idx].state = SMB_PROBING;

    // The answer goes to the entry that probed and to every entry sharing its probe
    for (int e = 0; e < SmbDepth; e++) begin
      if (own_answer && (SmbIdW'(e) == own_rsp_i.smb
                         || (entry_q[e].state == SMB_SHARE
                             && entry_q[e].wait_id == MshrIdW'(own_rsp_i.smb)))) begin
        unique case (own_result)
          OWN_HELD: entry_d[e].state = SMB_OWNED;
          OWN_MSHR: begin
            entry_d[e] = wait_on_mshr(entry_d[e], own_rsp_i.mshr, mshr_done_i, own_done_i);
          end
          default: begin
            if (SmbIdW'(e) == own_rsp_i.smb) entry_d[e].state = SMB_PROBE;
          end
        endcase
      end
    end

    if (unc_st_valid_o && unc_st_ready_i) entry_d[head_q].state = SMB_UNC_SENT;

    // A rewind sends every drain behind the failed one again, in order
    if (rewind) begin
      for (int e = 0; e < SmbDepth; e++) begin
        if (entry_q[e].state == SMB_DRAINING) entry_d[e].state = SMB_OWNED;
      end
      if (drain_done_i.result == DRAIN_NOT_OWNED) entry_d[head_q].state = SMB_PROBE;
    end

    if (head_pop) begin
      entry_d[head_q].valid = 1'b0;
      head_d                = head_q + SmbIdW'(1);
    end

    flight_d = flight_q + CountW'(drain_req_o.valid && drain_ready_i) - CountW'(answer);
    send_d   = send_q + SmbIdW'(drain_req_o.valid && drain_ready_i);
    epoch_d  = epoch_q ^ rewind;
    if (rewind) begin
      flight_d = '0;
      send_d   = head_d;
    end else if (head_pop && flight_q == '0) begin
      // A dead or uncached head leaves with nothing in flight, so both pointers move
      send_d = head_d;
    end
    if (drain_req_o.valid && drain_ready_i) entry_d[send_q].state = SMB_DRAINING;

    if (st_merge) begin
      entry_d[merge_idx].mask = young_entry.mask | st_mask;
      for (int b = 0; b < BeatBytes; b++) begin
        if (st_mask[b]) entry_d[merge_idx].data[b*8+:8] = st_data[b*8+:8];
      end
    end

    if (st_alloc) begin
      smb_entry_t fresh;
      fresh          = '0;
      fresh.valid    = 1'b1;
      fresh.thread   = st_req_i.thread;
      fresh.row      = st_req_i.addr[PaW-1:ByteOffW];
      fresh.data     = st_data;
      fresh.mask     = st_mask;
      fresh.txn      = st_exec_txn;
      fresh.susp     = st_req_i.susp;
      fresh.uncached = st_req_i.uncached;
      fresh.state    = SMB_PROBE;
      if (st_req_i.uncached) begin
        fresh.state = SMB_OWNED;
      end else if (count_q != '0 && entry_d[youngest].valid && !entry_d[youngest].dead
                   && !entry_d[youngest].uncached
                   && entry_d[youngest].row[RowTagW-1:1] == st_req_i.addr[PaW-1:OffW]) begin
        // The line is already asked for. Its state is taken after this cycle's events, so
        // that a completion or answer reported now is not missed.
        unique case (entry_d[youngest].state)
          SMB_OWNED, SMB_DRAINING: fresh.state = SMB_OWNED;
          SMB_WAIT_MSHR, SMB_WAIT_SLOT, SMB_SHARE: begin
            fresh.state   = entry_d[youngest].state;
            fresh.wait_id = entry_d[youngest].wait_id;
          end
          SMB_PROBE, SMB_PROBING: begin
            fresh.state   = SMB_SHARE;
            fresh.wait_id = MshrIdW'(youngest);
          end
          default: ;
        endcase
      end
      entry_d[tail_q] = fresh;
      tail_d          = tail_q + SmbIdW'(1);
    end

    count_d = count_q + CountW'(st_alloc) - CountW'(head_pop);
  end

  always_comb begin
    young_d = young_q;
    if (st_alloc) young_d[st_req_i.thread] = tail_q;
  end

  // OWNERSHIP MISSES PER THREAD
  // An ownership MSHR is marked with the thread of every entry that waits on it, and the mark
  // stays while the MSHR is live, because a dropped entry can leave before its miss ends.
  logic [NumMshr-1:0][NumThreads-1:0] own_thread_d, own_thread_q;

  always_comb begin
    for (int m = 0; m < NumMshr; m++) begin
      own_thread_d[m] = own_live_i[m] ? own_thread_q[m] : '0;
      for (int e = 0; e < SmbDepth; e++) begin
        if (own_live_i[m] && entry_q[e].valid && entry_q[e].state == SMB_WAIT_MSHR
            && entry_q[e].wait_id == MshrIdW'(m)) begin
          own_thread_d[m][entry_q[e].thread] = 1'b1;
        end
      end
    end
  end

  // STATUS
  thread_mask_t has_entry;
  thread_mask_t own_miss;

  always_comb begin
    txn_busy_o = '0;
    has_entry  = '0;
    own_miss   = '0;
    for (int e = 0; e < SmbDepth; e++) begin
      if (entry_q[e].valid) has_entry[entry_q[e].thread] = 1'b1;
      if (entry_q[e].valid && entry_q[e].txn
          && (!entry_q[e].dead || entry_q[e].state == SMB_DRAINING)) begin
        txn_busy_o[entry_q[e].thread] = 1'b1;
      end
    end
    for (int m = 0; m < NumMshr; m++) begin
      if (own_live_i[m]) own_miss = own_miss | own_thread_q[m];
    end
  end

  assign st_idle_o = ~has_entry & ~own_miss;

  // STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q      <= '0;
      young_q      <= '0;
      own_thread_q <= '0;
      head_q       <= '0;
      send_q       <= '0;
      tail_q       <= '0;
      count_q      <= '0;
      flight_q     <= '0;
      epoch_q      <= 1'b0;
      unc_taken_q  <= '0;
      unc_sent_q   <= '0;
    end else begin
      entry_q      <= entry_d;
      young_q      <= young_d;
      own_thread_q <= own_thread_d;
      head_q       <= head_d;
      send_q       <= send_d;
      tail_q       <= tail_d;
      count_q      <= count_d;
      flight_q     <= flight_d;
      epoch_q      <= epoch_d;
      unc_taken_q  <= unc_taken_q + CountW'(st_alloc && st_req_i.uncached);
      unc_sent_q   <= unc_sent_q + CountW'(unc_st_valid_o && unc_st_ready_i);
    end
  end

  // ASSERTIONS
  `TN_ASSERT_NEVER(CountOverflow_A, count_q > CountW'(SmbDepth))
  `TN_ASSERT(HeadValid_A, count_q != '0 |-> entry_q[head_q].valid)
  `TN_ASSERT(AllocIntoFree_A, st_alloc |-> !entry_q[tail_q].valid)
  `TN_ASSERT(DrainDoneForDraining_A, answer |-> entry_q[drain_done_i.smb].state == SMB_DRAINING)
  `TN_ASSERT(DrainDoneIsHead_A, answer |-> drain_done_i.smb == head_q && flight_q != '0)
  `TN_ASSERT(DrainStable_A,
             drain_req_o.valid && !drain_ready_i && !txn_abort_i |=>
             halted || (drain_req_o.valid && $stable(drain_req_o.data)))
  `TN_ASSERT_NEVER(TakeAtRewind_A, rewind && drain_req_o.valid && drain_ready_i)
  `TN_ASSERT(InFlightBound_A, flight_q <= CountW'(MaxInFlight) && flight_q <= count_q)
  `TN_ASSERT_NEVER(MergeInFlight_A, st_merge && young_entry.state == SMB_DRAINING)
  `TN_ASSERT_NEVER(MergeOffered_A, st_merge && drain_req_o.valid && drain_req_o.smb == merge_idx)
  `TN_ASSERT(SendFromHead_A, send_q == head_q + SmbIdW'(flight_q))
  `TN_ASSERT_NEVER(DrainingOutsideFlight_A,
                   drain_req_o.valid && send_entry.state == SMB_DRAINING)
  `TN_ASSERT_NEVER(UncachedWithFlight_A, unc_st_valid_o && flight_q != '0)
  `TN_ASSERT(EpochOnlyAtRewind_A, epoch_q != $past(epoch_q) |-> $past(rewind))
  `TN_ASSERT(ProbeRspForProbing_A, own_rsp_i.valid |-> entry_q[own_rsp_i.smb].state == SMB_PROBING)
  `TN_COVER(ShareProbe_C, st_alloc && entry_d[tail_q].state == SMB_SHARE)
  `TN_COVER(AnswerShared_C, own_answer && entry_q[youngest].state == SMB_SHARE
            && entry_q[youngest].wait_id == MshrIdW'(own_rsp_i.smb))
  for (genvar e = 0; e < SmbDepth; e++) begin : g_wait_checks
    `TN_ASSERT(WaitNamesLive_A,
               entry_q[e].valid && entry_q[e].state == SMB_WAIT_MSHR |->
               own_live_i[entry_q[e].wait_id]
               || (mshr_done_i.valid && mshr_done_i.mshr == entry_q[e].wait_id))
    `TN_ASSERT(LeaveAtCompletion_A,
               entry_q[e].valid && entry_q[e].state == SMB_WAIT_MSHR
               && (mshr_done_i.valid && mshr_done_i.mshr == entry_q[e].wait_id
                   || own_done_i.valid && own_done_i.mshr == entry_q[e].wait_id)
               |=> entry_q[e].state != SMB_WAIT_MSHR)
    `TN_ASSERT(LeaveAtSlotReady_A,
               entry_q[e].valid && entry_q[e].state == SMB_WAIT_SLOT && slot_ready_i.valid
               && slot_ready_i.slot == entry_q[e].wait_id[FbIdW-1:0]
               |=> entry_q[e].state == SMB_OWNED)
    `TN_ASSERT(ShareOlder_A,
               entry_q[e].valid && entry_q[e].state == SMB_SHARE |->
               SmbIdW'(SmbIdW'(e) - head_q) > SmbIdW'(entry_q[e].wait_id[SmbIdW-1:0] - head_q))
  end
  `TN_COVER(StaleMshrAnswer_C, own_answer && own_result != own_rsp_i.result)
  `TN_ASSERT_NEVER(UncachedDoneIdle_A,
                   unc_st_done_i && !(head_live && head_entry.state == SMB_UNC_SENT))
  `TN_ASSERT_NEVER(TxnUncachedEntry_A, st_alloc && st_exec_txn && st_req_i.uncached)
  `TN_ASSERT_NEVER(UncachedMerge_A, st_merge && st_req_i.uncached)
  `TN_COVER(UncachedHeld_C, unc_hold_i && head_live && head_entry.uncached
            && head_entry.state == SMB_OWNED && flight_q == '0)
  for (genvar t = 0; t < NumThreads; t++) begin : g_thread_checks
    `TN_ASSERT(IdleEmpty_A, st_idle_o[t] |-> !txn_busy_o[t])
    `TN_ASSERT(IdleNoEntry_A, st_idle_o[t] |-> !has_entry[t])
  end
  `TN_ASSERT_NEVER(TxnAndSuspEntry_A, st_alloc && st_req_i.txn && st_req_i.susp)
  `TN_COVER(Merge_C, st_merge)
  `TN_COVER(MergePastOther_C, st_merge && merge_idx != youngest)
  `TN_COVER(BothThreads_C, has_entry == '1)
  `TN_COVER(OtherThreadMissKeepsBusy_C, has_entry == '0 && own_miss != '0 && st_idle_o != '0)

`ifndef TN_ASSERT_OFF
  // Uncached entries not yet sent
  logic [SmbDepth-1:0] unc_unsent;

  always_comb begin
    for (int e = 0; e < SmbDepth; e++) begin
      unc_unsent[e] = unc_vec[e] && entry_q[e].state != SMB_UNC_SENT;
    end
  end

  `TN_ASSERT(UncachedUnsentCount_A, unc_taken_q - unc_sent_q == CountW'($countones(unc_unsent)))

  // THREAD CHECKS
  // A merge goes into the youngest entry of the store's own thread, an entry never changes its
  // thread while it is held, and every live ownership miss belongs to a thread or to a probe
  // still waiting for its answer.
  logic [SmbDepth-1:0] younger_own;
  logic [SmbDepth-1:0] probing;

  always_comb begin
    for (int e = 0; e < SmbDepth; e++) begin
      younger_own[e] = entry_q[e].valid && entry_q[e].thread == st_req_i.thread
                     && SmbIdW'(SmbIdW'(e) - head_q) > SmbIdW'(merge_idx - head_q);
      probing[e] = entry_q[e].valid && entry_q[e].state inside {SMB_PROBING, SMB_WAIT_MSHR};
    end
  end

  `TN_ASSERT(MergeOwnThread_A, st_merge |-> young_entry.thread == st_req_i.thread)
  `TN_ASSERT(MergeOwnYoungest_A, st_merge |-> younger_own == '0)
  for (genvar e = 0; e < SmbDepth; e++) begin : g_thread_keep
    `TN_ASSERT(ThreadKept_A,
               entry_q[e].valid && entry_d[e].valid && !(st_alloc && tail_q == SmbIdW'(e))
               |=> entry_q[e].thread == $past(entry_q[e].thread))
  end
  for (genvar m = 0; m < NumMshr; m++) begin : g_miss_checks
    `TN_ASSERT(OwnMissAttributed_A, own_live_i[m] |-> own_thread_q[m] != '0 || probing != '0)
  end
`endif
  `TN_COVER(SuspTxnStore_C, susp_txn_o)
  `TN_COVER(SuspDrain_C, drain_req_o.valid && drain_ready_i && drain_req_o.susp)
  `TN_COVER(Full_C, count_q == CountW'(SmbDepth))
  `TN_COVER(AbortDrop_C, txn_abort_i && txn_busy_o)
  `TN_COVER(SeveralInFlight_C, flight_q >= CountW'(3))
  `TN_COVER(Rewind_C, rewind && flight_q > CountW'(1))
  `TN_COVER(StaleAnswer_C, drain_done_i.valid && !answer)

endmodule
