// Conflict check properties, bound into every tn_conflict.
`include "tn_assert.svh"

module tn_conflict_props
  import tn_pkg::*;
(
    input logic                          clk_i,
    input logic                          rst_ni,
    input txn_state_t   [NumThreads-1:0] txn_i,
    input s_snp_check_t                  snp_check_i,
    input snp_verdict_t                  snp_verdict_o,
    input abort_req_t   [NumThreads-1:0] snp_abort_o
);

  // A present line with R0, R1 and W clear is only prefetched or read by unretired loads
  logic         spec_only;
  thread_mask_t raises;

  assign spec_only = snp_check_i.present && snp_check_i.state.r == '0 && !snp_check_i.state.w;

  always_comb begin
    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      raises[thread] = snp_abort_o[thread].valid || snp_verdict_o.aborts[thread];
    end
  end

  // SIMULATION
  `TN_ASSERT_NEVER(SpecOnlyNoAbort, spec_only && raises != '0)

  // PROOF
`ifdef FORMAL
  logic init_q = 1'b1;

  always @(posedge clk_i) init_q <= 1'b0;

  always @(*) begin
    if (init_q) assume (!rst_ni);
  end

  always @(*) begin
    if (rst_ni) begin
      spec_only_no_abort_t0 : assert (!(spec_only && raises[0]));
      spec_only_no_abort_t1 : assert (!(spec_only && raises[1]));
    end
  end

  always @(*) begin
    if (rst_ni) begin
      prefetch_checked : cover (spec_only && snp_check_i.valid && txn_i[0].active
                                && snp_check_i.state.p && snp_check_i.op == SNP_INVALID
                                && !snp_check_i.evict);
      prefetch_checked_both : cover (spec_only && snp_check_i.valid && txn_i[0].active
                                     && txn_i[1].active && snp_check_i.state.p
                                     && snp_check_i.op == SNP_INVALID && !snp_check_i.evict);
      write_set_aborts : cover (snp_check_i.valid && snp_check_i.present && snp_check_i.state.w
                                && snp_abort_o[snp_check_i.state.owner].valid);
      write_set_aborts_t1 : cover (snp_check_i.valid && snp_check_i.present && snp_check_i.state.w
                                   && snp_check_i.state.owner == 1'b1 && snp_abort_o[1].valid
                                   && !snp_abort_o[0].valid && txn_i[0].active);
      both_abort : cover (snp_abort_o[0].valid && snp_abort_o[1].valid);
    end
  end
`endif

endmodule

bind tn_conflict tn_conflict_props u_props (.*);
