// Pending tag repairs in the order found, searched by set.
module tn_tag_repq
  import tn_pkg::*;
#(
    parameter int unsigned Depth = 4,
    parameter int unsigned NumPush = 4,
    parameter int unsigned NumQuery = 3,
    parameter int unsigned NumFlight = 7,
    localparam int unsigned IdxW = $clog2(Depth)
) (
    input logic clk_i,
    input logic rst_ni,

    // PUSH, one per cycle in port order, dropped when full
    input line_ref_t [NumPush-1:0] push_i,

    // REPAIRS IN FLIGHT, up to the cycle after their tag write
    input line_ref_t [NumFlight-1:0] flight_i,

    // HEAD AND POP
    output line_ref_t            head_o,
    output logic      [IdxW-1:0] head_idx_o,
    input  logic                 pop_i,
    input  logic      [IdxW-1:0] pop_idx_i,

    // SEARCH
    input  set_t [NumQuery-1:0] query_set_i,
    output logic [NumQuery-1:0] query_hit_o
);

  `include "tn_assert.svh"

  line_ref_t [  Depth-1:0] entry_q;
  logic      [   IdxW-1:0] head_q;
  logic      [   IdxW-1:0] tail_q;
  logic      [NumPush-1:0] dup;
  logic                    push_valid;
  logic                    push_take;
  line_ref_t               push;

  // PUSH SELECT
  always_comb begin
    for (int unsigned k = 0; k < NumPush; k++) begin
      dup[k] = 1'b0;
      for (int unsigned e = 0; e < Depth; e++) begin
        if (entry_q[e].valid && entry_q[e].set == push_i[k].set
            && entry_q[e].way == push_i[k].way) begin
          dup[k] = 1'b1;
        end
      end
      // A copy read before the repair's write still shows the old parity
      for (int unsigned f = 0; f < NumFlight; f++) begin
        if (flight_i[f].valid && flight_i[f].set == push_i[k].set
            && flight_i[f].way == push_i[k].way) begin
          dup[k] = 1'b1;
        end
      end
    end
    push_valid = 1'b0;
    push       = '0;
    for (int k = NumPush - 1; k >= 0; k--) begin
      if (push_i[k].valid && !dup[k]) begin
        push_valid = 1'b1;
        push       = push_i[k];
      end
    end
  end

  // The tail is free when it is empty or pops in this cycle, which is only when the queue is
  // full and the tail is the head
  assign push_take = push_valid && (!entry_q[tail_q].valid || (pop_i && pop_idx_i == tail_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q <= '0;
      head_q  <= '0;
      tail_q  <= '0;
    end else begin
      if (pop_i) begin
        entry_q[pop_idx_i].valid <= 1'b0;
        head_q <= head_q + IdxW'(1);
      end
      if (push_take) begin
        entry_q[tail_q] <= push;
        tail_q <= tail_q + IdxW'(1);
      end
    end
  end

  // HEAD
  assign head_o     = entry_q[head_q];
  assign head_idx_o = head_q;

  // SEARCH
  always_comb begin
    for (int unsigned q = 0; q < NumQuery; q++) begin
      query_hit_o[q] = 1'b0;
      for (int unsigned e = 0; e < Depth; e++) begin
        if (entry_q[e].valid && entry_q[e].set == query_set_i[q]) begin
          query_hit_o[q] = 1'b1;
        end
      end
    end
  end

  // ASSERTIONS
  `TN_ASSERT_NEVER(PopInvalid, pop_i && !entry_q[pop_idx_i].valid)
  `TN_ASSERT_NEVER(PopNotHead, pop_i && pop_idx_i != head_q)
  `TN_ASSERT_INIT(DepthPowerOfTwo, Depth == (1 << IdxW))
  `TN_ASSERT_KNOWN(PopKnown, pop_i)

endmodule
