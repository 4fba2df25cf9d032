// Read-set and write-set bits of a line carried down a pipe to its error check.
module tn_tag_rwtrack
  import tn_pkg::*;
  import tn_tag_pkg::*;
#(
    parameter int unsigned NumStages = 5
) (
    input logic clk_i,
    input logic rst_ni,

    input  rw_track_t                    enter_i,
    input  line_thr_t    [NumRetire-1:0] ret_rset_i,
    input  thread_mask_t                 active_i,
    input  thread_mask_t                 pulse_i,     // commit or abort, per thread
    output logic                         valid_o,
    output thread_mask_t                 r_o,
    output logic                         w_o,
    output thread_t                      owner_o
);

  `include "tn_assert.svh"

  rw_track_t [NumStages-1:0] stage_q;
  rw_track_t [NumStages-1:0] stage_d;

  /* verilator lint_off UNUSEDSIGNAL */  // the R and W fields are not needed for the match
  function automatic thread_mask_t retired(rw_track_t line, line_thr_t [NumRetire-1:0] ret,
                                           thread_mask_t active);
    thread_mask_t hit;
    hit = '0;
    for (int unsigned k = 0; k < NumRetire; k++) begin
      if (ret[k].valid && ret[k].set == line.set && ret[k].way == line.way
          && active[ret[k].thread]) begin
        hit[ret[k].thread] = 1'b1;
      end
    end
    return line.valid ? hit : '0;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic rw_track_t advance(rw_track_t line, line_thr_t [NumRetire-1:0] ret,
                                        thread_mask_t active, thread_mask_t pulse);
    rw_track_t next;
    next   = line;
    next.r = (line.r | retired(line, ret, active)) & ~pulse;
    next.w = line.w && !pulse[line.owner];
    return next;
  endfunction

  // STAGES
  always_comb begin
    stage_d[0] = advance(enter_i, ret_rset_i, active_i, pulse_i);
    for (int unsigned k = 1; k < NumStages; k++) begin
      stage_d[k] = advance(stage_q[k-1], ret_rset_i, active_i, pulse_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= '0;
    end else begin
      stage_q <= stage_d;
    end
  end

  assign valid_o = stage_q[NumStages-1].valid;

  // A retire in the cycle of the check is ordered first
  assign r_o = stage_q[NumStages-1].valid ?
      stage_q[NumStages-1].r | retired(stage_q[NumStages-1], ret_rset_i, active_i) : '0;
  assign w_o = stage_q[NumStages-1].valid && stage_q[NumStages-1].w;
  assign owner_o = stage_q[NumStages-1].owner;

  // ASSERTIONS
  `TN_ASSERT_INIT(AtLeastOneStage, NumStages >= 1)
  for (genvar t = 0; t < NumThreads; t++) begin : g_pulse
    `TN_ASSERT(ClearedByPulse, pulse_i[t] |=> !r_o[t] && !(w_o && owner_o == thread_t'(t)))
  end

endmodule
