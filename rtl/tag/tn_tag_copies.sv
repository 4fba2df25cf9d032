// The four tag copies, one read port per pipe and a shared write.
module tn_tag_copies
  import tn_pkg::*;
(
    input logic clk_i,
    /* verilator lint_off UNUSEDSIGNAL */  // read by the assertions only
    input logic rst_ni,
    /* verilator lint_on UNUSEDSIGNAL */

    // READS
    input  logic [NumTagCopies-1:0]              rd_en_i,
    input  set_t [NumTagCopies-1:0]              rd_set_i,
    output logic [NumTagCopies-1:0][TagRowW-1:0] rd_row_o,

    // WRITE, one way of all four copies
    input logic                 wr_en_i,
    input set_t                 wr_set_i,
    input way_t                 wr_way_i,
    input logic [TagEntryW-1:0] wr_entry_i,
    input logic                 wr_flip0_i   // error injection on copy 0
);

  `include "tn_assert.svh"

  logic [TagRowW-1:0] wr_mask;
  logic [TagRowW-1:0] wr_row;
  logic [TagRowW-1:0] wr_row0;

  always_comb begin
    wr_mask = '0;
    wr_mask[wr_way_i*TagEntryW+:TagEntryW] = '1;
  end

  assign wr_row  = {NumWays{wr_entry_i}};
  assign wr_row0 = wr_row ^ ({NumWays{wr_flip0_i, {TagW{1'b0}}}});

  for (genvar c = 0; c < NumTagCopies; c++) begin : g_copy
    tn_ram_1r1w #(
        .Depth(NumSets),
        .Width(TagRowW)
    ) u_ram (
        .clk_i    (clk_i),
        .rd_en_i  (rd_en_i[c]),
        .rd_addr_i(rd_set_i[c]),
        .rd_data_o(rd_row_o[c]),
        .wr_en_i  (wr_en_i),
        .wr_addr_i(wr_set_i),
        .wr_data_i((c == 0) ? wr_row0 : wr_row),
        .wr_mask_i(wr_mask)
    );
  end

  // ASSERTIONS
  `TN_ASSERT_KNOWN(WriteEnableKnown, wr_en_i)
  `TN_ASSERT_NEVER(WriteBadParity, wr_en_i && (^wr_entry_i))
  `TN_ASSERT_INIT(EntryFitsRow, TagRowW == NumWays * TagEntryW)

endmodule
