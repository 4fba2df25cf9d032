// Round-robin arbiter whose priority moves past a grant once it is accepted.
module tn_rr_arb #(
  parameter int unsigned Num = 4
) (
  input  logic           clk_i,
  input  logic           rst_ni,
  input  logic [Num-1:0] req_i,
  input  logic           accept_i,
  output logic [Num-1:0] gnt_o
);

  `include "tn_assert.svh"

  logic [Num-1:0] mask_q;  // requesters after the last accepted grant
  logic [Num-1:0] masked_req;
  logic [Num-1:0] pick;

  // GRANT
  // The lowest set bit of the requests above the last grant wins, else the lowest of all.
  assign masked_req = req_i & mask_q;
  assign pick       = (masked_req != '0) ? masked_req : req_i;
  assign gnt_o      = pick & (~pick + 1'b1);

  // PRIORITY
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '1;
    end else if (accept_i && (gnt_o != '0)) begin
      mask_q <= ~(gnt_o | (gnt_o - 1'b1));
    end
  end

  // ASSERTIONS
  `TN_ASSERT_INIT(NumAtLeastOne, Num >= 1)
  `TN_ASSERT_ONEHOT0(GrantOneHot, gnt_o)
  `TN_ASSERT(GrantOnlyToRequester, (gnt_o & ~req_i) == '0)
  `TN_ASSERT(GrantWhenRequested, (req_i != '0) |-> (gnt_o != '0))
  `TN_ASSERT_KNOWN(InputsKnown, {req_i, accept_i})

endmodule
