// Line state flops of all 1,024 lines, with the commit and abort view.
module tn_tag_state
  import tn_pkg::*;
  import tn_tag_pkg::*;
#(
    parameter int unsigned NumSetRd  = 1,
    parameter int unsigned NumLineRd = 1
) (
    input logic clk_i,
    input logic rst_ni,

    // TRANSACTION PULSES, ONE BIT PER THREAD
    input thread_mask_t commit_i,
    input thread_mask_t abort_i,
    input thread_mask_t active_i,

    // READS
    input  set_t        [  NumSetRd-1:0]              rd_set_i,      // M0
    output line_state_t [  NumSetRd-1:0][NumWays-1:0] rd_state_o,    // M1
    input  set_t                                      s_rd_set_i,    // S0
    output line_state_t [   NumWays-1:0]              s_rd_raw_o,    // S1, without the pulse view
    /* verilator lint_off UNUSEDSIGNAL */  // valid and set are read by the assertions only
    input  line_ref_t                                 s2_ref_i,      // S2, in the S1 set before
    /* verilator lint_on UNUSEDSIGNAL */
    output line_state_t                               s2_state_o,    // S2, with the pulse view
    /* verilator lint_off UNUSEDSIGNAL */  // only the way of M1 is read outside the assertions
    input  line_ref_t   [ NumLineRd-1:0]              ln_ref_next_i, // M1, the line of M2
    input  line_ref_t   [ NumLineRd-1:0]              ln_ref_i,      // M2
    /* verilator lint_on UNUSEDSIGNAL */
    output line_state_t [ NumLineRd-1:0]              ln_state_next_o,  // M1, without M2's pulses
    output line_state_t [ NumLineRd-1:0]              ln_state_o,    // M2, with the pulse view
    input  logic        [NumLdPorts-1:0]              lp_rd_en_i,    // C0
    input  set_t        [NumLdPorts-1:0]              lp_rd_set_i,   // C0
    output line_state_t [NumLdPorts-1:0][NumWays-1:0] lp_rd_state_o, // C1

    // S PIPE WRITES
    input line_ref_t snp_wr_i,
    input mesi_e     snp_mesi_i,
    input line_ref_t drain_wr_i,
    input logic      drain_w_i,
    input thread_t   drain_owner_i,
    input logic      drain_poison_i,
    input line_ref_t s_poison_i,

    // M PIPE WRITES
    input line_ref_t   inval_wr_i,
    input line_ref_t   inst_wr_i,
    input line_state_t inst_state_i,
    input line_ref_t   upg_wr_i,

    // LOAD SIDE WRITES
    input line_thr_t [ NumRetire-1:0] ret_rset_i,
    input line_ref_t [NumLdPorts-1:0] pclr_i,
    input line_ref_t [NumLdPorts-1:0] poison_i,

    output ev_cnt_t pf_useful_o
);

  `include "tn_assert.svh"

  localparam line_state_t StateInvalid = '{mesi: MESI_I, default: '0};

  function automatic logic ref_hit(line_ref_t ref_in, set_t set, way_t way);
    return ref_in.valid && (ref_in.set == set) && (ref_in.way == way);
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */  // the retire's thread is applied by the caller
  function automatic logic thr_hit(line_thr_t ret, set_t set, way_t way);
    return ref_hit('{valid: ret.valid, set: ret.set, way: ret.way}, set, way);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Sets R of each retire's thread on a valid line. The retires must already be limited to
  // threads with a live transaction.
  function automatic line_state_t with_retire(line_state_t line, line_thr_t [NumRetire-1:0] ret,
                                              set_t set, way_t way);
    line_state_t next;
    next = line;
    for (int unsigned k = 0; k < NumRetire; k++) begin
      if (thr_hit(ret[k], set, way) && line.mesi != MESI_I) begin
        next.r[ret[k].thread] = 1'b1;
      end
    end
    return next;
  endfunction

  // LIVE RETIRES
  line_thr_t [NumRetire-1:0] ret_live;

  always_comb begin
    for (int unsigned k = 0; k < NumRetire; k++) begin
      ret_live[k]       = ret_rset_i[k];
      ret_live[k].valid = ret_rset_i[k].valid && active_i[ret_rset_i[k].thread];
    end
  end

  // WRITES OF THIS CYCLE
  typedef struct packed {
    line_ref_t                  snp;
    mesi_e                      snp_mesi;
    line_ref_t                  inval;
    line_ref_t                  inst;
    line_state_t                inst_state;
    line_ref_t                  upg;
    line_ref_t                  drain;
    logic                       drain_w;
    thread_t                    drain_owner;
    logic                       drain_poison;
    line_ref_t                  s_poison;
    line_thr_t [ NumRetire-1:0] ret;
    line_ref_t [NumLdPorts-1:0] pclr;
    line_ref_t [NumLdPorts-1:0] poison;
  } writes_t;

  writes_t writes;

  assign writes = '{
          snp: snp_wr_i,
          snp_mesi: snp_mesi_i,
          inval: inval_wr_i,
          inst: inst_wr_i,
          inst_state: inst_state_i,
          upg: upg_wr_i,
          drain: drain_wr_i,
          drain_w: drain_w_i,
          drain_owner: drain_owner_i,
          drain_poison: drain_poison_i,
          s_poison: s_poison_i,
          ret: ret_live,
          pclr: pclr_i,
          poison: poison_i
      };

  // Takes the line after the pulse view and applies every write of this cycle, in priority order
  function automatic line_state_t line_next(line_state_t view, writes_t wr, set_t set, way_t way);
    line_state_t next;
    next = view;

    if (ref_hit(wr.snp, set, way)) begin
      if (wr.snp_mesi == MESI_I) begin
        next = StateInvalid;
      end else begin
        next.mesi = wr.snp_mesi;
      end
    end

    if (ref_hit(wr.inval, set, way)) begin
      next = StateInvalid;
    end
    if (ref_hit(wr.inst, set, way)) begin
      next = wr.inst_state;
    end
    if (ref_hit(wr.upg, set, way)) begin
      next.mesi = MESI_M;
    end

    if (ref_hit(wr.drain, set, way)) begin
      next.mesi   = MESI_M;
      next.poison = next.poison | wr.drain_poison;
      if (wr.drain_w) begin
        next.w     = 1'b1;
        next.owner = wr.drain_owner;
      end
    end
    if (ref_hit(wr.s_poison, set, way) && next.mesi != MESI_I) begin
      next.poison = 1'b1;
    end

    next = with_retire(next, wr.ret, set, way);

    for (int unsigned k = 0; k < NumLdPorts; k++) begin
      if (ref_hit(wr.pclr[k], set, way)) begin
        next.p = 1'b0;
      end
      if (ref_hit(wr.poison[k], set, way) && next.mesi != MESI_I) begin
        next.poison = 1'b1;
      end
    end
    return next;
  endfunction

  // HELD RETIRES
  // The flops of the 1,024 lines take each retire one cycle late, from ret_held_q, so that the
  // retire port, which arrives late, loads only the rows read in its cycle. state_view is what
  // the flops would hold had the retire been written at once, and every read of the lines goes
  // through it. A retire leaves the valid state alone, so a line that was valid after the writes
  // of the retire's cycle is still valid in state_q when the held retire is applied.
  line_thr_t   [NumRetire-1:0] ret_held_q;
  writes_t                     array_writes;
  line_state_t [  NumWays-1:0] state_q   [NumSets];
  line_state_t [  NumWays-1:0] state_view[NumSets];
  line_state_t [  NumWays-1:0] state_d   [NumSets];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ret_held_q <= '0;
    end else begin
      ret_held_q <= ret_live;
    end
  end

  always_comb begin
    array_writes     = writes;
    array_writes.ret = '0;
  end

  // NEXT STATE
  always_comb begin
    for (int unsigned s = 0; s < NumSets; s++) begin
      for (int unsigned w = 0; w < NumWays; w++) begin
        state_view[s][w] = with_retire(state_q[s][w], ret_held_q, set_t'(s), way_t'(w));
        state_d[s][w] = line_next(eff_view(state_view[s][w], commit_i, abort_i), array_writes,
                                  set_t'(s), way_t'(w));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < NumSets; s++) begin
        state_q[s] <= '{default: StateInvalid};
      end
    end else begin
      for (int unsigned s = 0; s < NumSets; s++) begin
        state_q[s] <= state_d[s];
      end
    end
  end

  // M PIPE READS
  // The set is given in M0, and the row is registered from state_d with the retires of M0, so
  // that M1's tag compare, victim choice and probe answer start at a register. The M0 set comes
  // out of the M0 pick, after the writes and pulses that state_d applies.
  line_state_t [NumSetRd-1:0][NumWays-1:0] m_row_q;
  set_t        [NumSetRd-1:0]              m_rd_set_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned k = 0; k < NumSetRd; k++) begin
        m_row_q[k] <= '{default: StateInvalid};
      end
      m_rd_set_q <= '0;
    end else begin
      for (int unsigned k = 0; k < NumSetRd; k++) begin
        for (int unsigned w = 0; w < NumWays; w++) begin
          m_row_q[k][w] <= with_retire(state_d[rd_set_i[k]][w], ret_live, rd_set_i[k], way_t'(w));
        end
      end
      m_rd_set_q <= rd_set_i;
    end
  end

  // M2 LINE READS
  // Line read k takes the row of set read k with the writes and pulses of M1 applied, and
  // registers the way that M1 chose for M2. The register then holds what state_view holds in M2 for
  // that line, so that M2 reads it without a read of one line of 1,024 behind its set and way.
  // The way comes late from the victim choice, so the row is formed first.
  line_state_t [NumSetRd-1:0][NumWays-1:0] m_row_next;
  line_state_t [NumLineRd-1:0]             ln_q;
  /* verilator lint_off UNUSEDSIGNAL */  // read by the assertions only
  set_t        [NumLineRd-1:0]             ln_set_q;
  way_t        [NumLineRd-1:0]             ln_way_q;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int unsigned k = 0; k < NumSetRd; k++) begin
      for (int unsigned w = 0; w < NumWays; w++) begin
        m_row_next[k][w] = line_next(eff_view(m_row_q[k][w], commit_i, abort_i), writes,
                                     m_rd_set_q[k], way_t'(w));
      end
    end
  end

  always_comb begin
    for (int unsigned k = 0; k < NumLineRd; k++) begin
      ln_state_next_o[k] = m_row_next[k][ln_ref_next_i[k].way];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ln_q     <= '{default: StateInvalid};
      ln_set_q <= '0;
      ln_way_q <= '0;
    end else begin
      ln_q <= ln_state_next_o;
      for (int unsigned k = 0; k < NumLineRd; k++) begin
        ln_set_q[k] <= m_rd_set_q[k];
        ln_way_q[k] <= ln_ref_next_i[k].way;
      end
    end
  end

  // READ PORTS
  always_comb begin
    for (int unsigned k = 0; k < NumSetRd; k++) begin
      for (int unsigned w = 0; w < NumWays; w++) begin
        rd_state_o[k][w] = eff_view(m_row_q[k][w], commit_i, abort_i);
      end
    end
  end

  always_comb begin
    for (int unsigned k = 0; k < NumLineRd; k++) begin
      ln_state_o[k] = eff_view(ln_q[k], commit_i, abort_i);
    end
  end

  // LOAD PIPE READS
  // Each load port's row is registered at C0 with the writes of C0 applied, so that its C1 view
  // starts at a register rather than behind the set decode. The row is selected from state_view
  // first and the writes are applied to the selected row only. Taking it from state_d instead
  // would put the M2 eviction and the retires, which arrive late, in front of the set mux.
  line_state_t [NumLdPorts-1:0][NumWays-1:0] lp_row_d;
  line_state_t [NumLdPorts-1:0][NumWays-1:0] lp_row_q;
  /* verilator lint_off UNUSEDSIGNAL */  // read by the assertions only
  logic        [NumLdPorts-1:0]              lp_rd_en_q;
  set_t        [NumLdPorts-1:0]              lp_rd_set_q;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int unsigned k = 0; k < NumLdPorts; k++) begin
      for (int unsigned w = 0; w < NumWays; w++) begin
        lp_row_d[k][w] = line_next(eff_view(state_view[lp_rd_set_i[k]][w], commit_i, abort_i),
                                   writes, lp_rd_set_i[k], way_t'(w));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned k = 0; k < NumLdPorts; k++) begin
        lp_row_q[k] <= '{default: StateInvalid};
      end
      lp_rd_en_q  <= '0;
      lp_rd_set_q <= '0;
    end else begin
      lp_row_q    <= lp_row_d;
      lp_rd_en_q  <= lp_rd_en_i;
      lp_rd_set_q <= lp_rd_set_i;
    end
  end

  always_comb begin
    for (int unsigned k = 0; k < NumLdPorts; k++) begin
      for (int unsigned w = 0; w < NumWays; w++) begin
        lp_rd_state_o[k][w] = eff_view(lp_row_q[k][w], commit_i, abort_i);
      end
    end
  end

  // S PIPE READS
  // The S pipe's row is registered at S0, so that the S1 tag compare and the snoop check start
  // at a register. The row is what state_view holds in S1, before the pulses of that cycle, because
  // the S1 check applies them to the hit way alone. Unlike the load ports, the row is taken from
  // state_d: the S0 set comes out of the S0 pick, late in the cycle, well after the writes and
  // pulses that state_d applies, so applying them after the set mux would only lengthen the path.
  // The retires of S0 are applied after the mux, as for the M pipe.
  line_state_t [NumWays-1:0] s_row_q;
  set_t                      s_rd_set_q;

  // The row moves on to S2 with the writes and pulses of S1 applied, which is what state_view holds
  // in S2 for the set of S1. The S2 line read then selects a way of a register instead of one of
  // the 1,024 lines behind the S2 set and way.
  line_state_t [NumWays-1:0] s2_row_d;
  line_state_t [NumWays-1:0] s2_row_q;
  /* verilator lint_off UNUSEDSIGNAL */  // read by the assertions only
  set_t                      s2_rd_set_q;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int unsigned w = 0; w < NumWays; w++) begin
      s2_row_d[w] = line_next(eff_view(s_row_q[w], commit_i, abort_i), writes, s_rd_set_q,
                              way_t'(w));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s_row_q     <= '{default: StateInvalid};
      s_rd_set_q  <= '0;
      s2_row_q    <= '{default: StateInvalid};
      s2_rd_set_q <= '0;
    end else begin
      for (int unsigned w = 0; w < NumWays; w++) begin
        s_row_q[w] <= with_retire(state_d[s_rd_set_i][w], ret_live, s_rd_set_i, way_t'(w));
      end
      s_rd_set_q  <= s_rd_set_i;
      s2_row_q    <= s2_row_d;
      s2_rd_set_q <= s_rd_set_q;
    end
  end

  assign s_rd_raw_o = s_row_q;
  assign s2_state_o = eff_view(s2_row_q[s2_ref_i.way], commit_i, abort_i);

  // USEFUL PREFETCHES
  // Both ports hitting one prefetched line in a cycle make one useful prefetch
  logic [NumLdPorts-1:0] pclr_repeat;

  always_comb begin
    pf_useful_o = '0;
    pclr_repeat = '0;
    for (int unsigned k = 0; k < NumLdPorts; k++) begin
      for (int unsigned j = 0; j < k; j++) begin
        if (ref_hit(pclr_i[j], pclr_i[k].set, pclr_i[k].way)) begin
          pclr_repeat[k] = 1'b1;
        end
      end
      if (pclr_i[k].valid && state_q[pclr_i[k].set][pclr_i[k].way].p) begin
        pf_useful_o = pf_useful_o + EvCntW'(!pclr_repeat[k]);
      end
    end
  end

  // ASSERTIONS
`ifndef TN_ASSERT_OFF
  line_state_t drain_view;

  assign drain_view = eff_view(state_view[drain_wr_i.set][drain_wr_i.way], commit_i, abort_i);
