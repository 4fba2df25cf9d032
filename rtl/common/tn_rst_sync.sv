// Reset synchronizer: asserts at once, releases two clock edges after the input does.
module tn_rst_sync (
  input  logic clk_i,
  input  logic rst_ni,
  output logic rst_no
);

  `include "tn_assert.svh"

  logic stage_q;
  logic sync_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= 1'b0;
      sync_q  <= 1'b0;
    end else begin
      stage_q <= 1'b1;
      sync_q  <= stage_q;
    end
  end

  assign rst_no = sync_q;

  // ASSERTIONS
  `TN_ASSERT_CLK(AssertFollowsInput, $past(!rst_ni) |-> !rst_no, clk_i, 1'b1)
  `TN_ASSERT_CLK(ReleaseAfterTwoEdges, $rose(rst_no) |-> $past(rst_ni, 2), clk_i, 1'b1)

endmodule
