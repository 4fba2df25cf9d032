// Simulation model of the ASAP7 fakeram7_64x256 macro, pins as in its LEF.
module fakeram7_64x256 (
  input  logic         clk,
  input  logic         ce_in,
  input  logic         we_in,
  input  logic [  5:0] addr_in,
  input  logic [255:0] wd_in,
  output logic [255:0] rd_out
);

  tn_macro_1p_model #(
      .Depth(64),
      .Width(256)
  ) u_model (
    .clk_i  (clk),
    .en_i   (ce_in),
    .we_i   (we_in),
    .addr_i (addr_in),
    .wdata_i(wd_in),
    .rdata_o(rd_out)
  );

endmodule