`endif

  `TN_ASSERT_NEVER(CommitWithAbort, |(commit_i & abort_i))
  `TN_ASSERT_NEVER(SnoopInstallSameLine,
                   snp_wr_i.valid && inst_wr_i.valid && snp_wr_i.set == inst_wr_i.set)
  `TN_ASSERT_NEVER(DrainInstallSameSet,
                   drain_wr_i.valid && inst_wr_i.valid && drain_wr_i.set == inst_wr_i.set)
  `TN_ASSERT_NEVER(DrainIntoInvalid, drain_wr_i.valid && drain_view.mesi == MESI_I)
  `TN_ASSERT_NEVER(InstallOverValid,
                   inst_wr_i.valid && state_view[inst_wr_i.set][inst_wr_i.way].mesi != MESI_I)
  `TN_ASSERT_NEVER(UpgradeNotShared, upg_wr_i.valid && eff_view(
                   state_view[upg_wr_i.set][upg_wr_i.way], commit_i, abort_i).mesi != MESI_S)
  `TN_ASSERT_NEVER(SiblingDrainIntoWriteSet,
                   drain_wr_i.valid && drain_view.w && drain_view.owner != drain_owner_i)
  `TN_ASSERT_KNOWN(CommitKnown, commit_i)
  `TN_ASSERT_KNOWN(AbortKnown, abort_i)
  `TN_ASSERT(UsefulPerPort, pf_useful_o <= EvCntW'(NumLdPorts))

  // Pulses only clear bits, so a line can only come to hold a W owner beside the other thread's
  // R through a write of this cycle. The next state of a line is state_d with this cycle's
  // retires.
`ifndef TN_ASSERT_OFF
  function automatic line_state_t line_after(set_t set, way_t way);
    return with_retire(state_d[set][way], ret_live, set, way);
  endfunction
