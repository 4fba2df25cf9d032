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
    input logic rdat_reserve  // accepted response that holds a fill buffer slot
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

  // SIMULATION
  `TN_ASSERT_NEVER(PopWhenEmpty, snp_q_pop_i && !snp_q_valid_o)
  `TN_ASSERT_NEVER(SlotFreeWithoutFill, slot_free_i && slots_q == '0)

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
    .rdat_reserve(u_check.rdat_charged && u_check.rdat_accept)
);
