// Credit properties of the fabric endpoints, bound into tn_fabric and its counters.
`include "tn_assert.svh"

module tn_fabric_credit_props
  import tn_pkg::*;
(
    input logic               clk_i,
    input logic               rst_ni,
    input logic               spend_i,
    input logic [CreditW-1:0] count_q,
    input logic [CreditW-1:0] max
);

  // SIMULATION
  `TN_ASSERT_NEVER(SpendBelowZero, spend_i && count_q == '0)
  `TN_ASSERT_NEVER(CountAboveMax, count_q > max)

  // PROOF
`ifdef FORMAL
  always @(*) begin
    if (rst_ni) begin
      spend_below_zero : assert (!(spend_i && count_q == '0));
      count_above_max : assert (!(count_q > max));
    end
  end
`endif

endmodule

module tn_fabric_grant_props
  import tn_pkg::*;
(
    input logic               clk_i,
    input logic               rst_ni,
    input logic [CreditW-1:0] pending_q,
    input logic [CreditW-1:0] held_q,
    input logic               credit_q,
    input logic [CreditW-1:0] credits
);

  // Every credit is either waiting for its pulse, on the wire, or held by the L2
  logic [CreditW+1:0] total;

  assign total = (CreditW+2)'(pending_q) + (CreditW+2)'(held_q) + (CreditW+2)'(credit_q);

  // SIMULATION
  `TN_ASSERT_NEVER(GrantAboveMax, total > (CreditW+2)'(credits))

  // PROOF
`ifdef FORMAL
  always @(*) begin
    if (rst_ni) grant_above_max : assert (!(total > (CreditW+2)'(credits)));
  end
`endif

endmodule

module tn_fabric_props
  import tn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic snp_q_valid_o,
    input logic snp_q_pop_i,
    input logic slot_free_i,
    input logic rdat_reserve,  // accepted response that holds a fill buffer slot

    input logic         req_valid_o,
    input fab_req_t     req_o,
    input thread_mask_t rs_clear_req_i,
    input logic         clear_busy_i,
    input logic         rs_clear_gnt_o,
    input logic         rs_clear_ack_o,

    input thread_mask_t rs_idle_i,
    input logic         mshr_rdat_valid_o,
    input fab_rdat_t    mshr_rdat_o,
    input logic         mshr_rsp_valid_o,
    input logic         wb_rsp_valid_o,
    input logic         rdat_read,  // the beat answers a ReadShared, ReadUnique or Upgrade
    input logic         snp_push,
    input fab_snp_t     snp_pushed,
    input ev_vec_t      ev_o,

    input logic         [NumFabChannels-1:0] bad_vec,     // bad input of each channel
    input logic         [               3:0] err_queued,  // reports waiting in the queues
    input err_bundle_t                       err_o
);

  // Fill buffer slots held by accepted responses
  logic [CreditW-1:0] slots_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slots_q <= '0;
    end else begin
      slots_q <= slots_q + CreditW'(rdat_reserve) - CreditW'(slot_free_i);
    end
  end

  // The conflict unit's clear in flight: loaded at the grant, emptied by the acknowledgement
  thread_mask_t clear_q;
  thread_mask_t granted_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_q   <= '0;
      granted_q <= '0;
    end else begin
      if (rs_clear_gnt_o) begin
        clear_q <= rs_clear_req_i;
      end else if (rs_clear_ack_o) begin
        clear_q <= '0;
      end
      granted_q <= rs_clear_gnt_o ? rs_clear_req_i : '0;
    end
  end

  // Reports raised and not yet counted on err_o. Each bad input raises one report, which
  // err_o counts in the next cycle if it is dropped, or else when it leaves its queue.
  logic [5:0] err_balance_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_balance_q <= '0;
    end else begin
      err_balance_q <= err_balance_q + 6'($countones(bad_vec)) - 6'(err_o.num);
    end
  end

  // SIMULATION
  `TN_ASSERT_NEVER(PopWhenEmpty, snp_q_pop_i && !snp_q_valid_o)
  `TN_ASSERT_NEVER(SlotFreeWithoutFill, slot_free_i && slots_q == '0)
  `TN_ASSERT(EveryReportCounted, err_balance_q == 6'(err_queued) + 6'(err_o.num))

  // PROOF
`ifdef FORMAL
  logic init_q = 1'b1;

  always @(posedge clk_i) init_q <= 1'b0;

  // The snoop unit pops only a queue that holds a snoop, and a fill buffer slot frees
  // only after the response that took it
  always @(*) begin
    if (init_q) assume (!rst_ni);
    if (rst_ni) begin
      assume (!(snp_q_pop_i && !snp_q_valid_o));
      assume (!(slot_free_i && slots_q == '0));
      assume (clear_busy_i == (clear_q != '0));
      assume (!((rs_clear_req_i != '0) && clear_busy_i));
    end
  end

  // A clear goes out with the threads of its grant, and only one is in flight
  always @(*) begin
    if (rst_ni) begin
      clear_only_idle : assert (!(rs_clear_gnt_o && (clear_q != '0)));
      clear_ack_in_flight : assert (!(rs_clear_ack_o && (clear_q == '0)));
      clear_message : assert (!(granted_q != '0) || (req_valid_o && req_o.op == REQ_READ_SET_CLEAR
                                                     && req_o.marks == granted_q
                                                     && req_o.id == '0 && req_o.addr == '0
                                                     && req_o.be == '0 && !req_o.keep_sharer));
      clear_ack_not_routed : assert (!(rs_clear_ack_o && (mshr_rsp_valid_o || wb_rsp_valid_o)));
    end
  end

  // No mark of an IDLE thread goes on, and only read answers carry marks
  always @(*) begin
    if (rst_ni) begin
      rdat_no_bad_mark : assert (!(mshr_rdat_valid_o && ((mshr_rdat_o.marks & rs_idle_i) != '0)));
      rdat_marks_on_reads : assert (!(mshr_rdat_valid_o && (mshr_rdat_o.marks != '0) && !rdat_read));
      snoop_no_bad_mark : assert (!(snp_push && ((snp_pushed.marks & rs_idle_i) != '0)));
      bad_fabric_within_channels : assert (ev_o[EV_BAD_FABRIC] <= EvCntW'(NumFabChannels));
      every_report_counted : assert (err_balance_q == 6'(err_queued) + 6'(err_o.num));
    end
  end
`endif

endmodule

bind tn_fabric_credit tn_fabric_credit_props u_props (
    .clk_i,
    .rst_ni,
    .spend_i,
    .count_q,
    .max(Max)
);

bind tn_fabric_grant tn_fabric_grant_props u_props (
    .clk_i,
    .rst_ni,
    .pending_q,
    .held_q,
    .credit_q,
    .credits(CreditW'(Credits))
);

bind tn_fabric tn_fabric_props u_props (
    .clk_i,
    .rst_ni,
    .snp_q_valid_o,
    .snp_q_pop_i,
    .slot_free_i,
    .rdat_reserve(u_check.rdat_charged && u_check.rdat_accept),
    .req_valid_o,
    .req_o,
    .rs_clear_req_i,
    .clear_busy_i,
    .rs_clear_gnt_o,
    .rs_clear_ack_o,
    .rs_idle_i,
    .mshr_rdat_valid_o,
    .mshr_rdat_o,
    .mshr_rsp_valid_o,
    .wb_rsp_valid_o,
    .rdat_read(u_check.rdat_two_beats),
    .snp_push,
    .snp_pushed(snp_checked),
    .bad_vec,
    .err_queued(4'(err_count[0]) + 4'(err_count[1]) + 4'(err_count[2]) + 4'(err_count[3])),
    .err_o,
    .ev_o
);
