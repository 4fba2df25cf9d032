// Fabric channel endpoints, credits, input queues and message checks.
module tn_fabric
  import tn_pkg::*;
(
  input  logic                                   clk_i,
  input  logic                                   rst_ni,

  // L2 LINK
  output logic                                   req_valid_o,
  output fab_req_t                               req_o,
  input  logic                                   req_credit_i,
  output logic                                   wdat_valid_o,
  output fab_wdat_t                              wdat_o,
  input  logic                                   wdat_credit_i,
  output logic                                   srsp_valid_o,
  output fab_srsp_t                              srsp_o,
  input  logic                                   srsp_credit_i,
  input  logic                                   snp_valid_i,
  input  fab_snp_t                               snp_i,
  output logic                                   snp_credit_o,
  input  logic                                   rsp_valid_i,
  input  fab_rsp_t                               rsp_i,
  output logic                                   rsp_credit_o,
  input  logic                                   rdat_valid_i,
  input  fab_rdat_t                              rdat_i,
  output logic                                   rdat_credit_o,

  // MISS HANDLING
  input  logic                                   mshr_req_valid_i,
  input  fab_req_t                               mshr_req_i,
  output logic                                   mshr_req_ready_o,
  input  logic                                   mshr_wdat_valid_i,
  input  fab_wdat_t                              mshr_wdat_i,
  output logic                                   mshr_wdat_ready_o,
  input  logic                                   mshr_srsp_valid_i,
  input  fab_srsp_t                              mshr_srsp_i,
  output logic                                   mshr_srsp_ready_o,
  output logic                                   mshr_rdat_valid_o,
  output fab_rdat_t                              mshr_rdat_o,
  output logic                                   mshr_rsp_valid_o,
  output fab_rsp_t                               mshr_rsp_o,
  input  logic                                   slot_free_i,

  // WRITEBACK BUFFER
  input  logic                                   wb_req_valid_i,
  input  fab_req_t                               wb_req_i,
  output logic                                   wb_req_ready_o,
  input  logic                                   wb_wdat_valid_i,
  input  fab_wdat_t                              wb_wdat_i,
  output logic                                   wb_wdat_ready_o,
  output logic                                   wb_rsp_valid_o,
  output fab_rsp_t                               wb_rsp_o,

  // SNOOPS
  output logic                                   snp_q_valid_o,
  output fab_snp_t                               snp_q_o,
  input  logic                                   snp_q_pop_i,
  input  logic                                   snp_srsp_valid_i,
  input  fab_srsp_t                              snp_srsp_i,
  output logic                                   snp_srsp_ready_o,
  input  logic                                   snp_wdat_valid_i,
  input  fab_wdat_t                              snp_wdat_i,
  output logic                                   snp_wdat_ready_o,

  output ev_vec_t                                ev_o,
  output err_rep_t                               err_o
);

endmodule
