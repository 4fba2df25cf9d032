// One-port RAM, tiled from the ASAP7 fakeram7 macro that takes the least area.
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

  // Arrays up to this size stay in flops, larger ones go to macros
  localparam int unsigned MaxFlopBits = 4096;

  // MACRO TABLE
  // Area is in units of 0.1 um2 and includes the 2 um placement halo on every side.
  localparam int unsigned NumKinds = 5;
  localparam int unsigned KindDepth[NumKinds] = '{64, 128, 256, 256, 2048};
  localparam int unsigned KindWidth[NumKinds] = '{256, 64, 32, 256, 39};
  localparam int unsigned KindArea[NumKinds] = '{189230, 53043, 56856, 327800, 415070};

  function automatic int unsigned tile_area(int unsigned macro_depth, int unsigned macro_width,
                                            int unsigned macro_area);
    int unsigned rows = (Depth + macro_depth - 1) / macro_depth;
    int unsigned cols = (Width + macro_width - 1) / macro_width;
    return rows * cols * macro_area;
  endfunction

  function automatic int unsigned best_kind();
    int unsigned best = 0;
    int unsigned best_area = tile_area(KindDepth[0], KindWidth[0], KindArea[0]);
    for (int unsigned kind = 1; kind < NumKinds; kind++) begin
      int unsigned area = tile_area(KindDepth[kind], KindWidth[kind], KindArea[kind]);
      if (area < best_area) begin
        best      = kind;
        best_area = area;
      end
    end
    return best;
  endfunction

  localparam int unsigned Kind = best_kind();
  localparam int unsigned MacroDepth = KindDepth[Kind];
  localparam int unsigned MacroWidth = KindWidth[Kind];
  localparam int unsigned MacroAddrW = $clog2(MacroDepth);
  localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
  localparam int unsigned Cols = (Width + MacroWidth - 1) / MacroWidth;
  localparam int unsigned PadWidth = Cols * MacroWidth;
  localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;
  localparam int unsigned RowSlots = (Rows > 1) ? (1 << RowW) : 1;

  if (Depth * Width <= MaxFlopBits) begin : gen_flops

    logic [Width-1:0] mem_q[Depth];

    always_ff @(posedge clk_i) begin
      if (en_i) begin
        if (we_i) begin
          mem_q[addr_i] <= wdata_i;
        end else begin
          rdata_o <= mem_q[addr_i];
        end
      end
    end

  end else begin : gen_macros

    logic [MacroAddrW-1:0]               macro_addr;
    logic [      RowW-1:0]               row;
    logic [  PadWidth-1:0]               wdata_pad;
    logic [  RowSlots-1:0][PadWidth-1:0] row_data;

    // ADDRESS SPLIT
    if (Rows > 1) begin : gen_rows
      assign macro_addr = addr_i[MacroAddrW-1:0];
      assign row        = addr_i[AddrW-1:MacroAddrW];
    end else begin : gen_one_row
      assign macro_addr = MacroAddrW'(addr_i);
      assign row        = '0;
    end

    assign wdata_pad = PadWidth'(wdata_i);

    // TILES
    for (genvar tile_row = 0; tile_row < Rows; tile_row++) begin : gen_row
      logic tile_en;

      assign tile_en = en_i && (row == RowW'(tile_row));

      for (genvar col = 0; col < Cols; col++) begin : gen_col
        logic [MacroWidth-1:0] tile_wdata;
        logic [MacroWidth-1:0] tile_rdata;

        assign tile_wdata = wdata_pad[col*MacroWidth+:MacroWidth];
        assign row_data[tile_row][col*MacroWidth+:MacroWidth] = tile_rdata;

        if (Kind == 0) begin : gen_64x256
          fakeram7_64x256 u_macro (
            .clk    (clk_i),
            .ce_in  (tile_en),
            .we_in  (we_i),
            .addr_in(macro_addr),
            .wd_in  (tile_wdata),
            .rd_out (tile_rdata)
          );
        end else if (Kind == 1) begin : gen_128x64
          fakeram7_128x64 u_macro (
            .clk    (clk_i),
            .ce_in  (tile_en),
            .we_in  (we_i),
            .addr_in(macro_addr),
            .wd_in  (tile_wdata),
            .rd_out (tile_rdata)
          );
        end else if (Kind == 2) begin : gen_256x32
          fakeram7_256x32 u_macro (
            .clk    (clk_i),
            .ce_in  (tile_en),
            .we_in  (we_i),
            .addr_in(macro_addr),
            .wd_in  (tile_wdata),
            .rd_out (tile_rdata)
          );
        end else if (Kind == 3) begin : gen_256x256
          fakeram7_256x256 u_macro (
            .clk    (clk_i),
            .ce_in  (tile_en),
            .we_in  (we_i),
            .addr_in(macro_addr),
            .wd_in  (tile_wdata),
            .rd_out (tile_rdata)
          );
        end else begin : gen_2048x39
          fakeram7_2048x39 u_macro (
            .clk    (clk_i),
            .ce_in  (tile_en),
            .we_in  (we_i),
            .addr_in(macro_addr),
            .wd_in  (tile_wdata),
            .rd_out (tile_rdata)
          );
        end
      end
    end

    // Row slots past the last row read as zero, so that a read select never passes the end.
    for (genvar slot = Rows; slot < RowSlots; slot++) begin : gen_empty_slot
      assign row_data[slot] = '0;
    end

    // READ ROW SELECT
    // Only the row that was read updates its outputs, so the select follows the last read.
    if (Rows > 1) begin : gen_row_select
      logic [RowW-1:0] row_q;

      always_ff @(posedge clk_i) begin
        if (en_i && !we_i) begin
          row_q <= row;
        end
      end

      assign rdata_o = row_data[row_q][Width-1:0];
    end else begin : gen_no_row_select
      assign rdata_o = row_data[0][Width-1:0];
    end

    if (PadWidth > Width) begin : gen_pad
      logic [Rows-1:0] unused_pad;
      for (genvar tile_row = 0; tile_row < Rows; tile_row++) begin : gen_row_pad
        assign unused_pad[tile_row] = ^row_data[tile_row][PadWidth-1:Width];
      end
    end

  end

  // ASSERTIONS
  `TN_ASSERT_INIT(DepthAtLeastTwo, Depth >= 2)
  `TN_ASSERT_CLK(AddrKnown, en_i |-> !$isunknown({we_i, addr_i}), clk_i, 1'b1)
  `TN_ASSERT_CLK(AddrInRange, en_i |-> 32'(addr_i) < Depth, clk_i, 1'b1)

endmodule
