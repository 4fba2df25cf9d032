// Unit testbench of the read-set tracking states, the clear and the snoop mark check.
module tn_conflict_tb;
  import tn_pkg::*;
  import tn_sig_pkg::*;

  // Records and some outputs are read only in part
  /* verilator lint_off UNUSEDSIGNAL */
  // Every compared value is widened to the 64 bits of expect_eq
  /* verilator lint_off WIDTHEXPAND */

  localparam int unsigned Cycles = 40000;
  localparam int unsigned NumEntries = 16;
  localparam int unsigned NumLines = 64;
  localparam int unsigned BankBits = 512;
  localparam line_addr_t LineBase = 42'h1A2_3450_0000;

  logic clk;
  logic rst_n;

  initial begin
    clk   = 1'b0;
    rst_n = 1'b0;
    forever #5 clk = ~clk;
  end

  // DUT
  sig_req_t                         sig_s_req;
  s_snp_check_t                     snp_check;
  logic                             snp_held;
  snp_verdict_t                     snp_verdict;
  sig_req_t                         sig_m_req;
  thread_mask_t                     sig_m_hit;
  evict_t                           evict;
  thread_mask_t                     cap_req;
  logic                             cap_sibling;
  txn_state_t    [NumThreads-1:0]   txn;
  abort_req_t    [NumThreads-1:0]   snp_abort;
  abort_req_t    [NumThreads-1:0]   cap_abort;
  logic                             evict_upgrade;
  cfg_t                             cfg;
  thread_mask_t                     wb_mark_alloc;
  thread_mask_t                     wb_held;
  thread_mask_t                     rs_clear_req;
  logic                             rs_clear_gnt;
  logic                             rs_clear_ack;
  thread_mask_t                     rs_track;
  thread_mask_t                     rs_track_next;
  thread_mask_t                     track_next_q;     // rs_track_next_o at the last edge
  thread_mask_t                     rs_idle;
  logic                             clear_busy;
  rs_state_e     [NumThreads-1:0]   rs_state;
  ev_vec_t                          ev;

  tn_conflict u_conflict (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .sig_s_req_i    (sig_s_req),
      .snp_check_i    (snp_check),
      .snp_held_i     (snp_held),
      .snp_verdict_o  (snp_verdict),
      .sig_m_req_i    (sig_m_req),
      .sig_m_hit_o    (sig_m_hit),
      .evict_i        (evict),
      .cap_req_i      (cap_req),
      .cap_sibling_i  (cap_sibling),
      .txn_i          (txn),
      .snp_abort_o    (snp_abort),
      .cap_abort_o    (cap_abort),
      .evict_upgrade_i(evict_upgrade),
      .cfg_i          (cfg),
      .wb_mark_alloc_i(wb_mark_alloc),
      .wb_held_i      (wb_held),
      .rs_clear_req_o (rs_clear_req),
      .rs_clear_gnt_i (rs_clear_gnt),
      .rs_clear_ack_i (rs_clear_ack),
      .rs_track_o     (rs_track),
      .rs_track_next_o(rs_track_next),
      .rs_idle_o      (rs_idle),
      .clear_busy_o   (clear_busy),
      .rs_state_o     (rs_state),
      .ev_o           (ev)
  );

  // CHECKING
  int unsigned cycle;
  int unsigned checks;
  int unsigned errors;
  string       first_error;

  function automatic void expect_eq(string what, longint unsigned got, longint unsigned want);
    checks++;
    if (got != want) begin
      errors++;
      if (first_error == "") begin
        first_error = $sformatf("cycle %0d: %s is 0x%0h, expected 0x%0h", cycle, what, got, want);
      end
      if (errors <= 20) begin
        $display("ERROR: cycle %0d: %s is 0x%0h, expected 0x%0h", cycle, what, got, want);
      end
    end
  endfunction

  // TRANSACTIONS
  // A thread begins, runs and ends by a decision, whose pulse comes in the next cycle.
  bit           active_q        [NumThreads];
  bit           pulse_q         [NumThreads];
  bit           begin_now       [NumThreads];
  bit           decide_now      [NumThreads];
  bit           commit_kind     [NumThreads];

  // ENTRIES
  // A notice or WriteBack entry holds the marks it was allocated with until its acknowledgement.
  typedef struct {
    bit           live;
    thread_mask_t held;
    int unsigned  free_at;
  } entry_t;

  entry_t       entries         [NumEntries];
  thread_mask_t held_q;

  // L2 ACKNOWLEDGEMENT OF THE CLEAR
  bit          clear_pending;
  int unsigned clear_ack_at;

  // REFERENCE MODEL
  // view is the state that every reader sees in the cycle, with the pending pulse applied.
  rs_state_e    view            [NumThreads];
  bit           model_txn       [NumThreads];
  bit           model_marked    [NumThreads];
  bit           fresh_wait      [NumThreads];  // entered CLEAR_WAIT by this cycle's pulse
  thread_mask_t model_clear;
  bit           sig_bits        [NumThreads][SigBanks][BankBits];
  line_addr_t   s_line_q;
  bit           line_held;  // tn_lsu's answer for this check, on snp_held_i in the next cycle

  // Expected registered events of the last cycle
  int unsigned  want_old_mark;
  int unsigned  want_sig_track;
  int unsigned  want_sig_insert;
  int unsigned  want_spec_safe;

  function automatic int unsigned bank_index(line_addr_t line, int unsigned bank);
    int unsigned index = 0;
    for (int unsigned bit_idx = 0; bit_idx < SigIdxW; bit_idx++) begin
      index |= int'(^(line & SigH3[bank][bit_idx])) << bit_idx;
    end
    return index;
  endfunction

  function automatic line_addr_t pick_line();
    return LineBase + line_addr_t'($urandom_range(NumLines - 1));
  endfunction

  function automatic bit tracking(int unsigned thread);
    return view[thread] == RS_TRACK;
  endfunction

  // STIMULUS
  task automatic drive_inputs();
    thread_mask_t marks_ok;
    line_state_t  state;
    int unsigned  owner;

    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      begin_now[thread]  = 1'b0;
      decide_now[thread] = 1'b0;
      if (!active_q[thread] && $urandom_range(99) < 12) begin
        begin_now[thread] = 1'b1;
      end else if (active_q[thread] && $urandom_range(99) < 6) begin
        decide_now[thread]  = 1'b1;
        commit_kind[thread] = 1'($urandom_range(1));
      end
      txn[thread]             = '0;
      txn[thread].active      = active_q[thread];
      txn[thread].commit_q    = pulse_q[thread] & commit_kind[thread];
      txn[thread].abort_q     = pulse_q[thread] & ~commit_kind[thread];
      txn[thread].outer_begin = begin_now[thread];
    end

    if ($urandom_range(99) < 3) begin
      cfg.rs_ext = ~cfg.rs_ext;
    end

    // Victims: marks only of threads that track, entries only for marked victims
    marks_ok      = '0;
    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      marks_ok[thread] = tracking(thread);
    end
    evict         = '0;
    evict_upgrade = 1'b0;
    wb_mark_alloc = '0;
    if ($urandom_range(99) < 25) begin
      evict.valid   = 1'b1;
      evict.line    = pick_line();
      evict.state.r = thread_mask_t'($urandom_range(3));
      if ($urandom_range(99) < 60 && (evict.state.r & ~marks_ok) == '0) begin
        evict.marks = evict.state.r;
      end
      evict_upgrade = evict.marks != '0 && $urandom_range(99) < 15;
      if (evict.marks != '0 && !evict_upgrade) begin
        for (int unsigned entry = 0; entry < NumEntries; entry++) begin
          if (!entries[entry].live) begin
            entries[entry] = '{live: 1'b1, held: evict.marks,
                               free_at: cycle + 1 + $urandom_range(60)};
            wb_mark_alloc  = evict.marks;
            break;
          end
        end
        if (wb_mark_alloc == '0) begin
          evict.marks = '0;  // no free entry, handled as a victim that is not marked
        end
      end
    end
    wb_held = held_q;

    // Snoop in S1, hashed in S0 of the cycle before
    snp_check = '0;
    snp_held  = line_held;
    line_held = 1'b0;
    if ($urandom_range(99) < 60) begin
      state       = '0;
      state.p     = 1'($urandom_range(1));
      state.r     = thread_mask_t'($urandom_range(3));
      if ($urandom_range(99) < 20) begin
        owner       = $urandom_range(1);
        state.w     = 1'b1;
        state.owner = thread_t'(owner);
        state.r[1 - owner] = 1'b0;
      end
      if ($urandom_range(99) < 30) begin
        state.r = '0;
        state.w = 1'b0;
      end
      snp_check.valid       = 1'b1;
      snp_check.slot        = 4'b0001 << $urandom_range(SnpQDepth - 1);
      snp_check.op          = snp_op_e'($urandom_range(1));
      snp_check.evict       = snp_check.op == SNP_INVALID && $urandom_range(99) < 30;
      snp_check.line        = s_line_q;
      snp_check.present     = 1'($urandom_range(1));
      snp_check.state       = snp_check.present ? state : '0;
      snp_check.marks       = thread_mask_t'($urandom_range(3));
      snp_check.entry_marks = $urandom_range(99) < 30 ? thread_mask_t'($urandom_range(3)) : '0;
      line_held = snp_check.present && $urandom_range(99) < 20;
    end
    sig_s_req.valid = 1'b1;
    sig_s_req.line  = pick_line();
  endtask

  // The REQ arbiter takes a requested clear when it has a credit, the L2 answers it later
  task automatic drive_clear();
    rs_clear_gnt = rs_clear_req != '0 && $urandom_range(99) < 50;
    rs_clear_ack = clear_pending && cycle == clear_ack_at;
  endtask

  // CHECKS OF THE CYCLE
  task automatic check_outputs();
    thread_mask_t want_req;
    thread_mask_t want_abort;
    thread_mask_t want_mark;
    cause_e       want_cause  [NumThreads];
    bit           want_shared;
    bit           any_mark_hit;
    bit           spec_safe;
    bit           sig_hit;
    bit           r;
    bit           w;
    bit           hit;

    // Tracking state, as registered and as the readers see it
    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      expect_eq($sformatf("rs_track_o[%0d] with the pulse applied", thread),
                rs_track[thread] & ~pulse_q[thread], tracking(thread));
      expect_eq($sformatf("rs_track_next_o[%0d] of the last cycle", thread), track_next_q[thread],
                rs_track[thread]);
      if (!(pulse_q[thread] && rs_state[thread] == RS_TRACK)) begin
        expect_eq($sformatf("rs_state_o[%0d]", thread), rs_state[thread], view[thread]);
      end
      expect_eq($sformatf("rs_idle_o[%0d]", thread), rs_idle[thread], view[thread] == RS_IDLE);
    end
    expect_eq("clear_busy_o", clear_busy, model_clear != '0);

    want_req = '0;
    if (model_clear == '0) begin
      for (int unsigned thread = 0; thread < NumThreads; thread++) begin
        want_req[thread] = view[thread] == RS_CLEAR_WAIT && !fresh_wait[thread]
                           && !held_q[thread];
      end
    end
    expect_eq("rs_clear_req_o", rs_clear_req, want_req);

    // Snoop verdict from the tables of Conflicts and Snoop checks
    want_abort   = '0;
    want_mark    = '0;
    want_shared  = 1'b0;
    any_mark_hit = 1'b0;
    spec_safe    = 1'b0;
    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      want_cause[thread] = CAUSE_NONE;
      if (!snp_check.valid || !active_q[thread]) continue;
      r   = snp_check.present && snp_check.state.r[thread];
      w   = snp_check.present && snp_check.state.w && snp_check.state.owner == thread;
      hit = (snp_check.marks[thread] || snp_check.entry_marks[thread]) && tracking(thread);
      sig_hit = 1'b1;
      for (int unsigned bank = 0; bank < SigBanks; bank++) begin
        sig_hit &= sig_bits[thread][bank][bank_index(snp_check.line, bank)]
                   || (evict.valid && evict.state.r[thread]
                       && (evict.marks == '0 || evict_upgrade)
                       && bank_index(evict.line, bank) == bank_index(snp_check.line, bank));
      end
      sig_hit &= !snp_check.present;
      any_mark_hit |= hit;
      if (snp_check.op == SNP_SHARED) begin
        want_abort[thread] = w;
        want_cause[thread] = w ? CAUSE_CONFLICT : CAUSE_NONE;
        want_shared |= (!w && (r || sig_hit)) || hit;
      end else begin
        want_mark[thread] = hit;
        if (r || w || hit) begin
          want_abort[thread] = 1'b1;
          want_cause[thread] = snp_check.evict ? CAUSE_CAPACITY : CAUSE_CONFLICT;
        end else if (sig_hit) begin
          want_abort[thread] = 1'b1;
          want_cause[thread] = snp_check.evict ? CAUSE_CAPACITY : CAUSE_SIGNATURE;
        end
      end
    end
    if (snp_check.valid && (active_q[0] || active_q[1]) && snp_check.present
        && snp_check.state.r == '0 && !snp_check.state.w
        && (snp_check.state.p || line_held) && !any_mark_hit) begin
      spec_safe = 1'b1;
    end
    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      expect_eq($sformatf("snp_abort_o[%0d].valid", thread), snp_abort[thread].valid,
                want_abort[thread]);
      expect_eq($sformatf("snp_abort_o[%0d].cause", thread), snp_abort[thread].cause,
                want_cause[thread]);
      expect_eq($sformatf("snp_abort_o[%0d].mark", thread), snp_abort[thread].mark,
                want_mark[thread]);
    end
    expect_eq("snp_verdict_o.aborts", snp_verdict.aborts, want_abort);
    expect_eq("snp_verdict_o.answer_shared", snp_verdict.answer_shared, want_shared);

    // Events of the last cycle, then those of this one
    expect_eq("EV_RSX_OLD_MARK", ev[EV_RSX_OLD_MARK], want_old_mark);
    expect_eq("EV_RSX_SIG_TRACK", ev[EV_RSX_SIG_TRACK], want_sig_track);
    expect_eq("EV_SIG_INSERT", ev[EV_SIG_INSERT], want_sig_insert);
    expect_eq("EV_SNP_SPEC_SAFE", ev[EV_SNP_SPEC_SAFE], want_spec_safe);
    want_old_mark   = 0;
    want_sig_track  = 0;
    want_sig_insert = 0;
    want_spec_safe  = spec_safe;
    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      if (snp_check.valid && snp_check.marks[thread] && !tracking(thread)) begin
        want_old_mark = 1;
      end
      if (evict.valid && evict.state.r[thread] && active_q[thread] && !pulse_q[thread]
          && (evict.marks == '0 || evict_upgrade)) begin
        want_sig_insert++;
        want_sig_track += tracking(thread);
      end
    end
  endtask

  // MODEL STEP AT THE CLOCK EDGE
  task automatic step_model();
    rs_state_e    next_view    [NumThreads];
    bit           ack_taken;
    thread_mask_t next_clear;

    ack_taken  = rs_clear_ack;
    next_clear = model_clear;
    if (ack_taken) begin
      next_clear    = '0;
      clear_pending = 1'b0;
    end
    if (rs_clear_gnt) begin
      next_clear    = rs_clear_req;
      clear_pending = 1'b1;
      clear_ack_at  = cycle + 1 + $urandom_range(30);
    end

    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      bit marked_now;
      marked_now       = model_marked[thread] || wb_mark_alloc[thread];
      next_view[thread] = view[thread];
      fresh_wait[thread] = 1'b0;

      // The thread leaves TRACK in the cycle after its decision
      if (decide_now[thread] && view[thread] == RS_TRACK) begin
        next_view[thread]  = marked_now ? RS_CLEAR_WAIT : RS_IDLE;
        fresh_wait[thread] = marked_now;
      end
      if (begin_now[thread] && view[thread] == RS_IDLE && cfg.rs_ext) begin
        next_view[thread] = RS_TRACK;
      end
      if (rs_clear_gnt && rs_clear_req[thread]) begin
        next_view[thread] = RS_CLEAR_SENT;
      end
      if (ack_taken && model_clear[thread]) begin
        if (begin_now[thread]) begin
          next_view[thread] = cfg.rs_ext ? RS_TRACK : RS_IDLE;
        end else if (active_q[thread] && !decide_now[thread] && model_txn[thread]) begin
          next_view[thread] = RS_TRACK;
        end else begin
          next_view[thread] = RS_IDLE;
        end
      end

      if (begin_now[thread]) begin
        model_txn[thread] = cfg.rs_ext;
      end
      model_marked[thread] = marked_now && !(next_view[thread] == RS_TRACK
                                             && view[thread] != RS_TRACK);
      if (wb_mark_alloc[thread]) begin
        model_marked[thread] = 1'b1;
      end
    end

    // Signatures: a pulse clears, which wins over an insert in its cycle
    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      if (pulse_q[thread]) begin
        for (int unsigned bank = 0; bank < SigBanks; bank++) begin
          for (int unsigned index = 0; index < BankBits; index++) begin
            sig_bits[thread][bank][index] = 1'b0;
          end
        end
      end else if (evict.valid && evict.state.r[thread] && active_q[thread]
                   && (evict.marks == '0 || evict_upgrade)) begin
        for (int unsigned bank = 0; bank < SigBanks; bank++) begin
          sig_bits[thread][bank][bank_index(evict.line, bank)] = 1'b1;
        end
      end
    end
    s_line_q = sig_s_req.line;

    // Entries that the L2 acknowledges in this cycle are gone from the next
    held_q = '0;
    for (int unsigned entry = 0; entry < NumEntries; entry++) begin
      if (entries[entry].live && entries[entry].free_at <= cycle) begin
        entries[entry].live = 1'b0;
      end
      if (entries[entry].live) begin
        held_q |= entries[entry].held;
      end
    end

    // Transactions
    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      pulse_q[thread] = decide_now[thread];
      if (begin_now[thread]) begin
        active_q[thread] = 1'b1;
      end
      if (decide_now[thread]) begin
        active_q[thread] = 1'b0;
      end
      view[thread] = next_view[thread];
    end
    model_clear = next_clear;
  endtask

  // RUN
  int unsigned seed;
  int unsigned seen_sent_to_track;
  int unsigned seen_mark_aborts;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    sig_m_req   = '0;
    cap_req     = '0;
    cap_sibling = 1'b0;
    cfg         = '0;
    cfg.rs_ext  = 1'b1;
    snp_check   = '0;
    snp_held    = 1'b0;
    line_held   = 1'b0;
    sig_s_req   = '0;
    evict       = '0;
    evict_upgrade = 1'b0;
    wb_mark_alloc = '0;
    wb_held     = '0;
    rs_clear_gnt = 1'b0;
    rs_clear_ack = 1'b0;
    txn         = '0;
    held_q      = '0;
    model_clear = '0;
    s_line_q    = '0;
    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      active_q[thread]     = 1'b0;
      pulse_q[thread]      = 1'b0;
      view[thread]         = RS_IDLE;
      model_txn[thread]    = 1'b0;
      model_marked[thread] = 1'b0;
      fresh_wait[thread]   = 1'b0;
      for (int unsigned bank = 0; bank < SigBanks; bank++) begin
        for (int unsigned index = 0; index < BankBits; index++) begin
          sig_bits[thread][bank][index] = 1'b0;
        end
      end
    end
    for (int unsigned entry = 0; entry < NumEntries; entry++) begin
      entries[entry] = '{live: 1'b0, held: '0, free_at: 0};
    end

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    #1;
    track_next_q = rs_track_next;

    for (cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk);
      drive_inputs();
      #1;
      drive_clear();
      #1;
      check_outputs();
      for (int unsigned thread = 0; thread < NumThreads; thread++) begin
        seen_sent_to_track += rs_clear_ack && view[thread] == RS_CLEAR_SENT
                              && active_q[thread] && model_txn[thread] && !decide_now[thread];
        seen_mark_aborts   += snp_abort[thread].mark;
      end
      track_next_q = rs_track_next;
      step_model();
    end

    $display("%0d checks, %0d clears back to TRACK, %0d mark aborts", checks,
             seen_sent_to_track, seen_mark_aborts);
    if (errors == 0 && seen_sent_to_track > 0 && seen_mark_aborts > 0) begin
      $display("TEST PASSED");
    end else if (errors == 0) begin
      $display("TEST FAILED: the run reached no clear back to TRACK or no mark abort");
    end else begin
      $display("TEST FAILED: %0d mismatches in %0d checks, first at %s", errors, checks,
               first_error);
    end
    $finish;
  end

  /* verilator lint_on WIDTHEXPAND */
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
