// Store merge buffer order and thread properties, bound into every tn_lsu_smb.
`include "tn_assert.svh"

module tn_lsu_smb_props
  import tn_pkg::*;
  import tn_lsu_pkg::*;
(
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic                         st_alloc,
    input logic                         st_merge,
    input logic          [SmbIdW-1:0]   merge_idx,
    input st_req_t                      st_req_i,
    input logic          [SmbIdW-1:0]   tail_q,
    input logic          [SmbIdW-1:0]   head_q,
    input logic          [SmbIdW:0]     count_q,
    input logic          [SmbIdW:0]     flight_q,
    input smb_entry_t    [SmbDepth-1:0] entry_q,
    input logic                         epoch_q,
    input s_drain_req_t                 drain_req_o,
    input logic                         drain_ready_i,
    input s_drain_done_t                drain_done_i,
    input drain_halt_t                  drain_halt_i
);

  localparam int unsigned CountW = SmbIdW + 1;

  // ALLOCATION ORDER
  // A queue of entry indices in the order the entries were taken, kept apart from the
  // buffer's own pointers. Entries must leave from its front.
  logic [SmbDepth-1:0][SmbIdW-1:0] order_q;
  logic [  CountW-1:0]             order_count_q;
  logic [  SmbIdW-1:0]             front;
  logic                            free_any;
  logic                            free_front;
  logic                            free_other;
  logic                            taken_answer;
  logic                            done_out_of_order;

  // An entry frees in the cycle its valid bit falls, seen one cycle later
  logic [SmbDepth-1:0] valid_prev_q;
  logic [SmbDepth-1:0] fell;

  always_comb begin
    for (int e = 0; e < SmbDepth; e++) begin
      fell[e] = valid_prev_q[e] && !entry_q[e].valid;
    end
  end

  assign free_any   = fell != '0;
  assign free_front = order_count_q != '0 && fell == (SmbDepth'(1) << order_q[0]);
  assign free_other = free_any && !free_front;

  // The queue drops a freed entry a cycle late, so an answer in that cycle is compared with
  // the entry behind it
  assign front = free_front ? order_q[1] : order_q[0];

  // A DONE answer that the buffer takes makes a store visible, so it must name the oldest
  // entry still held
  assign taken_answer      = drain_done_i.valid && drain_done_i.epoch == epoch_q;
  assign done_out_of_order = taken_answer && drain_done_i.result == DRAIN_DONE
                           && (order_count_q == CountW'(free_front) || drain_done_i.smb != front);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_q       <= '0;
      order_count_q <= '0;
      valid_prev_q  <= '0;
    end else begin
      logic [SmbDepth-1:0][SmbIdW-1:0] next;
      logic [  CountW-1:0]             count;
      next  = order_q;
      count = order_count_q;
      if (free_front) begin
        for (int i = 0; i < SmbDepth - 1; i++) begin
          next[i] = next[i+1];
        end
        count = count - CountW'(1);
      end
      if (st_alloc) begin
        next[count[SmbIdW-1:0]] = tail_q;
        count = count + CountW'(1);
      end
      order_q       <= next;
      order_count_q <= count;
      for (int e = 0; e < SmbDepth; e++) begin
        valid_prev_q[e] <= entry_q[e].valid;
      end
    end
  end

  `TN_ASSERT_NEVER(FreeInOrder, free_other)
  `TN_ASSERT_NEVER(DoneInOrder, done_out_of_order)

  // THREADS
  // Each entry keeps the thread of the store that took it, and a store merges only into the
  // youngest entry of its own thread.
  thread_t [SmbDepth-1:0] alloc_thread_q;
  logic                   thread_changed;
  logic                   merge_wrong;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_thread_q <= '0;
    end else if (st_alloc) begin
      alloc_thread_q[tail_q] <= st_req_i.thread;
    end
  end

  always_comb begin
    thread_changed = 1'b0;
    for (int e = 0; e < SmbDepth; e++) begin
      if (entry_q[e].valid && entry_q[e].thread != alloc_thread_q[e]) thread_changed = 1'b1;
    end
    merge_wrong = st_merge && (!entry_q[merge_idx].valid
                               || alloc_thread_q[merge_idx] != st_req_i.thread);
    for (int e = 0; e < SmbDepth; e++) begin
      if (st_merge && entry_q[e].valid && alloc_thread_q[e] == st_req_i.thread
          && SmbIdW'(SmbIdW'(e) - head_q) > SmbIdW'(merge_idx - head_q)) begin
        merge_wrong = 1'b1;
      end
    end
  end

  `TN_ASSERT_NEVER(ThreadChanged, thread_changed)
  `TN_ASSERT_NEVER(MergeOtherThread, merge_wrong)

  // PROOF
  // The S pipe is replaced by a queue of the drains taken. It answers them in the order taken,
  // with any result that the S1 rules allow. A drain of an epoch whose earlier drain failed is
  // cancelled until a drain of the other epoch is answered, and only a transactional drain is
  // dropped. It holds at most seven drains. The halt is high with the epoch of a failed drain
  // in the cycle of its answer, and is free otherwise, as is every other input.
`ifdef FORMAL
  localparam int unsigned PipeDepth = 7;  // S0 to S6
  localparam int unsigned FlightW = 3;

  typedef struct packed {
    logic [SmbIdW-1:0] smb;
    logic              epoch;
    logic              txn;
  } taken_t;

  logic                   init_q = 1'b1;
  taken_t [PipeDepth-1:0] pipe_q;
  logic   [ FlightW-1:0]  pipe_count_q;
  logic                   halt_valid_q;
  logic                   halt_epoch_q;
  logic                   take;
  logic                   halted;
  logic                   failed;

  always @(posedge clk_i) init_q <= 1'b0;

  assign take   = drain_req_o.valid && drain_ready_i;
  assign halted = halt_valid_q && halt_epoch_q == pipe_q[0].epoch;
  assign failed = drain_done_i.result inside {DRAIN_NOT_OWNED, DRAIN_RETRY};

  always @(*) begin
    if (init_q) assume (!rst_ni);
    if (pipe_count_q == FlightW'(PipeDepth)) assume (!drain_ready_i);
    if (rst_ni && drain_done_i.valid) begin
      assume (pipe_count_q != '0);
      assume (drain_done_i.smb == pipe_q[0].smb);
      assume (drain_done_i.epoch == pipe_q[0].epoch);
      assume (drain_done_i.result inside {DRAIN_DONE, DRAIN_NOT_OWNED, DRAIN_RETRY,
                                          DRAIN_DROPPED, DRAIN_CANCELLED});
      assume (drain_done_i.result != DRAIN_DROPPED || pipe_q[0].txn);
      if (halted) begin
        assume (drain_done_i.result inside {DRAIN_CANCELLED, DRAIN_DROPPED});
      end else begin
        assume (drain_done_i.result != DRAIN_CANCELLED);
      end
      // The S pipe raised the halt at the failed drain's S1, five cycles before its answer
      if (!halted && failed) begin
        assume (drain_halt_i.valid && drain_halt_i.epoch == drain_done_i.epoch);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pipe_q       <= '0;
      pipe_count_q <= '0;
      halt_valid_q <= 1'b0;
      halt_epoch_q <= 1'b0;
    end else begin
      taken_t [PipeDepth-1:0] next;
      logic   [  FlightW-1:0] count;
      next  = pipe_q;
      count = pipe_count_q;
      if (drain_done_i.valid) begin
        for (int i = 0; i < PipeDepth - 1; i++) begin
          next[i] = next[i+1];
        end
        count = count - FlightW'(1);
        if (!halted) begin
          halt_valid_q <= failed;
          halt_epoch_q <= drain_done_i.epoch;
        end
      end
      if (take) begin
        next[count] = '{smb: drain_req_o.smb, epoch: drain_req_o.epoch,
                                    txn: drain_req_o.txn};
        count = count + FlightW'(1);
      end
      pipe_q       <= next;
      pipe_count_q <= count;
    end
  end

  // Helper invariants that tie the queues to the buffer's pointers. The drains of epoch_q are
  // the youngest in the S pipe, one per entry from head_q on, and an older drain is of a halted
  // epoch.
  logic [FlightW-1:0] current;
  logic [FlightW-1:0] older;
  logic               pipe_ok;
  logic               order_ok;
  logic               entry_ok;

  always_comb begin
    current = '0;
    for (int i = 0; i < PipeDepth; i++) begin
      if (FlightW'(i) < pipe_count_q && pipe_q[i].epoch == epoch_q) current = current + 1'b1;
    end
    older    = pipe_count_q - current;
    pipe_ok  = 32'(current) == 32'(flight_q);
    for (int i = 0; i < PipeDepth; i++) begin
      if (FlightW'(i) < older) begin
        if (pipe_q[i].epoch == epoch_q || !halt_valid_q || halt_epoch_q != pipe_q[i].epoch) begin
          pipe_ok = 1'b0;
        end
      end else if (FlightW'(i) < pipe_count_q) begin
        if (pipe_q[i].epoch != epoch_q
            || pipe_q[i].smb != head_q + SmbIdW'(FlightW'(i) - older)) begin
          pipe_ok = 1'b0;
        end
      end
    end
    order_ok = 32'(order_count_q) == 32'(count_q) + 32'(free_front);
    for (int k = 0; k < SmbDepth; k++) begin
      if (free_front && k < SmbDepth - 1) begin
        if (32'(k) < 32'(count_q) && order_q[k+1] != head_q + SmbIdW'(k)) order_ok = 1'b0;
      end else if (!free_front) begin
        if (32'(k) < 32'(count_q) && order_q[k] != head_q + SmbIdW'(k)) order_ok = 1'b0;
      end
    end
  end

  // Entries from head_q are valid, and the first flight_q of them are in flight
  always_comb begin
    entry_ok = count_q <= (SmbIdW + 1)'(SmbDepth) && flight_q <= count_q;
    for (int e = 0; e < SmbDepth; e++) begin
      logic [SmbIdW-1:0] age;
      age = SmbIdW'(e) - head_q;
      if (entry_q[e].valid != ((SmbIdW + 1)'(age) < count_q)) entry_ok = 1'b0;
      if (entry_q[e].valid
          && (entry_q[e].state == SMB_DRAINING) != ((SmbIdW + 1)'(age) < flight_q)) begin
        entry_ok = 1'b0;
      end
      if (valid_prev_q[e] && !entry_q[e].valid && age != SmbIdW'(SmbDepth - 1)) entry_ok = 1'b0;
    end
  end

  always @(*) begin
    if (rst_ni && !init_q) begin
      entries_match : assert (entry_ok);
      free_in_order : assert (!free_other);
      done_in_order : assert (!done_out_of_order);
      pipe_matches : assert (pipe_ok);
      order_matches : assert (order_ok);
      thread_kept : assert (!thread_changed);
      merge_own_youngest : assert (!merge_wrong);
    end
  end

  always @(*) begin
    if (rst_ni && !init_q) begin
      rewind_reached : cover (taken_answer && failed && pipe_count_q > FlightW'(1));
      stale_reached : cover (drain_done_i.valid && !taken_answer
                             && drain_done_i.result == DRAIN_CANCELLED);
      three_done : cover (taken_answer && drain_done_i.result == DRAIN_DONE
                          && pipe_count_q == FlightW'(3));
      merge_past_other : cover (st_merge && merge_idx != tail_q - SmbIdW'(1));
    end
  end
`endif

endmodule

bind tn_lsu_smb tn_lsu_smb_props u_order_props (.*);
