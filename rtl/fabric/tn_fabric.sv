// Fabric channel endpoints, credits, input queues and message checks.
module tn_fabric
  import tn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // L2 LINK
    output logic      req_valid_o,
    output fab_req_t  req_o,
    input  logic      req_credit_i,
    output logic      wdat_valid_o,
    output fab_wdat_t wdat_o,
    input  logic      wdat_credit_i,
    output logic      srsp_valid_o,
    output fab_srsp_t srsp_o,
    input  logic      srsp_credit_i,
    input  logic      snp_valid_i,
    input  fab_snp_t  snp_i,
    output logic      snp_credit_o,
    input  logic      rsp_valid_i,
    input  fab_rsp_t  rsp_i,
    output logic      rsp_credit_o,
    input  logic      rdat_valid_i,
    input  fab_rdat_t rdat_i,
    output logic      rdat_credit_o,

    // MISS HANDLING
    input  logic      mshr_req_valid_i,
    input  fab_req_t  mshr_req_i,
    output logic      mshr_req_ready_o,
    input  logic      mshr_wdat_valid_i,
    input  fab_wdat_t mshr_wdat_i,
    output logic      mshr_wdat_ready_o,
    input  logic      mshr_srsp_valid_i,
    input  fab_srsp_t mshr_srsp_i,
    output logic      mshr_srsp_ready_o,
    output logic      mshr_rdat_valid_o,
    output fab_rdat_t mshr_rdat_o,
    output logic      mshr_rsp_valid_o,
    output fab_rsp_t  mshr_rsp_o,
    input  logic      slot_free_i,

    // WRITEBACK BUFFER
    input  logic      wb_req_valid_i,
    input  fab_req_t  wb_req_i,
    output logic      wb_req_ready_o,
    input  logic      wb_wdat_valid_i,
    input  fab_wdat_t wb_wdat_i,
    output logic      wb_wdat_ready_o,
    output logic      wb_rsp_valid_o,
    output fab_rsp_t  wb_rsp_o,

    // SNOOPS
    output logic      snp_q_valid_o,
    output fab_snp_t  snp_q_o,
    input  logic      snp_q_pop_i,
    input  logic      snp_srsp_valid_i,
    input  fab_srsp_t snp_srsp_i,
    output logic      snp_srsp_ready_o,
    input  logic      snp_wdat_valid_i,
    input  fab_wdat_t snp_wdat_i,
    output logic      snp_wdat_ready_o,

    // READ-SET EXTENSION
    input  thread_mask_t rs_idle_i,     // with the pending pulse applied
    input  logic         clear_busy_i,
    input  thread_mask_t rs_clear_req_i,
    output logic         rs_clear_gnt_o,
    output logic         rs_clear_ack_o,

    output ev_vec_t  ev_o,
    output err_bundle_t err_o
);

  `include "tn_assert.svh"

  localparam int unsigned MaxCredits = 16;
  localparam int unsigned SnpCountW = $clog2(SnpQDepth + 1);

  // REQ
  // A ReadSetClear goes first. Round robin between the MSHRs (requester 0) and the writeback
  // buffer (requester 1) for the rest.
  logic           req_avail;
  logic           req_overflow;
  logic           req_fire;
  logic           req_valid_q;
  fab_req_t       req_q;
  fab_req_t       req_pick;
  fab_req_t       clear_msg;
  logic           clear_pick;
  logic           clear_sent_q;
  logic     [1:0] req_gnt;

  tn_fabric_credit #(
      .MaxCredits(MaxCredits)
  ) u_req_credit (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .credit_i  (req_credit_i),
      .spend_i   (req_fire),
      .avail_o   (req_avail),
      .overflow_o(req_overflow)
  );

  tn_rr_arb #(
      .Num(2)
  ) u_req_arb (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   ({wb_req_valid_i, mshr_req_valid_i}),
      .accept_i(req_fire && !clear_pick),
      .gnt_o   (req_gnt)
  );

  always_comb begin
    clear_msg       = '0;
    clear_msg.op    = REQ_READ_SET_CLEAR;
    clear_msg.marks = rs_clear_req_i;
  end

  assign clear_pick       = req_avail && (rs_clear_req_i != '0);
  assign mshr_req_ready_o = req_avail && !clear_pick && req_gnt[0];
  assign wb_req_ready_o   = req_avail && !clear_pick && req_gnt[1];
  assign req_fire         = req_avail && (clear_pick || (req_gnt != '0));
  assign rs_clear_gnt_o   = clear_pick;

  always_comb begin
    if (clear_pick) begin
      req_pick = clear_msg;
    end else if (req_gnt[1]) begin
      req_pick = wb_req_i;
    end else begin
      req_pick = mshr_req_i;
    end
  end

  // WDAT
  logic      wdat_avail;
  logic      wdat_overflow;
  logic      wdat_fire;
  logic      wdat_valid_q;
  fab_wdat_t wdat_q;
  fab_wdat_t wdat_pick;

  tn_fabric_credit #(
      .MaxCredits(MaxCredits)
  ) u_wdat_credit (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .credit_i  (wdat_credit_i),
      .spend_i   (wdat_fire),
      .avail_o   (wdat_avail),
      .overflow_o(wdat_overflow)
  );

  assign snp_wdat_ready_o = wdat_avail;
  assign wb_wdat_ready_o = wdat_avail && !snp_wdat_valid_i;
  assign mshr_wdat_ready_o = wdat_avail && !snp_wdat_valid_i && !wb_wdat_valid_i;
  assign wdat_fire = wdat_avail && (snp_wdat_valid_i || wb_wdat_valid_i || mshr_wdat_valid_i);

  always_comb begin
    if (snp_wdat_valid_i) begin
      wdat_pick = snp_wdat_i;
    end else if (wb_wdat_valid_i) begin
      wdat_pick = wb_wdat_i;
    end else begin
      wdat_pick = mshr_wdat_i;
    end
  end

  // SRSP
  logic      srsp_avail;
  logic      srsp_overflow;
  logic      srsp_fire;
  logic      srsp_valid_q;
  fab_srsp_t srsp_q;
  fab_srsp_t srsp_pick;

  tn_fabric_credit #(
      .MaxCredits(MaxCredits)
  ) u_srsp_credit (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .credit_i  (srsp_credit_i),
      .spend_i   (srsp_fire),
      .avail_o   (srsp_avail),
      .overflow_o(srsp_overflow)
  );

  assign snp_srsp_ready_o  = srsp_avail;
  assign mshr_srsp_ready_o = srsp_avail && !snp_srsp_valid_i;
  assign srsp_fire         = srsp_avail && (snp_srsp_valid_i || mshr_srsp_valid_i);
  assign srsp_pick         = snp_srsp_valid_i ? snp_srsp_i : mshr_srsp_i;

  // OUTPUT REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q  <= 1'b0;
      clear_sent_q <= 1'b0;
      wdat_valid_q <= 1'b0;
      srsp_valid_q <= 1'b0;
    end else begin
      req_valid_q  <= req_fire;
      clear_sent_q <= clear_pick;
      wdat_valid_q <= wdat_fire;
      srsp_valid_q <= srsp_fire;
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_fire) begin
      req_q <= req_pick;
    end
    if (wdat_fire) begin
      wdat_q <= wdat_pick;
    end
    if (srsp_fire) begin
      srsp_q <= srsp_pick;
    end
  end

  assign req_valid_o  = req_valid_q;
  assign req_o        = req_q;
  assign wdat_valid_o = wdat_valid_q;
  assign wdat_o       = wdat_q;
  assign srsp_valid_o = srsp_valid_q;
  assign srsp_o       = srsp_q;

  // SNOOP QUEUE
  logic                     snp_valid_q;
  fab_snp_t                 snp_q;
  logic                     snp_within;
  /* verilator lint_off UNUSEDSIGNAL */  // read only by assertions
  logic                     snp_push_ready;
  logic     [SnpCountW-1:0] snp_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                     snp_push;
  fab_snp_t                 snp_checked;
  thread_mask_t             snp_bad_marks;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snp_valid_q <= 1'b0;
    end else begin
      snp_valid_q <= snp_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (snp_valid_i) begin
      snp_q <= snp_i;
    end
  end

  tn_fabric_grant #(
      .Credits(SnpQDepth)
  ) u_snp_grant (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .return_i({1'b0, snp_q_pop_i}),
      .use_i   (snp_valid_q),
      .within_o(snp_within),
      .credit_o(snp_credit_o)
  );

  assign snp_push = snp_valid_q && snp_within;

  // Marks of IDLE threads are bad input. They are removed here, so the S1 check never
  // sees them.
  assign snp_bad_marks = snp_push ? (snp_q.marks & rs_idle_i) : '0;

  always_comb begin
    snp_checked       = snp_q;
    snp_checked.marks = snp_q.marks & ~rs_idle_i;
  end

  tn_fifo #(
      .Width($bits(fab_snp_t)),
      .Depth(SnpQDepth)
  ) u_snp_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(snp_push),
      .push_ready_o(snp_push_ready),
      .push_data_i (snp_checked),
      .pop_valid_o (snp_q_valid_o),
      .pop_ready_i (snp_q_pop_i),
      .pop_data_o  (snp_q_o),
      .count_o     (snp_count)
  );

  // RSP AND RDAT
  logic              notice_sent;
  err_e              rsp_err;
  logic [FabIdW-1:0] rsp_err_id;
  err_e              rdat_err;
  logic [FabIdW-1:0] rdat_err_id;

  assign notice_sent = srsp_fire && (srsp_pick.op == SRSP_FILL_ACK) && srsp_pick.victim_valid;

  tn_fabric_check u_check (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .rsp_valid_i      (rsp_valid_i),
      .rsp_i            (rsp_i),
      .rsp_credit_o     (rsp_credit_o),
      .rdat_valid_i     (rdat_valid_i),
      .rdat_i           (rdat_i),
      .rdat_credit_o    (rdat_credit_o),
      .req_sent_i       (req_fire && !clear_pick),
      .req_sent_op_i    (req_pick.op),
      .req_sent_id_i    (req_pick.id),
      .req_sent_beat_i  (req_pick.addr[OffW-1]),
      .notice_sent_i    (notice_sent),
      .notice_sent_id_i (srsp_pick.notice_id),
      .mshr_rdat_valid_o(mshr_rdat_valid_o),
      .mshr_rdat_o      (mshr_rdat_o),
      .mshr_rsp_valid_o (mshr_rsp_valid_o),
      .mshr_rsp_o       (mshr_rsp_o),
      .wb_rsp_valid_o   (wb_rsp_valid_o),
      .wb_rsp_o         (wb_rsp_o),
      .slot_free_i      (slot_free_i),
      .rs_idle_i        (rs_idle_i),
      .clear_busy_i     (clear_busy_i),
      .clear_ack_o      (rs_clear_ack_o),
      .rsp_err_o        (rsp_err),
      .rsp_err_id_o     (rsp_err_id),
      .rdat_err_o       (rdat_err),
      .rdat_err_id_o    (rdat_err_id)
  );

  // ERROR REPORT
  // The address field carries the message id, or the snoop id for a snoop beyond its
  // credits, because an answer that fails its check has no line of its own. A bad mark on
  // a snoop that was taken gives the snoop's line instead. Each source
  // queues its errors and the sources take turns on err_o, so errors that meet in one cycle
  // are all reported. A source whose queue is full drops the report, and credit returns
  // beyond the count on several channels share one report. Both are still counted, in the
  // cycle after they arrive, beside the report that leaves a queue then.
  localparam int unsigned ErrSources = 4;  // RDAT, RSP, SNP, credit returns
  localparam int unsigned ErrQDepth = 2;
  localparam int unsigned ErrW = $bits(err_e) + PaW;
  localparam int unsigned ErrCountW = $clog2(ErrQDepth + 1);

  logic                                     snp_bad;
  logic                                     snp_bad_mark;
  logic     [           5:0]                bad_vec;
  err_rep_t [ErrSources-1:0]                err_new;
  logic     [ErrSources-1:0]                err_req;
  logic     [ErrSources-1:0]                err_gnt;
  logic     [ErrSources-1:0][     ErrW-1:0] err_head;
  logic     [ErrSources-1:0]                err_push_ready;
  /* verilator lint_off UNUSEDSIGNAL */  // read only by the proof
  logic     [ErrSources-1:0][ErrCountW-1:0] err_count;
  /* verilator lint_on UNUSEDSIGNAL */
  err_rep_t                                 err_pick;
  err_rep_t                                 err_q;
  err_num_t                                 err_drop;
  err_num_t                                 err_num_q;
  ev_cnt_t                                  ev_bad_q;

  // A snoop beyond its credits is dropped before its marks are checked, so each channel still
  // counts at most one bad input a cycle.
  assign snp_bad      = snp_valid_q && !snp_within;
  assign snp_bad_mark = snp_bad_marks != '0;
  assign bad_vec      = {
    req_overflow,
    wdat_overflow,
    srsp_overflow,
    snp_bad || snp_bad_mark,
    rsp_err != ERR_NONE,
    rdat_err != ERR_NONE
  };

  always_comb begin
    err_new          = '0;
    err_new[0].valid = (rdat_err != ERR_NONE);
    err_new[0].cause = rdat_err;
    err_new[0].addr  = PaW'(rdat_err_id);
    err_new[1].valid = (rsp_err != ERR_NONE);
    err_new[1].cause = rsp_err;
    err_new[1].addr  = PaW'(rsp_err_id);
    err_new[2].valid = snp_bad || snp_bad_mark;
    err_new[2].cause = snp_bad ? ERR_FAB_CREDIT : ERR_FAB_BAD_MARK;
    err_new[2].addr  = snp_bad ? PaW'(snp_q.id) : {snp_q.line, OffW'(0)};
    err_new[3].valid = req_overflow || wdat_overflow || srsp_overflow;
    err_new[3].cause = ERR_FAB_CREDIT_RET;
  end

  for (genvar g = 0; g < ErrSources; g++) begin : gen_err_queue
    tn_fifo #(
        .Width(ErrW),
        .Depth(ErrQDepth)
    ) u_err_queue (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .push_valid_i(err_new[g].valid),
        .push_ready_o(err_push_ready[g]),
        .push_data_i ({err_new[g].cause, err_new[g].addr}),
        .pop_valid_o (err_req[g]),
        .pop_ready_i (err_gnt[g]),
        .pop_data_o  (err_head[g]),
        .count_o     (err_count[g])
    );
  end

  tn_rr_arb #(
      .Num(ErrSources)
  ) u_err_arb (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (err_req),
      .accept_i(1'b1),
      .gnt_o   (err_gnt)
  );

  always_comb begin
    err_pick = '0;
    for (int i = 0; i < ErrSources; i++) begin
      if (err_gnt[i]) begin
        err_pick.valid = 1'b1;
        {err_pick.cause, err_pick.addr} = err_head[i];
      end
    end
  end

  // Credit returns are counted one per channel, as EV_BAD_FABRIC counts them
  always_comb begin
    err_drop = err_num_t'($countones({req_overflow, wdat_overflow, srsp_overflow}));
    if (err_new[3].valid && err_push_ready[3]) begin
      err_drop = err_drop - err_num_t'(1);
    end
    for (int i = 0; i < ErrSources - 1; i++) begin
      err_drop = err_drop + err_num_t'(err_new[i].valid && !err_push_ready[i]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q     <= '0;
      err_num_q <= '0;
    end else begin
      err_q     <= err_pick;
      err_num_q <= err_drop + err_num_t'(err_pick.valid);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ev_bad_q <= '0;
    end else begin
      ev_bad_q <= EvCntW'($countones(bad_vec));
    end
  end

  always_comb begin
    ev_o                = '0;
    ev_o[EV_BAD_FABRIC] = ev_bad_q;
    ev_o[EV_RSX_CLEAR]  = EvCntW'(clear_sent_q);
  end

  assign err_o = '{num: err_num_q, rep: err_q};

  // ASSERTIONS
  `TN_ASSERT_INIT(BadInputPerChannel, $bits(bad_vec) == NumFabChannels)
  `TN_ASSERT_INIT(ErrCountFits, NumFabChannels + 1 < (1 << ErrNumW))
  `TN_ASSERT(ErrCountWithReport, err_o.rep.valid |-> err_o.num != '0)
  `TN_ASSERT(ErrCountsBadInput, err_drop <= err_num_t'($countones(bad_vec)))
  `TN_ASSERT_NEVER(SnoopQueueOverflow, snp_push && !snp_push_ready)
  `TN_ASSERT(SnoopsWithinQueue, snp_push |-> (snp_count < SnpCountW'(SnpQDepth)))
  `TN_ASSERT(SnoopPopHasHead, snp_q_pop_i |-> snp_q_valid_o)
  `TN_ASSERT_ONEHOT0(ReqOneGrant, req_gnt)
  `TN_ASSERT(MshrReqHeld, (mshr_req_valid_i && !mshr_req_ready_o) |=> mshr_req_valid_i)
  `TN_ASSERT(WbReqHeld, (wb_req_valid_i && !wb_req_ready_o) |=> wb_req_valid_i)
  `TN_ASSERT(WbWdatHeld, (wb_wdat_valid_i && !wb_wdat_ready_o) |=> wb_wdat_valid_i)
  `TN_ASSERT(SnpWdatHeld, (snp_wdat_valid_i && !snp_wdat_ready_o) |=> snp_wdat_valid_i)
  `TN_ASSERT(SnpSrspHeld, (snp_srsp_valid_i && !snp_srsp_ready_o) |=> snp_srsp_valid_i)
  `TN_ASSERT(MshrSrspHeld, (mshr_srsp_valid_i && !mshr_srsp_ready_o) |=> mshr_srsp_valid_i)
  `TN_ASSERT(SnpWdatIsSnoop, snp_wdat_valid_i |-> snp_wdat_i.snoop)
  `TN_ASSERT(WbWdatNotSnoop, wb_wdat_valid_i |-> !wb_wdat_i.snoop)
  `TN_ASSERT(SnpSrspIsSnoop, snp_srsp_valid_i |-> (snp_srsp_i.op == SRSP_SNOOP))
  `TN_ASSERT(MshrSrspIsFillAck, mshr_srsp_valid_i |-> (mshr_srsp_i.op == SRSP_FILL_ACK))
  `TN_ASSERT(WbReqIdRange, wb_req_valid_i |-> (wb_req_i.id >= FabIdW'(WbIdBase)))
  `TN_ASSERT(MshrReqIdRange, mshr_req_valid_i |-> (mshr_req_i.id < FabIdW'(NumMshr)))
  `TN_ASSERT_NEVER(ClearWhileInFlight, rs_clear_gnt_o && clear_busy_i)
  `TN_ASSERT_NEVER(ClearAckWithGrant, rs_clear_gnt_o && rs_clear_ack_o)
  `TN_ASSERT(ClearSentNextCycle, rs_clear_gnt_o |=> req_valid_o && (req_o.op == REQ_READ_SET_CLEAR))
  `TN_ASSERT(ClearHasThreads, req_valid_o && (req_o.op == REQ_READ_SET_CLEAR) |-> req_o.marks != '0)
  `TN_ASSERT(ReqMarksOnlyWriteBackOrClear, req_valid_o && (req_o.marks != '0)
                                           |-> (req_o.op inside {REQ_WRITE_BACK, REQ_READ_SET_CLEAR}))
  `TN_ASSERT_NEVER(ClearFromUnit, (mshr_req_valid_i && (mshr_req_i.op == REQ_READ_SET_CLEAR))
                                  || (wb_req_valid_i && (wb_req_i.op == REQ_READ_SET_CLEAR)))
  `TN_ASSERT_NEVER(BadMarkQueued, snp_push && ((snp_checked.marks & rs_idle_i) != '0))
  `TN_ASSERT_KNOWN(ValidsKnown, {mshr_req_valid_i, wb_req_valid_i, mshr_wdat_valid_i,
                                 wb_wdat_valid_i, snp_wdat_valid_i, mshr_srsp_valid_i,
                                 snp_srsp_valid_i, snp_q_pop_i, slot_free_i, req_credit_i,
                                 wdat_credit_i, srsp_credit_i, snp_valid_i, rsp_valid_i,
                                 rdat_valid_i, clear_busy_i, rs_clear_req_i, rs_idle_i})

  // COVER
  `TN_COVER(BadInputsTogether, ev_bad_q > EvCntW'(1))
  `TN_COVER(ErrorsWaiting, $countones(err_req) > 1)
  `TN_COVER(ErrorReportDropped, (err_req & ~err_push_ready) != '0)
  `TN_COVER(RspAndRdatBadTogether, (rsp_err != ERR_NONE) && (rdat_err != ERR_NONE))
  `TN_COVER(CreditAtMaximum, req_overflow || wdat_overflow || srsp_overflow)
  `TN_COVER(SnoopQueueFull, snp_count == SnpCountW'(SnpQDepth))
  `TN_COVER(SnoopBeyondCredit, snp_bad)
  `TN_COVER(ReqBothWaiting, mshr_req_valid_i && wb_req_valid_i && req_avail)
  `TN_COVER(WdatAllWaiting, snp_wdat_valid_i && wb_wdat_valid_i && mshr_wdat_valid_i)
  `TN_COVER(ClearSent, clear_sent_q)
  `TN_COVER(ClearAheadOfUnits, clear_pick && (mshr_req_valid_i || wb_req_valid_i))
  `TN_COVER(ClearWaitsForCredit, (rs_clear_req_i != '0) && !req_avail)
  `TN_COVER(SnoopBadMark, snp_bad_mark)
  `TN_COVER(SnoopBadAndGoodMark, snp_bad_mark && (snp_checked.marks != '0))
  `TN_COVER(SnoopAndRdatBadMark, snp_bad_mark && (rdat_err == ERR_FAB_BAD_MARK))

endmodule
