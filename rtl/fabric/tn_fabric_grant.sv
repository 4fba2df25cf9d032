// Credits that the L1 grants on one incoming fabric channel.
module tn_fabric_grant
  import tn_pkg::*;
#(
    parameter int unsigned Credits = 4
) (
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic [1:0] return_i,  // credits freed in this cycle
    input  logic       use_i,     // message arrived
    output logic       within_o,  // the L2 held a credit for it
    output logic       credit_o
);

  `include "tn_assert.svh"

  logic [CreditW-1:0] pending_q;  // freed, pulse not yet sent
  logic [CreditW-1:0] held_q;  // pulsed, not yet used by the L2
  logic               credit_q;
  logic               send;

  // GRANT
  // Reset loads the whole allowance into the pending count, so the initial credits leave
  // one pulse per cycle by the same path as returned ones.
  assign send     = (pending_q != '0);
  assign within_o = (held_q != '0);
  assign credit_o = credit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= CreditW'(Credits);
      held_q    <= '0;
      credit_q  <= 1'b0;
    end else begin
      pending_q <= pending_q - CreditW'(send) + CreditW'(return_i[0]) + CreditW'(return_i[1]);
      held_q    <= held_q + CreditW'(credit_q) - CreditW'(use_i && within_o);
      credit_q  <= send;
    end
  end

  // ASSERTIONS
  `TN_ASSERT_INIT(CreditsFit, Credits < (1 << CreditW))
  `TN_ASSERT(NoCreditCreated, pending_q + held_q + CreditW'(credit_q) <= CreditW'(Credits))
  `TN_ASSERT_KNOWN(InputsKnown, {return_i, use_i})

endmodule
