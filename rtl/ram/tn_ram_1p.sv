// One-port RAM, behavioural model for simulation.
module tn_ram_1p #(
  parameter  int unsigned Depth = 128,
  parameter  int unsigned Width = 64,
  localparam int unsigned AddrW = $clog2(Depth)
) (
  input  logic             clk_i,
  input  logic             en_i,
  input  logic             we_i,
  input  logic [AddrW-1:0] addr_i,
  input  logic [Width-1:0] wdata_i,
  output logic [Width-1:0] rdata_o
);

  `include "tn_assert.svh"

  logic [Width-1:0] mem_q[Depth];

  // The read data holds through write and idle cycles.
  always_ff @(posedge clk_i) begin
    if (en_i) begin
      if (we_i) begin
        mem_q[addr_i] <= wdata_i;
      end else begin
        rdata_o <= mem_q[addr_i];
      end
    end
  end

  // ASSERTIONS
  `TN_ASSERT_INIT(DepthAtLeastTwo, Depth >= 2)
  `TN_ASSERT_CLK(AddrKnown, en_i |-> !$isunknown({we_i, addr_i}), clk_i, 1'b1)
  `TN_ASSERT_CLK(AddrInRange, en_i |-> 32'(addr_i) < Depth, clk_i, 1'b1)

endmodule
