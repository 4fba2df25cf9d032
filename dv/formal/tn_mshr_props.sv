// MSHR allocation and request properties, bound into every tn_mshr.
`include "tn_assert.svh"

module tn_mshr_props
  import tn_pkg::*;
(
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic                           req_valid_o,
    input fab_req_t                       req_o,
    input logic                           req_ready_i,
    input mshr_done_t                     mshr_done_o,
    input logic                           unc_st_done_o,
    input logic                           srsp_valid_o,
    input fab_srsp_t                      srsp_o,
    input logic                           srsp_ready_i,
    input logic [NumMshr-1:0]             mshr_free,     // entry holds no miss
    input logic [2:0]                     cam_alloc,
    input logic [2:0][MshrIdW-1:0]        cam_alloc_id,
    input logic                           unc_alloc,
    input logic [MshrIdW-1:0]             unc_alloc_id,
    input inst_req_t                      inst_req_o,
    input logic                           inst_ready_i,
    input inst_done_t                     inst_done_i,
    input evict_t                         evict_i,
    input line_query_t                    evict_next_i,
    input logic                           evict_upgrade_o,
    input logic [NumMshr-1:0]             upg_live,      // entry is an Upgrade in flight
    input line_addr_t [NumMshr-1:0]       mshr_line,
    input req_op_e [2:0]                  cam_alloc_op,
    input line_addr_t [2:0]               cam_alloc_line,
    input slot_ev_t                       slot_ready_o,
    input slot_ev_t                       slot_done_i,
    input txn_state_t [NumThreads-1:0]    txn_i,
    input thread_mask_t                   rs_track_i
);

  // ALLOCATIONS
  logic [3:0]              alloc_valid;
  logic [3:0][MshrIdW-1:0] alloc_id;
  logic                    alloc_busy;
  logic                    alloc_twice;

  assign alloc_valid = {unc_alloc, cam_alloc};
  assign alloc_id    = {unc_alloc_id, cam_alloc_id};

  always_comb begin
    alloc_busy  = 1'b0;
    alloc_twice = 1'b0;
    for (int k = 0; k < 4; k++) begin
      if (alloc_valid[k] && (32'(alloc_id[k]) >= NumMshr || !mshr_free[alloc_id[k]])) begin
        alloc_busy = 1'b1;
      end
      for (int j = 0; j < k; j++) begin
        if (alloc_valid[k] && alloc_valid[j] && alloc_id[k] == alloc_id[j]) alloc_twice = 1'b1;
      end
    end
  end

  // REQUESTS AND ANSWERS OF EACH ENTRY
  // Counts restart while the entry is free. An Upgrade that lost its line is sent again as a
  // ReadUnique from the same entry, so it may send two requests.
  logic                       req_fire;
  logic                       srsp_fire;
  logic [NumMshr-1:0]         free_prev_q;
  logic [NumMshr-1:0][1:0]    reqs_q;
  logic [NumMshr-1:0]         upgrade_q;
  logic [NumMshr-1:0]         uncached_write_q;
  line_addr_t [NumMshr-1:0]   line_q;
  logic                       ack_sent_q;
  line_addr_t                 ack_line_q;

  assign req_fire  = req_valid_o && req_ready_i;
  assign srsp_fire = srsp_valid_o && srsp_ready_i && srsp_o.op == SRSP_FILL_ACK;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_prev_q      <= '1;
      reqs_q           <= '0;
      upgrade_q        <= '0;
      uncached_write_q <= '0;
      line_q           <= '0;
      ack_sent_q       <= 1'b0;
      ack_line_q       <= '0;
    end else begin
      free_prev_q <= mshr_free;
      ack_sent_q  <= srsp_fire;
      ack_line_q  <= srsp_o.line;
      for (int m = 0; m < NumMshr; m++) begin
        if (mshr_free[m] && !(req_fire && req_o.id == FabIdW'(m))) begin
          reqs_q[m] <= '0;
        end else if (req_fire && req_o.id == FabIdW'(m)) begin
          if (reqs_q[m] != 2'd3) reqs_q[m] <= reqs_q[m] + 2'd1;
          if (reqs_q[m] == 2'd0) begin
            upgrade_q[m]        <= req_o.op == REQ_UPGRADE;
            uncached_write_q[m] <= req_o.op == REQ_WRITE_UNCACHED;
            line_q[m]           <= req_o.addr[PaW-1:OffW];
          end
        end
      end
    end
  end

  logic [NumMshr-1:0] freed;
  logic [NumMshr-1:0] answered;
  logic [NumMshr-1:0] freed_unanswered;
  logic               req_unowned;
  logic               req_again;
  logic               done_unowned;

  always_comb begin
    req_unowned  = req_fire && (32'(req_o.id) >= NumMshr);
    req_again    = 1'b0;
    done_unowned = 1'b0;
    for (int m = 0; m < NumMshr; m++) begin
      freed[m]    = mshr_free[m] && !free_prev_q[m];
      answered[m] = (mshr_done_o.valid && mshr_done_o.mshr == MshrIdW'(m))
                 || (unc_st_done_o && uncached_write_q[m])
                 || (ack_sent_q && upgrade_q[m] && ack_line_q == line_q[m]);
      freed_unanswered[m] = freed[m] && (reqs_q[m] == 2'd0 || !answered[m]);
      if (req_fire && req_o.id == FabIdW'(m)
          && (mshr_free[m] || !(reqs_q[m] == 2'd0 || (reqs_q[m] == 2'd1 && upgrade_q[m])))) begin
        req_again = 1'b1;
      end
      if (mshr_done_o.valid && mshr_done_o.mshr == MshrIdW'(m)
          && (free_prev_q[m] || reqs_q[m] == 2'd0)) begin
        done_unowned = 1'b1;
      end
    end
  end

  // RS_BIT
  // Each MSHR takes the threads in TRACK at its allocation, less a pulse of that cycle, and a
  // pulse clears a bit in every MSHR and slot. mshr_done_o names the slot that took the MSHR's
  // bits in the cycle before.
  thread_mask_t                 pulse;
  thread_mask_t [NumMshr-1:0]   mshr_rs_q;
  thread_mask_t [FbDepth-1:0]   slot_rs_q;
  thread_mask_t [FbDepth-1:0]   slot_rs;
  logic                         inst_rs_wrong;
  logic                         req_marks_set;
  logic                         victim_marks_stray;

  always_comb begin
    for (int t = 0; t < NumThreads; t++) pulse[t] = txn_i[t].commit_q || txn_i[t].abort_q;
    for (int s = 0; s < FbDepth; s++) begin
      slot_rs[s] = slot_rs_q[s];
      if (mshr_done_o.valid && mshr_done_o.slot == FbIdW'(s)) slot_rs[s] = mshr_rs_q[mshr_done_o.mshr];
    end
    inst_rs_wrong = inst_req_o.valid
                 && (inst_req_o.kind == INST_FILL ? inst_req_o.rs_bit != (slot_rs[inst_req_o.slot] & ~pulse)
                                                  : inst_req_o.rs_bit != '0);
  end

  assign req_marks_set      = req_valid_o && req_o.marks != '0;
  assign victim_marks_stray = srsp_valid_o && srsp_o.victim_marks != '0 && !srsp_o.victim_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mshr_rs_q <= '0;
      slot_rs_q <= '0;
    end else begin
      for (int m = 0; m < NumMshr; m++) begin
        mshr_rs_q[m] <= mshr_rs_q[m] & ~pulse;
        for (int k = 0; k < 4; k++) begin
          if (alloc_valid[k] && alloc_id[k] == MshrIdW'(m)) mshr_rs_q[m] <= rs_track_i & ~pulse;
        end
      end
      for (int s = 0; s < FbDepth; s++) slot_rs_q[s] <= slot_rs[s] & ~pulse;
    end
  end

  // SIMULATION
  `TN_ASSERT_NEVER(InstRsBitWrong, inst_rs_wrong)
  `TN_ASSERT_NEVER(ReqMarksSet, req_marks_set)
  `TN_ASSERT_NEVER(VictimMarksStray, victim_marks_stray)
  `TN_ASSERT_NEVER(AllocBusyEntry, alloc_busy)
  `TN_ASSERT_NEVER(AllocTwice, alloc_twice)
  `TN_ASSERT_NEVER(ReqNamesNoMshr, req_unowned)
  `TN_ASSERT_NEVER(ReqAgain, req_again)
  `TN_ASSERT_NEVER(DoneUnowned, done_unowned)
  `TN_ASSERT_NEVER(FreedUnanswered, freed_unanswered != '0)

  // PROOF
`ifdef FORMAL
  logic init_q = 1'b1;

  always @(posedge clk_i) init_q <= 1'b0;

  always @(*) begin
    if (init_q) assume (!rst_ni);
  end

  // The tag unit ends each install that it took once, and evicts only for a fill that it is
  // installing. The load unit ends the replays of a slot once, after slot_ready_o.
  logic [FbDepth-1:0] slot_installing_q;
  logic [NumMshr-1:0] upgrade_installing_q;
  logic [FbDepth-1:0] slot_armed_q;
  logic               inst_take;

  assign inst_take = inst_req_o.valid && inst_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_installing_q    <= '0;
      upgrade_installing_q <= '0;
      slot_armed_q         <= '0;
    end else begin
      if (inst_done_i.valid && inst_done_i.kind == INST_FILL) begin
        slot_installing_q[inst_done_i.slot] <= 1'b0;
      end
      if (inst_done_i.valid && inst_done_i.kind == INST_UPGRADE) begin
        upgrade_installing_q[inst_done_i.mshr] <= 1'b0;
      end
      if (inst_take && inst_req_o.kind == INST_FILL) begin
        slot_installing_q[inst_req_o.slot] <= 1'b1;
      end
      if (inst_take && inst_req_o.kind == INST_UPGRADE) begin
        upgrade_installing_q[inst_req_o.mshr] <= 1'b1;
      end
      if (slot_done_i.valid) slot_armed_q[slot_done_i.slot] <= 1'b0;
      if (slot_ready_o.valid) slot_armed_q[slot_ready_o.slot] <= 1'b1;
    end
  end

  always @(*) begin
    if (rst_ni && !init_q) begin
      assume (!(inst_done_i.valid && inst_done_i.kind == INST_FILL
                && !slot_installing_q[inst_done_i.slot]));
      assume (!(inst_done_i.valid && inst_done_i.kind == INST_UPGRADE
                && (32'(inst_done_i.mshr) >= NumMshr
                    || !upgrade_installing_q[inst_done_i.mshr])));
      assume (!(inst_done_i.valid && !(inst_done_i.kind inside {INST_FILL, INST_UPGRADE})));
      assume (!(evict_i.valid && !slot_installing_q[evict_i.slot]));
      assume (!(slot_done_i.valid && !slot_armed_q[slot_done_i.slot]));
    end
  end

  // The tag unit announces each eviction a cycle ahead. No Upgrade of the victim's line is
  // allocated in that cycle, because its probe would pass M1 while the victim's set is held.
  line_query_t evict_next_q;
  logic        evict_upgrade_want;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evict_next_q <= '0;
    end else begin
      evict_next_q <= evict_next_i;
    end
  end

  always @(*) begin
    if (rst_ni) begin
      assume (evict_i.valid == evict_next_q.valid);
      assume (!evict_i.valid || evict_i.line == evict_next_q.line);
      for (int k = 0; k < 3; k++) begin
        assume (!(evict_next_i.valid && cam_alloc[k] && cam_alloc_op[k] == REQ_UPGRADE
                  && cam_alloc_line[k] == evict_next_i.line));
      end
    end
  end

  always @(*) begin
    evict_upgrade_want = 1'b0;
    for (int m = 0; m < NumMshr; m++) begin
      if (evict_i.valid && upg_live[m] && mshr_line[m] == evict_i.line) begin
        evict_upgrade_want = 1'b1;
      end
    end
  end

  always @(*) begin
    if (rst_ni && !init_q) begin
      alloc_busy_entry : assert (!alloc_busy);
      alloc_twice_entry : assert (!alloc_twice);
      req_names_no_mshr : assert (!req_unowned);
      req_again_entry : assert (!req_again);
      done_unowned_entry : assert (!done_unowned);
      freed_unanswered_entry : assert (freed_unanswered == '0);
      inst_rs_bit_right : assert (!inst_rs_wrong);
      req_marks_clear : assert (!req_marks_set);
      victim_marks_only_with_notice : assert (!victim_marks_stray);
      evict_upgrade_early : assert (evict_upgrade_o == evict_upgrade_want);
    end
  end

  always @(*) begin
    if (rst_ni) begin
      mshr_freed_reached : cover (freed[0]);
      upgrade_again_reached : cover (req_fire && reqs_q[0] == 2'd1);
      tracked_install_reached : cover (inst_req_o.valid && inst_req_o.kind == INST_FILL
                                       && inst_req_o.rs_bit != '0);
    end
  end
`endif

endmodule

bind tn_mshr tn_mshr_props u_props (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .req_valid_o     (req_valid_o),
    .req_o           (req_o),
    .req_ready_i     (req_ready_i),
    .mshr_done_o     (mshr_done_o),
    .unc_st_done_o   (unc_st_done_o),
    .srsp_valid_o    (srsp_valid_o),
    .srsp_o          (srsp_o),
    .srsp_ready_i    (srsp_ready_i),
    .mshr_free       (mshr_free),
    .cam_alloc       (cam_alloc),
    .cam_alloc_id    (cam_alloc_id),
    .unc_alloc       (unc_accept),
    .unc_alloc_id    (pick_id[3]),
    .inst_req_o      (inst_req_o),
    .inst_ready_i    (inst_ready_i),
    .inst_done_i     (inst_done_i),
    .evict_i         (evict_i),
    .evict_next_i    (evict_next_i),
    .evict_upgrade_o (evict_upgrade_o),
    .upg_live        (upg_live),
    .mshr_line       (mshr_line),
    .cam_alloc_op    (cam_alloc_op),
    .cam_alloc_line  (cam_alloc_line),
    .slot_ready_o    (slot_ready_o),
    .slot_done_i     (slot_done_i),
    .txn_i           (txn_i),
    .rs_track_i      (rs_track_i)
);
