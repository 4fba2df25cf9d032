// Simulation model of the ASAP7 fakeram7_2048x39 macro, pins as in its LEF.
module fakeram7_2048x39 (
  input  logic        clk,
  input  logic        ce_in,
  input  logic        we_in,
  input  logic [10:0] addr_in,
  input  logic [38:0] wd_in,
  output logic [38:0] rd_out
);

  tn_macro_1p_model #(
      .Depth(2048),
      .Width(39)
  ) u_model (
    .clk_i  (clk),
    .en_i   (ce_in),
    .we_i   (we_in),
    .addr_i (addr_in),
    .wdata_i(wd_in),
    .rdata_o(rd_out)
  );

endmodule
