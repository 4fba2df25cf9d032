// Simulation model of the ASAP7 fakeram7_128x64 macro, pins as in its LEF.
module fakeram7_128x64 (
  input  logic        clk,
  input  logic        ce_in,
  input  logic        we_in,
  input  logic [ 6:0] addr_in,
  input  logic [63:0] wd_in,
  output logic [63:0] rd_out
);

  tn_macro_1p_model #(
      .Depth(128),
      .Width(64)
  ) u_model (
    .clk_i  (clk),
    .en_i   (ce_in),
    .we_i   (we_in),
    .addr_i (addr_in),
    .wdata_i(wd_in),
    .rdata_o(rd_out)
  );

endmodule
