// Miss status holding registers, fill buffer, install sequencing and uncached accesses.
module tn_mshr
  import tn_pkg::*;
(
  input  logic                                   clk_i,
  input  logic                                   rst_ni,

  // LOAD PIPES
  input  miss_req_t       [NumLdPorts-1:0]       lp_miss_req_i,
  input  logic            [NumLdPorts-1:0]       lp_miss_go_i,
  output miss_rsp_t       [NumLdPorts-1:0]       lp_miss_rsp_o,
  output own_rsp_t                               own_rsp_o,
  output mshr_done_t                             mshr_done_o,
  output slot_ev_t                               slot_ready_o,
  input  slot_ev_t                               slot_done_i,
  input  fb_rd_req_t      [NumLdPorts-1:0]       fb_rd_req_i,
  output fb_rd_rsp_t      [NumLdPorts-1:0]       fb_rd_rsp_o,
  input  logic                                   unc_st_valid_i,
  input  st_req_t                                unc_st_i,
  output logic                                   unc_st_ready_o,
  output logic                                   unc_st_done_o,

  // M PIPE
  output inst_req_t                              inst_req_o,
  input  logic                                   inst_ready_i,
  input  inst_done_t                             inst_done_i,
  input  fb_rd_req_t                             inst_rd_i,
  output logic            [BeatW-1:0]            inst_rd_data_o,
  input  probe_rsp_t                             probe_rsp_i,
  input  evict_t                                 evict_i,

  // WRITEBACK BUFFER SEARCH (load pipe 0, load pipe 1, probe)
  output line_query_t     [2:0]                  wb_srch_o,
  input  logic            [2:0]                  wb_srch_hit_i,
  input  logic            [NtcIdW-1:0]           ntc_next_id_i,

  // FABRIC
  output logic                                   req_valid_o,
  output fab_req_t                               req_o,
  input  logic                                   req_ready_i,
  output logic                                   wdat_valid_o,
  output fab_wdat_t                              wdat_o,
  input  logic                                   wdat_ready_i,
  output logic                                   srsp_valid_o,
  output fab_srsp_t                              srsp_o,
  input  logic                                   srsp_ready_i,
  input  logic                                   rdat_valid_i,
  input  fab_rdat_t                              rdat_i,
  input  logic                                   rsp_valid_i,
  input  fab_rsp_t                               rsp_i,
  output logic                                   slot_free_o,

  // CONFIGURATION AND STATUS
  input  cfg_t                                   cfg_i,
  output ev_vec_t                                ev_o,
  output err_rep_t                               err_o
);

endmodule
