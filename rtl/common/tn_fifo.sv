// Flop FIFO with valid-ready handshakes on both sides.
module tn_fifo #(
  parameter  int unsigned Width  = 8,
  parameter  int unsigned Depth  = 4,
  localparam int unsigned PtrW   = (Depth > 1) ? $clog2(Depth) : 1,
  localparam int unsigned CountW = $clog2(Depth + 1)
) (
  input logic clk_i,
  input logic rst_ni,

  // PUSH SIDE
  input  logic             push_valid_i,
  output logic             push_ready_o,
  input  logic [Width-1:0] push_data_i,

  // POP SIDE
  output logic             pop_valid_o,
  input  logic             pop_ready_i,
  output logic [Width-1:0] pop_data_o,

  output logic [CountW-1:0] count_o
);

  `include "tn_assert.svh"

  localparam logic [PtrW-1:0] LastPtr = PtrW'(Depth - 1);

  logic [ Width-1:0] entry_q   [Depth];
  logic [  PtrW-1:0] wr_ptr_q;
  logic [  PtrW-1:0] rd_ptr_q;
  logic [CountW-1:0] count_q;
  logic              push_fire;
  logic              pop_fire;

  // HANDSHAKES
  // Ready does not look at pop_ready_i, so a full FIFO takes no push in the cycle it is popped.
  assign push_ready_o = (count_q != CountW'(Depth));
  assign pop_valid_o  = (count_q != '0);
  assign push_fire    = push_valid_i && push_ready_o;
  assign pop_fire     = pop_valid_o && pop_ready_i;
  assign pop_data_o   = entry_q[rd_ptr_q];
  assign count_o      = count_q;

  // POINTERS AND COUNT
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (push_fire) begin
        wr_ptr_q <= (wr_ptr_q == LastPtr) ? '0 : wr_ptr_q + 1'b1;
      end
      if (pop_fire) begin
        rd_ptr_q <= (rd_ptr_q == LastPtr) ? '0 : rd_ptr_q + 1'b1;
      end
      if (push_fire != pop_fire) begin
        count_q <= push_fire ? count_q + 1'b1 : count_q - 1'b1;
      end
    end
  end

  // STORAGE
  always_ff @(posedge clk_i) begin
    if (push_fire) begin
      entry_q[wr_ptr_q] <= push_data_i;
    end
  end

  // ASSERTIONS
  `TN_ASSERT_INIT(DepthAtLeastOne, Depth >= 1)
  `TN_ASSERT(CountInRange, count_q <= CountW'(Depth))
  `TN_ASSERT(NoOverflow, push_fire |-> count_q < CountW'(Depth))
  `TN_ASSERT(NoUnderflow, pop_fire |-> count_q > '0)
  `TN_ASSERT(CountUpOnPush, push_fire && !pop_fire |=> count_q == $past(count_q) + 1'b1)
  `TN_ASSERT(CountDownOnPop, pop_fire && !push_fire |=> count_q == $past(count_q) - 1'b1)
  `TN_ASSERT(CountHoldsOtherwise, push_fire == pop_fire |=> $stable(count_q))
  `TN_ASSERT(ReadPtrTrailsWritePtr,
             (count_q == '0 || count_q == CountW'(Depth)) |-> rd_ptr_q == wr_ptr_q)
  `TN_ASSERT_KNOWN(HandshakesKnown, {push_valid_i, pop_ready_i})

endmodule
