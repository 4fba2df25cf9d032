// Transaction state, nesting, commit and abort, causes and illegal sequences.
module tn_txn
  import tn_pkg::*;
(
  input  logic                                   clk_i,
  input  logic                                   rst_ni,

  // CORE
  input  logic                                   cmd_valid_i,
  output logic                                   cmd_ready_o,
  input  txn_cmd_t                               cmd_i,
  output logic                                   rsp_valid_o,
  output txn_rsp_t                               rsp_o,
  input  logic                                   abort_ack_i,

  // ABORT SOURCES
  input  lsu_txn_ev_t                            lsu_ev_i,
  input  abort_req_t                             snp_abort_i,
  input  abort_req_t                             cap_abort_i,
  input  logic                                   smb_txn_busy_i,

  // STATE
  output txn_state_t                             txn_o,
  output logic            [HistW-1:0]            abort_hist_o,
  output cause_e                                 last_cause_o,

  output ev_vec_t                                ev_o,
  output err_rep_t                               err_o
);

endmodule
