// Tag compare and parity check of one row of eight ways.
module tn_tag_cmp
  import tn_pkg::*;
(
    /* verilator lint_off UNUSEDSIGNAL */  // read by the assertions only
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               check_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [TagRowW-1:0] row_i,
    input  tag_t               tag_i,
    input  logic [NumWays-1:0] valid_i,
    output logic [NumWays-1:0] match_o,
    output logic [NumWays-1:0] perr_o,
    output logic               hit_o,
    output way_t               hit_way_o,
    output logic               perr_any_o,
    output way_t               perr_way_o
);

  `include "tn_assert.svh"

  // Entry layout is {parity, tag}, even parity over all 36 bits. Parity of an
  // invalid way is ignored because its entry may never have been written.
  always_comb begin
    for (int unsigned w = 0; w < NumWays; w++) begin
      logic [TagEntryW-1:0] entry;
      entry      = row_i[w*TagEntryW+:TagEntryW];
      perr_o[w]  = valid_i[w] && (^entry);
      match_o[w] = valid_i[w] && (entry[TagW-1:0] == tag_i);
    end
  end

  always_comb begin
    hit_way_o  = '0;
    perr_way_o = '0;
    for (int w = NumWays - 1; w >= 0; w--) begin
      if (match_o[w]) begin
        hit_way_o = way_t'(w);
      end
      if (perr_o[w]) begin
        perr_way_o = way_t'(w);
      end
    end
  end

  assign perr_any_o = |perr_o;
  assign hit_o      = |match_o && !perr_any_o;

  // ASSERTIONS
  `TN_ASSERT_NEVER(TwoWaysMatch, check_i && !perr_any_o && !$onehot0(match_o))

endmodule
