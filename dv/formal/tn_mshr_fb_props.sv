// Fill buffer slot and RDAT credit properties, bound into every tn_mshr_fb.
`include "tn_assert.svh"

module tn_mshr_fb_props
  import tn_pkg::*;
(
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic [FbDepth-1:0]    free_o,
    input line_addr_t [FbDepth-1:0] line_o,
    input line_query_t           m_query_i,
    input logic                  m_owed_o,
    input logic                  take_i,
    input logic [FbIdW-1:0]      take_slot_i,
    input logic                  conv_i,
    input logic [FbIdW-1:0]      conv_slot_i,
    input logic                  upg_inst_valid_i,
    input inst_req_t             upg_inst_i,
    input inst_req_t             inst_req_o,
    input logic                  inst_ready_i,
    input inst_done_t            inst_done_i,
    input evict_t                evict_i,
    input slot_ev_t              slot_ready_o,
    input slot_ev_t              slot_done_i,
    input logic                  slot_free_o,
    input logic                  srsp_valid_o,
    input fab_srsp_t             srsp_o,
    input logic                  srsp_from_upg_q,
    input logic [FbIdW-1:0]      srsp_slot_q,
    input logic [NumLdPorts-1:0] join_i,
    input logic [NumLdPorts-1:0][FbIdW-1:0] join_slot_i,
    input logic [NumLdPorts-1:0] join_promote_i,
    input thread_t [NumLdPorts-1:0] join_thread_i,
    input logic [FbDepth-1:0]    slot_prefetch_o,
    input logic                  conv_uncached_i,
    input thread_mask_t          conv_rs_bit_i,
    input logic                  wr_i,
    input logic [FbIdW-1:0]      wr_slot_i,
    input thread_mask_t          wr_marks_i,
    input logic                  split_o,
    input thread_mask_t          pulse_i,
    input logic                  upg_ack_valid_i,
    input fab_srsp_t             upg_ack_i
);

  localparam int unsigned OwedW = $clog2(FbDepth + 1) + 2;

  // SLOTS TAKEN
  // A slot is taken by the first beat of a response and must be free then. It frees once,
  // after its line was converted.
  logic [FbDepth-1:0] free_prev_q;
  logic [FbDepth-1:0] taken_q;
  logic [FbDepth-1:0] converted_q;
  logic               take_busy;
  logic [FbDepth-1:0] freed;
  logic [FbDepth-1:0] freed_early;

  assign take_busy = take_i && !free_o[take_slot_i];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_prev_q <= '1;
      taken_q     <= '0;
      converted_q <= '0;
    end else begin
      free_prev_q <= free_o;
      for (int s = 0; s < FbDepth; s++) begin
        if (freed[s]) begin
          taken_q[s]     <= 1'b0;
          converted_q[s] <= 1'b0;
        end
        if (take_i && take_slot_i == FbIdW'(s)) taken_q[s] <= 1'b1;
        if (conv_i && conv_slot_i == FbIdW'(s)) converted_q[s] <= 1'b1;
      end
    end
  end

  always_comb begin
    for (int s = 0; s < FbDepth; s++) begin
      freed[s]       = free_o[s] && !free_prev_q[s];
      freed_early[s] = freed[s] && !(taken_q[s] && converted_q[s]);
    end
  end

  // RDAT CREDITS
  // A slot that frees in one cycle is free in the next, where its credit pulse has been seen.
  // The balance counts freed slots against pulses. It must never go below zero, and a pulse
  // must go out in every cycle that still owes one.
  logic                    pulse_prev_q;
  logic signed [OwedW-1:0] owed_q;
  logic signed [OwedW-1:0] owed;
  logic [OwedW-1:0]        slots_freed;

  always_comb begin
    slots_freed = '0;
    for (int s = 0; s < FbDepth; s++) begin
      slots_freed = slots_freed + OwedW'(freed[s]);
    end
    owed = owed_q + $signed(slots_freed) - $signed(OwedW'(pulse_prev_q));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pulse_prev_q <= 1'b0;
      owed_q       <= '0;
    end else begin
      pulse_prev_q <= slot_free_o;
      owed_q       <= owed;
    end
  end

  // DECLINED FILLS
  // The acknowledgement of a demand fill declined for the other thread's W ways must say that
  // it was not installed. The covers follow such a fill to its slot_ready_o.
  logic [FbDepth-1:0] declined_q;
  logic               declined_now;
  logic               declined_ack_installed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      declined_q <= '0;
    end else begin
      for (int s = 0; s < FbDepth; s++) begin
        if (freed[s]) declined_q[s] <= 1'b0;
      end
      if (inst_done_i.valid && inst_done_i.kind == INST_FILL && inst_done_i.sib_declined) begin
        declined_q[inst_done_i.slot] <= 1'b1;
      end
    end
  end

  assign declined_now = declined_q[slot_ready_o.slot]
                     || (inst_done_i.valid && inst_done_i.kind == INST_FILL
                         && inst_done_i.sib_declined && inst_done_i.slot == slot_ready_o.slot);
  assign declined_ack_installed = srsp_valid_o && !srsp_from_upg_q && declined_q[srsp_slot_q]
                               && srsp_o.installed;

  // THREAD OF AN INSTALLING FILL
  // M1 chooses the victim for the thread that the install request carried. Once the request
  // is taken, the slot stays a prefetch unless a load of that thread promotes it.
  logic    [FbDepth-1:0] inst_open_q;
  thread_t [FbDepth-1:0] inst_thread_q;
  thread_t [FbDepth-1:0] inst_thread;
  logic    [FbDepth-1:0] own_promote;
  logic    [FbDepth-1:0] own_promote_q;
  logic    [FbDepth-1:0] other_join;
  logic    [FbDepth-1:0] prefetch_q;
  logic                  promoted_by_other;

  always_comb begin
    for (int s = 0; s < FbDepth; s++) begin
      inst_thread[s] = inst_thread_q[s];
    end
    if (inst_req_o.valid && inst_ready_i && inst_req_o.kind == INST_FILL) begin
      inst_thread[inst_req_o.slot] = inst_req_o.thread;
    end
    own_promote = '0;
    other_join  = '0;
    for (int p = 0; p < NumLdPorts; p++) begin
      if (join_i[p] && join_promote_i[p]) begin
        if (join_thread_i[p] == inst_thread[join_slot_i[p]]) begin
          own_promote[join_slot_i[p]] = 1'b1;
        end else begin
          other_join[join_slot_i[p]] = 1'b1;
        end
      end
    end
    promoted_by_other = 1'b0;
    for (int s = 0; s < FbDepth; s++) begin
      if (inst_open_q[s] && prefetch_q[s] && !slot_prefetch_o[s] && !own_promote_q[s]) begin
        promoted_by_other = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inst_open_q   <= '0;
      inst_thread_q <= '0;
      own_promote_q <= '0;
      prefetch_q    <= '0;
    end else begin
      inst_thread_q <= inst_thread;
      own_promote_q <= own_promote;
      prefetch_q    <= slot_prefetch_o;
      if (inst_done_i.valid && inst_done_i.kind == INST_FILL) begin
        inst_open_q[inst_done_i.slot] <= 1'b0;
      end
      if (inst_req_o.valid && inst_ready_i && inst_req_o.kind == INST_FILL) begin
        inst_open_q[inst_req_o.slot] <= 1'b1;
      end
    end
  end

  // MARKS AND RS_BIT OF EACH SLOT
  // The first beat's marks are kept unless the last beat's differ. rs_bit comes only from the
  // MSHR at the last beat and then loses each pulsing thread.
  thread_mask_t [FbDepth-1:0] first_marks_q;
  thread_mask_t [FbDepth-1:0] inst_marks_q;
  thread_mask_t [FbDepth-1:0] rs_bit_q;
  logic                       split_expected;
  logic                       inst_marks_wrong;
  logic                       inst_rs_bit_wrong;
  logic                       victim_marks_stray;

  assign split_expected = conv_i && !conv_uncached_i && (wr_marks_i != first_marks_q[conv_slot_i]);
  assign inst_marks_wrong = inst_req_o.valid
                         && (inst_req_o.kind == INST_FILL ? inst_req_o.marks != inst_marks_q[inst_req_o.slot]
                                                          : inst_req_o.marks != '0);
  assign inst_rs_bit_wrong = inst_req_o.valid
                          && (inst_req_o.kind == INST_FILL
                              ? inst_req_o.rs_bit != (rs_bit_q[inst_req_o.slot] & ~pulse_i)
                              : inst_req_o.rs_bit != '0);
  assign victim_marks_stray = srsp_valid_o && srsp_o.victim_marks != '0
                           && (!srsp_o.victim_valid || srsp_from_upg_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_marks_q <= '0;
      inst_marks_q  <= '0;
      rs_bit_q      <= '0;
    end else begin
      for (int s = 0; s < FbDepth; s++) rs_bit_q[s] <= rs_bit_q[s] & ~pulse_i;
      if (take_i && wr_i && wr_slot_i == take_slot_i) first_marks_q[take_slot_i] <= wr_marks_i;
      if (conv_i) begin
        inst_marks_q[conv_slot_i] <= (conv_uncached_i || split_expected) ? '0
                                     : first_marks_q[conv_slot_i];
        rs_bit_q[conv_slot_i]     <= conv_rs_bit_i;
      end
    end
  end

  // SIMULATION
  `TN_ASSERT_NEVER(SplitWrong, split_o != split_expected)
  `TN_ASSERT_NEVER(InstMarksWrong, inst_marks_wrong)
  `TN_ASSERT_NEVER(InstRsBitWrong, inst_rs_bit_wrong)
  `TN_ASSERT_NEVER(VictimMarksStray, victim_marks_stray)
  `TN_ASSERT_NEVER(InstallingPromotedByOther, promoted_by_other)
  `TN_ASSERT_NEVER(DeclinedAckInstalled, declined_ack_installed)
  `TN_ASSERT_NEVER(SlotTakenBusy, take_busy)
  `TN_ASSERT_NEVER(SlotFreedEarly, freed_early != '0)
  `TN_ASSERT_NEVER(CreditTwice, owed < 0)
  `TN_ASSERT_NEVER(CreditLate, owed > 0 && !slot_free_o)
  `TN_COVER(DeclinedQueued, slot_ready_o.valid && declined_q[slot_ready_o.slot])

  // OWED ACKNOWLEDGEMENTS
  // A slot owes its acknowledgement from the install of its line until it frees. The tag unit
  // evicts no such line, and no install of the set of the M1 victim ends while M1 asks.
  logic [FbDepth-1:0] ack_owed_q;
  logic               evict_owed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_owed_q <= '0;
    end else begin
      for (int s = 0; s < FbDepth; s++) begin
        if (free_o[s]) ack_owed_q[s] <= 1'b0;
        if (inst_done_i.valid && inst_done_i.kind == INST_FILL && inst_done_i.installed
            && inst_done_i.slot == FbIdW'(s)) begin
          ack_owed_q[s] <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    evict_owed = 1'b0;
    for (int s = 0; s < FbDepth; s++) begin
      if (evict_i.valid && ack_owed_q[s] && !free_o[s] && evict_i.line == line_o[s]) begin
        evict_owed = 1'b1;
      end
    end
  end

  // The answer to the M1 query is the search of the next cycle's slots
  line_query_t query_q;
  logic        answer_q;
  logic        owed_now;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      query_q  <= '0;
      answer_q <= 1'b0;
    end else begin
      query_q  <= m_query_i;
      answer_q <= m_owed_o;
    end
  end

  always_comb begin
    owed_now = 1'b0;
    for (int s = 0; s < FbDepth; s++) begin
      if (ack_owed_q[s] && !free_o[s] && line_o[s] == query_q.line) owed_now = 1'b1;
    end
  end

  `TN_ASSERT_NEVER(OwedAnswerRight, query_q.valid && answer_q != owed_now)
  `TN_COVER(OwedAnswerReached, query_q.valid && answer_q)

  // PROOF
`ifdef FORMAL
  logic init_q = 1'b1;

  always @(posedge clk_i) init_q <= 1'b0;

  always @(*) begin
    if (init_q) assume (!rst_ni);
  end

  // The MSHR table takes a free slot, converts it after its last beat and hands over only
  // Upgrade installs of its own. The tag unit ends
  // each install that it took once, and evicts only for a fill that it is installing. The
  // load unit ends the replays of a slot once, after slot_ready_o.
  logic [FbDepth-1:0] beats_q;
  logic [FbDepth-1:0] installing_q;
  logic [FbDepth-1:0] armed_q;
  logic               inst_take;

  assign inst_take = inst_req_o.valid && inst_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beats_q      <= '0;
      installing_q <= '0;
      armed_q      <= '0;
    end else begin
      if (take_i) beats_q[take_slot_i] <= 1'b1;
      if (conv_i) beats_q[conv_slot_i] <= 1'b0;
      if (inst_done_i.valid && inst_done_i.kind == INST_FILL) begin
        installing_q[inst_done_i.slot] <= 1'b0;
      end
      if (inst_take && inst_req_o.kind == INST_FILL) installing_q[inst_req_o.slot] <= 1'b1;
      if (slot_done_i.valid) armed_q[slot_done_i.slot] <= 1'b0;
      if (slot_ready_o.valid) armed_q[slot_ready_o.slot] <= 1'b1;
    end
  end

  always @(*) begin
    if (rst_ni && !init_q) begin
      assume (!take_busy);
      assume (!(upg_inst_valid_i && upg_inst_i.kind != INST_UPGRADE));
      assume (!(upg_inst_valid_i && (upg_inst_i.marks != '0 || upg_inst_i.rs_bit != '0)));
      assume (!(upg_ack_valid_i && (upg_ack_i.victim_valid || upg_ack_i.victim_marks != '0)));
      assume (!(take_i && !(wr_i && wr_slot_i == take_slot_i)));
      assume (!(conv_i && conv_uncached_i && !take_i));
      assume (!(conv_i && !conv_uncached_i && take_i));
      assume (!(conv_i && !(wr_i && wr_slot_i == conv_slot_i)));
      assume (!(conv_i && !beats_q[conv_slot_i] && !(take_i && take_slot_i == conv_slot_i)));
      assume (!(inst_done_i.valid && inst_done_i.kind == INST_FILL
                && !installing_q[inst_done_i.slot]));
      assume (!(evict_i.valid && !installing_q[evict_i.slot]));
      assume (!evict_owed);
      assume (!(m_query_i.valid && inst_done_i.valid && inst_done_i.kind == INST_FILL
                && line_o[inst_done_i.slot] == m_query_i.line));
      assume (!(slot_done_i.valid && !armed_q[slot_done_i.slot]));
      assume (!(inst_done_i.valid && inst_done_i.sib_declined
                && (inst_done_i.kind != INST_FILL || inst_done_i.installed)));
    end
  end

  always @(*) begin
    if (rst_ni && !init_q) begin
      slot_freed_early : assert (freed_early == '0);
      credit_twice : assert (!(owed < 0));
      credit_late : assert (!(owed > 0 && !slot_free_o));
      declined_ack_not_installed : assert (!declined_ack_installed);
      installing_promoted_by_other : assert (!promoted_by_other);
      split_right : assert (split_o == split_expected);
      inst_marks_right : assert (!inst_marks_wrong);
      inst_rs_bit_right : assert (!inst_rs_bit_wrong);
      victim_marks_only_with_notice : assert (!victim_marks_stray);
      owed_answer_right : assert (!(query_q.valid && answer_q != owed_now));
    end
  end

  always @(*) begin
    if (rst_ni) begin
      slot_freed_reached : cover (freed[0]);
      two_owed_reached : cover (owed > 0);
      declined_freed : cover (freed[0] && declined_q[0]);
      declined_announced : cover (slot_ready_o.valid && declined_now);
      other_thread_joins_installing : cover ((other_join & inst_open_q & slot_prefetch_o) != '0);
      split_reached : cover (split_o);
      marked_install_reached : cover (inst_req_o.valid && inst_req_o.marks != '0
                                      && inst_req_o.rs_bit != '0);
      marked_notice_reached : cover (srsp_valid_o && srsp_o.victim_marks != '0);
      owed_answer_reached : cover (query_q.valid && answer_q);
    end
  end
`endif

endmodule

bind tn_mshr_fb tn_mshr_fb_props u_props (.*);
