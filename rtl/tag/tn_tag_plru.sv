// Tree pseudo-LRU bits of every set.
module tn_tag_plru
  import tn_pkg::*;
#(
    parameter int unsigned NumTouch = 3
) (
    input logic clk_i,
    input logic rst_ni,

    // ACCESSES, later ports win
    input line_ref_t [NumTouch-1:0] touch_i,

    // VICTIM CHOICE READ
    input  set_t             rd_set_i,
    output logic [PlruW-1:0] rd_bits_o
);

  `include "tn_assert.svh"

  // Node 0 is the root, nodes 1 and 2 split ways 0-3 and 4-7, nodes 3 to 6 split
  // the pairs. A node bit names the side that holds the next victim.
  function automatic logic [PlruW-1:0] plru_touch(logic [PlruW-1:0] bits, way_t way);
    logic [PlruW-1:0] next;
    next = bits;
    next[0] = ~way[2];
    next[1+way[2]] = ~way[1];
    next[3+way[2:1]] = ~way[0];
    return next;
  endfunction

  logic [PlruW-1:0] plru_q[NumSets];
  logic [PlruW-1:0] plru_d[NumSets];

  // UPDATE
  always_comb begin
    for (int unsigned s = 0; s < NumSets; s++) begin
      plru_d[s] = plru_q[s];
      for (int unsigned k = 0; k < NumTouch; k++) begin
        if (touch_i[k].valid && touch_i[k].set == set_t'(s)) begin
          plru_d[s] = plru_touch(plru_d[s], touch_i[k].way);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < NumSets; s++) begin
        plru_q[s] <= '0;
      end
    end else begin
      for (int unsigned s = 0; s < NumSets; s++) begin
        plru_q[s] <= plru_d[s];
      end
    end
  end

  assign rd_bits_o = plru_q[rd_set_i];

  // ASSERTIONS
  for (genvar k = 0; k < NumTouch; k++) begin : g_touch_known
    `TN_ASSERT_KNOWN(TouchValidKnown, touch_i[k].valid)
  end

endmodule
