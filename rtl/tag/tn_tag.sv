// Tag copies, line state, replacement, and the S and M pipes.
module tn_tag
  import tn_pkg::*;
(
  input  logic                                   clk_i,
  input  logic                                   rst_ni,

  // LOAD PIPES
  input  tag_lookup_req_t [NumLdPorts-1:0]       lp_tag_req_i,
  output tag_lookup_rsp_t [NumLdPorts-1:0]       lp_tag_rsp_o,
  input  line_ref_t       [NumLdPorts-1:0]       lp_pclr_i,
  input  line_ref_t       [NumLdPorts-1:0]       lp_poison_i,
  input  line_ref_t       [NumRetire-1:0]        ret_rset_i,
  output line_ref_t                              s_loss_o,
  output line_ref_t                              m_loss_o,

  // S PIPE REQUESTERS
  input  s_snp_req_t                             snp_req_i,
  output logic                                   snp_ready_o,
  output s_snp_done_t                            snp_done_o,
  input  s_drain_req_t                           drain_req_i,
  output logic                                   drain_ready_o,
  output s_drain_done_t                          drain_done_o,
  input  scrub_req_t                             scrub_req_i,
  output logic                                   scrub_ready_o,

  // M PIPE REQUESTERS
  input  inst_req_t                              inst_req_i,
  output logic                                   inst_ready_o,
  output inst_done_t                             inst_done_o,
  output fb_rd_req_t                             inst_rd_o,
  input  logic            [BeatW-1:0]            inst_rd_data_i,
  input  probe_req_t                             own_probe_i,
  output logic                                   own_probe_ready_o,
  input  probe_req_t                             pf_probe_i,
  output logic                                   pf_probe_ready_o,
  output probe_rsp_t                             probe_rsp_o,
  output evict_t                                 evict_o,

  // CONFLICT CHECK AND SIGNATURE
  output sig_req_t                               sig_s_req_o,
  output s_snp_check_t                           snp_check_o,
  output sig_req_t                               sig_m_req_o,
  input  logic                                   sig_m_hit_i,
  output logic                                   cap_req_o,

  // WRITEBACK BUFFER
  output clean_t                                 clean_o,
  output line_query_t                            wb_s_query_o,
  input  logic                                   wb_s_hit_i,
  output line_query_t                            wb_m_query_o,
  input  logic                                   wb_m_hit_i,
  input  logic                                   wb_free_i,
  input  logic                                   ntc_free_i,

  // DATA ARRAY
  output prd_req_t        [1:0]                  prd_req_o,
  input  prd_rsp_t        [1:0]                  prd_rsp_i,
  output dwr_req_t        [1:0]                  dwr_req_o,

  // TRANSACTIONS
  input  txn_state_t                             txn_i,

  // CONFIGURATION AND STATUS
  input  cfg_t                                   cfg_i,
  output ev_vec_t                                ev_o,
  output err_rep_t                               err_o
);

endmodule
