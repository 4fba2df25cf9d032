// Snoop sequencing through the S pipe and snoop responses.
module tn_snoop
  import tn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // SNOOP QUEUE HEAD
    input  logic     snp_valid_i,
    input  fab_snp_t snp_i,
    output logic     snp_pop_o,

    // S PIPE
    output s_snp_req_t   s_req_o,
    input  logic         s_ready_i,
    /* verilator lint_off UNUSEDSIGNAL */  // the abort itself goes to tn_txn
    input  snp_verdict_t verdict_i,
    /* verilator lint_on UNUSEDSIGNAL */
    /* verilator lint_off UNUSEDSIGNAL */  // the prior state is for tn_tag
    input  s_snp_done_t  s_done_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // WRITEBACK BUFFER
    output line_query_t wb_query_o,
    /* verilator lint_off UNUSEDSIGNAL */  // the entry index is for debug only
    input  wb_snp_rsp_t wb_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // FABRIC
    output logic      srsp_valid_o,
    output fab_srsp_t srsp_o,
    input  logic      srsp_ready_i,
    output logic      wdat_valid_o,
    output fab_wdat_t wdat_o,
    input  logic      wdat_ready_i,

    // READ-SET EXTENSION
    output line_query_t  mark_query_o,  // line offered to S0
    input  thread_mask_t mark_rsp_i,    // marks of its live notice and WriteBack entries

    output ev_vec_t  ev_o,
    output err_rep_t err_o
);

  `include "tn_assert.svh"

  localparam int unsigned SlotW = $clog2(SnpQDepth);
  localparam int unsigned QueueCountW = $clog2(SnpQDepth + 1);

  // SLOTS
  logic       [SnpQDepth-1:0]               busy_q;
  logic       [SnpQDepth-1:0]               done_q;  // S pipe outcome seen
  logic       [SnpQDepth-1:0]               keep_q;  // the conflict check asked to stay listed
  logic       [SnpQDepth-1:0]               shared_q;
  logic       [SnpQDepth-1:0]               data_q;
  logic       [SnpQDepth-1:0]               poison_q;
  snp_op_e    [SnpQDepth-1:0]               op_q;
  logic       [SnpQDepth-1:0][  SnpIdW-1:0] id_q;
  line_addr_t [SnpQDepth-1:0]               line_q;
  logic       [SnpQDepth-1:0][LineBits-1:0] buf_q;

  // ISSUE
  logic       [SnpQDepth-1:0]               free_onehot;
  logic                                     issue;

  assign free_onehot = ~busy_q & (busy_q + 1'b1);

  // The writeback buffer answers the mark search in the same cycle. Its answer goes into S0
  // unregistered, so nothing else may join this path.
  always_comb begin
    s_req_o             = '0;
    s_req_o.valid       = snp_valid_i && (free_onehot != '0);
    s_req_o.slot        = free_onehot;
    s_req_o.op          = snp_i.op;
    s_req_o.evict       = snp_i.evict;
    s_req_o.line        = snp_i.line;
    s_req_o.marks       = snp_i.marks;
    s_req_o.entry_marks = mark_rsp_i;
  end

  assign mark_query_o.valid = s_req_o.valid;
  assign mark_query_o.line  = snp_i.line;

  assign issue     = s_req_o.valid && s_ready_i;
  assign snp_pop_o = issue;

  // OUTCOME
  // Data comes from the cache when the S pipe read a dirty line with W clear. Otherwise a
  // line that is absent after the abort view takes its data from a writeback entry, if any.
  logic [SlotW-1:0] done_slot;
  logic             from_buffer;
  logic             done_data;
  logic             done_shared;

  always_comb begin
    done_slot = '0;
    for (int i = 0; i < SnpQDepth; i++) begin
      if (s_done_i.slot[i]) begin
        done_slot = SlotW'(i);
      end
    end
  end

  assign wb_query_o.valid = s_done_i.valid && !s_done_i.present && !s_done_i.data_valid;
  assign wb_query_o.line = line_q[done_slot];
  assign from_buffer = wb_query_o.valid && wb_rsp_i.hit;
  assign done_data = s_done_i.data_valid || from_buffer;

  assign done_shared = ((op_q[done_slot] == SNP_SHARED) && s_done_i.present) || keep_q[done_slot]
                    || (verdict_i.valid && (verdict_i.slot == s_done_i.slot)
                        && verdict_i.answer_shared);

  // RESPONSE ORDER
  // Responses leave in the order the S pipe finished, which keeps snoops to one line in
  // order. A response with data moves to the beat queue once its SRSP has gone.
  /* verilator lint_off UNUSEDSIGNAL */  // read only by assertions
  logic                   rsp_push_ready;
  logic                   dat_push_ready;
  logic [QueueCountW-1:0] rsp_count;
  logic [QueueCountW-1:0] dat_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                   rsp_head_valid;
  logic [      SlotW-1:0] rsp_head;
  logic                   srsp_fire;
  logic                   dat_push;
  logic                   dat_head_valid;
  logic [      SlotW-1:0] dat_head;
  logic                   dat_beat_q;
  logic                   wdat_fire;
  logic                   dat_last;

  tn_fifo #(
      .Width(SlotW),
      .Depth(SnpQDepth)
  ) u_rsp_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(s_done_i.valid),
      .push_ready_o(rsp_push_ready),
      .push_data_i (done_slot),
      .pop_valid_o (rsp_head_valid),
      .pop_ready_i (srsp_ready_i),
      .pop_data_o  (rsp_head),
      .count_o     (rsp_count)
  );

  assign srsp_valid_o = rsp_head_valid;
  assign srsp_fire    = rsp_head_valid && srsp_ready_i;
  assign dat_push     = srsp_fire && data_q[rsp_head];

  always_comb begin
    srsp_o        = '0;
    srsp_o.op     = SRSP_SNOOP;
    srsp_o.snp_id = id_q[rsp_head];
    srsp_o.shared = shared_q[rsp_head];
    srsp_o.data   = data_q[rsp_head];
  end

  tn_fifo #(
      .Width(SlotW),
      .Depth(SnpQDepth)
  ) u_dat_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(dat_push),
      .push_ready_o(dat_push_ready),
      .push_data_i (rsp_head),
      .pop_valid_o (dat_head_valid),
      .pop_ready_i (dat_last),
      .pop_data_o  (dat_head),
      .count_o     (dat_count)
  );

  assign wdat_valid_o = dat_head_valid;
  assign wdat_fire    = dat_head_valid && wdat_ready_i;
  assign dat_last     = wdat_fire && dat_beat_q;

  always_comb begin
    wdat_o        = '0;
    wdat_o.snoop  = 1'b1;
    wdat_o.id     = id_q[dat_head];
    wdat_o.beat   = dat_beat_q;
    wdat_o.poison = poison_q[dat_head];
    wdat_o.data   = buf_q[dat_head][dat_beat_q*BeatW+:BeatW];
  end

  // SLOT STATE
  logic [SnpQDepth-1:0] release_slot;

  always_comb begin
    release_slot = '0;
    if (srsp_fire && !data_q[rsp_head]) begin
      release_slot[rsp_head] = 1'b1;
    end
    if (dat_last) begin
      release_slot[dat_head] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q     <= '0;
      done_q     <= '0;
      keep_q     <= '0;
      shared_q   <= '0;
      data_q     <= '0;
      poison_q   <= '0;
      dat_beat_q <= 1'b0;
    end else begin
      busy_q <= (busy_q & ~release_slot) | (issue ? free_onehot : '0);

      if (issue) begin
        done_q <= done_q & ~free_onehot;
        keep_q <= keep_q & ~free_onehot;
      end

      if (verdict_i.valid && verdict_i.answer_shared) begin
        keep_q <= (keep_q | verdict_i.slot) & ~(issue ? free_onehot : '0);
      end

      if (s_done_i.valid) begin
        done_q[done_slot]   <= 1'b1;
        shared_q[done_slot] <= done_shared;
        data_q[done_slot]   <= done_data;
        poison_q[done_slot] <= s_done_i.data_valid ? s_done_i.poison : wb_rsp_i.poison;
      end

      if (wdat_fire) begin
        dat_beat_q <= !dat_beat_q;
      end
    end
  end

  // Payloads need no reset: each is written before its slot or queue entry is read.
  always_ff @(posedge clk_i) begin
    for (int i = 0; i < SnpQDepth; i++) begin
      if (issue && free_onehot[i]) begin
        op_q[i]   <= snp_i.op;
        id_q[i]   <= snp_i.id;
        line_q[i] <= snp_i.line;
      end
    end
    if (s_done_i.valid && done_data) begin
      buf_q[done_slot] <= s_done_i.data_valid ? s_done_i.data : wb_rsp_i.data;
    end
  end

  // EVENTS
  ev_vec_t ev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ev_q <= '0;
    end else begin
      ev_q              <= '0;
      ev_q[EV_SNP_DATA] <= EvCntW'(dat_push);
    end
  end

  assign ev_o  = ev_q;
  assign err_o = '0;

  // ASSERTIONS
  `TN_ASSERT_INIT(DepthIsPowerOfTwo, SnpQDepth == (1 << SlotW))
  `TN_ASSERT_ONEHOT0(FreeOneHot, free_onehot)
  `TN_ASSERT(DoneOneHot, s_done_i.valid |-> $onehot(s_done_i.slot))
  `TN_ASSERT(VerdictOneHot, verdict_i.valid |-> $onehot(verdict_i.slot))
  `TN_ASSERT(DoneForBusySlot,
             s_done_i.valid |-> (s_done_i.slot & busy_q & ~done_q) == s_done_i.slot)
  `TN_ASSERT(VerdictForBusySlot,
             verdict_i.valid |-> (verdict_i.slot & busy_q & ~done_q) == verdict_i.slot)
  `TN_ASSERT(DirtyDataOnlyWhenPresent, s_done_i.valid && s_done_i.data_valid |-> s_done_i.present)
  `TN_ASSERT_NEVER(ResponseQueueOverflow, s_done_i.valid && !rsp_push_ready)
  `TN_ASSERT_NEVER(DataQueueOverflow, dat_push && !dat_push_ready)
  `TN_ASSERT(QueuesWithinSlots, (rsp_count + dat_count) <= QueueCountW'(SnpQDepth))
  `TN_ASSERT(RequestHeld, (s_req_o.valid && !s_ready_i) |=> s_req_o.valid && $stable(s_req_o.line))
  `TN_ASSERT(SrspHeld, (srsp_valid_o && !srsp_ready_i) |=> srsp_valid_o && $stable(srsp_o))
  `TN_ASSERT(WdatHeld, (wdat_valid_o && !wdat_ready_i) |=> wdat_valid_o && $stable(wdat_o))
  `TN_ASSERT(PopOnlyHead, snp_pop_o |-> snp_valid_i)
  `TN_ASSERT_KNOWN(ControlKnown, {snp_valid_i, s_ready_i, verdict_i.valid, s_done_i.valid,
                                  srsp_ready_i, wdat_ready_i})


  // COVER
  `TN_COVER(DataFromBuffer, s_done_i.valid && from_buffer)
  `TN_COVER(DataFromCache, s_done_i.valid && s_done_i.data_valid)
  `TN_COVER(SharedWhileAbsent, s_done_i.valid && !s_done_i.present && done_shared)
  `TN_COVER(AllSlotsBusy, &busy_q)
  `TN_COVER(ResponseWaitsForCredit, srsp_valid_o && !srsp_ready_i)
  `TN_COVER(SnoopWithMarks, issue && (snp_i.marks != '0))
  `TN_COVER(SnoopMeetsMarkedEntry, issue && (mark_rsp_i != '0))

endmodule
