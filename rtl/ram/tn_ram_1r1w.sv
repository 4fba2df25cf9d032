// Two-port RAM with a bit write mask, behavioural model for simulation.
module tn_ram_1r1w #(
  parameter  int unsigned Depth = 128,
  parameter  int unsigned Width = 288,
  localparam int unsigned AddrW = $clog2(Depth)
) (
  input logic clk_i,

  // READ PORT
  input  logic             rd_en_i,
  input  logic [AddrW-1:0] rd_addr_i,
  output logic [Width-1:0] rd_data_o,

  // WRITE PORT
  input logic             wr_en_i,
  input logic [AddrW-1:0] wr_addr_i,
  input logic [Width-1:0] wr_data_i,
  input logic [Width-1:0] wr_mask_i
);

  `include "tn_assert.svh"

  logic [Width-1:0] mem_q[Depth];

  // READ
  // A read of the row being written returns the old row.
  always_ff @(posedge clk_i) begin
    if (rd_en_i) begin
      rd_data_o <= mem_q[rd_addr_i];
    end
  end

  // WRITE
  always_ff @(posedge clk_i) begin
    if (wr_en_i) begin
      mem_q[wr_addr_i] <= (mem_q[wr_addr_i] & ~wr_mask_i) | (wr_data_i & wr_mask_i);
    end
  end

  // ASSERTIONS
  `TN_ASSERT_INIT(DepthAtLeastTwo, Depth >= 2)
  `TN_ASSERT_CLK(RdAddrKnown, rd_en_i |-> !$isunknown(rd_addr_i), clk_i, 1'b1)
  `TN_ASSERT_CLK(RdAddrInRange, rd_en_i |-> 32'(rd_addr_i) < Depth, clk_i, 1'b1)
  `TN_ASSERT_CLK(WrAddrKnown, wr_en_i |-> !$isunknown(wr_addr_i), clk_i, 1'b1)
  `TN_ASSERT_CLK(WrAddrInRange, wr_en_i |-> 32'(wr_addr_i) < Depth, clk_i, 1'b1)
  `TN_ASSERT_CLK(WrMaskKnown, wr_en_i |-> !$isunknown(wr_mask_i), clk_i, 1'b1)

endmodule
