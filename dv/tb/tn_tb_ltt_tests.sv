`include "tn_tb_test.svh"

module tn_tb_ltt_tests
  import tn_pkg::*;
  import tn_tb_pkg::*;
(
  input logic clk_i
);

endmodule
