// Incoming RSP and RDAT channels, checked against the table of requests in flight.
module tn_fabric_check
  import tn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // L2 LINK
    input  logic      rsp_valid_i,
    input  fab_rsp_t  rsp_i,
    output logic      rsp_credit_o,
    input  logic      rdat_valid_i,
    input  fab_rdat_t rdat_i,
    output logic      rdat_credit_o,

    // MESSAGES SENT
    input logic                 req_sent_i,
    input req_op_e              req_sent_op_i,
    input logic    [FabIdW-1:0] req_sent_id_i,
    input logic                 req_sent_beat_i,  // addr[5] of an uncached read
    input logic                 notice_sent_i,    // fill acknowledgement with a victim notice
    input logic    [NtcIdW-1:0] notice_sent_id_i,

    // UNITS
    output logic      mshr_rdat_valid_o,
    output fab_rdat_t mshr_rdat_o,
    output logic      mshr_rsp_valid_o,
    output fab_rsp_t  mshr_rsp_o,
    output logic      wb_rsp_valid_o,
    output fab_rsp_t  wb_rsp_o,
    input  logic      slot_free_i,

    // READ-SET EXTENSION
    input  thread_mask_t rs_idle_i,     // with the pending pulse applied
    input  logic         clear_busy_i,
    output logic         clear_ack_o,

    // BAD INPUT
    output err_e              rsp_err_o,
    output logic [FabIdW-1:0] rsp_err_id_o,
    output err_e              rdat_err_o,
    output logic [FabIdW-1:0] rdat_err_id_o
);

  `include "tn_assert.svh"

  localparam int unsigned NumIds = 1 << FabIdW;

  typedef enum logic [2:0] {
    KIND_NONE        = 3'd0,
    KIND_READ_SHARED = 3'd1,
    KIND_READ_UNIQUE = 3'd2,
    KIND_UPGRADE     = 3'd3,
    KIND_READ_UNC    = 3'd4,
    KIND_WRITE       = 3'd5
  } kind_e;

  // TABLE
  kind_e     [  NumIds-1:0] kind_q;
  logic      [  NumIds-1:0] beat0_q;
  logic      [  NumIds-1:0] beat1_q;
  logic      [  NumIds-1:0] bad0_q;  // beats of a refused response
  logic      [  NumIds-1:0] bad1_q;
  logic      [  NumIds-1:0] unc_beat_q;  // the one beat of an uncached read
  logic      [NtcDepth-1:0] notice_due_q;

  // INPUT REGISTERS
  logic                     rsp_valid_q;
  fab_rsp_t                 rsp_q;
  logic                     rdat_valid_q;
  fab_rdat_t                rdat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q  <= 1'b0;
      rdat_valid_q <= 1'b0;
    end else begin
      rsp_valid_q  <= rsp_valid_i;
      rdat_valid_q <= rdat_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rsp_valid_i) begin
      rsp_q <= rsp_i;
    end
    if (rdat_valid_i) begin
      rdat_q <= rdat_i;
    end
  end

  // CREDITS
  logic rsp_within;
  logic rdat_within;
  logic rdat_first;
  logic rdat_charged;
  logic rdat_refund;

  tn_fabric_grant #(
      .Credits(RspQDepth)
  ) u_rsp_grant (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .return_i({1'b0, rsp_valid_q && rsp_within}),
      .use_i   (rsp_valid_q),
      .within_o(rsp_within),
      .credit_o(rsp_credit_o)
  );

  // One RDAT credit covers a whole response, so only a response's first beat is charged.
  // A charged beat that is dropped reserves no fill buffer slot and gets its credit back.
  tn_fabric_grant #(
      .Credits(RdatCredits)
  ) u_rdat_grant (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .return_i({slot_free_i, rdat_refund}),
      .use_i   (rdat_charged),
      .within_o(rdat_within),
      .credit_o(rdat_credit_o)
  );

  // RDAT CHECK
  // A beat whose granted state the request cannot take belongs to a refused response. Its
  // beats are tracked apart from the good ones, because the L2 may send the good response
  // on the same id while the refused one is still in flight, and the refused response is
  // charged one credit like any other.
  kind_e rdat_kind;
  logic  rdat_two_beats;
  logic  rdat_seen;
  logic  rdat_other_seen;
  logic  rdat_state_ok;
  logic  rdat_refused;
  logic  rdat_refused_first;
  logic  rdat_refused_last;
  logic  rdat_accept;
  logic  rdat_last;
  err_e  rdat_err;

  assign rdat_kind          = kind_q[rdat_q.id];
  assign rdat_two_beats     = rdat_kind inside {KIND_READ_SHARED, KIND_READ_UNIQUE, KIND_UPGRADE};
  assign rdat_first         = !beat0_q[rdat_q.id] && !beat1_q[rdat_q.id];
  assign rdat_seen          = rdat_q.beat ? beat1_q[rdat_q.id] : beat0_q[rdat_q.id];
  assign rdat_other_seen    = rdat_q.beat ? beat0_q[rdat_q.id] : beat1_q[rdat_q.id];
  assign rdat_refused       = rdat_two_beats && !rdat_state_ok;
  assign rdat_refused_first = !bad0_q[rdat_q.id] && !bad1_q[rdat_q.id];
  assign rdat_refused_last  = rdat_q.beat ? bad0_q[rdat_q.id] : bad1_q[rdat_q.id];
  assign rdat_charged       = rdat_valid_q && (rdat_refused ? rdat_refused_first : rdat_first);

  always_comb begin
    unique case (rdat_kind)
      KIND_READ_SHARED: rdat_state_ok = (rdat_q.state == MESI_S) || (rdat_q.state == MESI_E);
      KIND_READ_UNIQUE: rdat_state_ok = (rdat_q.state == MESI_E) || (rdat_q.state == MESI_M);
      KIND_UPGRADE:     rdat_state_ok = (rdat_q.state == MESI_M);
      default:          rdat_state_ok = 1'b1;
    endcase
  end

  always_comb begin
    rdat_err = ERR_NONE;
    if (!rdat_valid_q) begin
      rdat_err = ERR_NONE;
    end else if (rdat_charged && !rdat_within) begin
      rdat_err = ERR_FAB_CREDIT;
    end else if (rdat_kind == KIND_NONE) begin
      rdat_err = ERR_FAB_BAD_ID;
    end else if (rdat_kind == KIND_WRITE) begin
      rdat_err = ERR_FAB_BAD_OP;
    end else if (rdat_refused) begin
      rdat_err = ERR_FAB_BAD_STATE;
    end else if (rdat_seen) begin
      rdat_err = ERR_FAB_DUP_BEAT;
    end else if ((rdat_kind == KIND_READ_UNC) && (rdat_q.beat != unc_beat_q[rdat_q.id])) begin
      rdat_err = ERR_FAB_DUP_BEAT;
    end
  end

  assign rdat_accept = rdat_valid_q && (rdat_err == ERR_NONE);
  assign rdat_refund = rdat_charged && rdat_within && !rdat_accept;
  assign rdat_last   = (rdat_kind == KIND_READ_UNC) || rdat_other_seen;

  // RDAT MARKS
  // Only a beat that is taken is checked, so a channel still reports one error per beat.
  thread_mask_t rdat_marks;
  thread_mask_t rdat_bad_marks;

  assign rdat_marks     = rdat_two_beats ? rdat_q.marks : '0;
  assign rdat_bad_marks = rdat_accept ? (rdat_marks & rs_idle_i) : '0;

  // RSP CHECK
  kind_e rsp_kind;
  logic  rsp_started;
  logic  rsp_notice_due;
  logic  rsp_accept;
  logic  rsp_to_wb;
  logic  rsp_meets_rdat;
  logic  rsp_clear_ack;
  err_e  rsp_err;

  assign rsp_kind       = kind_q[rsp_q.id];
  assign rsp_started    = beat0_q[rsp_q.id] || beat1_q[rsp_q.id];
  assign rsp_notice_due = (rsp_q.id < FabIdW'(NtcDepth)) && notice_due_q[rsp_q.id[NtcIdW-1:0]];

  // No answer of one request comes on both RSP and RDAT, so a pair on one id in one cycle
  // is refused on RSP and leaves the table to the beat.
  assign rsp_meets_rdat = rdat_valid_q && (rdat_q.id == rsp_q.id);

  always_comb begin
    rsp_err = ERR_NONE;
    if (!rsp_valid_q) begin
      rsp_err = ERR_NONE;
    end else if (!rsp_within) begin
      rsp_err = ERR_FAB_CREDIT;
    end else if (rsp_q.op == RSP_CLEAR_ACK) begin
      rsp_err = clear_busy_i ? ERR_NONE : ERR_FAB_BAD_OP;
    end else if (rsp_q.op == RSP_NOTICE_ACK) begin
      rsp_err = rsp_notice_due ? ERR_NONE : ERR_FAB_BAD_OP;
    end else if (rsp_kind == KIND_NONE) begin
      rsp_err = ERR_FAB_BAD_ID;
    end else if (rsp_meets_rdat) begin
      rsp_err = ERR_FAB_BAD_OP;
    end else if (rsp_q.op == RSP_GRANT) begin
      rsp_err = ((rsp_kind == KIND_UPGRADE) && !rsp_started) ? ERR_NONE : ERR_FAB_BAD_OP;
    end else begin
      rsp_err = (rsp_kind == KIND_WRITE) ? ERR_NONE : ERR_FAB_BAD_OP;
    end
  end

  assign rsp_accept        = rsp_valid_q && (rsp_err == ERR_NONE);
  assign rsp_clear_ack     = rsp_accept && (rsp_q.op == RSP_CLEAR_ACK);
  assign rsp_to_wb         = (rsp_q.op == RSP_NOTICE_ACK) || (rsp_q.id >= FabIdW'(WbIdBase));

  // ROUTING
  always_comb begin
    mshr_rdat_o       = rdat_q;
    mshr_rdat_o.marks = rdat_marks & ~rs_idle_i;
  end

  assign mshr_rdat_valid_o = rdat_accept;
  assign mshr_rsp_valid_o  = rsp_accept && !rsp_to_wb && !rsp_clear_ack;
  assign mshr_rsp_o        = rsp_q;
  assign wb_rsp_valid_o    = rsp_accept && rsp_to_wb && !rsp_clear_ack;
  assign wb_rsp_o          = rsp_q;
  assign clear_ack_o       = rsp_clear_ack;

  assign rsp_err_o         = rsp_err;
  assign rsp_err_id_o      = rsp_q.id;
  assign rdat_err_o        = (rdat_bad_marks != '0) ? ERR_FAB_BAD_MARK : rdat_err;
  assign rdat_err_id_o     = rdat_q.id;

  // TABLE UPDATE
  // Answers close the old request before a new request on the same id opens, because a
  // request recorded here leaves the L1 only in the next cycle.
  kind_e sent_kind;

  always_comb begin
    unique case (req_sent_op_i)
      REQ_READ_SHARED:   sent_kind = KIND_READ_SHARED;
      REQ_READ_UNIQUE:   sent_kind = KIND_READ_UNIQUE;
      REQ_UPGRADE:       sent_kind = KIND_UPGRADE;
      REQ_READ_UNCACHED: sent_kind = KIND_READ_UNC;
      default:           sent_kind = KIND_WRITE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kind_q       <= {NumIds{KIND_NONE}};
      beat0_q      <= '0;
      beat1_q      <= '0;
      bad0_q       <= '0;
      bad1_q       <= '0;
      unc_beat_q   <= '0;
      notice_due_q <= '0;
    end else begin
      if (rdat_accept) begin
        if (rdat_last) begin
          kind_q[rdat_q.id]  <= KIND_NONE;
          beat0_q[rdat_q.id] <= 1'b0;
          beat1_q[rdat_q.id] <= 1'b0;
        end else if (rdat_q.beat) begin
          beat1_q[rdat_q.id] <= 1'b1;
        end else begin
          beat0_q[rdat_q.id] <= 1'b1;
        end
      end

      if (rdat_err == ERR_FAB_BAD_STATE) begin
        if (rdat_refused_last) begin
          bad0_q[rdat_q.id] <= 1'b0;
          bad1_q[rdat_q.id] <= 1'b0;
        end else if (rdat_q.beat) begin
          bad1_q[rdat_q.id] <= 1'b1;
        end else begin
          bad0_q[rdat_q.id] <= 1'b1;
        end
      end

      if (rsp_accept && !(rsp_q.op inside {RSP_NOTICE_ACK, RSP_CLEAR_ACK})) begin
        kind_q[rsp_q.id] <= KIND_NONE;
      end

      if (rsp_accept && (rsp_q.op == RSP_NOTICE_ACK)) begin
        notice_due_q[rsp_q.id[NtcIdW-1:0]] <= 1'b0;
      end

      if (req_sent_i) begin
        kind_q[req_sent_id_i]     <= sent_kind;
        beat0_q[req_sent_id_i]    <= 1'b0;
        beat1_q[req_sent_id_i]    <= 1'b0;
        bad0_q[req_sent_id_i]     <= 1'b0;
        bad1_q[req_sent_id_i]     <= 1'b0;
        unc_beat_q[req_sent_id_i] <= req_sent_beat_i;
      end

      if (notice_sent_i) begin
        notice_due_q[notice_sent_id_i] <= 1'b1;
      end
    end
  end

  // ASSERTIONS
  `TN_ASSERT_INIT(IdsCoverWriteback, WbIdBase + WbDepth <= NumIds)
  `TN_ASSERT_INIT(NoticeIdsFit, NtcDepth <= NumIds)
  `TN_ASSERT(IdNotReused, req_sent_i |-> kind_q[req_sent_id_i] == KIND_NONE)
  `TN_ASSERT(NoticeIdNotReused, (notice_sent_i) |-> !notice_due_q[notice_sent_id_i])
  `TN_ASSERT(
      WritebackIdsOnlyWrite,
      (req_sent_i && (req_sent_id_i >= FabIdW'(WbIdBase))) |-> (req_sent_op_i inside {REQ_WRITE_BACK, REQ_WRITE_CLEAN}))
  `TN_ASSERT(AcceptOnlyValid, (rdat_accept || rsp_accept) |-> (rdat_valid_q || rsp_valid_q))
  `TN_ASSERT_NEVER(RouteBoth, mshr_rsp_valid_o && wb_rsp_valid_o)
  `TN_ASSERT_NEVER(RefundAccepted, rdat_refund && rdat_accept)
  `TN_ASSERT_KNOWN(InputValidsKnown, {rsp_valid_i, rdat_valid_i, req_sent_i, notice_sent_i})
  `TN_COVER(UpgradeAnsweredWithData, rdat_accept && (rdat_kind == KIND_UPGRADE))
  `TN_COVER(UncachedReadAnswered, rdat_accept && (rdat_kind == KIND_READ_UNC))
  `TN_COVER(BeatsOutOfOrder, rdat_accept && rdat_q.beat && rdat_first)
  `TN_COVER(RefusedResponse, rdat_err == ERR_FAB_BAD_STATE)
  `TN_COVER(RefusedBesideGood, rdat_accept && (bad0_q[rdat_q.id] || bad1_q[rdat_q.id]))
  `TN_COVER(DuplicateBeat, rdat_err == ERR_FAB_DUP_BEAT)
  `TN_COVER(RdatRefund, rdat_refund)
  `TN_COVER(NoticeAcknowledged, rsp_accept && (rsp_q.op == RSP_NOTICE_ACK))
  `TN_ASSERT(RspKnown, rsp_valid_q |-> !$isunknown(rsp_q))
  `TN_ASSERT(ClearAckOnlyInFlight, clear_ack_o |-> clear_busy_i)
  `TN_ASSERT_NEVER(ClearAckRouted, clear_ack_o && (mshr_rsp_valid_o || wb_rsp_valid_o))
  `TN_ASSERT_NEVER(BadMarkToMshr, mshr_rdat_valid_o && ((mshr_rdat_o.marks & rs_idle_i) != '0))
  `TN_ASSERT(MarksOnlyOnReads,
             mshr_rdat_valid_o && (mshr_rdat_o.marks != '0) |-> rdat_two_beats)
  `TN_COVER(ClearAcknowledged, clear_ack_o)
  `TN_COVER(ClearAckNotInFlight, rsp_valid_q && rsp_within && (rsp_q.op == RSP_CLEAR_ACK)
                                 && !clear_busy_i)
  `TN_COVER(RdatBadMark, rdat_bad_marks != '0)
  `TN_COVER(RdatBadAndGoodMark, (rdat_bad_marks != '0) && (mshr_rdat_o.marks != '0))
  `TN_COVER(UncachedReadWithMarks, rdat_accept && (rdat_kind == KIND_READ_UNC)
                                   && (rdat_q.marks != '0))

endmodule