`endif

  `TN_ASSERT_NEVER(DrainWriteWithSiblingRead,
                   drain_wr_i.valid && sibling_read(line_after(drain_wr_i.set, drain_wr_i.way)))
  `TN_ASSERT_NEVER(InstallWithSiblingRead,
                   inst_wr_i.valid && sibling_read(line_after(inst_wr_i.set, inst_wr_i.way)))
  for (genvar k = 0; k < NumRetire; k++) begin : g_ret_assert
    `TN_ASSERT_NEVER(RetireWithSiblingRead,
                     ret_rset_i[k].valid
                     && sibling_read(line_after(ret_rset_i[k].set, ret_rset_i[k].way)))
  end
  for (genvar k = 0; k < NumLdPorts; k++) begin : g_lp_assert
    `TN_ASSERT_NEVER(LpRowStale, lp_rd_en_q[k] && lp_row_q[k] != state_view[lp_rd_set_q[k]])
  end
  `TN_ASSERT_NEVER(SRowStale, s_row_q != state_view[s_rd_set_q])
  for (genvar k = 0; k < NumSetRd; k++) begin : g_m_assert
    `TN_ASSERT_NEVER(MRowStale, m_row_q[k] != state_view[m_rd_set_q[k]])
  end
  `TN_ASSERT_NEVER(S2RowStale, s2_row_q != state_view[s2_rd_set_q])
  `TN_ASSERT_INIT(LineReadsFollowRows, NumLineRd <= NumSetRd)
  for (genvar k = 0; k < NumLineRd; k++) begin : g_ln_assert
    `TN_ASSERT_NEVER(MLineOutsideRow,
                     ln_ref_next_i[k].valid && ln_ref_next_i[k].set != m_rd_set_q[k])
    `TN_ASSERT_NEVER(MLineStale, ln_q[k] != state_view[ln_set_q[k]][ln_way_q[k]])
    `TN_ASSERT_NEVER(MLineLate, ln_ref_i[k].valid && ln_state_o[k] != eff_view(
                     state_view[ln_ref_i[k].set][ln_ref_i[k].way], commit_i, abort_i))
  end
  `TN_ASSERT_NEVER(S2ReadOutsideRow, s2_ref_i.valid && s2_ref_i.set != s2_rd_set_q)

endmodule
