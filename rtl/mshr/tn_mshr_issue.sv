// Request issue in allocation order, with the data beats of uncached stores.
module tn_mshr_issue
  import tn_pkg::*;
#(
    parameter int unsigned NumPush  = 5,
    parameter int unsigned UncDepth = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // ALLOCATION ORDER
    input logic [NumPush-1:0]              push_i,
    input logic [NumPush-1:0][MshrIdW-1:0] push_id_i,

    // MSHR FIELDS
    input req_op_e    [NumMshr-1:0]      mshr_op_i,
    input line_addr_t [NumMshr-1:0]      mshr_line_i,
    input logic       [NumMshr-1:0][2:0] mshr_word_i,     // addr[5:3]
    input logic       [NumMshr-1:0][7:0] mshr_be_i,
    input logic       [NumMshr-1:0]      mshr_wdat_due_i, // REQ sent, WDAT not yet

    // UNCACHED STORE DATA
    input  logic               unc_push_i,
    output logic               unc_ready_o,
    input  logic [MshrIdW-1:0] unc_id_i,
    input  logic [        2:0] unc_word_i,
    input  logic [  WordW-1:0] unc_data_i,

    // FABRIC
    output logic      req_valid_o,
    output fab_req_t  req_o,
    input  logic      req_ready_i,
    output logic      wdat_valid_o,
    output fab_wdat_t wdat_o,
    input  logic      wdat_ready_i,

    // PROGRESS
    output logic               req_sent_o,
    output logic [MshrIdW-1:0] req_sent_id_o,
    output logic               wdat_sent_o,
    output logic [MshrIdW-1:0] wdat_sent_id_o
);

  `include "tn_assert.svh"

  // Each MSHR is queued at most once, and 32 entries cannot fill.
  localparam int unsigned OrderDepth = 32;
  localparam int unsigned OrderPtrW = 5;
  localparam int unsigned OrderCntW = 6;
  localparam int unsigned UncW = MshrIdW + 3 + WordW;
  localparam int unsigned UncCntW = $clog2(UncDepth + 1);

  typedef struct packed {
    logic [MshrIdW-1:0] id;
    logic [2:0]         word;
    logic [WordW-1:0]   data;
  } unc_entry_t;

  logic       [  MshrIdW-1:0]                order_q        [OrderDepth];
  logic       [OrderPtrW-1:0]                wr_ptr_q;
  logic       [OrderPtrW-1:0]                rd_ptr_q;
  logic       [OrderCntW-1:0]                count_q;
  logic       [OrderCntW-1:0]                push_count;
  logic       [  NumPush-1:0][OrderPtrW-1:0] push_offset;
  logic                                      pop;
  logic       [  MshrIdW-1:0]                head_id;

  logic                                      req_valid_q;
  fab_req_t                                  req_q;
  fab_req_t                                  req_next;

  logic                                      unc_push_ready;
  logic                                      unc_pop_valid;
  logic                                      unc_pop_ready;
  logic       [     UncW-1:0]                unc_pop_data;
  unc_entry_t                                unc_head;
  // Read only by an assertion, which lint builds leave out
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [  UncCntW-1:0]                unc_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // ORDER QUEUE
  // Pushes of one cycle take consecutive entries in port order.
  always_comb begin
    push_count = '0;
    for (int k = 0; k < NumPush; k++) begin
      push_offset[k] = push_count[OrderPtrW-1:0];
      push_count     = push_count + OrderCntW'(push_i[k]);
    end
  end

  assign head_id = order_q[rd_ptr_q];
  assign pop     = (count_q != '0) && (!req_valid_q || req_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      wr_ptr_q <= wr_ptr_q + push_count[OrderPtrW-1:0];
      rd_ptr_q <= rd_ptr_q + OrderPtrW'(pop);
      count_q  <= count_q + push_count - OrderCntW'(pop);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < NumPush; k++) begin
      if (push_i[k]) begin
        order_q[wr_ptr_q+push_offset[k]] <= push_id_i[k];
      end
    end
  end

  // REQUEST REGISTER
  logic       [NumMshr-1:0] head_sel;
  req_op_e                  head_op;
  line_addr_t               head_line;
  logic       [        2:0] head_word;
  logic       [        7:0] head_be;

  always_comb begin
    head_sel  = mshr_onehot(head_id);
    head_op   = REQ_READ_SHARED;
    head_line = '0;
    head_word = '0;
    head_be   = '0;
    for (int m = 0; m < NumMshr; m++) begin
      if (head_sel[m]) begin
        head_op   = mshr_op_i[m];
        head_line = mshr_line_i[m];
        head_word = mshr_word_i[m];
        head_be   = mshr_be_i[m];
      end
    end
  end

  always_comb begin
    req_next             = '0;
    req_next.op          = head_op;
    req_next.id          = FabIdW'(head_id);
    req_next.keep_sharer = 1'b0;
    if (head_op == REQ_READ_UNCACHED || head_op == REQ_WRITE_UNCACHED) begin
      req_next.addr = {head_line, head_word, 3'b000};
      req_next.be   = head_be;
    end else begin
      req_next.addr = {head_line, {OffW{1'b0}}};
      req_next.be   = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      req_q       <= '0;
    end else if (!req_valid_q || req_ready_i) begin
      req_valid_q <= pop;
      if (pop) begin
        req_q <= req_next;
      end
    end
  end

  assign req_valid_o   = req_valid_q;
  assign req_o         = req_q;
  assign req_sent_o    = req_valid_q && req_ready_i;
  assign req_sent_id_o = req_q.id[MshrIdW-1:0];

  // UNCACHED STORE DATA
  tn_fifo #(
      .Width(UncW),
      .Depth(UncDepth)
  ) u_unc_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(unc_push_i),
      .push_ready_o(unc_push_ready),
      .push_data_i ({unc_id_i, unc_word_i, unc_data_i}),
      .pop_valid_o (unc_pop_valid),
      .pop_ready_i (unc_pop_ready),
      .pop_data_o  (unc_pop_data),
      .count_o     (unc_count)
  );

  assign unc_ready_o = unc_push_ready;
  assign unc_head    = unc_entry_t'(unc_pop_data);

  // The beat leaves only after its REQ has gone.
  always_comb begin
    wdat_valid_o  = unc_pop_valid && (mshr_wdat_due_i & mshr_onehot(unc_head.id)) != '0;
    wdat_o        = '0;
    wdat_o.snoop  = 1'b0;
    wdat_o.id     = SnpIdW'(unc_head.id);
    wdat_o.beat   = unc_head.word[2];
    wdat_o.poison = 1'b0;
    wdat_o.data   = BeatW'(unc_head.data) << (WordW * unc_head.word[1:0]);
  end

  assign unc_pop_ready  = wdat_valid_o && wdat_ready_i;
  assign wdat_sent_o    = unc_pop_ready;
  assign wdat_sent_id_o = unc_head.id;

  // ASSERTIONS
  `TN_ASSERT(OrderNoOverflow, count_q + push_count <= OrderCntW'(NumMshr))
  `TN_ASSERT(ReqHeldUntilReady, req_valid_o && !req_ready_i |=> req_valid_o && $stable(req_o))
  `TN_ASSERT(WdatHeldUntilReady, wdat_valid_o && !wdat_ready_i |=> wdat_valid_o && $stable(wdat_o))
  `TN_ASSERT(UncPushHasRoom, unc_push_i |-> unc_push_ready)
  `TN_ASSERT(UncCountInRange, unc_count <= UncCntW'(UncDepth))
  `TN_ASSERT_KNOWN(ReqValidKnown, req_valid_o)
  `TN_ASSERT_KNOWN(WdatValidKnown, wdat_valid_o)
  `TN_ASSERT_KNOWN(ReqKnown, req_valid_o ? req_o : '0)

endmodule
