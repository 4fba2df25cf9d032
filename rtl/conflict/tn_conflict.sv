// Read-set and write-set checks of snoops, the signature and capacity aborts.
module tn_conflict
  import tn_pkg::*;
(
  input  logic                                   clk_i,
  input  logic                                   rst_ni,

  // S PIPE
  input  sig_req_t                               sig_s_req_i,
  input  s_snp_check_t                           snp_check_i,
  output snp_verdict_t                           snp_verdict_o,

  // M PIPE
  input  sig_req_t                               sig_m_req_i,
  output logic                                   sig_m_hit_o,
  input  evict_t                                 evict_i,
  input  logic                                   cap_req_i,

  // TRANSACTIONS
  input  txn_state_t                             txn_i,
  output abort_req_t                             snp_abort_o,
  output abort_req_t                             cap_abort_o,

  output ev_vec_t                                ev_o
);

endmodule
