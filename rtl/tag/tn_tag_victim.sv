// Victim choice of one set from its line state and pseudo-LRU bits.
module tn_tag_victim
  import tn_pkg::*;
(
    /* verilator lint_off UNUSEDSIGNAL */  // read by the assertions only
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      check_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  line_state_t [NumWays-1:0] state_i,
    input  logic        [  PlruW-1:0] plru_i,
    input  thread_t                   thread_i,   // thread of the fill
    output way_t                      victim_o,
    output logic                      room_o,     // an invalid or non-transactional way
    output logic                      all_w_o,
    output logic                      own_w_o     // a W way of the fill's own thread
);

  `include "tn_assert.svh"

  // Walk the tree toward the named side while it holds a candidate
  function automatic way_t plru_pick(logic [PlruW-1:0] bits, logic [NumWays-1:0] cand);
    logic [3:0] pair;
    logic [1:0] quad;
    way_t       way;
    for (int unsigned i = 0; i < 4; i++) begin
      pair[i] = |cand[2*i+:2];
    end
    quad[0] = |pair[1:0];
    quad[1] = |pair[3:2];
    way[2]  = bits[0] ? quad[1] : !quad[0];
    way[1]  = bits[1+way[2]] ? pair[{way[2], 1'b1}] : !pair[{way[2], 1'b0}];
    way[0]  = bits[3+way[2:1]] ? cand[{way[2:1], 1'b1}] : !cand[{way[2:1], 1'b0}];
    return way;
  endfunction

  function automatic way_t first_way(logic [NumWays-1:0] cand);
    way_t way;
    way = '0;
    for (int w = NumWays - 1; w >= 0; w--) begin
      if (cand[w]) begin
        way = way_t'(w);
      end
    end
    return way;
  endfunction

  logic [NumWays-1:0] inv;
  logic [NumWays-1:0] plain;
  logic [NumWays-1:0] pref;
  logic [NumWays-1:0] rset;
  logic [NumWays-1:0] wset;
  logic [NumWays-1:0] wown;

  // WAY CLASSES
  always_comb begin
    for (int unsigned w = 0; w < NumWays; w++) begin
      inv[w]   = state_i[w].mesi == MESI_I;
      plain[w] = !inv[w] && !(|state_i[w].r) && !state_i[w].w;
      pref[w]  = plain[w] && state_i[w].p;
      rset[w]  = !inv[w] && (|state_i[w].r) && !state_i[w].w;
      wset[w]  = !inv[w] && state_i[w].w;
      wown[w]  = wset[w] && state_i[w].owner == thread_i;
    end
  end

  // CHOICE IN CLASS ORDER
  always_comb begin
    if (|inv) begin
      victim_o = first_way(inv);
    end else if (|pref) begin
      victim_o = plru_pick(plru_i, pref);
    end else if (|plain) begin
      victim_o = plru_pick(plru_i, plain);
    end else if (|rset) begin
      victim_o = plru_pick(plru_i, rset);
    end else if (|wown) begin
      victim_o = plru_pick(plru_i, wown);
    end else begin
      victim_o = plru_pick(plru_i, wset);
    end
  end

  assign room_o  = |inv || |plain;
  assign all_w_o = &wset;
  assign own_w_o = |wown;

  // ASSERTIONS
  `TN_ASSERT_NEVER(WriteSetChosenEarly, check_i && wset[victim_o] && !all_w_o)
  `TN_ASSERT_NEVER(ReadSetChosenEarly, check_i && rset[victim_o] && room_o)
  `TN_ASSERT_NEVER(SiblingWriteSetChosenEarly,
                   check_i && all_w_o && own_w_o && !wown[victim_o])
  `TN_ASSERT_NEVER(PrefetchSkipped, check_i && |pref && !inv[victim_o] && !pref[victim_o])

endmodule
