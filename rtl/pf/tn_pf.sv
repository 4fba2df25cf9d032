// Next-line and stride prefetcher with a transactional throttle.
module tn_pf
  import tn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  pf_train_t  [NumLdPorts-1:0] train_i,
    output probe_req_t                  probe_o,
    input  logic                        probe_ready_i,

    input txn_state_t             txn_i,
    input logic       [HistW-1:0] abort_hist_i,

    input  cfg_t    cfg_i,
    output ev_vec_t ev_o
);

  `include "tn_assert.svh"

  localparam int unsigned MaxDegree = 4;
  localparam int unsigned MaxDistance = (1 << PfDistW) - 1;
  localparam int unsigned NumCand = NumLdPorts * (MaxDegree + 1);  // next line and stride per port
  localparam int unsigned CandW = LineW + 1;

  typedef logic [2:0] degree_t;
  typedef logic [PfDistW-1:0] distance_t;

  typedef struct packed {
    line_addr_t line;
    logic       txn;
  } cand_t;

  logic unused_inputs;

  assign unused_inputs = ^{txn_i.aborting, txn_i.commit_q, txn_i.abort_q, txn_i.depth,
                           cfg_i.scrub_en, cfg_i.inj_data, cfg_i.inj_tag};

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
  // unit. The throttle therefore acts one cycle after the transaction state changes.
  logic      in_txn;
  logic      throttled;
  logic      stop_d;
  logic      stop_q;
  degree_t   degree_d;
  degree_t   degree_q;
  distance_t distance_d;
  distance_t distance_q;
  logic      nextline_q;
  logic      stride_q;

  // A suspended core is still inside its transaction
  assign in_txn    = txn_i.active || txn_i.suspended;
  assign throttled = in_txn && abort_hist_i > cfg_i.pf_thr_low;
  assign stop_d    = in_txn && abort_hist_i > cfg_i.pf_thr_high;

  always_comb begin
    if (throttled) begin
      degree_d = degree_t'(1);
    end else if (cfg_i.pf_degree == '0) begin
      degree_d = degree_t'(1);
    end else if (cfg_i.pf_degree > degree_t'(MaxDegree)) begin
      degree_d = degree_t'(MaxDegree);
    end else begin
      degree_d = cfg_i.pf_degree;
    end
  end

  // A throttled stream proposes only the next stride, and the distance is never below the degree
  always_comb begin
    if (throttled) begin
      distance_d = distance_t'(1);
    end else if (cfg_i.pf_distance < distance_t'(degree_d)) begin
      distance_d = distance_t'(degree_d);
    end else begin
      distance_d = cfg_i.pf_distance;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stop_q     <= 1'b0;
      degree_q   <= degree_t'(1);
      distance_q <= distance_t'(1);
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
  logic       [NumLdPorts-1:0][      PcW-1:0] train_pc;
  line_addr_t [NumLdPorts-1:0]                train_line;
  logic       [NumLdPorts-1:0]                train_txn;

  for (genvar port = 0; port < NumLdPorts; port++) begin : gen_train_fields
    assign train_pc[port]   = train_q[port].pc;
    assign train_line[port] = train_q[port].line;
    assign train_txn[port]  = train_q[port].txn;
  end

  tn_pf_stride #(
      .MaxDegree  (MaxDegree),
      .MaxDistance(MaxDistance)
  ) u_stride (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .train_valid_i   (train_valid),
      .train_pc_i      (train_pc),
      .train_line_i    (train_line),
      .train_txn_i     (train_txn),
      .degree_i        (degree_q),
      .distance_i      (distance_q),
      .cand_valid_o    (stride_valid),
      .cand_line_o     (stride_line),
      .cand_txn_o      (stride_txn),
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
      next_cand_q[0][port].txn  <= train_q[port].txn;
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
        cand[first+ahead] = '{line: stride_line[port][ahead-1], txn: stride_txn[port]};
      end
    end
    if (stop_q) begin
      cand_valid = '0;
    end
  end

  // QUEUE
  logic  probe_valid;
  cand_t probe_cand;

  tn_pf_queue #(
      .Width(CandW),
      .Depth(PfQDepth),
      .NumIn(NumCand)
  ) u_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(cand_valid),
      .push_data_i (cand),
      .flush_i     (stop_q),
      .pop_valid_o (probe_valid),
      .pop_ready_i (probe_ready_i),
      .pop_data_o  (probe_cand)
  );

  always_comb begin
    probe_o       = '0;
    probe_o.valid = probe_valid;
    probe_o.line  = probe_cand.line;
    probe_o.txn   = probe_cand.txn;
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
  `TN_ASSERT(DegreeInRange, degree_q >= degree_t'(1) && degree_q <= degree_t'(MaxDegree))
  `TN_ASSERT(DistanceInRange, distance_q >= distance_t'(degree_q) && distance_q != '0)
  `TN_ASSERT_NEVER(ProbeRiseWhileStopped, $past(stop_q) && probe_o.valid && !$past(probe_o.valid))
  `TN_COVER(ThrottledToOne, in_txn && abort_hist_i > cfg_i.pf_thr_low && !stop_d)
  `TN_COVER(Stopped, stop_q && probe_o.valid)

endmodule
