// Credit counter of one outgoing fabric channel.
module tn_fabric_credit
  import tn_pkg::*;
#(
    parameter int unsigned MaxCredits = 16
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic credit_i,   // pulse from the L2
    input  logic spend_i,    // a message is sent in this cycle
    output logic avail_o,
    output logic overflow_o  // credit pulse that would pass the maximum
);

  `include "tn_assert.svh"

  localparam logic [CreditW-1:0] Max = CreditW'(MaxCredits);

  logic [CreditW-1:0] count_q;
  logic [CreditW-1:0] count_d;
  logic               take;

  // COUNT
  // A pulse at the maximum is refused unless a message leaves in the same cycle.
  assign overflow_o = credit_i && !spend_i && (count_q == Max);
  assign take       = credit_i && !overflow_o;
  assign avail_o    = (count_q != '0);

  always_comb begin
    count_d = count_q;
    if (take && !spend_i) begin
      count_d = count_q + 1'b1;
    end else if (!take && spend_i) begin
      count_d = count_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      count_q <= count_d;
    end
  end

  // ASSERTIONS
  `TN_ASSERT_INIT(MaxFits, MaxCredits < (1 << CreditW))
  `TN_ASSERT(SpendNeedsCredit, spend_i |-> avail_o)
  `TN_ASSERT(CountInRange, count_q <= Max)
  `TN_ASSERT_KNOWN(PulsesKnown, {credit_i, spend_i})

endmodule
