// Next-line and stride prefetcher with a transactional throttle.
module tn_pf
  import tn_pkg::*;
(
  input  logic                                   clk_i,
  input  logic                                   rst_ni,

  input  pf_train_t       [NumLdPorts-1:0]       train_i,
  output probe_req_t                             probe_o,
  input  logic                                   probe_ready_i,

  input  txn_state_t                             txn_i,
  input  logic            [HistW-1:0]            abort_hist_i,

  input  cfg_t                                   cfg_i,
  output ev_vec_t                                ev_o
);

endmodule
