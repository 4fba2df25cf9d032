// Snoop sequencing through the S pipe and snoop responses.
module tn_snoop
  import tn_pkg::*;
(
  input  logic                                   clk_i,
  input  logic                                   rst_ni,

  // SNOOP QUEUE HEAD
  input  logic                                   snp_valid_i,
  input  fab_snp_t                               snp_i,
  output logic                                   snp_pop_o,

  // S PIPE
  output s_snp_req_t                             s_req_o,
  input  logic                                   s_ready_i,
  input  snp_verdict_t                           verdict_i,
  input  s_snp_done_t                            s_done_i,

  // WRITEBACK BUFFER
  output line_query_t                            wb_query_o,
  input  wb_snp_rsp_t                            wb_rsp_i,

  // FABRIC
  output logic                                   srsp_valid_o,
  output fab_srsp_t                              srsp_o,
  input  logic                                   srsp_ready_i,
  output logic                                   wdat_valid_o,
  output fab_wdat_t                              wdat_o,
  input  logic                                   wdat_ready_i,

  output ev_vec_t                                ev_o,
  output err_rep_t                               err_o
);

endmodule
