// Two-port RAM with a bit write mask, tiled from ASAP7 fakeregfile_128x64 macros.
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

  // Arrays up to this size stay in flops, larger ones go to macros
  localparam int unsigned MaxFlopBits = 4096;

  localparam int unsigned MacroDepth = 128;
  localparam int unsigned MacroWidth = 64;
  localparam int unsigned MacroAddrW = $clog2(MacroDepth);
  localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
  localparam int unsigned Cols = (Width + MacroWidth - 1) / MacroWidth;
  localparam int unsigned PadWidth = Cols * MacroWidth;
  localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;
  localparam int unsigned RowSlots = (Rows > 1) ? (1 << RowW) : 1;

  if (Depth * Width <= MaxFlopBits) begin : gen_flops

    logic [Width-1:0] mem_q[Depth];

    always_ff @(posedge clk_i) begin
      if (rd_en_i) begin
        rd_data_o <= mem_q[rd_addr_i];
      end
    end

    always_ff @(posedge clk_i) begin
      if (wr_en_i) begin
        mem_q[wr_addr_i] <= (mem_q[wr_addr_i] & ~wr_mask_i) | (wr_data_i & wr_mask_i);
      end
    end

  end else begin : gen_macros

    logic [MacroAddrW-1:0]               rd_macro_addr;
    logic [MacroAddrW-1:0]               wr_macro_addr;
    logic [      RowW-1:0]               rd_row;
    logic [      RowW-1:0]               wr_row;
    logic [  PadWidth-1:0]               wr_data_pad;
    logic [  PadWidth-1:0]               wr_mask_pad;
    logic [  RowSlots-1:0][PadWidth-1:0] row_data;

    // ADDRESS SPLIT
    if (Rows > 1) begin : gen_rows
      assign rd_macro_addr = rd_addr_i[MacroAddrW-1:0];
      assign wr_macro_addr = wr_addr_i[MacroAddrW-1:0];
      assign rd_row        = rd_addr_i[AddrW-1:MacroAddrW];
      assign wr_row        = wr_addr_i[AddrW-1:MacroAddrW];
    end else begin : gen_one_row
      assign rd_macro_addr = MacroAddrW'(rd_addr_i);
      assign wr_macro_addr = MacroAddrW'(wr_addr_i);
      assign rd_row        = '0;
      assign wr_row        = '0;
    end

    // The pad bits of the top tile are never written.
    assign wr_data_pad = PadWidth'(wr_data_i);
    assign wr_mask_pad = PadWidth'(wr_mask_i);

    // TILES
    for (genvar row = 0; row < Rows; row++) begin : gen_row
      for (genvar col = 0; col < Cols; col++) begin : gen_col
        fakeregfile_128x64 u_macro (
          .rclk     (clk_i),
          .ren_in   (rd_en_i && (rd_row == RowW'(row))),
          .raddr_in (rd_macro_addr),
          .rdata_out(row_data[row][col*MacroWidth+:MacroWidth]),
          .wclk     (clk_i),
          .wen_in   (wr_en_i && (wr_row == RowW'(row))),
          .waddr_in (wr_macro_addr),
          .wdata_in (wr_data_pad[col*MacroWidth+:MacroWidth]),
          .wmask_in (wr_mask_pad[col*MacroWidth+:MacroWidth])
        );
      end
    end

    // Row slots past the last row read as zero, so that a read select never passes the end.
    for (genvar slot = Rows; slot < RowSlots; slot++) begin : gen_empty_slot
      assign row_data[slot] = '0;
    end

    // READ ROW SELECT
    // Only the row that was read updates its outputs, so the select follows the last read.
    if (Rows > 1) begin : gen_row_select
      logic [RowW-1:0] rd_row_q;

      always_ff @(posedge clk_i) begin
        if (rd_en_i) begin
          rd_row_q <= rd_row;
        end
      end

      assign rd_data_o = row_data[rd_row_q][Width-1:0];
    end else begin : gen_no_row_select
      assign rd_data_o = row_data[0][Width-1:0];
    end

    if (PadWidth > Width) begin : gen_pad
      logic [Rows-1:0] unused_pad;
      for (genvar row = 0; row < Rows; row++) begin : gen_row_pad
        assign unused_pad[row] = ^row_data[row][PadWidth-1:Width];
      end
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
