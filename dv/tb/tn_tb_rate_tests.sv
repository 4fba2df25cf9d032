`include "tn_tb_test.svh"

module tn_tb_rate_tests
  import tn_pkg::*;
  import tn_tb_pkg::*;
(
  input logic clk_i
);

`define CORE tn_tb_top.u_core
`define L2 tn_tb_top.u_l2
`define T tn_tb_top.u_tests
`define TX tn_tb_top.u_txn_tests

  typedef enum int unsigned {
    SHAPE_SCAN,  // 128 consecutive lines, evicted by a scan one cache longer
    SHAPE_SET,  // 128 consecutive tags of one set
    SHAPE_PAGES,  // the same line of 128 consecutive 4 KiB pages
    SHAPE_SET_OFFSET  // 128 consecutive tags of one set, from 64 past a multiple of 128
  } shape_e;

  localparam real StreamTarget = 28.8;  // 90% of 32 B per cycle
  localparam int unsigned BlockLines = 128;
  localparam int unsigned SigBankBits = 1 << SigIdxW;
  localparam int unsigned ProbeBits = LineW - 1;  // line bit 41 would enter the uncached window
  localparam int unsigned StrideMax = 34;  // the block of stride 2^34 reaches line bit 41
  localparam int unsigned RandomSets = 200;

  // ===========================================================================
  // DISPATCH
  // ===========================================================================
  `TN_TEST("stream_past_cache", test_stream(1, 3000, 1400, 2900, "stream_past_cache_bytes_per_cycle"))
  `TN_TEST("stream_past_cache_port0", test_stream(0, 3000, 1400, 2900, "stream_past_cache_port0_bytes_per_cycle"))
  `TN_TEST("stream_empty_port0", test_stream(0, 1000, 200, 1000, "stream_empty_port0_bytes_per_cycle"))
  `TN_TEST("sig_aligned_exact", test_sig_aligned_exact())
  `TN_TEST("sig_aligned_scan", test_sig_aligned(SHAPE_SCAN))
  `TN_TEST("sig_aligned_set", test_sig_aligned(SHAPE_SET))
  `TN_TEST("sig_aligned_pages", test_sig_aligned(SHAPE_PAGES))
  `TN_TEST("sig_set_offset", test_sig_aligned(SHAPE_SET_OFFSET))

  // ===========================================================================
  // STREAMING
  // ===========================================================================
  // One load to each next line on every free LQ id, as stream_bw does, with notices and clears
  // answered at the L2's latency. The figure counts fill bytes between the issue of load `from`
  // and the issue of load `upto`.
  task automatic test_stream(input bit both_ports, input int unsigned total, input int unsigned from,
                             input int unsigned upto, input string name);
    longint unsigned start, stop;
    longint unsigned bytes_start, bytes_stop;
    int unsigned next;
    real rate;
    `L2.latency_min = 40;
    `L2.latency_max = 40;
    `L2.credit_stall_pct = 0;
    `L2.send_stall_pct = 0;
    `L2.req_stall_pct = 20;
    `L2.acks_at_latency = 1;
    `CORE.retire_min = 1;
    `CORE.retire_max = 3;
    next = 0;
    start = 0;
    stop = 0;
    bytes_start = 0;
    bytes_stop = 0;
    while (next < total || next <= upto) begin
      if (`CORE.free_count() > 0) begin
        if (next == from) begin
          start = cycle;
          bytes_start = `L2.fill_bytes;
        end
        if (next == upto) begin
          stop = cycle;
          bytes_stop = `L2.fill_bytes;
        end
        if (next < total)
          check(`CORE.load(both_ports ? next % 2 : 0, 48'h10_0000_0000 + 64 * next, SIZE_8, 0, 0, 0, 48'h400) >= 0,
                "stream load found no free LQ id");
        next++;
      end
      @(posedge clk_i);
    end
    rate = real'(bytes_stop - bytes_start) / real'(stop - start);
    `T.figure(name, rate, StreamTarget);
    note($sformatf("lines %0d to %0d of %0d: %0d fill bytes in %0d cycles, %0d notices", from, upto, total,
                   bytes_stop - bytes_start, stop - start, `L2.notices_seen));
    check(rate >= StreamTarget, $sformatf("streaming filled %0.2f bytes per cycle, target %0.1f", rate,
                                          StreamTarget));
    `T.wait_quiet(40000);
  endtask

  // ===========================================================================
  // SIGNATURE SHAPES
  // ===========================================================================
  // The aligned block of a round, and every line of the round in load order
  function automatic void shape_lines(shape_e shape, int unsigned round, output line_addr_t block[$],
                                      output line_addr_t order[$]);
    block.delete();
    order.delete();
    case (shape)
      SHAPE_SCAN: begin
        line_addr_t base;
        base = make_line(4096 + 16 * round, 0);
        for (int k = 0; k < NumSets * (NumWays + 1); k++) order.push_back(base + line_addr_t'(k));
      end
      SHAPE_SET: begin
        for (int k = 0; k < BlockLines + NumWays; k++)
          order.push_back(make_line(BlockLines * (64 + 2 * round) + k, round % NumSets));
      end
      SHAPE_SET_OFFSET: begin
        for (int k = 0; k < BlockLines + NumWays; k++)
          order.push_back(make_line(BlockLines * (64 + 2 * round) + BlockLines / 2 + k, round % NumSets));
      end
      default: begin
        for (int k = 0; k < BlockLines + 2 * NumWays; k++) begin
          line_addr_t line;
          line = '0;
          line[LineW-1:PageLineW] = (LineW - PageLineW)'(BlockLines * (256 + 2 * round) + k);
          line[PageLineW-1:0] = PageLineW'(round % 64);
          order.push_back(line);
        end
      end
    endcase
    for (int k = 0; k < BlockLines; k++) block.push_back(order[k]);
  endfunction

  // Line address bits that vary inside the block of an aligned shape
  function automatic line_addr_t shape_bits(shape_e shape);
    case (shape)
      SHAPE_SCAN: return line_addr_t'(7'h7f);
      SHAPE_SET: return line_addr_t'(7'h7f) << SetW;
      SHAPE_PAGES: return line_addr_t'(7'h7f) << PageLineW;
      default: return '0;
    endcase
  endfunction

  function automatic string shape_name(shape_e shape);
    case (shape)
      SHAPE_SCAN: return "scan";
      SHAPE_SET: return "set";
      SHAPE_PAGES: return "pages";
      default: return "set_offset";
    endcase
  endfunction

  // ===========================================================================
  // GF(2) HELPERS
  // ===========================================================================
  function automatic int unsigned gf2_rank(line_addr_t rows[$]);
    int unsigned rank;
    rank = 0;
    for (int bit_index = LineW - 1; bit_index >= 0; bit_index--) begin
      int pivot;
      pivot = -1;
      for (int r = rank; r < rows.size(); r++)
        if (rows[r][bit_index]) begin
          pivot = r;
          break;
        end
      if (pivot < 0) continue;
      begin
        line_addr_t swap;
        swap = rows[rank];
        rows[rank] = rows[pivot];
        rows[pivot] = swap;
      end
      for (int r = 0; r < rows.size(); r++)
        if (r != rank && rows[r][bit_index]) rows[r] ^= rows[rank];
      rank++;
    end
    return rank;
  endfunction

  function automatic line_addr_t probe_mask();
    return line_addr_t'((64'h1 << ProbeBits) - 1);
  endfunction

  // Every bank index of a uniformly drawn probe is uniform and the four are independent when the
  // 36 hash columns, cut to the probe's bits, are linearly independent
  function automatic int unsigned joint_rank();
    line_addr_t rows[$];
    for (int k = 0; k < SigBanks; k++)
      for (int j = 0; j < SigIdxW; j++) rows.push_back(tn_sig_pkg::SigH3[k][j] & probe_mask());
    return gf2_rank(rows);
  endfunction

  // Distinct indexes that a read set takes in one bank
  function automatic int unsigned distinct_indexes(int unsigned bank, line_addr_t lines[$]);
    bit [SigBankBits-1:0] used;
    int unsigned count;
    used = '0;
    foreach (lines[i]) used[sig_index(bank, lines[i])] = 1'b1;
    count = 0;
    for (int b = 0; b < SigBankBits; b++) count += used[b];
    return count;
  endfunction

  // ===========================================================================
  // EXACT RATES FROM THE MATRICES
  // ===========================================================================
  // The rate of a uniform probe is the product over the banks of the share of indexes that the
  // read set takes. Only the matrices of tn_sig_pkg are used, not the design.
  function automatic real exact_rate(line_addr_t lines[$], output string counts);
    real rate;
    rate = 1.0;
    counts = "";
    for (int k = 0; k < SigBanks; k++) begin
      int unsigned used;
      used = distinct_indexes(k, lines);
      counts = {counts, $sformatf(" %0d", used)};
      rate = rate * real'(used) / real'(SigBankBits);
    end
    return rate;
  endfunction

  // Read sets B + (s + i) * 2^k for i below 128, B aligned to 2^(k+8) lines, at every start
  // offset s below 128. The 255 lines are hashed once and a window of index counts slides over them.
  function automatic void stride_sweep(int unsigned stride_log, real limit, output real worst,
                                       output int unsigned worst_offset, output int unsigned above);
    logic [SigIdxW-1:0] index[SigBanks][2*BlockLines-1];
    int unsigned count[SigBanks][SigBankBits];
    int unsigned distinct[SigBanks];
    line_addr_t base;
    base = line_addr_t'(rand64()) & ~line_addr_t'((64'h1 << (stride_log + 8)) - 1);
    for (int j = 0; j < 2 * BlockLines - 1; j++)
      for (int k = 0; k < SigBanks; k++) index[k][j] = sig_index(k, base + (line_addr_t'(j) << stride_log));

    // First window
    for (int k = 0; k < SigBanks; k++) begin
      distinct[k] = 0;
      for (int b = 0; b < SigBankBits; b++) count[k][b] = 0;
      for (int j = 0; j < BlockLines; j++) begin
        count[k][index[k][j]] += 1;
        if (count[k][index[k][j]] == 1) distinct[k] += 1;
      end
    end

    // Slide
    worst = 0.0;
    worst_offset = 0;
    above = 0;
    for (int s = 0; s < BlockLines; s++) begin
      real rate;
      if (s > 0)
        for (int k = 0; k < SigBanks; k++) begin
          count[k][index[k][s-1]] -= 1;
          if (count[k][index[k][s-1]] == 0) distinct[k] -= 1;
          count[k][index[k][s+BlockLines-1]] += 1;
          if (count[k][index[k][s+BlockLines-1]] == 1) distinct[k] += 1;
        end
      rate = 1.0;
      for (int k = 0; k < SigBanks; k++) rate = rate * real'(distinct[k]) / real'(SigBankBits);
      if (rate > limit) above++;
      if (rate > worst) begin
        worst = rate;
        worst_offset = s;
      end
    end
  endfunction

  // Random read sets of 128 distinct lines over the probe bits. Besides the uniform rate, each
  // set is probed at every line one bit away from a member, split by whether some bank ignores
  // that bit. Such a neighbour keeps the member's index in that bank.
  function automatic void random_sets(real limit, output real mean, output real worst, output int unsigned above,
                                      output real near_rate, output real far_rate);
    logic [SigIdxW-1:0] unit[SigBanks][ProbeBits];
    bit ignored[ProbeBits];
    longint unsigned near_hits, near_probes, far_hits, far_probes;
    real sum;
    for (int b = 0; b < ProbeBits; b++) begin
      ignored[b] = 0;
      for (int k = 0; k < SigBanks; k++) begin
        unit[k][b] = sig_index(k, line_addr_t'(1) << b);
        if (unit[k][b] == '0) ignored[b] = 1;
      end
    end
    sum = 0.0;
    worst = 0.0;
    above = 0;
    near_hits = 0;
    near_probes = 0;
    far_hits = 0;
    far_probes = 0;

    for (int set_number = 0; set_number < RandomSets; set_number++) begin
      line_addr_t lines[$];
      bit member[line_addr_t];
      logic [SigIdxW-1:0] index[SigBanks][BlockLines];
      bit [SigBankBits-1:0] used[SigBanks];
      real rate;
      lines.delete();
      member.delete();
      while (lines.size() < BlockLines) begin
        line_addr_t line;
        line = random_probe();
        if (member.exists(line)) continue;
        member[line] = 1;
        lines.push_back(line);
      end

      // Uniform probe
      rate = 1.0;
      for (int k = 0; k < SigBanks; k++) begin
        used[k] = '0;
        for (int i = 0; i < BlockLines; i++) begin
          index[k][i] = sig_index(k, lines[i]);
          used[k][index[k][i]] = 1'b1;
        end
        rate = rate * real'($countones(used[k])) / real'(SigBankBits);
      end
      sum += rate;
      if (rate > worst) worst = rate;
      if (rate > limit) above++;

      // One-bit neighbours, hashed by linearity from the member's indexes
      for (int i = 0; i < BlockLines; i++)
        for (int b = 0; b < ProbeBits; b++) begin
          bit hit;
          if (member.exists(lines[i] ^ (line_addr_t'(1) << b))) continue;
          hit = 1;
          for (int k = 0; k < SigBanks; k++) hit &= used[k][index[k][i] ^ unit[k][b]];
          if (ignored[b]) begin
            near_probes++;
            near_hits += hit;
          end else begin
            far_probes++;
            far_hits += hit;
          end
        end
    end
    mean = sum / RandomSets;
    near_rate = near_probes == 0 ? 0.0 : real'(near_hits) / real'(near_probes);
    far_rate = far_probes == 0 ? 0.0 : real'(far_hits) / real'(far_probes);
  endfunction

  function automatic string ignored_bits();
    string text;
    text = "";
    for (int k = 0; k < SigBanks; k++) begin
      text = {text, $sformatf(" bank %0d:", k)};
      for (int b = 0; b < LineW; b++)
        if (sig_index(k, line_addr_t'(1) << b) == '0) text = {text, $sformatf(" %0d", b)};
    end
    return text;
  endfunction

  task automatic test_sig_aligned_exact();
    real limit;
    int unsigned rank;
    limit = 1.5 * bloom_rate(BlockLines);
    rank = joint_rank();
    note($sformatf("joint rank of the four hashes over %0d probe bits: %0d of %0d", ProbeBits, rank,
                   SigBanks * SigIdxW));
    check(rank == SigBanks * SigIdxW, "the four hashes are not independent over the probe bits");
    note($sformatf("line bits that a bank ignores:%s", ignored_bits()));

    // Random read sets
    begin
      real mean, worst, near_rate, far_rate;
      int unsigned above;
      random_sets(limit, mean, worst, above, near_rate, far_rate);
      `T.figure("sig_random_exact_mean", mean, limit);
      `T.figure("sig_random_exact_worst", worst, limit);
      note($sformatf("%0d random read sets: mean rate %0.5f, worst %0.5f, %0d above %0.5f", RandomSets, mean, worst,
                     above, limit));
      note($sformatf("probes one bit from a member: %0.5f at a bit that some bank ignores, %0.5f at the other bits",
                     near_rate, far_rate));
      check(above == 0, $sformatf("%0d of %0d random read sets above %0.5f, worst %0.5f", above, RandomSets, limit,
                                  worst));
    end

    // Shapes of the port-level tests
    for (int s = 0; s <= int'(SHAPE_SET_OFFSET); s++) begin
      shape_e shape;
      line_addr_t block[$];
      line_addr_t order[$];
      real rate;
      string counts;
      shape = shape_e'(s);
      shape_lines(shape, 0, block, order);
      rate = exact_rate(block, counts);
      if (shape_bits(shape) != '0)
        for (int k = 0; k < SigBanks; k++) begin
          line_addr_t rows[$];
          int unsigned used;
          used = distinct_indexes(k, block);
          for (int j = 0; j < SigIdxW; j++) rows.push_back(tn_sig_pkg::SigH3[k][j] & shape_bits(shape));
          check(used == (1 << gf2_rank(rows)), $sformatf("%s: bank %0d takes %0d indexes, its rank gives %0d",
                                                         shape_name(shape), k, used, 1 << gf2_rank(rows)));
        end
      `T.figure({"sig_aligned_exact_", shape_name(shape)}, rate, limit);
      note($sformatf("%s: distinct indexes per bank%s, rate %0.5f, limit %0.5f", shape_name(shape), counts, rate,
                     limit));
      check(rate <= limit, $sformatf("%s: exact false-positive rate %0.5f above %0.5f", shape_name(shape), rate,
                                     limit));
    end

    // Power-of-two strides
    begin
      real overall;
      int unsigned overall_log, overall_offset;
      overall = 0.0;
      overall_log = 0;
      overall_offset = 0;
      for (int unsigned stride_log = 0; stride_log <= StrideMax; stride_log++) begin
        real worst;
        int unsigned offset, above;
        stride_sweep(stride_log, limit, worst, offset, above);
        note($sformatf("stride 2^%0d: worst rate %0.5f at offset %0d, %0d of %0d offsets above %0.5f", stride_log,
                       worst, offset, above, BlockLines, limit));
        check(above == 0, $sformatf("stride 2^%0d: %0d offsets above %0.5f, worst %0.5f at offset %0d", stride_log,
                                    above, limit, worst, offset));
        case (stride_log)
          0: `T.figure("sig_stride_exact_lines", worst, limit);
          PageLineW: `T.figure("sig_stride_exact_pages", worst, limit);
          SetW: `T.figure("sig_stride_exact_set", worst, limit);
          default: ;
        endcase
        if (worst > overall) begin
          overall = worst;
          overall_log = stride_log;
          overall_offset = offset;
        end
      end
      `T.figure("sig_stride_exact_worst", overall, limit);
      note($sformatf("worst over strides 2^0 to 2^%0d: %0.5f at stride 2^%0d, offset %0d", StrideMax, overall,
                     overall_log, overall_offset));
    end
  endtask

  // ===========================================================================
  // MEASURED RATE OF THE ALIGNED SHAPES
  // ===========================================================================
  // Loads a round's lines in a transaction, at most one miss at a time in each set, so that every
  // set installs in load order and the pseudo-LRU evicts the block first.
  task automatic build_read_set(line_addr_t order[$]);
    int last[int unsigned];
    line_addr_t last_line[int unsigned];
    foreach (order[i]) begin
      int unsigned set;
      longint unsigned start;
      set = order[i][SetW-1:0];
      start = cycle;
      if (last.exists(set))
        while (!(`CORE.result_ready(last[set]) && `L2.fill_installed.exists(last_line[set])) &&
               cycle - start < 3000)
          @(posedge clk_i);
      if (cycle - start >= 3000) fail($sformatf("no fill acknowledgement of line %h", last_line[set]));
      while (`CORE.free_count() < 8) @(posedge clk_i);
      last[set] = `CORE.load(i % 2, addr_of(order[i]), SIZE_8, 1);
      last_line[set] = order[i];
    end
    `T.wait_quiet();
  endtask

  // Every line of the round that is not in the block must still be in the cache
  task automatic check_kept(line_addr_t order[$]);
    int unsigned misses;
    misses = `CORE.misses;
    for (int i = BlockLines; i < order.size(); i++) begin
      while (`CORE.free_count() < 8) @(posedge clk_i);
      void'(`CORE.load(i % 2, addr_of(order[i]), SIZE_8, 1));
    end
    `T.wait_quiet();
    check(`CORE.misses == misses, $sformatf("%0d of the %0d lines loaded after the block missed, so the block was not the lines evicted",
                                            `CORE.misses - misses, order.size() - BlockLines));
  endtask

  function automatic line_addr_t random_probe();
    return line_addr_t'(rand64()) & probe_mask();
  endfunction

  // Read sets of one aligned block evicted into the signature; peers write lines never read.
  // A round ends at its abort, and only the probes up to the first one whose four indexes are all
  // in the block's index sets count, because those behind it met an aborted transaction.
  task automatic test_sig_aligned(shape_e shape);
    int unsigned budget;
    int unsigned trials, aborts, predicted;
    int unsigned rounds;
    bit touched[line_addr_t];
    real rate, limit, low, high;
    string name;
    name = shape_name(shape);
    if (!$value$plusargs("SIG_PROBES=%d", budget)) budget = 48000;
    limit = 1.5 * bloom_rate(BlockLines);
    trials = 0;
    aborts = 0;
    predicted = 0;
    rounds = 0;
    `TX.reg_pf_off();
    `L2.snoop_unlisted = 1;
    `L2.send_stall_pct = 0;
    `CORE.retire_min = 1;
    `CORE.retire_max = 1;

    while (trials < budget) begin
      line_addr_t block[$];
      line_addr_t order[$];
      line_addr_t probes[$];
      bit [SigBankBits-1:0] banks[SigBanks];
      int first_hit;
      int unsigned mark;
      logic [31:0] inserts_before, inserts_after;
      shape_lines(shape, rounds, block, order);
      foreach (order[i]) touched[order[i]] = 1;
      foreach (banks[k]) banks[k] = '0;
      foreach (block[i]) for (int k = 0; k < SigBanks; k++) banks[k][sig_index(k, block[i])] = 1'b1;

      // Read set, at a short latency to keep the round short
      `L2.latency_min = 6;
      `L2.latency_max = 10;
      `T.counter(EV_SIG_INSERT, inserts_before);
      mark = `CORE.txn_log.size();
      `TX.tbegin();
      build_read_set(order);
      if (rounds == 0 || shape != SHAPE_SCAN) check_kept(order);
      `T.counter(EV_SIG_INSERT, inserts_after);
      check(inserts_after - inserts_before == BlockLines,
            $sformatf("%s round %0d: %0d signature inserts, expected %0d", name, rounds,
                      inserts_after - inserts_before, BlockLines));
      check(!`TX.aborted_since(mark), $sformatf("%s round %0d: the transaction aborted while its read set was built",
                                                name, rounds));
      `L2.latency_min = 15;
      `L2.latency_max = 60;

      // Probes
      first_hit = -1;
      while (!`TX.aborted_since(mark) && probes.size() < 20000) begin
        line_addr_t probe;
        bit hit;
        probe = random_probe();
        if (touched.exists(probe)) continue;
        hit = 1;
        for (int k = 0; k < SigBanks; k++) hit &= banks[k][sig_index(k, probe)];
        if (hit && first_hit < 0) first_hit = probes.size();
        probes.push_back(probe);
        void'(`L2.submit(OP_PEER_WRITE, 1 + probes.size() % 3, probe, '1, rand_line()));
        while (`L2.busy_ops() > 6) @(posedge clk_i);
      end
      `T.wait_quiet();

      if (first_hit >= 0) predicted++;
      if (`TX.aborted_since(mark)) begin
        cause_e cause;
        cause = CAUSE_NONE;
        for (int i = mark; i < `CORE.txn_log.size(); i++)
          if (`CORE.txn_log[i].kind == TRSP_ABORT) begin
            cause = `CORE.txn_log[i].cause;
            break;
          end
        check(cause == CAUSE_SIGNATURE, $sformatf("%s round %0d: abort cause %s", name, rounds, cause.name()));
        check(first_hit >= 0, $sformatf("%s round %0d: abort with no probe in all four index sets of the block",
                                        name, rounds));
        aborts++;
        trials += first_hit >= 0 ? first_hit + 1 : probes.size();
      end else begin
        txn_rsp_t rsp;
        if (first_hit >= 0)
          fail($sformatf("%s round %0d: probe %h is in all four index sets and did not abort", name, rounds,
                         probes[first_hit]));
        trials += probes.size();
        `TX.cmd(TCMD_ABORT, rsp);
      end
      rounds++;
      `T.cycles(20);
    end

    // 95% Wilson interval of the rate
    rate = real'(aborts) / real'(trials);
    begin
      real z, center, half, scale;
      z = 1.96;
      scale = 1.0 + z * z / trials;
      center = (rate + z * z / (2.0 * trials)) / scale;
      half = z * $sqrt(rate * (1.0 - rate) / trials + z * z / (4.0 * trials * trials)) / scale;
      low = center - half;
      high = center + half;
    end
    `T.figure({"sig_aligned_", name, "_false_positive_rate"}, rate, limit);
    note($sformatf("%s: %0d rounds, %0d probes counted, %0d aborts, %0d rounds with a probe in all four index sets",
                   name, rounds, trials, aborts, predicted));
    note($sformatf("%s: rate %0.5f, 95%% interval %0.5f to %0.5f, limit %0.5f", name, rate, low, high, limit));
    check(rate <= limit, $sformatf("%s: false-positive rate %0.5f above %0.5f", name, rate, limit));
  endtask

endmodule
