// Replay bound of loads waiting in the load tracking table, order of waiting uncached loads,
// notices of squashed loads and the retire against a full compare of the M loss, bound into
// every tn_lsu_ltt.
`include "tn_assert.svh"

module tn_lsu_ltt_props
  import tn_pkg::*;
  import tn_lsu_pkg::*;
#(
    // Cycles from the fill, or from the write that finds the slot installed, to replay_o
    parameter int unsigned Bound = 4 * LqDepth + 2
) (
    input logic                                     clk_i,
    input logic                                     rst_ni,
    input logic                                     ready_en_i,
    input ltt_wr_t     [NumLdPorts-1:0]             wr_i,
    input ltt_replay_t [NumLdPorts-1:0]             replay_o,
    input logic        [NumLdPorts-1:0]             replay_stale_o,
    input logic        [ NumRetire-1:0]             ret_valid_i,
    input logic        [ NumRetire-1:0][LqIdW-1:0]  ret_lq_id_i,
    input logic                                     sq_valid_i,
    input logic        [   LqDepth-1:0]             sq_mask_i,
    input mshr_done_t                               mshr_done_i,
    input slot_ev_t                                 slot_ready_i,
    input slot_ev_t                                 slot_done_o,
    input slot_ev_t                                 slot_acked_i,
    input loss_t                                    m_loss_i,
    input loss_t                                    m_loss_next_i,
    input thread_mask_t                             txn_active_i,
    input line_thr_t   [ NumRetire-1:0]             ret_rset_o,
    input logic        [ NumRetire-1:0]             noticed_retire_o,
    input ltt_entry_t  [   LqDepth-1:0]             entry_q,
    input logic        [   LqDepth-1:0]             m_lost,
    input logic        [   LqDepth-1:0]             ntc_mask_o
);

  localparam int unsigned AgeW = $clog2(Bound + 2);

  typedef enum logic [2:0] {
    W_IDLE      = 3'd0,
    W_WAIT_MSHR = 3'd1,
    W_WAIT_SLOT = 3'd2,
    W_READY     = 3'd3,  // queued for replay
    W_WAIT_ACK  = 3'd4   // missed its slot's line, waits until the slot is freed
  } wait_e;

  // SLOTS SEEN FROM THE PORTS
  logic [FbDepth-1:0] installed_q;
  logic [FbDepth-1:0] acked_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      installed_q <= '0;
      acked_q     <= '0;
    end else begin
      if (slot_acked_i.valid) acked_q[slot_acked_i.slot] <= 1'b1;
      if (mshr_done_i.valid) begin
        installed_q[mshr_done_i.slot] <= 1'b0;
        acked_q[mshr_done_i.slot]     <= 1'b0;
      end
      if (slot_ready_i.valid) installed_q[slot_ready_i.slot] <= 1'b1;
    end
  end

  // LOADS SEEN FROM THE PORTS
  // The same steps as the table, in its order: fill progress, C3 results, retire, squash.
  // A load leaves the replay queue when replay_o names it.
  wait_e      [LqDepth-1:0]              state_q;
  wait_e      [LqDepth-1:0]              state_d;
  logic       [LqDepth-1:0][MshrIdW-1:0] wait_id_q;
  logic       [LqDepth-1:0][MshrIdW-1:0] wait_id_d;
  logic       [LqDepth-1:0]              port_q;
  logic       [LqDepth-1:0]              port_d;
  logic       [LqDepth-1:0]              replayed;
  logic       [LqDepth-1:0]              rewritten;
  logic       [LqDepth-1:0]              queued;    // enters the replay queue in this cycle

  always_comb begin
    state_d   = state_q;
    wait_id_d = wait_id_q;
    port_d    = port_q;

    for (int i = 0; i < LqDepth; i++) begin
      if (state_q[i] == W_WAIT_MSHR && mshr_done_i.valid && mshr_done_i.mshr == wait_id_q[i]) begin
        state_d[i]   = W_WAIT_SLOT;
        wait_id_d[i] = MshrIdW'(mshr_done_i.slot);
      end
      if (state_q[i] == W_WAIT_SLOT && slot_ready_i.valid
          && slot_ready_i.slot == wait_id_q[i][FbIdW-1:0]) begin
        state_d[i] = W_READY;
      end
      if (state_q[i] == W_WAIT_ACK && slot_acked_i.valid
          && slot_acked_i.slot == wait_id_q[i][FbIdW-1:0]) begin
        state_d[i] = W_READY;
      end
    end

    replayed  = '0;
    rewritten = '0;
    for (int p = 0; p < NumLdPorts; p++) begin
      if (replay_o[p].valid && state_d[replay_o[p].lq_id] == W_READY) begin
        state_d[replay_o[p].lq_id]  = W_IDLE;
        replayed[replay_o[p].lq_id] = 1'b1;
      end
    end

    for (int p = 0; p < NumLdPorts; p++) begin
      if (wr_i[p].valid) begin
        logic [LqIdW-1:0] id;
        logic [FbIdW-1:0] slot;
        id   = wr_i[p].lq_id;
        slot = wr_i[p].wait_id[FbIdW-1:0];
        if (wr_i[p].kind inside {LWR_WAIT_MSHR, LWR_WAIT_SLOT, LWR_RETRY}) rewritten[id] = 1'b1;
        unique case (wr_i[p].kind)
          LWR_EXEC, LWR_DONE: state_d[id] = W_IDLE;
          LWR_WAIT_MSHR: begin
            port_d[id] = p[0];
            if (mshr_done_i.valid && mshr_done_i.mshr == wr_i[p].wait_id) begin
              state_d[id]   = W_WAIT_SLOT;
              wait_id_d[id] = MshrIdW'(mshr_done_i.slot);
            end else begin
              state_d[id]   = W_WAIT_MSHR;
              wait_id_d[id] = wr_i[p].wait_id;
            end
          end
          LWR_WAIT_SLOT: begin
            port_d[id]    = p[0];
            wait_id_d[id] = wr_i[p].wait_id;
            if (slot_ready_i.valid && slot_ready_i.slot == slot) begin
              state_d[id] = W_READY;
            end else if (installed_q[slot] && !(mshr_done_i.valid && mshr_done_i.slot == slot)) begin
              state_d[id] = W_READY;
              if (wr_i[p].replay && !acked_q[slot]
                  && !(slot_acked_i.valid && slot_acked_i.slot == slot)) begin
                state_d[id] = W_WAIT_ACK;
              end
            end else begin
              state_d[id] = W_WAIT_SLOT;
            end
          end
          LWR_RETRY: begin
            port_d[id]  = p[0];
            state_d[id] = W_READY;
          end
          LWR_FREE: state_d[id] = W_IDLE;
          default: begin
            if (!wr_i[p].replay) state_d[id] = W_IDLE;
          end
        endcase
      end
    end

    for (int k = 0; k < NumRetire; k++) begin
      if (ret_valid_i[k]) state_d[ret_lq_id_i[k]] = W_IDLE;
    end
    if (sq_valid_i) begin
      for (int i = 0; i < LqDepth; i++) begin
        if (sq_mask_i[i]) state_d[i] = W_IDLE;
      end
    end

    for (int i = 0; i < LqDepth; i++) begin
      queued[i] = state_d[i] == W_READY && (state_q[i] != W_READY || replayed[i] || rewritten[i]);
    end
  end

  // AGE AND CONTENTION
  // A load counts the cycles since it was queued. The bound is owed only while no other load
  // of its port has been queued twice in that time, because woken loads are taken by lowest
  // LQ id and retries that hold a slot go first, so such a load can hold it back without limit.
  logic [LqDepth-1:0][AgeW-1:0]    age_q;
  logic [LqDepth-1:0][LqDepth-1:0] seen_q;     // loads of its port queued since
  logic [LqDepth-1:0]              contended_q;
  logic [LqDepth-1:0]              late;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= '{default: W_IDLE};
      wait_id_q   <= '0;
      port_q      <= '0;
      age_q       <= '0;
      seen_q      <= '0;
      contended_q <= '0;
    end else begin
      state_q   <= state_d;
      wait_id_q <= wait_id_d;
      port_q    <= port_d;
      for (int i = 0; i < LqDepth; i++) begin
        if (queued[i] || state_d[i] != W_READY) begin
          age_q[i]       <= '0;
          seen_q[i]      <= '0;
          contended_q[i] <= 1'b0;
        end else begin
          if (ready_en_i && age_q[i] != '1) age_q[i] <= age_q[i] + 1'b1;
          for (int j = 0; j < LqDepth; j++) begin
            if (j != i && queued[j] && port_d[j] == port_q[i]) begin
              seen_q[i][j] <= 1'b1;
              if (seen_q[i][j]) contended_q[i] <= 1'b1;
            end
          end
        end
      end
    end
  end

  always_comb begin
    for (int i = 0; i < LqDepth; i++) begin
      late[i] = state_q[i] == W_READY && !contended_q[i] && 32'(age_q[i]) > Bound;
    end
  end

  // FILL ORDER
  // The miss CAM answers FILLING, and the fill buffer readies a slot, only after the slot's MSHR
  // has reported its last beat, so installed_q of the table is never read before that report
  // has cleared it. The miter of row M23 (dv/mutants) takes this as its contract.
  logic [FbDepth-1:0] done_seen_q;
  logic [NumLdPorts-1:0] wait_early;
  logic                  ready_early;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_seen_q <= '0;
    end else if (mshr_done_i.valid) begin
      done_seen_q[mshr_done_i.slot] <= 1'b1;
    end
  end

  always_comb begin
    for (int p = 0; p < NumLdPorts; p++) begin
      wait_early[p] = wr_i[p].valid && wr_i[p].kind == LWR_WAIT_SLOT
                   && !done_seen_q[wr_i[p].wait_id[FbIdW-1:0]]
                   && !(mshr_done_i.valid && mshr_done_i.slot == wr_i[p].wait_id[FbIdW-1:0]);
    end
    ready_early = slot_ready_i.valid && !done_seen_q[slot_ready_i.slot]
               && !(mshr_done_i.valid && mshr_done_i.slot == slot_ready_i.slot);
  end

  // NOTICES OF SQUASHED LOADS
  // No notice names a load in the cycle after its squash
  logic [LqDepth-1:0] squashed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      squashed_q <= '0;
    end else begin
      squashed_q <= sq_valid_i ? sq_mask_i : '0;
    end
  end

  // UNCACHED ORDER
  // An uncached load is taken when a core load's write parks it, and it stays unsent until a
  // write of another kind, its retire or its squash. A load parked again by its own replay keeps
  // its place, and of two loads parked in one cycle port 0's was taken first. A table replay
  // that sends an uncached load may name only a load with no unsent load taken before it. A
  // replay picked in the cycle in which a core load rewrites its entry carries the load that
  // was replaced, which the checker no longer knows, so it is not judged.
  logic [LqDepth-1:0]              unc_unsent_q;
  logic [LqDepth-1:0]              unc_unsent_d;
  logic [LqDepth-1:0][LqDepth-1:0] unc_before_q;  // [i][j]: j was taken before i
  logic [LqDepth-1:0][LqDepth-1:0] unc_before_d;
  logic [LqDepth-1:0]              core_wrote_q;  // by a core load in the cycle before
  logic [NumLdPorts-1:0]           unc_park;
  logic [NumLdPorts-1:0]           unc_early;     // a replay sends a load taken after another

  always_comb begin
    for (int p = 0; p < NumLdPorts; p++) begin
      unc_park[p] = wr_i[p].valid && !wr_i[p].replay && wr_i[p].kind == LWR_WAIT_UNC;
    end
    unc_unsent_d = unc_unsent_q;
    unc_before_d = unc_before_q;
    for (int p = 0; p < NumLdPorts; p++) begin
      if (wr_i[p].valid && wr_i[p].kind != LWR_WAIT_UNC) unc_unsent_d[wr_i[p].lq_id] = 1'b0;
    end
    for (int p = 0; p < NumLdPorts; p++) begin
      if (unc_park[p]) begin
        unc_unsent_d[wr_i[p].lq_id] = 1'b1;
        unc_before_d[wr_i[p].lq_id] = unc_unsent_q;
        for (int i = 0; i < LqDepth; i++) unc_before_d[i][wr_i[p].lq_id] = 1'b0;
      end
    end
    if (unc_park[0] && unc_park[1]) unc_before_d[wr_i[1].lq_id][wr_i[0].lq_id] = 1'b1;
    for (int k = 0; k < NumRetire; k++) begin
      if (ret_valid_i[k]) unc_unsent_d[ret_lq_id_i[k]] = 1'b0;
    end
    if (sq_valid_i) unc_unsent_d = unc_unsent_d & ~sq_mask_i;
    for (int p = 0; p < NumLdPorts; p++) begin
      unc_early[p] = replay_o[p].valid && replay_o[p].unsent && !core_wrote_q[replay_o[p].lq_id]
                     && (unc_before_q[replay_o[p].lq_id] & unc_unsent_q) != '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unc_unsent_q <= '0;
      unc_before_q <= '0;
      core_wrote_q <= '0;
    end else begin
      unc_unsent_q <= unc_unsent_d;
      unc_before_q <= unc_before_d;
      core_wrote_q <= '0;
      for (int p = 0; p < NumLdPorts; p++) begin
        if (wr_i[p].valid && !wr_i[p].replay) core_wrote_q[wr_i[p].lq_id] <= 1'b1;
      end
    end
  end

  // SIMULATION
  `TN_ASSERT_NEVER(ReplayLate, late != '0)
  `TN_ASSERT_NEVER(SquashEndsNotice, (ntc_mask_o & squashed_q) != '0)
  `TN_ASSERT_NEVER(UncachedOutOfOrder, unc_early != '0)
`ifndef FORMAL
  `TN_ASSERT_NEVER(WaitSlotBeforeDone, wait_early != '0)
  `TN_ASSERT_NEVER(ReadyBeforeDone, ready_early)
`endif

  // PROOF
`ifdef FORMAL
  logic init_q = 1'b1;

  always @(posedge clk_i) init_q <= 1'b0;

  always @(*) begin
    if (init_q) assume (!rst_ni);
  end

  // The load pipes write an entry once a cycle, and the result of a table replay comes back
  // once, on the port that replay_o used, at least two cycles later. Only a table replay can
  // ask to run again or be sent back to the core, and the core reuses an LQ id only after its
  // load has left the table. The fill buffer readies a slot once per fill, and ready_en_i rises
  // after reset and stays high. Uncached loads wait only in the order task
  // (TN_LTT_UNC_ORDER). There a table replay can park its load again only if it left the
  // table as an unsent uncached load, and the pipe drops the result of a stale replay.
  logic [FbDepth-1:0] armed_q;
  logic [LqDepth-1:0] in_pipe_q;
  logic [LqDepth-1:0] in_pipe_port_q;
  logic [LqDepth-1:0] in_pipe_new_q;
  logic [LqDepth-1:0] in_pipe_unsent_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q          <= '0;
      in_pipe_q        <= '0;
      in_pipe_port_q   <= '0;
      in_pipe_new_q    <= '0;
      in_pipe_unsent_q <= '0;
    end else begin
      if (slot_done_o.valid) armed_q[slot_done_o.slot] <= 1'b0;
      if (slot_ready_i.valid) armed_q[slot_ready_i.slot] <= 1'b1;
      in_pipe_new_q <= '0;
      for (int p = 0; p < NumLdPorts; p++) begin
        if (wr_i[p].valid && wr_i[p].replay) in_pipe_q[wr_i[p].lq_id] <= 1'b0;
      end
      for (int p = 0; p < NumLdPorts; p++) begin
        if (replay_o[p].valid) begin
          in_pipe_q[replay_o[p].lq_id]        <= 1'b1;
          in_pipe_port_q[replay_o[p].lq_id]   <= p[0];
          in_pipe_new_q[replay_o[p].lq_id]    <= 1'b1;
          in_pipe_unsent_q[replay_o[p].lq_id] <= replay_o[p].unsent;
        end
      end
    end
  end

  always @(*) begin
    if (rst_ni && !init_q) begin
      assume (!(wr_i[0].valid && wr_i[1].valid && wr_i[0].lq_id == wr_i[1].lq_id));
      assume (!(slot_ready_i.valid && armed_q[slot_ready_i.slot]));
      assume (ready_en_i);
      assume (wait_early == '0);
      assume (!ready_early);
    end
  end

  for (genvar p = 0; p < NumLdPorts; p++) begin : g_pipe_contract
    always @(*) begin
      if (rst_ni && !init_q && wr_i[p].valid) begin
        if (wr_i[p].replay) begin
          assume (in_pipe_q[wr_i[p].lq_id] && in_pipe_port_q[wr_i[p].lq_id] == p[0]);
          assume (!in_pipe_new_q[wr_i[p].lq_id]);
          assume (!(replay_o[0].valid && replay_o[0].lq_id == wr_i[p].lq_id));
          assume (!(replay_o[1].valid && replay_o[1].lq_id == wr_i[p].lq_id));
        end else begin
          assume (!(wr_i[p].kind inside {LWR_RETRY, LWR_FREE}));
          assume (!in_pipe_q[wr_i[p].lq_id] && state_q[wr_i[p].lq_id] == W_IDLE);
          assume (!(replay_o[0].valid && replay_o[0].lq_id == wr_i[p].lq_id));
          assume (!(replay_o[1].valid && replay_o[1].lq_id == wr_i[p].lq_id));
        end
`ifdef TN_LTT_UNC_ORDER
        if (wr_i[p].replay && wr_i[p].kind == LWR_WAIT_UNC) begin
          assume (in_pipe_unsent_q[wr_i[p].lq_id]);
        end
        if (wr_i[p].replay) assume (!replay_stale_o[p]);
`else
        assume (wr_i[p].kind inside {LWR_EXEC, LWR_DONE, LWR_WAIT_MSHR, LWR_WAIT_SLOT, LWR_RETRY,
                                     LWR_KEEP, LWR_FREE});
`endif
      end
    end
  end

  // M LOSS ANNOUNCED
  // tn_tag names the line of each M loss on m_loss_next_i in the cycle before, so a valid
  // m_loss_i is assumed to carry exactly what was announced then (LossAnnounced in tn_tag)
  loss_t m_loss_next_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m_loss_next_q <= '0;
    end else begin
      m_loss_next_q <= m_loss_next_i;
    end
  end

  always @(*) begin
    if (rst_ni && !init_q && m_loss_i.valid) begin
      assume (m_loss_next_q == m_loss_i);
    end
  end

  // FULL COMPARE
  // The table takes the line of an M loss from the cycle before and only its valid from
  // m_loss_i, and must give the losses and retire outcomes of a compare with every entry
  logic [  LqDepth-1:0] full_lost;
  logic [NumRetire-1:0] full_rset;
  logic [NumRetire-1:0] full_noticed;
  logic [NumRetire-1:0] rset_valid;

  always_comb begin
    for (int i = 0; i < LqDepth; i++) begin
      full_lost[i] = entry_q[i].state == LTT_EXEC && entry_q[i].line_valid && m_loss_i.valid
                     && m_loss_i.threads[entry_q[i].thread]
                     && m_loss_i.set == entry_q[i].addr[OffW+SetW-1:OffW]
                     && m_loss_i.way == entry_q[i].way;
    end
    for (int k = 0; k < NumRetire; k++) begin
      ltt_entry_t entry;
      logic       in_txn;
      entry           = entry_q[ret_lq_id_i[k]];
      in_txn          = entry.exec_txn && txn_active_i[entry.thread];
      full_rset[k]    = ret_valid_i[k] && in_txn && entry.state == LTT_EXEC && entry.line_valid
                        && !full_lost[ret_lq_id_i[k]];
      full_noticed[k] = ret_valid_i[k] && in_txn
                        && (entry.state == LTT_NOTICED || full_lost[ret_lq_id_i[k]]);
      rset_valid[k]   = ret_rset_o[k].valid;
    end
  end

  always @(*) begin
    if (rst_ni && !init_q) begin
      loss_compared_ahead : assert (m_lost == full_lost);
      retire_rset_full : assert (rset_valid == full_rset);
      retire_noticed_full : assert (noticed_retire_o == full_noticed);
    end
  end

  // A waiting uncached load is picked like a retry, so the replay bound is proved without them
`ifndef TN_LTT_UNC_ORDER
  always @(*) begin
    if (rst_ni && !init_q) begin
      replay_late : assert (late == '0);
    end
  end
`endif

  always @(*) begin
    if (rst_ni && !init_q) begin
      uncached_in_order : assert (unc_early == '0);
      uncached_one_at_once : assert (!(replay_o[0].valid && replay_o[0].unsent
                                       && replay_o[1].valid && replay_o[1].unsent));
    end
  end

  always @(*) begin
    if (rst_ni && !init_q) begin
      squash_ends_notice : assert ((ntc_mask_o & squashed_q) == '0);
    end
  end

  always @(*) begin
    if (rst_ni) begin
      woken_replayed : cover (replay_o[0].valid && replay_o[0].holds_slot);
      waited_long : cover (state_q[LqDepth-1] == W_READY && age_q[LqDepth-1] > AgeW'(LqDepth));
`ifdef TN_LTT_UNC_ORDER
      uncached_after_older : cover (replay_o[0].valid && replay_o[0].unsent
                                    && unc_before_q[replay_o[0].lq_id] != '0);
      uncached_parked_together : cover (unc_park[0] && unc_park[1]);
`endif
    end
  end
`endif

endmodule

bind tn_lsu_ltt tn_lsu_ltt_props u_props (.*);
