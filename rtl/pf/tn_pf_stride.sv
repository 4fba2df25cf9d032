// Stride table of the prefetcher, one entry per PC and thread, trained by both load ports.
module tn_pf_stride
  import tn_pkg::*;
#(
    parameter  int unsigned MaxDegree   = 4,
    parameter  int unsigned MaxDistance = 31,
    localparam int unsigned DegreeW     = $clog2(MaxDegree + 1),
    localparam int unsigned AheadW      = $clog2(MaxDistance + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // TRAINING (P1)
    input logic       [NumLdPorts-1:0]          train_valid_i,
    input logic       [NumLdPorts-1:0][PcW-1:0] train_pc_i,
    input thread_t    [NumLdPorts-1:0]          train_thread_i,
    input line_addr_t [NumLdPorts-1:0]          train_line_i,
    input logic       [NumLdPorts-1:0]          train_txn_i,

    // CONFIGURATION, PER THREAD
    input logic [NumThreads-1:0][DegreeW-1:0] degree_i,    // new lines per training
    input logic [NumThreads-1:0][ AheadW-1:0] distance_i,  // strides ahead at full confidence

    // CANDIDATES (P3), ONE LANE PER PORT, AND THE NEXT STRIDE LINE IF THE ENTRY COVERS IT
    output logic       [NumLdPorts-1:0][MaxDegree-1:0] cand_valid_o,
    output line_addr_t [NumLdPorts-1:0][MaxDegree-1:0] cand_line_o,
    output logic       [NumLdPorts-1:0]                cand_txn_o,
    output thread_t    [NumLdPorts-1:0]                cand_thread_o,
    output logic       [NumLdPorts-1:0]                cand_near_o,
    output line_addr_t [NumLdPorts-1:0]                cand_near_line_o
);

  `include "tn_assert.svh"

  localparam int unsigned NumLanes = NumLdPorts;
  localparam int unsigned IdxW = $clog2(PfEntries);
  // A stride of a page or more can never propose a line in the page, so only strides of
  // -64 to 63 lines are learnt and a longer one counts as no stride.
  localparam int unsigned StrideW = PfStrideW;
  localparam int unsigned LowW = StrideW + 1;  // low part of a line difference
  localparam int unsigned CandOffW = PageLineW + StrideW + 2;  // offset plus stride multiple

  typedef logic [IdxW-1:0] idx_t;
  typedef logic [PfEntries-1:0] entry_vec_t;
  typedef logic [StrideW-1:0] stride_t;
  typedef logic [1:0] conf_t;
  typedef logic [1:0] strike_t;
  typedef logic [ThreadW+PcW-1:0] key_t;  // thread and PC
  typedef logic [LineW-LowW-1:0] hi_t;
  typedef logic [AheadW-1:0] ahead_t;
  typedef logic [PageLineW-1:0] offset_t;

  localparam conf_t ConfMax = 2'd3;
  localparam conf_t ConfSure = 2'd2;  // proposes from here

  typedef struct packed {
    logic    zero;  // same line again
    logic    fit;  // difference fits a stride
    stride_t stride;
  } delta_t;

  typedef struct packed {
    line_addr_t line;
    stride_t    stride;
    conf_t      conf;
    ahead_t     ahead;   // strides past the line proposed already
    offset_t    front;   // page offset of the farthest of them
    strike_t    strikes; // far trainings in a row
  } state_t;

  typedef struct packed {
    state_t state;
    logic   moved;    // the line changed
    logic   matched;  // by the stored stride
  } step_t;

  // Only the low bits are subtracted, to keep the update stage short. The high bits are
  // compared with the training line's high part and its neighbours, which are formed a stage
  // earlier.
  function automatic delta_t line_delta(line_addr_t to, hi_t to_dec, hi_t to_inc, line_addr_t from);
    delta_t          delta;
    logic   [LowW:0] diff;
    logic            borrow;
    logic            same;  // high parts differ by the borrow
    logic            below;  // high parts differ by the borrow plus one
    diff = {1'b0, to[LowW-1:0]} - {1'b0, from[LowW-1:0]};
    borrow = diff[LowW];
    same = borrow ? (to_dec == from[LineW-1:LowW]) : (to[LineW-1:LowW] == from[LineW-1:LowW]);
    below = borrow ? (to[LineW-1:LowW] == from[LineW-1:LowW]) : (to_inc == from[LineW-1:LowW]);
    delta.zero = (to == from);
    delta.fit = (same && diff[LowW-1:StrideW-1] == '0) || (below && diff[LowW-1:StrideW-1] == '1);
    delta.stride = diff[StrideW-1:0];
    return delta;
  endfunction

  // Loads that replay reach the table out of order, so a confident entry takes a step of two
  // strides as a match and leaves its line alone for a training behind it. The confidence
  // drops on such a training, so an entry whose loads start again behind it learns afresh.
  // A confident unit-stride stream is reordered most by replays while the MSHRs are full, so
  // it also takes any step forward as a match and ignores a step back. A training more than a
  // stride field away counts as a strike, and only the fourth strike in a row drops the
  // confidence, so a load that waited long does not end the stream but a new one still does.
  // The proposed lines lie in the page of the entry's line, so a step into the next page
  // forgets them. A step is shorter than a page, so the offsets show the crossing.
  function automatic step_t train(state_t state, delta_t delta, line_addr_t line);
    step_t             step;
    logic              single;
    logic              double;
    logic              unit;
    logic              forward;
    logic              behind;
    logic              crossed;
    logic [StrideW-1:0] lines;  // length of a forward step
    logic [StrideW-1:0] strides;  // strides in a matched step
    single = delta.fit && delta.stride == state.stride;
    double = delta.fit && state.stride[StrideW-1] == state.stride[StrideW-2]
          && delta.stride == (state.stride << 1);
    behind = delta.fit && delta.stride[StrideW-1] != state.stride[StrideW-1];
    unit = state.conf >= ConfSure && (state.stride == StrideW'(1) || state.stride == '1);
    forward = delta.fit && !delta.zero && !behind;
    lines = state.stride[StrideW-1] ? StrideW'(-delta.stride) : delta.stride;
    if (single) begin
      strides = StrideW'(1);
    end else if (double) begin
      strides = StrideW'(2);
    end else begin
      strides = lines;  // any other match has a unit stride
    end
    if (state.stride[StrideW-1]) begin
      crossed = line[PageLineW-1:0] > state.line[PageLineW-1:0];
    end else begin
      crossed = line[PageLineW-1:0] < state.line[PageLineW-1:0];
    end

    step.state = state;
    step.moved = 1'b0;
    step.matched = 1'b0;
    if (delta.zero) begin
      step.moved = 1'b0;
    end else if (single || double || (unit && forward)) begin
      step.moved       = 1'b1;
      step.matched     = 1'b1;
      step.state.line    = line;
      step.state.conf    = (state.conf == ConfMax) ? ConfMax : state.conf + 1'b1;
      step.state.strikes = '0;
      if (32'(strides) >= 32'(state.ahead) || crossed) begin
        step.state.ahead = '0;
      end else begin
        step.state.ahead = state.ahead - ahead_t'(strides);
      end
    end else if (unit && behind) begin
      step.moved = 1'b0;
    end else if (unit && !delta.fit && state.strikes != '1) begin
      step.state.strikes = state.strikes + 1'b1;
    end else if (state.conf != '0 && behind) begin
      step.state.conf = state.conf - 1'b1;
    end else begin
      step.moved         = 1'b1;
      step.state.line    = line;
      step.state.ahead   = '0;
      step.state.strikes = '0;
      if (state.conf != '0) begin
        step.state.conf = state.conf - 1'b1;
      end else begin
        step.state.stride = delta.fit ? delta.stride : '0;
      end
    end
    return step;
  endfunction

  function automatic entry_vec_t decode(idx_t index);
    entry_vec_t vec;
    vec        = '0;
    vec[index] = 1'b1;
    return vec;
  endfunction

  function automatic idx_t encode(entry_vec_t vec);
    idx_t index;
    index = '0;
    for (int unsigned entry = 0; entry < PfEntries; entry++) begin
      if (vec[entry]) begin
        index = index | idx_t'(entry);
      end
    end
    return index;
  endfunction

  // TABLE
  logic       [PfEntries-1:0] entry_valid_q;
  conf_t      [PfEntries-1:0] entry_conf_q;
  ahead_t     [PfEntries-1:0] entry_ahead_q;
  offset_t    [PfEntries-1:0] entry_front_q;
  strike_t    [PfEntries-1:0] entry_strikes_q;
  key_t       [PfEntries-1:0] entry_key_q;
  line_addr_t [PfEntries-1:0] entry_line_q;
  stride_t    [PfEntries-1:0] entry_stride_q;
  idx_t                       alloc_ptr_q;  // rotating replacement

  // P2 REGISTERS
  logic       [ NumLanes-1:0] p2_valid_q;
  logic       [ NumLanes-1:0] p2_hit_q;
  entry_vec_t [ NumLanes-1:0] p2_vec_q;
  key_t       [ NumLanes-1:0] p2_key_q;
  line_addr_t [ NumLanes-1:0] p2_line_q;
  hi_t        [ NumLanes-1:0] p2_hi_dec_q;
  hi_t        [ NumLanes-1:0] p2_hi_inc_q;
  logic       [ NumLanes-1:0] p2_txn_q;
  thread_t    [ NumLanes-1:0] p2_thread_q;
  logic                       p2_paired_q;  // lane 0 also carries port 1
  line_addr_t                 p2_line_b_q;
  delta_t                     p2_delta_b_q;

  // P2 TARGETS
  // Allocations skip an entry that the other lane updates in the same cycle.
  idx_t       [ NumLanes-1:0] p2_hit_idx;
  logic       [ NumLanes-1:0] p2_alloc;
  idx_t       [ NumLanes-1:0] p2_idx;
  entry_vec_t [ NumLanes-1:0] p2_wr_vec;
  entry_vec_t                 alloc_vec;
  idx_t                       alloc_first;

  always_comb begin
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      p2_hit_idx[lane] = encode(p2_vec_q[lane]);
      p2_alloc[lane]   = p2_valid_q[lane] && !p2_hit_q[lane];
    end

    alloc_first = alloc_ptr_q;
    if (p2_valid_q[1] && p2_hit_q[1] && p2_hit_idx[1] == alloc_ptr_q) begin
      alloc_first = alloc_ptr_q + 1'b1;
    end

    p2_idx[0] = p2_hit_q[0] ? p2_hit_idx[0] : alloc_first;
    if (p2_hit_q[1]) begin
      p2_idx[1] = p2_hit_idx[1];
    end else if (p2_alloc[0] || (p2_valid_q[0] && p2_hit_idx[0] == alloc_ptr_q)) begin
      p2_idx[1] = alloc_ptr_q + 1'b1;
    end else begin
      p2_idx[1] = alloc_ptr_q;
    end

    alloc_vec = '0;
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      p2_wr_vec[lane] = p2_valid_q[lane] ? decode(p2_idx[lane]) : '0;
      if (p2_alloc[lane]) begin
        alloc_vec = alloc_vec | p2_wr_vec[lane];
      end
    end
  end

  // P1 LOOKUP
  // The CAM sees the table before this cycle's P2 write, so entries being allocated are
  // masked and a training of the same PC and thread is sent to P2's target instead.
  key_t       [NumLdPorts-1:0] train_key;
  entry_vec_t [NumLdPorts-1:0] p1_vec;
  logic                        p1_paired;

  always_comb begin
    for (int unsigned port = 0; port < NumLdPorts; port++) begin
      entry_vec_t cam;
      train_key[port] = {train_thread_i[port], train_pc_i[port]};
      for (int unsigned entry = 0; entry < PfEntries; entry++) begin
        cam[entry] = entry_valid_q[entry] && !alloc_vec[entry]
                  && entry_key_q[entry] == train_key[port];
      end
      p1_vec[port] = cam;
      for (int lane = NumLanes - 1; lane >= 0; lane--) begin
        if (p2_valid_q[lane] && p2_key_q[lane] == train_key[port]) begin
          p1_vec[port] = p2_wr_vec[lane];
        end
      end
    end
  end

  assign p1_paired = train_valid_i[0] && train_valid_i[1] && train_key[0] == train_key[1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p2_valid_q  <= '0;
      p2_paired_q <= 1'b0;
    end else begin
      p2_valid_q[0] <= train_valid_i[0];
      p2_valid_q[1] <= train_valid_i[1] && !p1_paired;
      p2_paired_q   <= p1_paired;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      p2_hit_q[lane] <= |p1_vec[lane];
      p2_vec_q[lane] <= p1_vec[lane];
      p2_key_q[lane] <= train_key[lane];
      p2_thread_q[lane] <= train_thread_i[lane];
      p2_line_q[lane] <= train_line_i[lane];
      p2_hi_dec_q[lane] <= train_line_i[lane][LineW-1:LowW] - 1'b1;
      p2_hi_inc_q[lane] <= train_line_i[lane][LineW-1:LowW] + 1'b1;
    end
    p2_txn_q[0] <= train_txn_i[0] || (p1_paired && train_txn_i[1]);
    p2_txn_q[1] <= train_txn_i[1];
    p2_line_b_q <= train_line_i[1];
    p2_delta_b_q <= line_delta(
        train_line_i[1],
        train_line_i[1][LineW-1:LowW] - 1'b1,
        train_line_i[1][LineW-1:LowW] + 1'b1,
        train_line_i[0]
    );
  end

  // P2 UPDATE
  state_t     [NumLanes-1:0]                new_state;
  logic       [NumLanes-1:0][MaxDegree-1:0] p2_cand_valid;
  line_addr_t [NumLanes-1:0][MaxDegree-1:0] p2_cand_line;
  logic       [NumLanes-1:0]                p2_cand_near;
  line_addr_t [NumLanes-1:0]                p2_near_line;

  for (genvar lane = 0; lane < NumLanes; lane++) begin : gen_lane
    logic    [        DegreeW-1:0] degree;
    ahead_t                        distance;
    state_t                        entry_state;
    state_t                        start;
    delta_t                        delta_a;
    delta_t                        delta_b;
    step_t                         step_a;
    step_t                         step_b;
    logic                          propose;
    logic    [LineW-PageLineW-1:0] page;
    offset_t                       line_offset;
    ahead_t                        limit;
    logic                          from_front;
    logic    [      MaxDegree-1:0] usable;
    ahead_t                        count;
    offset_t                       front;

    // A paired training is of one PC and thread, so each lane has one thread
    assign degree   = degree_i[p2_thread_q[lane]];
    assign distance = distance_i[p2_thread_q[lane]];

    always_comb begin
      entry_state = '0;
      for (int unsigned entry = 0; entry < PfEntries; entry++) begin
        if (p2_vec_q[lane][entry]) begin
          entry_state.line   = entry_state.line | entry_line_q[entry];
          entry_state.stride = entry_state.stride | entry_stride_q[entry];
          entry_state.conf   = entry_state.conf | entry_conf_q[entry];
          entry_state.ahead  = entry_state.ahead | entry_ahead_q[entry];
          entry_state.front  = entry_state.front | entry_front_q[entry];
          entry_state.strikes = entry_state.strikes | entry_strikes_q[entry];
        end
      end
    end

    // A new entry starts at the training line with no stride.
    always_comb begin
      start = '{line: p2_line_q[lane], stride: '0, conf: '0, ahead: '0, front: '0, strikes: '0};
      delta_a = line_delta(p2_line_q[lane], p2_hi_dec_q[lane], p2_hi_inc_q[lane], entry_state.line);
      if (p2_hit_q[lane]) begin
        step_a = train(entry_state, delta_a, p2_line_q[lane]);
      end else begin
        step_a = '{state: start, moved: 1'b0, matched: 1'b0};
      end

      // The second training of a pair is measured from the first, unless the first was left
      // behind the entry's line. Port 1's own line and its neighbours serve for the latter.
      delta_b = p2_delta_b_q;
      if (lane == 0 && p2_hit_q[lane] && !step_a.moved && !delta_a.zero) begin
        delta_b = line_delta(p2_line_q[1], p2_hi_dec_q[1], p2_hi_inc_q[1], entry_state.line);
      end
      if (lane == 0 && p2_paired_q) begin
        step_b = train(step_a.state, delta_b, p2_line_b_q);
      end else begin
        step_b = '{state: step_a.state, moved: 1'b0, matched: 1'b0};
      end

      // A match never changes the stride, so candidates use the stride read from the entry.
      if (step_b.moved) begin
        propose     = step_b.matched && step_b.state.conf >= ConfSure;
        page        = p2_line_b_q[LineW-1:PageLineW];
        line_offset = p2_line_b_q[PageLineW-1:0];
      end else begin
        propose     = step_a.moved && step_a.matched && step_a.state.conf >= ConfSure;
        page        = p2_line_q[lane][LineW-1:PageLineW];
        line_offset = p2_line_q[lane][PageLineW-1:0];
      end

      // The distance grows from the degree to its full value at the highest confidence
      limit      = (step_b.state.conf == ConfMax) ? distance : ahead_t'(degree);
      from_front = step_b.state.ahead != '0;
    end

    // New lines continue from the farthest line proposed, or from the training line when
    // the entry has proposed none past it. Offsets from the three bases are formed in
    // parallel with the training steps.
    for (genvar ahead = 1; ahead <= MaxDegree; ahead++) begin : gen_cand
      logic signed [CandOffW-1:0] step_off;
      logic signed [CandOffW-1:0] offset_a;
      logic signed [CandOffW-1:0] offset_b;
      logic signed [CandOffW-1:0] offset_front;
      logic signed [CandOffW-1:0] offset;

      assign step_off = signed'(CandOffW'(ahead)) * CandOffW'(signed'(entry_state.stride));
      assign offset_a = signed'(CandOffW'(p2_line_q[lane][PageLineW-1:0])) + step_off;
      assign offset_b = signed'(CandOffW'(p2_line_b_q[PageLineW-1:0])) + step_off;
      assign offset_front = signed'(CandOffW'(entry_state.front)) + step_off;

      always_comb begin
        if (from_front) begin
          offset = offset_front;
        end else if (step_b.moved) begin
          offset = offset_b;
        end else begin
          offset = offset_a;
        end
      end

      assign usable[ahead-1] = offset[CandOffW-1:PageLineW] == '0 && ahead <= 32'(degree)
                            && 32'(step_b.state.ahead) + ahead <= 32'(limit);
      assign p2_cand_valid[lane][ahead-1] = p2_valid_q[lane] && propose && usable[ahead-1];
      assign p2_cand_line[lane][ahead-1] = {page, offset[PageLineW-1:0]};
    end

    // Usable candidates, in the page, the degree and the distance, are a prefix, so their
    // count is how far the entry moves ahead.
    always_comb begin
      count = '0;
      front = step_b.state.front;
      for (int unsigned ahead = 0; ahead < MaxDegree; ahead++) begin
        count = count + ahead_t'(usable[ahead]);
        if (usable[ahead]) begin
          front = p2_cand_line[lane][ahead][PageLineW-1:0];
        end
      end
      new_state[lane] = step_b.state;
      if (propose) begin
        new_state[lane].ahead = step_b.state.ahead + count;
        new_state[lane].front = front;
      end
    end

    // The next stride line is covered when it was proposed before or now
    always_comb begin
      logic signed [CandOffW-1:0] near_offset;
      near_offset = signed'(CandOffW'(line_offset)) + CandOffW'(signed'(entry_state.stride));
      p2_near_line[lane] = {page, near_offset[PageLineW-1:0]};
      p2_cand_near[lane] = p2_valid_q[lane] && propose && near_offset[CandOffW-1:PageLineW] == '0
                        && (from_front || usable[0]);
    end
  end

  // TABLE WRITE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_valid_q <= '0;
      entry_conf_q  <= '0;
      entry_ahead_q <= '0;
      entry_front_q <= '0;
      entry_strikes_q <= '0;
      alloc_ptr_q   <= '0;
    end else begin
      for (int unsigned entry = 0; entry < PfEntries; entry++) begin
        for (int unsigned lane = 0; lane < NumLanes; lane++) begin
          if (p2_wr_vec[lane][entry]) begin
            entry_valid_q[entry] <= 1'b1;
            entry_conf_q[entry]  <= new_state[lane].conf;
            entry_ahead_q[entry] <= new_state[lane].ahead;
            entry_front_q[entry] <= new_state[lane].front;
            entry_strikes_q[entry] <= new_state[lane].strikes;
          end
        end
      end
      if (p2_alloc[1]) begin
        alloc_ptr_q <= p2_idx[1] + 1'b1;
      end else if (p2_alloc[0]) begin
        alloc_ptr_q <= p2_idx[0] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned entry = 0; entry < PfEntries; entry++) begin
      for (int unsigned lane = 0; lane < NumLanes; lane++) begin
        if (p2_wr_vec[lane][entry]) begin
          entry_key_q[entry]    <= p2_key_q[lane];
          entry_line_q[entry]   <= new_state[lane].line;
          entry_stride_q[entry] <= new_state[lane].stride;
        end
      end
    end
  end

  // P3 CANDIDATES
  logic       [NumLanes-1:0][MaxDegree-1:0] cand_valid_q;
  logic       [NumLanes-1:0]                cand_near_q;
  line_addr_t [NumLanes-1:0]                cand_near_line_q;
  line_addr_t [NumLanes-1:0][MaxDegree-1:0] cand_line_q;
  logic       [NumLanes-1:0]                cand_txn_q;
  thread_t    [NumLanes-1:0]                cand_thread_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_valid_q <= '0;
      cand_near_q  <= '0;
    end else begin
      cand_valid_q <= p2_cand_valid;
      cand_near_q  <= p2_cand_near;
    end
  end

  always_ff @(posedge clk_i) begin
    cand_line_q      <= p2_cand_line;
    cand_near_line_q <= p2_near_line;
    cand_txn_q       <= p2_txn_q;
    cand_thread_q    <= p2_thread_q;
  end

  assign cand_valid_o = cand_valid_q;
  assign cand_near_o  = cand_near_q;
  assign cand_near_line_o = cand_near_line_q;
  assign cand_line_o  = cand_line_q;
  assign cand_txn_o   = cand_txn_q;
  assign cand_thread_o = cand_thread_q;

  // ASSERTIONS
  `TN_ASSERT_INIT(EntriesPowerOfTwo, PfEntries == (1 << IdxW))
  `TN_ASSERT_INIT(StrideFitsLow, LowW < LineW)
  for (genvar port = 0; port < NumLdPorts; port++) begin : gen_port_assert
    `TN_ASSERT_ONEHOT0(LookupOneHot, p1_vec[port])
    `TN_ASSERT(TrainThreadKnown, train_valid_i[port] |-> !$isunknown(train_thread_i[port]))
  end
  `TN_ASSERT_NEVER(LanesWriteSameEntry, p2_valid_q[0] && p2_valid_q[1] && p2_idx[0] == p2_idx[1])
  `TN_ASSERT_NEVER(PairedWithSecondLane, p2_paired_q && p2_valid_q[1])
  `TN_ASSERT_KNOWN(TrainValidKnown, train_valid_i)
  for (genvar entry = 0; entry < PfEntries; entry++) begin : gen_entry_assert
    `TN_ASSERT(AheadInRange, entry_ahead_q[entry] <= ahead_t'(MaxDistance))
    // ahead counts strides, so the farthest proposal lies that many strides past the line
    `TN_ASSERT(FrontAheadStrides,
               entry_valid_q[entry] && entry_ahead_q[entry] != '0
               |-> entry_front_q[entry] == offset_t'(entry_line_q[entry][PageLineW-1:0]
                   + offset_t'(entry_ahead_q[entry]) * offset_t'(entry_stride_q[entry])))
  end
  for (genvar lane = 0; lane < NumLanes; lane++) begin : gen_lane_assert
    for (genvar ahead = 1; ahead <= MaxDegree; ahead++) begin : gen_ahead_assert
      `TN_ASSERT_NEVER(
          ProposesTrainingLine,
          p2_cand_valid[lane][ahead-1] && gen_lane[lane].gen_cand[ahead].step_off == '0)
    end
    `TN_COVER(CandidatesAllProposed, p2_cand_near[lane] && p2_cand_valid[lane] == '0)
  end
  `TN_COVER(PairedTraining, p2_paired_q)
  `TN_COVER(SamePcOtherThread, train_valid_i[0] && train_valid_i[1]
                               && train_pc_i[0] == train_pc_i[1]
                               && train_thread_i[0] != train_thread_i[1])
  `TN_COVER(AllocSkipsUpdatedEntry,
            p2_valid_q[1] && p2_hit_q[1] && p2_hit_idx[1] == alloc_ptr_q && p2_alloc[0])
  `TN_COVER(ForwardFromAlloc, |(p1_vec[0] & alloc_vec) || |(p1_vec[1] & alloc_vec))

endmodule
