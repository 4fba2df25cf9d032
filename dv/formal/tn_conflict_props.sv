// Conflict check properties, bound into every tn_conflict.
`include "tn_assert.svh"

module tn_conflict_props
  import tn_pkg::*;
(
    input logic         clk_i,
    input logic         rst_ni,
    input txn_state_t   txn_i,
    input s_snp_check_t snp_check_i,
    input snp_verdict_t snp_verdict_o,
    input abort_req_t   snp_abort_o
);

  // A present line with R and W clear is only prefetched or read by unretired loads
  logic spec_only;
  logic raises;

  assign spec_only = snp_check_i.present && !snp_check_i.state.r && !snp_check_i.state.w;
  assign raises    = snp_abort_o.valid || snp_verdict_o.aborts;

  // SIMULATION
  `TN_ASSERT_NEVER(SpecOnlyNoAbort, spec_only && raises)

  // PROOF
`ifdef FORMAL
  logic init_q = 1'b1;

  always @(posedge clk_i) init_q <= 1'b0;

  always @(*) begin
    if (init_q) assume (!rst_ni);
  end

  always @(*) begin
    if (rst_ni) spec_only_no_abort : assert (!(spec_only && raises));
  end

  always @(*) begin
    if (rst_ni) begin
      prefetch_checked : cover (spec_only && snp_check_i.valid && txn_i.active && snp_check_i.state.p
                                && snp_check_i.op == SNP_INVALID && !snp_check_i.evict);
      write_set_aborts : cover (snp_check_i.valid && snp_check_i.present && snp_check_i.state.w
                                && snp_abort_o.valid);
    end
  end
`endif

endmodule

bind tn_conflict tn_conflict_props u_props (.*);
