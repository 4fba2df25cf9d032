// Next-line and stride prefetcher with a transactional throttle per thread.
module tn_pf
  import tn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  pf_train_t  [NumLdPorts-1:0] train_i,
    output probe_req_t                  probe_o,
    input  logic                        probe_ready_i,

    input txn_state_t [NumThreads-1:0]            txn_i,
    input logic       [NumThreads-1:0][HistW-1:0] abort_hist_i,

    input  cfg_t    cfg_i,
    output ev_vec_t ev_o
);

  `include "tn_assert.svh"

  localparam int unsigned MaxDegree = 4;
  localparam int unsigned MaxDistance = (1 << PfDistW) - 1;
  localparam int unsigned NumCand = NumLdPorts * (MaxDegree + 1);  // next line and stride per port
  localparam int unsigned CandW = LineW + 1 + ThreadW;

  typedef logic [2:0] degree_t;
  typedef logic [PfDistW-1:0] distance_t;

  typedef struct packed {
    line_addr_t line;
    logic       txn;
    thread_t    thread;  // of the training load
  } cand_t;

  logic unused_inputs;

  assign unused_inputs = ^{txn_i[0].aborting, txn_i[0].commit_q, txn_i[0].abort_q,
                           txn_i[0].epoch, txn_i[0].depth, txn_i[1].aborting, txn_i[1].commit_q,
                           txn_i[1].abort_q, txn_i[1].epoch, txn_i[1].depth, cfg_i.scrub_en,
                           cfg_i.inj_data, cfg_i.inj_tag, cfg_i.rs_ext};

  // P1 TRAINING REGISTERS
  pf_train_t [NumLdPorts-1:0] train_q;
  logic      [NumLdPorts-1:0] train_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      train_q <= '0;
    end else begin
      train_q <= train_i;
    end
  end

  for (genvar port = 0; port < NumLdPorts; port++) begin : gen_train_valid
    assign train_valid[port] = train_q[port].valid;
  end

  // THROTTLE
  // Registered with the enables, because the abort history arrives late from the transaction
  // unit. The throttle therefore acts one cycle after the transaction state changes. Each
  // thread is throttled by its own mode and history, and a candidate by its training thread.
  logic      [NumThreads-1:0] in_txn;
  logic      [NumThreads-1:0] throttled;
  logic      [NumThreads-1:0] stop_d;
  logic      [NumThreads-1:0] stop_q;
  degree_t   [NumThreads-1:0] degree_d;
  degree_t   [NumThreads-1:0] degree_q;
  distance_t [NumThreads-1:0] distance_d;
  distance_t [NumThreads-1:0] distance_q;
  logic                       nextline_q;
  logic                       stride_q;

  always_comb begin
    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      // A suspended core is still inside its transaction
      in_txn[thread]    = txn_i[thread].active || txn_i[thread].suspended;
      throttled[thread] = in_txn[thread] && abort_hist_i[thread] > cfg_i.pf_thr_low;
      stop_d[thread]    = in_txn[thread] && abort_hist_i[thread] > cfg_i.pf_thr_high;

      if (throttled[thread]) begin
        degree_d[thread] = degree_t'(1);
      end else if (cfg_i.pf_degree == '0) begin
        degree_d[thread] = degree_t'(1);
      end else if (cfg_i.pf_degree > degree_t'(MaxDegree)) begin
        degree_d[thread] = degree_t'(MaxDegree);
      end else begin
        degree_d[thread] = cfg_i.pf_degree;
      end

      // A throttled stream proposes only the next stride, and the distance is never below the
      // degree
      if (throttled[thread]) begin
        distance_d[thread] = distance_t'(1);
      end else if (cfg_i.pf_distance < distance_t'(degree_d[thread])) begin
        distance_d[thread] = distance_t'(degree_d[thread]);
      end else begin
        distance_d[thread] = cfg_i.pf_distance;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stop_q     <= '0;
      degree_q   <= {NumThreads{degree_t'(1)}};
      distance_q <= {NumThreads{distance_t'(1)}};
      nextline_q <= 1'b0;
      stride_q   <= 1'b0;
    end else begin
      stop_q     <= stop_d;
      degree_q   <= degree_d;
      distance_q <= distance_d;
      nextline_q <= cfg_i.pf_nextline;
      stride_q   <= cfg_i.pf_stride;
    end
  end

  // STRIDE TABLE
  logic       [NumLdPorts-1:0][MaxDegree-1:0] stride_valid;
  logic       [NumLdPorts-1:0]                stride_near;
  line_addr_t [NumLdPorts-1:0]                stride_near_line;
  line_addr_t [NumLdPorts-1:0][MaxDegree-1:0] stride_line;
  logic       [NumLdPorts-1:0]                stride_txn;
  thread_t    [NumLdPorts-1:0]                stride_thread;
  logic       [NumLdPorts-1:0][      PcW-1:0] train_pc;
  thread_t    [NumLdPorts-1:0]                train_thread;
  line_addr_t [NumLdPorts-1:0]                train_line;
  logic       [NumLdPorts-1:0]                train_txn;

  for (genvar port = 0; port < NumLdPorts; port++) begin : gen_train_fields
    assign train_pc[port]     = train_q[port].pc;
    assign train_thread[port] = train_q[port].thread;
    assign train_line[port]   = train_q[port].line;
    assign train_txn[port]    = train_q[port].txn;
  end

  tn_pf_stride #(
      .MaxDegree  (MaxDegree),
      .MaxDistance(MaxDistance)
  ) u_stride (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .train_valid_i   (train_valid),
      .train_pc_i      (train_pc),
      .train_thread_i  (train_thread),
      .train_line_i    (train_line),
      .train_txn_i     (train_txn),
      .degree_i        (degree_q),
      .distance_i      (distance_q),
      .cand_valid_o    (stride_valid),
      .cand_line_o     (stride_line),
      .cand_txn_o      (stride_txn),
      .cand_thread_o   (stride_thread),
      .cand_near_o     (stride_near),
      .cand_near_line_o(stride_near_line)
  );

  // NEXT LINE
  // Delayed by two stages to meet the stride candidates of the same loads.
  logic  [1:0][NumLdPorts-1:0] next_valid_q;
  cand_t [1:0][NumLdPorts-1:0] next_cand_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_valid_q <= '0;
    end else begin
      for (int unsigned port = 0; port < NumLdPorts; port++) begin
        next_valid_q[0][port] <= train_q[port].valid && train_q[port].miss
                             && train_q[port].line[PageLineW-1:0] != '1;
      end
      next_valid_q[1] <= next_valid_q[0];
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned port = 0; port < NumLdPorts; port++) begin
      next_cand_q[0][port].line <= train_q[port].line + 1'b1;
      next_cand_q[0][port].txn    <= train_q[port].txn;
      next_cand_q[0][port].thread <= train_q[port].thread;
    end
    next_cand_q[1] <= next_cand_q[0];
  end

  // P3 CANDIDATES
  // Order of age within a cycle: port 0 next line, port 0 stride nearest first, then port 1.
  logic  [NumCand-1:0] cand_valid;
  cand_t [NumCand-1:0] cand;

  always_comb begin
    for (int unsigned port = 0; port < NumLdPorts; port++) begin
      int unsigned first;
      logic        next_dup;
      first = port * (MaxDegree + 1);

      // A next line that a stride entry covers is not sent again
      next_dup = 1'b0;
      for (int unsigned lane = 0; lane < NumLdPorts; lane++) begin
        if (stride_q && stride_near[lane] && stride_near_line[lane] == next_cand_q[1][port].line) begin
          next_dup = 1'b1;
        end
      end
      cand_valid[first] = nextline_q && next_valid_q[1][port] && !next_dup;
      cand[first]       = next_cand_q[1][port];

      for (int unsigned ahead = 1; ahead <= MaxDegree; ahead++) begin
        cand_valid[first+ahead] = stride_q && stride_valid[port][ahead-1];
        cand[first+ahead] = '{
            line: stride_line[port][ahead-1],
            txn: stride_txn[port],
            thread: stride_thread[port]
        };
      end
    end
    for (int unsigned index = 0; index < NumCand; index++) begin
      if (stop_q[cand[index].thread]) begin
        cand_valid[index] = 1'b0;
      end
    end
  end

  // QUEUES
  // One queue per thread, so a stopped thread flushes only its own candidates.
  logic  [NumThreads-1:0][NumCand-1:0] push_valid;
  logic  [NumThreads-1:0]              queue_valid;
  logic  [NumThreads-1:0]              queue_ready;
  cand_t [NumThreads-1:0]              queue_cand;

  for (genvar thread = 0; thread < NumThreads; thread++) begin : gen_queue
    for (genvar index = 0; index < NumCand; index++) begin : gen_push
      assign push_valid[thread][index] = cand_valid[index]
                                      && cand[index].thread == thread_t'(thread);
    end

    tn_pf_queue #(
        .Width(CandW),
        .Depth(PfQDepth),
        .NumIn(NumCand)
    ) u_queue (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .push_valid_i(push_valid[thread]),
        .push_data_i (cand),
        .flush_i     (stop_q[thread]),
        .pop_valid_o (queue_valid[thread]),
        .pop_ready_i (queue_ready[thread]),
        .pop_data_o  (queue_cand[thread])
    );
  end

  // PROBE PICK
  // A queue offers its head unless its thread has been stopped for more than a cycle, in which
  // case only a head that was offered and not yet taken stays out, as with one thread. The
  // pick holds while the probe waits and alternates when both queues offer.
  logic    [NumThreads-1:0] stop_seen_q;
  logic    [NumThreads-1:0] offer;
  logic                     held_q;
  thread_t                  pick_q;
  thread_t                  turn_q;
  thread_t                  pick;
  logic                     probe_valid;
  cand_t                    probe_cand;

  always_comb begin
    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      offer[thread] = queue_valid[thread]
                   && (!stop_q[thread] || !stop_seen_q[thread]
                       || (held_q && pick_q == thread_t'(thread)));
    end
    if (held_q) begin
      pick = pick_q;
    end else if (offer == '1) begin
      pick = turn_q;
    end else begin
      pick = thread_t'(offer[1]);
    end
    probe_valid = offer[pick];
    probe_cand  = queue_cand[pick];

    // A stopped queue off the probe port drops its head, because the flush keeps every head
    // that is not popped and a head never offered would then rise when the stop ends.
    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      if (pick == thread_t'(thread)) begin
        queue_ready[thread] = probe_ready_i;
      end else begin
        queue_ready[thread] = stop_q[thread];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stop_seen_q <= '0;
      held_q      <= 1'b0;
      pick_q      <= '0;
      turn_q      <= '0;
    end else begin
      stop_seen_q <= stop_q;
      held_q      <= probe_valid && !probe_ready_i;
      pick_q      <= pick;
      if (probe_valid && probe_ready_i) begin
        turn_q <= ~pick;
      end
    end
  end

  always_comb begin
    probe_o        = '0;
    probe_o.valid  = probe_valid;
    probe_o.line   = probe_cand.line;
    probe_o.txn    = probe_cand.txn;
    probe_o.thread = probe_cand.thread;
  end

  // EVENTS
  always_comb begin
    ev_o              = '0;
    ev_o[EV_PF_ISSUE] = EvCntW'(probe_valid && probe_ready_i);
  end

  // ASSERTIONS
  `TN_ASSERT_INIT(CandidateWidth, $bits(cand_t) == CandW)
  `TN_ASSERT(ProbeHeld, probe_o.valid && !probe_ready_i |=> probe_o.valid && $stable(probe_o.line))
  `TN_ASSERT_KNOWN(TrainValidKnown, train_valid)
  `TN_ASSERT_KNOWN(ProbeValidKnown, probe_o.valid)
  `TN_ASSERT(ProbeThreadOfQueue, probe_o.valid |-> probe_o.thread == pick)
  for (genvar thread = 0; thread < NumThreads; thread++) begin : gen_thread_assert
    `TN_ASSERT(DegreeInRange, degree_q[thread] >= degree_t'(1)
                              && degree_q[thread] <= degree_t'(MaxDegree))
    `TN_ASSERT(DistanceInRange, distance_q[thread] >= distance_t'(degree_q[thread])
                                && distance_q[thread] != '0)
    `TN_ASSERT_NEVER(ProbeRiseWhileStopped,
                     $past(stop_q[thread]) && probe_o.valid && probe_o.thread == thread_t'(thread)
                     && !$past(probe_o.valid && probe_o.thread == thread_t'(thread)))
    `TN_COVER(ThrottledToOne, throttled[thread] && !stop_d[thread])
    `TN_COVER(Stopped, stop_q[thread] && probe_o.valid)
  end
  `TN_COVER(BothQueuesOffer, offer == '1)
  `TN_COVER(StoppedBesideOther, stop_q == 2'b01 && probe_o.valid && probe_o.thread == 1'b1)

endmodule
