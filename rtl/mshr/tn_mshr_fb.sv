// Fill buffer: line slots from the first beat to the fill acknowledgement.
module tn_mshr_fb
  import tn_pkg::*;
#(
    localparam int unsigned CountW = $clog2(MergeMax + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // BEATS AND CONVERSION
    output logic       [FbDepth-1:0] free_o,
    input  logic                     take_i,           // first beat reserves the slot
    input  logic       [  FbIdW-1:0] take_slot_i,
    input  logic                     wr_i,
    input  logic       [  FbIdW-1:0] wr_slot_i,
    input  logic                     wr_half_i,
    input  logic       [  BeatW-1:0] wr_data_i,
    input  logic                     conv_i,           // last beat: the MSHR hands over
    input  logic       [  FbIdW-1:0] conv_slot_i,
    input  line_addr_t               conv_line_i,
    input  mesi_e                    conv_mesi_i,
    input  logic                     conv_poison_i,
    input  logic                     conv_prefetch_i,
    input  logic                     conv_uncached_i,
    input  logic       [ CountW-1:0] conv_count_i,
    input  thread_t                  conv_thread_i,
    input  logic                     conv_sib_evict_i,
    input  thread_mask_t             conv_rs_bit_i,    // pulse already applied
    input  thread_mask_t             wr_marks_i,       // marks of the beat
    output logic                     split_o,          // last beat's marks differ from the first's

    // MISS CAM VIEW AND LOADS JOINING
    output logic       [   FbDepth-1:0]             hold_o,         // line visible to the CAM
    output line_addr_t [   FbDepth-1:0]             line_o,
    output logic       [   FbDepth-1:0]             join_ok_o,
    output logic       [   FbDepth-1:0]             promotable_o,
    output logic       [   FbDepth-1:0][CountW-1:0] count_o,
    input  logic       [NumLdPorts-1:0]             join_i,
    input  logic       [NumLdPorts-1:0][ FbIdW-1:0] join_slot_i,
    input  logic       [NumLdPorts-1:0]             join_promote_i,
    input  thread_t    [NumLdPorts-1:0]             join_thread_i,

    // INSTALL
    input  logic                     upg_inst_valid_i,
    input  inst_req_t                upg_inst_i,
    output logic                     upg_inst_take_o,
    output inst_req_t                inst_req_o,
    input  logic                     inst_ready_i,
    output logic       [FbDepth-1:0] slot_prefetch_o,
    // Upgrade outcomes and the installed way belong to the MSHR table and the tag unit
    /* verilator lint_off UNUSEDSIGNAL */
    input  inst_done_t               inst_done_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // The M pipe reads whole beats, so the word select is not used
    /* verilator lint_off UNUSEDSIGNAL */
    input  fb_rd_req_t               inst_rd_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic       [  BeatW-1:0] inst_rd_data_o,
    // Only the victim line and its state are recorded for the notice
    /* verilator lint_off UNUSEDSIGNAL */
    input  evict_t                   evict_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                     evict_upgrade_i,
    input  logic       [ NtcIdW-1:0] ntc_next_id_i,
    input  line_query_t              m_query_i,        // the victim line of M1
    output logic                     m_owed_o,         // its acknowledgement is owed next cycle

    // LOAD REPLAY
    output slot_ev_t                    slot_ready_o,
    input  slot_ev_t                    slot_done_i,
    output slot_ev_t                    slot_acked_o,    // the slot's acknowledgement has left
    input  fb_rd_req_t [NumLdPorts-1:0] fb_rd_req_i,
    output fb_rd_rsp_t [NumLdPorts-1:0] fb_rd_rsp_o,

    // FILL ACKNOWLEDGEMENT AND CREDITS
    input  logic      upg_ack_valid_i,
    input  fab_srsp_t upg_ack_i,
    output logic      upg_ack_take_o,
    output logic      upg_ack_sent_o,
    output logic      srsp_valid_o,
    output fab_srsp_t srsp_o,
    input  logic      srsp_ready_i,
    output logic      slot_free_o,

    // READ-SET EXTENSION
    input thread_mask_t                pulse_i,
    input thread_mask_t [NtcDepth-1:0] ntc_marks_i
);

  `include "tn_assert.svh"

  localparam int unsigned OwedW = $clog2(FbDepth + 1);

  typedef enum logic [2:0] {
    SL_FREE       = 3'd0,
    SL_BEATS      = 3'd1,
    SL_INST       = 3'd2,  // complete, install not yet requested
    SL_INSTALLING = 3'd3,
    SL_READY      = 3'd4,  // slot_ready_o not yet sent
    SL_REPLAY     = 3'd5,  // waiting loads replaying
    SL_ACK        = 3'd6,
    SL_ACK_OUT    = 3'd7   // acknowledgement in the SRSP register
  } slot_phase_e;

  typedef struct packed {
    slot_phase_e       phase;
    line_addr_t        line;
    mesi_e             mesi;
    logic              poison;
    logic              prefetch;
    logic              uncached;
    logic [CountW-1:0] count;
    logic              installed;
    logic              keep_sharer;
    thread_t           thread;
    logic              sib_evict;
    logic              vic_valid;
    line_addr_t        vic_line;
    logic [NtcIdW-1:0] vic_id;
    thread_mask_t      marks;   // of the first beat, cleared when the beats differ
    thread_mask_t      rs_bit;
  } slot_t;

  slot_t                       slot_q          [FbDepth];
  slot_t                       slot_d          [FbDepth];
  logic       [     BeatW-1:0] data_q          [FbDepth] [2];

  logic       [   FbDepth-1:0] promote;
  thread_t    [   FbDepth-1:0] promote_thread;
  /* verilator lint_off UNUSEDSIGNAL */  // read by the cover only
  logic       [NumLdPorts-1:0] cross_join;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [   FbDepth-1:0] inst_done_hit;
  logic       [   FbDepth-1:0] inst_req_vec;
  logic       [   FbDepth-1:0] ready_req_vec;
  logic       [   FbDepth-1:0] ack_req_vec;
  logic       [   FbDepth-1:0] inst_gnt;
  logic       [   FbDepth-1:0] ready_gnt;
  logic       [   FbDepth-1:0] ack_gnt;
  thread_mask_t                conv_marks;

  logic                        inst_valid_q;
  inst_req_t                   inst_q;
  logic                        inst_load;
  logic                        inst_from_slot;
  logic                        inst_slot_req;
  logic                        inst_conv_req;
  logic                        inst_direct;
  logic       [     FbIdW-1:0] inst_slot;

  slot_ev_t                    ready_q;
  logic                        ready_load;
  logic                        ready_direct;
  logic       [     FbIdW-1:0] ready_slot;

  logic                        srsp_valid_q;
  fab_srsp_t                   srsp_q;
  logic                        srsp_from_upg_q;
  logic       [     FbIdW-1:0] srsp_slot_q;
  logic                        srsp_load;
  logic                        srsp_from_slot;
  logic       [     FbIdW-1:0] ack_slot;
  logic                        srsp_fire;
  logic                        ack_done_now;
  logic                        ack_slot_req;

  logic                        free_by_ack;
  logic                        free_by_done;
  logic       [     OwedW-1:0] owed_q;

  fb_rd_rsp_t [NumLdPorts-1:0] rd_rsp_q;

  // SLOT VIEW
  always_comb begin
    for (int s = 0; s < FbDepth; s++) begin
      free_o[s] = (slot_q[s].phase == SL_FREE);
      hold_o[s] = (slot_q[s].phase >= SL_INST) && !slot_q[s].uncached;
      line_o[s] = slot_q[s].line;
      inst_done_hit[s] = inst_done_i.valid && (inst_done_i.kind == INST_FILL)
                         && (inst_done_i.slot == FbIdW'(s));
      // Loads join until the install ends, and the answer is given a cycle before slot_ready_o.
      join_ok_o[s]     = hold_o[s] && !inst_done_hit[s]
                         && (slot_q[s].phase == SL_INST || slot_q[s].phase == SL_INSTALLING);
      // A slot stays promotable while installing, because M1 reads its flag on slot_prefetch_o
      promotable_o[s] = (slot_q[s].phase == SL_INST || slot_q[s].phase == SL_INSTALLING)
                        && slot_q[s].prefetch;
      slot_prefetch_o[s] = slot_q[s].prefetch;
      count_o[s] = slot_q[s].count;
      inst_req_vec[s] = (slot_q[s].phase == SL_INST);
      ready_req_vec[s] = (slot_q[s].phase == SL_READY);
      ack_req_vec[s] = (slot_q[s].phase == SL_ACK);
    end
  end

  // MARKS
  // An uncached read keeps no marks, and the L2 sends none on it.
  assign split_o    = conv_i && !conv_uncached_i && (wr_marks_i != slot_q[conv_slot_i].marks);
  assign conv_marks = (conv_uncached_i || split_o) ? '0 : slot_q[conv_slot_i].marks;

  // A promoting load gives the fill its thread, the lower port first. Once the install request
  // has left, M1 reads the slot's prefetch flag but still chooses the victim for the thread that
  // the request carried, so only a load of that thread promotes the slot then. A load of the
  // other thread waits on it as a prefetch, and misses again if the prefetch is declined.
  always_comb begin
    promote        = '0;
    cross_join     = '0;
    for (int s = 0; s < FbDepth; s++) begin
      promote_thread[s] = slot_q[s].thread;
    end
    for (int p = NumLdPorts - 1; p >= 0; p--) begin
      if (join_i[p] && join_promote_i[p]) begin
        if (slot_q[join_slot_i[p]].phase == SL_INSTALLING
            && join_thread_i[p] != slot_q[join_slot_i[p]].thread) begin
          cross_join[p] = 1'b1;
        end else begin
          promote[join_slot_i[p]]        = 1'b1;
          promote_thread[join_slot_i[p]] = join_thread_i[p];
        end
      end
    end
  end

  // INSTALL REQUEST
  // Upgrade grants go first because they hold no slot and are short.
  tn_rr_arb #(
      .Num(FbDepth)
  ) u_inst_arb (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (inst_req_vec),
      .accept_i(inst_from_slot),
      .gnt_o   (inst_gnt)
  );

  // A fill whose last beat lands while no other install waits skips SL_INST. The choice of
  // source leaves out inst_load, which arrives late from the M pipe arbitration.
  assign inst_load       = !inst_valid_q || inst_ready_i;
  assign inst_slot_req   = !upg_inst_valid_i && (inst_gnt != '0);
  assign inst_conv_req   = !upg_inst_valid_i && (inst_gnt == '0) && conv_i && !conv_uncached_i;
  assign upg_inst_take_o = inst_load && upg_inst_valid_i;
  assign inst_from_slot  = inst_load && inst_slot_req;
  assign inst_direct     = inst_load && inst_conv_req;
  assign inst_slot       = slot_index(inst_gnt);

  // A request held for inst_ready_i still loses rs_bit to a pulse.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inst_valid_q <= 1'b0;
      inst_q       <= '0;
    end else if (!inst_load) begin
      inst_q.rs_bit <= inst_q.rs_bit & ~pulse_i;
    end else begin
      inst_valid_q <= upg_inst_valid_i || inst_slot_req || inst_conv_req;
      if (upg_inst_valid_i) begin
        inst_q       <= upg_inst_i;
        inst_q.valid <= 1'b1;
      end else if (inst_slot_req) begin
        inst_q.valid     <= 1'b1;
        inst_q.kind      <= INST_FILL;
        inst_q.slot      <= inst_slot;
        inst_q.mshr      <= '0;
        inst_q.line      <= slot_q[inst_slot].line;
        inst_q.state     <= slot_q[inst_slot].mesi;
        inst_q.poison    <= slot_q[inst_slot].poison;
        inst_q.prefetch  <= slot_q[inst_slot].prefetch && !promote[inst_slot];
        inst_q.thread    <= promote_thread[inst_slot];
        inst_q.sib_evict <= slot_q[inst_slot].sib_evict;
        inst_q.marks     <= slot_q[inst_slot].marks;
        inst_q.rs_bit    <= slot_q[inst_slot].rs_bit & ~pulse_i;
      end else if (inst_conv_req) begin
        inst_q.valid     <= 1'b1;
        inst_q.kind      <= INST_FILL;
        inst_q.slot      <= conv_slot_i;
        inst_q.mshr      <= '0;
        inst_q.line      <= conv_line_i;
        inst_q.state     <= conv_mesi_i;
        inst_q.poison    <= conv_poison_i;
        inst_q.prefetch  <= conv_prefetch_i;
        inst_q.thread    <= conv_thread_i;
        inst_q.sib_evict <= conv_sib_evict_i;
        inst_q.marks     <= conv_marks;
        inst_q.rs_bit    <= conv_rs_bit_i;
      end
    end
  end

  always_comb begin
    inst_req_o        = inst_q;
    inst_req_o.valid  = inst_valid_q;
    inst_req_o.rs_bit = inst_q.rs_bit & ~pulse_i;
  end

  assign inst_rd_data_o = data_q[inst_rd_i.slot][inst_rd_i.half];

  // SLOT READY
  tn_rr_arb #(
      .Num(FbDepth)
  ) u_ready_arb (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (ready_req_vec),
      .accept_i(ready_load),
      .gnt_o   (ready_gnt)
  );

  // An install that ends while no announcement is queued is announced in its own cycle and
  // skips SL_READY. The tag write is in that cycle too, so the replays read the new line. A
  // declined demand fill is announced like any other, and its loads are answered from the
  // replays that follow, before the acknowledgement leaves.
  assign ready_load   = (ready_gnt != '0);
  assign ready_slot   = slot_index(ready_gnt);
  assign ready_direct = inst_done_i.valid && inst_done_i.kind == INST_FILL && !ready_q.valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= '0;
    end else begin
      ready_q.valid <= ready_load;
      ready_q.slot  <= ready_slot;
    end
  end

  always_comb begin
    slot_ready_o = ready_q;
    if (ready_direct) begin
      slot_ready_o.valid = 1'b1;
      slot_ready_o.slot  = inst_done_i.slot;
    end
  end

  // FILL ACKNOWLEDGEMENT
  tn_rr_arb #(
      .Num(FbDepth)
  ) u_ack_arb (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (ack_req_vec),
      .accept_i(srsp_from_slot),
      .gnt_o   (ack_gnt)
  );

  // A slot whose replays end while the register is free and no other slot waits skips SL_ACK.
  // As for installs, the choice of source leaves out the late srsp_load.
  assign ack_done_now   = slot_done_i.valid && !slot_q[slot_done_i.slot].uncached;
  assign srsp_fire      = srsp_valid_q && srsp_ready_i;
  assign srsp_load      = !srsp_valid_q || srsp_ready_i;
  assign ack_slot_req   = !upg_ack_valid_i && ((ack_gnt != '0) || ack_done_now);
  assign upg_ack_take_o = srsp_load && upg_ack_valid_i;
  assign srsp_from_slot = srsp_load && ack_slot_req;
  assign ack_slot       = (ack_gnt != '0) ? slot_index(ack_gnt) : slot_done_i.slot;
  assign upg_ack_sent_o = srsp_fire && srsp_from_upg_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      srsp_valid_q    <= 1'b0;
      srsp_q          <= '0;
      srsp_from_upg_q <= 1'b0;
      srsp_slot_q     <= '0;
    end else if (srsp_load) begin
      srsp_valid_q    <= upg_ack_valid_i || ack_slot_req;
      srsp_from_upg_q <= upg_ack_valid_i;
      srsp_slot_q     <= ack_slot;
      if (upg_ack_valid_i) begin
        srsp_q <= upg_ack_i;
      end else if (ack_slot_req) begin
        srsp_q              <= '0;
        srsp_q.op           <= SRSP_FILL_ACK;
        srsp_q.line         <= slot_q[ack_slot].line;
        srsp_q.installed    <= slot_q[ack_slot].installed;
        srsp_q.keep_sharer  <= slot_q[ack_slot].keep_sharer;
        srsp_q.victim_valid <= slot_q[ack_slot].vic_valid;
        srsp_q.victim       <= slot_q[ack_slot].vic_line;
        srsp_q.notice_id    <= slot_q[ack_slot].vic_id;
        srsp_q.victim_marks <= slot_q[ack_slot].vic_valid ? ntc_marks_i[slot_q[ack_slot].vic_id]
                                                          : '0;
      end
    end
  end

  assign srsp_valid_o = srsp_valid_q;
  assign srsp_o       = srsp_q;

  // SLOT STATE
  assign free_by_ack  = srsp_fire && !srsp_from_upg_q;
  assign free_by_done = slot_done_i.valid && slot_q[slot_done_i.slot].uncached;

  assign slot_acked_o.valid = free_by_ack;
  assign slot_acked_o.slot  = srsp_slot_q;

  // OWED ACKNOWLEDGEMENTS
  // An install must not evict a line whose own acknowledgement is still to be sent. The answer
  // is for the slots of the next cycle, which is when M2 acts on it. No install of the victim's
  // set is in the M pipe with the asking one, so no slot turns installed meanwhile.
  logic [FbDepth-1:0] owed;       // installed, acknowledgement not yet sent
  logic [FbDepth-1:0] owed_next;

  function automatic logic owed_line(logic [FbDepth-1:0] mask, line_addr_t line);
    logic hit;
    hit = 1'b0;
    for (int s = 0; s < FbDepth; s++) begin
      hit = hit || (mask[s] && slot_q[s].line == line);
    end
    return hit;
  endfunction

  always_comb begin
    for (int s = 0; s < FbDepth; s++) begin
      owed[s] = slot_q[s].installed
                && slot_q[s].phase inside {SL_READY, SL_REPLAY, SL_ACK, SL_ACK_OUT};
      owed_next[s] = owed[s] && !(free_by_ack && srsp_slot_q == FbIdW'(s));
    end
  end

  assign m_owed_o = m_query_i.valid && owed_line(owed_next, m_query_i.line);

  always_comb begin
    for (int s = 0; s < FbDepth; s++) begin
      slot_d[s] = slot_q[s];
      slot_d[s].rs_bit = slot_q[s].rs_bit & ~pulse_i;

      // beats
      if (take_i && take_slot_i == FbIdW'(s)) begin
        slot_d[s].phase = SL_BEATS;
        slot_d[s].marks = wr_marks_i;
      end
      if (conv_i && conv_slot_i == FbIdW'(s)) begin
        slot_d[s].phase       = conv_uncached_i ? SL_READY : inst_direct ? SL_INSTALLING : SL_INST;
        slot_d[s].line        = conv_line_i;
        slot_d[s].mesi        = conv_mesi_i;
        slot_d[s].poison      = conv_poison_i;
        slot_d[s].prefetch    = conv_prefetch_i;
        slot_d[s].uncached    = conv_uncached_i;
        slot_d[s].count       = conv_count_i;
        slot_d[s].installed   = 1'b0;
        slot_d[s].keep_sharer = 1'b0;
        slot_d[s].thread      = conv_thread_i;
        slot_d[s].sib_evict   = conv_sib_evict_i;
        slot_d[s].vic_valid   = 1'b0;
        slot_d[s].marks       = conv_marks;
        slot_d[s].rs_bit      = conv_rs_bit_i;
      end

      // loads joining
      for (int p = 0; p < NumLdPorts; p++) begin
        if (join_i[p] && join_slot_i[p] == FbIdW'(s)) begin
          slot_d[s].count = slot_d[s].count + 1'b1;
        end
      end
      if (promote[s]) begin
        slot_d[s].prefetch = 1'b0;
        slot_d[s].thread   = promote_thread[s];
      end

      // install
      if (inst_from_slot && inst_slot == FbIdW'(s)) begin
        slot_d[s].phase = SL_INSTALLING;
      end
      if (evict_i.valid && evict_i.slot == FbIdW'(s)) begin
        // A marked clean victim gets its notice as one that is not R does
        slot_d[s].vic_valid = (evict_i.state.mesi != MESI_M)
                              && (!(|evict_i.state.r) || (|evict_i.marks)) && !evict_upgrade_i;
        slot_d[s].vic_line = evict_i.line;
        slot_d[s].vic_id = ntc_next_id_i;
      end
      if (inst_done_hit[s]) begin
        slot_d[s].phase       = ready_direct ? SL_REPLAY : SL_READY;
        slot_d[s].installed   = inst_done_i.installed;
        slot_d[s].keep_sharer = inst_done_i.keep_sharer;
      end

      // replay and acknowledgement
      if (ready_load && ready_slot == FbIdW'(s)) begin
        slot_d[s].phase = SL_REPLAY;
      end
      if (slot_done_i.valid && slot_done_i.slot == FbIdW'(s)) begin
        slot_d[s].phase = slot_q[s].uncached ? SL_FREE : SL_ACK;
      end
      if (srsp_from_slot && ack_slot == FbIdW'(s)) begin
        slot_d[s].phase = SL_ACK_OUT;
      end
      if (free_by_ack && srsp_slot_q == FbIdW'(s)) begin
        slot_d[s].phase = SL_FREE;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < FbDepth; s++) begin
        slot_q[s] <= '0;
      end
    end else begin
      for (int s = 0; s < FbDepth; s++) begin
        slot_q[s] <= slot_d[s];
      end
    end
  end

  // DATA
  always_ff @(posedge clk_i) begin
    if (wr_i) begin
      data_q[wr_slot_i][wr_half_i] <= wr_data_i;
    end
  end

  // UNCACHED READ PORTS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_rsp_q <= '0;
    end else begin
      for (int p = 0; p < NumLdPorts; p++) begin
        if (fb_rd_req_i[p].valid) begin
          rd_rsp_q[p].data   <= data_q[fb_rd_req_i[p].slot][fb_rd_req_i[p].half]
                                      [WordW*fb_rd_req_i[p].word+:WordW];
          rd_rsp_q[p].poison <= slot_q[fb_rd_req_i[p].slot].poison;
        end
      end
    end
  end

  assign fb_rd_rsp_o = rd_rsp_q;

  // RDAT CREDITS
  // Two slots can free in one cycle, and the credit port takes one pulse a cycle, so the
  // second is owed.
  assign slot_free_o = free_by_ack || free_by_done || (owed_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
    end else begin
      owed_q <= owed_q + OwedW'(free_by_ack) + OwedW'(free_by_done) - OwedW'(slot_free_o);
    end
  end

  // ASSERTIONS
  `TN_ASSERT(TakeFreeSlot, take_i |-> slot_q[take_slot_i].phase == SL_FREE)
  `TN_ASSERT(WriteOwnSlot,
             wr_i |-> (take_i && take_slot_i == wr_slot_i) || slot_q[wr_slot_i].phase == SL_BEATS)
  `TN_ASSERT(
      ConvertOwnSlot,
      conv_i |-> (take_i && take_slot_i == conv_slot_i) || slot_q[conv_slot_i].phase == SL_BEATS)
  `TN_ASSERT(
      InstDoneInstalling,
      inst_done_i.valid && inst_done_i.kind == INST_FILL |-> slot_q[inst_done_i.slot].phase == SL_INSTALLING)
  `TN_ASSERT(EvictInstalling, evict_i.valid |-> slot_q[evict_i.slot].phase == SL_INSTALLING)
  `TN_ASSERT(SlotDoneReplaying, slot_done_i.valid |-> slot_q[slot_done_i.slot].phase == SL_REPLAY)
  `TN_ASSERT(AckedFromSlot, slot_acked_o.valid |-> slot_q[slot_acked_o.slot].phase == SL_ACK_OUT)
  for (genvar p = 0; p < NumLdPorts; p++) begin : g_join_checks
    `TN_ASSERT(JoinOpenSlot, join_i[p] |-> join_ok_o[join_slot_i[p]])
    `TN_ASSERT(PromoteOnlyPending, join_i[p] && join_promote_i[p] |-> promotable_o[join_slot_i[p]])
  end
  for (genvar s = 0; s < FbDepth; s++) begin : g_slot_checks
    `TN_ASSERT(CountBounded, slot_q[s].count <= CountW'(MergeMax))
    `TN_ASSERT(RsBitOnlyFromMshr, !(conv_i && conv_slot_i == FbIdW'(s))
                                  |-> (slot_d[s].rs_bit & ~slot_q[s].rs_bit) == '0)
    `TN_ASSERT(UncachedNoMarks, !(slot_q[s].phase inside {SL_FREE, SL_BEATS}) && slot_q[s].uncached
                                |-> slot_q[s].marks == '0)
    `TN_ASSERT_NEVER(EvictOwedLine, evict_i.valid && owed[s] && evict_i.line == slot_q[s].line)
  end
  `TN_ASSERT(OwedBounded, owed_q <= OwedW'(FbDepth))

`ifndef TN_ASSERT_OFF
  // The M pipe's answer is the search of the next cycle's slots
  line_query_t m_query_q;
  logic        m_owed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m_query_q <= '0;
      m_owed_q  <= 1'b0;
    end else begin
      m_query_q <= m_query_i;
      m_owed_q  <= m_owed_o;
    end
  end

  `TN_ASSERT(MOwedOfNextCycle, m_query_q.valid |-> m_owed_q == owed_line(owed, m_query_q.line))
`endif
  `TN_ASSERT(DeclinedNotInstalled, inst_done_i.valid && inst_done_i.sib_declined
                                   |-> inst_done_i.kind == INST_FILL && !inst_done_i.installed)
  `TN_ASSERT(PrefetchFillStaysOwn, inst_req_o.valid && inst_req_o.kind == INST_FILL
                                   && inst_req_o.prefetch |-> !inst_req_o.sib_evict)
  // rs_bit may fall to a pulse while the request waits, and nothing else changes
  /* verilator lint_off UNUSEDSIGNAL */  // read only by assertions
  inst_req_t inst_fixed;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    inst_fixed        = inst_req_o;
    inst_fixed.rs_bit = '0;
  end

  `TN_ASSERT(InstHeldUntilReady, inst_req_o.valid && !inst_ready_i |=> inst_req_o.valid && $stable
                                 (inst_fixed))
  `TN_ASSERT(InstRsBitOnlyFalls, inst_req_o.valid && !inst_ready_i
                                 |=> (inst_req_o.rs_bit & ~$past(inst_req_o.rs_bit)) == '0)
  `TN_ASSERT(UpgradeInstNoMarks, inst_req_o.valid && inst_req_o.kind == INST_UPGRADE
                                 |-> inst_req_o.marks == '0 && inst_req_o.rs_bit == '0)
  `TN_ASSERT(VictimMarksWithNotice, srsp_valid_o && (srsp_o.victim_marks != '0)
                                    |-> srsp_o.victim_valid)
  `TN_ASSERT(SrspHeldUntilReady, srsp_valid_o && !srsp_ready_i |=> srsp_valid_o && $stable(srsp_o))
  `TN_ASSERT_KNOWN(InstValidKnown, inst_req_o.valid)
  `TN_ASSERT_KNOWN(SrspValidKnown, srsp_valid_o)
  `TN_ASSERT_KNOWN(SlotReadyKnown, slot_ready_o.valid)
  `TN_ASSERT_KNOWN(SlotFreeKnown, slot_free_o)
  `TN_ASSERT_KNOWN(SlotDoneKnown, slot_done_i.valid)
  `TN_ASSERT_KNOWN(InstDoneKnown, inst_done_i.valid)
  `TN_COVER(InstallWithoutWait, inst_direct)
  `TN_COVER(ReadyWithoutWait, ready_direct)
  `TN_COVER(AckWithoutWait, srsp_from_slot && ack_gnt == '0)
  `TN_COVER(ReadyQueued, inst_done_i.valid && inst_done_i.kind == INST_FILL && ready_q.valid)
  `TN_COVER(FillDeclined, inst_done_i.valid && inst_done_i.sib_declined)
  `TN_COVER(PromotedToThread1, promote[0] && promote_thread[0] == 1'b1)
  `TN_COVER(OtherThreadJoinsInstallingPrefetch, |cross_join)
  `TN_COVER(SplitMarks, split_o)
  `TN_COVER(MarkedNoticeAck, srsp_valid_o && (srsp_o.victim_marks != '0))
  `TN_COVER(RsBitClearedWhileWaiting, inst_req_o.valid && ((inst_q.rs_bit & pulse_i) != '0))

endmodule
