// Prefetch candidate queue that takes several candidates a cycle.
module tn_pf_queue #(
    parameter  int unsigned Width  = 8,
    parameter  int unsigned Depth  = 8,
    parameter  int unsigned NumIn  = 4,
    localparam int unsigned PtrW   = $clog2(Depth),
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // PUSH SIDE, IN ORDER OF AGE, TAKEN A CYCLE LATER
    input logic [NumIn-1:0]            push_valid_i,
    input logic [NumIn-1:0][Width-1:0] push_data_i,

    // Keep only the entry on the pop side
    input logic flush_i,

    // POP SIDE
    output logic             pop_valid_o,
    input  logic             pop_ready_i,
    output logic [Width-1:0] pop_data_o
);

  `include "tn_assert.svh"

  localparam int unsigned RankW = $clog2(NumIn + 1);

  logic [ Depth-1:0][Width-1:0] entry_q;
  logic [  PtrW-1:0]            head_q;
  logic [CountW-1:0]            count_q;
  logic [  PtrW-1:0]            tail;
  logic [CountW-1:0]            free;
  logic                         pop;

  assign tail = head_q + PtrW'(count_q);
  assign pop  = pop_valid_o && pop_ready_i;

  // Room is taken from the count at the start of the cycle, so the pop side's ready does not
  // reach the push path.
  assign free = CountW'(Depth) - count_q;

  // INPUT STAGE
  // Candidates are registered with their rank among the valid ones, so the count of earlier
  // candidates is not in series with the entry write.
  logic [NumIn-1:0]            in_valid_q;
  logic [NumIn-1:0][Width-1:0] in_data_q;
  logic [NumIn-1:0][RankW-1:0] in_rank_q;
  logic [RankW-1:0]            in_count_q;
  logic [NumIn-1:0][RankW-1:0] rank;
  logic [RankW-1:0]            count;

  always_comb begin
    count = '0;
    for (int unsigned index = 0; index < NumIn; index++) begin
      rank[index] = count;
      count       = count + RankW'(push_valid_i[index]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= '0;
      in_count_q <= '0;
    end else begin
      in_valid_q <= push_valid_i;
      in_count_q <= count;
    end
  end

  always_ff @(posedge clk_i) begin
    in_data_q <= push_data_i;
    in_rank_q <= rank;
  end

  // ROOM
  logic [ NumIn-1:0] accept;
  logic [CountW-1:0] num_push;

  always_comb begin
    for (int unsigned index = 0; index < NumIn; index++) begin
      accept[index] = in_valid_q[index] && (32'(in_rank_q[index]) < 32'(free));
    end
    num_push = (32'(in_count_q) < 32'(free)) ? CountW'(in_count_q) : free;
  end

  // ENTRY WRITE
  always_ff @(posedge clk_i) begin
    for (int unsigned entry = 0; entry < Depth; entry++) begin
      logic [PtrW-1:0] slot;
      slot = PtrW'(entry) - tail;
      for (int unsigned index = 0; index < NumIn; index++) begin
        if (!flush_i && accept[index] && 32'(in_rank_q[index]) == 32'(slot)) begin
          entry_q[entry] <= in_data_q[index];
        end
      end
    end
  end

  // POINTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= '0;
      count_q <= '0;
    end else begin
      if (pop) begin
        head_q <= head_q + 1'b1;
      end
      if (flush_i) begin
        count_q <= CountW'(pop_valid_o && !pop_ready_i);
      end else begin
        count_q <= count_q + num_push - CountW'(pop);
      end
    end
  end

  assign pop_valid_o = (count_q != '0);
  assign pop_data_o  = entry_q[head_q];

  // ASSERTIONS
  `TN_ASSERT_INIT(DepthPowerOfTwo, Depth == (1 << PtrW))
  `TN_ASSERT(CountInRange, count_q <= CountW'(Depth))
  `TN_ASSERT(PopHeld, pop_valid_o && !pop_ready_i |=> pop_valid_o && $stable(pop_data_o))
  `TN_ASSERT_KNOWN(PushValidKnown, push_valid_i)
  `TN_ASSERT_KNOWN(PopReadyKnown, pop_valid_o ? pop_ready_i : 1'b0)
  `TN_COVER(QueueFull, count_q == CountW'(Depth))
  `TN_COVER(CandidatesDropped, !flush_i && 32'(in_count_q) > 32'(free))

endmodule
