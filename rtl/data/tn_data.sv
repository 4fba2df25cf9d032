// Data banks with SECDED per word.
module tn_data
  import tn_pkg::*;
(
  input  logic                                   clk_i,
  input  logic                                   rst_ni,

  // LOAD PIPES
  input  lp_rd_req_t      [NumLdPorts-1:0]       lp_rd_req_i,
  output logic            [NumLdPorts-1:0]       lp_bank_busy_o,
  output lp_rd_rsp_t      [NumLdPorts-1:0]       lp_rd_rsp_o,
  output logic            [NumLdPorts-1:0][WordW-1:0] lp_cor_data_o,

  // S AND M PIPES (index 0 is S, 1 is M)
  input  prd_req_t        [1:0]                  prd_req_i,
  output prd_rsp_t        [1:0]                  prd_rsp_o,
  input  dwr_req_t        [1:0]                  dwr_req_i,

  // CONFIGURATION AND STATUS
  input  cfg_t                                   cfg_i,
  output ev_vec_t                                ev_o
);

endmodule
