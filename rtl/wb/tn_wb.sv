// Writeback buffer, clean-before-write entries and victim notices.
module tn_wb
  import tn_pkg::*;
(
  input  logic                                   clk_i,
  input  logic                                   rst_ni,

  // ALLOCATION
  input  evict_t                                 evict_i,
  input  clean_t                                 clean_i,
  output logic                                   wb_free_o,
  output logic                                   ntc_free_o,
  output logic            [NtcIdW-1:0]           ntc_next_id_o,

  // SEARCHES
  input  line_query_t                            s_query_i,
  output logic                                   s_hit_o,
  input  line_query_t                            m_query_i,
  output logic                                   m_hit_o,
  input  line_query_t     [2:0]                  srch_i,
  output logic            [2:0]                  srch_hit_o,
  input  line_query_t                            snp_query_i,
  output wb_snp_rsp_t                            snp_rsp_o,

  // FABRIC
  output logic                                   req_valid_o,
  output fab_req_t                               req_o,
  input  logic                                   req_ready_i,
  output logic                                   wdat_valid_o,
  output fab_wdat_t                              wdat_o,
  input  logic                                   wdat_ready_i,
  input  logic                                   rsp_valid_i,
  input  fab_rsp_t                               rsp_i,

  output ev_vec_t                                ev_o,
  output err_rep_t                               err_o
);

endmodule
