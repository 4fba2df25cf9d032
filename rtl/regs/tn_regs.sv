// APB registers, event counters, error log and interrupt.
module tn_regs
  import tn_pkg::*;
(
  input  logic                                   clk_i,
  input  logic                                   rst_ni,

  // APB
  input  logic                                   psel_i,
  input  logic                                   penable_i,
  input  logic                                   pwrite_i,
  input  logic            [ApbAddrW-1:0]         paddr_i,
  input  logic            [ApbDataW-1:0]         pwdata_i,
  output logic            [ApbDataW-1:0]         prdata_o,
  output logic                                   pready_o,
  output logic                                   pslverr_o,
  output logic                                   irq_o,

  // BLOCK
  output cfg_t                                   cfg_o,
  input  ev_vec_t                                ev_i,
  input  err_rep_t        [NumErrSrc-1:0]        err_i,
  input  txn_state_t                             txn_i,
  input  cause_e                                 last_cause_i,
  input  logic                                   st_idle_i
);

endmodule
