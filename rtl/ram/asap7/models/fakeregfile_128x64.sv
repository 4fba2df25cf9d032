// Simulation model of the ASAP7 fakeregfile_128x64 macro, pins as in its LEF.
module fakeregfile_128x64 (
  input  logic        rclk,
  input  logic        ren_in,
  input  logic [ 6:0] raddr_in,
  output logic [63:0] rdata_out,
  input  logic        wclk,
  input  logic        wen_in,
  input  logic [ 6:0] waddr_in,
  input  logic [63:0] wdata_in,
  input  logic [63:0] wmask_in
);

  `include "tn_assert.svh"

  logic [63:0] mem_q[128];

  // READ PORT
  // A read and a write of one row on the same edge returns the old row.
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem_q[raddr_in];
    end
  end

  // WRITE PORT
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem_q[waddr_in] <= (mem_q[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // ASSERTIONS
  `TN_ASSERT_CLK(ReadAddrKnown, ren_in |-> !$isunknown(raddr_in), rclk, 1'b1)
  `TN_ASSERT_CLK(WriteAddrKnown, wen_in |-> !$isunknown({waddr_in, wmask_in}), wclk, 1'b1)

endmodule
