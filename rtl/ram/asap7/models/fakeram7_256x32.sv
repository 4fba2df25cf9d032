// Simulation model of the ASAP7 fakeram7_256x32 macro, pins as in its LEF.
module fakeram7_256x32 (
  input  logic        clk,
  input  logic        ce_in,
  input  logic        we_in,
  input  logic [ 7:0] addr_in,
  input  logic [31:0] wd_in,
  output logic [31:0] rd_out
);

  tn_macro_1p_model #(
      .Depth(256),
      .Width(32)
  ) u_model (
    .clk_i  (clk),
    .en_i   (ce_in),
    .we_i   (we_in),
    .addr_i (addr_in),
    .wdata_i(wd_in),
    .rdata_o(rd_out)
  );

endmodule
