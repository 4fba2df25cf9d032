// Load and store side: load pipes, load tracking, store merge buffer, retire and notices.
module tn_lsu
  import tn_pkg::*;
(
  input  logic                                   clk_i,
  input  logic                                   rst_ni,

  // LOAD PORTS
  input  logic            [NumLdPorts-1:0]       ld_req_valid_i,
  output logic            [NumLdPorts-1:0]       ld_req_ready_o,
  input  ld_req_t         [NumLdPorts-1:0]       ld_req_i,
  output logic            [NumLdPorts-1:0]       ld_rsp_valid_o,
  output ld_rsp_t         [NumLdPorts-1:0]       ld_rsp_o,
  output logic            [NumLdPorts-1:0]       ld_cor_valid_o,
  output ld_cor_t         [NumLdPorts-1:0]       ld_cor_o,

  // STORE PORT
  input  logic                                   st_req_valid_i,
  output logic                                   st_req_ready_o,
  input  st_req_t                                st_req_i,
  output logic                                   st_idle_o,

  // RETIRE, SQUASH AND NOTICES
  input  logic            [NumRetire-1:0]        ret_valid_i,
  input  logic            [NumRetire-1:0][LqIdW-1:0] ret_lq_id_i,
  input  logic                                   sq_valid_i,
  input  logic            [LqDepth-1:0]          sq_mask_i,
  output logic                                   ntc_valid_o,
  output logic            [LqDepth-1:0]          ntc_mask_o,

  // TAG PIPE
  output tag_lookup_req_t [NumLdPorts-1:0]       lp_tag_req_o,
  input  tag_lookup_rsp_t [NumLdPorts-1:0]       lp_tag_rsp_i,
  output line_ref_t       [NumLdPorts-1:0]       lp_pclr_o,
  output line_ref_t       [NumLdPorts-1:0]       lp_poison_o,
  output line_ref_t       [NumRetire-1:0]        ret_rset_o,
  output s_drain_req_t                           drain_req_o,
  input  logic                                   drain_ready_i,
  input  s_drain_done_t                          drain_done_i,
  output probe_req_t                             own_probe_o,
  input  logic                                   own_probe_ready_i,
  output scrub_req_t                             scrub_req_o,
  input  logic                                   scrub_ready_i,
  input  line_ref_t                              s_loss_i,
  input  line_ref_t                              m_loss_i,

  // DATA ARRAY
  output lp_rd_req_t      [NumLdPorts-1:0]       lp_rd_req_o,
  input  logic            [NumLdPorts-1:0]       lp_bank_busy_i,
  input  lp_rd_rsp_t      [NumLdPorts-1:0]       lp_rd_rsp_i,
  input  logic            [NumLdPorts-1:0][WordW-1:0] lp_cor_data_i,

  // MISS HANDLING
  output miss_req_t       [NumLdPorts-1:0]       lp_miss_req_o,
  output logic            [NumLdPorts-1:0]       lp_miss_go_o,
  input  miss_rsp_t       [NumLdPorts-1:0]       lp_miss_rsp_i,
  input  own_rsp_t                               own_rsp_i,
  input  mshr_done_t                             mshr_done_i,
  input  slot_ev_t                               slot_ready_i,
  output slot_ev_t                               slot_done_o,
  output fb_rd_req_t      [NumLdPorts-1:0]       fb_rd_req_o,
  input  fb_rd_rsp_t      [NumLdPorts-1:0]       fb_rd_rsp_i,
  output logic                                   unc_st_valid_o,
  output st_req_t                                unc_st_o,
  input  logic                                   unc_st_ready_i,
  input  logic                                   unc_st_done_i,

  // TRANSACTIONS AND PREFETCH
  input  txn_state_t                             txn_i,
  output lsu_txn_ev_t                            txn_ev_o,
  output logic                                   smb_txn_busy_o,
  output pf_train_t       [NumLdPorts-1:0]       pf_train_o,

  // CONFIGURATION AND STATUS
  input  cfg_t                                   cfg_i,
  output ev_vec_t                                ev_o,
  output err_rep_t                               err_o
);

endmodule
